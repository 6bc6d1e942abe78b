// triggers on every port, settled one frame at a time
task automatic reset_triggers(input lpt_tb_rng rng, input int rounds);
  for (int round = 0; round < rounds; round++) begin
    int p = round % 3;
    feed_msg_t msgs[$];
    if (p == 0) msgs.push_back(cash(CashIdA, (round % 2 == 0) ? 540 : 500));
    else if (p == 1) msgs.push_back(cash(CashIdB, (round % 2 == 0) ? 480 : 505));
    else msgs.push_back(futures(1, (round % 2 == 0) ? 990 : 1010, 40));
    if (rng.chance(500)) msgs.push_back(filler(8 + rng.below(20)));
    send_feed(p, msgs, rng.below(2), rng.below(2));
    wait_serdes_idle(p);
    repeat (60) @(posedge clk);
  end
  release_entries();
endtask

// orders of the model before a reset that should have left before it
function automatic void reset_orders_due(input longint fall);
`ifdef TB_MODEL
  byte unsigned frame[2048];
  int length;
  longint tx_cycle;
  int pad;
  int inverted;
  int cut = 0;
  while (lpt_model_next_order(cycle, frame, length, tx_cycle, pad, inverted) != 0)
    if (tx_cycle + length / 8 + 2 < fall)
      fail($sformatf("model: order of cycle %0d ended before the reset of cycle %0d and was not sent", tx_cycle,
                     fall));
    else cut++;
  note($sformatf("%0d orders of the model cut or dropped by the reset", cut));
`endif
endfunction

// reset in traffic with the model compared on both sides of it
task automatic test_reset_model_compare();
  lpt_tb_rng rng = new(seed + 61);
  int orders_before;
  int records_before;
  int write_id;
  int read_id;
  int unit_id;
  int busy = 0;
  longint fall;
  longint released;
  longint clearing;
  logic [31:0] data;
  logic [1:0] resp;

  trading_start();
  reset_triggers(rng, 6);

  // frames with triggers on every port when the reset comes, which is in the decision, the queue or the frame
  // of the first order
  for (int p = 0; p < NumPorts; p++)
    for (int i = 0; i < 5; i++)
      if (p == FutPort) send_feed(p, '{futures(1, 1005 + i, 40), filler(8 + rng.below(20))});
      else if (p == 0) send_feed(p, '{cash(CashIdA, 545 + i), filler(8 + rng.below(20))});
      else send_feed(p, '{cash(CashIdB, 480 + i), filler(8 + rng.below(20))});
  wait_frame_start(sent_feed[sent_feed.size() - 15]);
  repeat (20 + rng.below(30)) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) if (!serdes[p].idle()) busy++;
  if (busy == 0) fail("no frame in flight when the reset comes");
  collect_records();
  fall = cycle + 1;
  assert_reset(3);

  // what finished before the reset is checked against the model of before
  collect_records();
  reset_orders_due(fall);
  orders_before = model_orders_compared;
  records_before = model_reports_compared;
  released = reset_rise_cycle + 2;
  clearing = (Cfg.NumIndices * Cfg.NumConstituents > 4096) ? Cfg.NumIndices * Cfg.NumConstituents : 4096;

  // accesses in the first cycle after reset, the unit read held until ready
  write_id = u_axil.post_write(reg_addr("global", "SCRATCH"), 32'h5EED_0001);
  read_id = u_axil.post_read(reg_addr("global", "ID"));
  unit_id = u_axil.post_read(reg_addr("time", "ACTIVE_INCR_NS"));
  u_axil.wait_write(write_id, resp);
  if (resp !== 2'b00 || u_axil.write_accept_cycle[write_id] != released + 1)
    fail($sformatf("first write answered %b in cycle %0d, expected cycle %0d", resp,
                   u_axil.write_accept_cycle[write_id], released + 1));
  u_axil.wait_read(read_id, data, resp);
  if (resp !== 2'b00 || data !== 32'h4C54_3254 || u_axil.read_accept_cycle[read_id] != released + 1)
    fail($sformatf("first read %h answered %b in cycle %0d, expected cycle %0d", data, resp,
                   u_axil.read_accept_cycle[read_id], released + 1));

  // the held read starts in the ready cycle and the time unit answers two cycles later
  u_axil.wait_read(unit_id, data, resp);
  if (resp !== 2'b00 || data !== 32'h2) fail($sformatf("time read held for ready %h answered %b", data, resp));
  if (u_axil.read_done_cycle[unit_id] != released + clearing + 3)
    fail($sformatf("read held for ready answered in cycle %0d, expected %0d (ready in cycle %0d)",
                   u_axil.read_done_cycle[unit_id], released + clearing + 3, released + clearing));
  wait_ready();
  reg_expect("global", "SCRATCH", 32'h5EED_0001);

  // the same set-up again, then triggers compared with the model
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  feed_seq = '{0, 0, 0};
  setup_trading(0, 0);
  send_feed(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  reset_triggers(rng, 9);
  repeat (400) @(posedge clk);
  collect_records();

  note($sformatf("%0d orders and %0d records compared before the reset, %0d and %0d after it", orders_before,
                 records_before, model_orders_compared - orders_before, model_reports_compared - records_before));
  if (model_orders_compared == orders_before) fail("no order compared with the model after the reset");
  if (model_reports_compared - records_before <= NumPorts)
    fail("no record other than the link-up events compared with the model after the reset");
endtask
