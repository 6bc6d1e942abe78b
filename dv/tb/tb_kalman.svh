`ifdef TB_MODEL
import "DPI-C" function longint lpt_model_kalman_basis(input longint now, input int contract);
import "DPI-C" function int lpt_model_kalman_state(input longint now, input int contract, input int value,
                                                   input int word);
import "DPI-C" function longint lpt_model_kalman_counter(input longint now, input int id);
import "DPI-C" function int lpt_model_kalman_obs_status(input longint now, input int contract);
import "DPI-C" function longint lpt_model_kalman_value(input longint now, input int contract, input int which);
import "DPI-C" function real lpt_model_kalman_accuracy(input int which);
`endif

// update length, and the last write after every contract became ready at once with the engine free
localparam int KalUpdateCycles = 48;
localparam int KalAllContractsCycles = KalUpdateCycles * Cfg.NumContracts;
localparam int NumKalWords = 15;
localparam logic signed [63:0] KalNever = 64'sh7FFF_FFFF_FFFF_FFFF;

// stream rate of the slow-stream run, low enough for the event queue to overflow
localparam int KalSlowStreamPermille = 40;

// the model is asked two cycles back, so that every write of the current cycles has reached it
function automatic longint kal_now();
  return cycle - 2;
endfunction

function automatic longint kal_model_basis(input int contract);
`ifdef TB_MODEL
  return lpt_model_kalman_basis(kal_now(), contract);
`else
  return 0;
`endif
endfunction

// 0 snapshot write cycle, 1 interval, 2 innovation, 3 start of the running update or -1
function automatic longint kal_model_value(input int contract, input int which);
`ifdef TB_MODEL
  return lpt_model_kalman_value(kal_now(), contract, which);
`else
  return -1;
`endif
endfunction

// 0 taken, 1 discarded, 2 replaced, 3 ready, 4 frozen drops, 5 updates, 6 cancelled
function automatic longint kal_model_counter(input int id);
`ifdef TB_MODEL
  return lpt_model_kalman_counter(kal_now(), id);
`else
  return -1;
`endif
endfunction

function automatic logic [95:0] kal_model_word96(input int contract, input int value);
  logic [95:0] v = '0;
`ifdef TB_MODEL
  for (int w = 0; w < 3; w++) v[32*w+:32] = lpt_model_kalman_state(kal_now(), contract, value, w);
`endif
  return v;
endfunction

function automatic void kalman_accuracy_note();
`ifdef TB_MODEL
  if (!model_on || lpt_model_kalman_accuracy(2) == 0) return;
  $display("KALMAN_ACCURACY test=%s seed=%0d updates=%0d decisions=%0d basis_lsb=%0.3f fair_lsb=%0.3f", test_name,
           seed, longint'(lpt_model_kalman_accuracy(2)), longint'(lpt_model_kalman_accuracy(3)),
           lpt_model_kalman_accuracy(0), lpt_model_kalman_accuracy(1));
`endif
endfunction

// host access
task automatic kal_init(input int contract, input logic signed [95:0] level, input logic signed [95:0] drift,
                        input logic signed [95:0] p00, input logic signed [95:0] p01,
                        input logic signed [95:0] p11);
  logic [95:0] values[5];
  string names[5] = '{"LEVEL", "DRIFT", "P00", "P01", "P11"};
  values = '{level, drift, p00, p01, p11};
  for (int k = 0; k < 5; k++)
    for (int w = 0; w < 3; w++) reg_write("kalman", $sformatf("STAGE_%s_W%0d", names[k], w), values[k][32*w+:32]);
  kal_command(1, contract);
endtask

// 1 initializes from the staging words, 2 captures
task automatic kal_command(input int op, input int contract);
  reg_write("kalman", "CMD", {22'h0, 2'(op), 5'h0, 3'(contract)});
endtask

task automatic kal_params(input int contract, input logic [31:0] q_level, input logic [31:0] q_drift,
                          input logic [31:0] r_obs);
  reg_write("kalman", $sformatf("C%0d_Q_LEVEL", contract), q_level);
  reg_write("kalman", $sformatf("C%0d_Q_DRIFT", contract), q_drift);
  reg_write("kalman", $sformatf("C%0d_R_OBS", contract), r_obs);
endtask

// a read of the snapshot, which may fall on either side of a write between the two model queries
task automatic kal_read_basis(input int contract, output logic signed [63:0] value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read("kalman", $sformatf("C%0d_BASIS_LO", contract), low);
  reg_read("kalman", $sformatf("C%0d_BASIS_HI", contract), high);
  value = {high, low};
endtask

task automatic kal_expect_basis(input int contract, input string what);
  longint expected = kal_model_basis(contract);
  longint written = kal_model_value(contract, 0);
  longint start = cycle;
  logic signed [63:0] seen;
  longint after;
  kal_read_basis(contract, seen);
  after = kal_model_basis(contract);
  if (kal_model_value(contract, 0) == written && written < start - 4) begin
    if (seen !== expected)
      fail($sformatf("%s: contract %0d basis %0d, model %0d", what, contract, seen, expected));
  end else if (seen !== expected && seen !== after)
    fail($sformatf("%s: contract %0d basis %0d, model %0d before and %0d after a write", what, contract, seen,
                   expected, after));
endtask

// idle for 40 cycles in the model, because a record decided after the last block is captured in t + 24
task automatic kal_wait_idle(input int limit = 3000);
  int guard = 0;
  int quiet = 0;
  while (guard < limit && quiet < 40) begin
    if (kal_model_value(0, 3) >= 0 || kal_busy_any()) quiet = 0;
    else quiet += 10;
    repeat (10) @(posedge clk);
    guard += 10;
  end
  if (quiet < 40) fail($sformatf("basis filter still busy in the model after %0d cycles", limit));
  repeat (8) @(posedge clk);
endtask

function automatic bit kal_busy_any();
  for (int c = 0; c < Cfg.NumContracts; c++) if (kal_model_value(c, 3) >= 0) return 1;
`ifdef TB_MODEL
  for (int c = 0; c < Cfg.NumContracts; c++) if (lpt_model_kalman_obs_status(kal_now(), c) != 0) return 1;
