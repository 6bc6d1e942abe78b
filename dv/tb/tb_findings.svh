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

// loss of lock on port 0 with `bubbles` idle cycles after its slip, returns its length in cycles as the
// remote fault blocks of tx_block_o[0] count them. The SerDes is moved 65 bits on top of the slip that drops the
// lock, so the boundary is found again at once and the length does not depend on the data. Sixteen invalid
// headers drop the lock only inside one 64-header window, so a try that straddles two windows is repeated.
task automatic findings_outage(input int bubbles, output longint outage, input bit clear_while_down = 0);
  longint blocks_before = 0;
  bit lost = 0;
  for (int attempt = 0; attempt < 4 && !lost; attempt++) begin
    longint slips_before = slips_seen[0];
    blocks_before = tx_decoder[0].remote_fault_blocks;
    @(posedge clk);
    serdes[0].inject_bad_sh(16);
    for (int i = 0; i < 24 && !lost; i++) begin
      @(posedge clk);
      #(ClockPeriodNs * 0.1);
      if (slips_seen[0] != slips_before) begin
        serdes[0].misalign(65);
        serdes[0].bubbles(bubbles);
        lost = 1;
      end
    end
    if (!lost) repeat (150) @(posedge clk);
  end
  if (!lost) begin
    fail("port 0 kept its lock after four tries");
    outage = 0;
    return;
  end
  if (clear_while_down) begin
    logic [7:0] count;
    logic [31:0] status;
    read_fault_count(0, 0, count);
    clear_with_count(0, 0, count);
    reg_read("pcs", "STATUS", status, 0);
    if (status[0] !== 1'b0) fail("CR-1: the link came up before the clear, so the clear did not meet a down link");
    expect_fault(0, 0, 1, "CR-1 clear with the current count while the link is down");
  end
  wait_lock(0);
  repeat (30) @(posedge clk);
  outage = longint'(tx_decoder[0].remote_fault_blocks - blocks_before);
endtask

// CR-1: an outage of exactly 256 cycles counts once, so the count read before it no longer clears
task automatic test_review_cr1_link_loss_count();
  logic [7:0] count_before;
  logic [7:0] count_after;
  longint outage0;
  longint outage;
  int base;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  for (int channel = 0; channel < 16; channel++) clear_fault(0, channel);
  reg_expect("decoder", "FAULT", 0, 0);

  review_send(FutPort, '{futures(0, 980, 50)});
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_one_order(base, 0, 993, "CR-1 link up");
  review_send(FutPort, '{futures(1, 1010, 40)});

  // the length of an outage with 20 bubbles
  read_fault_count(0, 0, count_before);
  findings_outage(20, outage0);
  read_fault_count(0, 0, count_after);
  if (count_after != count_before + 8'd1) fail($sformatf("CR-1: fault count %0d after an outage of %0d cycles, %0d before",
                                                         count_after, outage0, count_before));
  if (outage0 <= 20 || outage0 >= 256) fail($sformatf("CR-1: an outage with 20 bubbles of %0d cycles", outage0));
  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_after);
  expect_fault(0, 0, 0, "CR-1 clear after the short outage");

  // exactly 256 cycles, a multiple of the count's range
  read_fault_count(0, 0, count_before);
  findings_outage(256 - int'(outage0) + 20, outage);
  if (outage != 256) fail($sformatf("CR-1: the outage took %0d cycles, the test needs 256", outage));
  read_fault_count(0, 0, count_after);
  if (count_after != count_before + 8'd1)
    fail($sformatf("CR-1: fault count %0d after a 256-cycle outage, %0d before, expected one more", count_after,
                   count_before));
  reg_expect("decoder", "FAULT", 32'hFFFF, 0);
  clear_with_count(0, 0, count_before);
  expect_fault(0, 0, 1, "CR-1 clear with the count read before the outage");
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_no_order(base, "CR-1 after the refused clear");

  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_after);
  expect_fault(0, 0, 0, "CR-1 clear with the current count");
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_one_order(base, 0, 993, "CR-1 after the good clear");
  review_send(FutPort, '{futures(1, 1010, 40)});

  // a clear acknowledged while the link is down is refused, even with the current count
  read_fault_count(0, 0, count_before);
  findings_outage(400, outage, 1);
  read_fault_count(0, 0, count_after);
  if (count_after != count_before + 8'd1) fail($sformatf("CR-1: fault count %0d after a long outage, %0d before", count_after,
                                                         count_before));
  expect_fault(0, 0, 1, "CR-1 after the outage with a refused clear");
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_no_order(base, "CR-1 after the clear while down");
  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_after);
  expect_fault(0, 0, 0, "CR-1 clear after relock");
  collect_records();
  note($sformatf("CR-1 outages of %0d and 256 cycles checked", outage0));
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

// a frame whose last message runs past the payload end, with a good fcs
function automatic void send_cut(input int port, input feed_msg_t msgs[$]);
  lpt_tb_frame f = make_feed_frame(port, msgs);
  int at = 42 + 10;
  for (int m = 0; m < msgs.size() - 1; m++) at += (msgs[m].kind == MsgFutures) ? 20 : (msgs[m].kind == MsgCash) ? 16 : msgs[m].filler;
  repeat (4) void'(f.data.pop_back());
  f.data[at] = 8'(msgs[msgs.size() - 1].filler + 28);
  f.append_fcs();
  serdes[port].push(f);
  sent_feed.push_back(f);
  sent_msgs.push_back(msgs);
endfunction

// CR-3: a trigger record followed by a cut message, good fcs: the order leaves poisoned, the observation is dropped
task automatic test_review_cr3_cut_message();
  obs_counts_t base_obs;
  logic [31:0] poisoned;
  logic [31:0] malformed;
  int base;
  review_start();

  // cash trigger: a good control frame, then the same trigger with a cut message behind it
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540), filler(12)});
  expect_one_order(base, 0, 1011, "CR-3 control");
  review_send(0, '{cash(CashIdA, 500)});
  reg_read("decoder", "CNT_MALFORMED", malformed, 0);
  base = orders_seen();
  send_cut(0, '{cash(CashIdA, 540), filler(12)});
  feed_seq[0] -= 2;
  wait_serdes_idle(0);
  repeat (120) @(posedge clk);
  if (orders_seen() != base + 1) fail($sformatf("CR-3: %0d orders from the cut frame, expected one", orders_seen() - base));
  else if (last_order().fcs != FcsInverted) fail($sformatf("CR-3: order of the cut frame leaves with fcs %s",
                                                          last_order().fcs.name()));
  reg_expect("decoder", "CNT_MALFORMED", malformed + 1, 0);
  reg_read("order_tx", "ORDERS_POISONED", poisoned);
  if (poisoned != 1) fail($sformatf("CR-3: ORDERS_POISONED %0d, expected 1", poisoned));
  reg_expect("mac", "BAD_DECODER_FLAG", 1, 0);
  review_send(0, '{cash(CashIdA, 500)});

  // futures trigger with the filter taking observations: the same frame gives the order and the observation
  reg_write("kalman", "FREEZE", 0);
  review_send(FutPort, '{futures(0, 900, 50)});
  read_obs_counts(base_obs);
  base = orders_seen();
  send_cut(FutPort, '{futures(1, 905, 40), filler(12)});
  feed_seq[FutPort] -= 2;
  wait_serdes_idle(FutPort);
  repeat (120) @(posedge clk);
  if (orders_seen() != base + 1) fail($sformatf("CR-3: %0d orders from the cut futures frame, expected one",
                                                 orders_seen() - base));
  else if (last_order().fcs != FcsInverted || frame_price(last_order()) != 906)
    fail($sformatf("CR-3: futures order fcs %s price %0d, expected inverted at 906", last_order().fcs.name(),
                   frame_price(last_order())));
  expect_obs_delta(base_obs, 1, 1, 0, 0, "CR-3 observation of the cut frame");
  reg_expect("mac", "BAD_DECODER_FLAG", 1, FutPort);
  collect_records();
  note("CR-3 cut message checks done");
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
