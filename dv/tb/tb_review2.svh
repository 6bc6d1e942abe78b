// order report fields of the last order on port 2
function automatic bit last_report(output lpt_tb_axis_record r, input string what);
  if (!find_report(frame_order_id(last_order()), r)) begin
    fail($sformatf("%s: no report of the last order", what));
    return 0;
  end
  return 1;
endfunction

// RR-1: a bad port 0 frame whose price is in the observation discards it, wherever its verdict falls
task automatic review_rr1_round(input int distance, input bit bad, input int bid, inout longint lag,
                                output int seen_distance);
  feed_msg_t msgs[$];
  feed_msg_t fut_msgs[$];
  lpt_tb_frame cash_frame;
  lpt_tb_frame fut_frame;
  longint push;
  longint target;
  longint t;
  longint n;
  obs_counts_t base;
  logic [31:0] updates;
  logic [31:0] updates_after;
  logic signed [63:0] held;
  logic signed [63:0] after;
  string what;

  kal_wait_idle();
  kal_read_basis(0, held);
  read_obs_counts(base);
  reg_read("kalman", "UPDATES", updates);

  // four fillers put the terminate 21 blocks after the price block
  msgs.push_back(cash(CashIdA, 900));
  for (int i = 0; i < 4; i++) msgs.push_back(filler(40));
  fut_msgs.push_back(futures(0, bid, 50));
  @(posedge clk);
  send_feed(0, msgs, 0, 0, bad);
  cash_frame = sent_feed[sent_feed.size() - 1];
  if (bad) feed_seq[0] -= msgs.size();
  fut_frame = make_feed_frame(FutPort, fut_msgs);
  wait_frame_start(cash_frame);

  // futures price block at n - distance
  n = cash_frame.block_cycle[0] + cash_frame.num_blocks() - 1;
  target = n - distance - (1 + fut_frame.price_end[0] / 8);
  while (cycle < target - lag) @(posedge clk);
  push = cycle;
  serdes[FutPort].push(fut_frame);
  sent_feed.push_back(fut_frame);
  sent_msgs.push_back(fut_msgs);
  wait_serdes_idle(0);
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  lag = fut_frame.block_cycle[0] - push;

  t = fut_frame.byte_cycle(fut_frame.price_end[0]);
  seen_distance = int'(cash_frame.end_cycle() - t);
  what = $sformatf("RR-1 %s port 0 frame, terminate at t + %0d", bad ? "bad" : "good", seen_distance);
  if (cash_frame.byte_cycle(cash_frame.price_end[0]) > t)
    fail($sformatf("%s: port 0 price in cycle %0d after the futures trigger %0d", what,
                   cash_frame.byte_cycle(cash_frame.price_end[0]), t));

  kal_wait_idle();
  kal_expect_basis(0, what);
  kal_expect_counters(what);
  kal_read_basis(0, after);
  reg_read("kalman", "UPDATES", updates_after);
  if (bad) begin
    // the decision at t + 18 sees the fault of a verdict applied by then, so the observation is not taken
    int taken = (seen_distance >= 10) ? 1 : 0;
    expect_obs_delta(base, taken, taken, 0, 0, what);
    if (after !== held) fail($sformatf("%s: basis moved from %0d to %0d", what, held, after));
    if (updates_after != updates) fail($sformatf("%s: %0d updates", what, updates_after - updates));
  end else begin
    expect_obs_delta(base, 1, 0, 0, 1, what);
    if (updates_after != updates + 1) fail($sformatf("%s: %0d updates, expected one", what, updates_after - updates));
    if (after === held) fail($sformatf("%s: basis stayed at %0d after the update", what, held));
  end
  note($sformatf("%s: basis %0d before, %0d after", what, held, after));

  // reload the price and clear the fault for the next round
  estimator_price(0, SlotA, 500);
  if (bad) begin
    expect_fault(0, 0, 1, what);
    clear_fault(0, 0);
    expect_fault(0, 0, 0, {what, ", cleared"});
  end
endtask

task automatic test_review_rr1_observation_window();
  longint lag = 1;
  int seen;
  bit covered[int];
  kal_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  clear_fault(0, 0);
  kal_params(0, 32'h0001_0000, 32'h0, 32'h0100_0000);
  kal_init(0, kal_ticks(2), 0, kal_ticks(4), 0, 0);
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1002);
  kal_checkpoint(0, "RR-1 first update");

  // control: the same frame with a good fcs moves the basis
  review_rr1_round(12, 0, 1001, lag, seen);
  kal_init(0, kal_ticks(2), 0, kal_ticks(4), 0, 0);

  for (int distance = 8; distance <= 18; distance++)
    for (int attempt = 0; attempt < 3 && !covered.exists(distance); attempt++) begin
      review_rr1_round(distance, 1, 998 + distance % 5, lag, seen);
      covered[seen] = 1;
    end
  for (int distance = 8; distance <= 18; distance++)
    if (!covered.exists(distance)) fail($sformatf("RR-1: no round with the terminate at t + %0d", distance));
  collect_records();
  note($sformatf("RR-1 observation window checks done, %0d positions", covered.size()));
