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

// line lead loses packet lost, the next packet opens the range and the other line fills it whole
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
      fill = ab_put(0, lost, 1);
      ab_fill(fill, 0, 1, 1);
      dup = ab_put(0, next, 1);
      ab_skipped(dup);
      wait_frame_start(fill.frame);
      // the fill's update enters the estimator in t + 10, the host command is aimed around it
      t = fill.frame.block_cycle[0] + 1 + fill.frame.price_end[0] / 8;
      if (op == 0) begin
        longint unsigned s = next.seq;
        reg_write("estimator", "STG_SEQ_LO", s[31:0]);
        reg_write("estimator", "STG_SEQ_HI", s[63:32]);
        reg_write("estimator", "STG_LOAD_COUNT", 0);
        reg_write("estimator", "STG_SLOT", SlotA);
        reg_write("estimator", "STG_VALUE", 600 + rounds);
        while (cycle < t + 10 + delta - 1) @(posedge clk);
        id = u_axil.post_write(reg_addr("estimator", "CMD_PRICE"), 0);
      end else begin
        weight_a[0] = (rounds % 2 == 0) ? 64'h3_0000 : 64'h1_0000;
        reg_write("estimator", "STG_SLOT", SlotA);
        reg_write("estimator", "STG_VALUE", 32'(weight_a[0]));
        while (cycle < t + 10 + delta - 1) @(posedge clk);
        id = u_axil.post_write(reg_addr("estimator", "CMD_WEIGHT"), {25'h0, 3'(TradeIndex), 2'b0, 1'b0, 1'b0});
      end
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
  ab_both(FutPort, '{futures(0, 1001, 50), futures(1, 1011, 40)}, 0, 300);
  kal_checkpoint(0, "AB-4 before the range");

  lost = ab_packet(0, '{cash(CashIdA, 509)});
  next = ab_packet(0, '{cash(CashIdA, 508)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  reg_read("kalman", "TAKEN", taken);
  for (int i = 0; i < 5; i++) ab_both(FutPort, '{futures(0, 1001 + i, 50), futures(1, 1012 + i, 40)}, 0, 80);
  reg_read("kalman", "TAKEN", after);
  if (after != taken) fail($sformatf("AB-4: %0d observations taken during the range", after - taken));
  ab_expect_open(0, 0, 1, lost.seq, "AB-4 range after the book updates");

  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  dup = ab_put(0, next, 1);
  ab_skipped(dup);
  ab_settle(0, 100);
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  ab_both(FutPort, '{futures(0, 1003, 50), futures(1, 1013, 40)}, 0, 300);
  reg_read("kalman", "TAKEN", after);
  if (after != taken + 1) fail($sformatf("AB-4: %0d observations after the fill, expected 1", after - taken));
  kal_checkpoint(0, "AB-4 after the fill");
  kal_expect_state(0, "AB-4 after the fill");
  ab_finish(0);
  if (orders_seen() != 0) fail("AB-4: an order with thresholds out of reach");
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
