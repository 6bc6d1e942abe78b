// a feed frame of port 2 with one header field changed and its fcs made again
function automatic lpt_tb_frame port_frame_edit(input feed_msg_t msgs[$], input int offset, input logic [15:0] value,
                                                input bit word = 0);
  lpt_tb_frame f = make_feed_frame(FutPort, msgs);
  feed_seq[FutPort] -= msgs.size();
  repeat (4) void'(f.data.pop_back());
  if (word) begin
    f.data[offset] = value[15:8];
    f.data[offset+1] = value[7:0];
  end else begin
    f.data[offset] = value[7:0];
  end
  f.append_fcs();
  return f;
endfunction

task automatic port_frame_send(input lpt_tb_frame f, input int settle = 80);
  serdes[FutPort].push(f);
  wait_serdes_idle(FutPort);
  repeat (settle) @(posedge clk);
endtask

task automatic port_fault_clear();
  logic [7:0] count;
  read_fault_count(FutPort, 0, count);
  clear_with_count(FutPort, 0, count);
endtask

// a session frame sent while RESP_STATE is read against the model in every few cycles
task automatic session_send_polled(input string tag, output int reads, output int partial_reads);
  lpt_tb_frame f = session_frame(tag);
  logic [31:0] value;
  int quiet = 0;
  reads = 0;
  partial_reads = 0;
  if (f == null) return;
  serdes[FutPort].push(f);
  while (quiet < 40) begin
    session_model_resp_state($sformatf("RESP_STATE during %s", tag), value);
    reads++;
    if (value[0]) partial_reads++;
    if (serdes[FutPort].idle()) quiet += 4;
  end
  session_rx_record(f);
  repeat (80) @(posedge clk);
endtask

