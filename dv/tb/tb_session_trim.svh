`ifdef TB_MODEL
import "DPI-C" function void lpt_model_late_done(input int port, input int id, input longint at);
import "DPI-C" function longint lpt_model_done_cycle(input int port, input int id);
import "DPI-C" function longint lpt_model_risk_total(input longint now, input int contract, input int which);
import "DPI-C" function int unsigned lpt_model_recv_ptr(input longint now);
`endif

// position, open quantities and receive pointer against the values of the test and the model, then every counter
task automatic trim_expect(input longint position, input longint open_buy, input longint open_sell,
                           input logic [31:0] pointer, input string what);
  expect_position(position, open_buy, open_sell, what);
  expect_recv(pointer, what);
`ifdef TB_MODEL
  if (model_on) begin
    longint now = cycle - 2;
    longint model_position = lpt_model_risk_total(now, session_contract, 0);
    longint model_buy = lpt_model_risk_total(now, session_contract, 1);
    longint model_sell = lpt_model_risk_total(now, session_contract, 2);
    logic [31:0] model_pointer = 32'(lpt_model_recv_ptr(now));
    if (model_position != position || model_buy != open_buy || model_sell != open_sell)
      fail($sformatf("%s: model position %0d open buy %0d sell %0d, test %0d, %0d and %0d", what, model_position,
                     model_buy, model_sell, position, open_buy, open_sell));
    if (model_pointer !== pointer) fail($sformatf("%s: model pointer %h, test %h", what, model_pointer, pointer));
  end
`endif
  session_model_counters(what);
endtask

// the receive pointer after an admitted segment of the file
function automatic logic [31:0] trim_end(input string tag, input bit fin = 0);
  return frame_seq(tag) + frame_payload(tag) + 32'(fin);
endfunction

// the done of a frame ID taken off the broadcast comes back in one cycle, bad
int late_done_id = -1;
longint late_done_at = -1;
longint late_done_seen = -1;
longint late_done_own = -1;

`ifdef TB_NETLIST
// the verdict broadcast is not a net of a flat netlist
always @(posedge clk) if (late_done_id >= 0) fail("a late verdict needs the RTL");
`else
always @(posedge clk) begin : late_done
  vbus_t [NumPorts-1:0] value;
  if (late_done_id >= 0) begin
    #(ClockPeriodNs * 0.1);
    if (cycle == late_done_at) begin
      value = dut.vbus;
      if (value[FutPort].done) fail($sformatf("late done of frame %0d meets a done of port 2", late_done_id));
      value[FutPort].done = 1;
      value[FutPort].done_id = 4'(late_done_id);
      value[FutPort].good = 0;
      force dut.vbus = value;
      late_done_id = -1;
      late_done_seen = cycle;
      @(posedge clk);
      #(ClockPeriodNs * 0.05);
      release dut.vbus;
    end
  end
end
`endif

// the done of the next frame of port 2 is taken off the broadcast; returns its frame ID
task automatic trim_drop_next_done(output int id);
  logic [31:0] value;
  reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
  id = int'(value[3:0]);
`ifdef TB_MODEL
  if (model_on) lpt_model_drop_done(FutPort, id);
`endif
  drop_done_cycle = -1;
  drop_done_id = id;
  late_done_own = -1;
endtask

// the removed done was in the cycle in which the model has it, which a late done already placed has replaced
task automatic trim_check_dropped(input int id, input string what);
  longint own;
  if (drop_done_cycle < 0) begin
    fail($sformatf("%s: the done of frame %0d was not on the broadcast", what, id));
    return;
  end
`ifdef TB_MODEL
  if (model_on) begin
    own = (late_done_own >= 0) ? late_done_own : lpt_model_done_cycle(FutPort, id);
    if (own != drop_done_cycle)
      fail($sformatf("%s: done taken off in cycle %0d, model has it in %0d", what, drop_done_cycle, own));
  end
