// sequence numbers that run on from 2^64 - 1 to 0

// sequence load of a port's channel 0, then the deferred command applied
task automatic ab_wrap_load(input int port, input longint unsigned value);
  logic [31:0] status;
  int polls = 0;
  ab_seq_load(port, value);
  do begin
    reg_read("decoder", "TMPL_STATUS", status, port);
    polls++;
  end while (status[8] && polls < 100);
  if (status[8]) fail($sformatf("sequence load of port %0d still pending after %0d reads", port, polls));
  reg_expect("decoder", "LOAD_COUNT_0", 1, port, 32'hFF);
endtask

// one copy of a packet after the first load, sent once the copy before has been captured
function automatic ab_copy_t ab_wrap_put(input int port, input int line, input ab_packet_t p,
                                         input longint unsigned first);
  ab_copy_t c = ab_put(port, p, line);
  if (p.seq != first) fail($sformatf("packet numbered from %h, planned from %h", p.seq, first));
  c.load_count = 1;
  return c;
endfunction

// a 64-bit decoder register of channel 0 read low word first, against the value given and the model's
task automatic ab_expect_wide(input int port, input string low_name, input string high_name, input int which,
                              input longint unsigned expected, input string what);
  logic [31:0] low;
  logic [31:0] high;
  reg_read("decoder", low_name, low, port);
  reg_read("decoder", high_name, high, port);
  if ({high, low} != expected)
    fail($sformatf("%s: %s of port %0d reads %h, expected %h", what, low_name, port, {high, low}, expected));
`ifdef TB_MODEL
  if (model_on && {high, low} != 64'(lpt_model_fill_state(cycle - 2, port, 0, which)))
    fail($sformatf("%s: %s of port %0d reads %h, model %h", what, low_name, port, {high, low},
                   lpt_model_fill_state(cycle - 2, port, 0, which)));
`endif
endtask

task automatic ab_expect_spec(input int port, input longint unsigned expected, input string what);
  ab_expect_wide(port, "SEQ_SPEC_LO_0", "SEQ_SPEC_HI_0", 9, expected, what);
endtask

// records of every port against the model, and the decoder events of one port
task automatic ab_wrap_finish(input int port, input int decoder_events, input string what);
  int seen = 0;
`ifdef TB_MODEL
  logic [31:0] value;
  longint total = 0;
  if (model_on) begin
    for (int p = 0; p < NumPorts; p++) begin
      reg_read("decoder", "CNT_RECORDS", value, p);
      total += value;
    end
    if (total != lpt_model_counter(3)) fail($sformatf("%s: %0d records, model %0d", what, total, lpt_model_counter(3)));
  end
`endif
  collect_records();
  foreach (events_seen[i]) if (events_seen[i].source == 8'(EvSrcDecoder + port)) seen++;
  if (seen != decoder_events)
    fail($sformatf("%s: %0d decoder events on port %0d, expected %0d", what, seen, port, decoder_events));
  reg_expect("decoder", "FAULT", 0, port, 32'h1);
  ab_expect_line_counters(port, what);
endtask

// in order across 2^64 with a window of 0
task automatic test_seq_wrap_in_order();
  localparam longint unsigned Start = 64'hFFFF_FFFF_FFFF_FFFE;
  logic [31:0] records;
  logic [31:0] duplicates;
  ab_start(0);
  ab_wrap_load(0, Start);
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 540), cash(CashIdA, 500)}), Start));
  ab_settle(0);
  ab_expect_spec(0, 1, "wrap in order, first packet");
  reg_read("decoder", "CNT_RECORDS", records, 0);
  reg_read("decoder", "CNT_DUPLICATES", duplicates, 0);

  // a buy and a sell twice over
  for (int k = 0; k < 4; k++) begin
    ab_packet_t p = ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, (k % 2 == 0) ? 540 : 480), cash(CashIdA, 500)});
    void'(ab_wrap_put(0, 0, p, 1 + 3 * k));
    ab_settle(0);
    ab_expect_spec(0, 4 + 3 * k, $sformatf("wrap in order, packet from %0d", 1 + 3 * k));
  end
  reg_expect("decoder", "CNT_RECORDS", records + 12, 0);
  reg_expect("decoder", "CNT_DUPLICATES", duplicates, 0);
  reg_expect("decoder", "CNT_GAPS", 0, 0);

  ab_finish(5);
  ab_wrap_finish(0, 0, "wrap in order");
endtask

// a fill on line B whose capture passes 2^64 - 1
task automatic test_seq_wrap_fill();
  localparam longint unsigned Start = 64'hFFFF_FFFF_FFFF_FFF4;
  ab_packet_t first;
  ab_packet_t next;
  ab_packet_t fill;
  ab_copy_t opener;
  ab_copy_t filler_copy;
  feed_msg_t msgs[$];
  logic [31:0] records;
  logic [31:0] duplicates;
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
  ab_expect_open(0, 0, 2, Start + 2, "wrap fill, range");
  ab_expect_spec(0, Start + 7, "wrap fill, range");

  // line B from V + 2: two fills, three below E, seven live numbered up to 1
  ab_feed[0].next_seq = Start + 2;
  msgs = '{cash(CashIdA, 505), cash(CashIdA, 506)};
  for (int m = 2; m < 12; m++) msgs.push_back(cash((m < 5) ? CashIdOther : CashIdA, 490 + m));
  fill = ab_packet(0, msgs);
  filler_copy = ab_wrap_put(0, 1, fill, Start + 2);
  ab_fill(filler_copy, 0, 2, 5);
  ab_settle(0);
  ab_expect_closed(0, 0, "wrap fill");
  ab_block(ab_open_cycle(opener), ab_filled_cycle(filler_copy));
  ab_expect_wide(0, "FILL_LOW_LO", "FILL_LOW_HI", 3, 2, "wrap fill");
  ab_expect_spec(0, 2, "wrap fill, after the fill");

  // line A from 2 is in order
  reg_read("decoder", "CNT_RECORDS", records, 0);
  reg_read("decoder", "CNT_DUPLICATES", duplicates, 0);
  void'(ab_wrap_put(0, 0, ab_packet(0, '{cash(CashIdA, 500), cash(CashIdA, 540), cash(CashIdA, 500)}), 2));
  ab_settle(0);
  ab_expect_spec(0, 5, "wrap fill, last packet");
  reg_expect("decoder", "CNT_RECORDS", records + 3, 0);
  reg_expect("decoder", "CNT_DUPLICATES", duplicates, 0);

  ab_finish(2);
  ab_expect_open_event(0, 0, 2, 0, "wrap fill");
  ab_expect_filled_event(0, 0, 1, "wrap fill");
  ab_expect_event_count(EvRangeFault, 0, 0, "wrap fill");
  reg_expect("decoder", "CNT_GAPS", 1, 0);
  reg_expect("decoder", "CNT_OPENED_A", 1, 0);
  ab_wrap_finish(0, 2, "wrap fill");
  if (ab_fills_applied[0] != 2 || ab_fills_refused[0] != 0)
    fail($sformatf("wrap fill: %0d fills applied and %0d refused in the reference, 2 and 0 planned",
                   ab_fills_applied[0], ab_fills_refused[0]));
endtask