`endif
  return 0;
endfunction

task automatic kal_expect_counters(input string what);
  string names[7] = '{"TAKEN", "DISCARDED", "REPLACED", "READY", "FROZEN_DROPS", "UPDATES", "CANCELLED"};
  for (int i = 0; i < 7; i++) begin
    logic [31:0] seen;
    longint expected = kal_model_counter(i);
    reg_read("kalman", names[i], seen);
    if (seen !== 32'(expected)) fail($sformatf("%s: %s reads %0d, model %0d", what, names[i], seen, expected));
  end
endtask

// capture command and read-back against the model's capture
task automatic kal_expect_state(input int contract, input string what);
  kal_command(2, contract);
  repeat (4) @(posedge clk);
  kal_expect_capture(contract, what);
endtask

task automatic kal_expect_capture(input int contract, input string what);
  string names[5] = '{"LEVEL", "DRIFT", "P00", "P01", "P11"};
  for (int k = 0; k < 5; k++) begin
    logic [95:0] seen;
    logic [95:0] expected = kal_model_word96(contract, 5 + k);
    for (int w = 0; w < 3; w++) begin
      logic [31:0] word;
      reg_read("kalman", $sformatf("CAPTURE_%s_W%0d", names[k], w), word);
      seen[32*w+:32] = word;
    end
    if (seen !== expected)
      fail($sformatf("%s: contract %0d captured %s %h, model %h", what, contract, names[k], seen, expected));
  end
endtask

task automatic kal_expect_last(input int contract, input string what);
  logic [31:0] interval;
  logic [31:0] low;
  logic [31:0] high;
  longint expected_interval = kal_model_value(contract, 1);
  longint expected_innovation = kal_model_value(contract, 2);
  reg_read("kalman", $sformatf("C%0d_INTERVAL", contract), interval);
  reg_read("kalman", $sformatf("C%0d_INNOVATION_LO", contract), low);
  reg_read("kalman", $sformatf("C%0d_INNOVATION_HI", contract), high);
  if (interval !== 32'(expected_interval))
    fail($sformatf("%s: contract %0d interval %0d, model %0d", what, contract, interval, expected_interval));
  if ({high, low} !== 64'(expected_innovation))
    fail($sformatf("%s: contract %0d innovation %h, model %h", what, contract, {high, low},
                   64'(expected_innovation)));
endtask

// every check of one quiet point
task automatic kal_checkpoint(input int contract, input string what);
  int drops;
  kal_wait_idle();
  kal_expect_basis(contract, what);
  kal_expect_last(contract, what);
  kal_expect_counters(what);
  collect_records();
  stream_expect_drops(what, drops);
endtask

// set-up: the order tests' engine, thresholds out of reach unless a test lowers them
task automatic kal_start(input bit needs_orders = 0);
  if (!model_on) fail("the basis filter tests need the reference model");
  review_start();
  stream_ready_draw();
  if (!needs_orders) begin
    reg_write64("decision", "C0_BUY_THR", KalNever);
    reg_write64("decision", "C0_SELL_THR", KalNever);
  end
endtask

// one two-sided book update of contract 0: the observation is mid minus the index term (1005 ticks)
task automatic kal_observe(input int bid, input int ask = 1010, input bit bad_fcs = 0, input int settle = 80);
  if (ask == 1010) review_send(FutPort, '{futures(0, bid, 50)}, bad_fcs, settle);
  else review_send(FutPort, '{futures(0, bid, 50), futures(1, ask, 40)}, bad_fcs, settle);
endtask

function automatic logic signed [95:0] kal_ticks(input longint ticks);
  return 96'(ticks) <<< 48;
endfunction

// cold start from a wide level variance, then convergence on a fixed basis of 3 ticks
task automatic test_kalman_cold_start();
  logic signed [63:0] seen;
  kal_start();
  kal_params(0, 32'h0000_0100, 32'h0, 32'h0100_0000);
  kal_init(0, 0, 0, kal_ticks(100), 0, 96'sd1 <<< 52);
  reg_write("kalman", "FREEZE", 0);
  kal_expect_basis(0, "cold start after init");
  for (int n = 0; n < 40; n++) begin
    kal_observe(1006, 1010, 0, 100 + 7 * n);
    if (n == 0 || n == 1 || n == 9 || n == 39) kal_checkpoint(0, $sformatf("cold start update %0d", n + 1));
  end
  kal_expect_state(0, "cold start state");
  kal_read_basis(0, seen);
  if (seen < (64'sd3 <<< 16) - 64'sd655 || seen > (64'sd3 <<< 16) + 64'sd655)
    fail($sformatf("cold start: basis %0d after 40 observations of 3 ticks (196608)", seen));
endtask

// a step of the basis from 3 to 13 ticks and then to -9
task automatic test_kalman_step();
  logic signed [63:0] seen;
  logic signed [63:0] high;
  kal_start();
  kal_params(0, 32'h0010_0000, 32'h0000_1000, 32'h0100_0000);
  kal_init(0, kal_ticks(3), 0, kal_ticks(1), 0, 96'sd1 <<< 40);
  reg_write("kalman", "FREEZE", 0);
  for (int n = 0; n < 10; n++) kal_observe(1006, 1010, 0, 160);
  kal_checkpoint(0, "step at 3 ticks");
  for (int n = 0; n < 30; n++) begin
    kal_observe(1016, 1020, 0, 160);
    if (n % 10 == 9) kal_checkpoint(0, $sformatf("step up %0d", n + 1));
  end
  kal_read_basis(0, seen);
  if (seen < (64'sd8 <<< 16)) fail($sformatf("step: basis %0d did not follow the step to 13 ticks", seen));
  high = seen;
  for (int n = 0; n < 30; n++) begin
    kal_observe(992, 1000, 0, 160);
    if (n % 10 == 9) kal_checkpoint(0, $sformatf("step down %0d", n + 1));
  end
  kal_read_basis(0, seen);
  if (seen > high - (64'sd4 <<< 16))
    fail($sformatf("step: basis %0d did not follow the step to -9 ticks from %0d", seen, high));
  kal_expect_state(0, "step state");
endtask

// time moved on by 10 s between observations: the interval saturates, and a time set back gives zero
task automatic test_kalman_quiet_interval();
  longint ack;
  logic [31:0] interval;
  kal_start();
  kal_params(0, 32'h0000_1000, 32'h0000_0010, 32'h0100_0000);
  kal_init(0, kal_ticks(1), kal_ticks(0), kal_ticks(2), 0, 96'sd1 <<< 44);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1006);
  kal_checkpoint(0, "quiet first update");
  reg_read("kalman", "C0_INTERVAL", interval);
  if (interval !== 0) fail($sformatf("quiet: first update after init has interval %0d", interval));
  kal_observe(1007);
  kal_checkpoint(0, "quiet second update");
  reg_read("kalman", "C0_INTERVAL", interval);
  if (interval == 0 || interval > 100000) fail($sformatf("quiet: interval %0d between close frames", interval));

  reg_write("time", "OFFSET_NS", 32'd0);
  reg_write("time", "OFFSET_SEC", 32'd10);
  time_command(32'h2, ack);
  kal_observe(1008);
  kal_checkpoint(0, "quiet after 10 s");
  reg_read("kalman", "C0_INTERVAL", interval);
  if (interval !== 32'hFFFF_FFFF) fail($sformatf("quiet: interval %h after 10 s, expected saturation", interval));
  kal_expect_state(0, "quiet saturated state");

  reg_write("time", "OFFSET_NS", 32'd0);
  reg_write("time", "OFFSET_SEC", -32'sd5);
  time_command(32'h2, ack);
  kal_observe(1006);
  kal_checkpoint(0, "quiet after the time went back");
  reg_read("kalman", "C0_INTERVAL", interval);
  if (interval !== 0) fail($sformatf("quiet: interval %0d after the time went back", interval));
  kal_observe(1007);
  kal_checkpoint(0, "quiet from the earlier stamp");
  kal_expect_state(0, "quiet final state");
endtask

// a stopped time of day gives two observations the same stamp, so the second interval is zero
task automatic test_kalman_same_stamp();
  longint ack;
  logic [31:0] interval;
  kal_start();
  kal_params(0, 32'h0001_0000, 32'h0000_0100, 32'h0100_0000);
  kal_init(0, kal_ticks(2), 96'sd1 <<< 60, kal_ticks(1), 96'sd1 <<< 60, 96'sd1 <<< 50);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1006);
  reg_write("time", "INCR_NS", 32'd0);
  reg_write("time", "INCR_FRAC", 32'd0);
  time_command(32'h4, ack);
  kal_observe(1008);
  kal_checkpoint(0, "same stamp first");
  kal_observe(1004);
  kal_checkpoint(0, "same stamp second");
  reg_read("kalman", "C0_INTERVAL", interval);
  if (interval !== 0) fail($sformatf("same stamp: interval %0d with the time stopped", interval));
  reg_write("time", "INCR_NS", 32'd2);
  reg_write("time", "INCR_FRAC", 32'h8F5C_28F6);
  time_command(32'h4, ack);
  kal_observe(1006);
  kal_checkpoint(0, "same stamp time running again");
  kal_expect_state(0, "same stamp state");
endtask

// innovations at the accuracy limit of 2^12 ticks and at the saturation of y (2^31 ticks)
task automatic test_kalman_max_innovation();
  logic [31:0] low;
  logic [31:0] high;
  kal_start();
  kal_params(0, 32'h0000_1000, 32'h0, 32'h0100_0000);
  kal_init(0, kal_ticks(-4096), 0, kal_ticks(16), 0, 96'sd1 <<< 50);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1000);
  kal_checkpoint(0, "innovation of 2^12 ticks");
  kal_expect_state(0, "innovation of 2^12 ticks");

  kal_init(0, -(96'sd1 <<< 88), 0, 96'sd1 <<< 62, 0, 0);
  kal_observe(1000);
  kal_checkpoint(0, "saturated innovation");
  reg_read("kalman", "C0_INNOVATION_LO", low);
  reg_read("kalman", "C0_INNOVATION_HI", high);
  if ({high, low} !== 64'h7FFF_FFFF_FFFF_FFFF)
    fail($sformatf("max innovation: innovation %h, expected the positive limit", {high, low}));
  kal_expect_state(0, "saturated innovation");

  kal_init(0, 96'sd1 <<< 88, 0, 96'sd1 <<< 62, 0, 0);
  kal_observe(1000);
  kal_checkpoint(0, "negative saturated innovation");
  reg_read("kalman", "C0_INNOVATION_LO", low);
  reg_read("kalman", "C0_INNOVATION_HI", high);
  if ({high, low} !== 64'h8000_0000_0000_0000)
    fail($sformatf("max innovation: innovation %h, expected the negative limit", {high, low}));
  kal_expect_state(0, "negative saturated innovation");
endtask

// an observation whose own frame fails, and one that waits on a failing port 1 frame, change nothing
task automatic test_kalman_bad_verdict();
  logic signed [63:0] held;
  logic signed [63:0] after;
  lpt_tb_frame open;
  feed_msg_t tail[$];
  kal_start();
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, kal_ticks(1), 0, kal_ticks(4), 0, 0);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1006);
  kal_checkpoint(0, "bad verdict control");
  kal_read_basis(0, held);

  begin
    feed_msg_t msgs[$];
    msgs.push_back(futures(0, 1020 - 10, 50));
    msgs.push_back(futures(1, 1030, 40));
    for (int i = 0; i < 4; i++) msgs.push_back(filler(40));
    review_send(FutPort, msgs, 1);
  end
  kal_checkpoint(0, "own frame bad");
  kal_read_basis(0, after);
  if (after !== held) fail($sformatf("bad verdict: basis moved from %0d to %0d on a bad frame", held, after));

  kal_observe(1000, 1010);
  kal_checkpoint(0, "book restored");
  kal_read_basis(0, held);
  for (int i = 0; i < 30; i++) tail.push_back(filler(40));
  send_feed(1, tail, 0, 0, 1);
  open = sent_feed[sent_feed.size() - 1];
  feed_seq[1] -= tail.size();
  wait_frame_start(open);
  repeat (10) @(posedge clk);
  send_feed(FutPort, '{futures(0, 1008, 50)});
  wait_serdes_idle(FutPort);
  wait_serdes_idle(1);
  kal_checkpoint(0, "open port 1 frame bad");
  kal_read_basis(0, after);
  if (after !== held)
    fail($sformatf("bad verdict: basis moved from %0d to %0d behind a bad port 1 frame", held, after));
  kal_expect_state(0, "bad verdict state");
endtask

// several observations of one contract before its update: pending replaced, ready slot overwritten
task automatic test_kalman_coalesce();
  lpt_tb_frame open;
  feed_msg_t tail[$];
  longint updates;
  kal_start();
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, 0, 0, kal_ticks(8), 0, 0);
  reg_write("kalman", "FREEZE", 0);

  // three observations behind one open port 1 frame: two replaced, one update
  updates = kal_model_counter(5);
  for (int i = 0; i < 34; i++) tail.push_back(filler(40));
  send_feed(1, tail);
  open = sent_feed[sent_feed.size() - 1];
  wait_frame_start(open);
  repeat (10) @(posedge clk);
  for (int k = 0; k < 3; k++) begin
    send_feed(FutPort, '{futures(0, 1002 + 2 * k, 50)});
    wait_serdes_idle(FutPort);
    repeat (5) @(posedge clk);
  end
  wait_serdes_idle(1);
  kal_checkpoint(0, "coalesced behind an open frame");
  if (kal_model_counter(5) - updates != 1)
    fail($sformatf("coalesce: %0d updates for three pending observations", kal_model_counter(5) - updates));

  // back-to-back frames while the update of the first runs: the newest ready one is applied next
  updates = kal_model_counter(5);
  for (int k = 0; k < 4; k++) send_feed(FutPort, '{futures(0, 1000 + 3 * k, 50)});
  wait_serdes_idle(FutPort);
  kal_checkpoint(0, "coalesced in the ready slot");
  if (kal_model_counter(5) - updates < 1 || kal_model_counter(5) - updates > 3)
    fail($sformatf("coalesce: %0d updates for four back-to-back observations", kal_model_counter(5) - updates));
  kal_expect_state(0, "coalesce state");
endtask

// books and fair value of contracts 1 and up, on instruments 16 apart
task automatic kal_add_contracts(input int contracts);
  for (int c = 1; c < contracts; c++) begin
    reg_write("book", $sformatf("C%0d_INST_ID", c), FutId + 32'(16 * c));
    reg_write("book", $sformatf("C%0d_VALID", c), 1);
    reg_write("decision", $sformatf("C%0d_INDEX", c), {18'h0, 6'd0, 5'h0, 3'(TradeIndex)});
    reg_write("decision", $sformatf("C%0d_RATIO", c), 32'h0100_0000);
  end
endtask

// one BASIS_LO read, with the cycles in which it was posted and answered
task automatic kal_poll_basis(input int contract, output logic [31:0] low, output longint posted,
                              output longint answered);
  posted = cycle;
  reg_read("kalman", $sformatf("C%0d_BASIS_LO", contract), low);
  answered = cycle;
endtask

// every contract ready in one cycle: the update length and the last snapshot against the specified bounds
task automatic test_kalman_all_contracts();
  feed_msg_t msgs[$];
  lpt_tb_frame f;
  int contracts = Cfg.NumContracts;
  longint changed_lo[MaxContracts];
  longint changed_hi[MaxContracts];
  longint ready_cycle;
  longint last_write;
  longint length_lo;
  longint length_hi;
  longint model_length;
  longint last_bound;
  logic [31:0] old_low[MaxContracts];
  logic signed [63:0] value;
  int drops;
  kal_start();
  kal_add_contracts(contracts);
  for (int c = 0; c < contracts; c++) begin
    kal_params(c, 32'h0001_0000, 32'h0, 32'h0100_0000);
    kal_init(c, kal_ticks(-1 - c), 0, kal_ticks(4), 0, 0);
  end
  reg_write("kalman", "FREEZE", 0);
  for (int c = 0; c < contracts; c++) begin
    kal_read_basis(c, value);
    old_low[c] = value[31:0];
  end

  // the frame stays open past the last capture, so every observation becomes ready at its verdict
  for (int c = 0; c < contracts; c++) begin
    msgs.push_back(trade_futures(FutId + 32'(16 * c), 0, 1000 + c, 50));
    msgs.push_back(trade_futures(FutId + 32'(16 * c), 1, 1010 + c, 40));
  end
  for (int i = 0; i < 4; i++) msgs.push_back(filler(40));
  send_feed(FutPort, msgs);
  f = sent_feed[sent_feed.size() - 1];
  wait_frame_start(f);

  // poll each contract in round-robin order from contract 0 until its snapshot changes
  // the change lies between the post of the last unchanged read and the answer of the first changed one
  for (int c = 0; c < contracts; c++) begin
    logic [31:0] low = old_low[c];
    longint posted;
    longint answered;
    int guard = 0;
    changed_lo[c] = (c == 0) ? f.start_cycle() : changed_lo[c-1];
    while (low === old_low[c] && guard++ < 2000) begin
      kal_poll_basis(c, low, posted, answered);
      if (low === old_low[c]) changed_lo[c] = posted;
    end
    changed_hi[c] = answered;
    if (low === old_low[c]) fail($sformatf("all contracts: contract %0d snapshot never changed", c));
  end
  wait_serdes_idle(FutPort);
  kal_wait_idle();
  for (int c = 0; c < contracts; c++) kal_expect_basis(c, $sformatf("all contracts, contract %0d", c));
  kal_expect_counters("all contracts");

  // the same ready cycle for every contract, and the snapshot writes of the model in the polled brackets
  ready_cycle = kal_model_value(0, 4);
  for (int c = 0; c < contracts; c++) begin
    longint u = kal_model_value(c, 0);
    if (kal_model_value(c, 4) != ready_cycle)
      fail($sformatf("all contracts: contract %0d ready in cycle %0d, contract 0 in %0d", c, kal_model_value(c, 4),
                     ready_cycle));
    if (u + 1 < changed_lo[c] || u + 1 > changed_hi[c])
      fail($sformatf("all contracts: contract %0d snapshot changed between cycles %0d and %0d, model writes it in %0d",
                     c, changed_lo[c], changed_hi[c], u));
    note($sformatf("all contracts: contract %0d snapshot seen between %0d and %0d cycles after ready, model %0d", c,
                   changed_lo[c] - ready_cycle, changed_hi[c] - ready_cycle, u + 1 - ready_cycle));
  end

  // update length from the spacing of the first and last snapshot, time to the last snapshot from ready
  last_write = kal_model_value(contracts - 1, 0);
  last_bound = ready_cycle + KalAllContractsCycles;
  if (contracts > 1) begin
    length_lo = (changed_lo[contracts-1] - changed_hi[0] + contracts - 2) / (contracts - 1);
    length_hi = (changed_hi[contracts-1] - changed_lo[0]) / (contracts - 1);
    model_length = (last_write - kal_model_value(0, 0)) / (contracts - 1);
  end else begin
    length_lo = changed_lo[0] - ready_cycle - 1;
    length_hi = changed_hi[0] - ready_cycle - 1;
    model_length = kal_model_value(0, 0) - ready_cycle;
  end
  $display("KALMAN_SCHEDULER contracts=%0d update_cycles=%0d..%0d update_model=%0d update_bound=%0d last_write=%0d..%0d last_model=%0d last_bound=%0d",
           contracts, length_lo, length_hi, model_length, KalUpdateCycles, changed_lo[contracts-1] - 1 - ready_cycle,
           changed_hi[contracts-1] - 1 - ready_cycle, last_write - ready_cycle, KalAllContractsCycles);
  if (length_lo > KalUpdateCycles)
    fail($sformatf("all contracts: updates at least %0d cycles apart, bound %0d", length_lo, KalUpdateCycles));
  if (changed_lo[contracts-1] > last_bound + 1)
    fail($sformatf("all contracts: last snapshot seen after cycle %0d, written by %0d at the latest",
                   changed_lo[contracts-1], last_bound));
  if (last_write > last_bound)
    fail($sformatf("all contracts: model writes the last snapshot in cycle %0d, bound %0d", last_write, last_bound));
  for (int c = 0; c < contracts; c++) kal_expect_state(c, $sformatf("all contracts, contract %0d", c));
  collect_records();
  stream_expect_drops("all contracts", drops);
endtask

// freeze during an update lets it finish and holds the next; init during an update cancels it
task automatic test_kalman_freeze_init();
  logic [31:0] status;
  logic signed [63:0] value;
  int guard;
  kal_start();
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, 0, 0, kal_ticks(4), 0, 0);
  reg_write("kalman", "FREEZE", 0);

  // freeze once the update has started
  send_feed(FutPort, '{futures(0, 1010 - 6, 50)});
  guard = 0;
  while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
  if (kal_model_value(0, 3) < 0) fail("freeze: no update started");
  reg_write("kalman", "FREEZE", 32'h01);
  kal_checkpoint(0, "update finished under freeze");
  reg_write("kalman", "FREEZE", 0);
  send_feed(FutPort, '{futures(0, 1002, 50)});
  guard = 0;
  while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
  reg_write("kalman", "FREEZE", 32'h01);
  send_feed(FutPort, '{futures(0, 1004, 50)});
  wait_serdes_idle(FutPort);
  repeat (300) @(posedge clk);
  reg_read("kalman", "C0_OBS_STATUS", status);
  if (status !== 32'h0) fail($sformatf("freeze: status %h, an observation after the freeze was taken", status));
  kal_expect_counters("frozen");
  kal_expect_basis(0, "frozen");

  // an observation pending behind an open port 1 frame when the bit is set becomes ready and waits in the slot
  // until the bit clears
  reg_write("kalman", "FREEZE", 0);
  begin
    feed_msg_t tail[$];
    lpt_tb_frame open;
    for (int i = 0; i < 30; i++) tail.push_back(filler(40));
    send_feed(1, tail);
    open = sent_feed[sent_feed.size() - 1];
    wait_frame_start(open);
    repeat (10) @(posedge clk);
    send_feed(FutPort, '{futures(0, 1001, 50)});
    wait_serdes_idle(FutPort);
    repeat (30) @(posedge clk);
    reg_read("kalman", "C0_OBS_STATUS", status);
    if (status !== 32'h1 || open.sent) fail($sformatf("freeze: status %h before the freeze, expected pending", status));
    reg_write("kalman", "FREEZE", 32'h01);
    wait_serdes_idle(1);
  end
  repeat (300) @(posedge clk);
  reg_read("kalman", "C0_OBS_STATUS", status);
  if (status[1] !== 1'b1) fail($sformatf("freeze: status %h, the ready observation left the slot while frozen",
                                         status));
  kal_expect_counters("ready held by freeze");
  reg_write("kalman", "FREEZE", 0);
  kal_checkpoint(0, "ready observation applied after the freeze");

  // capture and init during an update: the capture sees the state before it, the init cancels it
  kal_init(1, kal_ticks(7), 0, kal_ticks(1), 0, 0);
  send_feed(FutPort, '{futures(0, 1008, 50)});
  guard = 0;
  while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
  if (kal_model_value(0, 3) < 0) fail("init: no update started");
  kal_command(2, 0);
  kal_command(1, 0);
  kal_checkpoint(0, "init during the update");
  kal_expect_capture(0, "capture during the update");
  kal_read_basis(0, value);
  if (value !== (64'sd7 <<< 16)) fail($sformatf("init: basis %0d after a cancelled update, expected 7 ticks", value));
  if (kal_model_counter(6) != 1) fail($sformatf("init: model counts %0d cancelled updates", kal_model_counter(6)));
  kal_expect_state(0, "after the cancelled update");
endtask

// reset while an update runs: cleared state, accesses from the first cycle after reset, a working filter after
task automatic test_kalman_reset_mid_update();
  int guard;
  int read_id;
  int write_id;
  logic [31:0] data;
  logic [1:0] resp;
  logic signed [63:0] value;
  kal_start();
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, kal_ticks(5), 0, kal_ticks(4), 0, 0);
  reg_write("kalman", "FREEZE", 0);
  send_feed(FutPort, '{futures(0, 1000 - 4, 50)});
  guard = 0;
  while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
  if (kal_model_value(0, 3) < 0) fail("reset: no update started");
  repeat (20) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) serdes_stop(p);
  collect_records();
  assert_reset(3);

  // offered in the first cycle after the reset rises, answered once the engine is ready
  read_id = u_axil.post_read(reg_addr("kalman", "C0_BASIS_LO"));
  write_id = u_axil.post_write(reg_addr("kalman", "C0_R_OBS"), 32'h0100_0000);
  wait_ready();
  u_axil.wait_read(read_id, data, resp);
  if (resp !== 2'b00 || data !== 0) fail($sformatf("reset: first basis read %h answered %b", data, resp));
  u_axil.wait_write(write_id, resp);
  if (resp !== 2'b00) fail($sformatf("reset: first write answered %b", resp));
  reg_expect("kalman", "C0_R_OBS", 32'h0100_0000);
  for (int c = 0; c < Cfg.NumContracts; c++) begin
    kal_read_basis(c, value);
    if (value !== 0) fail($sformatf("reset: contract %0d basis %0d after reset", c, value));
  end
  reg_expect("kalman", "UPDATES", 0);
  reg_expect("kalman", "C0_OBS_STATUS", 0);
  reg_expect("kalman", "C0_INTERVAL", 0);
  reg_expect("kalman", "FREEZE", 0);
  kal_expect_state(0, "after reset");

  // the filter works again on a fresh set-up
  for (int p = 0; p < NumPorts; p++) serdes_start(p, 0);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  feed_seq = '{0, 0, 0};
  setup_trading(0, 0);
  reg_write64("decision", "C0_BUY_THR", KalNever);
  reg_write64("decision", "C0_SELL_THR", KalNever);
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, kal_ticks(2), 0, kal_ticks(4), 0, 0);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1004);
  kal_checkpoint(0, "update after reset");
  kal_expect_state(0, "update after reset");
endtask

// a cash trigger decided in the cycle the snapshot is written sees the old basis, one cycle later the new
task automatic test_kalman_snapshot_order();
  int hit_old = 0;
  int hit_new = 0;
  longint offset = -1;
  int drops;
  kal_start(1);
  reg_write64("decision", "C0_SELL_THR", KalNever);
  kal_params(0, 32'h0, 32'h0, 32'h0000_0001);
  for (int round = 0; round < 12; round++) begin
    lpt_tb_frame cash_frame;
    longint u;
    longint d;
    longint push;
    int base;
    int guard = 0;
    kal_init(0, kal_ticks(-20), 0, 96'sd1 <<< 60, 0, 0);
    reg_write("kalman", "FREEZE", 0);
    repeat (20) @(posedge clk);
    base = orders_seen();
    send_feed(FutPort, '{futures(0, 1000, 50)});
    while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
    if (kal_model_value(0, 3) < 0) begin
      fail($sformatf("snapshot order round %0d: no update started", round));
      break;
    end
    u = kal_model_value(0, 3) + KalUpdateCycles - 1;

    // aim the cash decision at u (even rounds) or u + 1 (odd), from the push-to-decision delay last seen
    push = (offset < 0) ? u - 60 : u + (round % 2) - offset;
    while (cycle < push) @(posedge clk);
    push = cycle;
    send_feed(0, '{cash(CashIdA, 520)});
    cash_frame = sent_feed[sent_feed.size() - 1];
    wait_serdes_idle(0);
    wait_serdes_idle(FutPort);
    repeat (80) @(posedge clk);
    d = cash_frame.byte_cycle(cash_frame.price_end[0]) + 18;
    offset = d - push;
    note($sformatf("snapshot order round %0d: decision in cycle %0d, snapshot written in %0d", round, d, u));
    if (d == u) begin
      hit_old++;
      expect_no_order(base, "snapshot order, decision in the write cycle");
    end else if (d == u + 1) begin
      hit_new++;
      expect_one_order(base, 0, 1011, "snapshot order, decision one cycle after the write");
    end
    review_send(0, '{cash(CashIdA, 500)});
    if (round % 4 == 3) release_entries();
  end
  if (hit_old == 0 || hit_new == 0)
    fail($sformatf("snapshot order: %0d decisions in the write cycle and %0d in the next, both needed", hit_old,
                   hit_new));
  collect_records();
  stream_expect_drops("snapshot order", drops);
endtask

// DR-7: gain near 1/32, observations 15 LSB above the level, the level must follow the double filter
task automatic test_review_dr7_guard_bits();
  logic signed [63:0] seen;
  kal_start();
  // steady gain K = 1/32 with R = 2^-8: the level variance after an update is K R = 2^-13 ticks squared,
  // and q0 dt restores K R / (1 - K) for observations about 540 ns apart, as this loop sends them
  kal_params(0, 32'd525_000_000, 32'h0, 32'h0001_0000);
  kal_init(0, -(96'sd15 <<< 32), 0, 96'sd1 <<< 35, 0, 0);
  reg_write("kalman", "FREEZE", 0);
  kal_expect_basis(0, "DR-7 start");
  for (int n = 0; n < 120; n++) begin
    kal_observe(1000, 1010, 0, 200);
    if (n % 20 == 19) kal_checkpoint(0, $sformatf("DR-7 update %0d", n + 1));
  end
  kal_checkpoint(0, "DR-7 end");
  // K = P00 / R after an update, with R = 2^-8 ticks squared
  note($sformatf("DR-7: last interval %0d ns, gain 1/%0.1f", kal_model_value(0, 1),
                 real'(64'sd1 <<< 40) / real'(kal_model_word96(0, 2))));
  kal_read_basis(0, seen);
  if (seen < -2 || seen > 2)
    fail($sformatf("DR-7: basis %0d LSB after 120 observations at 0, started at -15 LSB", seen));
`ifdef TB_MODEL
  if (lpt_model_kalman_accuracy(1) > 2.0 || lpt_model_kalman_accuracy(0) > 2.0)
    fail($sformatf("DR-7: fixed point %0.3f LSB (basis) and %0.3f LSB (fair value) from the double filter",
                   lpt_model_kalman_accuracy(0), lpt_model_kalman_accuracy(1)));
