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

// RR-6: sync headers of every port through a long reset in traffic
localparam int Rr6ResetCycles = 100;
localparam logic [31:0] Rr6Scratch = 32'h5EED_0006;

bit rr6_watch;
longint rr6_in_reset[NumPorts];
longint rr6_after[NumPorts];
int rr6_invalid;
int rr6_edges_out;
int rr6_first_blocks;

// the first scrambled block, from the all-ones scrambler state of reset
function automatic logic [63:0] rr6_scrambled(input logic [63:0] payload);
  logic [57:0] state = '1;
  logic [63:0] out;
  for (int i = 0; i < 64; i++) begin
    out[i] = payload[i] ^ state[38] ^ state[57];
    state = {state[56:0], out[i]};
  end
  return out;
endfunction

always @(posedge clk) begin
  if (!rst_ni) rr6_edges_out = 0;
  else if (rr6_edges_out < 1000) rr6_edges_out++;
  if (rr6_watch)
    for (int p = 0; p < NumPorts; p++) begin
      logic [65:0] idle = {56'h0, BtIdle, ShCtrl};
      logic [65:0] first = {rr6_scrambled((p == FutPort) ? 64'h1E : 64'h0200_004B), ShCtrl};
      if ($isunknown(tx_block[p][1:0]) || !(tx_block[p][1:0] inside {ShData, ShCtrl})) begin
        rr6_invalid++;
        if (rr6_invalid <= 8)
          fail($sformatf("RR-6: tx_block_o[%0d] sync header %b at cycle %0d, rst_ni %b", p, tx_block[p][1:0], cycle,
                         rst_ni));
      end else if (!rst_ni) begin
        if (tx_block[p] === idle) rr6_in_reset[p]++;
      end else begin
        rr6_after[p]++;
      end

      // edges 1 and 2 fall in the synchronizer's reset, edge 3 samples the first cycle after it
      if (rst_ni && rr6_edges_out inside {[1:3]} && tx_block[p] !== idle)
        fail($sformatf("RR-6: tx_block_o[%0d] is %h %0d edges after rst_ni rose, not the unscrambled idle block", p,
                       tx_block[p], rr6_edges_out));
      if (rst_ni && rr6_edges_out == 4) begin
        rr6_first_blocks++;
        if (tx_block[p] !== first)
          fail($sformatf("RR-6: tx_block_o[%0d] is %h in the second cycle after reset, expected %h", p, tx_block[p],
                         first));
      end
    end
end

// long frames on the three receive ports, so that each is mid-frame when the reset comes
function automatic void rr6_feeds();
  for (int p = 0; p < NumPorts; p++) begin
    feed_msg_t msgs[$];
    for (int i = 0; i < 16; i++) msgs.push_back(filler(60));
    send_feed(p, msgs);
  end
endfunction

// reset held in mid-traffic, then an access in the first cycle after it
task automatic rr6_reset(input string what);
  longint in_reset[NumPorts];
  longint expected_accept;
  int base;
  int write_id;
  int read_id;
  int unit_id;
  logic [31:0] data;
  logic [1:0] resp;

  foreach (in_reset[p]) in_reset[p] = rr6_in_reset[p];
  base = tx_decoder[FutPort].frames.size();
  for (int p = 0; p < NumPorts; p++)
    if (serdes[p].idle()) fail($sformatf("%s: port %0d receives nothing when the reset comes", what, p));
  host_queued.delete();
  collect_records();

  assert_reset(Rr6ResetCycles);
  // records finished in the first edge of the reset still belong to the model before it
  collect_records();

  // the logic leaves reset on the second edge and the ready outputs rise one cycle later
  write_id = u_axil.post_write(reg_addr("global", "SCRATCH"), Rr6Scratch);
  read_id = u_axil.post_read(reg_addr("global", "ID"));
  unit_id = u_axil.post_read(reg_addr("order_tx", "HOST_STATUS"));
  expected_accept = reset_rise_cycle + 3;
  u_axil.wait_write(write_id, resp);
  if (resp !== 2'b00) fail($sformatf("%s: first write answered %b", what, resp));
  if (u_axil.write_accept_cycle[write_id] != expected_accept)
    fail($sformatf("%s: first write accepted in cycle %0d, expected %0d", what, u_axil.write_accept_cycle[write_id],
                   expected_accept));
  u_axil.wait_read(read_id, data, resp);
  if (resp !== 2'b00 || data !== 32'h4C54_3254) fail($sformatf("%s: first read %h answered %b", what, data, resp));
  if (u_axil.read_accept_cycle[read_id] != expected_accept)
    fail($sformatf("%s: first read accepted in cycle %0d, expected %0d", what, u_axil.read_accept_cycle[read_id],
                   expected_accept));
  wait_ready();
  u_axil.wait_read(unit_id, data, resp);
  if (resp !== 2'b00 || data[1:0] !== 2'b00)
    fail($sformatf("%s: HOST_STATUS in the first cycle reads %h answered %b", what, data, resp));
  reg_expect("global", "SCRATCH", Rr6Scratch);

  for (int p = 0; p < NumPorts; p++)
    if (rr6_in_reset[p] - in_reset[p] != Rr6ResetCycles)
      fail($sformatf("%s: %0d unscrambled idle blocks on port %0d in reset, expected %0d", what,
                     rr6_in_reset[p] - in_reset[p], p, Rr6ResetCycles));
  if (tx_decoder[FutPort].frames.size() != base) fail($sformatf("%s: a frame ended on port 2 across the reset", what));
endtask

task automatic test_review_rr6_reset_idle();
  host_frame_t h;
  lpt_tb_frame f;
  longint t;
  longint handshake;
  int base;

  rr6_watch = 1;
  host_start();

  // a 256-byte host frame on the wire
  h = host_frame(256, 0, 0, 71);
  host_load(h);
  rr6_feeds();
  host_send(h, handshake);
  while (tx_decoder[FutPort].in_frame == 0) @(posedge clk);
  repeat (8) @(posedge clk);
  rr6_reset("reset during a host frame");

  // a host frame after the reset leaves whole
  base = tx_decoder[FutPort].frames.size();
  h = host_frame(64, 0, 0, 9);
  host_load(h);
  host_send(h, handshake);
  host_wait_idle();
  repeat (40) @(posedge clk);
  if (tx_decoder[FutPort].frames.size() != base + 1) begin
    fail($sformatf("%0d frames after the reset, expected the host frame", tx_decoder[FutPort].frames.size() - base));
  end else begin
    lpt_tb_tx_frame sent = tx_decoder[FutPort].frames[base];
    if (sent.data.size() != 68 || sent.fcs != FcsGood || !is_host_frame(sent))
      fail($sformatf("host frame after the reset: %0d bytes, fcs %s", sent.data.size(), sent.fcs.name()));
  end
  host_check_frames("RR-6");

  // an order on the wire
  for (int p = 0; p < NumPorts; p++) serdes_stop(p);
  repeat (100) @(posedge clk);
  collect_records();
  host_start();
  host_timed_trigger(540, f, t);
  rr6_feeds();
  while (cycle < t + LatTotal + 4) @(posedge clk);
  if (tx_decoder[FutPort].in_frame == 0) fail("no order on the wire four cycles after its start block");
  rr6_reset("reset during an order");
  repeat (200) @(posedge clk);

  rr6_watch = 0;
  for (int p = 0; p < NumPorts; p++) begin
    if (rr6_after[p] == 0) fail($sformatf("no block on port %0d out of reset", p));
    note($sformatf("port %0d: %0d valid blocks in reset, %0d out of reset", p, rr6_in_reset[p], rr6_after[p]));
  end
  if (rr6_invalid != 0) fail($sformatf("%0d blocks with an invalid sync header", rr6_invalid));
  if (rr6_first_blocks != 4 * NumPorts)
    fail($sformatf("%0d first blocks after reset checked, expected %0d", rr6_first_blocks, 4 * NumPorts));
endtask
