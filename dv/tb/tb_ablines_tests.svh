// tests of feed lines A and B with gap fill
typedef lpt_tb_lines_pkg::lpt_tb_ab_packet ab_packet_t;
typedef lpt_tb_lines_pkg::lpt_tb_ab_copy ab_copy_t;

// a packet on both lines, the leading line's copy live and the other skipped whole
task automatic ab_both(input int port, input feed_msg_t msgs[$], input int lead = 0, input int settle = 100);
  ab_packet_t p = ab_packet(port, msgs);
  ab_copy_t first = ab_put(port, p, lead);
  ab_copy_t second = ab_put(port, p, 1 - lead);
  ab_skipped(second);
  ab_settle(port, settle);
endtask

// the leading line loses one packet, its next packet opens the range and the other line fills it whole
task automatic ab_gap_and_fill(input int port, input int lead, input feed_msg_t lost_msgs[$],
                               input feed_msg_t next_msgs[$], output ab_copy_t opener, output ab_copy_t filler_copy);
  ab_packet_t lost = ab_packet(port, lost_msgs);
  ab_packet_t next = ab_packet(port, next_msgs);
  ab_copy_t dup;
  opener = ab_put(port, next, lead);
  ab_settle(port, 100);
  ab_expect_open(port, lead, lost.count, lost.seq, "range after the lost packet");
  filler_copy = ab_put(port, lost, 1 - lead);
  ab_fill(filler_copy, 0, lost.count, lost.count);
  dup = ab_put(port, next, 1 - lead);
  ab_skipped(dup);
  ab_settle(port, 100);
  ab_block(ab_open_cycle(opener), ab_filled_cycle(filler_copy));
endtask

