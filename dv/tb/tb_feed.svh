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

// host release of a client order ID, staged low word first
task automatic release_order(input logic [63:0] id);
  reg_write("risk", "RELEASE_LO", id[31:0]);
  reg_write("risk", "RELEASE_HI", id[63:32]);
endtask

// order ID of the newest order sent from an entry
function automatic logic [63:0] entry_order_id(input int entry);
  for (int i = tx_decoder[FutPort].frames.size() - 1; i >= 0; i--) begin
    logic [63:0] id = frame_order_id(tx_decoder[FutPort].frames[i]);
    if (id[5:0] == 6'(entry)) return id;
  end
  fail($sformatf("no order sent from entry %0d", entry));
  return '1;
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

task automatic expect_free(input logic [63:0] expected, input string what);
  logic [31:0] low;
  logic [31:0] high;
  reg_read("risk", "FREE_LO", low);
  reg_read("risk", "FREE_HI", high);
  if ({high, low} !== expected) fail($sformatf("%s: free mask %h, expected %h", what, {high, low}, expected));
endtask

// order report fields of the last order on port 2
function automatic bit last_report(output lpt_tb_axis_record r, input string what);
  if (!find_report(frame_order_id(last_order()), r)) begin
    fail($sformatf("%s: no report of the last order", what));
    return 0;
  end
  return 1;
endfunction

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

// RR-1: a bad port 0 frame whose price is in the observation discards it, wherever its verdict falls
task automatic review_rr1_round(input int distance, input bit bad, input int bid, inout longint lag,
                                output int seen_distance);
  feed_msg_t msgs[$];
  feed_msg_t fut_msgs[$];
  lpt_tb_frame cash_frame;
  lpt_tb_frame fut_frame;
  longint push;
  longint target;
  longint t;
  longint n;
  obs_counts_t base;
  logic [31:0] updates;
  logic [31:0] updates_after;
  logic signed [63:0] held;
  logic signed [63:0] after;
  string what;

  kal_wait_idle();
  kal_read_basis(0, held);
  read_obs_counts(base);
  reg_read("kalman", "UPDATES", updates);

  // four fillers put the terminate 21 blocks after the price block
  msgs.push_back(cash(CashIdA, 900));
  for (int i = 0; i < 4; i++) msgs.push_back(filler(40));
  fut_msgs.push_back(futures(0, bid, 50));
  @(posedge clk);
  send_feed(0, msgs, 0, 0, bad);
  cash_frame = sent_feed[sent_feed.size() - 1];
  if (bad) feed_seq[0] -= msgs.size();
  fut_frame = make_feed_frame(FutPort, fut_msgs);
  wait_frame_start(cash_frame);

  // futures price block at n - distance
  n = cash_frame.block_cycle[0] + cash_frame.num_blocks() - 1;
  target = n - distance - (1 + fut_frame.price_end[0] / 8);
  while (cycle < target - lag) @(posedge clk);
  push = cycle;
  serdes[FutPort].push(fut_frame);
  sent_feed.push_back(fut_frame);
  sent_msgs.push_back(fut_msgs);
  wait_serdes_idle(0);
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  lag = fut_frame.block_cycle[0] - push;

  t = fut_frame.byte_cycle(fut_frame.price_end[0]);
  seen_distance = int'(cash_frame.end_cycle() - t);
  what = $sformatf("RR-1 %s port 0 frame, terminate at t + %0d", bad ? "bad" : "good", seen_distance);
  if (cash_frame.byte_cycle(cash_frame.price_end[0]) > t)
    fail($sformatf("%s: port 0 price in cycle %0d after the futures trigger %0d", what,
                   cash_frame.byte_cycle(cash_frame.price_end[0]), t));

  kal_wait_idle();
  kal_expect_basis(0, what);
  kal_expect_counters(what);
  kal_read_basis(0, after);
  reg_read("kalman", "UPDATES", updates_after);
  if (bad) begin
    // the decision at t + 18 sees the fault of a verdict applied by then, so the observation is not taken
    int taken = (seen_distance >= 10) ? 1 : 0;
    expect_obs_delta(base, taken, taken, 0, 0, what);
    if (after !== held) fail($sformatf("%s: basis moved from %0d to %0d", what, held, after));
    if (updates_after != updates) fail($sformatf("%s: %0d updates", what, updates_after - updates));
  end else begin
    expect_obs_delta(base, 1, 0, 0, 1, what);
    if (updates_after != updates + 1) fail($sformatf("%s: %0d updates, expected one", what, updates_after - updates));
    if (after === held) fail($sformatf("%s: basis stayed at %0d after the update", what, held));
  end
  note($sformatf("%s: basis %0d before, %0d after", what, held, after));

  // reload the price and clear the fault for the next round
  estimator_price(0, SlotA, 500);
  if (bad) begin
    expect_fault(0, 0, 1, what);
    clear_fault(0, 0);
    expect_fault(0, 0, 0, {what, ", cleared"});
  end
endtask

task automatic test_review_rr1_observation_window();
  longint lag = 1;
  int seen;
  bit covered[int];
  kal_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  clear_fault(0, 0);
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, kal_ticks(2), 0, kal_ticks(4), 0, 0);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1002);
  kal_checkpoint(0, "RR-1 first update");

  // control: the same frame with a good fcs moves the basis
  review_rr1_round(12, 0, 1001, lag, seen);
  kal_init(0, kal_ticks(2), 0, kal_ticks(4), 0, 0);

  for (int distance = 8; distance <= 18; distance++)
    for (int attempt = 0; attempt < 3 && !covered.exists(distance); attempt++) begin
      review_rr1_round(distance, 1, 998 + distance % 5, lag, seen);
      covered[seen] = 1;
    end
  for (int distance = 8; distance <= 18; distance++)
    if (!covered.exists(distance)) fail($sformatf("RR-1: no round with the terminate at t + %0d", distance));
  collect_records();
  note($sformatf("RR-1 observation window checks done, %0d positions", covered.size()));
endtask
