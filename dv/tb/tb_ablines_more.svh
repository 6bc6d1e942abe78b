// reset during an open range, with accesses posted for the first cycle after it
task automatic test_ab_reset_mid_fill();
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_copy_t c;
  int ids[3];
  logic [31:0] data;
  logic [1:0] resp;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 502)});
  lost = ab_packet(0, '{cash(CashIdA, 503)});
  next = ab_packet(0, '{cash(CashIdA, 504)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, 1, lost.seq, "reset mid fill, range");
  reg_write("decoder", "SEQ_LOAD_LO", 32'd900, 1);
  reg_write("decoder", "SEQ_CMD", 0, 1);
  repeat (20) @(posedge clk);
  reg_expect("decoder", "LOAD_COUNT_0", 1, 1, 32'hFF);

  // the records before reset are compared while the model still holds their predictions
  assert_reset(3);
  collect_records();
  ids[0] = u_axil.post_read(reg_addr("decoder", "FILL_OPEN", 0));
  ids[1] = u_axil.post_write(reg_addr("decoder", "FILL_WINDOW", 1), 32'd77);
  ids[2] = u_axil.post_read(reg_addr("decoder", "FILL_WINDOW", 0));
  u_axil.wait_read(ids[0], data, resp);
  if (resp !== 2'b00 || data[0] !== 1'b0) fail($sformatf("FILL_OPEN %h answered %b in the first access", data, resp));
  if (u_axil.read_accept_cycle[ids[0]] != reset_rise_cycle + 3)
    fail($sformatf("first access accepted in cycle %0d, reset released in %0d", u_axil.read_accept_cycle[ids[0]],
                   reset_rise_cycle));
  u_axil.wait_write(ids[1], resp);
  if (resp !== 2'b00) fail($sformatf("FILL_WINDOW write after reset answered %b", resp));
  u_axil.wait_read(ids[2], data, resp);
  if (resp !== 2'b00 || data !== 0) fail($sformatf("FILL_WINDOW %h answered %b after reset", data, resp));
  u_axis.flush();
  record_cursor = 0;
  events_seen.delete();
  sent_feed.delete();
  sent_msgs.delete();
  ab_sent.delete();
  ab_block_from.delete();
  ab_block_to.delete();
  for (int p = 0; p < NumPorts; p++) feed_seq[p] = 0;
  wait_ready();
  for (int p = 0; p < NumPorts; p++) wait_lock(p);

  // the fill state, load counts, counters and window are cleared
  reg_expect("decoder", "FILL_WINDOW", 77, 1);
  reg_expect("decoder", "FILL_WINDOW", 0, 0);
  reg_expect("decoder", "FILL_OPEN", 0, 0);
  reg_expect("decoder", "LOAD_COUNT_0", 0, 1);
  reg_expect("decoder", "CNT_OPENED_A", 0, 0);
  reg_expect("decoder", "CNT_GAPS", 0, 0);
  reg_expect("decoder", "CNT_DELIVERED_A", 0, 0);
  reg_expect("decoder", "CNT_SKIPPED_B", 0, 0);
  reg_write("decoder", "FILL_SELECT", 0, 0);
  reg_expect("decoder", "FILL_STATE", 0, 0);
  reg_expect("decoder", "FILL_DEADLINE", 0, 0);

  // set up again: the first packet of the channel is compared with 0
  setup_trading(0, 0);
  send_feed(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  wait_serdes_idle(FutPort);
  ab_setup_lines(4000, 2);
  lost = ab_packet(0, '{cash(CashIdA, 530)});
  if (lost.seq != 0) fail($sformatf("reset mid fill: stream restarts at %0d", lost.seq));
  next = ab_packet(0, '{cash(CashIdA, 531)});
  opener = ab_put(0, next, 1);
  ab_settle(0, 100);
  ab_expect_open(0, 1, 1, 0, "after reset, range from 0");
  fill = ab_put(0, lost, 0);
  ab_fill(fill, 0, 1, 1);
  c = ab_put(0, next, 0);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_expect_closed(0, 0, "after reset, filled");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 545)});
  ab_finish(1);
  ab_expect_event_count(EvRangeOpen, 0, 1, "after reset");
  ab_expect_filled_event(0, 0, 0, "after reset");
  ab_expect_line_counters(0, "after reset");
endtask

// futures lines on port 2 with session segments between them: one book side filled, the other refused
task automatic test_ab_futures();
  ab_packet_t lost;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t fill;
  ab_copy_t c;
  session_start("session_segments.txt");
  ab_setup_lines(4000, 3);
  ab_feed[FutPort].next_seq = feed_seq[FutPort];
  session_send("s1");
  lost = ab_packet(FutPort, '{futures(0, 999, 30), futures(1, 1012, 35)});
  next = ab_packet(FutPort, '{futures(0, 1001, 45)});
  opener = ab_put(FutPort, next, 0);
  serdes[FutPort].push(session_frame("s2"));
  ab_settle(FutPort, 100);
  ab_expect_open(FutPort, 0, 2, lost.seq, "futures range");

  // the contract is blocked while its channel's range is open
  ab_both(0, '{cash(CashIdA, 540)});
  fill = ab_put(FutPort, lost, 1);
  ab_fill(fill, 0, 2, 2);
  serdes[FutPort].push(session_frame("s3"));
  c = ab_put(FutPort, next, 1);
  ab_skipped(c);
  ab_settle(FutPort, 150);
  ab_expect_closed(FutPort, 0, "futures filled");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
  reg_expect("book", "C0_BID_PX", 1001);
  reg_expect("book", "C0_BID_SZ", 45);
  reg_expect("book", "C0_ASK_PX", 1012);
  reg_expect("book", "C0_ASK_SZ", 35);
  // one fill response in each of the three in-order segments
  reg_expect("decoder", "CNT_RESPONSES", 3, FutPort);
  session_model_counters("futures lines");
  // orders acknowledge the segments taken
  begin
    logic [31:0] value;
    reg_read("session", "RCV_PTR", value);
    recv_ptr = value;
  end

  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 545)});
  ab_finish(1);
  if (ab_fills_applied[FutPort] != 1 || ab_fills_refused[FutPort] != 1)
    fail("futures: the reference does not apply the ask and refuse the bid");
  ab_expect_filled_event(FutPort, 0, 1, "futures");
  ab_expect_line_counters(FutPort, "futures");
endtask

// a fill whose update enters the estimator around a weight-bank swap
task automatic test_ab_fill_swap();
  ab_start(4000);
  // a live record first, because a fill of message 0 is not newer than the set-up's price write
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < 6; round++) begin
    int delta = 3 + round;
    ab_packet_t lost = ab_packet(0, '{cash(CashIdA, 520 + round)});
    ab_packet_t next = ab_packet(0, '{cash(CashIdOther, round)});
    ab_copy_t opener = ab_put(0, next, 0);
    ab_copy_t fill;
    ab_copy_t c;
    longint t;
    int id;
    logic [1:0] resp;
    ab_settle(0, 100);
    fill = ab_put(0, lost, 1);
    ab_fill(fill, 0, 1, 1);
    c = ab_put(0, next, 1);
    ab_skipped(c);
    wait_frame_start(fill.frame);
    t = fill.frame.block_cycle[0] + 1 + fill.frame.price_end[0] / 8;
    while (cycle < t + delta - 1) @(posedge clk);
    id = u_axil.post_write(reg_addr("estimator", "CMD_SWAP"), 32'h1);
    u_axil.wait_write(id, resp);
    if (u_axil.write_accept_cycle[id] != t + delta)
      fail($sformatf("fill swap: handshake in cycle %0d, wanted %0d", u_axil.write_accept_cycle[id], t + delta));
    swap_from.push_back(u_axil.write_accept_cycle[id] + 5 - 18);
    ab_settle(0, 100);
    ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
    ab_expect_index($sformatf("fill swap, handshake at t + %0d", delta));
    // a trigger on bank B, then back to bank A and re-armed
    ab_both(0, '{cash(CashIdA, 501)});
    id = u_axil.post_write(reg_addr("estimator", "CMD_SWAP"), 32'h1);
    u_axil.wait_write(id, resp);
    swap_from.push_back(u_axil.write_accept_cycle[id] + 5 - 18);
    repeat (100) @(posedge clk);
    ab_both(0, '{cash(CashIdA, 500)});
  end
  ab_finish(2);
  ab_expect_event_count(EvRangeFilled, 0, 6, "fill swap");
  ab_expect_line_counters(0, "fill swap");
endtask

// a fill on lane 0 and a live record on lane 1 of the same index in the same cycle
task automatic test_ab_fill_live_same_cycle();
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 500)});
  for (int round = 0; round < 2; round++) begin
    ab_packet_t lost = ab_packet(0, '{cash(CashIdA, 520 - 30 * round)});
    ab_packet_t next = ab_packet(0, '{cash(CashIdOther, round)});
    ab_packet_t live = ab_packet(1, '{cash(CashIdB, 515 - 30 * round)});
    ab_copy_t opener = ab_put(0, next, 0);
    ab_copy_t fill;
    ab_copy_t trigger;
    ab_copy_t c;
    ab_settle(0, 100);
    fill = ab_put(0, lost, 1);
    trigger = ab_put(1, live, 0);
    ab_fill(fill, 0, 1, 1);
    c = ab_put(0, next, 1);
    ab_skipped(c);
    c = ab_put(1, live, 1);
    ab_skipped(c);
    ab_settle(0, 100);
    wait_serdes_idle(1);
    if (fill.frame.byte_cycle(fill.frame.price_end[0]) != trigger.frame.byte_cycle(trigger.frame.price_end[0]))
      fail($sformatf("same cycle: fill price byte in cycle %0d, live one in %0d",
                     fill.frame.byte_cycle(fill.frame.price_end[0]),
                     trigger.frame.byte_cycle(trigger.frame.price_end[0])));
    ab_block(ab_open_cycle(opener), ab_filled_cycle(fill));
    ab_expect_index($sformatf("fill and live record in one cycle, round %0d", round));
    ab_both(0, '{cash(CashIdA, 500)});
    ab_both(1, '{cash(CashIdB, 505)});
  end
  ab_finish(2);
  ab_expect_line_counters(0, "same cycle");
  ab_expect_line_counters(1, "same cycle");
endtask

// Marks of a planned arrival order, from the sequence cases with a fill window. The plan holds no second gap
// and no gap after a fault, and either fails the stimulus.
function automatic void ab_classify(input longint unsigned expected, ref lpt_tb_lines_pkg::lpt_tb_ab_copy order[$],
                                    output int ranges, output int bad[2], output int faults);
  bit open = 0;
  longint unsigned low;
  longint unsigned high;
  int line;
  ranges = 0;
  faults = 0;
  bad = '{0, 0};
  foreach (order[i]) begin
    lpt_tb_lines_pkg::lpt_tb_ab_copy c = order[i];
    longint unsigned s = c.packet.seq;
    int n = c.packet.count;
    bit fills = open && c.line != line && s <= low && low < s + longint'(n);
    if (c.bad) begin
      if (s + longint'(n) > expected || fills) fail($sformatf("stimulus: bad copy %0d is not skipped whole", i));
      ab_skipped(c);
      bad[c.line]++;
      continue;
    end
    if (s > expected) begin
      if (open) fail($sformatf("stimulus: copy %0d is a second gap", i));
      if (faults > 0) fail($sformatf("stimulus: copy %0d is a gap on a faulted channel", i));
      open = 1;
      low = expected;
      high = s - 1;
      line = c.line;
      ranges++;
      c.live_from = 0;
      expected = s + longint'(n);
    end else if (fills) begin
      int first = int'(low - s);
      int last = int'(high + 1 - s);
      if (last > n) last = n;
      c.fill_first = first;
      c.fill_end = last;
      c.live_from = (expected - s < longint'(n)) ? int'(expected - s) : n;
      if (s + longint'(n) > low) low = s + longint'(n);
      if (low > high) open = 0;
      if (s + longint'(n) > expected) expected = s + longint'(n);
    end else begin
      // lost on both lines: the range closes with a fault and nothing fills it
      if (open && c.line != line && low < s && s <= expected) begin
        open = 0;
        faults++;
      end
      c.live_from = (expected - s < longint'(n)) ? int'(expected - s) : n;
      if (s + longint'(n) > expected) expected = s + longint'(n);
    end
  end
  if (open) fail("stimulus: a range is left open at the end of the plan");
endfunction

// Both cash ports, both lines back to back at the port's rate, with random loss, bursts, duplicates, bad
// trailing copies and lead swaps. Every message is delivered once, live or as a fill, but for one packet that
// one port loses on both lines late in its stream, which faults the channel until the host clears it.
task automatic test_ab_random();
  localparam int Packets = 60;
  localparam int Messages = 22;
  lpt_tb_rng rng = new(seed * 977 + 5);
  int ranges[2];
  int bad[2][2];
  int total[2];
  int faults[2];
  int both_port = int'(seed % 2);
  longint random_start;
  ab_start(20000);
  random_start = cycle;
  u_axis.ready_permille = rng.range(300, 1000);
  note($sformatf("ab random: stream tready %0d permille", u_axis.ready_permille));
  for (int p = 0; p < NumCashPorts; p++) begin
    lpt_tb_lines_pkg::lpt_tb_ab_copy order[$];
    longint unsigned start = ab_feed[p].next_seq;
    int first = ab_feed[p].packets.size();
    int b[2];
    serdes[p].ipg = 12;
    ab_feed[p].loss_permille = 250;
    ab_feed[p].quiet_after_loss = 3;
    ab_feed[p].burst_permille = 300;
    ab_feed[p].burst_max = 4;
    ab_feed[p].dup_permille = 40;
    ab_feed[p].bad_permille = 50;
    ab_feed[p].swap_permille = 60;
    ab_feed[p].lag_max = 2;
    // one port loses a packet on both lines late in its stream
    if (p == both_port) ab_feed[p].both_lost_at = int'(Packets * 6 / 10) + rng.below(Packets / 5);
    for (int n = 0; n < Packets; n++) begin
      feed_msg_t msgs[$];
      for (int m = 0; m < Messages; m++) begin
        feed_msg_t c = cash((p == 0) ? CashIdA : CashIdB, 496 + rng.below(10));
        c.filler = 32;
        msgs.push_back(c);
      end
      void'(ab_packet(p, msgs));
    end
    total[p] = Packets * Messages;
    ab_feed[p].plan(first, first + Packets - 1, order);
    ab_classify(start, order, ranges[p], b, faults[p]);
    bad[p] = b;
    if (p == both_port) begin
      if (faults[p] != 1) fail($sformatf("stimulus: %0d losses on both lines planned on port %0d", faults[p], p));
      total[p] -= Messages;
    end
    note($sformatf({"ab random port %0d: %0d copies, %0d and %0d lost, %0d ranges, %0d and %0d bad, %0d swaps, ",
                    "%0d lost on both lines"}, p, order.size(), ab_feed[p].lost[0].size(),
                   ab_feed[p].lost[1].size(), ranges[p], b[0], b[1], ab_feed[p].swaps, faults[p]));
    foreach (order[i]) ab_push(p, order[i]);
  end
  for (int p = 0; p < NumCashPorts; p++) wait_serdes_idle(p);
  repeat (300) @(posedge clk);

  for (int p = 0; p < NumCashPorts; p++) begin
    int delivered[longint];
    foreach (ab_sent[i]) begin
      lpt_tb_lines_pkg::lpt_tb_ab_copy c = ab_sent[i];
      if (c.frame.port != p) continue;
      for (int m = 0; m < c.packet.count; m++)
        if (m >= c.live_from || ab_fill_leaves(c, m)) delivered[longint'(c.packet.seq) + m]++;
    end
    if (delivered.num() != total[p]) fail($sformatf("stimulus: %0d of %0d messages of port %0d planned to arrive",
                                                    delivered.num(), total[p], p));
    foreach (delivered[s]) if (delivered[s] != 1) fail($sformatf("stimulus: message %0d planned %0d times", s,
                                                                  delivered[s]));
    reg_expect("decoder", "CNT_RECORDS", total[p], p);
    reg_expect("decoder", "CNT_GAPS", ranges[p], p);
    reg_expect("decoder", "CNT_MALFORMED", 0, p);
    reg_expect("decoder", "CNT_BAD_VERDICTS", 0, p);
    reg_expect("decoder", "CNT_SKIPPED_BAD_A", bad[p][0], p);
    reg_expect("decoder", "CNT_SKIPPED_BAD_B", bad[p][1], p);
    reg_expect("decoder", "FAULT", faults[p], p, 32'h1);
    reg_expect("decoder", "FILL_OPEN", 0, p, 32'h1);
    reg_expect("lookup", "LOOKUPS", total[p], p);
    ab_expect_event_count(EvRangeOpen, p, ranges[p], "ab random");
    ab_expect_event_count(EvRangeFilled, p, ranges[p] - faults[p], "ab random");
    ab_expect_event_count(EvRangeFault, p, faults[p], "ab random");
    if (faults[p] > 0) ab_expect_fault_event(p, 0, 3, -1, Messages, "ab random, lost on both lines");
    ab_expect_line_counters(p, "ab random");
  end

  // the host clears the fault of the message lost on both lines, then one order
  begin
    longint unblocked;
    ab_clear(both_port, 0, unblocked);
    ab_block(random_start, unblocked);
    reg_expect("decoder", "FAULT", 0, both_port, 32'h1);
  end
  ab_both(0, '{cash(CashIdA, 540)});
  ab_finish(1);
endtask

// A malformed packet during a range (cause 7, in place of EvMalformed) and a lock loss during a range, which
// closes it with the fault of every channel of the port and no decoder event.
task automatic test_ab_range_faults();
  ab_packet_t lost;
  ab_packet_t next;
  ab_packet_t cut;
  ab_copy_t opener;
  ab_copy_t c;
  longint unblocked;
  logic [31:0] value;
  int guard;
  ab_start(4000);
  ab_both(0, '{cash(CashIdA, 540)});
  ab_both(0, '{cash(CashIdA, 500)});

  // a message of 4 bytes in the next packet in sequence
  lost = ab_packet(0, '{cash(CashIdA, 510)});
  next = ab_packet(0, '{cash(CashIdA, 511)});
  opener = ab_put(0, next, 0);
  ab_settle(0, 100);
  ab_expect_open(0, 0, 1, lost.seq, "malformed in a range, range");
  cut = ab_packet(0, '{filler(4)});
  c = ab_put(0, cut, 0);
  ab_skipped(c);
  ab_settle(0, 100);
  ab_expect_closed(0, 1, "malformed in a range");
  ab_expect_fault_event(0, 0, 7, 0, 1, "malformed in a range");
  ab_expect_event_count(EvMalformed, 0, 0, "malformed in a range");
  ab_expect_event_count(EvBadVerdict, 0, 1, "malformed in a range");
  reg_expect("decoder", "CNT_MALFORMED", 1, 0);
  reg_expect("decoder", "CNT_BAD_VERDICTS", 1, 0);
  // the restore returns E to the end of the opening packet
  c = ab_put(0, lost, 1);
  ab_skipped(c);
  c = ab_put(0, next, 1);
  ab_skipped(c);
  ab_settle(0, 100);
  reg_expect("decoder", "CNT_FILLS_B", 0, 0);
  ab_feed[0].next_seq = cut.seq;
  ab_reload_and_clear(0, 511, next.seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);

  // lock loss on port 1 during a range of its channel 0
  lost = ab_packet(1, '{cash(CashIdB, 506)});
  next = ab_packet(1, '{cash(CashIdB, 507)});
  opener = ab_put(1, next, 1);
  ab_settle(1, 100);
  ab_expect_open(1, 1, 1, lost.seq, "lock loss, range");
  if (!serdes[1].idle()) fail("lock loss: port 1 not idle");
  serdes[1].inject_bad_sh(24);
  guard = 0;
  do begin
    reg_read("pcs", "STATUS", value, 1);
    guard++;
  end while (value[0] !== 1'b0 && guard < 50);
  if (value[0] !== 1'b0) fail("lock loss: port 1 kept its lock");
  wait_lock(1);
  repeat (50) @(posedge clk);
  ab_expect_closed(1, 1, "lock loss");
  reg_expect("decoder", "FAULT", 32'hFFFF, 1);
  ab_expect_event_count(EvRangeFault, 1, 0, "lock loss");
  ab_expect_event_count(EvRangeFilled, 1, 0, "lock loss");
  c = ab_put(1, lost, 0);
  ab_skipped(c);
  c = ab_put(1, next, 0);
  ab_skipped(c);
  ab_settle(1, 100);
  reg_expect("decoder", "CNT_FILLS_A", 0, 1);
  ab_reload_and_clear(1, 507, next.seq, 0, unblocked);
  ab_block(ab_open_cycle(opener), unblocked);
  ab_both(0, '{cash(CashIdA, 500)});
  ab_both(0, '{cash(CashIdA, 546)});
  ab_finish(2);
  ab_expect_line_counters(1, "lock loss");
endtask
