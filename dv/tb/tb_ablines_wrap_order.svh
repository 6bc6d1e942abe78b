// compares of sequence numbers on both sides of 2^64 - 1

// a message of a type that the type table does not hold
function automatic feed_msg_t ab_unlisted(input int length = 12);
  feed_msg_t m;
  m.kind = 8'h77;
  m.filler = length;
  return m;
endfunction

task automatic ab_wrap_expect(input int port, input string name, input logic [31:0] expected, input string what);
  logic [31:0] value;
  reg_read("decoder", name, value, port);
  if (value != expected)
    fail($sformatf("%s: %s of port %0d reads %0d, expected %0d", what, name, port, value, expected));
endtask

task automatic ab_wrap_expect_unit(input string unit, input string name, input logic [31:0] expected,
                                   input string what);
  logic [31:0] value;
  reg_read(unit, name, value);
  if (value != expected) fail($sformatf("%s: %s.%s reads %0d, expected %0d", what, unit, name, value, expected));
endtask

// price row of instrument A with its number and load count
task automatic ab_wrap_expect_row(input int price, input longint unsigned seq_no, input int load_count,
                                  input string what);
  reg_write("estimator", "STG_SLOT", SlotA);
  reg_write("estimator", "CMD_READ", 0);
  ab_wrap_expect_unit("estimator", "RD_PRICE", price, what);
  ab_wrap_expect_unit("estimator", "RD_SEQ_LO", seq_no[31:0], what);
  ab_wrap_expect_unit("estimator", "RD_SEQ_HI", seq_no[63:32], what);
  ab_wrap_expect_unit("estimator", "RD_LOAD_COUNT", load_count, what);
endtask

