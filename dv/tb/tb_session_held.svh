// A bad done of a frame ID forced on the port 2 broadcast in one cycle. It is forced after the done removal of
// tb_session has looked at the broadcast, so that the removal never takes it for the frame's own done.
int held_force_id = -1;
longint held_force_at = -1;
longint held_force_seen = -1;

`ifdef TB_NETLIST
always @(posedge clk) if (held_force_id >= 0) fail("a forced verdict needs the RTL");
`else
always @(posedge clk) begin : forced_done
  vbus_t [NumPorts-1:0] value;
  if (held_force_id >= 0) begin
    #(ClockPeriodNs * 0.15);
    if (cycle == held_force_at) begin
      value = dut.vbus;
      if (value[FutPort].done) fail($sformatf("forced done of frame %0d meets a done of port 2", held_force_id));
      value[FutPort].done = 1;
      value[FutPort].done_id = 4'(held_force_id);
      value[FutPort].good = 0;
      force dut.vbus = value;
      held_force_id = -1;
      held_force_seen = cycle;
      @(posedge clk);
      #(ClockPeriodNs * 0.05);
      release dut.vbus;
    end
  end
end
`endif

task automatic held_force(input int id, input longint at);
  if (at <= cycle + 4) fail($sformatf("forced done in cycle %0d set in cycle %0d", at, cycle));
`ifdef TB_MODEL
  if (model_on) lpt_model_late_done(FutPort, id, at);
