// one frame, sent and settled. A bad frame gives back its sequence numbers, because the decoder restores them.
task automatic review_send(input int port, input feed_msg_t msgs[$], input bit bad_fcs = 0,
                           input int settle = 80);
  send_feed(port, msgs, 0, 0, bad_fcs);
  if (bad_fcs) feed_seq[port] -= msgs.size();
  wait_serdes_idle(port);
  repeat (settle) @(posedge clk);
endtask

task automatic review_gap(input int port, input feed_msg_t msgs[$], input int skipped);
  feed_seq[port] += skipped;
  review_send(port, msgs);
endtask

// trading set-up of the order tests, with or without the opening book
task automatic review_start(input bit opening_book = 1);
  model_compare = 1;
  start_engine();
  for (int p = 0; p < NumPorts; p++) serdes_start(p, 0);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  setup_trading(0, 0);
  u_axis.ready_permille = 700;
  if (opening_book) review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
endtask

task automatic wait_frame_start(input lpt_tb_frame f, input int limit = 2000);
  int guard = 0;
  while (f.block_cycle[0] < 0 && guard < limit) begin
    @(posedge clk);
    guard++;
  end
  if (guard == limit) fail("frame never started on the serdes");
endtask

// order frames on port 2
function automatic int orders_seen();
  return tx_decoder[FutPort].frames.size();
endfunction

function automatic lpt_tb_tx_frame last_order();
  return tx_decoder[FutPort].frames[tx_decoder[FutPort].frames.size() - 1];
endfunction

function automatic logic [63:0] frame_order_id(input lpt_tb_tx_frame f);
  logic [63:0] id = '0;
  for (int b = 0; b < 8; b++) if (f.data.size() > OffOrderId + b) id[8*b+:8] = f.data[OffOrderId + b];
  return id;
endfunction

function automatic int frame_price(input lpt_tb_tx_frame f);
  logic [31:0] price = '0;
  for (int b = 0; b < 4; b++) if (f.data.size() > OffPrice + b) price[8*b+:8] = f.data[OffPrice + b];
  return int'(price);
endfunction

function automatic void expect_no_order(input int base, input string what);
  if (orders_seen() != base)
    fail($sformatf("%s: %0d orders on port 2, expected none", what, orders_seen() - base));
endfunction

function automatic void expect_one_order(input int base, input int side, input int price, input string what);
  lpt_tb_tx_frame f;
  if (orders_seen() != base + 1) begin
    fail($sformatf("%s: %0d orders on port 2, expected one", what, orders_seen() - base));
    return;
  end
  f = last_order();
  if (f.data.size() <= OffQty + 3) begin
    fail($sformatf("%s: order frame of %0d bytes", what, f.data.size()));
    return;
  end
  if (f.fcs != FcsGood) fail($sformatf("%s: order fcs %s", what, f.fcs.name()));
  if (f.data[OffSide] != side || frame_price(f) != price)
    fail($sformatf("%s: order side %0d price %0d, expected side %0d price %0d", what, f.data[OffSide],
                   frame_price(f), side, price));
endfunction

// order report of a client order ID
function automatic bit find_report(input logic [63:0] id, output lpt_tb_axis_record r);
  collect_records();
  foreach (u_axis.records[i])
    if (u_axis.records[i].beats[0][7:0] == 8'h02 && u_axis.records[i].beats.size() == 14
        && u_axis.records[i].beats[1] == id) begin
      r = u_axis.records[i];
      return 1;
    end
  return 0;
endfunction

