// accumulator of the trading index, bank 0 (A) or 1 (B), through CMD_ACC
task automatic read_index_acc(input int bank, output logic [79:0] value);
  logic [31:0] low;
  logic [31:0] mid;
  logic [31:0] high;
  string prefix = bank ? "ACC_B_" : "ACC_A_";
  reg_write("estimator", "CMD_ACC", TradeIndex);
  reg_read("estimator", {prefix, "LO"}, low);
  reg_read("estimator", {prefix, "MID"}, mid);
  reg_read("estimator", {prefix, "HI"}, high);
  value = {high[15:0], mid, low};
endtask

// both banks against the sum of price times weight over the two constituents, and against the model
task automatic expect_index(input int price_a, input int price_b, input longint weight_a[2],
                            input longint weight_b[2], input string what, input bit with_model = 1);
  for (int bank = 0; bank < 2; bank++) begin
    logic [79:0] value;
    logic [79:0] expected = 80'(longint'(price_a) * weight_a[bank] + longint'(price_b) * weight_b[bank]);
    read_index_acc(bank, value);
    if (value !== expected)
      fail($sformatf("%s: bank %0d accumulator %h, full sum %h", what, bank, value, expected));
`ifdef TB_MODEL
    if (with_model && (value[63:0] !== 64'(lpt_model_index_value(TradeIndex, bank, 0)) ||
        value[79:64] !== 16'(lpt_model_index_value(TradeIndex, bank, 1))))
      fail($sformatf("%s: bank %0d accumulator %h differs from the model", what, bank, value));
`endif
  end
endtask