// a gap across 2^64 - 1 with a window of 0
task automatic test_seq_wrap_gap();
  localparam longint unsigned Start = 64'hFFFF_FFFF_FFFF_FFFE;
  ab_copy_t gap;
  event_rec_t found[$];
  logic [31:0] records;
  longint unblocked;
  ab_start(0);
  ab_wrap_load(0, Start);
  reg_read("decoder", "CNT_RECORDS", records, 0);

  // 2^64 - 2, 2^64 - 1 and 0 lost
  ab_feed[0].skip(3);
  gap = ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 540), cash(CashIdA, 500)}), 1);
  ab_settle(0);
  ab_expect_spec(0, 4, "wrap gap, packet from 1");
  reg_expect("decoder", "FAULT", 1, 0, 32'h1);
  ab_wrap_expect(0, "CNT_GAPS", 1, "wrap gap, packet from 1");
  ab_wrap_expect(0, "CNT_DUPLICATES", 0, "wrap gap, packet from 1");
  ab_wrap_expect(0, "CNT_RECORDS", records + 3, "wrap gap, packet from 1");

  // in order from 4, still faulted
  for (int k = 0; k < 2; k++) begin
    ab_packet_t p = ab_packet(0, '{cash(CashIdA, 540), cash(CashIdA, 480), cash(CashIdA, 500)});
    string what = $sformatf("wrap gap, packet from %0d", 4 + 3 * k);
    void'(ab_wrap_put(0, 0, p, 4 + 3 * k));
    ab_settle(0);
    ab_expect_spec(0, 7 + 3 * k, what);
    reg_expect("decoder", "FAULT", 1, 0, 32'h1);
    ab_wrap_expect(0, "CNT_GAPS", 1, what);
    ab_wrap_expect(0, "CNT_DUPLICATES", 0, what);
    ab_wrap_expect(0, "CNT_RECORDS", records + 6 + 3 * k, what);
  end

  // cleared by the host, then a buy and a sell
  ab_clear(0, 0, unblocked);
  ab_block(ab_open_cycle(gap), unblocked);
  repeat (50) @(posedge clk);
  reg_expect("decoder", "FAULT", 0, 0, 32'h1);
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 540), cash(CashIdA, 500)}), 10));
  ab_settle(0);
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 480), cash(CashIdA, 500)}), 13));
  ab_settle(0);
  ab_expect_spec(0, 15, "wrap gap, after the clear");
  ab_wrap_expect(0, "CNT_RECORDS", records + 14, "wrap gap, after the clear");

  ab_finish(2);
  ab_expect_event_count(EvSeqGap, 0, 1, "wrap gap");
  if (ab_events(EvSeqGap, 0, found) > 0 && (found[0].data[3:0] != 0 || found[0].data[47:8] != 40'd1))
    fail($sformatf("wrap gap: sequence gap event data %h, expected channel 0 and number 1", found[0].data));
  ab_expect_event_count(EvRangeOpen, 0, 0, "wrap gap");
  ab_expect_event_count(EvRangeFault, 0, 0, "wrap gap");
  ab_wrap_expect(0, "CNT_GAPS", 1, "wrap gap");
  ab_wrap_expect(0, "CNT_DUPLICATES", 0, "wrap gap");
  ab_wrap_finish(0, 1, "wrap gap");
endtask

// line B's copy of the packet that passes 2^64 - 1
task automatic test_seq_wrap_copy();
  localparam longint unsigned Start = 64'hFFFF_FFFF_FFFF_FFFE;
  ab_packet_t first;
  ab_packet_t next;
  ab_copy_t copy;
  logic [31:0] records;
  ab_start(5000);
  ab_wrap_load(0, Start);
  reg_read("decoder", "CNT_RECORDS", records, 0);

  first = ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 540), cash(CashIdA, 500)});
  void'(ab_wrap_put(0, 0, first, Start));
  ab_settle(0);
  ab_expect_spec(0, 1, "wrap copy, line A from 2^64 - 2");

  // the copy lies wholly before E
  copy = ab_wrap_put(0, 1, first, Start);
  ab_skipped(copy);
  ab_settle(0);
  ab_expect_closed(0, 0, "wrap copy, line B from 2^64 - 2");
  ab_expect_spec(0, 1, "wrap copy, line B from 2^64 - 2");
  ab_wrap_expect(0, "CNT_DUPLICATES", 3, "wrap copy, line B from 2^64 - 2");
  ab_wrap_expect(0, "CNT_GAPS", 0, "wrap copy, line B from 2^64 - 2");
  ab_wrap_expect(0, "CNT_RECORDS", records + 3, "wrap copy, line B from 2^64 - 2");

  // line A, then line B, from 1
  next = ab_packet(0, '{cash(CashIdA, 480), cash(CashIdA, 500), cash(CashIdA, 540)});
  void'(ab_wrap_put(0, 0, next, 1));
  ab_settle(0);
  copy = ab_wrap_put(0, 1, next, 1);
  ab_skipped(copy);
  ab_settle(0);
  ab_expect_closed(0, 0, "wrap copy, packets from 1");
  ab_expect_spec(0, 4, "wrap copy, packets from 1");
  ab_wrap_expect(0, "CNT_DUPLICATES", 6, "wrap copy, packets from 1");
  ab_wrap_expect(0, "CNT_GAPS", 0, "wrap copy, packets from 1");
  ab_wrap_expect(0, "CNT_RECORDS", records + 6, "wrap copy, packets from 1");

  ab_finish(3);
  ab_wrap_expect(0, "CNT_SKIPPED_B", 2, "wrap copy");
  ab_wrap_expect(0, "CNT_OPENED_A", 0, "wrap copy");
  ab_wrap_expect(0, "CNT_OPENED_B", 0, "wrap copy");
  ab_wrap_finish(0, 0, "wrap copy");
endtask

// a range open while line A carries E past 2^64 - 1
task automatic test_seq_wrap_range();
  localparam longint unsigned Start = 64'hFFFF_FFFF_FFFF_FFF4;
  ab_packet_t first;
  ab_packet_t next;
  ab_copy_t opener;
  ab_copy_t filler_copy;
  feed_msg_t msgs[$];
  logic [31:0] records;
  ab_start(5000);
  ab_wrap_load(0, Start);

  // line A loses V + 2 and V + 3
  first = ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 540)});
  ab_feed[0].skip(2);
  next = ab_packet(0, '{cash(CashIdOther, 20), cash(CashIdOther, 21), cash(CashIdOther, 22)});
  void'(ab_wrap_put(0, 0, first, Start));
  ab_settle(0);
  opener = ab_wrap_put(0, 0, next, Start + 4);
  ab_settle(0);
  ab_expect_open(0, 0, 2, Start + 2, "wrap range, range");
  ab_expect_spec(0, Start + 7, "wrap range, range");

  // eight in order take E past 2^64 - 1
  for (int m = 0; m < 8; m++) msgs.push_back(cash(CashIdOther, 30 + m));
  void'(ab_wrap_put(0, 0, ab_packet(0, msgs), Start + 7));
  ab_settle(0);
  ab_expect_open(0, 0, 2, Start + 2, "wrap range, E past 2^64 - 1");
  ab_expect_spec(0, 3, "wrap range, E past 2^64 - 1");
  ab_wrap_expect(0, "CNT_GAPS", 1, "wrap range, E past 2^64 - 1");

  // line B from V + 2 within the window
  reg_read("decoder", "CNT_RECORDS", records, 0);
  ab_feed[0].next_seq = Start + 2;
  filler_copy = ab_wrap_put(0, 1, ab_packet(0, '{cash(CashIdA, 505), cash(CashIdA, 506)}), Start + 2);
  ab_feed[0].next_seq = 3;
  ab_fill(filler_copy, 0, 2, 2);
  ab_settle(0);
  ab_expect_closed(0, 0, "wrap range, line B from V + 2");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(filler_copy));
  ab_expect_spec(0, 3, "wrap range, line B from V + 2");
  ab_expect_wide(0, "FILL_LOW_LO", "FILL_LOW_HI", 3, Start + 4, "wrap range, line B from V + 2");
  ab_wrap_expect(0, "CNT_GAPS", 1, "wrap range, line B from V + 2");
  ab_wrap_expect(0, "CNT_FILLS_B", 2, "wrap range, line B from V + 2");
  ab_wrap_expect(0, "CNT_DUPLICATES", 0, "wrap range, line B from V + 2");
  ab_wrap_expect(0, "CNT_RECORDS", records + 2, "wrap range, line B from V + 2");

  // line A from 3 is in order
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 480), cash(CashIdA, 540)}), 3));
  ab_settle(0);
  ab_expect_spec(0, 6, "wrap range, last packet");
  ab_wrap_expect(0, "CNT_RECORDS", records + 5, "wrap range, last packet");

  ab_finish(3);
  ab_expect_open_event(0, 0, 2, 0, "wrap range");
  ab_expect_filled_event(0, 0, 1, "wrap range");
  ab_expect_event_count(EvRangeFault, 0, 0, "wrap range");
  ab_expect_event_count(EvSeqGap, 0, 0, "wrap range");
  ab_wrap_expect(0, "CNT_GAPS", 1, "wrap range");
  ab_wrap_expect(0, "CNT_OPENED_A", 1, "wrap range");
  ab_wrap_expect(0, "CNT_OPENED_B", 0, "wrap range");
  ab_wrap_finish(0, 2, "wrap range");
  if (ab_fills_applied[0] != 2 || ab_fills_refused[0] != 0)
    fail($sformatf("wrap range: %0d fills applied and %0d refused in the reference, 2 and 0 planned",
                   ab_fills_applied[0], ab_fills_refused[0]));
