  // checks shared by the tests

  task automatic check_counters();
    for (int l = 0; l < Lanes; l++) begin
      reg_expect(l, LkLookups, exp_lookups[l], $sformatf("lane %0d LOOKUPS", l));
      reg_expect(l, LkMisses, exp_misses[l], $sformatf("lane %0d MISSES", l));
      reg_expect(l, LkTableErrors, exp_table_errors[l], $sformatf("lane %0d TABLE_ERRORS", l));
      reg_expect(TgtEst, EsUpdates0 + 14'(4 * l), exp_updates[l], $sformatf("UPDATES%0d", l));
      reg_expect(TgtEst, EsSkips0 + 14'(4 * l), exp_skips[l], $sformatf("SKIPS%0d", l));
      reg_expect(TgtEst, EsFillsApplied0 + 14'(4 * l), exp_fills_applied[l],
                 $sformatf("FILLS_APPLIED%0d", l));
      reg_expect(TgtEst, EsFillsRefused0 + 14'(4 * l), exp_fills_refused[l],
                 $sformatf("FILLS_REFUSED%0d", l));
      reg_expect(TgtEst, EsEpoch0 + 14'(4 * l), ref_get_epoch(l), $sformatf("EPOCH%0d", l));
    end
    reg_expect(TgtEst, EsHostOps, exp_host_ops, "HOST_OPS");
    reg_expect(TgtEst, EsActive, 32'(active_exp), "ACTIVE");
    reg_expect(TgtEst, EsStatus, {22'h0, exp_weight_miss[1], exp_weight_miss[0], 7'h0, 1'b1},
               "estimator STATUS");
  endtask

  task automatic acc_read(int index);
    logic [31:0] words[6];
    logic [AccW-1:0] value[2];
    exp_acc_done = 0;
    reg_write(TgtEst, EsCmdAcc, index);
    if (!exp_acc_done) fail("accumulator read not seen");
    for (int w = 0; w < 6; w++) reg_read(TgtEst, EsAccA + 14'(4 * w), words[w]);
    value[0] = {words[2][15:0], words[1], words[0]};
    value[1] = {words[5][15:0], words[4], words[3]};
    for (int b = 0; b < 2; b++) begin
      if (value[b] !== exp_acc_reg[b]) begin
        fail($sformatf("ACC read of index %0d bank %0d 0x%020h, expected 0x%020h", index, b,
                       value[b], exp_acc_reg[b]));
      end
    end
    if (words[2][31:16] !== 16'h0 || words[5][31:16] !== 16'h0) fail("ACC_*_HI upper bits set");
  endtask

  task automatic acc_read_all();
    for (int k = 0; k < NumIdx; k++) acc_read(k);
  endtask

  task automatic slot_read(int lane, int slot_number);
    logic [31:0] value;
    est_stage(EsStgSlot, slot_number, stg_slot);
    reg_write(TgtEst, EsCmdRead, lane);
    read_check();
  endtask

  task automatic read_check();
    while (!exp_read_done) @(posedge clk);
    reg_expect(TgtEst, EsRdRecord, exp_read[0], "RD_RECORD");
    for (int j = 0; j < 4; j++) begin
      reg_expect(TgtEst, EsRdMember0 + 14'(4 * j), exp_read[1+j], $sformatf("RD_MEMBER%0d", j));
    end
    reg_expect(TgtEst, EsRdPrice, exp_read[5], "RD_PRICE");
    reg_expect(TgtEst, EsRdTag, exp_read[6], "RD_TAG");
    reg_expect(TgtEst, EsRdSeqLow, exp_read[16], "RD_SEQ_LO");
    reg_expect(TgtEst, EsRdSeqHigh, exp_read[17], "RD_SEQ_HI");
    reg_expect(TgtEst, EsRdLoadCount, exp_read[18], "RD_LOAD_COUNT");
    for (int w = 8; w < 16; w++) begin
      reg_expect(TgtEst, EsRdWeight + 14'(4 * (w - 8)), exp_read[w],
                 $sformatf("RD_WEIGHT_%s%0d", (w % 2) ? "B" : "A", (w - 8) / 2));
    end
  endtask

  task automatic run_traffic(int cycles, int rate);
    traffic_rate = '{rate, rate};
    traffic_on = '{1, 1};
    wait_cycles(cycles);
    traffic_on = '{0, 0};
    wait_quiet();
  endtask

  function automatic int per_lane_default();
    return (NumRows < 96) ? NumRows : 96;
  endfunction

  // hash examples of the lookup section, against the reference
  task automatic check_hash_examples();
    if (ref_hash(0, 32'h12345678, 32'h9E3779B9) != 'h39C) fail("hash example 1");
    if (ref_hash(1, 32'h12345678, 32'h7F4A7C15) != 'h2FB) fail("hash example 2");
    if (ref_hash(0, 1, 0) != 3) fail("hash example 3");
    if (ref_hash(1, 1, 0) != 577) fail("hash example 4");
  endtask

  task automatic check_reset_values();
    for (int l = 0; l < Lanes; l++) begin
      reg_expect(l, LkStatus, 1, "lookup STATUS");
      reg_expect(l, LkSeed0, 0, "SEED0");
      reg_expect(l, LkSeed1, 0, "SEED1");
      reg_expect(l, LkLookups, 0, "LOOKUPS");
      reg_expect(l, LkMisses, 0, "MISSES");
      reg_expect(l, LkTableErrors, 0, "TABLE_ERRORS");
      for (int w = 0; w < 4; w++) begin
        reg_expect(l, LkWayId + 14'(8 * w), 0, "WAY_ID");
        reg_expect(l, LkWaySlot + 14'(8 * w), 0, "WAY_SLOT");
      end
    end
    reg_expect(TgtEst, EsStatus, 1, "estimator STATUS");
    reg_expect(TgtEst, EsActive, 0, "ACTIVE");
    for (logic [13:0] a = EsEpoch0; a <= 14'h030; a += 4) reg_expect(TgtEst, a, 0, "counter");
    for (logic [13:0] a = EsStgSlot; a <= 14'h064; a += 4) reg_expect(TgtEst, a, 0, "staging");
  endtask

  // tests

  task automatic test_smoke();
    check_hash_examples();
    wait_ready();
    check_reset_values();
    build(16, 4);
    run_traffic(400, 50);
    check_counters();
    acc_read_all();
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < 4 && i < constituents[l].size(); i++) slot_read(l, constituents[l][i].slot);
    end
  endtask

  task automatic test_full_rate();
    wait_ready();
    build(per_lane_default(), 8);
    for (int l = 0; l < Lanes; l++) begin
      hot[l].push_back(constituents[l][0]);
      hot[l].push_back(constituents[l][1]);
    end
    hot_rate = 30;
    run_traffic(6000, 100);
    miss_rate = 5;
    other_kind_rate = 5;
    run_traffic(2000, 100);
    check_counters();
    acc_read_all();
  endtask


  // helpers of the directed tests

  task automatic feed_run(int lane, entry_t entry, int lead, int trail);
    for (int i = 0; i < lead; i++) trig_queue[lane].push_back(make_record(lane, entry.id, random_price()));
    trig_queue[lane].push_back('0);
    for (int i = 0; i < trail; i++) trig_queue[lane].push_back(make_record(lane, entry.id, random_price()));
  endtask

  function automatic int member_index(int lane, int slot_number, output int index);
    for (int j = 0; j < 4; j++) begin
      if (host_member[lane][slot_number][j][31]) begin
        index = int'(host_member[lane][slot_number][j][18:16]);
        return j;
      end
    end
    index = 0;
    return -1;
  endfunction

  function automatic bit in_index(int lane, int slot_number, int index);
    for (int j = 0; j < 4; j++) begin
      if (host_member[lane][slot_number][j][31] && host_member[lane][slot_number][j][18:16] == index) return 1;
    end
    return 0;
  endfunction

  task automatic zero_weights(int lane, int slot_number);
    for (int j = 0; j < 4; j++) begin
      if (host_member[lane][slot_number][j][31]) begin
        est_weight(lane, slot_number, int'(host_member[lane][slot_number][j][18:16]), 0, 0);
        est_weight(lane, slot_number, int'(host_member[lane][slot_number][j][18:16]), 1, 0);
      end
    end
  endtask

  task automatic random_weights(int lane, int slot_number);
    for (int j = 0; j < 4; j++) begin
      if (host_member[lane][slot_number][j][31]) begin
        est_weight(lane, slot_number, int'(host_member[lane][slot_number][j][18:16]), 0, random_weight());
        est_weight(lane, slot_number, int'(host_member[lane][slot_number][j][18:16]), 1, random_weight());
      end
    end
  endtask

  task automatic cover_point(bit hit, string what);
    if (!hit) fail($sformatf("cover point not reached: %s", what));
  endtask

  task automatic test_same_index();
    int both_before;
    wait_ready();
    build(per_lane_default(), 0);

    // one constituent per lane in every index, extreme weights and prices
    for (int k = 0; k < NumIdx; k++) begin
      entry_t pick[2];
      bit found[2] = '{0, 0};
      for (int l = 0; l < Lanes; l++) begin
        for (int i = 0; i < constituents[l].size() && !found[l]; i++) begin
          if (in_index(l, constituents[l][i].slot, k)) begin
            pick[l] = constituents[l][i];
            found[l] = 1;
          end
        end
      end
      if (!found[0] || !found[1]) continue;
      est_weight(0, pick[0].slot, k, 0, 32'h8000_0000);
      est_weight(0, pick[0].slot, k, 1, 32'h7fff_ffff);
      est_weight(1, pick[1].slot, k, 0, 32'h8000_0000);
      est_weight(1, pick[1].slot, k, 1, 32'h8000_0000);
      for (int i = 0; i < 16; i++) begin
        int price = (i % 2) ? 32'h8000_0000 : 32'h7fff_ffff;
        trig_queue[0].push_back(make_record(0, pick[0].id, price));
        trig_queue[1].push_back(make_record(1, pick[1].id, (i % 3) ? price : ~price));
      end
      wait_quiet();
    end

    // random traffic on a few constituents of every lane
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < 4 && i < constituents[l].size(); i++) hot[l].push_back(constituents[l][i]);
    end
    hot_rate = 60;
    both_before = same_cycle_index;
    run_traffic(3000, 100);
    cover_point(same_cycle_index > both_before, "both lanes update in one cycle");
    check_counters();
    acc_read_all();
  endtask

  task automatic test_pipeline_distance();
    wait_ready();
    build(per_lane_default(), 0);
    for (int l = 0; l < Lanes; l++) begin
      entry_t row = constituents[l][0];
      entry_t other = constituents[l][1];
      int index;
      void'(member_index(l, row.slot, index));

      // feed updates of one row at every distance, alone and with another row between
      for (int d = 1; d <= 12; d++) begin
        trig_queue[l].push_back(make_record(l, row.id, random_price()));
        for (int i = 1; i < d; i++) begin
          trig_queue[l].push_back((d % 2) ? trig_t'('0) : make_record(l, other.id, random_price()));
        end
        trig_queue[l].push_back(make_record(l, row.id, random_price()));
      end
      wait_quiet();

      // host operations in a hole, with updates of the same row d cycles before and after
      for (int kind = 0; kind < 10; kind++) begin
        for (int d = 1; d <= 8; d++) begin
          int members[4] = host_member[l][row.slot];
          int removed = -1;
          if (kind == 9) begin
            zero_weights(l, row.slot);
            wait_quiet();
          end
          if (kind == 8) begin
            for (int j = 0; j < 4; j++) if (members[j][31] && removed < 0) removed = j;
            est_weight(l, row.slot, int'(members[removed][18:16]), 0, 0);
            est_weight(l, row.slot, int'(members[removed][18:16]), 1, 0);
            wait_quiet();
          end
          for (int i = 0; i < 20; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
          trig_queue[l].push_back(make_record(l, row.id, random_price()));
          for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
          trig_queue[l].push_back('0);
          for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
          for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, row.id, random_price()));
          wait_cycles(6);
          case (kind)
            0: est_price(l, row.slot, random_price(), 0);
            1: est_price(l, row.slot, random_price(), 1);
            2: est_weight(l, row.slot, index, 0, random_weight());
            3: est_weight(l, row.slot, index, 1, random_weight());
            4: begin
              est_stage(EsStgSlot, row.slot, stg_slot);
              reg_write(TgtEst, EsCmdRead, l);
            end
            5: est_record(l, row.slot, host_record[l][row.slot], members);
            6: reg_write(TgtEst, EsCmdEpoch, l);
            7: begin
              reg_write(TgtEst, EsCmdEpoch, l);
              wait_quiet();
              trig_queue[l].push_back(make_record(l, row.id, random_price()));
              for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
              trig_queue[l].push_back('0);
              for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, row.id, random_price()));
              est_price(l, row.slot, random_price(), 1);
            end
            8: begin
              int reduced[4] = members;
              reduced[removed] = 0;
              est_record(l, row.slot, host_record[l][row.slot], reduced);
            end
            default: begin
              est_record(l, row.slot, host_record[l][row.slot] & 32'h7fff_ffff, members);
            end
          endcase
          wait_quiet();
          if (kind == 8) begin
            for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, row.id, random_price()));
            trig_queue[l].push_back('0);
            for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, row.id, random_price()));
            wait_cycles(4);
            est_record(l, row.slot, host_record[l][row.slot], members);
            wait_quiet();
            random_weights(l, row.slot);
          end
          if (kind == 9) begin
            for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, row.id, random_price()));
            trig_queue[l].push_back('0);
            for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, row.id, random_price()));
            wait_cycles(4);
            est_record(l, row.slot, host_record[l][row.slot], members);
            wait_quiet();
            random_weights(l, row.slot);
          end
        end
      end

      // a second weight write waits for the buffer, which the busy row keeps full
      feed_run(l, row, 30, 2);
      feed_run(l, row, 0, 30);
      wait_cycles(6);
      est_stage(EsStgSlot, row.slot, stg_slot);
      est_stage(EsStgValue, random_weight(), stg_value);
      reg_write(TgtEst, EsCmdWeight, {25'h0, index[2:0], 2'b00, 1'b0, l[0]});
      est_stage(EsStgValue, random_weight(), stg_value);
      reg_write(TgtEst, EsCmdWeight, {25'h0, index[2:0], 2'b00, 1'b1, l[0]});
      wait_quiet();
      slot_read(l, row.slot);
    end
    cover_point(host_in_run >= 16, "host operations between updates of one row");
    check_counters();
    acc_read_all();
  endtask

  task automatic test_swap();
    int swaps_before = swap_with_update;
    wait_ready();
    build(per_lane_default(), 0);
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < 6 && i < constituents[l].size(); i++) hot[l].push_back(constituents[l][i]);
    end
    hot_rate = 50;
    traffic_rate = '{100, 100};
    traffic_on = '{1, 1};
    for (int i = 0; i < 80; i++) begin
      reg_write(TgtEst, EsCmdSwap, (i % 4 == 0) ? 32'hff : 32'($urandom_range(255)));
      wait_cycles($urandom_range(12));
    end

    // rebalance: new weights into the inactive bank under traffic, then swap
    traffic_rate = '{85, 85};
    for (int r = 0; r < 4; r++) begin
      logic [7:0] mask = '0;
      for (int n = 0; n < 6; n++) begin
        int l = $urandom_range(1);
        entry_t c = constituents[l][$urandom_range(constituents[l].size() - 1)];
        for (int j = 0; j < 4; j++) begin
          if (host_member[l][c.slot][j][31]) begin
            int k = int'(host_member[l][c.slot][j][18:16]);
            est_weight(l, c.slot, k, active_exp[k] ? 0 : 1, random_weight());
            mask[k] = 1'b1;
          end
        end
      end
      reg_write(TgtEst, EsCmdSwap, mask);
      wait_cycles(20);
    end
    traffic_on = '{0, 0};
    wait_quiet();
    cover_point(swap_with_update > swaps_before, "update in the swap cycle");
    check_counters();
    acc_read_all();
  endtask

  // reload epoch rule of review case SR-3
  task automatic test_reload();
    wait_ready();
    build(per_lane_default(), 4);
    for (int l = 0; l < Lanes; l++) begin
      entry_t x = constituents[l][0];
      entry_t y = constituents[l][1];
      entry_t z = constituents[l][2];
      entry_t w = constituents[l][3];
      int skips = exp_skips[l];

      // feed wins over the reload, a plain write and an old row do not
      reg_write(TgtEst, EsCmdEpoch, l);
      trig_queue[l].push_back(make_record(l, x.id, random_price()));
      wait_quiet();
      est_price(l, z.slot, random_price(), 0);
      est_price(l, x.slot, random_price(), 1);
      est_price(l, y.slot, random_price(), 1);
      est_price(l, z.slot, random_price(), 1);
      wait_cycles(12);
      if (exp_skips[l] != skips + 1) fail("reload case did not give exactly one skip");
      slot_read(l, x.slot);
      slot_read(l, y.slot);
      slot_read(l, z.slot);

      // feed update right before the reload, in the same run
      skips = exp_skips[l];
      feed_run(l, x, 30, 10);
      wait_cycles(8);
      est_price(l, x.slot, random_price(), 1);
      wait_quiet();
      if (exp_skips[l] != skips + 1) fail("reload after a feed update not skipped");

      // new epoch, reload enters before the feed writes the row
      reg_write(TgtEst, EsCmdEpoch, l);
      skips = exp_skips[l];
      feed_run(l, w, 30, 0);
      for (int i = 0; i < 20; i++) trig_queue[l].push_back(make_record(l, x.id, random_price()));
      wait_cycles(8);
      est_price(l, x.slot, random_price(), 1);
      wait_quiet();
      if (exp_skips[l] != skips) fail("reload before the feed update was skipped");
      slot_read(l, x.slot);
      slot_read(l, w.slot);
    end

    // snapshot reload of every row under traffic
    for (int round = 0; round < 3; round++) begin
      traffic_rate = '{70, 70};
      traffic_on = '{1, 1};
      for (int l = 0; l < Lanes; l++) reg_write(TgtEst, EsCmdEpoch, l);
      for (int i = 0; i < 120; i++) begin
        int l = $urandom_range(1);
        est_price(l, pool[l][$urandom_range(pool[l].size() - 1)].slot, random_price(), 1);
      end
      traffic_on = '{0, 0};
      wait_quiet();
    end
    cover_point(exp_skips[0] > 0 && exp_skips[1] > 0, "skipped reloads in both lanes");
    check_counters();
    acc_read_all();
  endtask

  task automatic test_weights();
    int misses = 0;
    wait_ready();
    build(per_lane_default(), 4);
    for (int l = 0; l < Lanes; l++) hot[l].push_back(constituents[l][0]);
    hot_rate = 20;
    traffic_rate = '{80, 80};
    traffic_on = '{1, 1};
    for (int i = 0; i < 200; i++) begin
      int l = $urandom_range(1);
      entry_t c = constituents[l][$urandom_range(constituents[l].size() - 1)];
      int k = $urandom_range(NumIdx - 1);
      if (!in_index(l, c.slot, k)) misses++;
      est_weight(l, c.slot, k, $urandom_range(1), random_weight());
    end
    traffic_on = '{0, 0};
    wait_quiet();
    check_counters();

    // misses on a slot without a record, and clearing of the flags
    est_weight(1, pool[1][pool[1].size() - 1].slot, 0, 0, 32'h10000);
    wait_cycles(12);
    cover_point(exp_weight_miss[1], "weight miss");
    check_counters();
    reg_write(TgtEst, EsStatus, 32'h300);
    check_counters();
    acc_read_all();
  endtask

  int free_rows[Lanes][MaxIndices][$];

  task automatic test_records();
    wait_ready();
    build(per_lane_default(), 0);
    traffic_rate = '{80, 80};
    traffic_on = '{1, 1};
    for (int i = 0; i < 60; i++) begin
      int l = $urandom_range(1);
      entry_t c = constituents[l][$urandom_range(constituents[l].size() - 1)];
      int members[4] = host_member[l][c.slot];
      int record_word = host_record[l][c.slot];
      case ($urandom_range(3))
        0: begin
          int j = $urandom_range(3);
          if (members[j][31]) begin
            est_weight(l, c.slot, int'(members[j][18:16]), 0, 0);
            est_weight(l, c.slot, int'(members[j][18:16]), 1, 0);
            free_rows[l][members[j][18:16]].push_back(int'(members[j][9:0]));
            members[j] = 0;
            est_record(l, c.slot, record_word, members);
          end
        end
        1: begin
          int j = -1;
          int k = $urandom_range(NumIdx - 1);
          for (int m = 0; m < 4; m++) if (!members[m][31] && j < 0) j = m;
          if (j >= 0 && !in_index(l, c.slot, k)) begin
            int row = -1;
            if (free_rows[l][k].size() > 0) row = free_rows[l][k].pop_front();
            else if (next_member_row[l][k] < NumCon) row = next_member_row[l][k]++;
            if (row >= 0) begin
              members[j] = {1'b1, 12'h0, 3'(k), 6'h0, 10'(row)};
              est_record(l, c.slot, record_word, members);
              est_weight(l, c.slot, k, 0, random_weight());
              est_weight(l, c.slot, k, 1, random_weight());
            end
          end
        end
        2: begin
          if (next_price_row[l] < NumRows) begin
            zero_weights(l, c.slot);
            est_record(l, c.slot, {1'b1, 18'h0, 13'(next_price_row[l]++)}, members);
            random_weights(l, c.slot);
            est_price(l, c.slot, random_price(), 0);
          end
        end
        default: begin
          zero_weights(l, c.slot);
          est_record(l, c.slot, record_word & 32'h7fff_ffff, members);
          wait_cycles($urandom_range(40));
          est_record(l, c.slot, record_word, members);
          random_weights(l, c.slot);
        end
      endcase
      slot_read(l, c.slot);
    end
    traffic_on = '{0, 0};
    wait_quiet();
    check_counters();
    acc_read_all();
  endtask

  task automatic test_acc_read();
    wait_ready();
    build(per_lane_default(), 0);
    traffic_rate = '{90, 90};
    traffic_on = '{1, 1};
    for (int r = 0; r < 6; r++) begin
      acc_read_all();
      reg_write(TgtEst, EsCmdSwap, $urandom_range(255));
    end
    traffic_rate = '{100, 100};
    for (int r = 0; r < 3; r++) acc_read_all();

    // the low word latches the upper words against a later read command
    for (int r = 0; r < 4; r++) begin
      logic [31:0] low;
      logic [AccW-1:0] first[2];
      int k = $urandom_range(NumIdx - 1);
      acc_read(k);
      first = exp_acc_reg;
      reg_read(TgtEst, (r % 2) ? EsAccB : EsAccA, low);
      reg_write(TgtEst, EsCmdAcc, k);
      reg_expect(TgtEst, ((r % 2) ? EsAccB : EsAccA) + 4, first[r%2][63:32], "latched ACC_*_MID");
      reg_expect(TgtEst, ((r % 2) ? EsAccB : EsAccA) + 8, {16'h0, first[r%2][79:64]}, "latched ACC_*_HI");
      if (low !== first[r%2][31:0]) fail("ACC_*_LO before the second read");
    end
    traffic_on = '{0, 0};
    wait_quiet();
    check_counters();
  endtask

  task automatic bucket_of(int lane, int id, output int bank, output int bucket, output int way);
    for (int b = 0; b < 2; b++) begin
      int h = ref_hash(b, id, host_seed[lane][b]);
      for (int w = 0; w < 4; w++) begin
        int valid;
        int found;
        int slot_number;
        ref_host_get_way(lane, b, h, w, valid, found, slot_number);
        if (valid && found == id) begin
          bank = b;
          bucket = h;
          way = w;
          return;
        end
      end
    end
    bank = -1;
    bucket = -1;
    way = -1;
  endtask

  task automatic bucket_check(int lane, int bank, int bucket);
    reg_write(lane, LkBucketRead, {15'h0, bank[0], 6'h0, bucket[9:0]});
    for (int w = 0; w < 4; w++) begin
      int valid;
      int id;
      int slot_number;
      ref_dut_get_way(lane, bank, bucket, w, valid, id, slot_number);
      reg_expect(lane, LkWayId + 14'(8 * w), id, "bucket read id");
      reg_expect(lane, LkWaySlot + 14'(8 * w), {valid[0], 19'h0, slot_number[11:0]}, "bucket read slot");
    end
  endtask

  task automatic test_lookup();
    int errors_before;
    wait_ready();
    build(16, 16);

    // misses and records of other kinds
    miss_rate = 30;
    other_kind_rate = 20;
    run_traffic(1500, 100);
    miss_rate = 0;
    other_kind_rate = 0;

    // the same ID twice, in the other bank and in another way of its own bucket
    errors_before = exp_table_errors[0] + exp_table_errors[1];
    for (int l = 0; l < Lanes; l++) begin
      for (int n = 0; n < 2; n++) begin
        entry_t c = pool[l][n];
        int bank;
        int bucket;
        int way;
        bucket_of(l, c.id, bank, bucket, way);
        if (n == 0) begin
          int other = 1 - bank;
          int h = ref_hash(other, c.id, host_seed[l][other]);
          for (int w = 3; w >= 0; w--) begin
            int valid;
            int id;
            int slot_number;
            ref_host_get_way(l, other, h, w, valid, id, slot_number);
            if (!valid) begin
              ref_host_way(l, other, h, w, 1, c.id, (c.slot + 1) % 4096);
              break;
            end
          end
        end else begin
          for (int w = 0; w < 4; w++) begin
            int valid;
            int id;
            int slot_number;
            ref_host_get_way(l, bank, bucket, w, valid, id, slot_number);
            if (!valid) begin
              ref_host_way(l, bank, bucket, w, 1, c.id, (c.slot + 7) % 4096);
              break;
            end
          end
        end
        flush_buckets(l);
        for (int i = 0; i < 4; i++) trig_queue[l].push_back(make_record(l, c.id, random_price()));
      end
    end
    wait_quiet();
    cover_point(exp_table_errors[0] + exp_table_errors[1] > errors_before, "table error");

    // read back, and rewrites under traffic that move an instrument between slots
    for (int l = 0; l < Lanes; l++) begin
      for (int n = 0; n < 4; n++) begin
        int bank;
        int bucket;
        int way;
        bucket_of(l, pool[l][n + 2].id, bank, bucket, way);
        bucket_check(l, bank, bucket);
      end
      bucket_check(l, 1, 1023);
    end
    hot_rate = 50;
    for (int l = 0; l < Lanes; l++) hot[l].push_back(pool[l][2]);
    traffic_rate = '{90, 90};
    traffic_on = '{1, 1};
    for (int i = 0; i < 40; i++) begin
      int l = $urandom_range(1);
      int bank;
      int bucket;
      int way;
      entry_t c = pool[l][2];
      bucket_of(l, c.id, bank, bucket, way);
      ref_host_way(l, bank, bucket, way, 1, c.id, $urandom_range(4095));
      flush_buckets(l);
    end
    traffic_on = '{0, 0};
    wait_quiet();

    // new seeds, every instrument placed again
    for (int l = 0; l < Lanes; l++) begin
      entry_t keep[$] = pool[l];
      write_seeds(l, int'($urandom), int'($urandom));
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < 1024; k++) begin
          for (int w = 0; w < 4; w++) ref_host_way(l, b, k, w, 0, 0, 0);
        end
      end
      for (int i = 0; i < keep.size(); i++) place(l, keep[i].id, keep[i].slot);
      flush_buckets(l);
    end
    hot[0].delete();
    hot[1].delete();
    run_traffic(1000, 100);
    check_counters();
  endtask

  // review case DR-8: 4,096 instruments in one lane table, every one must hit
  task automatic test_dr8();
    int ids[4096];
    int misses_before;
    wait_ready();
    write_seeds(0, int'($urandom), int'($urandom));
    write_seeds(1, int'($urandom), int'($urandom));
    for (int i = 0; i < 8; i++) add_constituent(0, 2, 1);
    for (int s = 0; s < 4096; s++) begin
      if (slot_used[0][s]) continue;
      ids[s] = new_id();
      place(0, ids[s], s);
      slot_used[0][s] = 1;
    end
    for (int i = 0; i < 8; i++) ids[constituents[0][i].slot] = constituents[0][i].id;
    flush_buckets(0);
    for (int s = 0; s < 4096; s++) begin
      int found;
      if (ref_lookup(0, ids[s], found) != 1 || found != s) begin
        fail($sformatf("id 0x%08h of slot %0d not in the written table", ids[s], s));
      end
    end
    misses_before = exp_misses[0];
    for (int s = 0; s < 4096; s++) trig_queue[0].push_back(make_record(0, ids[s], random_price()));
    for (int s = 4095; s >= 0; s--) trig_queue[0].push_back(make_record(0, ids[s], random_price()));
    wait_quiet();
    if (exp_misses[0] != misses_before) fail("a placed instrument missed in the reference");
    check_counters();
    acc_read_all();
  endtask

  task automatic test_errors();
    logic [31:0] rdata;
    bit err;
    wait_ready();
    build(8, 2);

    // refused commands change nothing
    if (NumRows < 8192) begin
      est_stage(EsStgRecord, {1'b1, 18'h0, 13'(NumRows)}, stg_record);
      reg_access(TgtEst, 1'b1, EsCmdRecord, 0, rdata, err);
      if (!err) fail("record with a price row past the table accepted");
    end
    est_stage(EsStgRecord, {1'b1, 31'h0}, stg_record);
    if (NumIdx < 8) begin
      est_stage(EsStgMember0, {1'b1, 12'h0, 3'(NumIdx), 16'h0}, stg_member[0]);
      reg_access(TgtEst, 1'b1, EsCmdRecord, 1, rdata, err);
      if (!err) fail("record with an index past the build accepted");
      reg_access(TgtEst, 1'b1, EsCmdWeight, {25'h0, 3'(NumIdx), 4'h0}, rdata, err);
      if (!err) fail("weight write with an index past the build accepted");
      reg_access(TgtEst, 1'b1, EsCmdAcc, NumIdx, rdata, err);
      if (!err) fail("accumulator read with an index past the build accepted");
    end
    if (NumCon < 1024) begin
      est_stage(EsStgMember0, {1'b1, 12'h0, 3'h0, 6'h0, 10'(NumCon)}, stg_member[0]);
      reg_access(TgtEst, 1'b1, EsCmdRecord, 0, rdata, err);
      if (!err) fail("record with a member row past the build accepted");
    end
    est_stage(EsStgMember0, {1'b1, 12'h0, 3'h0, 16'h0}, stg_member[0]);
    est_stage(EsStgMember0 + 4, {1'b1, 12'h0, 3'h0, 16'h1}, stg_member[1]);
    reg_access(TgtEst, 1'b1, EsCmdRecord, 0, rdata, err);
    if (!err) fail("record with two memberships of one index accepted");
    for (int j = 0; j < 4; j++) est_stage(EsStgMember0 + 14'(4 * j), 0, stg_member[j]);

    // unmapped offsets
    for (int t = 0; t < 3; t++) begin
      logic [13:0] holes[3] = '{14'h00C, 14'h030, 14'h3FFC};
      if (t == TgtEst) holes = '{14'h034, 14'h0DC, 14'h3FFC};
      for (int h = 0; h < 3; h++) begin
        reg_access(t, 1'b0, holes[h], 0, rdata, err);
        if (!err) fail($sformatf("read of unmapped 0x%03h on target %0d not refused", holes[h], t));
        reg_access(t, 1'b1, holes[h], 32'hffff_ffff, rdata, err);
        if (!err) fail($sformatf("write of unmapped 0x%03h on target %0d not refused", holes[h], t));
      end
    end

    // read-only registers ignore writes, commands read 0, staging keeps its fields
    for (int t = 0; t < 2; t++) begin
      reg_write(t, LkStatus, 0);
      reg_write(t, LkLookups, 32'h1234);
      reg_expect(t, LkBucketWrite, 0, "BUCKET_WRITE read");
      reg_expect(t, LkBucketRead, 0, "BUCKET_READ read");
      reg_write(t, LkWaySlot, 32'hffff_ffff);
      reg_expect(t, LkWaySlot, 32'h8000_0fff, "WAY0_SLOT fields");
      reg_write(t, LkWaySlot, 0);
    end
    reg_write(TgtEst, EsActive, 32'hff);
    reg_write(TgtEst, EsEpoch0, 32'h55);
    reg_write(TgtEst, EsHostOps, 32'h55);
    for (logic [13:0] a = EsCmdPrice; a <= EsCmdAcc; a += 4) reg_expect(TgtEst, a, 0, "command read");
    reg_write(TgtEst, EsStgSlot, 32'hffff_ffff);
    reg_expect(TgtEst, EsStgSlot, 32'h0000_0fff, "STG_SLOT fields");
    reg_write(TgtEst, EsStgRecord, 32'hffff_ffff);
    reg_expect(TgtEst, EsStgRecord, 32'h8000_1fff, "STG_RECORD fields");
    reg_write(TgtEst, EsStgMember0 + 8, 32'hffff_ffff);
    reg_expect(TgtEst, EsStgMember0 + 8, 32'h8007_03ff, "STG_MEMBER2 fields");
    reg_write(TgtEst, EsStgMember0 + 8, 0);
    check_counters();
    run_traffic(300, 100);
    check_counters();
    acc_read_all();
  endtask

  // reset in mid-traffic, clearing, and the first access after reset
  task automatic test_reset();
    longint released;
    longint lookup_done[2] = '{-1, -1};
    longint est_done = -1;
    logic [31:0] rdata;
    bit err;
    wait_ready();
    build(per_lane_default(), 8);
    traffic_rate = '{90, 90};
    traffic_on = '{1, 1};
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          int l = $urandom_range(1);
          est_price(l, constituents[l][$urandom_range(constituents[l].size() - 1)].slot, random_price(), 0);
          if (!rst_n) break;
        end
      end
      begin
        wait_cycles(150 + $urandom_range(100));
        #3 start_reset();
      end
    join_any
    wait (rst_n == 1'b0);
    wait_cycles(4);
    disable fork;
    host_reset_view();
    trig = '0;
    reg_req = '0;
    @(posedge clk);
    rst_n <= 1'b1;
    released = cycle + 1;

    // first cycle after reset: plain registers answer, commands wait for the clearing
    fork
      begin
        reg_access(0, 1'b0, LkStatus, 0, rdata, err, 1'b1);
        if (err || rdata !== 0) fail("lookup STATUS in the first cycle after reset");
      end
      begin
        reg_access(1, 1'b0, LkSeed0, 0, rdata, err, 1'b1);
        if (err || rdata !== 0) fail("SEED0 in the first cycle after reset");
      end
      begin
        logic [31:0] status;
        bit status_err;
        reg_access(TgtEst, 1'b0, EsStatus, 0, status, status_err, 1'b1);
        if (status_err || status !== 0) fail("estimator STATUS in the first cycle after reset");
        reg_access(TgtEst, 1'b1, EsCmdEpoch, 0, status, status_err);
        if (init_done[2] !== 1'b1) fail("command acknowledged during the clearing");
      end
      begin
        while (lookup_done[0] < 0 || lookup_done[1] < 0 || est_done < 0) begin
          @(negedge clk);
          for (int l = 0; l < 2; l++) if (init_done[l] && lookup_done[l] < 0) lookup_done[l] = cycle;
          if (init_done[2] && est_done < 0) est_done = cycle;
          if (cycle - released > ClearCycles + 200) break;
        end
      end
      begin
        // records while the tables are cleared
        traffic_rate = '{100, 100};
        miss_rate = 100;
        traffic_on = '{1, 1};
        wait_cycles(ClearCycles - 64);
        traffic_on = '{0, 0};
        miss_rate = 0;
      end
    join
    for (int l = 0; l < 2; l++) begin
      if (lookup_done[l] - released < LookupClearCycles || lookup_done[l] - released > LookupClearCycles + 16) begin
        fail($sformatf("lookup %0d init_done %0d cycles after reset", l, lookup_done[l] - released));
      end
    end
    if (est_done - released < ClearCycles || est_done - released > ClearCycles + 16) begin
      fail($sformatf("estimator init_done %0d cycles after reset", est_done - released));
    end
    $display("init_done after %0d, %0d and %0d cycles", lookup_done[0] - released,
             lookup_done[1] - released, est_done - released);

    // every table reads zero
    for (int i = 0; i < 16; i++) begin
      int l = i % 2;
      int s = (i < 2) ? i * 4095 : $urandom_range(4095);
      slot_read(l, s);
      bucket_check(l, $urandom_range(1), (i < 2) ? 1023 * i : $urandom_range(1023));
    end
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < 24; i++) begin
        int s = $urandom_range(4095);
        int members[4];
        for (int j = 0; j < 4; j++) begin
          int k = (j < NumIdx) ? j : 0;
          members[j] = (j < NumIdx) ? {1'b1, 12'h0, 3'(k), 6'h0, 10'($urandom_range(NumCon - 1))} : 0;
        end
        if (i == 0) members[0][9:0] = 10'(NumCon - 1);
        est_record(l, s, {1'b1, 18'h0, 13'($urandom_range(NumRows - 1))}, members);
        slot_read(l, s);
        est_record(l, s, 0, '{0, 0, 0, 0});
      end
    end
    acc_read_all();
    check_counters();

    // normal operation again
    build(per_lane_default(), 4);
    run_traffic(1500, 100);
    check_counters();
    acc_read_all();
  endtask

  task automatic test_random();
    wait_ready();
    build(per_lane_default(), 8);
    for (int l = 0; l < Lanes; l++) hot[l].push_back(constituents[l][0]);
    hot_rate = 10;
    miss_rate = 3;
    other_kind_rate = 3;
    traffic_on = '{1, 1};
    for (int i = 0; i < 600; i++) begin
      int l = $urandom_range(1);
      entry_t c = constituents[l][$urandom_range(constituents[l].size() - 1)];
      int index;
      if (i % 50 == 0) traffic_rate = '{$urandom_range(60, 100), $urandom_range(60, 99)};
      case ($urandom_range(9))
        0, 1: est_price(l, c.slot, random_price(), $urandom_range(1));
        2: reg_write(TgtEst, EsCmdEpoch, l);
        3, 4: begin
          if (member_index(l, c.slot, index) >= 0) est_weight(l, c.slot, index, $urandom_range(1), random_weight());
        end
        5: slot_read(l, c.slot);
        6: acc_read($urandom_range(NumIdx - 1));
        7: reg_write(TgtEst, EsCmdSwap, $urandom_range(255));
        8: begin
          zero_weights(l, c.slot);
          est_record(l, c.slot, host_record[l][c.slot], host_member[l][c.slot]);
          random_weights(l, c.slot);
        end
        default: begin
          int bank;
          int bucket;
          int way;
          entry_t p = pool[l][$urandom_range(pool[l].size() - 1)];
          bucket_of(l, p.id, bank, bucket, way);
          ref_host_way(l, bank, bucket, way, 1, p.id, p.slot);
          flush_buckets(l);
        end
      endcase
    end
    traffic_on = '{0, 0};
    wait_quiet();
    check_counters();
    acc_read_all();
  endtask

  // the epoch wraps after 65,536 increments
  task automatic test_epoch_wrap();
    entry_t fed;
    entry_t written;
    int skips;
    wait_ready();
    build(4, 0);
    fed = constituents[0][0];
    written = constituents[0][1];
    trig_queue[0].push_back(make_record(0, fed.id, random_price()));
    wait_quiet();
    est_price(0, written.slot, random_price(), 0);
    for (int i = 0; i < 65535; i++) reg_write(TgtEst, EsCmdEpoch, 0);
    wait_cycles(12);
    skips = exp_skips[0];
    est_price(0, written.slot, random_price(), 1);
    est_price(0, fed.slot, random_price(), 1);
    wait_cycles(12);
    if (exp_skips[0] != skips) fail("a reload after 65,535 increments was skipped");
    trig_queue[0].push_back(make_record(0, fed.id, random_price()));
    wait_quiet();
    est_price(0, written.slot, random_price(), 0);
    reg_write(TgtEst, EsCmdEpoch, 0);
    wait_cycles(12);
    skips = exp_skips[0];
    est_price(0, fed.slot, random_price(), 1);
    wait_cycles(12);
    if (exp_skips[0] != skips) fail("a reload of a row fed before the increment was skipped");
    for (int i = 0; i < 65535; i++) reg_write(TgtEst, EsCmdEpoch, 0);
    trig_queue[0].push_back(make_record(0, fed.id, random_price()));
    wait_quiet();
    wait_cycles(12);
    skips = exp_skips[0];
    est_price(0, written.slot, random_price(), 1);
    est_price(0, fed.slot, random_price(), 1);
    wait_cycles(12);
    if (exp_skips[0] != skips + 1) fail("only the row fed after the last increment should be skipped");
    slot_read(0, fed.slot);
    slot_read(0, written.slot);
    check_counters();
  endtask

  // feed runs of one to three records and one free cycle, the densest the
  // decoder's price spacing allows, until the stop flag is set
  bit dense_stop = 0;

  task automatic dense_feed(int lane, entry_t hot_entries[$]);
    while (!dense_stop) begin
      if (trig_queue[lane].size() < 8) begin
        int run = ($urandom_range(3) == 0) ? int'($urandom_range(1, 2)) : 3;
        for (int i = 0; i < run; i++) begin
          entry_t entry = hot_entries[$urandom_range(hot_entries.size() - 1)];
          trig_queue[lane].push_back(make_record(lane, entry.id, random_price()));
        end
        trig_queue[lane].push_back('0);
      end
      @(posedge clk);
    end
  endtask

  task automatic spaced_write(logic [13:0] addr, logic [31:0] wdata);
    wait_cycles(1);
    reg_write(TgtEst, addr, wdata);
  endtask

  task automatic test_weight_bound();
    entry_t hot_entries[Lanes][$];
    wait_ready();
    build(per_lane_default(), 0);
    for (int l = 0; l < Lanes; l++) begin
      foreach (constituents[l][i]) begin
        if (in_index(l, constituents[l][i].slot, 0)) hot_entries[l].push_back(constituents[l][i]);
      end
      if (hot_entries[l].size() == 0) fail($sformatf("lane %0d has no constituent of index 0", l));
    end
    dense_stop = 0;
    fork
      dense_feed(0, hot_entries[0]);
      dense_feed(1, hot_entries[1]);
    join_none
    wait_cycles(40);
    bound_check = 1;
    for (int i = 0; i < 400; i++) begin
      int l = int'($urandom_range(1));
      entry_t entry = hot_entries[l][$urandom_range(hot_entries[l].size() - 1)];
      int choice = int'($urandom_range(9));
      spaced_write(EsStgSlot, entry.slot);
      if (choice < 6) begin
        spaced_write(EsStgValue, random_weight());
        spaced_write(EsCmdWeight, {25'h0, 3'd0, 2'b0, 1'($urandom), 1'(l)});
        if ($urandom_range(1)) begin
          spaced_write(EsCmdWeight, {25'h0, 3'd0, 2'b0, 1'($urandom), 1'(l)});
        end
      end else if (choice < 8) begin
        spaced_write(EsStgValue, random_price());
        spaced_write(EsCmdPrice, {30'h0, 1'($urandom), 1'(l)});
      end else if (choice < 9) begin
        spaced_write(EsCmdRead, l);
      end else begin
        spaced_write(EsCmdSwap, 1);
      end
    end
    bound_check = 0;
    dense_stop = 1;
    wait_quiet();
    foreach (bound_worst[name]) $display("FIGURE command_ack_worst %s %0d", name, bound_worst[name]);
    check_counters();
    acc_read_all();
  endtask

  // the fresh flags start clear, so the first reload of a row after reset is taken
  task automatic test_fresh_reset();
    wait_ready();
    build(2, 0);
    for (int l = 0; l < Lanes; l++) begin
      entry_t entry;
      int members[4];
      int skips;
      add_constituent(l, 1, 0);
      flush_buckets(l);
      entry = constituents[l][constituents[l].size() - 1];
      members = host_member[l][entry.slot];
      est_record(l, entry.slot, host_record[l][entry.slot], members);
      for (int j = 0; j < 4; j++) begin
        if (members[j][31]) begin
          est_weight(l, entry.slot, int'(members[j][18:16]), 0, random_weight());
          est_weight(l, entry.slot, int'(members[j][18:16]), 1, random_weight());
        end
      end
      skips = exp_skips[l];
      est_price(l, entry.slot, random_price(), 1);
      wait_quiet();
      if (exp_skips[l] != skips) fail("first reload of an unwritten row skipped by the reference");
      slot_read(l, entry.slot);
    end
    check_counters();
    acc_read_all();
  endtask

  // fill records of the feed lines

  function automatic trig_t make_fill(int lane, int id, logic [SeqW-1:0] seq,
                                     logic [LoadCountW-1:0] load_count, bit fill = 1);
    trig_t record = make_record(lane, id, random_price());
    record.fill = fill;
    record.seq = seq;
    record.load_count = load_count;
    return record;
  endfunction

  // one record alone, with the outcome that the newer rule gives
  task automatic fill_case(int lane, entry_t row, logic [SeqW-1:0] seq,
                           logic [LoadCountW-1:0] load_count, bit fill, bit applied, string what);
    int applied_before = exp_fills_applied[lane];
    int refused_before = exp_fills_refused[lane];
    trig_queue[lane].push_back(make_fill(lane, row.id, seq, load_count, fill));
    wait_quiet();
    if (!fill) return;
    if (applied && (exp_fills_applied[lane] != applied_before + 1 ||
                    exp_fills_refused[lane] != refused_before)) begin
      fail($sformatf("lane %0d %s: reference did not apply the fill", lane, what));
    end
    if (!applied && (exp_fills_refused[lane] != refused_before + 1 ||
                     exp_fills_applied[lane] != applied_before)) begin
      fail($sformatf("lane %0d %s: reference did not refuse the fill", lane, what));
    end
  endtask

  // a record of the row d cycles before a hole in a run of records of another row
  task automatic hole_after(int lane, entry_t other, trig_t record, int d);
    for (int i = 0; i < 20; i++) trig_queue[lane].push_back(make_record(lane, other.id, random_price()));
    trig_queue[lane].push_back(record);
    for (int i = 1; i < d; i++) trig_queue[lane].push_back(make_record(lane, other.id, random_price()));
    trig_queue[lane].push_back('0);
    for (int i = 0; i < 6; i++) trig_queue[lane].push_back(make_record(lane, other.id, random_price()));
  endtask

  // a hole in a run of records of another row, and a record of the row d cycles after it
  task automatic hole_before(int lane, entry_t other, trig_t record, int d);
    for (int i = 0; i < 20; i++) trig_queue[lane].push_back(make_record(lane, other.id, random_price()));
    trig_queue[lane].push_back('0);
    for (int i = 1; i < d; i++) trig_queue[lane].push_back(make_record(lane, other.id, random_price()));
    trig_queue[lane].push_back(record);
    for (int i = 0; i < 6; i++) trig_queue[lane].push_back(make_record(lane, other.id, random_price()));
  endtask

  task automatic test_fills();
    int in_run_before;
    int commands = 0;
    wait_ready();
    build(per_lane_default(), 0);
    for (int l = 0; l < Lanes; l++) begin
      entry_t row = constituents[l][0];
      entry_t other = constituents[l][1];
      int index;
      void'(member_index(l, row.slot, index));

      // the newer rule
      fill_case(l, row, 100, 1, 0, 1, "live record");
      fill_case(l, row, 90, 1, 1, 0, "older number");
      fill_case(l, row, 100, 1, 1, 0, "equal number");
      fill_case(l, row, 101, 1, 1, 1, "newer number");
      fill_case(l, row, 50, 2, 1, 1, "other load count, lower number");
      fill_case(l, row, 64'h8000_0000_0000_0000, 2, 1, 1, "number above 2^63");
      fill_case(l, row, 64'h7fff_ffff_ffff_ffff, 2, 1, 0, "number below the stored one unsigned");
      fill_case(l, row, 64'h0000_0005_0000_0000, 2, 0, 1, "live record");
      fill_case(l, row, 64'h0000_0004_ffff_ffff, 2, 1, 0, "lower high word");
      fill_case(l, row, 64'h0000_0005_0000_0001, 2, 1, 1, "higher low word");
      fill_case(l, row, 64'h0000_0005_0000_0000, 2, 1, 0, "older after an applied fill");
      fill_case(l, row, 64'h0000_0005_0000_0000, 0, 1, 1, "load count wrapped back");
      slot_read(l, row.slot);

      // a host price write gives the number that later fills are checked against
      est_stage_seq(500, 3);
      est_price(l, row.slot, random_price(), 0);
      wait_quiet();
      slot_read(l, row.slot);
      fill_case(l, row, 400, 3, 1, 0, "older than the host number");
      fill_case(l, row, 501, 3, 1, 1, "newer than the host number");

      // a reload writes its number only when it is not skipped
      reg_write(TgtEst, EsCmdEpoch, l);
      est_stage_seq(10, 3);
      est_price(l, row.slot, random_price(), 1);
      wait_quiet();
      fill_case(l, row, 11, 3, 1, 1, "newer than the reload number");
      est_stage_seq(1000, 3);
      est_price(l, row.slot, random_price(), 1);
      wait_quiet();
      fill_case(l, row, 12, 3, 1, 1, "newer than the row after a skipped reload");
      slot_read(l, row.slot);

      // a fill at distance 1 to 4 after a live record and after a refused fill
      for (int d = 1; d <= 4; d++) begin
        logic [SeqW-1:0] base = 64'h100 * d;
        trig_queue[l].push_back(make_fill(l, row.id, base + 10, 4, 0));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 5, 4));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 9, 4));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 11, 4));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 11, 4));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 12, 4));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 12, 5));
        for (int i = 1; i < d; i++) trig_queue[l].push_back(make_record(l, other.id, random_price()));
        trig_queue[l].push_back(make_fill(l, row.id, base + 13, 5));
        wait_quiet();
      end

      // a refused fill, then a host operation of the row 1 to 3 cycles later
      in_run_before = host_in_run;
      for (int kind = 0; kind < 5; kind++) begin
        for (int d = 1; d <= 3; d++) begin
          trig_queue[l].push_back(make_fill(l, row.id, 64'h1_0000, 6, 0));
          wait_quiet();
          est_stage(EsStgSlot, row.slot, stg_slot);
          est_stage(EsStgValue, (kind == 2 || kind == 3) ? random_weight() : random_price(), stg_value);
          est_stage_seq(64'h2_0000 + d, 6);
          hole_after(l, other, make_fill(l, row.id, 64'h100, 6), d);
          wait_cycles(6);
          case (kind)
            0: reg_write(TgtEst, EsCmdPrice, {30'h0, 1'b0, l[0]});
            1: reg_write(TgtEst, EsCmdPrice, {30'h0, 1'b1, l[0]});
            2: reg_write(TgtEst, EsCmdWeight, {25'h0, index[2:0], 2'b0, 1'b0, l[0]});
            3: reg_write(TgtEst, EsCmdWeight, {25'h0, index[2:0], 2'b0, 1'b1, l[0]});
            default: reg_write(TgtEst, EsCmdRead, l);
          endcase
          commands++;
          wait_quiet();
          if (kind == 4) read_check();
        end
      end

      // a host price write with a number, then a fill of the row 1 to 3 cycles later
      for (int d = 1; d <= 3; d++) begin
        for (int newer = 0; newer < 3; newer++) begin
          est_stage(EsStgSlot, row.slot, stg_slot);
          est_stage(EsStgValue, random_price(), stg_value);
          est_stage_seq(64'h3_0000 * (d + 1), 7);
          hole_before(l, other, make_fill(l, row.id, 64'h3_0000 * (d + 1) - 1 + newer, 7), d);
          wait_cycles(6);
          reg_write(TgtEst, EsCmdPrice, {30'h0, 1'b0, l[0]});
          commands++;
          wait_quiet();
        end
      end
      cover_point(host_in_run - in_run_before >= commands / 2, "host operations inside runs of records");
      commands = 0;
    end
    cover_point(exp_fills_applied[0] > 0 && exp_fills_refused[0] > 0, "lane 0 fills applied and refused");
    cover_point(exp_fills_applied[1] > 0 && exp_fills_refused[1] > 0, "lane 1 fills applied and refused");

    // a fill and a live record of one index in the same cycle, from the two lanes
    for (int k = 0; k < NumIdx; k++) begin
      entry_t pick[2];
      bit found[2] = '{0, 0};
      for (int l = 0; l < Lanes; l++) begin
        for (int i = 2; i < constituents[l].size() && !found[l]; i++) begin
          if (in_index(l, constituents[l][i].slot, k)) begin
            pick[l] = constituents[l][i];
            found[l] = 1;
          end
        end
      end
      if (!found[0] || !found[1]) continue;
      for (int i = 0; i < 12; i++) begin
        int fill_lane = i % 2;
        logic [LoadCountW-1:0] load_count = (i % 4 < 2) ? 8'(10 + i) : 8'(0);
        trig_queue[fill_lane].push_back(make_fill(fill_lane, pick[fill_lane].id, 64'(i), load_count));
        trig_queue[1 - fill_lane].push_back(make_fill(1 - fill_lane, pick[1 - fill_lane].id,
                                                      64'(100 + i), 0, 0));
      end
      wait_quiet();
    end
    cover_point(same_cycle_fill > 0, "fill and live record of one index in one cycle");
    check_counters();
    acc_read_all();
  endtask

  task automatic test_fill_random();
    int swaps_before = swap_with_fill;
    wait_ready();
    build(per_lane_default(), 4);
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < 4 && i < constituents[l].size(); i++) hot[l].push_back(constituents[l][i]);
    end
    hot_rate = 40;
    fill_rate = 50;
    traffic_rate = '{100, 100};
    traffic_on = '{1, 1};

    // swaps over fills
    for (int i = 0; i < 60; i++) begin
      reg_write(TgtEst, EsCmdSwap, (i % 4 == 0) ? 32'hff : 32'($urandom_range(255)));
      wait_cycles($urandom_range(12));
    end
    cover_point(swap_with_fill > swaps_before, "fill in the swap cycle");

    // host operations among fills, price writes with numbers near the feed's
    for (int i = 0; i < 400; i++) begin
      int l = $urandom_range(1);
      entry_t c = constituents[l][$urandom_range(constituents[l].size() - 1)];
      int index;
      // a lane fed in every cycle would hold its host operations for ever
      if (i % 50 == 0) traffic_rate = '{$urandom_range(60, 99), $urandom_range(60, 99)};
      case ($urandom_range(7))
        0, 1: begin
          est_stage_seq(live_seq[l] - SeqW'($urandom_range(20)) + SeqW'($urandom_range(20)),
                        live_load_count[l]);
          est_price(l, c.slot, random_price(), $urandom_range(1));
        end
        2: reg_write(TgtEst, EsCmdEpoch, l);
        3, 4: begin
          if (member_index(l, c.slot, index) >= 0) est_weight(l, c.slot, index, $urandom_range(1), random_weight());
        end
        5: slot_read(l, c.slot);
        6: acc_read($urandom_range(NumIdx - 1));
        default: reg_write(TgtEst, EsCmdSwap, $urandom_range(255));
      endcase
    end
    traffic_on = '{0, 0};
    wait_quiet();
    cover_point(exp_fills_applied[0] > 0 && exp_fills_refused[0] > 0, "lane 0 fills applied and refused");
    cover_point(exp_fills_applied[1] > 0 && exp_fills_refused[1] > 0, "lane 1 fills applied and refused");
    check_counters();
    acc_read_all();
  endtask

  // fill records numbered across 2^64 - 1 and exactly 2^63 apart, with the counts and the
  // row checked against the test's own view as well as against the reference
  localparam logic [SeqW-1:0] Top = '1;
  localparam logic [SeqW-1:0] Half = {1'b1, {(SeqW - 1) {1'b0}}};
  localparam logic [LoadCountW-1:0] WrapLoad = 8'd9;

  int wrap_price_next = 20000;
  int wrap_row_price[Lanes];
  logic [SeqW-1:0] wrap_row_seq[Lanes];
  int wrap_applied[Lanes] = '{0, 0};
  int wrap_refused[Lanes] = '{0, 0};

  task automatic wrap_live(int lane, entry_t row, logic [SeqW-1:0] seq);
    trig_t record = make_fill(lane, row.id, seq, WrapLoad, 0);
    record.price = wrap_price_next;
    wrap_row_price[lane] = wrap_price_next;
    wrap_row_seq[lane] = seq;
    wrap_price_next += 17;
    trig_queue[lane].push_back(record);
  endtask

  // a fill queued right behind wrap_live enters the lane in the next cycle, so that stage 3
  // decides it against the record ahead instead of the word read from the price table
  task automatic wrap_fill(int lane, entry_t row, logic [SeqW-1:0] seq, bit forwarded, bit applied,
                           string what);
    int applied_before = exp_fills_applied[lane];
    int refused_before = exp_fills_refused[lane];
    int forwarded_before = fills_forwarded[lane];
    trig_t record = make_fill(lane, row.id, seq, WrapLoad);
    record.price = wrap_price_next;
    wrap_price_next += 17;
    trig_queue[lane].push_back(record);
    wait_quiet();

    // reference outcome
    if (exp_fills_applied[lane] != applied_before + int'(applied) ||
        exp_fills_refused[lane] != refused_before + int'(!applied)) begin
      fail($sformatf("lane %0d %s: reference %s the fill", lane, what,
                     applied ? "did not apply" : "did not refuse"));
    end
    if ((fills_forwarded[lane] != forwarded_before) != forwarded) begin
      fail($sformatf("lane %0d %s: fill %s against the record ahead", lane, what,
                     forwarded ? "not decided" : "decided"));
    end

    // counters and the row as the lane left them
    if (applied) begin
      wrap_applied[lane]++;
      wrap_row_price[lane] = record.price;
      wrap_row_seq[lane] = seq;
    end else begin
      wrap_refused[lane]++;
    end
    reg_expect(TgtEst, EsFillsApplied0 + 14'(4 * lane), wrap_applied[lane],
               $sformatf("lane %0d %s: FILLS_APPLIED%0d", lane, what, lane));
    reg_expect(TgtEst, EsFillsRefused0 + 14'(4 * lane), wrap_refused[lane],
               $sformatf("lane %0d %s: FILLS_REFUSED%0d", lane, what, lane));
    slot_read(lane, row.slot);
    reg_expect(TgtEst, EsRdPrice, wrap_row_price[lane], $sformatf("lane %0d %s: RD_PRICE", lane, what));
    reg_expect(TgtEst, EsRdSeqLow, wrap_row_seq[lane][31:0], $sformatf("lane %0d %s: RD_SEQ_LO", lane, what));
    reg_expect(TgtEst, EsRdSeqHigh, wrap_row_seq[lane][63:32],
               $sformatf("lane %0d %s: RD_SEQ_HI", lane, what));
  endtask

  task automatic wrap_start();
    wait_ready();
    build(per_lane_default(), 0);
    wrap_applied = '{0, 0};
    wrap_refused = '{0, 0};
  endtask

  task automatic wrap_end();
    cover_point(wrap_applied[0] > 0 && wrap_applied[1] > 0, "fills applied in both lanes");
    check_counters();
    acc_read_all();
  endtask

  // rows numbered before 2^64 - 1 and fills after it, and the reverse, read from the table
  task automatic test_fill_wrap();
    wrap_start();
    for (int l = 0; l < Lanes; l++) begin
      entry_t row = constituents[l][0];
      wrap_live(l, row, Top - 3);
      wait_quiet();
      wrap_fill(l, row, 1, 0, 1, "fill 1 after a row at 2^64 - 4");
      wrap_fill(l, row, Top - 5, 0, 0, "fill 2^64 - 6 after a row at 1");
      wrap_live(l, row, Top);
      wait_quiet();
      wrap_fill(l, row, 0, 0, 1, "fill 0 after a row at 2^64 - 1");
      wrap_fill(l, row, Top, 0, 0, "fill 2^64 - 1 after a row at 0");
      wrap_live(l, row, 2);
      wait_quiet();
      wrap_fill(l, row, Top - 1, 0, 0, "fill 2^64 - 2 after a row at 2");
    end
    wrap_end();
  endtask

  // the same, with the fill in the cycle after the live record that sets the row's number
  task automatic test_fill_wrap_forward();
    wrap_start();
    for (int l = 0; l < Lanes; l++) begin
      entry_t row = constituents[l][0];
      wrap_live(l, row, Top - 3);
      wrap_fill(l, row, 1, 1, 1, "fill 1 after a record at 2^64 - 4");
      wrap_live(l, row, 1);
      wrap_fill(l, row, Top - 5, 1, 0, "fill 2^64 - 6 after a record at 1");
      wrap_live(l, row, Top);
      wrap_fill(l, row, 0, 1, 1, "fill 0 after a record at 2^64 - 1");
      wrap_live(l, row, 0);
      wrap_fill(l, row, Top, 1, 0, "fill 2^64 - 1 after a record at 0");
    end
    wrap_end();
  endtask

  // numbers exactly 2^63 apart each lie after the other, and a number 2^63 + 1 after the
  // row's lies 2^63 - 1 before it
  task automatic test_fill_half();
    wrap_start();
    for (int l = 0; l < Lanes; l++) begin
      entry_t row = constituents[l][0];
      wrap_live(l, row, 1);
      wait_quiet();
      wrap_fill(l, row, Half + 1, 0, 1, "fill 2^63 + 1 after a row at 1");
      wrap_fill(l, row, 1, 0, 1, "fill 1 after a row at 2^63 + 1");
      wrap_fill(l, row, Half + 2, 0, 0, "fill 2^63 + 2 after a row at 1");
      wrap_fill(l, row, Half, 0, 1, "fill 2^63 after a row at 1");
      wrap_fill(l, row, 1, 0, 0, "fill 1 after a row at 2^63");
      wrap_live(l, row, Half + 5);
      wrap_fill(l, row, 5, 1, 1, "fill 5 after a record at 2^63 + 5");
      wrap_live(l, row, 5);
      wrap_fill(l, row, Half + 5, 1, 1, "fill 2^63 + 5 after a record at 5");
      wrap_live(l, row, Half + 6);
      wrap_fill(l, row, 5, 1, 1, "fill 5 after a record at 2^63 + 6");
      wrap_live(l, row, 5);
      wrap_fill(l, row, Half + 6, 1, 0, "fill 2^63 + 6 after a record at 5");
    end
    wrap_end();
  endtask

  task automatic run_test(string name);
    case (name)
      "smoke": test_smoke();
      "full_rate": test_full_rate();
      "same_index": test_same_index();
      "pipeline_distance": test_pipeline_distance();
      "swap": test_swap();
      "reload": test_reload();
      "weights": test_weights();
      "records": test_records();
      "acc_read": test_acc_read();
      "lookup": test_lookup();
      "dr8": test_dr8();
      "errors": test_errors();
      "reset": test_reset();
      "random": test_random();
      "epoch_wrap": test_epoch_wrap();
      "weight_bound": test_weight_bound();
      "fresh_reset": test_fresh_reset();
      "fills": test_fills();
      "fill_random": test_fill_random();
      "fill_wrap": test_fill_wrap();
      "fill_wrap_forward": test_fill_wrap_forward();
      "fill_half": test_fill_half();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