`endif
  held_force_seen = -1;
  held_force_at = at;
  held_force_id = id;
endtask

task automatic held_force_wait(input string what);
  int guard = 0;
  while (held_force_id >= 0 && guard < 1000) begin
    @(posedge clk);
    guard++;
  end
  if (held_force_seen != held_force_at)
    fail($sformatf("%s: forced done in cycle %0d, expected %0d", what, held_force_seen, held_force_at));
endtask

// cycle in which the decoder has the beat holding payload byte j of a session frame with a 54-byte header
function automatic longint held_beat(input lpt_tb_frame f, input int j);
  return f.start_cycle() + 1 + (54 + j) / 8 + 4;
endfunction

// the pointer moved to a segment's first byte, with the stream reset and the halt cleared
task automatic held_move(input string tag);
  reg_write("session", "CONTROL", 0);
  reg_write("session", "RCV_PTR", frame_seq(tag));
  reg_write("session", "CONTROL", 1);
  reg_write("decoder", "RESP_RESET", 1, FutPort);
  session_clear_halt();
  repeat (10) @(posedge clk);
endtask

// position and pointer against the model, then every counter
task automatic held_model_expect(input string what);
`ifdef TB_MODEL
  if (model_on) begin
    longint now = cycle - 2;
    logic [31:0] pointer;
    for (int which = 0; which < 3; which++) begin
      logic [31:0] low;
      logic [31:0] high;
      string names[3] = '{"POS", "OPEN_BUY", "OPEN_SELL"};
      longint expected = lpt_model_risk_total(now, session_contract, which);
      reg_read("risk", session_reg({names[which], "_LO"}), low);
      reg_read("risk", session_reg({names[which], "_HI"}), high);
      if (longint'({high, low}) != expected)
        fail($sformatf("%s: %s reads %0d, model %0d", what, names[which], longint'({high, low}), expected));
    end
    reg_read("session", "RCV_PTR", pointer);
    if (pointer !== 32'(lpt_model_recv_ptr(now)))
      fail($sformatf("%s: RCV_PTR %h, model %h", what, pointer, 32'(lpt_model_recv_ptr(now))));
  end
`endif
  session_model_counters(what);
endtask

// halt events of the session for the segment at seq, with the given cause
function automatic int held_halts(input int cause, input logic [31:0] seq);
  int n = 0;
  collect_records();
  foreach (events_seen[i])
    if (events_seen[i].code == EvSessionHalt && events_seen[i].source == EvSrcSession &&
        events_seen[i].data[39:36] == 4'(cause) && events_seen[i].data[31:0] === seq) n++;
  return n;
endfunction

// Segment H, with a bad FCS, loses its own done, and a bad done of its frame ID is forced in the cycle before its
// capture. The session takes that one as H's verdict and restores the pointer, while the decoder captures H a cycle
// later, finds the scoreboard still pending and holds the capture.
task automatic held_first(input string held, input string what, output int held_id);
  lpt_tb_frame first = session_frame(held);
  logic [31:0] value;
  longint first_end;
  trim_drop_next_done(held_id);
  serdes[FutPort].push(first);
  wait_frame_start(first);
  first_end = held_beat(first, frame_payload(held) - 1);
  held_force(held_id, first_end + 3);
  wait_serdes_idle(FutPort);
  session_rx_record(first);
  held_force_wait({what, ", early done"});
  repeat (40) @(posedge clk);
  if (drop_done_cycle < first_end + 4)
    fail($sformatf("%s: own done taken off in cycle %0d, before the capture in %0d", what, drop_done_cycle,
                   first_end + 4));
  reg_read("session", "STATUS", value);
  if (value[1] !== 1'b0) fail($sformatf("%s: the session still follows %s", what, held));
  session_model_resp_state({what, ", held"}, value);
  if (value[1] !== 1'b1) fail($sformatf("%s: RESP_STATE %b, expected a held capture", what, value[3:0]));
endtask

// N, H's good copy, is in order, and H's held capture is resolved by a second forced done in the cycle of the beat
// holding payload byte j of N, plus offset
task automatic held_second(input string copy_tag, input int held_id, input int j, input int offset,
                           input string what, output longint beat, output longint resolved);
  lpt_tb_frame copy = session_frame(copy_tag);
  logic [31:0] value;
  reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
  serdes[FutPort].push(copy);
  wait_frame_start(copy);
  beat = held_beat(copy, j);
  resolved = beat + offset;
  held_force(held_id, resolved);
  wait_serdes_idle(FutPort);
  session_rx_record(copy);
  held_force_wait({what, ", held verdict"});
  repeat (200) @(posedge clk);
`ifdef TB_MODEL
  if (model_on)
    note($sformatf("%s: beat of byte %0d in %0d, held verdict in %0d, done of %s in %0d", what, j, beat, resolved,
                   copy_tag, lpt_model_done_cycle(FutPort, int'(value[3:0]))));
`endif
endtask

// The held capture's verdict one cycle before the copy's ending beat, in each of the four cycles from the ending
// beat to the capture, in the capture cycle and after it. The stream stops behind the verdict in the first round
// and at the capture in the last, and runs on in the others.
task automatic test_session_held_window();
  logic [63:0] id;
  logic [31:0] value;
  int offsets[10] = '{-8, -3, -2, -1, 0, 1, 2, 3, 4, 6};
  session_start("session_held_window.txt");
  foreach (offsets[k]) begin
    string what = $sformatf("held verdict %0d cycles from the ending beat", offsets[k]);
    string copy_tag = $sformatf("n%0d", k);
    int held_id;
    longint ending;
    longint resolved;
    logic [31:0] low;
    logic [31:0] high;
    bit stop = offsets[k] < 0 || offsets[k] > 4;
    if (k > 0) held_move($sformatf("h%0d", k));
    session_fire(0, id, what);
    held_first($sformatf("h%0d", k), what, held_id);
    held_second(copy_tag, held_id, frame_payload(copy_tag) - 1, offsets[k], what, ending, resolved);
    session_model_resp_state(what, value);
    note($sformatf("%s: RESP_STATE %b", what, value[3:0]));
    if (value[3] !== stop) fail($sformatf("%s: RESP_STATE %b, stopped expected %b", what, value[3:0], stop));
    expect_halt(stop, what);
    held_model_expect(what);
    reg_read("risk", "FREE_LO", low);
    reg_read("risk", "FREE_HI", high);
    if ({high, low} !== '1) begin
      note($sformatf("%s: order %h released by the host", what, id));
      release_order(id);
      repeat (20) @(posedge clk);
    end
    expect_free('1, what);
  end
  held_model_expect("held verdict window");
  session_finish("held verdict before a capture");
endtask

// The held capture's bad verdict in cycle v with the byte that makes a response malformed (message byte 1 of the
// short response, payload byte 121) in the beat at v - 3 to v + 1. The finding of a beat up to v - 1 is reported,
// and that of the beat at v or later is not.
localparam int HeldShortByte = 121;

task automatic test_session_held_findings();
  logic [63:0] id;
  logic [31:0] value;
  logic [31:0] found_before;
  logic [31:0] found_after;
  int beats[5] = '{-3, -2, -1, 0, 1};
  session_start("session_held_findings.txt");
  session_fire(0, id, "buy");
  foreach (beats[k]) begin
    string what = $sformatf("malformed byte in the beat at v %0d", beats[k]);
    int held_id;
    longint beat;
    longint resolved;
    if (k > 0) held_move($sformatf("h%0d", k));
    reg_read("decoder", "CNT_MALFORMED", found_before, FutPort);
    held_first($sformatf("h%0d", k), what, held_id);
    held_second($sformatf("n%0d", k), held_id, HeldShortByte, -beats[k], what, beat, resolved);
    reg_read("decoder", "CNT_MALFORMED", found_after, FutPort);
    if (found_after - found_before != 32'(beats[k] < 0))
      fail($sformatf("%s: %0d findings, expected %0d", what, found_after - found_before, beats[k] < 0));
    session_model_resp_state(what, value);
    note($sformatf("%s: RESP_STATE %b, halt events of cause 5 %0d, 6 %0d and 7 %0d", what, value[3:0],
                   held_halts(5, frame_seq($sformatf("n%0d", k))), held_halts(6, frame_seq($sformatf("n%0d", k))),
                   held_halts(7, frame_seq($sformatf("n%0d", k)))));
    if (held_halts(5, frame_seq($sformatf("n%0d", k))) + held_halts(7, frame_seq($sformatf("n%0d", k))) != 1)
      fail($sformatf("%s: no single halt event of cause 5 or 7 for the copy", what));
    expect_halt(1, what);
    held_model_expect(what);
  end
  session_finish("findings beside a held bad verdict");
endtask

// A fill whose done is taken off holds its capture and the session. Fifteen packets of port 2 claim the next frame
// IDs, and the start of the sixteenth, which reuses the fill's ID, resolves both as bad. The good copy then fills
// the order.
task automatic test_session_held_reuse();
  logic [63:0] id;
  logic [31:0] value;
  int held_id;
  session_start("session_held_reuse.txt");
  session_fire(0, id, "buy");
  trim_drop_next_done(held_id);
  session_send("held");
  trim_check_dropped(held_id, "held");
  reg_expect("session", "STATUS", 32'h2, 0, 32'h3);
  session_model_resp_state("fill without a verdict", value);
  if (value[1] !== 1'b1) fail($sformatf("RESP_STATE %b without a verdict, expected held", value[3:0]));
  for (int k = 0; k < 15; k++) review_send(FutPort, '{filler(12)}, 0, 20);
  reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
  if (value[3:0] !== 4'(held_id)) fail($sformatf("next frame ID %0d, expected the held %0d", value[3:0], held_id));
  reg_expect("session", "STATUS", 32'h2, 0, 32'h3);
  review_send(FutPort, '{filler(12)}, 0, 100);
  reg_expect("session", "STATUS", 0, 0, 32'h3);
  session_model_resp_state("after the reuse", value);
  if (value[3:0] !== 4'b0000) fail($sformatf("RESP_STATE %b after the reuse", value[3:0]));
  trim_expect(0, Clip, 0, session_recv_start, "fill resolved by the reuse");
  session_send("copy");
  trim_expect(2, 0, 0, trim_end("copy"), "good copy");
  expect_free('1, "order done");
  expect_halt(0, "reuse");
  expect_recv(session_recv_end, "reuse");
  session_finish("held verdict resolved by a reused frame ID");
endtask

// held capture resolved by the start of a reused frame ID, from one cycle after the copy's ending beat
// a start in the ending beat's own cycle is not tried because the SerDes model sends no Terminate and Start in one block
localparam int ReuseRounds = 5;

task automatic test_session_held_reuse_window();
  logic [63:0] id;
  logic [31:0] value;
  int gaps[ReuseRounds] = '{0, 0, 12, 12, 12};
  int waits[ReuseRounds] = '{0, 0, 0, 2, 3};
  int ipg;
  bit reached[int];
  session_start("session_held_reuse_window.txt");
  ipg = serdes[FutPort].ipg;
  for (int k = 0; k < ReuseRounds; k++) begin
    string what = $sformatf("reusing packet after a gap of %0d and %0d cycles", gaps[k], waits[k]);
    string copy_tag = $sformatf("n%0d", k);
    feed_msg_t msgs[$] = '{filler(12)};
    lpt_tb_frame copy;
    lpt_tb_frame reuse;
    int held_id;
    longint ending;
    longint start;
    logic [31:0] low;
    logic [31:0] high;
    bit stop;
    if (k > 0) held_move($sformatf("h%0d", k));
    session_fire(0, id, what);
    held_first($sformatf("h%0d", k), what, held_id);
    for (int i = 0; i < 14; i++) review_send(FutPort, '{filler(12)}, 0, 10);
    reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
    if (value[3:0] !== 4'(held_id - 1))
      fail($sformatf("%s: next frame ID %0d, expected %0d", what, value[3:0], 4'(held_id - 1)));

    serdes[FutPort].ipg = gaps[k];
    copy = session_frame(copy_tag);
    serdes[FutPort].push(copy);
    wait_frame_start(copy);
    ending = held_beat(copy, frame_payload(copy_tag) - 1);
    if (waits[k] == 0) begin
      reuse = make_feed_frame(FutPort, msgs);
      serdes[FutPort].push(reuse);
    end else begin
      while (copy.block_cycle[copy.num_blocks() - 1] < 0) @(posedge clk);
      repeat (waits[k]) @(posedge clk);
      reuse = make_feed_frame(FutPort, msgs);
      serdes[FutPort].push(reuse);
    end
    wait_serdes_idle(FutPort);
    serdes[FutPort].ipg = ipg;
    session_rx_record(copy);
    repeat (200) @(posedge clk);
    start = reuse.start_cycle() + 4;
    stop = start > ending + 4;
    reached[int'(start - ending)] = 1;

    session_model_resp_state(what, value);
    note($sformatf("%s: copy's ending beat %0d, reusing start %0d, RESP_STATE %b", what, ending, start, value[3:0]));
    if (value[3] !== stop) fail($sformatf("%s: RESP_STATE %b, stopped expected %b", what, value[3:0], stop));
    expect_halt(stop, what);
    held_model_expect(what);
    reg_read("risk", "FREE_LO", low);
    reg_read("risk", "FREE_HI", high);
    if ({high, low} !== '1) begin
      note($sformatf("%s: order %h released by the host", what, id));
      release_order(id);
      repeat (20) @(posedge clk);
    end
    expect_free('1, what);
  end
  for (int delta = 1; delta <= 5; delta++)
    if (!reached.exists(delta)) fail($sformatf("no reusing start %0d cycles after the ending beat", delta));
  session_finish("held verdict by a reused frame ID before a capture");
endtask