task automatic test_ab_fill_basic();
  ab_copy_t opener[2];
  ab_copy_t filled[2];
  ab_start(4000);

  // A leads with both lines whole
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});

  // A loses a packet of two messages, the next one opens the range, a buy on port 1 is blocked, B fills
  begin
    ab_packet_t lost = ab_packet(0, '{cash(CashIdA, 530), cash(CashIdA, 531)});
    ab_packet_t next = ab_packet(0, '{filler(20), cash(CashIdOther, 100)});
    ab_copy_t dup;
    opener[0] = ab_put(0, next, 0);
    ab_settle(0, 100);
    ab_expect_open(0, 0, 2, lost.seq, "range opened by line A");
    ab_both(1, '{cash(CashIdB, 530)}, 0, 100);
    ab_expect_open(0, 0, 2, lost.seq, "range open after the blocked trigger");
    filled[0] = ab_put(0, lost, 1);
    ab_fill(filled[0], 0, 2, 2);
    dup = ab_put(0, next, 1);
    ab_skipped(dup);
    ab_settle(0, 100);
    ab_expect_closed(0, 0, "range filled by line B");
    ab_block(ab_open_cycle(opener[0]), ab_filled_cycle(filled[0]));
  end

  // trading resumes on the filled price
  ab_both(0, '{cash(CashIdA, 532)});
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(1, '{cash(CashIdB, 505)});

  // B leads and loses one packet, A fills
  ab_both(0, '{cash(CashIdA, 501)}, 1);
  ab_gap_and_fill(0, 1, '{cash(CashIdA, 545)}, '{cash(CashIdA, 502)}, opener[1], filled[1]);
  ab_expect_closed(0, 0, "range filled by line A");
  ab_both(0, '{cash(CashIdA, 546)}, 1);

  ab_finish(3);
  ab_expect_open_event(0, 0, 2, 0, "first range");
  ab_expect_open_event(0, 1, 1, 1, "second range");
  ab_expect_filled_event(0, 0, 1, "first range");
  ab_expect_filled_event(0, 1, 0, "second range");
  ab_expect_event_count(EvRangeOpen, 0, 2, "fill basic");
  ab_expect_event_count(EvRangeFilled, 0, 2, "fill basic");
  ab_expect_event_count(EvRangeFault, 0, 0, "fill basic");
  ab_expect_event_count(EvSeqGap, 0, 0, "fill basic");
  ab_expect_event_count(EvSeqGap, 1, 0, "fill basic");
  reg_expect("decoder", "CNT_GAPS", 2, 0);
  reg_expect("decoder", "CNT_OPENED_A", 1, 0);
  reg_expect("decoder", "CNT_OPENED_B", 1, 0);
  reg_expect("decoder", "CNT_SKIPPED_BAD_A", 0, 0);
  reg_expect("decoder", "CNT_SKIPPED_BAD_B", 0, 0);
  reg_expect("decoder", "CNT_BAD_VERDICTS", 0, 0);
  ab_expect_line_counters(0, "fill basic");
  ab_expect_line_counters(1, "fill basic");
  // the second fill is older than the live record that opened its range
  if (ab_fills_applied[0] != 2 || ab_fills_refused[0] != 1)
    fail($sformatf("fill basic: %0d fills applied and %0d refused in the reference, 2 and 1 planned",
                   ab_fills_applied[0], ab_fills_refused[0]));
endtask

// AB-1: a sequence load while a range is open faults the channel, and trading waits for the host
task automatic test_review_ab1_seq_load();
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t late;
  longint unblocked;
  longint unsigned loaded;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});

  lost = ab_packet(0, '{cash(CashIdA, 510)});
  next = ab_packet(0, '{cash(CashIdA, 511)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, 1, lost.seq, "AB-1 range");

  // the host loads E ten messages ahead
  ab_feed[0].skip(10);
  loaded = ab_feed[0].next_seq;
  reg_write("decoder", "SEQ_LOAD_LO", loaded[31:0], 0);
  reg_write("decoder", "SEQ_LOAD_HI", loaded[63:32], 0);
  reg_write("decoder", "SEQ_CMD", 0, 0);
  repeat (20) @(posedge clk);
  ab_expect_closed(0, 1, "AB-1 load during the range");
  reg_expect("decoder", "LOAD_COUNT_0", 1, 0, 32'hFF);
  ab_expect_fault_event(0, 0, 5, 0, 1, "AB-1");

  // the late fill is skipped whole and the move after the load is blocked
  late = ab_put(0, lost, 1);
  ab_skipped(late);
  ab_settle(0, 100);
  begin
    ab_packet_t p = ab_packet(0, '{cash(CashIdA, 545)});
    ab_copy_t a = ab_put(0, p, 0);
    ab_copy_t b = ab_put(0, p, 1);
    a.load_count = 1;
    ab_skipped(b);
    ab_settle(0, 100);
  end
  reg_expect("decoder", "FAULT", 1, 0, 32'h1);

  // host reload and clear, then trading resumes
  ab_clear(0, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);
  repeat (50) @(posedge clk);
  ab_both(0, '{cash(CashIdA, 500)});
  begin
    ab_packet_t p = ab_packet(0, '{cash(CashIdA, 547)});
    ab_copy_t a = ab_put(0, p, 0);
    ab_copy_t b = ab_put(0, p, 1);
    a.load_count = 1;
    ab_skipped(b);
    ab_settle(0, 100);
  end
  foreach (ab_sent[i]) if (ab_sent[i].packet.seq >= loaded) ab_sent[i].load_count = 1;
  ab_finish(2);
  ab_expect_event_count(EvRangeOpen, 0, 1, "AB-1");
  ab_expect_event_count(EvRangeFilled, 0, 0, "AB-1");
  ab_expect_event_count(EvRangeFault, 0, 1, "AB-1");
  reg_expect("decoder", "CNT_FILLS_B", 0, 0);
  ab_expect_line_counters(0, "AB-1");
endtask

// AB-2: a refused fill followed closely by a host price or weight write of the same row
task automatic test_review_ab2_refused_forward();
  longint weight_a[2] = '{64'h1_0000, 64'h2_0000};
  longint weight_b[2] = '{64'h1_0000, 64'h2_0000};
  int rounds = 0;
  ab_start(4000);
  reg_write("decision", "C0_ENABLE", 0);
  ab_trading = 0;
  for (int op = 0; op < 2; op++)
    for (int delta = -3; delta <= 4; delta++) begin
      ab_packet_t lost = ab_packet(0, '{cash(CashIdA, 450 + rounds)});
      ab_packet_t next = ab_packet(0, '{cash(CashIdA, 550 + rounds)});
      ab_copy_t opener = ab_put(0, next, 0);
      ab_copy_t fill;
      ab_copy_t dup;
      longint t;
      int id;
      logic [1:0] resp;
      ab_settle(0, 100);
      // staging first, so that only the command is timed against the fill
      if (op == 0) begin
        longint unsigned s = next.seq;
        reg_write("estimator", "STG_SEQ_LO", s[31:0]);
        reg_write("estimator", "STG_SEQ_HI", s[63:32]);
        reg_write("estimator", "STG_LOAD_COUNT", 0);
        reg_write("estimator", "STG_SLOT", SlotA);
        reg_write("estimator", "STG_VALUE", 600 + rounds);
      end else begin
        weight_a[0] = (rounds % 2 == 0) ? 64'h3_0000 : 64'h1_0000;
        reg_write("estimator", "STG_SLOT", SlotA);
        reg_write("estimator", "STG_VALUE", 32'(weight_a[0]));
      end
      fill = ab_put(0, lost, 1);
      ab_fill(fill, 0, 1, 1);
      dup = ab_put(0, next, 1);
      ab_skipped(dup);
      wait_frame_start(fill.frame);
      // the fill's update enters the estimator in t + 10, the host command is aimed around it
      t = fill.frame.block_cycle[0] + 1 + fill.frame.price_end[0] / 8;
      while (cycle < t + 10 + delta - 1) @(posedge clk);
      if (op == 0) id = u_axil.post_write(reg_addr("estimator", "CMD_PRICE"), 0);
      else id = u_axil.post_write(reg_addr("estimator", "CMD_WEIGHT"), {25'h0, 3'(TradeIndex), 2'b0, 1'b0, 1'b0});
      u_axil.wait_write(id, resp);
      if (u_axil.write_accept_cycle[id] != t + 10 + delta)
        fail($sformatf("AB-2: host command accepted in cycle %0d, aimed at %0d", u_axil.write_accept_cycle[id],
                       t + 10 + delta));
      if (op == 0) begin
        ab_host_price_t h;
        h.cycle = u_axil.write_accept_cycle[id] + 2 - longint'(OffSlot);
        h.port = 0;
        h.price = 600 + rounds;
        h.seq = next.seq;
        h.load_count = 0;
        ab_host_prices.push_back(h);
      end
      ab_settle(0, 100);
      ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
      ab_predict_orders();
      expect_index(ab_price_a, ab_price_b, weight_a, weight_b,
                   $sformatf("AB-2 %s write %0d cycles from the refused fill", op ? "weight" : "price", delta));
      rounds++;
    end
  ab_finish(0);
  if (ab_fills_refused[0] != rounds) fail($sformatf("AB-2: %0d refused fills in the reference, %0d rounds",
                                                    ab_fills_refused[0], rounds));
  if (orders_seen() != 0) fail("AB-2: an order with trading disabled");
  ab_expect_event_count(EvRangeFault, 0, 0, "AB-2");
  ab_expect_line_counters(0, "AB-2");
endtask

// AB-3 (a): a host price write with a number during a range refuses the older fill
task automatic test_review_ab3_host_price();
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_copy_t dup;
  longint ack;
  logic [31:0] value;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 502)});
  lost = ab_packet(0, '{cash(CashIdA, 505)});
  next = ab_packet(0, '{cash(CashIdOther, 77)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_host_price(0, SlotA, 510, next.seq + 1, 0, ack);
  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  dup = ab_put(0, next, 1);
  ab_skipped(dup);
  ab_settle(0, 100);
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  ab_expect_closed(0, 0, "AB-3 host price");

  // the row keeps the host's price and number
  reg_write("estimator", "STG_SLOT", SlotA);
  reg_write("estimator", "CMD_READ", 0);
  reg_expect("estimator", "RD_PRICE", 510);
  reg_expect("estimator", "RD_SEQ_LO", 32'(next.seq + 1));
  reg_expect("estimator", "RD_SEQ_HI", 32'((next.seq + 1) >> 32));
  reg_expect("estimator", "RD_LOAD_COUNT", 0);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_finish(1);
  if (ab_fills_refused[0] != 1) fail("AB-3: the reference does not refuse the fill");
  ab_expect_filled_event(0, 0, 1, "AB-3");
  ab_expect_line_counters(0, "AB-3");
endtask

// sequence load of a port's channel 0 to a number, with the load count that follows it
task automatic ab_seq_load(input int port, input longint unsigned value);
  reg_write("decoder", "SEQ_LOAD_LO", value[31:0], port);
  reg_write("decoder", "SEQ_LOAD_HI", value[63:32], port);
  reg_write("decoder", "SEQ_CMD", 0, port);
  repeat (20) @(posedge clk);
  ab_feed[port].next_seq = value;
endtask

// AB-3 (b): after a load to a lower number, fills of a row and a book side written before the load apply
task automatic test_review_ab3_load_lower();
  ab_copy_t opener[2];
  ab_copy_t fill[2];
  int first_copy;
  ab_start(4000, 3);

  // yesterday's numbers, after a load to 3,200,000
  ab_seq_load(0, 3_200_000);
  ab_seq_load(FutPort, 3_200_000);
  first_copy = ab_sent.size();
  ab_both(0, '{cash(CashIdA, 503)});
  ab_both(FutPort, '{futures(1, 1012, 40)});
  foreach (ab_sent[i]) if (i >= first_copy) ab_sent[i].load_count = 1;

  // restart at 1: a gap on both ports, filled by line B
  ab_seq_load(0, 1);
  ab_seq_load(FutPort, 1);
  reg_expect("decoder", "LOAD_COUNT_0", 2, 0, 32'hFF);
  reg_expect("decoder", "LOAD_COUNT_0", 2, FutPort, 32'hFF);
  first_copy = ab_sent.size();
  ab_gap_and_fill(0, 0, '{cash(CashIdA, 506)}, '{cash(CashIdOther, 3)}, opener[0], fill[0]);
  ab_gap_and_fill(FutPort, 0, '{futures(1, 1008, 30)}, '{futures(2, 1, 1)}, opener[1], fill[1]);
  foreach (ab_sent[i]) if (i >= first_copy) ab_sent[i].load_count = 2;
  ab_expect_closed(0, 0, "AB-3 restart cash");
  ab_expect_closed(FutPort, 0, "AB-3 restart futures");

  reg_write("estimator", "STG_SLOT", SlotA);
  reg_write("estimator", "CMD_READ", 0);
  reg_expect("estimator", "RD_PRICE", 506);
  reg_expect("estimator", "RD_SEQ_LO", 1);
  reg_expect("estimator", "RD_LOAD_COUNT", 2);
  reg_expect("book", "C0_BID_PX", 1000);
  reg_expect("book", "C0_ASK_PX", 1008);
  reg_expect("book", "C0_ASK_SZ", 30);

  // a buy against the filled ask
  ab_both(0, '{cash(CashIdA, 520)});
  foreach (ab_sent[i]) if (i >= first_copy) ab_sent[i].load_count = 2;
  ab_finish(1);
  if (ab_fills_applied[0] != 1 || ab_fills_applied[FutPort] != 1)
    fail("AB-3: the reference does not apply both fills");
  ab_expect_filled_event(0, 0, 1, "AB-3 restart cash");
  ab_expect_filled_event(FutPort, 0, 1, "AB-3 restart futures");
  ab_expect_line_counters(0, "AB-3 restart");
  ab_expect_line_counters(FutPort, "AB-3 restart");
endtask

// AB-4: no filter observation while a cash range is open, and the filter state against the model after
task automatic test_review_ab4_filter();
  logic [31:0] taken;
  logic [31:0] after;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t dup;
  ab_start(4000, 3);
  reg_write64("decision", "C0_BUY_THR", KalNever);
  reg_write64("decision", "C0_SELL_THR", KalNever);
  ab_trading = 0;
  reg_write("kalman", "FREEZE", 0);
  ab_both(0, '{cash(CashIdA, 501)});
  // one record a packet, so that each packet gives one observation
  ab_both(FutPort, '{futures(0, 1001, 50)}, 0, 300);
  kal_checkpoint(0, "AB-4 before the range");

  lost = ab_packet(0, '{cash(CashIdA, 509)});
  next = ab_packet(0, '{cash(CashIdA, 508)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  reg_read("kalman", "TAKEN", taken);
  for (int i = 0; i < 5; i++) ab_both(FutPort, '{futures(i % 2, (i % 2) ? 1012 + i : 1001 + i, 50)}, 0, 80);
  reg_read("kalman", "TAKEN", after);
  if (after != taken) fail($sformatf("AB-4: %0d observations taken during the range", after - taken));
  ab_expect_open(0, 0, 1, lost.seq, "AB-4 range after the book updates");

  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  dup = ab_put(0, next, 1);
  ab_skipped(dup);
  ab_settle(0, 100);
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  ab_both(FutPort, '{futures(0, 1003, 50)}, 0, 300);
  reg_read("kalman", "TAKEN", after);
  if (after != taken + 1) fail($sformatf("AB-4: %0d observations after the fill, expected 1", after - taken));
  kal_checkpoint(0, "AB-4 after the fill");
  kal_expect_state(0, "AB-4 after the fill");
  ab_finish(0);
  if (orders_seen() != 0) fail("AB-4: an order with thresholds out of reach");
  ab_expect_filled_event(0, 0, 1, "AB-4");
  ab_expect_line_counters(0, "AB-4");
  ab_expect_line_counters(FutPort, "AB-4");
endtask

// AB-5: a bad copy skipped whole during a range is only counted, and the fill still closes the range
task automatic test_review_ab5_skipped_bad();
  ab_packet_t earlier;
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t bad;
  ab_copy_t fill;
  ab_copy_t dup;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  earlier = ab_packet(0, '{cash(CashIdA, 500)});
  lost = ab_packet(0, '{cash(CashIdA, 541)});
  next = ab_packet(0, '{cash(CashIdA, 502)});
  void'(ab_put(0, earlier, 0));
  opener = ab_put(0, next, 0);
  bad = ab_put(0, earlier, 1, 1);
  ab_skipped(bad);
  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  dup = ab_put(0, next, 1);
  ab_skipped(dup);
  ab_settle(0, 150);
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  ab_expect_closed(0, 0, "AB-5");
  reg_expect("decoder", "CNT_SKIPPED_BAD_B", 1, 0);
  reg_expect("decoder", "CNT_SKIPPED_BAD_A", 0, 0);
  reg_expect("decoder", "CNT_BAD_VERDICTS", 0, 0);
  ab_both(0, '{cash(CashIdA, 545)});
  ab_finish(1);
  ab_expect_event_count(EvBadVerdict, 0, 0, "AB-5");
  ab_expect_event_count(EvRangeFault, 0, 0, "AB-5");
  ab_expect_filled_event(0, 0, 1, "AB-5");
  ab_expect_line_counters(0, "AB-5");
endtask

// a host reload of row A and a fault clear of port 0, returning the first unblocked pin cycle
task automatic ab_reload_and_clear(input int port, input int price, input longint unsigned seq_no,
                                   input int load_count, output longint unblocked);
  longint ack;
  if (port < FutPort) ab_host_price(port, (port == 0) ? SlotA : SlotB, price, seq_no, load_count, ack);
  ab_clear(port, 0, unblocked);
  repeat (50) @(posedge clk);
  reg_expect("decoder", "FAULT", 0, port, 32'h1);
endtask

// both lines lose one message: cause 3, no order until the host clears
task automatic test_ab_both_lost();
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t second;
  longint unblocked;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  lost = ab_packet(0, '{cash(CashIdA, 530)});
  next = ab_packet(0, '{cash(CashIdA, 531)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, 1, lost.seq, "both lost, range");
  second = ab_put(0, next, 1);
  ab_skipped(second);
  ab_settle(0, 100);
  ab_expect_closed(0, 1, "both lost");
  ab_expect_fault_event(0, 0, 3, 0, 1, "both lost");
  ab_both(0, '{cash(CashIdA, 545)});
  ab_both(0, '{cash(CashIdA, 500)});
  reg_expect("decoder", "FAULT", 1, 0, 32'h1);
  ab_reload_and_clear(0, 530, lost.seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeFault, 0, 1, "both lost");
  ab_expect_event_count(EvRangeFilled, 0, 0, "both lost");
  ab_expect_event_count(EvSeqGap, 0, 0, "both lost");
  reg_expect("decoder", "CNT_GAPS", 1, 0);
  reg_expect("decoder", "CNT_FILLS_B", 0, 0);
  ab_expect_line_counters(0, "both lost");
endtask

// Deadline to the cycle: a fill whose capture is in o + W - 1 closes the range, one cycle later it faults.
// The fault and the open bit are read with acknowledges in o + W - 1 and o + W, and one fill packet is in flight
// at expiry, classified before it.
task automatic test_ab_deadline();
  localparam int Window = 400;
  longint unblocked;
  logic [31:0] fills_before = 0;
  ab_start(Window);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < 6; round++) begin
    ab_packet_t lost;
    ab_packet_t next;
    ab_copy_t opener;
    ab_copy_t fill;
    ab_copy_t dup;
    longint o;
    longint delay;
    logic [31:0] value;
    feed_msg_t long_msgs[$];
    bit faults;
    if (round == 3) for (int i = 0; i < 8; i++) long_msgs.push_back(cash(CashIdOther, 10 + i));
    else long_msgs.push_back(cash(CashIdOther, 10));
    lost = ab_packet(0, long_msgs);
    next = ab_packet(0, '{cash(CashIdA, 501 + round)});
    opener = ab_put(0, next, 0);
    wait_frame_start(opener.frame);
    delay = opener.frame.block_cycle[0] - opener.pushed;
    while (opener.frame.block_cycle[opener.frame.block_cycle.size() - 1] < 0) @(posedge clk);
    o = ab_open_cycle(opener);
    ab_read_at("FILL_DEADLINE", 0, o + 100, value);
    if (value != Window - 100) fail($sformatf("deadline round %0d: FILL_DEADLINE %0d at o + 100", round, value));
    case (round)
      0: begin
        ab_read_at("FAULT", 0, o + Window - 1, value);
        if (value[0]) fail("deadline: fault set in o + W - 1");
      end
      1: begin
        ab_read_at("FAULT", 0, o + Window, value);
        if (!value[0]) fail("deadline: no fault in o + W");
      end
      2: begin
        ab_read_at("FILL_OPEN", 0, o + Window - 1, value);
        if (!value[0]) fail("deadline: range closed in o + W - 1");
      end
      3: begin
        // the fill's payload byte 9 is classified before o + W, its capture is after
        while (cycle < o + Window - 22) @(posedge clk);
        fill = ab_put(0, lost, 1);
        ab_fill(fill, 0, lost.count, lost.count);
        ab_read_at("FILL_OPEN", 0, o + Window, value);
        if (value[0]) fail("deadline: range open in o + W");
        ab_settle(0, 50);
        if (ab_h(fill) >= o + Window || ab_e(fill) + 4 < o + Window)
          fail($sformatf("deadline: fill packet h %0d e %0d not across the expiry at %0d", ab_h(fill), ab_e(fill),
                         o + Window));
        // a fill record leaves on trig_o in t only if the range is open in t - 1, so up to o + W
        fill.fill_records = 0;
        foreach (fill.frame.price_end[k])
          if (fill.frame.byte_cycle(fill.frame.price_end[k]) + longint'(OffRecord) <= o + Window) fill.fill_records++;
        if (fill.fill_records == 0 || fill.fill_records == lost.count)
          fail($sformatf("deadline: %0d of %0d fill records before the expiry", fill.fill_records, lost.count));
      end
      default: begin
        // capture of the fill in o + W - 1 (round 4 aims at o + W - 1, round 5 one cycle later)
        longint target = o + Window - 1 + ((round == 5) ? 1 : 0);
        int last_byte = AbHeader + lost.payload.size() - 1;
        longint start = target - 4 - longint'(OffPriceBeat) - 1 - last_byte / 8;
        while (cycle < start - delay) @(posedge clk);
        fill = ab_put(0, lost, 1);
        ab_fill(fill, 0, lost.count, lost.count);
        ab_settle(0, 50);
        if (ab_e(fill) + 4 != target)
          fail($sformatf("deadline round %0d: fill captured in %0d, aimed at %0d", round, ab_e(fill) + 4, target));
      end
    endcase
    if (round != 3 && round < 4) begin
      repeat (Window) @(posedge clk);
      fill = ab_put(0, lost, 1);
      ab_skipped(fill);
    end
    ab_settle(0, 100);
    dup = ab_put(0, next, 1);
    ab_skipped(dup);
    ab_settle(0, 100);
    begin
      int planned = 0;
      logic [31:0] seen;
      if (fill != null)
        for (int m = 0; m < fill.packet.count; m++) planned += ab_fill_leaves(fill, m);
      reg_read("decoder", "CNT_FILLS_B", seen, 0);
      if (seen - fills_before != planned)
        fail($sformatf("deadline round %0d: %0d fill records, %0d planned", round, seen - fills_before, planned));
      fills_before = seen;
    end
    // round 4 closes filled, every other round expires
    faults = round != 4;
    ab_expect_closed(0, faults, $sformatf("deadline round %0d", round));
    if (faults) begin
      ab_reload_and_clear(0, 501 + round, next.seq, 0, unblocked);
      ab_block(o, unblocked);
    end else begin
      ab_block(o, ab_filled_cycle(fill));
    end
  end
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeFault, 0, 5, "deadline");
  ab_expect_event_count(EvRangeFilled, 0, 1, "deadline");
  for (int n = 0; n < 5; n++) ab_expect_fault_event(0, n, 1, 0, -1, "deadline");
  ab_expect_fault_event(0, 0, 1, 0, 1, "deadline round 0");
  ab_expect_line_counters(0, "deadline");
endtask

// a second gap while a range is open: cause 2
task automatic test_ab_second_gap();
  ab_packet_t lost[2];
  ab_packet_t next[2];
  ab_copy_t opener;
  ab_copy_t c;
  longint unblocked;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  lost[0] = ab_packet(0, '{cash(CashIdA, 510), cash(CashIdA, 511)});
  next[0] = ab_packet(0, '{cash(CashIdA, 512)});
  lost[1] = ab_packet(0, '{cash(CashIdA, 513)});
  next[1] = ab_packet(0, '{cash(CashIdA, 514)});
  opener = ab_put(0, next[0], 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, 2, lost[0].seq, "second gap, first range");
  void'(ab_put(0, next[1], 0));
  ab_settle(0, 100);
  ab_expect_closed(0, 1, "second gap");
  ab_expect_fault_event(0, 0, 2, 0, 2, "second gap");
  // line B's copies all lie below E now
  c = ab_put(0, lost[0], 1);
  ab_skipped(c);
  c = ab_put(0, next[0], 1);
  ab_skipped(c);
  c = ab_put(0, lost[1], 1);
  ab_skipped(c);
  c = ab_put(0, next[1], 1);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_reload_and_clear(0, 514, next[1].seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeFault, 0, 1, "second gap");
  ab_expect_event_count(EvSeqGap, 0, 0, "second gap");
  reg_expect("decoder", "CNT_GAPS", 2, 0);
  reg_expect("decoder", "CNT_OPENED_A", 1, 0);
  ab_expect_line_counters(0, "second gap");
endtask

// a gap of 65,535 messages opens a range, one of 65,536 faults at once with cause 4
task automatic test_ab_gap_too_long();
  localparam int Window = 300;
  longint unblocked;
  ab_start(Window);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < 2; round++) begin
    ab_packet_t next;
    ab_copy_t opener;
    ab_copy_t c;
    longint unsigned low = ab_feed[0].next_seq;
    ab_feed[0].skip(65535 + round);
    next = ab_packet(0, '{cash(CashIdA, 502 + round)});
    opener = ab_put(0, next, 0);
    ab_settle(0, 100);
    if (round == 0) begin
      ab_expect_open(0, 0, 65535, low, "gap of 65,535");
      ab_expect_open_event(0, 0, 65535, 0, "gap of 65,535");
      repeat (Window) @(posedge clk);
    end
    c = ab_put(0, next, 1);
    ab_skipped(c);
    ab_settle(0, 100);
    ab_expect_closed(0, 1, $sformatf("gap of %0d", 65535 + round));
    ab_expect_fault_event(0, round, (round == 0) ? 1 : 4, 0, (round == 0) ? 65535 : 0,
                          $sformatf("gap of %0d", 65535 + round));
    ab_reload_and_clear(0, 502 + round, next.seq, 0, unblocked);
    ab_block(ab_open_cycle(opener), unblocked);
  end
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeOpen, 0, 1, "gap too long");
  ab_expect_event_count(EvSeqGap, 0, 0, "gap too long");
  reg_expect("decoder", "CNT_GAPS", 2, 0);
  reg_expect("decoder", "CNT_OPENED_A", 1, 0);
  ab_expect_line_counters(0, "gap too long");
endtask

// line B cuts the stream into other packets: one of its packets holds a duplicate, two fills, a skipped
// message and a live one
task automatic test_ab_fill_mixed();
  ab_packet_t first;
  ab_packet_t lost;
  ab_packet_t next;
  ab_packet_t after;
  ab_packet_t mixed;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_copy_t c;
  feed_msg_t m_first[$] = '{cash(CashIdA, 500), cash(CashIdOther, 1)};
  feed_msg_t m_lost[$] = '{cash(CashIdA, 509), cash(CashIdA, 510)};
  feed_msg_t m_next[$] = '{cash(CashIdOther, 2)};
  feed_msg_t m_after[$] = '{cash(CashIdA, 545)};
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  first = ab_packet(0, m_first);
  lost = ab_packet(0, m_lost);
  next = ab_packet(0, m_next);
  after = ab_packet(0, m_after);
  mixed = ab_packet(0, '{m_first[1], m_lost[0], m_lost[1], m_next[0], m_after[0]}, first.seq + 1);

  void'(ab_put(0, first, 0));
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, 2, lost.seq, "mixed fill, range");
  // S = E - 4: message 0 is below lo, 1 and 2 fill, 3 lies below E, 4 is live
  fill = ab_put(0, mixed, 1);
  ab_fill(fill, 1, 3, 4);
  ab_settle(0, 100);
  ab_expect_closed(0, 0, "mixed fill");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  c = ab_put(0, after, 0);
  ab_skipped(c);
  ab_settle(0, 100);
  reg_expect("decoder", "CNT_FILLS_B", 2, 0);
  reg_expect("decoder", "CNT_DELIVERED_B", 1, 0);
  reg_expect("decoder", "CNT_SKIPPED_A", 1, 0);
  ab_both(0, '{cash(CashIdA, 500)});
  ab_finish(2);
  ab_expect_filled_event(0, 0, 1, "mixed fill");
  ab_expect_event_count(EvRangeFault, 0, 0, "mixed fill");
  ab_expect_line_counters(0, "mixed fill");
endtask

// a range of three packets filled from below, one packet at a time
task automatic test_ab_fill_multi();
  ab_packet_t lost[3];
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_copy_t c;
  int total = 0;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  lost[0] = ab_packet(0, '{cash(CashIdA, 510)});
  lost[1] = ab_packet(0, '{cash(CashIdA, 511), cash(CashIdA, 512)});
  lost[2] = ab_packet(0, '{cash(CashIdA, 513), cash(CashIdOther, 4), cash(CashIdA, 514)});
  next = ab_packet(0, '{cash(CashIdOther, 5)});
  for (int i = 0; i < 3; i++) total += lost[i].count;
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, total, lost[0].seq, "multi fill, range");
  ab_expect_open_event(0, 0, total, 0, "multi fill");
  for (int i = 0; i < 3; i++) begin
    fill = ab_put(0, lost[i], 1);
    ab_fill(fill, 0, lost[i].count, lost[i].count);
    ab_settle(0, 100);
    total -= lost[i].count;
    if (i < 2) ab_expect_open(0, 0, total, lost[i + 1].seq, $sformatf("multi fill after packet %0d", i));
  end
  ab_expect_closed(0, 0, "multi fill");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  c = ab_put(0, next, 1);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeFilled, 0, 1, "multi fill");
  ab_expect_filled_event(0, 0, 1, "multi fill");
  reg_expect("decoder", "CNT_FILLS_B", 6, 0);
  ab_expect_line_counters(0, "multi fill");
endtask

// bad fcs on the frame that opened the range: cause 6
task automatic test_ab_bad_open();
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  longint unblocked;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  lost = ab_packet(0, '{cash(CashIdA, 510)});
  next = ab_packet(0, '{cash(CashIdA, 511)});
  opener = ab_put(0, next, 0, 1);
  ab_settle(0, 100);
  ab_expect_closed(0, 1, "bad opening frame");
  // the bad verdict returns E to the lost packet, so line B delivers both live behind the fault
  void'(ab_put(0, lost, 1));
  void'(ab_put(0, next, 1));
  ab_settle(0, 100);
  ab_expect_fault_event(0, 0, 6, 0, 1, "bad open");
  ab_expect_event_count(EvBadVerdict, 0, 0, "bad opening frame");
  reg_expect("decoder", "CNT_BAD_VERDICTS", 1, 0);
  reg_expect("decoder", "CNT_SKIPPED_BAD_A", 0, 0);
  reg_expect("decoder", "CNT_SKIPPED_BAD_B", 0, 0);
  ab_reload_and_clear(0, 511, next.seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeFault, 0, 1, "bad opening frame");
  ab_expect_line_counters(0, "bad opening frame");
endtask

// Bad fcs on fill frames. A bad fill of the first of two lost packets moves lo at its capture, and its verdict
// finds the range open (cause 6, one message unfilled). A bad fill of the whole range closes it filled at the
// capture, so its later verdict is a bad verdict as in release 1.0 (EvBadVerdict and the fault).
task automatic test_ab_bad_fill();
  longint unblocked;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < 2; round++) begin
    ab_packet_t lost[2];
    ab_packet_t next;
    ab_copy_t opener;
    ab_copy_t fill;
    ab_copy_t c;
    lost[0] = ab_packet(0, '{cash(CashIdA, 510 + round)});
    if (round == 0) lost[1] = ab_packet(0, '{cash(CashIdA, 512)});
    next = ab_packet(0, '{cash(CashIdA, 513 + round)});
    opener = ab_put(0, next, 0);
    ab_settle(0, 100);
    ab_expect_open(0, 0, 2 - round, lost[0].seq, "bad fill, range");
    fill = ab_put(0, lost[0], 1, 1);
    ab_fill(fill, 0, 1, 1);
    ab_settle(0, 100);
    ab_expect_closed(0, 1, "bad fill frame");
    if (round == 0) begin
      // E is committed past the range, so the rest of line B is skipped whole
      c = ab_put(0, lost[1], 1);
      ab_skipped(c);
    end
    c = ab_put(0, next, 1);
    ab_skipped(c);
    ab_settle(0, 100);
    if (round == 0) begin
      ab_expect_fault_event(0, 0, 6, 0, 1, "bad partial fill");
      ab_expect_event_count(EvBadVerdict, 0, 0, "bad partial fill");
      ab_expect_event_count(EvRangeFilled, 0, 0, "bad partial fill");
    end else begin
      ab_expect_event_count(EvRangeFault, 0, 1, "bad whole fill");
      ab_expect_event_count(EvRangeFilled, 0, 1, "bad whole fill");
      ab_expect_event_count(EvBadVerdict, 0, 1, "bad whole fill");
    end
    reg_expect("decoder", "CNT_FILLS_B", round + 1, 0);
    reg_expect("decoder", "CNT_BAD_VERDICTS", round + 1, 0);
    ab_reload_and_clear(0, 513 + round, next.seq, 0, unblocked);
    ab_block(ab_open_cycle(opener), unblocked);
  end
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  reg_expect("decoder", "CNT_SKIPPED_BAD_B", 0, 0);
  ab_expect_line_counters(0, "bad fill frames");
endtask

// window writes: an open range keeps its deadline, the new value applies to the next range, 0 stops new ranges
task automatic test_ab_window_write();
  ab_copy_t opener;
  ab_copy_t fill;
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t c;
  longint o;
  longint unblocked;
  logic [31:0] value;
  ab_start(3000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});

  // a shorter window written during a range of 3,000 cycles
  lost = ab_packet(0, '{cash(CashIdA, 510)});
  next = ab_packet(0, '{cash(CashIdA, 511)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  reg_write("decoder", "FILL_WINDOW", 200, 0);
  reg_expect("decoder", "FILL_WINDOW", 200, 0);
  repeat (600) @(posedge clk);
  o = ab_open_cycle(opener);
  begin
    longint ack = cycle + 10;
    ab_read_at("FILL_DEADLINE", 0, ack, value);
    if (value != 32'(3000 - (ack - o)))
      fail($sformatf("window write: FILL_DEADLINE %0d in cycle %0d, expected %0d", value, ack, 3000 - (ack - o)));
  end
  ab_expect_open(0, 0, 1, lost.seq, "window write, old deadline");
  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  c = ab_put(0, next, 1);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_expect_closed(0, 0, "window write, filled under the old deadline");
  ab_block(o, ab_filled_cycle(fill));

  // the next range takes 200 cycles
  lost = ab_packet(0, '{cash(CashIdA, 512)});
  next = ab_packet(0, '{cash(CashIdA, 513)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 300);
  ab_expect_closed(0, 1, "window write, new deadline");
  ab_expect_fault_event(0, 0, 1, 0, 1, "window write");
  c = ab_put(0, lost, 1);
  ab_skipped(c);
  c = ab_put(0, next, 1);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_reload_and_clear(0, 513, next.seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);

  // a write of 0 during a range: the range still fills, the next gap faults as in release
  reg_write("decoder", "FILL_WINDOW", 3000, 0);
  lost = ab_packet(0, '{cash(CashIdA, 514)});
  next = ab_packet(0, '{cash(CashIdA, 515)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  reg_write("decoder", "FILL_WINDOW", 0, 0);
  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  c = ab_put(0, next, 1);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_expect_closed(0, 0, "window 0, open range filled");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  lost = ab_packet(0, '{cash(CashIdA, 516)});
  next = ab_packet(0, '{cash(CashIdA, 517)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_closed(0, 1, "window 0, gap");
  reg_expect("decoder", "FILL_OPEN", 0, 0, 32'h1);
  c = ab_put(0, lost, 1);
  ab_skipped(c);
  c = ab_put(0, next, 1);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_reload_and_clear(0, 516, lost.seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_event_count(EvRangeOpen, 0, 3, "window write");
  ab_expect_event_count(EvRangeFilled, 0, 2, "window write");
  ab_expect_event_count(EvRangeFault, 0, 1, "window write");
  ab_expect_event_count(EvSeqGap, 0, 1, "window write");
  reg_expect("decoder", "CNT_GAPS", 4, 0);
  ab_expect_line_counters(0, "window write");
endtask
