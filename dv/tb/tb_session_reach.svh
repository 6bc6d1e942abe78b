// cut segment frames: the start block and seven data blocks, which end one byte after the payload byte
localparam int ReachCutAt = 56;
localparam int ReachCutSegments = 32;

// a response of a 33rd frame group, lost from port 2 traffic alone
task automatic test_session_lost_group();
  logic [63:0] id;
  logic [31:0] value;
  int ipg;
  session_start("session_lost_group.txt");
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, FutPort);

  // backlog, then the cut segments back to back from the block after its terminate
  ipg = serdes[FutPort].ipg;
  serdes[FutPort].ipg = 0;
  serdes[FutPort].push(session_frame("backlog"));
  for (int k = 0; k < ReachCutSegments; k++) begin
    lpt_tb_frame f = session_frame("last_byte");
    f.cut_at = ReachCutAt;
    serdes[FutPort].push(f);
  end
  // closes the last cut frame
  serdes[FutPort].push(session_frame("other_port"));
  wait_serdes_idle(FutPort);
  serdes[FutPort].ipg = ipg;
  repeat (600) @(posedge clk);

  // The backlog drains one response a cycle from its verdict, and 254 have left when the last cut segment's
  // response comes, so the backlog's group is still the oldest of 32 and that response is lost at about 33
  // queued responses, far below the depth.
  reg_expect("risk", "RESP_LOST", 1);
  reg_expect("risk", "RESP_DROPPED", ReachCutSegments - 1);
  reg_expect("risk", "RESP_LEVEL", 0);
  reg_read("risk", "STATUS", value);
  if (value[3] !== 1'b1) fail($sformatf("risk STATUS %h after a 33rd frame group, expected queue_full", value));
  expect_halt(0, "cut segments");
  if (count_events(8'h32, 8) != 1)
    fail($sformatf("%0d queue-full events, expected one", count_events(8'h32, 8)));
  session_model_counters("33rd frame group");
  session_model_resp_state("33rd frame group", value);
  if (value !== 32'h1) fail($sformatf("RESP_STATE %h after the cut segments, expected a partial message", value));
  session_fire(0, id, "buy after a lost response", 0);

  // clear and trade again
  reg_write("risk", "STATUS", 32'h8);
  reg_expect("risk", "STATUS", 0, 0, 32'h8);
  session_fire(0, id, "buy after the clear");
  session_expect_id(id, 0, 0, "buy after the clear");
  session_send("rest");
  expect_position(Clip, 0, 0, "fill of the last byte's segment");
  expect_recv(session_recv_end, "after the clear");
  session_finish("lost group");
endtask
