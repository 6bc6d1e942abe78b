// DR-5: start of day with a bid only, then a crossed book, then a good one
task automatic test_review_dr5_one_sided();
  obs_counts_t base;
  logic [31:0] suppressed;
  logic [31:0] value;
  int orders;
  review_start(0);
  reg_write("kalman", "FREEZE", 0);
  orders = orders_seen();
  read_obs_counts(base);
  read_counter("decision", "SUPPRESSED", suppressed);

  // first futures message of the day
  review_send(FutPort, '{futures(0, 1000, 50)});
  expect_book(1000, 50, 0, 0, "DR-5 bid only");
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 bid only");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 400)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(orders, "DR-5 bid only");

  // the empty ask reads as price zero, so each of the four evaluations above has a buy edge, and the
  // disabled contracts follow index 0 with zero thresholds, so each cash trigger counts them too
  read_counter("decision", "SUPPRESSED", value);
  if (value - suppressed != 4 + 3 * (Cfg.NumContracts - 1))
    fail($sformatf("DR-5: %0d blocked decisions on a one-sided book, expected %0d", value - suppressed,
                   4 + 3 * (Cfg.NumContracts - 1)));

  // ask at the bid, then below it
  review_send(FutPort, '{futures(1, 1000, 40)});
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 ask at the bid");
  review_send(FutPort, '{futures(1, 990, 40)});
  expect_book(1000, 50, 990, 40, "DR-5 crossed");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 crossed");
  expect_no_order(orders, "DR-5 crossed");

  // uncrossed: the first observation and the first order
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_obs_delta(base, 1, 0, 0, 1, "DR-5 two-sided");
  expect_ready_value(observation_value(1000, 1010, 1005), "DR-5 two-sided");
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(orders, 0, 1011, "DR-5 two-sided");
  review_send(0, '{cash(CashIdA, 500)});

  // ask emptied by a size of zero
  orders = orders_seen();
  read_obs_counts(base);
  review_send(FutPort, '{futures(1, 1010, 0)});
  expect_book(1000, 50, 0, 0, "DR-5 ask emptied");
  expect_obs_delta(base, 0, 0, 0, 0, "DR-5 ask emptied");
  review_send(0, '{cash(CashIdA, 540)});
  review_send(0, '{cash(CashIdA, 500)});
  expect_no_order(orders, "DR-5 ask emptied");
  collect_records();
  note("DR-5 one-sided book checks done");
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