`endif
  kal_expect_state(0, "DR-7 state");
endtask

// random traffic on all ports with the filter running and orders firing, the accuracy figure of the suite
task automatic test_kalman_random();
  lpt_tb_rng rng = new(seed + 73);
  int r_shift = 16 + rng.below(13);
  int q_shift = 16 + rng.below(14);
  int p11_shift = 50 + rng.below(8);
  kal_start(1);
  // noise and covariance inside the ranges for which the basis filter section states the 2-LSB bound
  kal_params(0, 32'd1 << q_shift, 32'(rng.below(1 << 16)), 32'd1 << r_shift);
  kal_init(0, 0, 0, kal_ticks(1 + rng.below(16)), 0, 96'sd1 <<< p11_shift);
  note($sformatf("random traffic: R 2^%0d, q0 2^%0d, P11 2^%0d (register scale)", r_shift, q_shift, p11_shift));
  reg_write("kalman", "FREEZE", 0);
  for (int n = 0; n < 400; n++) begin
    int p = rng.chance(500) ? FutPort : rng.below(2);
    feed_msg_t msgs[$];
    int count = 1 + rng.below(3);
    for (int m = 0; m < count; m++) begin
      if (rng.chance(150)) msgs.push_back(filler(8 + rng.below(24)));
      else if (p == 0) msgs.push_back(cash(rng.chance(800) ? CashIdA : CashIdOther, 485 + rng.below(30)));
      else if (p == 1) msgs.push_back(cash(CashIdB, 490 + rng.below(30)));
      else msgs.push_back(futures(rng.below(2), 995 + rng.below(20), 1 + rng.below(60)));
    end
    send_feed(p, msgs, rng.below(3), rng.below(3), rng.chance(40));
    if (rng.chance(500)) begin
      wait_serdes_idle(p);
      repeat (rng.range(20, 200)) @(posedge clk);
    end
    if (n % 40 == 39) begin
      for (int q = 0; q < NumPorts; q++) wait_serdes_idle(q);
      kal_checkpoint(0, $sformatf("random traffic %0d", n + 1));
      release_entries();
    end
  end
  for (int q = 0; q < NumPorts; q++) wait_serdes_idle(q);
  kal_checkpoint(0, "random traffic end");
  kal_expect_state(0, "random traffic state");
`ifdef TB_MODEL
  if (lpt_model_kalman_accuracy(2) < 20)
    fail($sformatf("random traffic gave only %0d filter updates", longint'(lpt_model_kalman_accuracy(2))));
`endif
endtask

// several contracts, bubbles, bad frames and host writes to the filter under traffic, against the model
// a stream rate above zero replaces the drawn one and must make the event log drop records
task automatic test_kalman_dense(input int ready_permille = 0);
  lpt_tb_rng rng = new(seed + 79);
  int contracts = (Cfg.NumContracts < 4) ? Cfg.NumContracts : 4;
  int drops;
  kal_start(1);
  if (ready_permille > 0) begin
    u_axis.ready_permille = ready_permille;
    note($sformatf("stream tready held at %0d permille", ready_permille));
  end
  for (int c = 1; c < contracts; c++) begin
    reg_write("book", $sformatf("C%0d_INST_ID", c), FutId + 32'(16 * c));
    reg_write("book", $sformatf("C%0d_VALID", c), 1);
    reg_write("decision", $sformatf("C%0d_INDEX", c), {18'h0, 6'd0, 5'h0, 3'(TradeIndex)});
    reg_write("decision", $sformatf("C%0d_RATIO", c), 32'h0100_0000);
  end
  for (int c = 0; c < contracts; c++) begin
    kal_params(c, 32'd1 << (16 + rng.below(14)), 32'(rng.below(1 << 16)), 32'd1 << (16 + rng.below(13)));
    kal_init(c, kal_ticks(rng.below(9)) - kal_ticks(4), 0, kal_ticks(1 + rng.below(16)), 0,
             96'sd1 <<< (50 + rng.below(8)));
  end
  reg_write("kalman", "FREEZE", 0);
  for (int p = 0; p < NumPorts; p++) begin
    serdes[p].extra_idle_max = 3;
    serdes[p].bubble_permille = 20;
    serdes[p].bubble_burst_max = 2;
  end

  for (int n = 0; n < 300; n++) begin
    int p = rng.chance(550) ? FutPort : rng.below(2);
    feed_msg_t msgs[$];
    int count = 1 + rng.below(4);
    for (int m = 0; m < count; m++) begin
      if (rng.chance(100)) msgs.push_back(filler(8 + rng.below(24)));
      else if (p == 0) msgs.push_back(cash(rng.chance(800) ? CashIdA : CashIdOther, 485 + rng.below(30)));
      else if (p == 1) msgs.push_back(cash(CashIdB, 490 + rng.below(30)));
      else msgs.push_back(trade_futures(FutId + 32'(16 * rng.below(contracts)), rng.below(2), 995 + rng.below(20),
                                        1 + rng.below(60)));
    end
    send_feed(p, msgs, rng.below(3), rng.below(3), rng.chance(40));

    // host writes to the filter while frames and updates are in flight
    case (rng.below(40))
      0: reg_write("kalman", "FREEZE", 32'(rng.below(1 << contracts)));
      1: kal_command(2, rng.below(contracts));
      2: kal_init(rng.below(contracts), kal_ticks(rng.below(9)) - kal_ticks(4), 0, kal_ticks(1 + rng.below(16)), 0,
                  96'sd1 <<< (50 + rng.below(8)));
      3: reg_write("kalman", $sformatf("C%0d_R_OBS", rng.below(contracts)), 32'd1 << (16 + rng.below(13)));
      default: ;
    endcase
    if (rng.chance(300)) repeat (rng.below(60)) @(posedge clk);

    if (n % 50 == 49) begin
      for (int q = 0; q < NumPorts; q++) wait_serdes_idle(q);
      reg_write("kalman", "FREEZE", 0);
      kal_wait_idle();
      for (int c = 0; c < contracts; c++) begin
        kal_expect_basis(c, $sformatf("dense traffic %0d", n + 1));
        kal_expect_last(c, $sformatf("dense traffic %0d", n + 1));
      end
      kal_expect_counters($sformatf("dense traffic %0d", n + 1));
      collect_records();
      stream_expect_drops($sformatf("dense traffic %0d", n + 1), drops);
      release_entries();
    end
  end
  for (int q = 0; q < NumPorts; q++) wait_serdes_idle(q);
  kal_wait_idle();
  for (int c = 0; c < contracts; c++) kal_expect_state(c, $sformatf("dense traffic contract %0d", c));
  kal_expect_counters("dense traffic end");
`ifdef TB_MODEL
  note($sformatf("dense traffic: %0d updates, %0d cancelled", lpt_model_kalman_counter(kal_now(), 5),
                 lpt_model_kalman_counter(kal_now(), 6)));
  if (lpt_model_kalman_counter(kal_now(), 5) < 20) fail("dense traffic gave fewer than 20 filter updates");
`endif
  collect_records();
  stream_expect_drops("dense traffic end", drops);
  if (ready_permille > 0 && drops == 0)
    fail($sformatf("dense traffic: no record dropped at %0d permille tready", ready_permille));
endtask

// a filter register write aimed so that its acknowledge cycle is target, from the delay of the last one
task automatic kal_aimed_write(input string name, input logic [31:0] value, input longint target,
                               inout longint delay, output longint ack);
  int id;
  logic [1:0] resp;
  longint posted;
  while (cycle < target - delay) @(posedge clk);
  posted = cycle;
  id = u_axil.post_write(reg_addr("kalman", name), value);
  u_axil.wait_write(id, resp);
  if (resp !== 2'b00) fail($sformatf("aimed write of %s answered %b", name, resp));
  // the handshake is the later of AW and W, and the unit acknowledges three cycles after it
  ack = ((u_axil.aw_cycle_taken[id] > u_axil.w_cycle_taken[id]) ? u_axil.aw_cycle_taken[id]
                                                                  : u_axil.w_cycle_taken[id]) + 3;
  delay = ack - posted;
endtask

// host writes on the boundaries of an update: R at s and s + 1, init at s - 1 and s and at u and u + 1,
// capture at u and u + 1, each outcome against the model
task automatic test_kalman_host_timing();
  string kinds[4] = '{"R_OBS at the start", "init at the start", "init at the write", "capture at the write"};
  int first[4] = '{0, -1, KalUpdateCycles - 1, KalUpdateCycles - 1};
  longint delay = 4;
  int drops;
  kal_start();
  for (int kind = 0; kind < 4; kind++)
    for (int want = first[kind]; want <= first[kind] + 1; want++) begin
      bit hit = 0;
      for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
        lpt_tb_frame f;
        longint t;
        longint start;
        longint ack;
        int guard = 0;
        string what = $sformatf("%s, offset %0d", kinds[kind], want);
        kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
        kal_init(0, kal_ticks(-3), 0, kal_ticks(4), 0, 0);
        // staging for the init under test, a different state
        begin
          logic [95:0] values[5] = '{kal_ticks(9), 96'sd1 <<< 70, kal_ticks(2), 96'sd1 <<< 60, 96'sd1 <<< 52};
          string names[5] = '{"LEVEL", "DRIFT", "P00", "P01", "P11"};
          for (int k = 0; k < 5; k++)
            for (int w = 0; w < 3; w++)
              reg_write("kalman", $sformatf("STAGE_%s_W%0d", names[k], w), values[k][32*w+:32]);
        end
        reg_write("kalman", "FREEZE", 0);
        kal_wait_idle();
        send_feed(FutPort, '{futures(0, 1004, 50)});
        f = sent_feed[sent_feed.size() - 1];
        wait_frame_start(f);
        while (f.block_cycle[1 + f.price_end[0] / 8] < 0 && guard++ < 200) @(posedge clk);
        t = f.byte_cycle(f.price_end[0]);
        // a short frame has its verdict before the capture in t + 24, so the update starts in t + 25
        start = t + 25;
        if (kind >= 2) begin
          while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
          if (kal_model_value(0, 3) >= 0) start = kal_model_value(0, 3);
        end
        case (kind)
          0: kal_aimed_write("C0_R_OBS", 32'h0000_1000, start + want, delay, ack);
          1, 2: kal_aimed_write("CMD", {22'h0, 2'd1, 5'h0, 3'd0}, start + want, delay, ack);
          default: kal_aimed_write("CMD", {22'h0, 2'd2, 5'h0, 3'd0}, start + want, delay, ack);
        endcase
        // the start cycle the model gives, also for an update that the write cancelled
        if (kind < 2) begin
          guard = 0;
          while (kal_model_value(0, 3) < 0 && guard++ < 200) @(posedge clk);
          if (kal_model_value(0, 3) >= 0) start = kal_model_value(0, 3);
          else fail($sformatf("%s: no update running after the write", what));
        end
        wait_serdes_idle(FutPort);
        kal_wait_idle();
        kal_expect_basis(0, what);
        kal_expect_last(0, what);
        kal_expect_counters(what);
        if (kind == 3) kal_expect_capture(0, what);
        else kal_expect_state(0, what);
        hit = (ack - start == want);
        note($sformatf("%s: acknowledged in cycle %0d, update start %0d", what, ack, start));
      end
      if (!hit) fail($sformatf("host timing: %s never acknowledged at the aimed cycle", kinds[kind]));
    end
  collect_records();
  stream_expect_drops("host timing", drops);
endtask

// contract set-up of the review tests: books two-sided, observations taken from here on
task automatic kal_review_setup(input int contracts);
  feed_msg_t book[$];
  kal_start();
  kal_add_contracts(contracts);
  for (int c = 1; c < contracts; c++) begin
    book.push_back(trade_futures(FutId + 32'(16 * c), 0, 1000 + c, 50));
    book.push_back(trade_futures(FutId + 32'(16 * c), 1, 1010 + c, 40));
  end
  if (book.size() > 0) review_send(FutPort, book);
  for (int c = 0; c < contracts; c++) begin
    kal_params(c, 32'h0001_0000, 32'h0000_0100, 32'h0100_0000);
    kal_init(c, kal_ticks(-1 - c), 0, kal_ticks(4), 96'sd1 <<< 60, 96'sd1 <<< 52);
  end
  reg_write("kalman", "FREEZE", 0);
endtask

// the end of a review test: every contract against the model
task automatic kal_review_check(input int contracts, input string what);
  int drops;
  for (int q = 0; q < NumPorts; q++) wait_serdes_idle(q);
  kal_wait_idle();
  for (int c = 0; c < contracts; c++) begin
    kal_expect_basis(c, $sformatf("%s, contract %0d", what, c));
    kal_expect_last(c, $sformatf("%s, contract %0d", what, c));
  end
  kal_expect_counters(what);
  for (int c = 0; c < contracts; c++) kal_expect_state(c, $sformatf("%s, contract %0d", what, c));
  collect_records();
  stream_expect_drops(what, drops);
endtask

// FR-1: long frames back to back, each observing four contracts in its first blocks
// four updates take about one frame, so the engine reaches contract 0 at every point of a frame, mostly while
// its newest observation still waits for its verdict
task automatic test_review_fr1_ready_slot();
  int contracts = (Cfg.NumContracts < 4) ? Cfg.NumContracts : 4;
  int frames = 16;
  int starts = 0;
  int starts_waiting = 0;
  longint last_start = -1;
  longint updates;
  logic signed [63:0] first_basis;
  logic signed [63:0] value;
  lpt_tb_frame stream[$];
  kal_review_setup(contracts);
  kal_read_basis(0, first_basis);
  updates = kal_model_counter(5);

  for (int k = 0; k < frames; k++) begin
    feed_msg_t msgs[$];
    for (int c = 0; c < contracts; c++)
      msgs.push_back(trade_futures(FutId + 32'(16 * c), 0, 1001 + c + k % 5, 50));
    for (int i = 0; i < 32; i++) msgs.push_back(filler(40));
    send_feed(FutPort, msgs);
    stream.push_back(sent_feed[sent_feed.size() - 1]);
  end

  // contract 0's starts, and whether a newer observation was waiting for its verdict at each
  while (!serdes[FutPort].idle()) begin
    longint s = kal_model_value(0, 3);
    if (s >= 0 && s != last_start) begin
      last_start = s;
      starts++;
`ifdef TB_MODEL
      if (lpt_model_kalman_obs_status(kal_now(), 0) & 1) starts_waiting++;
`endif
    end
    @(posedge clk);
  end
  note($sformatf("FR-1: %0d frames of %0d blocks, %0d cycles apart, %0d updates of contract 0, %0d of them with a newer observation waiting",
                 frames, stream[1].num_blocks(), stream[2].start_cycle() - stream[1].start_cycle(), starts,
                 starts_waiting));
  kal_review_check(contracts, "FR-1");
  if (starts < 2) fail($sformatf("FR-1: %0d updates of contract 0 during %0d frames", starts, frames));
  if (starts_waiting < 2) fail($sformatf("FR-1: %0d updates of contract 0 started while a newer observation waited",
                                         starts_waiting));
  if (kal_model_counter(5) - updates < frames / 2)
    fail($sformatf("FR-1: %0d updates for %0d frames", kal_model_counter(5) - updates, frames));
  kal_read_basis(0, value);
  if (value === first_basis) fail($sformatf("FR-1: basis of contract 0 stayed at %0d", value));
endtask

// FR-2: contract 0 observed every 100 ns while the engine works through the other contracts
// the newest observation replaces the older ones in the ready slot, and its interval runs from the one applied last
task automatic test_review_fr2_coalesced_interval();
  int contracts = Cfg.NumContracts;
  int sent = 0;
  longint s0;
  longint next_start;
  longint push;
  longint expected_ns;
  longint updates;
  logic [31:0] interval;
  lpt_tb_frame first;
  lpt_tb_frame newest;
  feed_msg_t others[$];
  int guard = 0;
  kal_review_setup(contracts);
  kal_observe(1004);
  kal_checkpoint(0, "FR-2 first update");
  updates = kal_model_counter(5);

  // contract 0 at 0 ns, then every other contract in a frame that starts after its capture, so that they
  // become ready while contract 0 is updated
  send_feed(FutPort, '{futures(0, 1003, 50)});
  first = sent_feed[sent_feed.size() - 1];
  while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
  s0 = kal_model_value(0, 3);
  if (s0 < 0) begin
    fail("FR-2: no update of contract 0 started");
    return;
  end
  for (int c = 1; c < contracts; c++) others.push_back(trade_futures(FutId + 32'(16 * c), 0, 1003 + c, 50));
  if (others.size() > 0) send_feed(FutPort, others);
  // contract 0 comes round again after every other contract, so the last observation must be ready
  // well before that
  next_start = s0 + longint'(KalUpdateCycles) * contracts;

  // one observation every 100 ns from the first frame's start, up to 1,300 ns
  for (int k = 1; k <= 13; k++) begin
    push = first.start_cycle() + longint'($ceil(100.0 * k / ClockPeriodNs)) - 2;
    if (push + 60 > next_start) break;
    while (cycle < push) @(posedge clk);
    send_feed(FutPort, '{futures(0, 1004 + k % 3, 50)});
    newest = sent_feed[sent_feed.size() - 1];
    sent++;
  end
  wait_serdes_idle(FutPort);
  kal_review_check(contracts, "FR-2");

  reg_read("kalman", "C0_INTERVAL", interval);
  expected_ns = longint'((newest.start_cycle() - first.start_cycle()) * ClockPeriodNs);
  note($sformatf("FR-2: %0d observations from %0d ns to %0d ns, interval %0d ns, model %0d ns", sent + 1, 0,
                 expected_ns, interval, kal_model_value(0, 1)));
  if (sent < 4) fail($sformatf("FR-2: only %0d observations fitted while the engine was busy", sent));
  if (kal_model_counter(5) - updates != contracts + 1)
    fail($sformatf("FR-2: %0d updates, expected %0d", kal_model_counter(5) - updates, contracts + 1));
  if (longint'(interval) < expected_ns - 4 || longint'(interval) > expected_ns + 4)
    fail($sformatf("FR-2: interval %0d ns, the frames start %0d ns apart", interval, expected_ns));
endtask

// FR-3: an initialization 20 cycles into the update of its own contract cancels the write-back, and a capture
// taken during an update reads back as one state while later updates write
task automatic test_review_fr3_init_read();
  int contracts = (Cfg.NumContracts < 4) ? Cfg.NumContracts : 4;
  longint delay = 4;
  longint ack = 0;
  longint s = -1;
  logic signed [63:0] value;
  logic [31:0] word;
  logic [95:0] staged[5] = '{kal_ticks(9), 96'sd1 <<< 70, kal_ticks(2), 96'sd1 <<< 60, 96'sd1 <<< 52};
  string names[5] = '{"LEVEL", "DRIFT", "P00", "P01", "P11"};
  kal_review_setup(contracts);
  kal_observe(1004);
  kal_checkpoint(0, "FR-3 first update");

  // initialization aimed at s + 20 of contract 0's update
  for (int attempt = 0; attempt < 4 && ack - s != 20; attempt++) begin
    int guard = 0;
    for (int k = 0; k < 5; k++)
      for (int w = 0; w < 3; w++) reg_write("kalman", $sformatf("STAGE_%s_W%0d", names[k], w), staged[k][32*w+:32]);
    kal_wait_idle();
    send_feed(FutPort, '{futures(0, 1008 - attempt, 50)});
    while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
    s = kal_model_value(0, 3);
    if (s < 0) begin
      fail("FR-3: no update of contract 0 started");
      return;
    end
    kal_aimed_write("CMD", {22'h0, 2'd1, 5'h0, 3'd0}, s + 20, delay, ack);
    kal_wait_idle();
    kal_expect_basis(0, "FR-3 init in the update");
    kal_expect_counters("FR-3 init in the update");
    kal_expect_state(0, "FR-3 init in the update");
    note($sformatf("FR-3: initialization acknowledged %0d cycles into the update", ack - s));
  end
  if (ack - s != 20) fail($sformatf("FR-3: initialization never acknowledged 20 cycles into the update"));
  kal_read_basis(0, value);
  if (value !== (64'sd9 <<< 16)) fail($sformatf("FR-3: basis %0d after the cancelled update, 9 ticks staged", value));
  reg_read("kalman", "CANCELLED", word);
  if (word == 0) fail("FR-3: no update cancelled");

  // the first update after the initialization has an interval of zero
  kal_observe(1006);
  kal_checkpoint(0, "FR-3 update after the init");
  reg_read("kalman", "C0_INTERVAL", word);
  if (word !== 0) fail($sformatf("FR-3: interval %0d after the initialization", word));

  // capture 20 cycles into an update of contract 0, read out on both sides of its write-back while the
  // updates of the other contracts follow
  begin
    feed_msg_t msgs[$];
    logic [95:0] prior[5];
    logic [95:0] later[5];
    logic [95:0] expected[5];
    logic [95:0] seen[5];
    longint u;
    longint before_write = -1;
    longint after_write = -1;
    int guard = 0;
    int differ = 0;
    kal_wait_idle();
    for (int k = 0; k < 5; k++) prior[k] = kal_model_word96(0, k);
    for (int c = 0; c < contracts; c++) msgs.push_back(trade_futures(FutId + 32'(16 * c), 0, 1007 - c, 50));
    send_feed(FutPort, msgs);
    while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
    s = kal_model_value(0, 3);
    if (s < 0) begin
      fail("FR-3: no update of contract 0 started for the capture");
      return;
    end
    u = s + KalUpdateCycles - 1;
    kal_aimed_write("CMD", {22'h0, 2'd2, 5'h0, 3'd0}, s + 20, delay, ack);
    repeat (3) @(posedge clk);
    for (int k = 0; k < 5; k++) expected[k] = kal_model_word96(0, 5 + k);
    for (int w = 0; w < NumKalWords; w++) begin
      logic [31:0] low;
      longint posted;
      longint answered;
      if (after_write < 0 && (cycle >= u - 10 || w == 8)) begin
        while (cycle <= u + 1) @(posedge clk);
        after_write = cycle;
      end
      posted = cycle;
      reg_read("kalman", $sformatf("CAPTURE_%s_W%0d", names[w / 3], w % 3), low);
      answered = cycle;
      if (answered < u) before_write = answered;
      seen[w / 3][32*(w%3)+:32] = low;
    end
    for (int k = 0; k < 5; k++) later[k] = kal_model_word96(0, k);
    for (int k = 0; k < 5; k++) begin
      if (seen[k] !== expected[k])
        fail($sformatf("FR-3: captured %s %h, model %h", names[k], seen[k], expected[k]));
      if (expected[k] !== prior[k])
        fail($sformatf("FR-3: model captured %s %h, the state before the update was %h", names[k], expected[k],
                       prior[k]));
      if (later[k] !== prior[k]) differ++;
    end
    note($sformatf("FR-3: capture acknowledged %0d cycles into the update, words read until %0d and from %0d, write-back in %0d, %0d of 5 values changed by it",
                   ack - s, before_write - s, after_write - s, u - s, differ));
    if (before_write < 0 || after_write < 0) fail("FR-3: the capture read-back did not span the write-back");
    if (differ < 3) fail($sformatf("FR-3: only %0d state values changed, a torn read would not show", differ));
    send_feed(FutPort, '{futures(0, 1002, 50)});
    kal_review_check(contracts, "FR-3 capture");
  end
endtask

// FR-4: a cash frame with a bad FCS moves the index term
// the futures observation taken while it is open is discarded at its verdict, and none while its fault holds
task automatic test_review_fr4_bad_cash();
  obs_counts_t base;
  logic signed [63:0] held;
  logic signed [63:0] after;
  logic [31:0] updates;
  logic [31:0] updates_after;
  lpt_tb_frame bad_frame;
  feed_msg_t msgs[$];
  kal_review_setup(1);
  reg_write("decoder", "MASK_0", 32'h01, 0);
  clear_fault(0, 0);
  kal_observe(1004);
  kal_checkpoint(0, "FR-4 first update");
  kal_read_basis(0, held);
  read_obs_counts(base);
  reg_read("kalman", "UPDATES", updates);

  // the index term moves by 40 ticks with the bad price, the futures observation comes while the frame is open
  msgs.push_back(cash(CashIdA, 540));
  for (int i = 0; i < 30; i++) msgs.push_back(filler(40));
  send_feed(0, msgs, 0, 0, 1);
  bad_frame = sent_feed[sent_feed.size() - 1];
  feed_seq[0] -= msgs.size();
  wait_frame_start(bad_frame);
  while (cycle < bad_frame.byte_cycle(bad_frame.price_end[0]) + 10) @(posedge clk);
  send_feed(FutPort, '{futures(0, 1006, 50)});
  wait_serdes_idle(FutPort);
  if (bad_frame.sent) fail("FR-4: the cash frame ended before the futures observation");
  wait_serdes_idle(0);
  repeat (60) @(posedge clk);
  expect_fault(0, 0, 1, "FR-4 bad cash frame");
  expect_obs_delta(base, 1, 1, 0, 0, "FR-4 observation behind the bad cash frame");

  // good futures frames while the fault holds
  read_obs_counts(base);
  review_send(FutPort, '{futures(0, 1007, 50)});
  review_send(FutPort, '{futures(0, 1002, 50), futures(1, 1012, 40)});
  expect_obs_delta(base, 0, 0, 0, 0, "FR-4 fault set");
  kal_checkpoint(0, "FR-4 fault set");
  kal_read_basis(0, after);
  reg_read("kalman", "UPDATES", updates_after);
  if (after !== held) fail($sformatf("FR-4: basis moved from %0d to %0d", held, after));
  if (updates_after != updates) fail($sformatf("FR-4: %0d updates from the faulted channel", updates_after - updates));

  // the host reloads the price and clears the fault: the basis is the one before, and the next update is good
  estimator_price(0, SlotA, 500);
  clear_fault(0, 0);
  expect_fault(0, 0, 0, "FR-4 cleared");
  kal_expect_basis(0, "FR-4 after the reload");
  read_obs_counts(base);
  review_send(FutPort, '{futures(0, 1004, 50), futures(1, 1010, 40)});
  expect_obs_delta(base, 2, 0, 0, 2, "FR-4 after the reload");
  expect_ready_value(observation_value(1004, 1010, 1005), "FR-4 after the reload");
  kal_review_check(1, "FR-4 end");
endtask
