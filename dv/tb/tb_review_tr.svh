// stream records, counters and frame ID of port 2 before a segment is sent
typedef struct {
  int records;
  int events;
  logic [31:0] decoded;
  logic [31:0] applied;
  logic [31:0] response_drops;
  logic [31:0] segment_drops;
  int frame_id;
} tr_mark_t;

task automatic tr_mark(output tr_mark_t mark);
  logic [31:0] value;
  collect_records();
  mark.records = side_records_seen.size();
  mark.events = events_seen.size();
  reg_read("decoder", "CNT_RESPONSES", mark.decoded, FutPort);
  reg_read("risk", "RESP_APPLIED", mark.applied);
  reg_read("event_log", "RESP_DROPS", mark.response_drops);
  reg_read("event_log", "SEG_DROPS", mark.segment_drops);
  reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
  mark.frame_id = int'(value[3:0]);
endtask

// The responses of the segments sent since the mark: every one decoded and applied, and every record on the stream
// or counted as dropped. Segment records are checked only when none was dropped.
task automatic tr_expect_responses(input tr_mark_t mark, input int count, input int frames, input string what);
  logic [31:0] decoded;
  logic [31:0] applied;
  logic [31:0] response_drops;
  int seen = 0;
  repeat (400) @(posedge clk);
  reg_read("decoder", "CNT_RESPONSES", decoded, FutPort);
  reg_read("risk", "RESP_APPLIED", applied);
  reg_read("event_log", "RESP_DROPS", response_drops);
  if (decoded - mark.decoded != 32'(count))
    fail($sformatf("%s: %0d responses decoded, expected %0d", what, decoded - mark.decoded, count));
  if (applied - mark.applied != 32'(count))
    fail($sformatf("%s: %0d responses applied, expected %0d", what, applied - mark.applied, count));
  collect_records();
  for (int i = mark.records; i < side_records_seen.size(); i++) begin
    logic [63:0] head = side_records_seen[i].beats[0];
    int offset = int'(4'(head[15:12] - 4'(mark.frame_id)));
    if (head[7:0] != 8'h03) continue;
    seen++;
    if (head[19:16] != 4'd0) fail($sformatf("%s: response record with outcome %0d", what, head[19:16]));
    if (offset >= frames)
      fail($sformatf("%s: response record of frame %0d, the segments have %0d to %0d", what, head[15:12],
                     mark.frame_id, (mark.frame_id + frames - 1) % 16));
  end
  if (seen + int'(response_drops - mark.response_drops) != count)
    fail($sformatf("%s: %0d response records and %0d dropped, expected %0d in all", what, seen,
                   response_drops - mark.response_drops, count));
  reg_expect("risk", "RESP_LOST", 0);
  reg_expect("risk", "RESP_LEVEL", 0);
  reg_expect("risk", "STATUS", 0, 0, 32'h8);
  reg_expect("decoder", "CNT_MALFORMED", 0, FutPort);
  note($sformatf("%s: %0d responses, %0d records seen and %0d dropped", what, count, seen,
                 response_drops - mark.response_drops));
endtask

// segment records of the frame since the mark, with their kinds in order
task automatic tr_expect_segment_records(input tr_mark_t mark, input string tag, input seg_kind_e kinds[$],
                                         input string what);
  logic [31:0] segment_drops;
  int n = 0;
  reg_read("event_log", "SEG_DROPS", segment_drops);
  if (segment_drops != mark.segment_drops) begin
    fail($sformatf("%s: %0d segment records dropped, so the records cannot be checked", what,
                   segment_drops - mark.segment_drops));
    return;
  end
  collect_records();
  for (int i = mark.records; i < side_records_seen.size(); i++) begin
    lpt_tb_axis_record r = side_records_seen[i];
    if (r.beats[0][7:0] != 8'h04) continue;
    if (r.beats[0][15:12] != 4'(mark.frame_id)) begin
      fail($sformatf("%s: segment record of frame %0d, expected %0d", what, r.beats[0][15:12], mark.frame_id));
      continue;
    end
    if (n < kinds.size() && r.beats[0][10:8] != 3'(kinds[n]))
      fail($sformatf("%s: segment record %0d of kind %0d, expected %s", what, n, r.beats[0][10:8], kinds[n].name()));
    if (r.beats[1][31:0] !== frame_seq(tag) || r.beats[2][63:48] != 16'(frame_payload(tag)))
      fail($sformatf("%s: segment record of sequence %h length %0d, expected %h and %0d", what, r.beats[1][31:0],
                     r.beats[2][63:48], frame_seq(tag), frame_payload(tag)));
    n++;
  end
  if (n != kinds.size()) fail($sformatf("%s: %0d segment records, expected %0d", what, n, kinds.size()));
endtask

// a segment at the pointer, with its responses and the stream left inside a message or not
task automatic tr1_in_order(input string tag, input int responses, input longint position, input longint open_buy,
                            input bit partial);
  tr_mark_t mark;
  logic [31:0] value;
  string what = $sformatf("%s in order", tag);
  tr_mark(mark);
  session_send(tag);
  expect_halt(0, what);
  trim_expect(position, open_buy, 0, trim_end(tag), what);
  reg_expect("session", "SPEC_PTR", trim_end(tag));
  session_model_resp_state(what, value);
  if (value[3:0] !== {3'b000, partial}) fail($sformatf("%s: RESP_STATE %b, expected %b", what, value[3:0], partial));
  tr_expect_responses(mark, responses, 1, what);
  tr_expect_segment_records(mark, tag, '{SegInOrder, SegCommitted}, what);
endtask

// a segment that starts distance bytes ahead of the pointer: no payload, no pointer change, and a halt at a good
// verdict only
task automatic tr1_ahead(input string tag, input logic [31:0] pointer, input int distance, input longint position,
                         input longint open_buy, input bit partial, input bit good);
  tr_mark_t mark;
  logic [31:0] value;
  int segment_events = 0;
  int halt_events = 0;
  string what = $sformatf("%s, %0d bytes ahead", tag, distance);
  if (frame_seq(tag) - pointer != 32'(distance))
    fail($sformatf("%s: segment starts %0d bytes from the pointer", what, frame_seq(tag) - pointer));
  tr_mark(mark);
  session_send(tag);
  expect_halt(good, what);
  trim_expect(position, open_buy, 0, pointer, what);
  reg_expect("session", "SPEC_PTR", pointer);
  session_model_resp_state(what, value);
  if (value[3:0] !== {3'b000, partial}) fail($sformatf("%s: RESP_STATE %b, expected %b", what, value[3:0], partial));
  tr_expect_responses(mark, 0, 1, what);
  tr_expect_segment_records(mark, tag, '{SegOutOfOrder}, what);

  // one segment event, one halt event for a good verdict, and nothing of the decoder
  for (int i = mark.events; i < events_seen.size(); i++) begin
    event_rec_t e = events_seen[i];
    if (e.source == EvSrcDecoder + FutPort)
      fail($sformatf("%s: decoder event %h of port 2", what, e.code));
    if (e.source != EvSrcSession) continue;
    if (e.data[42:40] != 3'(SegOutOfOrder) || e.data[39:36] != 0 || e.data[35:32] != 4'(mark.frame_id) ||
        e.data[31:0] !== frame_seq(tag))
      fail($sformatf("%s: session event %h with kind %0d cause %0d frame %0d sequence %h", what, e.code,
                     e.data[42:40], e.data[39:36], e.data[35:32], e.data[31:0]));
    if (e.code == EvSegment) segment_events++;
    else if (e.code == EvSessionHalt) halt_events++;
    else fail($sformatf("%s: session event %h", what, e.code));
  end
  if (segment_events != 1 || halt_events != int'(good))
    fail($sformatf("%s: %0d segment and %0d halt events, expected 1 and %0d", what, segment_events, halt_events,
                   good));
endtask

task automatic test_review_tr1_segment_ahead();
  logic [63:0] id;
  session_start("session_tr1.txt");
  session_fire(0, id, "buy");
  session_expect_id(id, 0, 0, "buy");
  tr1_in_order("first", 1, 1, 4, 0);

  // one byte ahead, the stream on a message boundary
  tr1_ahead("ahead1", trim_end("first"), 1, 1, 4, 0, 1);
  session_fire(1, id, "sell while halted", 0);
  session_clear_halt();
  tr1_in_order("in1", 1, 2, 3, 0);

  // 100 bytes ahead, the stream ten bytes into a fill
  tr1_in_order("part", 0, 2, 3, 1);
  tr1_ahead("ahead100", trim_end("part"), 100, 2, 3, 1, 1);
  session_clear_halt();
  tr1_in_order("in100", 6, 4, 1, 0);

  // one fill ahead, so the bytes would decode as an accepted and a done of the open order
  tr1_ahead("ahead_bad", trim_end("in100"), 24, 4, 1, 0, 0);
  tr1_ahead("ahead_msg", trim_end("in100"), 24, 4, 1, 0, 1);
  session_clear_halt();
  tr1_in_order("in_msg", 3, 5, 0, 0);

  expect_free('1, "order done");
  reg_expect("session", "SEG_OUT_OF_ORDER", 4);
  reg_expect("session", "SEG_IN_ORDER", 5);
  reg_expect("session", "SEG_COMMITTED", 5);
  reg_expect("session", "SEG_TRIMMED", 0);
  reg_expect("risk", "RESP_APPLIED", 11);
  expect_recv(session_recv_end, "segments ahead");
  session_fire(1, id, "sell after the segments ahead");
  session_finish("segments ahead of the pointer");
endtask

// The queue holds every response of a segment until the segment's verdict, so its level is read while the frames
// arrive and drain. The reads are a few cycles apart and the queue drains one response a cycle after the verdict,
// so a peak of count responses is seen as at least count - 30.
task automatic tr6_send_watch(input string tags[$], input int count, input string what);
  lpt_tb_frame frames[$];
  logic [31:0] level;
  int peak = 0;
  longint quiet_at;
  foreach (tags[i]) begin
    frames.push_back(session_frame(tags[i]));
    serdes[FutPort].push(frames[i]);
  end
  wait_frame_start(frames[0]);
  quiet_at = cycle + 20_000;
  while (cycle < quiet_at) begin
    reg_read("risk", "RESP_LEVEL", level);
    if (int'(level) > peak) peak = int'(level);
    if (serdes[FutPort].idle() && level == 0 && quiet_at > cycle + 100) quiet_at = cycle + 100;
  end
  foreach (frames[i]) begin
    session_rx_record(frames[i]);
    if (i > 0 && frames[i].start_cycle() > frames[i - 1].end_cycle() + 8)
      fail($sformatf("%s: %s started %0d cycles after the frame before ended", what, tags[i],
                     frames[i].start_cycle() - frames[i - 1].end_cycle()));
  end
  note($sformatf("%s: response queue level peaked at %0d", what, peak));
  if (peak > 256 || peak < count - 30)
    fail($sformatf("%s: response queue level peaked at %0d with %0d responses in the segment", what, peak, count));
endtask

task automatic tr6_segment(input string tags[$], input int responses, input longint position, input longint open_buy,
                           input bit partial, input bit watch = 0);
  tr_mark_t mark;
  logic [31:0] value;
  string what = tags[tags.size() - 1];
  tr_mark(mark);
  if (watch) tr6_send_watch(tags, responses, what);
  else foreach (tags[i]) session_send(tags[i]);
  expect_halt(0, what);
  trim_expect(position, open_buy, 0, trim_end(what), what);
  session_model_resp_state(what, value);
  if (value[3:0] !== {3'b000, partial}) fail($sformatf("%s: RESP_STATE %b, expected %b", what, value[3:0], partial));
  tr_expect_responses(mark, responses, tags.size(), what);
endtask

task automatic test_review_tr6_segment_responses();
  logic [63:0] id;
  session_start("session_tr6.txt");

  // a 1,460-byte payload completes 133 responses of 11 bytes
  session_fire(0, id, "first buy");
  session_expect_id(id, 0, 0, "first buy");
  tr6_segment('{"head"}, 1, 2, 3, 1);
  tr6_segment('{"full"}, 133, 2, 3, 1, 1);
  tr6_segment('{"tail"}, 1, 2, 0, 0);
  expect_free('1, "first order done");

  // a 1,522-byte frame carries 1,464 payload bytes and completes 134, with the next segment right behind
  session_fire(0, id, "second buy");
  session_expect_id(id, 1, 0, "second buy");
  tr6_segment('{"head2"}, 0, 2, 5, 1);
  tr6_segment('{"full2", "tail2"}, 136, 7, 0, 0, 1);
  expect_free('1, "second order done");

  // 183 messages of 8 bytes give no response
  session_fire(0, id, "third buy");
  session_expect_id(id, 2, 0, "third buy");
  tr6_segment('{"head3"}, 0, 7, 5, 1);
  tr6_segment('{"full3"}, 0, 7, 5, 1);
  tr6_segment('{"tail3"}, 2, 12, 0, 0);
  expect_free('1, "third order done");

  reg_expect("risk", "RESP_APPLIED", 273);
  reg_expect("session", "SEG_COMMITTED", 9);
  expect_recv(session_recv_end, "full segments");
  session_fire(1, id, "sell after the full segments");
  session_finish("full segments of shortest responses");
endtask
