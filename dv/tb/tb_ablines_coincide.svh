// feed line faults that coincide with the cycle of another decision

// A message of 4 bytes behind one of 8 has its length byte in the beat after payload byte 9, so the packet that
// would open the range is found malformed in its own compare cycle h + 2. The range stays shut.
task automatic test_ab_malformed_opener();
  ab_packet_t lost;
  ab_packet_t cut;
  ab_copy_t c;
  longint unblocked;
  longint finding;
  logic [31:0] opened;
  logic [31:0] gaps;
  logic [31:0] value;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  reg_read("decoder", "CNT_OPENED_A", opened, 0);
  reg_read("decoder", "CNT_GAPS", gaps, 0);

  lost = ab_packet(0, '{cash(CashIdA, 510)});
  cut = ab_packet(0, '{filler(8), filler(4)});
  c = ab_put(0, cut, 0);
  ab_skipped(c);
  ab_settle(0, 100);
  finding = c.frame.byte_cycle(AbHeader + 19) + longint'(OffPriceBeat) + 1;
  if (finding != ab_h(c) + 2)
    fail($sformatf("malformed opener: finding in cycle %0d, compare in %0d", finding, ab_h(c) + 2));
  ab_expect_closed(0, 1, "malformed opener");
  reg_expect("decoder", "CNT_OPENED_A", opened, 0);
  reg_expect("decoder", "CNT_GAPS", gaps + 1, 0);
  ab_expect_event_count(EvRangeOpen, 0, 0, "malformed opener");
  ab_expect_event_count(EvRangeFault, 0, 0, "malformed opener");
  ab_expect_event_count(EvMalformed, 0, 1, "malformed opener");
  ab_expect_event_count(EvBadVerdict, 0, 1, "malformed opener");
  ab_expect_model("decoder", "CNT_OPENED_A", 0, 0, 0, 0, 2, "malformed opener");

  // the bad verdict returns E to the lost number, which comes in order after the clear
  ab_clear(0, 0, unblocked);
  ab_block(ab_h(c) + 3, unblocked);
  reg_read("decoder", "FILL_OPEN", value, 0);
  if (value[0]) fail("malformed opener: range open after the clear");
  ab_feed[0].next_seq = lost.seq;
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(1);
endtask

// A second gap whose compare falls in the last cycle o + W - 1 of the range. Both faults reach the pins in
// o + W, the second gap's event is sent and the deadline's is dropped and counted. The packet is placed from the
// opener's delay and the round is repeated until the two cycles meet.
task automatic test_ab_deadline_meets_gap();
  localparam int Window = 300;
  localparam int Rounds = 6;
  int hits = 0;
  ab_start(Window);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < Rounds && hits < 2; round++) begin
    ab_packet_t lost;
    ab_packet_t next;
    ab_packet_t lost_again;
    ab_packet_t gap;
    ab_copy_t opener;
    ab_copy_t second;
    event_rec_t faults_before[$];
    event_rec_t faults_after[$];
    longint delay;
    longint o;
    longint unblocked;
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    int expected_drops;
    lost = ab_packet(0, '{cash(CashIdOther, 10)});
    next = ab_packet(0, '{cash(CashIdA, 501 + round)});
    lost_again = ab_packet(0, '{cash(CashIdOther, 11)});
    gap = ab_packet(0, '{cash(CashIdA, 520 + round)});
    void'(ab_events(EvRangeFault, 0, faults_before));
    reg_read("decoder", "CNT_EVENT_DROPS", drops_before, 0);
    opener = ab_put(0, next, 0);
    while (opener.frame.block_cycle[opener.frame.block_cycle.size()-1] < 0) @(posedge clk);
    o = ab_open_cycle(opener);
    delay = ab_h(opener) - opener.pushed;
    while (cycle < o + Window - 3 - delay) @(posedge clk);
    second = ab_put(0, gap, 0);
    ab_settle(0, 100);
    while (cycle < o + Window + 50) @(posedge clk);
    void'(ab_events(EvRangeFault, 0, faults_after));
    reg_read("decoder", "CNT_EVENT_DROPS", drops_after, 0);
    ab_expect_closed(0, 1, "deadline and second gap");
    if (ab_h(second) + 3 == o + Window) begin
      hits++;
      if (faults_after.size() != faults_before.size() + 1)
        fail($sformatf(
             "deadline and second gap: %0d range fault events, expected one",
             faults_after.size() - faults_before.size()
             ));
      else ab_expect_fault_event(0, faults_before.size(), 2, 0, 1, "deadline and second gap");
      expected_drops = 1;
    end else begin
      expected_drops = 0;
    end
    if (drops_after != drops_before + 32'(expected_drops))
      fail($sformatf(
           "deadline and second gap round %0d: %0d events dropped, expected %0d (gap fault in %0d, %0d)",
           round,
           drops_after - drops_before,
           expected_drops,
           ab_h(
               second
           ) + 3,
           o + Window
           ));
    ab_clear(0, 0, unblocked);
    ab_block(o, unblocked);
  end
  if (hits == 0)
    fail($sformatf("deadline and second gap: no round of %0d met the deadline", Rounds));
  note($sformatf("deadline and second gap met in %0d rounds", hits));
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(1);
endtask

// The done of the in-order packet behind the opener is taken off the port 2 broadcast, so its capture is held, and a
// bad done is forced for it in the cycle of the fill packet's first record. This uses a forced verdict because no
// port traffic gives a verdict that late. The range closes with cause 6 in the cycle after, so the second fill
// record is dropped and the fill packet's capture changes nothing.
task automatic test_ab_held_close_in_fill();
  ab_packet_t lost;
  ab_packet_t next;
  ab_packet_t behind;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_copy_t c;
  longint offset;
  longint at;
  longint first_record;
  longint unblocked;
  int id;
  session_start("session_segments.txt");
  ab_setup_lines(4000, 3);
  ab_feed[FutPort].next_seq = feed_seq[FutPort];
  session_send("s1");
  lost   = ab_packet(FutPort, '{futures(0, 999, 30), futures(1, 1012, 35)});
  next   = ab_packet(FutPort, '{futures(0, 1001, 45)});
  behind = ab_packet(FutPort, '{futures(1, 1014, 20)});
  opener = ab_put(FutPort, next, 0);
  ab_settle(FutPort, 100);
  ab_expect_open(FutPort, 0, 2, lost.seq, "held close, range");
  offset = opener.frame.byte_cycle(opener.frame.price_end[0]) + longint'(OffRecord) -
      opener.frame.block_cycle[0];

  trim_drop_next_done(id);
  c = ab_put(FutPort, behind, 0);
  ab_settle(FutPort, 60);
  trim_check_dropped(id, "held close, packet behind the opener");

  fill = ab_put(FutPort, lost, 1);
  ab_fill(fill, 0, 2, 2);
  fill.fill_records = 1;
  while (fill.frame.block_cycle[0] < 0) @(posedge clk);
  at = fill.frame.block_cycle[0] + offset;
  held_force(id, at);
  held_force_wait("held close");
  ab_settle(FutPort, 100);
  first_record = fill.frame.byte_cycle(fill.frame.price_end[0]) + longint'(OffRecord);
  if (first_record != at)
    fail($sformatf(
         "held close: first fill record in cycle %0d, verdict forced in %0d", first_record, at));
  ab_expect_closed(FutPort, 1, "held close");
  ab_expect_fault_event(FutPort, 0, 6, 0, 2, "held close");
  ab_expect_event_count(EvRangeFilled, FutPort, 0, "held close");
  reg_expect("decoder", "CNT_FILLS_B", 1, FutPort);
  ab_clear(FutPort, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);

  // the book emptied by the fault is written again before the trigger
  ab_both(FutPort, '{futures(0, 1001, 45), futures(1, 1012, 35)});
  begin
    logic [31:0] value;
    reg_read("session", "RCV_PTR", value);
    recv_ptr = value;
  end
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 545)});
  ab_finish(1);
endtask

// fault clear of a decoder channel with a given count, acknowledged in cycle ack
task automatic ab_clear_at(input int port, input int channel, input int count, input longint ack);
  int id;
  logic [1:0] resp;
  if (cycle > ack - 3) fail($sformatf("fault clear aimed at cycle %0d too late", ack));
  while (cycle < ack - 3) @(posedge clk);
  id = u_axil.post_write(reg_addr("decoder", "FAULT_CLEAR", port),
                         {16'h0, 8'(count), 4'h0, 4'(channel)});
  u_axil.wait_write(id, resp);
  if (resp !== 2'b00) fail($sformatf("fault clear of port %0d answered %b", port, resp));
  if (u_axil.write_accept_cycle[id] + 2 != ack)
    fail($sformatf(
         "fault clear acknowledged in cycle %0d, aimed at %0d",
         u_axil.write_accept_cycle[id] + 2,
         ack
         ));
endtask

// the range of the lost packet is open without a fault, and line B fills it
task automatic ab_lost_fill(input ab_packet_t lost, input ab_copy_t opener, input longint faulted,
                            inout int opened, input string what);
  ab_copy_t fill;
  ab_expect_open(0, 0, 1, lost.seq, what);
  reg_expect("decoder", "FAULT", 0, 0, 32'h1);
  ab_expect_open_event(0, opened, 1, 0, what);
  opened++;
  ab_expect_event_count(EvRangeOpen, 0, opened, what);
  ab_block(faulted, ab_h(opener) + 2);
  fill = ab_put(0, lost, 1);
  ab_fill(fill, 0, 1, 1);
  ab_settle(0, 100);
  ab_expect_closed(0, 0, what);
  ab_expect_filled_event(0, 0, 1, what);
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
endtask

// A gap on a faulted channel with a fault clear acknowledged in h + 1 or h + 2, h + 2 being the packet's compare
// cycle. The clear of h + 1 takes effect at the edge before the compare, so the packet opens a range. The clear of
// h + 2 comes too late: the packet is a gap and its fault in h + 3 refuses the clear.
task automatic test_ab_clear_before_compare();
  int opened = 0;
  longint unblocked;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < 2; round++) begin
    ab_packet_t bad;
    ab_packet_t gap;
    ab_copy_t c;
    ab_copy_t opener;
    event_rec_t found[$];
    logic [31:0] counts;
    longint faulted;
    int gaps;
    string what = (round == 0) ? "clear in h + 1" : "clear in h + 2";

    // the bad verdict of an in-order packet faults the channel and returns E to its number
    bad = ab_packet(0, '{cash(CashIdOther, 10 + round)});
    c   = ab_put(0, bad, 0, 1);
    ab_settle(0, 100);
    faulted = ab_e(c) + 5;
    reg_expect("decoder", "FAULT", 1, 0, 32'h1);
    reg_read("decoder", "FAULT_COUNT_0", counts, 0);
    gaps = ab_events(EvSeqGap, 0, found);

    gap = ab_packet(0, '{cash(CashIdOther, 20 + round)});
    opener = ab_put(0, gap, 0);
    while (opener.frame.byte_cycle(AbHeader + 9) < 0) @(posedge clk);
    ab_clear_at(0, 0, int'(counts[7:0]), ab_h(opener) + 1 + round);
    ab_settle(0, 100);

    if (round == 0) begin
      ab_lost_fill(bad, opener, faulted, opened, what);
    end else begin
      ab_expect_closed(0, 1, what);
      ab_expect_event_count(EvSeqGap, 0, gaps + 1, what);
      ab_expect_event_count(EvRangeOpen, 0, opened, what);
      reg_expect("decoder", "FAULT_COUNT_0", 32'(counts[7:0] + 8'd1), 0, 32'hFF);
      ab_clear(0, 0, unblocked);
      ab_block(faulted, unblocked);
    end
  end
  ab_expect_event_count(EvRangeFault, 0, 0, "clear before the compare");
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(1);
  ab_expect_line_counters(0, "clear before the compare");
endtask

// The done of an in-order packet is taken off the port 2 broadcast, so its capture is held, and a bad done is
// forced for it in the compare cycle h + 2 of the next packet, which leaves a gap. This uses a forced verdict
// because no port traffic gives a verdict that late. The fault event of h + 2 keeps the range shut.
task automatic test_ab_held_fault_at_compare();
  ab_packet_t held;
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t c;
  event_rec_t found[$];
  logic [31:0] gaps;
  longint at;
  longint unblocked;
  int verdicts;
  int id;
  string what = "held fault at the compare";
  session_start("session_segments.txt");
  ab_setup_lines(4000, 3);
  ab_feed[FutPort].next_seq = feed_seq[FutPort];
  session_send("s1");
  verdicts = ab_events(EvBadVerdict, FutPort, found);
  reg_read("decoder", "CNT_GAPS", gaps, FutPort);

  held = ab_packet(FutPort, '{futures(0, 1001, 45)});
  lost = ab_packet(FutPort, '{futures(1, 1012, 35)});
  next = ab_packet(FutPort, '{futures(1, 1014, 20)});
  trim_drop_next_done(id);
  c = ab_put(FutPort, held, 0);
  ab_settle(FutPort, 60);
  trim_check_dropped(id, what);

  opener = ab_put(FutPort, next, 0);
  while (opener.frame.block_cycle[1] < 0) @(posedge clk);
  at = opener.frame.block_cycle[1] + longint'((AbHeader + 9) / 8) + longint'(OffPriceBeat) + 2;
  held_force(id, at);
  held_force_wait(what);
  ab_settle(FutPort, 100);
  if (ab_h(opener) + 2 != at)
    fail($sformatf("%s: verdict forced in %0d, compare in %0d", what, at, ab_h(opener) + 2));
  ab_expect_closed(FutPort, 1, what);
  ab_expect_event_count(EvRangeOpen, FutPort, 0, what);
  ab_expect_event_count(EvRangeFault, FutPort, 0, what);
  ab_expect_event_count(EvBadVerdict, FutPort, verdicts + 1, what);
  reg_expect("decoder", "CNT_OPENED_A", 0, FutPort);
  reg_expect("decoder", "CNT_GAPS", gaps + 1, FutPort);
  ab_clear(FutPort, 0, unblocked);
  ab_block(ab_h(opener) + 3, unblocked);

  // the book emptied by the fault is written again before the trigger
  ab_both(FutPort, '{futures(0, 1001, 45), futures(1, 1012, 35)});
  begin
    logic [31:0] value;
    reg_read("session", "RCV_PTR", value);
    recv_ptr = value;
  end
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 545)});
  ab_finish(1);
endtask