// register helpers
task automatic expect_book(input int bid_px, input int bid_sz, input int ask_px, input int ask_sz,
                           input string what);
  logic [31:0] seen[4];
  reg_read("book", "C0_BID_PX", seen[0]);
  reg_read("book", "C0_BID_SZ", seen[1]);
  reg_read("book", "C0_ASK_PX", seen[2]);
  reg_read("book", "C0_ASK_SZ", seen[3]);
  if (seen[0] != 32'(bid_px) || seen[1] != 32'(bid_sz) || seen[2] != 32'(ask_px) || seen[3] != 32'(ask_sz))
    fail($sformatf("%s: book %0d x %0d / %0d x %0d, expected %0d x %0d / %0d x %0d", what, $signed(seen[0]),
                   seen[1], $signed(seen[2]), seen[3], bid_px, bid_sz, ask_px, ask_sz));
endtask

task automatic read_fault_count(input int port, input int channel, output logic [7:0] count);
  logic [31:0] counts;
  reg_read("decoder", $sformatf("FAULT_COUNT_%0d", channel / 4), counts, port);
  count = counts[8*(channel%4)+:8];
endtask

task automatic clear_with_count(input int port, input int channel, input logic [7:0] count);
  reg_write("decoder", "FAULT_CLEAR", {16'h0, count, 4'h0, 4'(channel)}, port);
endtask

task automatic expect_fault(input int port, input int channel, input bit expected, input string what);
  logic [31:0] fault;
  reg_read("decoder", "FAULT", fault, port);
  if (fault[channel] !== expected)
    fail($sformatf("%s: fault of port %0d channel %0d is %b, expected %b", what, port, channel, fault[channel],
                   expected));
endtask

task automatic read_counter(input string unit, input string name, output logic [31:0] value,
                            input int inst_no = 0);
  reg_read(unit, name, value, inst_no);
endtask

// filter observation counters
typedef struct {
  logic [31:0] taken;
  logic [31:0] discarded;
  logic [31:0] replaced;
  logic [31:0] ready;
  logic [31:0] frozen;
  logic [31:0] sent;
} obs_counts_t;

task automatic read_obs_counts(output obs_counts_t c);
  reg_read("kalman", "TAKEN", c.taken);
  reg_read("kalman", "DISCARDED", c.discarded);
  reg_read("kalman", "REPLACED", c.replaced);
  reg_read("kalman", "READY", c.ready);
  reg_read("kalman", "FROZEN_DROPS", c.frozen);
  reg_read("decision", "OBSERVATIONS", c.sent);
endtask

task automatic expect_obs_delta(input obs_counts_t base, input int taken, input int discarded,
                                input int replaced, input int ready, input string what);
  obs_counts_t now;
  read_obs_counts(now);
  if (now.sent - base.sent != 32'(taken) || now.taken - base.taken != 32'(taken)
      || now.discarded - base.discarded != 32'(discarded) || now.replaced - base.replaced != 32'(replaced)
      || now.ready - base.ready != 32'(ready) || now.frozen != base.frozen)
    fail($sformatf({"%s: observations sent %0d taken %0d discarded %0d replaced %0d ready %0d frozen %0d, ",
                    "expected %0d %0d %0d %0d %0d 0"}, what, now.sent - base.sent, now.taken - base.taken,
                   now.discarded - base.discarded, now.replaced - base.replaced, now.ready - base.ready,
                   now.frozen - base.frozen, taken, taken, discarded, replaced, ready));
endtask

// mid minus index term, signed Q48.16, for ratio 1.0 and shift 0
function automatic logic [63:0] observation_value(input int bid, input int ask, input int index_ticks);
  return 64'(longint'(bid + ask) * 32768 - longint'(index_ticks) * 65536);
endfunction

// the update engine takes a ready observation at once, so the slot is empty again and the READY_ registers
// keep its value, and the update it gave must match the model's
task automatic expect_ready_value(input logic [63:0] expected, input string what);
  logic [31:0] low;
  logic [31:0] high;
  reg_read("kalman", "C0_READY_VALUE_LO", low);
  reg_read("kalman", "C0_READY_VALUE_HI", high);
  if ({high, low} !== expected)
    fail($sformatf("%s: ready observation %0d, expected %0d", what, $signed({high, low}), $signed(expected)));
  kal_wait_idle();
  kal_expect_last(0, what);
  kal_expect_counters(what);
endtask

// SR-1: no observation while the index or futures channel is faulted, and every open frame is waited for
task automatic test_review_sr1_observation();
  obs_counts_t base;
  logic [31:0] status;
  lpt_tb_frame open;
  review_start();
  read_obs_counts(base);
  if (base.frozen != 1 || base.taken != 0)
    fail($sformatf("SR-1: opening book gave %0d frozen drops and %0d taken, expected 1 and 0", base.frozen,
                   base.taken));
  reg_write("kalman", "FREEZE", 0);
  reg_write("decoder", "MASK_0", 32'h01, 0);
  reg_write("decoder", "MASK_0", 32'h01, FutPort);
  clear_fault(0, 0);
  clear_fault(FutPort, 0);

  // both channels clear
  read_obs_counts(base);
  review_send(FutPort, '{futures(0, 990, 50)});
  expect_obs_delta(base, 1, 0, 0, 1, "SR-1 channels clear");
  expect_ready_value(observation_value(990, 1010, 1005), "SR-1 channels clear");

  // index channel faulted by a gap on port 0
  review_gap(0, '{cash(CashIdA, 500)}, 5);
  expect_fault(0, 0, 1, "SR-1 gap on the index channel");
  read_obs_counts(base);
  review_send(FutPort, '{futures(0, 991, 50)});
  expect_book(991, 50, 1010, 40, "SR-1 index channel faulted");
  expect_obs_delta(base, 0, 0, 0, 0, "SR-1 index channel faulted");
  estimator_price(0, SlotA, 500);
  clear_fault(0, 0);
  expect_fault(0, 0, 0, "SR-1 index channel cleared");
  read_obs_counts(base);
  review_send(FutPort, '{futures(0, 992, 50)});
  expect_obs_delta(base, 1, 0, 0, 1, "SR-1 index channel cleared");
  expect_ready_value(observation_value(992, 1010, 1005), "SR-1 index channel cleared");

  // futures channel faulted by a gap on port 2, then a two-sided book while it holds
  read_obs_counts(base);
  review_gap(FutPort, '{futures(0, 993, 50)}, 3);
  expect_fault(FutPort, 0, 1, "SR-1 gap on the futures channel");
  review_send(FutPort, '{futures(0, 994, 50), futures(1, 1010, 40)});
  expect_book(994, 50, 1010, 40, "SR-1 futures channel faulted");
  expect_obs_delta(base, 0, 0, 0, 0, "SR-1 futures channel faulted");
  clear_fault(FutPort, 0);
  read_obs_counts(base);
  review_send(FutPort, '{futures(0, 995, 50)});
  expect_obs_delta(base, 1, 0, 0, 1, "SR-1 futures channel cleared");
  expect_ready_value(observation_value(995, 1010, 1005), "SR-1 futures channel cleared");

  // a long frame open on port 1 at the capture: dropped when it fails, ready when it passes
  for (int round = 0; round < 2; round++) begin
    bit bad = (round == 0);
    feed_msg_t tail[$];
    string what = bad ? "SR-1 open port 1 frame bad" : "SR-1 open port 1 frame good";
    for (int i = 0; i < 30; i++) tail.push_back(filler(40));
    read_obs_counts(base);
    send_feed(1, tail, 0, 0, bad);
    open = sent_feed[sent_feed.size() - 1];
    if (bad) feed_seq[1] -= tail.size();
    wait_frame_start(open);
    repeat (10) @(posedge clk);
    send_feed(FutPort, '{futures(0, 996 + round, 50)});
    wait_serdes_idle(FutPort);
    repeat (40) @(posedge clk);
    reg_read("kalman", "C0_OBS_STATUS", status);
    if (open.sent) fail($sformatf("%s: the port 1 frame ended before the observation was read", what));
    if (status[0] !== 1'b1) fail($sformatf("%s: observation not pending while the port 1 frame is open", what));
    wait_serdes_idle(1);
    repeat (40) @(posedge clk);
    expect_obs_delta(base, 1, bad, 0, !bad, what);
    reg_read("kalman", "C0_OBS_STATUS", status);
    if (status[0] !== 1'b0) fail($sformatf("%s: observation still pending after the verdict", what));
    if (!bad) expect_ready_value(observation_value(997, 1010, 1005), what);
  end

  // two observations during one open frame: the older is replaced
  begin
    feed_msg_t tail[$];
    for (int i = 0; i < 34; i++) tail.push_back(filler(40));
    read_obs_counts(base);
    send_feed(1, tail);
    open = sent_feed[sent_feed.size() - 1];
    wait_frame_start(open);
    repeat (10) @(posedge clk);
    send_feed(FutPort, '{futures(0, 999, 50)});
    wait_serdes_idle(FutPort);
    repeat (5) @(posedge clk);
    send_feed(FutPort, '{futures(0, 1000, 50)});
    wait_serdes_idle(FutPort);
    repeat (40) @(posedge clk);
    reg_read("kalman", "C0_OBS_STATUS", status);
    if (open.sent) fail("SR-1 replace: the port 1 frame ended before the observations were read");
    if (status[0] !== 1'b1) fail("SR-1 replace: no observation pending while the port 1 frame is open");
    wait_serdes_idle(1);
    repeat (40) @(posedge clk);
    expect_obs_delta(base, 2, 0, 1, 1, "SR-1 replace");
    expect_ready_value(observation_value(1000, 1010, 1005), "SR-1 replace");
  end

  // own frame bad, with a tail long enough that the decision has not yet seen its fault
  begin
    feed_msg_t msgs[$];
    msgs.push_back(futures(0, 998, 50));
    for (int i = 0; i < 4; i++) msgs.push_back(filler(40));
    read_obs_counts(base);
    review_send(FutPort, msgs, 1);
    expect_obs_delta(base, 1, 1, 0, 0, "SR-1 own frame bad");
  end
  collect_records();
  note("SR-1 observation checks done");
endtask

// SR-4: a futures channel fault empties the contract's book, and trading waits for both sides and the clear
task automatic test_review_sr4_book_clear();
  logic [31:0] clears;
  int base;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, FutPort);
  clear_fault(FutPort, 0);
  expect_fault(FutPort, 0, 0, "SR-4 start");
  expect_book(1000, 50, 1010, 40, "SR-4 opening book");

  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "SR-4 before the fault");
  review_send(0, '{cash(CashIdA, 500)});

  // gap without a record of the contract
  reg_read("book", "CLEARS", clears);
  review_gap(FutPort, '{filler(24)}, 4);
  expect_fault(FutPort, 0, 1, "SR-4 gap");
  expect_book(0, 0, 0, 0, "SR-4 after a gap");
  reg_expect("book", "CLEARS", clears + 1);
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(base, "SR-4 empty book, fault set");

  // both sides again while the fault holds
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  expect_book(1000, 50, 1010, 40, "SR-4 rebuilt book");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(base, "SR-4 two-sided book, fault set");
  clear_fault(FutPort, 0);
  expect_fault(FutPort, 0, 0, "SR-4 clear");
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "SR-4 after the clear");
  review_send(0, '{cash(CashIdA, 500)});

  // bad frame with records of the contract: emptied after its last record
  begin
    feed_msg_t msgs[$];
    msgs.push_back(futures(0, 1001, 60));
    msgs.push_back(futures(1, 1009, 30));
    msgs.push_back(filler(40));
    review_send(FutPort, msgs, 1);
  end
  expect_fault(FutPort, 0, 1, "SR-4 bad frame");
  expect_book(0, 0, 0, 0, "SR-4 after a bad frame");
  clear_fault(FutPort, 0);
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(base, "SR-4 cleared, book empty");
  review_send(FutPort, '{futures(0, 1000, 50)});
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(base, "SR-4 cleared, bid only");
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_book(1000, 50, 1010, 40, "SR-4 both sides after the clear");
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "SR-4 both sides after the clear");
  review_send(0, '{cash(CashIdA, 500)});

  // gap packet with a record of the contract: the clear comes before that record
  review_gap(FutPort, '{futures(0, 1002, 50)}, 2);
  expect_fault(FutPort, 0, 1, "SR-4 gap with a record");
  expect_book(1002, 50, 0, 0, "SR-4 gap with a record");
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(base, "SR-4 gap with a record");
  clear_fault(FutPort, 0);
  review_send(FutPort, '{futures(1, 1010, 40)});
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "SR-4 gap with a record, then cleared");
  collect_records();
  note("SR-4 book clear checks done");
endtask

// SR-2: a clear carrying a count from before a second gap is ignored
task automatic test_review_sr2_clear_count();
  logic [7:0] count_read;
  logic [7:0] count_now;
  logic [31:0] suppressed;
  logic [31:0] value;
  int base;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  clear_fault(0, 0);
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "SR-2 before the gap");
  review_send(0, '{cash(CashIdA, 500)});

  // first gap, the host reads the count and reloads, a second gap arrives
  review_gap(0, '{cash(CashIdA, 500)}, 5);
  expect_fault(0, 0, 1, "SR-2 first gap");
  read_fault_count(0, 0, count_read);
  estimator_price(0, SlotA, 500);
  review_gap(0, '{cash(CashIdA, 500)}, 3);
  read_fault_count(0, 0, count_now);
  if (count_now != count_read + 8'd1)
    fail($sformatf("SR-2: fault count %0d after the second gap, %0d before", count_now, count_read));
  clear_with_count(0, 0, count_read);
  expect_fault(0, 0, 1, "SR-2 clear with the stale count");

  // blocked on both cash ports
  read_counter("decision", "SUPPRESSED", suppressed);
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  review_send(1, '{cash(CashIdB, 545)});
  review_send(1, '{cash(CashIdB, 505)});
  expect_no_order(base, "SR-2 after the stale clear");
  // the disabled contracts follow index 0 with zero thresholds, so each cash trigger counts them too
  read_counter("decision", "SUPPRESSED", value);
  if (value - suppressed != 2 + 4 * (Cfg.NumContracts - 1))
    fail($sformatf("SR-2: %0d blocked decisions, expected %0d", value - suppressed, 2 + 4 * (Cfg.NumContracts - 1)));

  // a count ahead of the channel is ignored too
  clear_with_count(0, 0, count_now + 8'd1);
  expect_fault(0, 0, 1, "SR-2 clear with a count ahead");

  // reload again and clear with the current count
  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_now);
  expect_fault(0, 0, 0, "SR-2 clear with the current count");
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "SR-2 after the good clear");
  collect_records();
  note("SR-2 clear count checks done");
endtask

// SR-5: loss of lock on port 0 between frames faults every channel of the port
task automatic test_review_sr5_link_loss();
  logic [31:0] value;
  int base;
  int guard;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  for (int channel = 0; channel < 16; channel++) clear_fault(0, channel);
  clear_fault(1, 0);
  clear_fault(FutPort, 0);
  reg_expect("decoder", "FAULT", 0, 0);

  // a futures trigger with an edge fires while the link is up
  review_send(FutPort, '{futures(0, 980, 50)});
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_one_order(base, 0, 993, "SR-5 link up");
  review_send(FutPort, '{futures(1, 1010, 40)});

  // invalid headers on idle blocks, no frame in flight
  base = orders_seen();
  if (!serdes[0].idle()) fail("SR-5: port 0 not idle before the lock loss");
  serdes[0].inject_bad_sh(24);
  guard = 0;
  do begin
    reg_read("pcs", "STATUS", value, 0);
    guard++;
  end while (value[0] !== 1'b0 && guard < 50);
  if (value[0] !== 1'b0) fail("SR-5: port 0 kept its lock");
  review_send(FutPort, '{futures(1, 992, 40)}, 0, 20);
  review_send(FutPort, '{futures(1, 1010, 40)}, 0, 20);
  wait_lock(0);
  repeat (50) @(posedge clk);
  reg_expect("pcs", "LOCK_LOSS_COUNT", 1, 0);
  reg_expect("mac", "BAD_LINK", 0, 0);
  reg_expect("decoder", "FAULT", 32'hFFFF, 0);
  expect_fault(1, 0, 0, "SR-5 port 1");
  expect_fault(FutPort, 0, 0, "SR-5 port 2");
  if (count_events(EvLinkDown, EvSrcPcs) != 1)
    fail($sformatf("SR-5: %0d link-down events of port 0", count_events(EvLinkDown, EvSrcPcs)));

  // the fault holds after relock
  review_send(FutPort, '{futures(1, 992, 40)});
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_no_order(base, "SR-5 port 0 faulted by the lock loss");

  clear_fault(0, 0);
  expect_fault(0, 0, 0, "SR-5 clear");
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_one_order(base, 0, 993, "SR-5 after the clear");
  review_send(FutPort, '{futures(1, 1010, 40)});

  // hi-BER on port 1 with lock kept
  reg_write("pcs", "HI_BER_TIMER", 32'd4000, 1);
  reg_write("decoder", "MASK_0", 32'h01, 1);
  for (int channel = 0; channel < 16; channel++) clear_fault(1, channel);
  reg_expect("decoder", "FAULT", 0, 1);
  base = orders_seen();
  for (int i = 0; i < 110; i++) begin
    serdes[1].inject_bad_sh(1);
    repeat (8) @(posedge clk);
  end
  reg_read("pcs", "STATUS", value, 1);
  if (value[1:0] !== 2'b11) fail($sformatf("SR-5: port 1 status %b, expected lock and hi-BER", value[1:0]));
  reg_expect("pcs", "LOCK_LOSS_COUNT", 0, 1);
  reg_expect("decoder", "FAULT", 32'hFFFF, 1);
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_no_order(base, "SR-5 port 1 faulted by hi-BER");
  collect_records();
  note("SR-5 link loss checks done");
endtask

// DR-5: start of day with a bid only, then a crossed book, then a good one
task automatic test_review_dr5_one_sided();
  obs_counts_t base;
  logic [31:0] suppressed;
  logic [31:0] value;
  int orders;
  review_start(0);
  reg_write("kalman", "FREEZE", 0);
  orders = orders_seen();
  read_obs_counts(base);
  read_counter("decision", "SUPPRESSED", suppressed);

  // first futures message of the day
  review_send(FutPort, '{futures(0, 1000, 50)});
  expect_book(1000, 50, 0, 0, "DR-5 bid only");
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 bid only");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 400)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(orders, "DR-5 bid only");

  // the empty ask reads as price zero, so each of the four evaluations above has a buy edge, and the
  // disabled contracts follow index 0 with zero thresholds, so each cash trigger counts them too
  read_counter("decision", "SUPPRESSED", value);
  if (value - suppressed != 4 + 3 * (Cfg.NumContracts - 1))
    fail($sformatf("DR-5: %0d blocked decisions on a one-sided book, expected %0d", value - suppressed,
                   4 + 3 * (Cfg.NumContracts - 1)));

  // ask at the bid, then below it
  review_send(FutPort, '{futures(1, 1000, 40)});
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 ask at the bid");
  review_send(FutPort, '{futures(1, 990, 40)});
  expect_book(1000, 50, 990, 40, "DR-5 crossed");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 crossed");
  expect_no_order(orders, "DR-5 crossed");

  // uncrossed: the first observation and the first order
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_obs_delta(base, 1, 0, 0, 1, "DR-5 two-sided");
  expect_ready_value(observation_value(1000, 1010, 1005), "DR-5 two-sided");
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(orders, 0, 1011, "DR-5 two-sided");
  review_send(0, '{cash(CashIdA, 500)});

  // ask emptied by a size of zero
  orders = orders_seen();
  read_obs_counts(base);
  review_send(FutPort, '{futures(1, 1010, 0)});
  expect_book(1000, 50, 0, 0, "DR-5 ask emptied");
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 ask emptied");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(orders, "DR-5 ask emptied");
  collect_records();
  note("DR-5 one-sided book checks done");
endtask

// DR-11: allocation from the free mask, the order ID of counter and entry, refusal only when full
task automatic review_fire(input int entry, input int counter, input string what);
  int base = orders_seen();
  lpt_tb_tx_frame f;
  logic [63:0] id;
  send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
  wait_serdes_idle(0);
  repeat (50) @(posedge clk);
  if (orders_seen() != base + 1) begin
    fail($sformatf("%s: %0d orders, expected one", what, orders_seen() - base));
    return;
  end
  f = last_order();
  id = frame_order_id(f);
  if (f.fcs != FcsGood) fail($sformatf("%s: order fcs %s", what, f.fcs.name()));
  if (id[5:0] != 6'(entry) || id[63:6] != 58'(counter))
    fail($sformatf("%s: order ID counter %0d entry %0d, expected %0d and %0d", what, id[63:6], id[5:0], counter,
                   entry));
endtask

task automatic expect_free(input logic [63:0] expected, input string what);
  logic [31:0] low;
  logic [31:0] high;
  reg_read("risk", "FREE_LO", low);
  reg_read("risk", "FREE_HI", high);
  if ({high, low} !== expected) fail($sformatf("%s: free mask %h, expected %h", what, {high, low}, expected));
endtask

task automatic test_review_dr11_allocation();
  int counter = 0;
  int base;
  logic [31:0] refused;
  logic [31:0] value;
  lpt_tb_axis_record r;
  review_start();

  for (int entry = 0; entry < 6; entry++) review_fire(entry, counter++, "DR-11 first orders");
  expect_free(~64'h3F, "DR-11 six resting orders");

  // the host releases two middle entries
  reg_write("risk", "RELEASE", 2);
  reg_write("risk", "RELEASE", 4);
  expect_free(~64'h2B, "DR-11 entries 2 and 4 released");
  reg_expect("risk", "HOST_RELEASED", 2);
  reg_expect("risk", "C0_OPEN_BUY_LO", 4 * Clip);
  review_fire(2, counter++, "DR-11 lowest free entry");
  review_fire(4, counter++, "DR-11 next free entry");
  for (int entry = 6; entry < 64; entry++) review_fire(entry, counter++, "DR-11 filling the table");
  expect_free(0, "DR-11 table full");
  if (!find_report(frame_order_id(last_order()), r)) fail("DR-11: no report of the last order");
  else if (r.beats[0][21:16] != 6'd63) fail($sformatf("DR-11: report names entry %0d, expected 63", r.beats[0][21:16]));

  // full table: refused with check 10 alone
  read_counter("risk", "REFUSED", refused);
  base = orders_seen();
  send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
  wait_serdes_idle(0);
  repeat (50) @(posedge clk);
  expect_no_order(base, "DR-11 table full");
  reg_expect("risk", "REFUSED", refused + 1);
  reg_read("risk", "LAST_REFUSE", value);
  if (value[7:0] != 10 || value[17:8] != 10'h200)
    fail($sformatf("DR-11: refusal code %0d failing checks %b, expected 10 alone", value[7:0], value[17:8]));
  if (count_events(EvRiskRefuse, EvSrcRisk) != 1)
    fail($sformatf("DR-11: %0d refusal events", count_events(EvRiskRefuse, EvSrcRisk)));

  // one release in the middle frees exactly that entry
  reg_write("risk", "RELEASE", 37);
  expect_free(64'(1) << 37, "DR-11 entry 37 released");
  review_fire(37, counter++, "DR-11 after a full table");
  expect_free(0, "DR-11 full again");
  reg_expect("risk", "ORDER_COUNT_LO", counter);
  reg_expect("risk", "C0_OPEN_BUY_LO", 64 * Clip);
  collect_records();
  note($sformatf("DR-11 allocation checks done, %0d orders", counter));
endtask

// DR-2: a bad frame that is not a trigger of the order leaves its FCS good and faults its own channel
task automatic test_review_dr2_other_frame();
  int base;
  lpt_tb_frame other;
  lpt_tb_tx_frame order;
  lpt_tb_axis_record r;
  logic [31:0] sent_before;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, 1);
  clear_fault(1, 0);
  expect_fault(1, 0, 0, "DR-2 start");

  for (int round = 0; round < 2; round++) begin
    feed_msg_t msgs[$];
    string what = (round == 0) ? "DR-2 verdict during the order" : "DR-2 verdict after the order";
    // port 1 updates index 0 early in a long frame that fails
    msgs.push_back(cash(CashIdB, 506));
    for (int i = 0; i < ((round == 0) ? 8 : 30); i++) msgs.push_back(filler(40));
    send_feed(1, msgs, 0, 0, 1);
    other = sent_feed[sent_feed.size() - 1];
    feed_seq[1] -= msgs.size();
    wait_frame_start(other);
    repeat (4) @(posedge clk);
    base = orders_seen();
    read_counter("order_tx", "SEND_PTR", sent_before);
    send_feed(0, '{cash(CashIdA, 540)});
    wait_serdes_idle(0);
    wait_serdes_idle(1);
    repeat (80) @(posedge clk);
    expect_one_order(base, 0, 1011, what);
    if (orders_seen() == base + 1) begin
      order = last_order();
      if (round == 0 && !(other.end_cycle() >= order.start_cycle && other.end_cycle() + 4 + longint'(VerdictDelay) < order.end_cycle))
        fail($sformatf("%s: port 1 frame ended in cycle %0d, outside the order (%0d to %0d)", what,
                       other.end_cycle(), order.start_cycle, order.end_cycle));
      if (round == 1 && other.end_cycle() <= order.end_cycle)
        fail($sformatf("%s: port 1 frame ended in cycle %0d, before the order ended", what, other.end_cycle()));
    end
    if (!find_report(frame_order_id(last_order()), r)) fail($sformatf("%s: no order report", what));
    else if (r.beats[0][15] || r.beats[6][52] !== 1'b1 || r.beats[7][52] !== 1'b0 || r.beats[8][52] !== 1'b0)
      fail($sformatf("%s: report fcs_inverted %0d, triggers %b%b%b, expected port 0 alone", what,
                     r.beats[0][15], r.beats[8][52], r.beats[7][52], r.beats[6][52]));
    reg_expect("order_tx", "ORDERS_POISONED", 0);
    reg_expect("order_tx", "SEND_PTR", sent_before + TcpPayloadLength);
    expect_fault(1, 0, 1, what);
    reg_expect("decoder", "CNT_BAD_VERDICTS", round + 1, 1);

    // the faulted channel blocks later fires on index 0
    base = orders_seen();
    review_send(0, '{cash(CashIdA, 500)});
    review_send(0, '{cash(CashIdA, 540)});
    review_send(0, '{cash(CashIdA, 500)});
    expect_no_order(base, {what, ", later fire"});
    estimator_price(1, SlotB, 505);
    clear_fault(1, 0);
    expect_fault(1, 0, 0, {what, ", clear"});
  end

  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "DR-2 after the clear");
  if (count_events(EvBadVerdict, EvSrcDecoder + 1) != 2)
    fail($sformatf("DR-2: %0d bad-verdict events of port 1", count_events(EvBadVerdict, EvSrcDecoder + 1)));
  collect_records();
  note("DR-2 other frame checks done");
endtask