endtask

// RR-2: a bad port 1 trigger frame, empty Start blocks behind it and a good frame after them
task automatic review_rr2_round(input int empties, input bit bad, input string what);
  feed_msg_t cash_msgs[$];
  feed_msg_t trig_msgs[$];
  feed_msg_t tail_msgs[$];
  lpt_tb_frame cash_frame;
  lpt_tb_frame trig_frame;
  lpt_tb_frame tail_frame;
  lpt_tb_frame empty[$];
  lpt_tb_axis_record r;
  logic [31:0] next_id;
  logic [31:0] poisoned;
  logic [31:0] poisoned_after;
  longint t;
  int base;

  wait_serdes_idle(0);
  wait_serdes_idle(1);
  repeat (40) @(posedge clk);
  reg_read("mac", "NEXT_FRAME_ID", next_id, 1);
  reg_read("order_tx", "ORDERS_POISONED", poisoned);
  base = orders_seen();

  cash_msgs.push_back(cash(CashIdA, 540));
  trig_msgs.push_back(cash(CashIdB, 506));
  tail_msgs.push_back(filler(8));
  cash_frame = make_feed_frame(0, cash_msgs);
  trig_frame = make_feed_frame(1, trig_msgs);
  if (bad) begin
    trig_frame.corrupt_fcs();
    feed_seq[1] -= trig_msgs.size();
  end
  tail_frame = make_feed_frame(1, tail_msgs);
  for (int i = 0; i < empties; i++) begin
    lpt_tb_frame f = new();
    f.cut_at = 0;
    empty.push_back(f);
  end

  // no gap on port 1, so every Start follows the block before it
  serdes[1].ipg = 0;
  @(posedge clk);
  serdes[0].push(cash_frame);
  serdes[1].push(trig_frame);
  foreach (empty[i]) serdes[1].push(empty[i]);
  serdes[1].push(tail_frame);
  sent_feed.push_back(cash_frame);
  sent_msgs.push_back(cash_msgs);
  sent_feed.push_back(trig_frame);
  sent_msgs.push_back(trig_msgs);
  sent_feed.push_back(tail_frame);
  sent_msgs.push_back(tail_msgs);
  wait_serdes_idle(0);
  wait_serdes_idle(1);
  serdes[1].ipg = 12;
  repeat (120) @(posedge clk);

  // both triggers in t, the port 1 terminate in t + 1, the Start blocks from t + 2 on
  t = cash_frame.byte_cycle(cash_frame.price_end[0]);
  if (trig_frame.byte_cycle(trig_frame.price_end[0]) != t || trig_frame.end_cycle() != t + 1)
    fail($sformatf("%s: port 1 trigger in %0d and terminate in %0d, port 0 trigger in %0d", what,
                   trig_frame.byte_cycle(trig_frame.price_end[0]), trig_frame.end_cycle(), t));
  foreach (empty[i])
    if (empty[i].block_cycle[0] != t + 2 + i)
      fail($sformatf("%s: empty Start %0d in cycle %0d, expected %0d", what, i, empty[i].block_cycle[0], t + 2 + i));
  if (tail_frame.block_cycle[0] != t + 2 + empties)
    fail($sformatf("%s: good frame starts in %0d, expected %0d", what, tail_frame.block_cycle[0], t + 2 + empties));

  if (orders_seen() != base + 1) begin
    fail($sformatf("%s: %0d orders, expected one", what, orders_seen() - base));
    return;
  end
  if (last_order().fcs != (bad ? FcsInverted : FcsGood))
    fail($sformatf("%s: order fcs %s, trigger frame %s", what, last_order().fcs.name(), bad ? "bad" : "good"));
  reg_read("order_tx", "ORDERS_POISONED", poisoned_after);
  if (poisoned_after != poisoned + 32'(bad)) fail($sformatf("%s: ORDERS_POISONED %0d, was %0d", what,
                                                            poisoned_after, poisoned));
  if (last_report(r, what)) begin
    if (r.beats[0][15] !== bad) fail($sformatf("%s: report fcs_inverted %0d", what, r.beats[0][15]));
    if (r.beats[7][52] !== 1'b1 || r.beats[7][51:48] != next_id[3:0])
      fail($sformatf("%s: report trigger of port 1 valid %0d frame %0d, expected frame %0d", what, r.beats[7][52],
                     r.beats[7][51:48], next_id[3:0]));
  end
  // the empty frames close with no byte, so they hand their ID on and only the two others take one
  reg_expect("mac", "NEXT_FRAME_ID", 32'(next_id[3:0] + 4'd2), 1);
  note($sformatf("%s: port 1 frame %0d, %0d empty Starts, order fcs %s", what, next_id[3:0], empties,
                 last_order().fcs.name()));

  review_send(0, '{cash(CashIdA, 500)});
  estimator_price(1, SlotB, 505);
endtask

task automatic test_review_rr2_id_reuse();
  review_start();
  review_rr2_round(15, 0, "RR-2 control, good port 1 frame");
  for (int empties = 14; empties <= 17; empties++)
    review_rr2_round(empties, 1, $sformatf("RR-2 bad port 1 frame, %0d empty Starts", empties));
  release_entries();
  collect_records();
  note("RR-2 frame ID reuse checks done");
endtask

// RR-3: a decision sees a new snapshot from the cycle after the edge that writes it
function automatic void review_rr3_check(input longint d, input longint written, input logic signed [63:0] old_basis,
                                         input logic signed [63:0] new_basis, input int base, input string what);
  lpt_tb_axis_record r;
  logic signed [63:0] expected = (d <= written) ? old_basis : new_basis;
  if (orders_seen() != base + 1) begin
    fail($sformatf("%s: %0d orders, expected one", what, orders_seen() - base));
    return;
  end
  if (old_basis === new_basis) fail($sformatf("%s: the snapshot did not change (%0d)", what, old_basis));
  if (!last_report(r, what)) return;
  if ($signed(r.beats[10]) !== expected)
    fail($sformatf("%s: decision in %0d used basis %0d, expected %0d (written in %0d, old %0d, new %0d)", what, d,
                   $signed(r.beats[10]), expected, written, old_basis, new_basis));
  if ($signed(r.beats[11]) !== $signed(r.beats[9]) + $signed(r.beats[10]))
    fail($sformatf("%s: fair %0d is not index term %0d plus basis %0d", what, $signed(r.beats[11]),
                   $signed(r.beats[9]), $signed(r.beats[10])));
endfunction

task automatic review_rr3_stage(input logic signed [95:0] level);
  logic [95:0] values[5];
  string names[5] = '{"LEVEL", "DRIFT", "P00", "P01", "P11"};
  values = '{level, 96'sd1 <<< 60, kal_ticks(2), 96'sd1 <<< 60, 96'sd1 <<< 52};
  for (int k = 0; k < 5; k++)
    for (int w = 0; w < 3; w++) reg_write("kalman", $sformatf("STAGE_%s_W%0d", names[k], w), values[k][32*w+:32]);
