// cycle whose time of day matches an event stamp, searched from `from` on
function automatic longint stamp_cycle(input tod_ref_t seen, input longint read_cycle, input logic [31:0] ns,
                                       input logic [47:0] sec, input longint from, input int span = 400);
  logic [63:0] increment = {32'd2, 32'h8F5C_28F6};
  for (longint c = from; c < from + span; c++) begin
    tod_ref_t at = tod_advance(seen, increment, c - read_cycle);
    if (at.t[63:32] == ns && at.sec == sec) return c;
  end
  return -1;
endfunction

function automatic int find_event(input logic [7:0] code, input int from = 0);
  collect_records();
  for (int i = from; i < events_seen.size(); i++) if (events_seen[i].code == code) return i;
  return -1;
endfunction

localparam logic [7:0] ReleaseMismatchCode = 8'h33;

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
  release_order(entry_order_id(2));
  release_order(entry_order_id(4));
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
  release_order(entry_order_id(37));
  expect_free(64'(1) << 37, "DR-11 entry 37 released");
  review_fire(37, counter++, "DR-11 after a full table");
  expect_free(0, "DR-11 full again");
  reg_expect("risk", "ORDER_COUNT_LO", counter);
  reg_expect("risk", "C0_OPEN_BUY_LO", 64 * Clip);
  collect_records();
  note($sformatf("DR-11 allocation checks done, %0d orders", counter));
endtask

// CR-2: with refusals in every cycle around it, the kill event is stamped w + 2 after its acknowledge w
task automatic test_review_cr2_kill_bound();
  localparam int Messages = 12;
  tod_ref_t seen;
  longint read_cycle;
  feed_msg_t msgs[2][$];
  lpt_tb_frame frames[2];
  longint triggers[$];
  longint handshake;
  longint kill_cycle;
  int id;
  int k;
  logic [1:0] resp;
  review_start();
  reg_write("risk", "MAX_SIZE", 0);
  read_tod(seen, read_cycle);
  u_axis.ready_permille = 1000;

  // ports 0 and 1 take turns every cycle, the index swings 70 ticks each time, so every record fires
  for (int n = 0; n < Messages; n++) begin
    msgs[0].push_back(cash(CashIdA, 540 + 70 * n));
    msgs[1].push_back(cash(CashIdB, 435 - 70 * n));
  end
  send_feed(0, msgs[0]);
  frames[0] = sent_feed[sent_feed.size() - 1];
  @(posedge clk);
  send_feed(1, msgs[1]);
  frames[1] = sent_feed[sent_feed.size() - 1];
  wait_frame_start(frames[1]);
  wait_frame_start(frames[0]);
  for (int p = 0; p < 2; p++)
    foreach (frames[p].price_end[i]) triggers.push_back(frames[p].block_cycle[0] + 1 + frames[p].price_end[i] / 8);
  triggers.sort();
  foreach (triggers[i])
    if (i > 0 && triggers[i] != triggers[i-1] + 1)
      fail($sformatf("CR-2: triggers in cycles %0d and %0d, the test needs one in every cycle", triggers[i-1],
                     triggers[i]));

  // refusal events of trigger t are in t + 27, the kill event lands in the middle of the run
  handshake = triggers[0] + LatTotal - 2 + 8 - 5;
  while (cycle < handshake - 1) @(posedge clk);
  id = u_axil.post_write(reg_addr("risk", "CONTROL"), 32'h1);
  u_axil.wait_write(id, resp);
  if (u_axil.write_accept_cycle[id] != handshake)
    fail($sformatf("CR-2: kill handshake in cycle %0d, wanted %0d", u_axil.write_accept_cycle[id], handshake));
  handshake = u_axil.write_accept_cycle[id];
  wait_serdes_idle(0);
  wait_serdes_idle(1);
  repeat (300) @(posedge clk);

  k = find_event(EvKill);
  if (k < 0) begin
    fail("CR-2: no kill event");
    return;
  end
  kill_cycle = stamp_cycle(seen, read_cycle, events_seen[k].ns, events_seen[k].sec, handshake);
  // the write is acknowledged in w = handshake + 3, the event is on the risk gate's alert output in w + 2
  if (kill_cycle != handshake + 5)
    fail($sformatf("CR-2: kill event in cycle %0d, %0d cycles after its handshake, specified 5", kill_cycle,
                   kill_cycle - handshake));
  for (longint c = kill_cycle - 1; c <= kill_cycle + 1; c++) begin
    bit found = 0;
    foreach (events_seen[i])
      if (events_seen[i].code == EvRiskRefuse &&
          stamp_cycle(seen, read_cycle, events_seen[i].ns, events_seen[i].sec, c, 1) == c) found = 1;
    if (!found) fail($sformatf("CR-2: no refusal event in cycle %0d next to the kill", c));
  end
  $display("FIGURE kill_event_latency test review_cr2_kill_bound cycles_from_handshake %0d specified 5",
           kill_cycle - handshake);
endtask

// CR-4: a decoder table write under full-rate traffic is answered at once, so a kill behind it is not held
task automatic test_review_cr4_write_bound();
  tod_ref_t seen;
  longint read_cycle;
  longint table_handshake;
  longint table_done;
  longint kill_handshake;
  longint kill_cycle;
  longint expected;
  int table_id;
  int kill_id;
  int k;
  logic [1:0] resp;
  lpt_tb_frame f;
  int first;
  review_start();
  // the kill's handshake comes while the table write is in progress, which the model's calling rules exclude
  model_compare = 0;
  u_axil.bready_permille = 1000;
  u_axis.ready_permille = 1000;
  read_tod(seen, read_cycle);

  // both cash ports at full rate with 1,418-byte frames of 32-byte messages that move nothing
  for (int p = 0; p < NumCashPorts; p++) serdes[p].ipg = 12;
  first = sent_feed.size();
  for (int n = 0; n < 4; n++)
    for (int p = 0; p < NumCashPorts; p++) begin
      feed_msg_t msgs[$];
      for (int m = 0; m < 44; m++) begin
        feed_msg_t c = cash((p == 0) ? CashIdOther : CashIdB, (p == 0) ? 600 : 505);
        c.filler = 32;
        msgs.push_back(c);
      end
      send_feed(p, msgs);
    end

  // the table write meets a packet that has just opened on port 0
  f = sent_feed[first + 2];
  wait_frame_start(f);
  repeat (12) @(posedge clk);
  table_id = u_axil.post_write(reg_addr("decoder", "TYPE_5", 0), 32'h0);
  kill_id = u_axil.post_write(reg_addr("risk", "CONTROL"), 32'h1);
  u_axil.wait_write(table_id, resp);
  if (resp !== 2'b00) fail($sformatf("CR-4: table write answered %b", resp));
  u_axil.wait_write(kill_id, resp);
  if (resp !== 2'b00) fail($sformatf("CR-4: kill write answered %b", resp));
  if (f.sent) fail("CR-4: the port 0 frame ended before the table write was answered");
  table_handshake = u_axil.write_accept_cycle[table_id];
  table_done = u_axil.write_done_cycle[table_id];
  kill_handshake = u_axil.write_accept_cycle[kill_id];
  for (int p = 0; p < NumCashPorts; p++) wait_serdes_idle(p);
  repeat (100) @(posedge clk);

  // the table write is acknowledged in its first request cycle h + 2 and answered from h + 3
  if (table_done > table_handshake + 3)
    fail($sformatf("CR-4: table write answered %0d cycles after its handshake, specified 3",
                   table_done - table_handshake));
  k = find_event(EvKill);
  if (k < 0) begin
    fail("CR-4: no kill event");
    return;
  end
  kill_cycle = stamp_cycle(seen, read_cycle, events_seen[k].ns, events_seen[k].sec, kill_handshake);
  // the kill starts after the table write's response, is acknowledged two cycles later and logged two after that
  expected = ((kill_handshake + 1 > table_done + 1) ? kill_handshake + 1 : table_done + 1) + 4;
  if (kill_cycle != expected || kill_cycle - kill_handshake > 6)
    fail($sformatf("CR-4: kill event %0d cycles after its handshake (cycle %0d, expected %0d), bound 6",
                   kill_cycle - kill_handshake, kill_cycle, expected));
  reg_expect("decoder", "TYPE_5", 0, 0);
  reg_expect("decoder", "CNT_RECORDS", 4 * 44, 0);
  $display("FIGURE kill_latency_behind_table_write test review_cr4_write_bound cycles_from_handshake %0d bound 6",
           kill_cycle - kill_handshake);
endtask

// release counters against their expected values and the model
task automatic expect_release_counts(input int host, input int stray, input int mismatch, input string what);
  string names[3] = '{"HOST_RELEASED", "STRAY_RELEASES", "RELEASE_MISMATCH"};
  int expected[3];
  logic [31:0] value;
  expected = '{host, stray, mismatch};
  foreach (names[i]) begin
    reg_read("risk", names[i], value);
    if (value != 32'(expected[i])) fail($sformatf("%s: %s %0d, expected %0d", what, names[i], value, expected[i]));
`ifdef TB_MODEL
    if (value != 32'(lpt_model_counter(7 + i)))
      fail($sformatf("%s: %s %0d, model %0d", what, names[i], value, lpt_model_counter(7 + i)));
`endif
  end
endtask

// CR-5: a release of a closed order whose entry a new order has taken leaves the new order alone
task automatic test_review_cr5_release_reused_entry();
  logic [63:0] old_id;
  logic [63:0] new_id;
  logic [63:0] id;
  int k;
  session_start("session_unknown_stale.txt", 2 * Clip);

  // order 0 closes by its done, order 1 takes entry 0 again
  session_fire(0, old_id, "CR-5 first buy");
  session_expect_id(old_id, 0, 0, "CR-5 first buy");
  session_send("done0");
  expect_position(0, 0, 0, "CR-5 after the done");
  expect_free('1, "CR-5 after the done");
  session_fire(0, new_id, "CR-5 second buy");
  session_expect_id(new_id, 1, 0, "CR-5 second buy");
  expect_position(0, Clip, 0, "CR-5 second buy open");

  // the old ID is released: nothing changes, the mismatch is counted and logged
  release_order(old_id);
  repeat (10) @(posedge clk);
  expect_position(0, Clip, 0, "CR-5 stale release");
  expect_free(~64'h1, "CR-5 stale release");
  expect_release_counts(0, 0, 1, "CR-5 stale release");
  k = find_event(ReleaseMismatchCode);
  if (k < 0) fail("CR-5: no release mismatch event");
  else if (events_seen[k].source != EvSrcRisk || events_seen[k].input_number != 11 ||
           events_seen[k].data != old_id[47:0])
    fail($sformatf("CR-5: mismatch event input %0d source %0d data %h, expected 11, %0d and %h",
                   events_seen[k].input_number, events_seen[k].source, events_seen[k].data, EvSrcRisk, old_id[47:0]));

  // the limit of two clips still counts the open order: one more buy passes, the next is refused
  session_fire(0, id, "CR-5 buy up to the limit");
  session_expect_id(id, 2, 1, "CR-5 buy up to the limit");
  session_fire(0, id, "CR-5 buy over the limit", 0);
  expect_refusal(8, "CR-5 buy over the limit");
  expect_position(0, 2 * Clip, 0, "CR-5 at the limit");

  // the live ID releases its order once, a second release of it is stray
  release_order(new_id);
  repeat (10) @(posedge clk);
  expect_position(0, Clip, 0, "CR-5 live release");
  expect_release_counts(1, 0, 1, "CR-5 live release");
  release_order(new_id);
  repeat (10) @(posedge clk);
  expect_release_counts(1, 1, 1, "CR-5 repeated release");
  if (count_events(ReleaseMismatchCode) != 1)
    fail($sformatf("CR-5: %0d mismatch events, expected one", count_events(ReleaseMismatchCode)));
  session_finish("CR-5");
endtask