task automatic estimator_reload(input int lane, input int slot, input int price);
  reg_write("estimator", "STG_SLOT", slot);
  reg_write("estimator", "STG_VALUE", price);
  reg_write("estimator", "CMD_PRICE", {30'h0, 1'b1, 1'(lane)});
endtask

// CR-6: a row that the feed wrote before a full wrap of the reload epoch is reloaded, not skipped
task automatic test_review_cr6_epoch_wrap();
  longint weight_a[2] = '{64'h1_0000, 64'h2_0000};
  longint weight_b[2] = '{64'h1_0000, 64'h2_0000};
  longint start;
  review_start();
  reg_write("decision", "C0_ENABLE", 0);

  // the feed writes A in epoch 0, B keeps its plain write of the set-up
  review_send(0, '{cash(CashIdA, 520)});
  expect_index(520, 505, weight_a, weight_b, "CR-6 after the feed update");
  reg_expect("estimator", "EPOCH0", 0);

  // 65,535 increments of lane 1 bring its epoch back to the tag of B's plain write
  start = cycle;
  for (int i = 0; i < 65535; i++) reg_write("estimator", "CMD_EPOCH", 1);
  reg_expect("estimator", "EPOCH1", 16'hFFFF);
  estimator_reload(1, SlotB, 515);
  expect_index(520, 515, weight_a, weight_b, "CR-6 reload 65,535 increments after a plain write");

  // 65,536 increments of lane 0 wrap its epoch back to the tag of A's feed update
  for (int i = 0; i < 65536; i++) reg_write("estimator", "CMD_EPOCH", 0);
  reg_expect("estimator", "EPOCH0", 0);
  estimator_reload(0, SlotA, 530);
  expect_index(530, 515, weight_a, weight_b, "CR-6 reload after a full wrap");
  reg_expect("estimator", "SKIPS0", 0);
  reg_expect("estimator", "SKIPS1", 0);
  note($sformatf("CR-6: %0d epoch increments in %0d cycles", 2 * 65536 - 1, cycle - start));

  // control: a feed update after the last increment is still protected
  review_send(0, '{cash(CashIdA, 525)});
  estimator_reload(0, SlotA, 540);
  expect_index(525, 515, weight_a, weight_b, "CR-6 reload after a fresh feed update");
  reg_expect("estimator", "SKIPS0", 1);
  collect_records();
endtask

// CR-7: weight writes and a kill behind each, under minimum-length messages on both constituents at full rate
task automatic test_review_cr7_weight_write_bound();
  localparam int Rounds = 24;
  tod_ref_t seen;
  longint read_cycle;
  longint weight_a[2] = '{64'h1_0000, 64'h2_0000};
  longint weight_b[2] = '{64'h1_0000, 64'h2_0000};
  int worst_weight = 0;
  int worst_kill = 0;
  int first;
  int kills_found = 0;
  review_start();
  // the kill's handshake comes while the weight write is in progress, which the model's calling rules exclude
  model_compare = 0;
  reg_write("decision", "C0_ENABLE", 0);
  u_axil.bready_permille = 1000;
  u_axis.ready_permille = 1000;
  read_tod(seen, read_cycle);

  // 16-byte cash messages of A and B at their own prices, frames back to back on both ports
  for (int p = 0; p < NumCashPorts; p++) serdes[p].ipg = 12;
  first = sent_feed.size();
  for (int n = 0; n < 10; n++)
    for (int p = 0; p < NumCashPorts; p++) begin
      feed_msg_t msgs[$];
      for (int m = 0; m < 84; m++) msgs.push_back(cash((p == 0) ? CashIdA : CashIdB, (p == 0) ? 500 : 505));
      send_feed(p, msgs);
    end
  wait_frame_start(sent_feed[first + 2]);

  // bank B weights change round by round, each write followed at once by a kill
  for (int round = 0; round < Rounds; round++) begin
    int lane = round % 2;
    longint weight = 64'h2_0000 + 64'h1000 * (round + 1);
    int weight_id;
    int kill_id;
    longint weight_handshake;
    longint weight_done;
    longint kill_handshake;
    longint kill_cycle = -1;
    longint expected;
    logic [1:0] resp;
    int events_before = events_seen.size();
    reg_write("estimator", "STG_SLOT", lane ? SlotB : SlotA);
    reg_write("estimator", "STG_VALUE", 32'(weight));
    weight_id = u_axil.post_write(reg_addr("estimator", "CMD_WEIGHT"), {25'h0, 3'(TradeIndex), 2'b0, 1'b1, 1'(lane)});
    kill_id = u_axil.post_write(reg_addr("risk", "CONTROL"), 32'h1);
    u_axil.wait_write(weight_id, resp);
    if (resp !== 2'b00) fail($sformatf("CR-7 round %0d: weight write answered %b", round, resp));
    u_axil.wait_write(kill_id, resp);
    if (resp !== 2'b00) fail($sformatf("CR-7 round %0d: kill write answered %b", round, resp));
    weight_handshake = u_axil.write_accept_cycle[weight_id];
    weight_done = u_axil.write_done_cycle[weight_id];
    kill_handshake = u_axil.write_accept_cycle[kill_id];
    if (lane) weight_b[1] = weight;
    else weight_a[1] = weight;
    if (weight_done - weight_handshake > worst_weight) worst_weight = int'(weight_done - weight_handshake);
    if (weight_done > weight_handshake + 10)
      fail($sformatf("CR-7 round %0d: weight write answered %0d cycles after its handshake, bound 10", round,
                     weight_done - weight_handshake));

    // the kill starts after the weight write's response and its event is 5 cycles after that start
    repeat (20) @(posedge clk);
    collect_records();
    for (int i = events_before; i < events_seen.size(); i++)
      if (events_seen[i].code == EvKill)
        kill_cycle = stamp_cycle(seen, read_cycle, events_seen[i].ns, events_seen[i].sec, kill_handshake);
    expected = ((kill_handshake > weight_done) ? kill_handshake : weight_done) + 5;
    if (kill_cycle < 0) begin
      fail($sformatf("CR-7 round %0d: no kill event", round));
    end else begin
      kills_found++;
      if (kill_cycle - kill_handshake > worst_kill) worst_kill = int'(kill_cycle - kill_handshake);
      if (kill_cycle != expected)
        fail($sformatf("CR-7 round %0d: kill event %0d cycles after its handshake (cycle %0d, expected %0d)", round,
                       kill_cycle - kill_handshake, kill_cycle, expected));
    end
    reg_write("risk", "CONTROL", 0);
    if (sent_feed[sent_feed.size() - 1].sent) fail($sformatf("CR-7 round %0d: the feed ran out", round));
  end

  for (int p = 0; p < NumCashPorts; p++) wait_serdes_idle(p);
  repeat (100) @(posedge clk);
  expect_index(500, 505, weight_a, weight_b, "CR-7 after the weight writes", 0);
  reg_expect("decoder", "CNT_RECORDS", 10 * 84, 0);
  reg_expect("decoder", "CNT_RECORDS", 10 * 84, 1);
  $display("FIGURE weight_write_answer test review_cr7_weight_write_bound worst_cycles_from_handshake %0d bound 10",
           worst_weight);
  $display("FIGURE kill_behind_weight_write test review_cr7_weight_write_bound worst_cycles_from_handshake %0d",
           worst_kill);
endtask
