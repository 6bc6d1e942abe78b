// DR-2: a bad frame that is not a trigger of the order leaves its FCS good and faults its own channel
task automatic test_review_dr2_other_frame();
  int base;
  lpt_tb_frame other;
  lpt_tb_tx_frame order;
  lpt_tb_axis_record r;
  logic [31:0] sent_before;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, 1);
  clear_fault(1, 0);
  expect_fault(1, 0, 0, "DR-2 start");

  for (int round = 0; round < 2; round++) begin
    feed_msg_t msgs[$];
    string what = (round == 0) ? "DR-2 verdict during the order" : "DR-2 verdict after the order";
    // port 1 updates index 0 early in a long frame that fails
    msgs.push_back(cash(CashIdB, 506));
    for (int i = 0; i < ((round == 0) ? 8 : 30); i++) msgs.push_back(filler(40));
    send_feed(1, msgs, 0, 0, 1);
    other = sent_feed[sent_feed.size() - 1];
    feed_seq[1] -= msgs.size();
    wait_frame_start(other);
    repeat (4) @(posedge clk);
    base = orders_seen();
    read_counter("order_tx", "SEND_PTR", sent_before);
    send_feed(0, '{cash(CashIdA, 540)});
    wait_serdes_idle(0);
    wait_serdes_idle(1);
    repeat (80) @(posedge clk);
    expect_one_order(base, 0, 1011, what);
    if (orders_seen() == base + 1) begin
      order = last_order();
      if (round == 0 && !(other.end_cycle() >= order.start_cycle && other.end_cycle() + 4 + longint'(VerdictDelay) < order.end_cycle))
        fail($sformatf("%s: port 1 frame ended in cycle %0d, outside the order (%0d to %0d)", what,
                       other.end_cycle(), order.start_cycle, order.end_cycle));
      if (round == 1 && other.end_cycle() <= order.end_cycle)
        fail($sformatf("%s: port 1 frame ended in cycle %0d, before the order ended", what, other.end_cycle()));
    end
    if (!find_report(frame_order_id(last_order()), r)) fail($sformatf("%s: no order report", what));
    else if (r.beats[0][15] || r.beats[6][52] !== 1'b1 || r.beats[7][52] !== 1'b0 || r.beats[8][52] !== 1'b0)
      fail($sformatf("%s: report fcs_inverted %0d, triggers %b%b%b, expected port 0 alone", what,
                     r.beats[0][15], r.beats[8][52], r.beats[7][52], r.beats[6][52]));
    reg_expect("order_tx", "ORDERS_POISONED", 0);
    reg_expect("order_tx", "SEND_PTR", sent_before + TcpPayloadLength);
    expect_fault(1, 0, 1, what);
    reg_expect("decoder", "CNT_BAD_VERDICTS", round + 1, 1);

    // the faulted channel blocks later fires on index 0
    base = orders_seen();
    review_send(0, '{cash(CashIdA, 500)});
    review_send(0, '{cash(CashIdA, 540)});
    review_send(0, '{cash(CashIdA, 500)});
    expect_no_order(base, {what, ", later fire"});
    estimator_price(1, SlotB, 505);
    clear_fault(1, 0);
    expect_fault(1, 0, 0, {what, ", clear"});
  end

  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540)});
  expect_one_order(base, 0, 1011, "DR-2 after the clear");
  if (count_events(EvBadVerdict, EvSrcDecoder + 1) != 2)
    fail($sformatf("DR-2: %0d bad-verdict events of port 1", count_events(EvBadVerdict, EvSrcDecoder + 1)));
  collect_records();
  note("DR-2 other frame checks done");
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

// a frame whose last message runs past the payload end, with a good fcs
function automatic void send_cut(input int port, input feed_msg_t msgs[$]);
  lpt_tb_frame f = make_feed_frame(port, msgs);
  int at = 42 + 10;
  for (int m = 0; m < msgs.size() - 1; m++) at += (msgs[m].kind == MsgFutures) ? 20 : (msgs[m].kind == MsgCash) ? 16 : msgs[m].filler;
  repeat (4) void'(f.data.pop_back());
  f.data[at] = 8'(msgs[msgs.size() - 1].filler + 28);
  f.append_fcs();
  serdes[port].push(f);
  sent_feed.push_back(f);
  sent_msgs.push_back(msgs);
endfunction

// CR-3: a trigger record followed by a cut message, good fcs: the order leaves poisoned, the observation is dropped
task automatic test_review_cr3_cut_message();
  obs_counts_t base_obs;
  logic [31:0] poisoned;
  logic [31:0] malformed;
  int base;
  review_start();

  // cash trigger: a good control frame, then the same trigger with a cut message behind it
  base = orders_seen();
  review_send(0, '{cash(CashIdA, 540), filler(12)});
  expect_one_order(base, 0, 1011, "CR-3 control");
  review_send(0, '{cash(CashIdA, 500)});
  reg_read("decoder", "CNT_MALFORMED", malformed, 0);
  base = orders_seen();
  send_cut(0, '{cash(CashIdA, 540), filler(12)});
  feed_seq[0] -= 2;
  wait_serdes_idle(0);
  repeat (120) @(posedge clk);
  if (orders_seen() != base + 1) fail($sformatf("CR-3: %0d orders from the cut frame, expected one", orders_seen() - base));
  else if (last_order().fcs != FcsInverted) fail($sformatf("CR-3: order of the cut frame leaves with fcs %s",
                                                          last_order().fcs.name()));
  reg_expect("decoder", "CNT_MALFORMED", malformed + 1, 0);
  reg_read("order_tx", "ORDERS_POISONED", poisoned);
  if (poisoned != 1) fail($sformatf("CR-3: ORDERS_POISONED %0d, expected 1", poisoned));
  reg_expect("mac", "BAD_DECODER_FLAG", 1, 0);
  review_send(0, '{cash(CashIdA, 500)});

  // futures trigger with the filter taking observations: the same frame gives the order and the observation
  reg_write("kalman", "FREEZE", 0);
  review_send(FutPort, '{futures(0, 900, 50)});
  read_obs_counts(base_obs);
  base = orders_seen();
  send_cut(FutPort, '{futures(1, 905, 40), filler(12)});
  feed_seq[FutPort] -= 2;
  wait_serdes_idle(FutPort);
  repeat (120) @(posedge clk);
  if (orders_seen() != base + 1) fail($sformatf("CR-3: %0d orders from the cut futures frame, expected one",
                                                 orders_seen() - base));
  else if (last_order().fcs != FcsInverted || frame_price(last_order()) != 906)
    fail($sformatf("CR-3: futures order fcs %s price %0d, expected inverted at 906", last_order().fcs.name(),
                   frame_price(last_order())));
  expect_obs_delta(base_obs, 1, 1, 0, 0, "CR-3 observation of the cut frame");
  reg_expect("mac", "BAD_DECODER_FLAG", 1, FutPort);
  collect_records();
  note("CR-3 cut message checks done");
endtask
