// cycles from a write's handshake to its acknowledge, as the model takes them: the session acts on a write three
// cycles after the handshake and the decoder two
function automatic int rule_ack_delay(input string unit);
  return (unit == "decoder") ? 2 : 3;
endfunction

// a write whose acknowledge falls in cycle target, from the handshake latency measured on the first write of the
// test; returns the acknowledge cycle that the write got
longint rule_latency = -1;

task automatic rule_write_at(input string unit, input string name, input logic [31:0] value, input int inst_no,
                             input longint target, output longint acked);
  longint issued;
  if (rule_latency < 0) begin
    issued = cycle;
    reg_write(unit, name, value, inst_no);
    rule_latency = u_axil.completed_cycle[$] - issued;
  end else begin
    while (cycle < target - rule_ack_delay(unit) - rule_latency) @(posedge clk);
    issued = cycle;
    reg_write(unit, name, value, inst_no);
    if (u_axil.completed_cycle[$] - issued != rule_latency)
      note($sformatf("write handshake %0d cycles after its issue, %0d before", u_axil.completed_cycle[$] - issued,
                     rule_latency));
  end
  acked = u_axil.completed_cycle[$] + rule_ack_delay(unit);
endtask

// segments dropped by a RCV_PTR write acknowledged from 3 cycles before the ending beat e to 6 after it
// the capture in e + 4 is bad when drop_i comes by then, and the cut message at the segment's end goes with it
task automatic test_session_drop_capture();
  logic [63:0] id;
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  int rounds = 0;
  int partial = 0;
  session_start("session_drop_capture.txt");
  rule_write_at("session", "COUNTER_CLEAR", 0, 0, 0, low);
  while (session_frames.exists($sformatf("s%0d", rounds))) begin
    string tag = $sformatf("s%0d", rounds);
    string what = $sformatf("%s dropped", tag);
    lpt_tb_frame f = session_frame(tag);
    logic [31:0] next = trim_end(tag);
    longint ending;
    longint acked;
    session_fire(0, id, what);
    serdes[FutPort].push(f);
    wait_frame_start(f);
    ending = held_beat(f, frame_payload(tag) - 1);
    repeat (14) @(posedge clk);
    reg_write("session", "CONTROL", 0);
    rule_write_at("session", "RCV_PTR", next, 0, ending - 3 + rounds, acked);
    reg_write("session", "CONTROL", 1);
    wait_serdes_idle(FutPort);
    session_rx_record(f);
    repeat (150) @(posedge clk);
    session_model_resp_state(what, value);
    note($sformatf("%s: pointer write acknowledged %0d cycles after the ending beat, RESP_STATE %b", what,
                   acked - ending, value[3:0]));
    if (value[0]) partial++;
    expect_recv(next, what);
    expect_halt(0, what);
    held_model_expect(what);
    reg_write("decoder", "RESP_RESET", 1, FutPort);
    reg_read("risk", "FREE_LO", low);
    reg_read("risk", "FREE_HI", high);
    if ({high, low} !== '1) begin
      note($sformatf("%s: order %h released by the host", what, id));
      release_order(id);
      repeat (20) @(posedge clk);
    end
    expect_free('1, what);
    rounds++;
  end
  note($sformatf("cut message kept by %0d of %0d captures", partial, rounds));
  if (partial == 0 || partial == rounds) fail("the writes did not cross the capture cycle");
  session_finish("pointer writes around a capture");
endtask

// A RESP_RESET acknowledged in cycle a inside a segment drops the responses of the beats at a - 2 to a, and the next
// beat starts a message. Each accepted response fills three beats, so one of them ends in that window.
task automatic test_session_reset_in_segment();
  logic [31:0] value;
  logic [31:0] sent_before;
  logic [31:0] sent_after;
  int rounds = 0;
  session_start("session_reset_in_segment.txt");
  rule_write_at("session", "COUNTER_CLEAR", 0, 0, 0, value);
  while (session_frames.exists($sformatf("r%0d", rounds))) begin
    string tag = $sformatf("r%0d", rounds);
    string what = $sformatf("%s reset inside", tag);
    lpt_tb_frame f = session_frame(tag);
    longint first;
    longint acked;
    if (rounds > 0) held_move(tag);
    reg_read("decoder", "CNT_RESPONSES", sent_before, FutPort);
    serdes[FutPort].push(f);
    wait_frame_start(f);

    // the first accepted response starts at payload byte 10, in lane 0 of frame beat 8
    first = held_beat(f, 10);
    rule_write_at("decoder", "RESP_RESET", 1, FutPort, first + 12 + rounds, acked);
    wait_serdes_idle(FutPort);
    session_rx_record(f);
    repeat (150) @(posedge clk);
    reg_read("decoder", "CNT_RESPONSES", sent_after, FutPort);
    session_model_resp_state(what, value);
    note($sformatf("%s: RESP_RESET acknowledged %0d beats after the first accepted response, %0d responses, RESP_STATE %b",
                   what, acked - first, sent_after - sent_before, value[3:0]));
    if (sent_after - sent_before >= 12) fail($sformatf("%s: no response dropped by the reset", what));
    held_model_expect(what);
    rounds++;
  end

  session_finish("stream reset inside a segment");
endtask

// malformed byte (payload byte 59) in the beats at a - 2, a - 1 and a of a RESP_RESET acknowledged in cycle a
// the beat at a is not checked, and the zero bytes framed after it give one more finding of length 0
task automatic test_session_reset_finding();
  logic [31:0] value;
  session_start("session_reset_in_segment.txt");
  rule_write_at("session", "COUNTER_CLEAR", 0, 0, 0, value);
  for (int k = 0; k < 3; k++) begin
    string tag = $sformatf("m%0d", k);
    int behind = (k == 2) ? 0 : k + 1;
    string what = $sformatf("%s reset %0d beats after the malformed byte", tag, behind);
    lpt_tb_frame f = session_frame(tag);
    longint beat;
    longint acked;
    logic [31:0] found_before;
    logic [31:0] found_after;
    held_move(tag);
    reg_read("decoder", "CNT_MALFORMED", found_before, FutPort);
    serdes[FutPort].push(f);
    wait_frame_start(f);
    beat = held_beat(f, 59);
    rule_write_at("decoder", "RESP_RESET", 1, FutPort, beat + behind, acked);
    wait_serdes_idle(FutPort);
    session_rx_record(f);
    repeat (150) @(posedge clk);
    reg_read("decoder", "CNT_MALFORMED", found_after, FutPort);
    session_model_resp_state(what, value);
    note($sformatf("%s: malformed byte in the beat at a - %0d, %0d findings, RESP_STATE %b", tag, acked - beat,
                   found_after - found_before, value[3:0]));
    if (acked - beat != behind) fail($sformatf("%s: RESP_RESET acknowledged %0d cycles after the beat, expected %0d",
                                               tag, acked - beat, behind));
    if (found_after - found_before != 32'((behind > 0) + 1))
      fail($sformatf("%s: %0d findings, expected %0d", tag, found_after - found_before, (behind > 0) + 1));
    held_model_expect(what);
  end
  session_finish("stream reset beside a finding");
endtask

// A futures packet of port 2 loses its done, so its capture is held, and the next packet's capture applies it as
// bad. Its restore wins over the next packet's sequence write, so a third packet in sequence finds a gap.
task automatic test_session_held_packet();
  logic [31:0] bad_before;
  logic [31:0] bad_after;
  logic [31:0] gaps_before;
  logic [31:0] gaps_after;
  int packet_id;
  session_start("session_held_reuse.txt");
  reg_read("decoder", "CNT_BAD_VERDICTS", bad_before, FutPort);
  reg_read("decoder", "CNT_GAPS", gaps_before, FutPort);
  trim_drop_next_done(packet_id);
  review_send(FutPort, '{filler(12)}, 0, 40);
  trim_check_dropped(packet_id, "first packet");
  review_send(FutPort, '{filler(12)}, 0, 60);
  reg_read("decoder", "CNT_BAD_VERDICTS", bad_after, FutPort);
  if (bad_after - bad_before != 1)
    fail($sformatf("%0d bad verdicts after the second packet, expected 1", bad_after - bad_before));
  review_send(FutPort, '{filler(12)}, 0, 60);
  reg_read("decoder", "CNT_GAPS", gaps_after, FutPort);
  if (gaps_after - gaps_before != 1) fail($sformatf("%0d gaps after the third packet, expected 1", gaps_after - gaps_before));
  if (count_events(EvBadVerdict, EvSrcDecoder + FutPort) != 1)
    fail($sformatf("%0d bad verdict events of port 2", count_events(EvBadVerdict, EvSrcDecoder + FutPort)));
  held_model_expect("held packet capture");
  port_fault_clear();
  session_finish("held packet capture applied by the next one");
endtask

// byte strobes on the session's registers and on RESP_RESET
task automatic test_session_write_strobes();
  logic [63:0] id;
  logic [31:0] value;
  logic [1:0] resp;
  logic [31:0] drops;
  session_start("session_write_strobes.txt");
  session_fire(0, id, "buy");

  // bytes 0 and 2 of the pointer
  reg_write("session", "CONTROL", 0);
  u_axil.write_strb(reg_addr("session", "RCV_PTR"), 32'h1122_3344, 4'b0101, resp);
  reg_expect("session", "RCV_PTR", {session_recv_start[31:24], 8'h22, session_recv_start[15:8], 8'h44});
  held_model_expect("pointer written with strobes 0101");
  reg_write("session", "RCV_PTR", session_recv_start);

  // enable without byte 0 is not taken, so the parser drops the segment
  u_axil.write_strb(reg_addr("session", "CONTROL"), 32'h1, 4'b1110, resp);
  reg_read("parser", "DROP_TCP", drops, FutPort);
  session_send("part");
  reg_expect("parser", "DROP_TCP", drops + 1, FutPort);
  expect_position(0, Clip, 0, "segment while disabled");
  held_model_expect("enable without byte 0");
  u_axil.write_strb(reg_addr("session", "CONTROL"), 32'h1, 4'b0001, resp);
  session_send("part");
  expect_position(2, 3, 0, "segment after a strobed enable");
  session_model_resp_state("cut done", value);
  if (value[0] !== 1'b1) fail($sformatf("RESP_STATE %b after the cut done, expected partial", value[3:0]));

  // the decoder takes RESP_RESET whole whatever the strobes
  u_axil.write_strb(reg_addr("decoder", "RESP_RESET", FutPort), 32'h1, 4'b0010, resp);
  session_model_resp_state("strobed RESP_RESET", value);
  if (value[3:0] !== 4'b0000) fail($sformatf("RESP_STATE %b after a strobed RESP_RESET", value[3:0]));

  reg_write("session", "CONTROL", 0);
  reg_write("session", "RCV_PTR", frame_seq("next"));
  reg_write("session", "CONTROL", 1);
  session_send("next");
  trim_expect(5, 0, 0, trim_end("next"), "fill and done after the moved pointer");
  expect_free('1, "order done");
  session_finish("write strobes");
endtask

// fill template of the session case files, type 0x62
localparam int FillTemplate = 5;

// the fill template with its size field at offset size_at, staged for a load command. With the size on the leaves
// field the leaves field is disabled, because two fields may not share a byte.
task automatic rule_fill_template(input int size_at);
  reg_write("decoder", "TMPL_KIND", 4, FutPort);
  reg_write("decoder", "TMPL_ID", 0, FutPort);
  reg_write("decoder", "TMPL_PRICE", {1'b1, 15'h0, 16'd12}, FutPort);
  reg_write("decoder", "TMPL_SIZE", {1'b1, 15'h0, 16'(size_at)}, FutPort);
  reg_write("decoder", "TMPL_SIDE", 0, FutPort);
  reg_write("decoder", "TMPL_ORDER_ID", {1'b1, 15'h0, 16'd4}, FutPort);
  reg_write("decoder", "TMPL_LEAVES", (size_at == 20) ? 32'h0 : {1'b1, 15'h0, 16'd20}, FutPort);
endtask

// A template load acknowledged with a segment's first payload beat waits for a cycle without a payload beat. With a
// bubble after the first fill, the second fill's type byte comes after the load and takes the new size offset, the
// leaves field. Without a bubble the load waits for the segment's end and both fills keep the old one.
task automatic test_session_template_bubble();
  logic [63:0] id;
  logic [31:0] value;
  longint acked;
  session_start("session_template_bubble.txt");
  rule_write_at("session", "COUNTER_CLEAR", 0, 0, 0, acked);
  for (int k = 0; k < 2; k++) begin
    string tag = $sformatf("t%0d", k);
    lpt_tb_frame f = session_frame(tag);
    longint first;
    session_fire(0, id, tag);
    session_expect_id(id, k, 0, tag);
    if (k == 1) begin
      rule_fill_template(16);
      reg_write("decoder", "TMPL_CMD", FillTemplate, FutPort);
    end
    rule_fill_template(20);
    serdes[FutPort].push(f);
    wait_frame_start(f);
    first = held_beat(f, 0);

    // The first fill's type byte is in block 8 and the second fill's in block 11, so two bubbles go in once block 8
    // is out. They are asked for beside the load, whose write ends after block 8.
    if (k == 0)
      fork
        begin
          while (f.block_cycle[8] < 0) @(posedge clk);
          serdes[FutPort].bubbles(2);
        end
      join_none
    rule_write_at("decoder", "TMPL_CMD", FillTemplate, FutPort, first, acked);
    wait_serdes_idle(FutPort);
    session_rx_record(f);
    repeat (150) @(posedge clk);
    note($sformatf("%s: template load acknowledged %0d cycles after the first payload beat, blocks 7 to 12 in %0d %0d %0d %0d %0d %0d",
                   tag, acked - first, f.block_cycle[7], f.block_cycle[8], f.block_cycle[9], f.block_cycle[10],
                   f.block_cycle[11], f.block_cycle[12]));
    reg_read("decoder", "TMPL_STATUS", value, FutPort);
    if (value[2:0] != 0) fail($sformatf("%s: template load code %0d", tag, value[2:0]));
    held_model_expect(tag);
    expect_free('1, tag);
  end
  expect_position(4 + 2, 0, 0, "second fill of the first round by its leaves, both of the second by their size");
  session_finish("template load inside a segment");
endtask