`endif
  late_done_own = -1;
endtask

// the removed done of frame ID id comes back bad in cycle at
task automatic trim_late_done(input int id, input longint at);
  if (at <= cycle + 4) fail($sformatf("late done in cycle %0d set in cycle %0d", at, cycle));
`ifdef TB_MODEL
  if (model_on) begin
    late_done_own = lpt_model_done_cycle(FutPort, id);
    lpt_model_late_done(FutPort, id, at);
  end
`endif
  late_done_seen = -1;
  late_done_at = at;
  late_done_id = id;
endtask

task automatic test_session_trim_one_byte();
  logic [63:0] id;
  session_start("session_trim_one_byte.txt");
  session_fire(0, id, "buy");
  session_expect_id(id, 0, 0, "buy");
  session_send("first");
  trim_expect(2, 3, 0, trim_end("first"), "first fill");
  session_send("trim1");
  trim_expect(3, 2, 0, trim_end("trim1"), "fill one byte below the pointer");
  session_send("trim2");
  trim_expect(3, 0, 0, trim_end("trim2"), "done one byte below the pointer");
  expect_free('1, "done of a trimmed segment");
  expect_halt(0, "trimmed segments");
  reg_expect("session", "SEG_IN_ORDER", 1);
  reg_expect("session", "SEG_TRIMMED", 2);
  reg_expect("session", "SEG_COMMITTED", 3);
  expect_recv(session_recv_end, "one-byte overlaps");
  session_fire(1, id, "sell after the trimmed segments");
  session_finish("one-byte overlaps");
endtask

task automatic test_session_trim_message();
  logic [63:0] id;
  session_start("session_trim_message.txt");
  session_fire(0, id, "buy on entry 0");
  session_expect_id(id, 0, 0, "buy on entry 0");
  session_fire(0, id, "buy on entry 1");
  session_expect_id(id, 1, 1, "buy on entry 1");
  session_send("first");
  trim_expect(2, 8, 0, trim_end("first"), "first fill");

  // the first message again, the next one whole and ten bytes of a done
  session_send("whole");
  trim_expect(5, 5, 0, trim_end("whole"), "whole message below the pointer");
  reg_expect("decoder", "RESP_STATE", 1, FutPort, 32'h1);

  // from inside the second message: the done completes and a fill is cut
  session_send("inside");
  trim_expect(5, 2, 0, trim_end("inside"), "trim point inside a message");
  expect_free(~64'h2, "entry 0 done");
  session_send("rest");
  trim_expect(7, 0, 0, trim_end("rest"), "rest in order");
  expect_free('1, "both entries done");
  reg_expect("session", "SEG_TRIMMED", 2);
  reg_expect("session", "SEG_IN_ORDER", 2);
  expect_recv(session_recv_end, "message overlaps");
  session_finish("message overlaps");
endtask

// the pointer before a round of the lane test, which the previous segment left
function automatic logic [31:0] trim_pointer_before(input int round);
  if (round == 0) return trim_end("lead");
  return trim_end($sformatf("skip%0d", round - 1));
endfunction

// the first new byte in every lane and some beats in, one order each
task automatic test_session_trim_lanes();
  logic [63:0] id;
  int rounds = 0;
  session_start("session_trim_lanes.txt");
  session_send("lead");
  trim_expect(0, 0, 0, trim_end("lead"), "lead");
  while (session_frames.exists($sformatf("skip%0d", rounds))) begin
    string tag = $sformatf("skip%0d", rounds);
    int skip = int'(trim_pointer_before(rounds) - frame_seq(tag));
    session_fire(0, id, $sformatf("buy of round %0d", rounds));
    session_expect_id(id, rounds, 0, tag);
    session_send(tag);
    trim_expect(longint'(Clip) * (rounds + 1), 0, 0, trim_end(tag),
                $sformatf("%s, first new byte in lane %0d of beat %0d", tag, (54 + skip) % 8, (54 + skip) / 8));
    expect_free('1, tag);
    rounds++;
  end
  if (rounds < 20) fail($sformatf("%0d trim rounds", rounds));
  reg_expect("session", "SEG_TRIMMED", rounds);
  expect_recv(session_recv_end, "trim lanes");
  session_finish("trim lanes");
endtask

task automatic test_session_trim_fin();
  logic [63:0] id;
  session_start("session_trim_fin.txt");
  session_fire(0, id, "buy");
  session_send("first");
  trim_expect(2, 3, 0, trim_end("first"), "first fill");

  // a fin at the end of a trimmed segment is applied with its data and halts
  session_send("fin_data");
  expect_halt(1, "trimmed fin");
  trim_expect(5, 0, 0, trim_end("fin_data", 1), "trimmed fin");
  session_fire(0, id, "buy after the fin", 0);
  session_clear_halt();
  session_fire(0, id, "buy after the clear");
  session_expect_id(id, 1, 0, "buy after the clear");
  session_send("after_fin");
  trim_expect(6, 4, 0, trim_end("after_fin"), "segment after the fin");

  // a trimmed segment whose only new number is its fin passes nothing and halts
  session_send("fin_only");
  expect_halt(1, "fin alone above the pointer");
  trim_expect(6, 4, 0, trim_end("after_fin") + 1, "fin alone above the pointer");
  session_clear_halt();

  // a fin that ends at the pointer is a duplicate
  session_send("fin_dup");
  expect_halt(0, "duplicate fin");
  trim_expect(6, 4, 0, trim_end("after_fin") + 1, "duplicate fin");
  session_send("last");
  trim_expect(10, 0, 0, trim_end("last"), "last segment");
  reg_expect("session", "SEG_TRIMMED", 2);
  reg_expect("session", "SEG_FIN", 0);
  reg_expect("session", "SEG_DUPLICATE", 1);
  expect_recv(session_recv_end, "trimmed fins");
  session_finish("trimmed fins");
endtask

// the cut frame holds payload bytes 0 to 25 of a segment trimmed by 40
localparam int TrimCutAt = 80;

task automatic test_session_trim_bad_fcs();
  logic [63:0] id;
  logic [31:0] pointer;
  session_start("session_trim_bad_fcs.txt");
  session_fire(0, id, "buy");
  session_send("first");
  pointer = trim_end("first");
  trim_expect(2, 3, 0, pointer, "first fill");

  // trimmed, then dropped by its verdict
  session_send("bad_fcs");
  trim_expect(2, 3, 0, pointer, "trimmed segment with a bad fcs");
  reg_expect("risk", "RESP_DROPPED", 1);
  session_send("good_fcs");
  pointer = trim_end("good_fcs");
  trim_expect(3, 2, 0, pointer, "its good copy");
  session_send("bad_tcp");
  trim_expect(3, 2, 0, pointer, "trimmed segment with a bad tcp checksum");
  session_send("good_tcp");
  pointer = trim_end("good_tcp");
  trim_expect(5, 0, 0, pointer, "good copy trimmed deeper");
  expect_free('1, "order done");

  // a frame cut before the first new byte, closed by the Start of its whole copy
  session_fire(0, id, "second buy");
  session_expect_id(id, 1, 0, "second buy");
  begin
    lpt_tb_frame cut = session_frame("deep");
    lpt_tb_frame whole = session_frame("deep");
    cut.cut_at = TrimCutAt;
    if (pointer - frame_seq("deep") <= TrimCutAt - 54) fail("the cut frame reaches the first new byte");
    serdes[FutPort].push(cut);
    serdes[FutPort].push(whole);
    wait_serdes_idle(FutPort);
    session_rx_record(whole);
    repeat (150) @(posedge clk);
  end
  trim_expect(10, 0, 0, trim_end("deep"), "whole copy after a cut one");
  expect_free('1, "second order done");
  reg_expect("session", "SEG_TRIMMED", 6);
  reg_expect("session", "SEG_DROPPED", 3);
  expect_halt(0, "bad trimmed segments");
  expect_recv(session_recv_end, "bad trimmed segments");
  session_finish("bad trimmed segments");
endtask

// two frames back to back, so that the second is classified just after the first one's verdict
task automatic trim_send_pair(input string first, input string second);
  lpt_tb_frame a = session_frame(first);
  lpt_tb_frame b = session_frame(second);
  serdes[FutPort].push(a);
  serdes[FutPort].push(b);
  wait_serdes_idle(FutPort);
  session_rx_record(a);
  session_rx_record(b);
  if (b.start_cycle() > a.end_cycle() + 8)
    fail($sformatf("%s started %0d cycles after %s ended", second, b.start_cycle() - a.end_cycle(), first));
  repeat (150) @(posedge clk);
endtask

task automatic test_session_trim_behind_bad();
  logic [63:0] id;
  session_start("session_trim_behind_bad.txt");
  session_fire(0, id, "buy on entry 0");
  session_fire(0, id, "buy on entry 1");
  session_expect_id(id, 1, 1, "buy on entry 1");
  session_send("first");
  trim_expect(2, 8, 0, trim_end("first"), "first fill");

  // the pointer returns at the bad verdict, and the retransmission from below it is trimmed there
  trim_send_pair("bad", "retry");
  trim_expect(3, 4, 0, trim_end("retry"), "trimmed segment behind a bad one");
  expect_free(~64'h2, "entry 0 done");
  trim_send_pair("bad_trim", "retry_trim");
  trim_expect(7, 0, 0, trim_end("retry_trim"), "trimmed segment behind a bad trimmed one");
  expect_free('1, "both entries done");
  reg_expect("session", "SEG_TRIMMED", 3);
  reg_expect("session", "SEG_DROPPED", 2);
  expect_halt(0, "trimmed segments behind bad ones");
  expect_recv(session_recv_end, "trimmed segments behind bad ones");
  session_finish("trimmed segments behind bad ones");
endtask

// held bad segment A, then its good copy B trimmed behind it
// B is trimmed because it is classified against the pointer from before the restore
task automatic trim_held_pair(input string held, input string tag, input int offset, output lpt_tb_frame copy);
  int held_id;
  longint at;
  trim_drop_next_done(held_id);
  copy = session_frame(tag);
  serdes[FutPort].push(session_frame(held));
  serdes[FutPort].push(copy);
  wait_frame_start(copy);

  // the copy's first payload beat is at the decoder four cycles after the block of frame byte 54, in the cycle
  // after its decision cycle
  at = copy.start_cycle() + 1 + 54 / 8 + 4 + offset;
  trim_late_done(held_id, at);
  wait_serdes_idle(FutPort);
  session_rx_record(copy);
  repeat (200) @(posedge clk);
  trim_check_dropped(held_id, held);
  if (late_done_seen != at) fail($sformatf("late done of %s in cycle %0d, expected %0d", held, late_done_seen, at));
  note($sformatf("done of %s back in cycle %0d, %s from %0d to %0d", held, at, tag, copy.start_cycle(),
                 copy.end_cycle()));
endtask

task automatic test_session_held_verdict();
  logic [63:0] id;
  logic [63:0] first_id;
  logic [31:0] value;
  lpt_tb_frame copy;
  session_start("session_held_verdict.txt");
  session_fire(0, first_id, "buy on entry 0");
  session_fire(0, id, "buy on entry 1");
  session_expect_id(id, 1, 1, "buy on entry 1");

  trim_held_pair("held", "copy", -1, copy);
  trim_expect(0, 10, 0, trim_end("copy"), "copy behind the held segment");
  reg_expect("risk", "RESP_DROPPED", 2);
  reg_expect("session", "SEG_TRIMMED", 1);
  expect_halt(1, "copy open across the bad verdict");
  session_model_resp_state("after the copy", value);
  if (value[3:0] !== 4'b1000) fail($sformatf("RESP_STATE %b after the copy, expected stopped", value[3:0]));
  if (session_lost_halts(7, frame_seq("copy"), SegTrimmed) != 1) fail("no single halt event of cause 7 for the copy");
  session_fire(0, id, "buy while halted", 0);

  // RESP_RESET and a clear, the next segment starts a message, and the host releases the order whose fill was lost
  reg_write("decoder", "RESP_RESET", 1, FutPort);
  session_clear_halt();
  session_send("after");
  trim_expect(4, 5, 0, trim_end("after"), "segment after the copy");
  release_order(first_id);
  repeat (20) @(posedge clk);
  trim_expect(4, 0, 0, trim_end("after"), "lost order released");
  expect_free('1, "both entries free");
  expect_halt(0, "held verdict");
  expect_recv(session_recv_end, "held verdict");
  session_finish("held verdict in the next segment's decision cycle");
endtask

// The held verdict of the test above, put back from four cycles to one cycle before the copy's first payload beat.
// Only a done in the copy's decision cycle makes it trimmed and stops the stream. An earlier one restores the
// pointer first, so the copy is in order and decoded from the committed state. A later one would meet the
// session's rule of one segment at a time.
localparam int EdgeLow = -4;
localparam int EdgeHigh = -1;

task automatic test_session_held_verdict_edge();
  logic [63:0] id;
  logic [31:0] value;
  longint position = 0;
  int stops = 0;
  int first_stop = EdgeHigh + 1;
  session_start("session_held_verdict_edge.txt");
  for (int offset = EdgeLow; offset <= EdgeHigh; offset++) begin
    int k = offset - EdgeLow;
    string tag = $sformatf("b%0d", k);
    string what = $sformatf("done %0d cycles from the copy's first payload beat", offset);
    lpt_tb_frame copy;
    session_fire(0, id, what);
    session_expect_id(id, k, 0, what);
    trim_held_pair($sformatf("a%0d", k), tag, offset, copy);
    session_model_resp_state(what, value);
    if (value[3]) begin
      stops++;
      if (first_stop > EdgeHigh) first_stop = offset;
      expect_halt(1, what);
      trim_expect(position, Clip, 0, trim_end(tag), what);
      reg_write("decoder", "RESP_RESET", 1, FutPort);
      session_clear_halt();
      release_order(id);
      repeat (20) @(posedge clk);
      trim_expect(position, 0, 0, trim_end(tag), {what, ", order released"});
    end else begin
      position += 2;
      expect_halt(0, what);
      trim_expect(position, 0, 0, trim_end(tag), what);
    end
    expect_free('1, what);
  end
  note($sformatf("held verdict edge: %0d of %0d rounds stopped, from offset %0d", stops, EdgeHigh - EdgeLow + 1,
                 first_stop));
  if (stops != 1 || first_stop != -1)
    fail($sformatf("%0d stops from offset %0d, expected one at offset -1, the copy's decision cycle", stops,
                   first_stop));
  expect_recv(session_recv_end, "held verdict edge");
  session_finish("held verdict edge");
endtask

// A futures packet of port 2 with a bad FCS loses its done, so its capture is held, and the done comes back bad
// near the finding of a malformed response at the start of a segment. The offset is swept, and in one round the
// bad verdict event falls in the cycle of EvMalformed.
localparam int EventSweepLow = -4;
localparam int EventSweepHigh = 4;

task automatic test_session_malformed_event();
  logic [63:0] id;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int met = 0;
  session_start("session_malformed_event.txt");
  session_fire(0, id, "buy");
  for (int offset = EventSweepLow; offset <= EventSweepHigh; offset++) begin
    feed_msg_t msgs[$] = '{filler(12)};
    lpt_tb_frame packet = make_feed_frame(FutPort, msgs);
    lpt_tb_frame segment = session_frame("malformed");
    int packet_id;
    longint finding;
    string what = $sformatf("offset %0d", offset);
    packet.corrupt_fcs();
    feed_seq[FutPort] -= msgs.size();
    reg_read("decoder", "CNT_EVENT_DROPS", drops_before, FutPort);

    trim_drop_next_done(packet_id);
    serdes[FutPort].push(packet);
    wait_serdes_idle(FutPort);
    repeat (30) @(posedge clk);
    trim_check_dropped(packet_id, what);

    // the length of the first message is in frame bytes 54 and 55, found one cycle after its beat, which the
    // decoder has four cycles after its block
    serdes[FutPort].push(segment);
    wait_frame_start(segment);
    finding = segment.start_cycle() + 1 + 55 / 8 + 4 + 1;
    trim_late_done(packet_id, finding + offset);
    wait_serdes_idle(FutPort);
    session_rx_record(segment);
    repeat (150) @(posedge clk);
    if (late_done_seen != finding + offset) fail($sformatf("%s: late done in cycle %0d", what, late_done_seen));

    expect_halt(1, what);
    reg_read("decoder", "CNT_EVENT_DROPS", drops_after, FutPort);
    if (drops_after != drops_before) begin
      met++;
      note($sformatf("%s: bad verdict event dropped beside EvMalformed", what));
    end
    session_model_counters(what);
    session_clear_halt();
    port_fault_clear();
    repeat (20) @(posedge clk);
  end
  if (met == 0) fail("no bad verdict event fell in the cycle of EvMalformed");
  if (count_events(EvMalformed, EvSrcDecoder + FutPort) != EventSweepHigh - EventSweepLow + 1)
    fail($sformatf("%0d malformed events of port 2", count_events(EvMalformed, EvSrcDecoder + FutPort)));

  session_send("after");
  trim_expect(2, 0, 0, trim_end("after"), "segment after the sweep");
  expect_free('1, "order done");
  expect_halt(0, "malformed event sweep");
  session_finish("malformed event beside a bad verdict event");
endtask

// a pointer write with the session disabled while a segment of responses arrives: the session drops the segment, and
// nothing of it after the write reaches the response stream
localparam int PointerWriteDelay = 20;

task automatic trim_write_during(input string tag, input logic [31:0] pointer, input string what);
  lpt_tb_frame f = session_frame(tag);
  longint written;
  serdes[FutPort].push(f);
  wait_frame_start(f);
  repeat (PointerWriteDelay) @(posedge clk);
  reg_write("session", "CONTROL", 0);
  reg_write("session", "RCV_PTR", pointer);
  written = cycle;
  reg_write("session", "CONTROL", 1);
  wait_serdes_idle(FutPort);
  session_rx_record(f);
  if (f.end_cycle() <= written)
    fail($sformatf("%s: pointer written in cycle %0d, after the segment ended in %0d", what, written, f.end_cycle()));
  note($sformatf("%s: pointer written in cycle %0d, segment from %0d to %0d", what, written, f.start_cycle(),
                 f.end_cycle()));
  repeat (150) @(posedge clk);
endtask

task automatic test_session_pointer_write();
  logic [63:0] id;
  logic [31:0] value;
  session_start("session_pointer_write.txt");
  session_fire(0, id, "buy");
  session_send("first");
  trim_expect(1, 4, 0, trim_end("first"), "first fill");

  // the fill at the end of the in-order segment comes after the write
  trim_write_during("in_order", trim_end("in_order"), "in-order segment");
  trim_expect(1, 4, 0, trim_end("in_order"), "in-order segment dropped by a pointer write");
  expect_halt(0, "in-order segment dropped by a pointer write");
  reg_write("decoder", "RESP_RESET", 1, FutPort);
  session_model_resp_state("RESP_RESET after the in-order segment", value);
  if (value[3:0] !== 4'b0000) fail($sformatf("RESP_STATE %b after RESP_RESET", value[3:0]));
  session_send("next1");
  trim_expect(2, 3, 0, trim_end("next1"), "segment from the written pointer");

  // the same for a trimmed segment
  trim_write_during("trimmed", trim_end("trimmed"), "trimmed segment");
  trim_expect(2, 3, 0, trim_end("trimmed"), "trimmed segment dropped by a pointer write");
  expect_halt(0, "trimmed segment dropped by a pointer write");
  reg_write("decoder", "RESP_RESET", 1, FutPort);
  session_send("next2");
  trim_expect(3, 0, 0, trim_end("next2"), "segment from the second written pointer");
  expect_free('1, "order done");
  reg_expect("session", "SEG_TRIMMED", 1);
  expect_recv(session_recv_end, "pointer writes");
  session_finish("pointer writes during segments");
endtask