// every parser and decoder counter of port 2 moved by its own frame, against the model, then RESP_STATE read
// while split responses arrive
task automatic test_session_port_counters();
  logic [63:0] id;
  logic [31:0] initial_value[19];
  logic [31:0] current;
  feed_msg_t miss;
  feed_msg_t msgs[$];
  lpt_tb_frame f;
  int reads;
  int partial_reads;
  int total_reads = 0;
  int total_partial = 0;
  string tags[4] = '{"split_a5", "split_b5", "split_a30", "split_b30"};
  localparam int IpStart = 14;
  session_start("session_split.txt");
  foreach (session_port_counters[i])
    reg_read(session_port_counters[i][0], session_port_counters[i][1], initial_value[i], FutPort);

  // filler and a type miss, then the same packet as a duplicate, then a gap
  miss.kind = 8'h77;
  miss.filler = 8;
  msgs = '{filler(12), miss};
  review_send(FutPort, msgs);
  feed_seq[FutPort] -= msgs.size();
  review_send(FutPort, msgs);
  review_gap(FutPort, msgs, 5);
  port_fault_clear();

  // a count one short: the last message is found at its byte 0
  f = make_feed_frame(FutPort, msgs);
  repeat (4) void'(f.data.pop_back());
  f.data[IpStart + 28 + 8] = 8'(msgs.size() - 1);
  f.append_fcs();
  port_frame_send(f);
  feed_seq[FutPort] -= msgs.size();
  port_fault_clear();

  // one frame for each drop of the parser, and a runt that ends before its payload
  port_frame_send(port_frame_edit(msgs, 12, 16'h86DD, 1));
  port_frame_send(port_frame_edit(msgs, IpStart, 8'h65));
  port_frame_send(port_frame_edit(msgs, IpStart + 2, 16'd20, 1));
  port_frame_send(port_frame_edit(msgs, IpStart + 6, 8'h20));
  port_frame_send(port_frame_edit(msgs, IpStart + 9, 8'd1));
  f = make_feed_frame(FutPort, msgs);
  feed_seq[FutPort] -= msgs.size();
  repeat (4) void'(f.data.pop_back());
  f.data[IpStart+10] ^= 8'h01;
  f.append_fcs();
  port_frame_send(f);
  port_frame_send(port_frame_edit(msgs, IpStart + 24, 16'd9, 1));
  port_frame_send(port_frame_edit(msgs, IpStart + 22, 16'd1, 1));
  f = make_feed_frame(FutPort, msgs);
  feed_seq[FutPort] -= msgs.size();
  f.data = f.data[0:35];
  f.append_fcs();
  port_frame_send(f);

  // no response has been decoded yet, so every counter is predicted
  session_model_counters("port 2 frames");
  foreach (session_port_counters[i]) begin
    reg_read(session_port_counters[i][0], session_port_counters[i][1], current, FutPort);
    // no record and no coinciding decoder events are made here
    if (current == initial_value[i] && session_port_counters[i][1] != "CNT_EVENT_DROPS" &&
        session_port_counters[i][1] != "CNT_RECORDS")
      fail($sformatf("%s.%s of port 2 did not move", session_port_counters[i][0], session_port_counters[i][1]));
  end

  session_fire(0, id, "buy");
  session_expect_id(id, 0, 0, "buy");
  foreach (tags[i]) begin
    session_send_polled(tags[i], reads, partial_reads);
    total_reads += reads;
    total_partial += partial_reads;
  end
  if (total_partial == 0 || total_partial == total_reads) fail("RESP_STATE.PARTIAL did not change while polled");
  expect_position(6, 0, 0, "split inside the fill");
  note($sformatf("RESP_STATE read %0d times while the split responses arrived, %0d of them partial", total_reads,
                 total_partial));
  session_finish("port 2 counters");
endtask

// a release mismatch swept across the queue-full alert of the 257th response of a segment, which gives way to it
task automatic test_session_full_mismatch();
  localparam logic [63:0] StaleId = {58'h3FF_FFFF_FFFF_FFFF, 6'd0};
  logic [31:0] mismatch_before;
  logic [31:0] mismatch_after;
  longint moved = 0;
  session_start("session_full_request.txt");
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, FutPort);
  reg_read("risk", "RELEASE_MISMATCH", mismatch_before);
  for (int k = 0; k < 40; k++) begin
    lpt_tb_frame flood = session_frame("flood");
    logic [31:0] status;
    reg_write("session", "CONTROL", 0);
    reg_write("session", "RCV_PTR", session_recv_start);
    reg_write("session", "CONTROL", 1);
    serdes[FutPort].push(flood);
    wait_frame_start(flood);
    repeat (340 + k) @(posedge clk);
    reg_write("risk", "RELEASE_LO", StaleId[31:0]);
    reg_write("risk", "RELEASE_HI", StaleId[63:32]);
    wait_serdes_idle(FutPort);
    session_rx_record(flood);
    repeat (500) @(posedge clk);
    reg_read("risk", "STATUS", status);
    if (status[3] !== 1'b1) fail($sformatf("round %0d: risk STATUS %h, expected queue_full", k, status));
    reg_write("risk", "STATUS", 32'h8);
    reg_expect("risk", "STATUS", 0, 0, 32'h8);
    repeat (20) @(posedge clk);
  end
  reg_read("risk", "RELEASE_MISMATCH", mismatch_after);
  if (mismatch_after != mismatch_before + 40)
    fail($sformatf("%0d release mismatches, expected 40", mismatch_after - mismatch_before));
  if (count_events(8'h32, 8) != 40) fail($sformatf("%0d queue-full events, expected 40", count_events(8'h32, 8)));
  if (count_events(8'h33, 8) != 40) fail($sformatf("%0d mismatch events, expected 40", count_events(8'h33, 8)));
`ifdef TB_MODEL
  // the model counts the queue-full alerts that moved to the next cycle, and the records above were compared with it
  if (model_on) moved = lpt_model_session_counter(cycle - 2, 36);
  if (model_on && moved == 0) fail("the sweep did not put a release mismatch in the cycle of the queue-full alert");
`endif
  note($sformatf("queue-full alerts moved by a release mismatch: %0d", moved));
  session_finish("queue-full alert beside a release mismatch");
endtask