endtask

task automatic test_review_rr3_snapshot_cycle();
  int init_hits[3] = '{0, 0, 0};
  int update_hits[3] = '{0, 0, 0};
  longint offset = 27;
  longint write_delay = 4;
  kal_start(1);
  reg_write64("decision", "C0_SELL_THR", KalNever);
  kal_params(0, 32'h0001_0000, 32'h0000_0100, 32'h0100_0000);

  // init acknowledged in w, decisions aimed at w, w + 1 and w + 2
  for (int round = 0; round < 12 && (init_hits[0] == 0 || init_hits[1] == 0 || init_hits[2] == 0); round++) begin
    lpt_tb_frame cash_frame;
    logic signed [63:0] old_basis;
    logic signed [63:0] new_basis;
    longint aim;
    longint push;
    longint posted;
    longint w;
    longint d;
    int id;
    int base;
    logic [1:0] resp;
    string what;
    review_rr3_stage(kal_ticks((round % 2) ? 4 : -6) + (96'sd12345 <<< 20));
    kal_wait_idle();
    kal_read_basis(0, old_basis);
    base = orders_seen();

    aim = cycle + 60;
    while (cycle < aim - offset) @(posedge clk);
    push = cycle;
    send_feed(0, '{cash(CashIdA, 540)});
    cash_frame = sent_feed[sent_feed.size() - 1];
    while (cycle < aim - round % 3 - write_delay) @(posedge clk);
    posted = cycle;
    id = u_axil.post_write(reg_addr("kalman", "CMD"), {22'h0, 2'd1, 5'h0, 3'd0});
    u_axil.wait_write(id, resp);
    if (resp !== 2'b00) fail($sformatf("RR-3: init command answered %b", resp));
    // acknowledged three cycles after the later of the AW and W handshakes
    w = ((u_axil.aw_cycle_taken[id] > u_axil.w_cycle_taken[id]) ? u_axil.aw_cycle_taken[id]
                                                                 : u_axil.w_cycle_taken[id]) + 3;
    write_delay = w - posted;
    wait_serdes_idle(0);
    repeat (80) @(posedge clk);
    d = cash_frame.byte_cycle(cash_frame.price_end[0]) + 18;
    offset = d - push;
    kal_read_basis(0, new_basis);
    what = $sformatf("RR-3 init, decision at w + %0d", d - w);
    if (kal_model_value(0, 0) != w) fail($sformatf("%s: model writes the snapshot in %0d, init acknowledged in %0d",
                                                  what, kal_model_value(0, 0), w));
    review_rr3_check(d, w, old_basis, new_basis, base, what);
    if (d - w >= 0 && d - w <= 2) init_hits[d-w]++;
    note($sformatf("%s: basis %0d before, %0d after", what, old_basis, new_basis));
    review_send(0, '{cash(CashIdA, 500)});
    if (round % 4 == 3) release_entries();
  end
  foreach (init_hits[k]) if (init_hits[k] == 0) fail($sformatf("RR-3: no decision at w + %0d", k));

  // updates with drift and gain, the snapshot register polled through one of them
  reg_write("kalman", "FREEZE", 0);
  kal_observe(1002);
  kal_checkpoint(0, "RR-3 first update");
  begin
    logic signed [63:0] old_basis;
    logic signed [63:0] new_basis;
    logic signed [63:0] value;
    longint s;
    longint u;
    int guard = 0;
    kal_read_basis(0, old_basis);
    send_feed(FutPort, '{futures(0, 994, 50)});
    while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
    s = kal_model_value(0, 3);
    u = s + KalUpdateCycles - 1;
    if (s < 0) fail("RR-3: no update started for the polled snapshot");
    else begin
      while (cycle <= u + 8) begin
        longint start = cycle;
        kal_read_basis(0, value);
        if (cycle <= u && value !== old_basis)
          fail($sformatf("RR-3: snapshot read %0d in cycles %0d to %0d, before u = %0d, old basis %0d", value, start,
                         cycle, u, old_basis));
        if (start > u && value === old_basis)
          fail($sformatf("RR-3: snapshot still %0d in cycles %0d to %0d, after u = %0d", value, start, cycle, u));
      end
    end
    kal_checkpoint(0, "RR-3 polled update");
    kal_read_basis(0, new_basis);
    if (new_basis === old_basis) fail("RR-3: the polled update left the snapshot unchanged");
  end

  // decisions aimed at u, u + 1 and u + 2 of an update
  for (int round = 0; round < 12 && (update_hits[0] == 0 || update_hits[1] == 0 || update_hits[2] == 0); round++)
  begin
    lpt_tb_frame cash_frame;
    logic signed [63:0] old_basis;
    logic signed [63:0] new_basis;
    longint s;
    longint u;
    longint push;
    longint d;
    int base;
    int guard = 0;
    string what;
    kal_wait_idle();
    kal_read_basis(0, old_basis);
    base = orders_seen();
    send_feed(FutPort, '{futures(0, 998 + 2 * (round % 4), 50)});
    while (kal_model_value(0, 3) < 0 && guard++ < 400) @(posedge clk);
    s = kal_model_value(0, 3);
    if (s < 0) begin
      fail($sformatf("RR-3 update round %0d: no update started", round));
      break;
    end
    u = s + KalUpdateCycles - 1;
    while (cycle < u + round % 3 - offset) @(posedge clk);
    push = cycle;
    send_feed(0, '{cash(CashIdA, 540)});
    cash_frame = sent_feed[sent_feed.size() - 1];
    wait_serdes_idle(0);
    wait_serdes_idle(FutPort);
    repeat (80) @(posedge clk);
    kal_wait_idle();
    d = cash_frame.byte_cycle(cash_frame.price_end[0]) + 18;
    offset = d - push;
    kal_read_basis(0, new_basis);
    what = $sformatf("RR-3 update, decision at u + %0d", d - u);
    if (kal_model_value(0, 0) != u) fail($sformatf("%s: model writes the snapshot in %0d, expected u = %0d", what,
                                                  kal_model_value(0, 0), u));
    review_rr3_check(d, u, old_basis, new_basis, base, what);
    if (d - u >= 0 && d - u <= 2) update_hits[d-u]++;
    note($sformatf("%s: basis %0d before, %0d after, interval %0d ns", what, old_basis, new_basis,
                   kal_model_value(0, 1)));
    review_send(0, '{cash(CashIdA, 500)});
    if (round % 4 == 3) release_entries();
  end
  foreach (update_hits[k]) if (update_hits[k] == 0) fail($sformatf("RR-3: no decision at u + %0d", k));
  kal_expect_state(0, "RR-3 end");
  collect_records();
endtask
