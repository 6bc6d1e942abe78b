// drop counters of the event log against the model's queues
task automatic stream_expect_drops(input string what, output int total);
  logic [31:0] value;
  longint expected[5];
  string names[5] = '{"EVENT_DROPS", "REPORT_DROPS", "HOST_DROPS", "RESP_DROPS", "SEG_DROPS"};
  total = 0;
`ifdef TB_MODEL
  expected[0] = lpt_model_drops(0);
  expected[1] = lpt_model_drops(1);
  expected[2] = lpt_model_record_drops(cycle, 8'h05);
  expected[3] = lpt_model_record_drops(cycle, 8'h03);
  expected[4] = lpt_model_record_drops(cycle, 8'h04);
  foreach (names[i]) begin
    reg_read("event_log", names[i], value);
    if (value != 32'(expected[i]))
      fail($sformatf("%s: %s %0d, model %0d", what, names[i], value, expected[i]));
    total += int'(value);
  end
  note($sformatf("%s: drops of events %0d, reports %0d, host frames %0d, responses %0d, segments %0d", what,
                 expected[0], expected[1], expected[2], expected[3], expected[4]));
`else
  fail($sformatf("%s: the drop counts need the model", what));
`endif
endtask

// triggers on port 0 without waiting for their orders, buys and sells in turn
task automatic stream_triggers(input int count, input lpt_tb_rng rng);
  for (int n = 0; n < count; n++) begin
    if (n % 2 == 0) send_feed(0, '{cash(CashIdA, 540), filler(8 + int'(rng.below(32))), cash(CashIdA, 500)});
    else send_feed(0, '{cash(CashIdA, 460), filler(8 + int'(rng.below(32))), cash(CashIdA, 500)});
    if (rng.chance(300)) send_feed(FutPort, '{futures(0, 995 + int'(rng.below(10)), 50)});
  end
  wait_serdes_idle(0);
  wait_serdes_idle(FutPort);
  repeat (80) @(posedge clk);
endtask

// stream stalled long enough for the queue under test to overflow, then drained at random tready
task automatic stream_stall(input int cycles);
  u_axis.stall_cycles = cycles;
endtask

task automatic stream_drain(input int limit = 20000);
  logic [31:0] value;
  int guard = 0;
  while (u_axis.stall_cycles > 0) @(posedge clk);
  do begin
    repeat (50) @(posedge clk);
    reg_read("event_log", "IRQ_STATUS", value);
    guard += 50;
  end while ((value[0] || value[1] || value[7]) && guard < limit);
  if (value[0] || value[1] || value[7]) fail($sformatf("stream queues not empty after %0d cycles", limit));
  collect_records();
endtask

// CR-9: every record compared with the model under random tready, with stalls that fill each queue
task automatic test_review_cr9_stream_backpressure();
  lpt_tb_rng rng = new(seed * 11 + 9);
  logic [63:0] id;
  int drops;
  int total;
  int records_before;
  session_start("session_full_queue.txt");
  u_axis.ready_permille = 400;
  reg_write("kalman", "FREEZE", 0);

  // orders, reports and filter updates under 40 % tready
  session_fire(0, id, "CR-9 first buy");
  stream_triggers(12, rng);
  stream_expect_drops("CR-9 random tready", total);
  if (total != 0) fail($sformatf("CR-9: %0d records dropped under random tready alone", total));

  // a stall that fills the report queue: report room falls and the risk gate refuses with check 4
  release_entries();
  stream_stall(3000);
  stream_triggers(30, rng);
  stream_drain();
  stream_expect_drops("CR-9 report queue", drops);
  begin
    int room_refusals = 0;
    collect_records();
    foreach (events_seen[i]) if (events_seen[i].code == EvRiskRefuse && events_seen[i].data[11]) room_refusals++;
    if (room_refusals == 0) fail("CR-9: no refusal for report room while the report queue was held");
    note($sformatf("CR-9: %0d refusals for report room", room_refusals));
  end

  // events of refused triggers with the stream stalled: the event queue fills and drops
  release_entries();
  reg_write("risk", "MAX_SIZE", 0);
  stream_stall(3000);
  stream_triggers(24, rng);
  stream_drain();
  stream_expect_drops("CR-9 event queue", total);
  if (total <= drops) fail("CR-9: no event dropped while the stream was stalled");
  drops = total;
  reg_write("risk", "MAX_SIZE", 32'hFFFF_FFFF);

  // a frame of 300 responses with the stream stalled: response records are dropped, the responses applied
  records_before = model_reports_compared;
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, FutPort);
  stream_stall(2500);
  session_send("flood", 800);
  stream_drain();
  stream_expect_drops("CR-9 response records", total);
  if (total <= drops) fail("CR-9: no response record dropped while the stream was stalled");
  drops = total;
  reg_expect("risk", "RESP_LOST", 300 - 256);
  reg_write("risk", "STATUS", 32'h8);
  reg_expect("risk", "STATUS", 0, 0, 32'h8);
  if (model_reports_compared == records_before) fail("CR-9: no record compared after the response flood");

  // host frames queued faster than their reports can leave
  host_fields_setup();
  stream_stall(2500);
  for (int k = 0; k < 10; k++) begin
    host_frame_t h = host_frame(64 + 8 * k, 0, 0, k);
    longint handshake;
    host_load(h);
    host_send(h, handshake);
    host_wait_idle();
  end
  stream_drain();
  stream_expect_drops("CR-9 host frame reports", total);
  if (total <= drops) fail("CR-9: no host frame report dropped while the stream was stalled");

  // trading still compared after the drops, on the opening book again
  release_entries();
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  session_fire(1, id, "CR-9 sell after the stalls");
  session_finish("CR-9");
endtask