endtask

// fill records numbered after 2^64 - 1 against a price row and a book side numbered before it
task automatic test_seq_wrap_fill_newer();
  localparam longint unsigned Start = 64'hFFFF_FFFF_FFFF_FFFC;
  localparam int Window = 100_000;
  int ports[2] = '{0, FutPort};
  ab_copy_t opener[2];
  ab_copy_t filler_copy[2];
  ab_start(Window, 1);
  reg_write("decoder", "FILL_WINDOW", Window, FutPort);
  foreach (ports[i]) ab_wrap_load(ports[i], Start);

  // instrument A and the bid of the contract at V, then four unlisted messages
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 530), ab_unlisted(), ab_unlisted(), ab_unlisted(),
                                         ab_unlisted()}), Start));
  ab_settle(0);
  void'(ab_wrap_put(FutPort, 0, ab_packet(FutPort, '{futures(0, 1002, 30), ab_unlisted(), ab_unlisted(),
                                                     ab_unlisted(), ab_unlisted()}), Start));
  ab_settle(FutPort);
  foreach (ports[i]) ab_expect_spec(ports[i], 1, "wrap fill newer, packets from V");
  ab_wrap_expect_row(530, Start, 1, "wrap fill newer, packets from V");
  ab_wrap_expect_unit("book", "C0_BID_PX", 1002, "wrap fill newer, packets from V");
  ab_wrap_expect_unit("book", "C0_BID_SZ", 30, "wrap fill newer, packets from V");

  // 1 and 2 lost on line A
  foreach (ports[i]) ab_feed[ports[i]].skip(2);
  opener[0] = ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdOther, 30)}), 3);
  ab_settle(0);
  opener[1] = ab_wrap_put(FutPort, 0, ab_packet(FutPort, '{futures(2, 1, 1)}), 3);
  ab_settle(FutPort);
  foreach (ports[i]) ab_expect_open(ports[i], 0, 2, 1, "wrap fill newer, range");

  // line B from 1 with the new price of A and the new bid
  foreach (ports[i]) ab_feed[ports[i]].next_seq = 1;
  filler_copy[0] = ab_wrap_put(0, 1, ab_packet(0, '{cash(CashIdA, 545), ab_unlisted()}), 1);
  ab_fill(filler_copy[0], 0, 2, 2);
  ab_settle(0);
  filler_copy[1] = ab_wrap_put(FutPort, 1, ab_packet(FutPort, '{futures(0, 1004, 25), ab_unlisted()}), 1);
  ab_fill(filler_copy[1], 0, 2, 2);
  ab_settle(FutPort);
  foreach (ports[i]) begin
    ab_feed[ports[i]].next_seq = 4;
    ab_expect_closed(ports[i], 0, "wrap fill newer, line B from 1");
    ab_block(ab_open_cycle(opener[i]), ab_filled_cycle(filler_copy[i]));
    ab_expect_spec(ports[i], 4, "wrap fill newer, line B from 1");
  end

  // both fills are newer than the row and the side
  ab_wrap_expect_unit("estimator", "FILLS_APPLIED0", 1, "wrap fill newer, line B from 1");
  ab_wrap_expect_unit("estimator", "FILLS_REFUSED0", 0, "wrap fill newer, line B from 1");
  ab_wrap_expect_unit("book", "FILLS_APPLIED", 1, "wrap fill newer, line B from 1");
  ab_wrap_expect_unit("book", "FILLS_REFUSED", 0, "wrap fill newer, line B from 1");
  ab_wrap_expect_row(545, 1, 1, "wrap fill newer, line B from 1");
  ab_wrap_expect_unit("book", "C0_BID_PX", 1004, "wrap fill newer, line B from 1");
  ab_wrap_expect_unit("book", "C0_BID_SZ", 25, "wrap fill newer, line B from 1");

  // a sell against the filled bid, then a buy
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 480), cash(CashIdA, 540)}), 4));
  ab_settle(0);

  ab_finish(3);
  if (ab_fills_applied[0] != 1 || ab_fills_refused[0] != 0 || ab_fills_applied[FutPort] != 1
      || ab_fills_refused[FutPort] != 0)
    fail($sformatf("wrap fill newer: reference applies %0d and %0d fills, refuses %0d and %0d, planned 1 1 0 0",
                   ab_fills_applied[0], ab_fills_applied[FutPort], ab_fills_refused[0], ab_fills_refused[FutPort]));

  // The unlisted messages are type misses, which the line counter reference would count as messages, so the
  // counters of both ports are checked here, those of the opening book on port 2 included.
  begin
    logic [31:0] value;
    longint total = 0;
    string names[5] = '{"DELIVERED", "SKIPPED", "OPENED", "FILLS", "SKIPPED_BAD"};
    foreach (ports[i]) begin
      int port = ports[i];
      int seen = 0;
      string what = $sformatf("wrap fill newer, port %0d", port);
      ab_expect_open_event(port, 0, 2, 0, what);
      ab_expect_filled_event(port, 0, 1, what);
      collect_records();
      foreach (events_seen[k]) if (events_seen[k].source == 8'(EvSrcDecoder + port)) seen++;
      if (seen != 2) fail($sformatf("%s: %0d decoder events, expected 2", what, seen));
      reg_expect("decoder", "FAULT", 0, port, 32'h1);
      ab_wrap_expect(port, "CNT_GAPS", 1, what);
      ab_wrap_expect(port, "CNT_DUPLICATES", 0, what);
      ab_wrap_expect(port, "CNT_TYPE_MISSES", 5, what);
      ab_wrap_expect(port, "CNT_MESSAGES", (port == 0) ? 6 : 5, what);
      ab_wrap_expect(port, "CNT_DELIVERED_A", 3, what);
      ab_wrap_expect(port, "CNT_DELIVERED_B", 1, what);
      ab_wrap_expect(port, "CNT_SKIPPED_A", 0, what);
      ab_wrap_expect(port, "CNT_SKIPPED_B", 0, what);
      ab_wrap_expect(port, "CNT_OPENED_A", 1, what);
      ab_wrap_expect(port, "CNT_OPENED_B", 0, what);
      ab_wrap_expect(port, "CNT_FILLS_A", 0, what);
      ab_wrap_expect(port, "CNT_FILLS_B", 1, what);
      for (int line = 0; line < 2; line++)
        for (int id = 0; id < 5; id++)
          ab_expect_model("decoder", $sformatf("CNT_%s_%s", names[id], line ? "B" : "A"), port, 0, port, line, id,
                          what);
    end
`ifdef TB_MODEL
    if (model_on) begin
      for (int p = 0; p < NumPorts; p++) begin
        reg_read("decoder", "CNT_RECORDS", value, p);
        total += value;
      end
      if (total != lpt_model_counter(3))
        fail($sformatf("wrap fill newer: %0d records, model %0d", total, lpt_model_counter(3)));
    end
`endif
  end
endtask
