  string TestNames[$] = '{
      "reset_values",
      "reg_access",
      "single_order",
      "field_align",
      "checksum_layouts",
      "session_align",
      "field_edges",
      "checksum_corners",
      "pad_lengths",
      "pad_limits",
      "bad_verdict_timing",
      "missing_verdict",
      "id_reuse",
      "dr1_capture",
      "dr2_trigger_frames",
      "dr3_late_verdict",
      "back_to_back",
      "kill_queued",
      "kill_then_start",
      "reset_mid_frame",
      "session_counters",
      "length_in_flight",
      "random_traffic",
      "host_lengths",
      "host_patch_layouts",
      "host_field_edges",
      "host_back_to_back",
      "host_order_wait",
      "host_request_sweep",
      "host_kill",
      "host_reset",
      "host_buffer_write",
      "host_poison_between",
      "host_random",
      "reset_idle",
      "fo6_offsets",
      "fo_fcs_boundary",
      "fo_queue_purge",
      "fo_host_down"
  };

  int capture_count = 0;
  int host_gap_lengths[4] = '{60, 63, 64, 67};
  logic [31:0] host_lengths_written[6] = '{10, 300, 59, 32'h0000_0105, 32'hFFFF_FE40, 257};
  int reuse_points[$] = '{-6, -1, 0, 1, 4};

  // a new capture segment, so sequence numbers restart only where the test says
  function automatic void capture(string label);
    capture_count++;
    $fdisplay(dump_file, "S %s_%0d_%s", test_name, capture_count, label);
  endfunction

  // helpers

  task automatic read_all_registers();
    logic [31:0] value;
    for (int word = 0; word < 14'h300; word += 4) reg_read(word, value);
  endtask

  // order with a pending trigger on each port of the mask, verdict offsets relative to the
  // decision cycle d + K, a negative offset meaning no verdict
  task automatic trigger_order(int port_mask, int verdict_after[NumPorts], bit good[NumPorts],
                               output order_t ord);
    int o = cyc + 3;
    int d = o + 1;
    int beat_of_end = m_template_len / 8;
    logic [3:0] id;
    ord = random_order();
    for (int p = 0; p < NumPorts; p++) begin
      if (!port_mask[p]) continue;
      id = open_frame(p, cyc + 1);
      set_trigger(ord, p, id);
      if (verdict_after[p] > -1000) frame_done(p, id, good[p], d + beat_of_end + verdict_after[p]);
    end
    send_order(ord, o);
  endtask

  // one trigger frame, verdict in cycle d + K + verdict_after, outcome checked on the report
  task automatic one_trigger(int port, int verdict_after, bit good);
    int after[NumPorts] = '{-1000, -1000, -1000};
    bit verdicts[NumPorts] = '{1, 1, 1};
    int length = m_template_len;
    int pad_max = (m_max_frame_len >= length + 4) ? (m_max_frame_len - length - 4) / 8 : 0;
    int pad;
    bit missing;
    order_t ord;
    after[port] = verdict_after;
    verdicts[port] = good;
    trigger_order(1 << port, after, verdicts, ord);
    wait_quiet();
    missing = verdict_after == -1000 || verdict_after >= pad_max;
    pad = missing ? pad_max : verdict_after + 1 < 0 ? 0 : verdict_after + 1;
    expect_outcome(ord, pad, missing || !good);
  endtask

  task automatic reset_values();
    logic [31:0] value;
    bit err;
    capture("reset");
    read_all_registers();
    reg_access(0, 14'h1FFC, 0, 0, value, err);
    reg_access(0, 14'h3FFC, 0, 0, value, err);
    wait_cycles(20);
  endtask

  task automatic reg_access_test();
    logic [31:0] value;
    bit err;
    logic [13:0] rw[$] = '{RegTemplateLen, RegMaxFrameLen, RegTcpPayloadLen, RegIpId, RegSendPtr,
                           RegRecvPtr, RegIpCsumBase, RegTcpCsumBase};
    for (int field = 0; field < NumFields; field++) rw.push_back(RegField0 + 4 * field);
    for (int c = 0; c < MaxContracts; c++) rw.push_back(RegInstrument0 + 4 * c);
    for (int i = 0; i < 32; i++) rw.push_back(RegTemplate0 + 4 * i);
    rw = {rw, RegHostCtrl, RegHostLen, RegHostPayloadLen, RegHostIpCsumBase, RegHostTcpCsumBase};
    for (int field = 0; field < HostFields; field++) rw.push_back(RegHostField0 + 4 * field);
    for (int i = 0; i < 64; i += 7) rw.push_back(RegHostBuf0 + 4 * i);

    // every writable register with random data and strobes, then read back
    for (int round = 0; round < 3; round++) begin
      foreach (rw[i]) begin
        reg_write(rw[i], rng.next32(), round == 0 ? 4'hF : 4'(rng.range(0, 15)));
        reg_read(rw[i], value);
      end
    end

    // template length limits
    reg_write(RegTemplateLen, 10);
    reg_read(RegTemplateLen, value);
    reg_write(RegTemplateLen, 200);
    reg_read(RegTemplateLen, value);
    reg_write(RegTemplateLen, 59);
    reg_read(RegTemplateLen, value);
    reg_write(RegTemplateLen, 129);
    reg_read(RegTemplateLen, value);
    reg_write(RegTemplateLen, 32'hFFFF_FF61);
    reg_read(RegTemplateLen, value);
    reg_write(RegTemplateLen, 32'h0000_0005, 4'b1110);
    reg_read(RegTemplateLen, value);
    reg_write(RegTemplateLen, 32'h0000_0080);
    reg_read(RegTemplateLen, value);

    // host frame length limits
    foreach (host_lengths_written[i]) begin
      reg_write(RegHostLen, host_lengths_written[i], i == 3 ? 4'b1110 : 4'hF);
      reg_read(RegHostLen, value);
    end

    // read-only registers ignore writes
    reg_write(RegStatus, 32'hFFFF_FFFF);
    reg_write(RegOrdersSent, 32'h1234_5678);
    reg_write(RegOrdersPoisoned, 32'h1234_5678);
    reg_write(RegOrdersPurged, 32'h1234_5678);
    reg_write(RegPadBeats, 32'h1234_5678);
    reg_write(RegVerdictMissing, 32'h1234_5678);
    reg_write(RegHostStatus, 32'hFFFF_FFFF);
    reg_write(RegHostSent, 32'h1234_5678);
    reg_write(RegRecvPtr, 32'h1234_5678);
    reg_write(RegHostSend, 32'hFFFF_FFFE);
    read_all_registers();

    // address bits 1:0 are ignored
    reg_write(RegRecvPtr | 14'h3, 32'hCAFE_F00D);
    reg_access(0, RegRecvPtr | 14'h1, 0, 0, value, err);
    reg_access(0, RegIpId | 14'h2, 0, 0, value, err);

    // unmapped offsets answer with err, reads and writes alike
    for (int word = 14'h0B4; word < 14'h0C0; word += 4) reg_access(0, word, 0, 0, value, err);
    for (int word = 14'h068; word < 14'h080; word += 4) reg_access(1, word, '1, 4'hF, value, err);
    for (int word = 14'h0D8; word < 14'h100; word += 4) reg_access(0, word, 0, 0, value, err);
    reg_access(0, 14'h180, 0, 0, value, err);
    reg_access(1, 14'h1FC, 32'h1, 4'hF, value, err);
    reg_access(1, 14'h300, 32'h1, 4'hF, value, err);
    reg_access(0, 14'h3FFC, 0, 0, value, err);
    read_all_registers();
  endtask

  task automatic single_order();
    order_t ord;
    standard_layout();
    load_instruments();
    capture("plain");
    ord = random_order();
    send_order(ord, cyc + 2);
    wait_quiet();
    ord = random_order();
    ord.req.side = SideSell;
    send_order(ord, cyc + 2);
    wait_quiet();
    read_all_registers();
  endtask

  task automatic field_align();
    order_t ord;
    load_instruments();
    for (int vlans = 0; vlans <= 2; vlans++) begin
      for (int align = 0; align < 8; align++) begin
        Layout layout = new();
        if (!layout.build(rng, vlans, 0, 0, align, 0)) begin
          fail($sformatf("testbench: layout %0d %0d does not fit", vlans, align));
          continue;
        end
        load_layout(layout);
        capture($sformatf("v%0d_a%0d", vlans, align));
        for (int i = 0; i < 3; i++) begin
          ord = random_order();
          send_order(ord, cyc + 2);
          wait_quiet();
        end
      end
    end
  endtask

  task automatic checksum_layouts();
    order_t ord;
    load_instruments();
    for (int round = 0; round < 24; round++) begin
      Layout layout = new();
      int vlans = rng.range(0, 2);
      int ip_options = rng.range(0, 6);
      int tcp_options = rng.range(0, 4);
      if (!layout.build(rng, vlans, ip_options, tcp_options, -1, rng.range(0, 5))) continue;
      load_layout(layout);
      reg_write(RegSendPtr, rng.next32());
      rcv_ptr = rng.next32();
      reg_write(RegIpId, rng.next32());
      capture($sformatf("layout%0d", round));
      for (int i = 0; i < 4; i++) begin
        ord = random_order();
        // extreme values push the sums through the end-around carry
        if (i == 1) begin
          ord.req.price = '1;
          ord.req.qty = '1;
          ord.order_id = '1;
        end
        if (i == 2) begin
          ord.req.price = 0;
          ord.req.qty = 0;
          ord.order_id = {58'd0, ord.entry};
        end
        send_order(ord, cyc + 2 + rng.range(0, 3));
      end
      wait_quiet();
    end
  endtask

  // random template with fields anywhere, checked against the sum rule only
  task automatic raw_layout(int align_session, bit overlap);
    Layout layout = new();
    layout.length = rng.range(60, 128);
    foreach (layout.bytes[i]) layout.bytes[i] = rng.range(0, 255);
    for (int field = 0; field < NumFields; field++) begin
      layout.enable[field] = overlap ? rng.chance(80) : 1;
      if (field == FieldIpCsum) layout.offset[field] = rng.range(16, 126);
      else if (field == FieldTcpCsum) layout.offset[field] = rng.range(32, 126);
      else layout.offset[field] = rng.range(0, 127);
    end
    if (align_session >= 0) begin
      int position = 64 + align_session;
      layout.length = 128;
      for (int field = FieldIpId; field <= FieldTcpAck; field++) begin
        layout.offset[field] = position;
        position += 16;
      end
      for (int field = 0; field <= FieldQty; field++) layout.offset[field] = 8 * field + align_session;
      layout.offset[FieldIpCsum] = 16 + align_session;
      layout.offset[FieldTcpCsum] = 56 + align_session;
      foreach (layout.enable[field]) layout.enable[field] = 1;
    end
    layout.ip_base = rng.next32();
    layout.tcp_base = rng.next32();
    layout.tcp_payload = rng.range(0, 100);
    layout.consistent = 0;
    load_layout(layout);
  endtask

  task automatic session_align();
    order_t ord;
    load_instruments();
    for (int align = 0; align < 8; align++) begin
      raw_layout(align, 0);
      reg_write(RegSendPtr, rng.next32());
      rcv_ptr = rng.next32();
      reg_write(RegIpId, rng.next32());
      for (int i = 0; i < 3; i++) begin
        ord = random_order();
        send_order(ord, cyc + 2);
      end
      wait_quiet();
    end
  endtask

  task automatic field_edges();
    order_t ord;
    load_instruments();
    for (int round = 0; round < 30; round++) begin
      raw_layout(-1, 1);
      // fields that run past the template end
      if (round % 3 == 0) begin
        reg_write(RegField0 + 4 * rng.range(0, 7), {23'd0, 1'b1, 1'b0, 7'(m_template_len - 1)});
        reg_write(RegField0 + 4 * rng.range(0, 7), {23'd0, 1'b1, 1'b0, 7'd127});
      end
      for (int i = 0; i < 2; i++) begin
        ord = random_order();
        send_order(ord, cyc + 2);
      end
      wait_quiet();
    end
  endtask

  // bases chosen so that the folded sum S is exactly 0xFFFF, 0x10000 or zero
  task automatic checksum_corners();
    order_t ord;
    OrderRec probe;
    longint unsigned ip_fields;
    longint unsigned tcp_fields;
    int targets[4] = '{32'hFFFF, 32'h10000, 32'hFFFE, 32'h1};
    load_instruments();
    raw_layout(3, 0);
    for (int round = 0; round < 8; round++) begin
      ord = random_order();
      if (round >= 4) begin
        ord.req.price = 0;
        ord.req.qty = 0;
        ord.order_id = 0;
        ord.req.side = SideBuy;
        reg_write(RegInstrument0 + 4 * ord.req.contract, 0);
        reg_write(RegIpId, 0);
        reg_write(RegSendPtr, 0);
        rcv_ptr = 0;
      end
      probe = new();
      probe.ord = ord;
      probe.ip_id = m_ip_id;
      probe.seq = m_send_ptr;
      probe.ack = rcv_ptr;
      ip_fields = fold16(field_sum(FieldIpId, probe));
      tcp_fields = 0;
      for (int field = 0; field <= FieldTcpAck; field++)
        if (field != FieldIpId) tcp_fields += field_sum(field, probe);
      tcp_fields = fold16(tcp_fields);
      if (round < 4) begin
        reg_write(RegIpCsumBase, 16'((targets[round] - ip_fields) & 32'hFFFF));
        reg_write(RegTcpCsumBase, 16'((targets[round] - tcp_fields) & 32'hFFFF));
      end else begin
        reg_write(RegIpCsumBase, round % 2 ? 16'hFFFF : 16'h0000);
        reg_write(RegTcpCsumBase, round % 2 ? 16'h0000 : 16'hFFFF);
      end
      send_order(ord, cyc + 2);
      wait_quiet();
    end
  endtask

  task automatic pad_lengths();
    int pad_max;
    standard_layout();
    load_instruments();
    capture("short_max");

    // maximum pad of six beats, verdict one cycle either side of each decision
    pad_max = 6;
    reg_write(RegMaxFrameLen, m_template_len + 4 + 8 * pad_max + rng.range(0, 7));
    for (int j = 0; j <= pad_max + 1; j++) one_trigger(2, j - 1, 1);
    for (int j = 0; j <= pad_max + 1; j++) one_trigger(rng.range(0, 2), j - 1, 1);

    // default maximum frame length
    reg_write(RegMaxFrameLen, 1518);
    pad_max = (1518 - m_template_len - 4) / 8;
    one_trigger(0, -5, 1);
    one_trigger(1, 40, 1);
    one_trigger(2, 99, 1);
    one_trigger(0, pad_max - 2, 1);
    one_trigger(1, pad_max - 1, 1);
    one_trigger(2, pad_max, 1);
    one_trigger(2, -1000, 1);
  endtask

  task automatic pad_limits();
    standard_layout();
    capture("limits");

    // no room for a pad beat, and the largest frame register
    reg_write(RegMaxFrameLen, m_template_len + 4 + 7);
    one_trigger(0, 0, 1);
    one_trigger(0, 3, 1);
    reg_write(RegMaxFrameLen, m_template_len + 4 - 1);
    one_trigger(1, 2, 1);
    one_trigger(1, -1, 1);
    reg_write(RegMaxFrameLen, 10);
    one_trigger(2, 1, 1);
    reg_write(RegMaxFrameLen, m_template_len + 4 + 8);
    one_trigger(2, 0, 1);
    one_trigger(2, 1, 1);
    reg_write(RegMaxFrameLen, 11'h7FF);
    one_trigger(2, -1000, 1);

    // longest and shortest templates
    reg_write(RegMaxFrameLen, 1518);
    reg_write(RegTemplateLen, 128);
    m_consistent = 0;
    capture("lengths");
    one_trigger(0, 5, 1);
    one_trigger(0, -1000, 1);
    reg_write(RegTemplateLen, 60);
    one_trigger(1, 5, 1);
    one_trigger(1, -1000, 1);
  endtask

  task automatic bad_verdict_timing();
    order_t ord;
    order_t blocker;
    int pad_max = 5;
    logic [3:0] id;
    int o;
    standard_layout();
    reg_write(RegMaxFrameLen, m_template_len + 4 + 8 * pad_max);
    capture("bad");

    // resolved bad in the scoreboard before the order arrives
    id = open_frame(1, cyc + 1);
    frame_done(1, id, 0, cyc + 3);
    ord = random_order();
    set_trigger(ord, 1, id);
    send_order(ord, cyc + 8);
    wait_quiet();

    // bad broadcast in the capture cycle
    o = cyc + 4;
    id = open_frame(2, cyc + 1);
    frame_done(2, id, 0, o);
    ord = random_order();
    set_trigger(ord, 2, id);
    send_order(ord, o);
    wait_quiet();

    // bad while queued behind a padded frame
    o = cyc + 4;
    id = open_frame(0, cyc + 1);
    blocker = random_order();
    set_trigger(blocker, 0, id);
    frame_done(0, id, 1, o + 1 + m_template_len / 8 + 3);
    send_order(blocker, o);
    id = open_frame(1, cyc + 1);
    ord = random_order();
    set_trigger(ord, 1, id);
    send_order(ord, o + 1);
    frame_done(1, id, 0, o + 5);
    wait_quiet();

    // bad in the start cycle, during the template, either side of each decision
    for (int after = -8; after <= pad_max + 1; after++) one_trigger(rng.range(0, 2), after, 0);
    one_trigger(0, -(m_template_len / 8) - 1, 0);
    one_trigger(1, -(m_template_len / 8), 0);
  endtask

  task automatic missing_verdict();
    standard_layout();
    capture("missing");
    one_trigger(0, -1000, 1);
    one_trigger(1, -1000, 1);
    reg_write(RegMaxFrameLen, 1000);
    one_trigger(2, -1000, 1);
    reg_write(RegMaxFrameLen, 64);
    one_trigger(2, -1000, 1);
    read_all_registers();
  endtask

  task automatic id_reuse();
    order_t ord;
    logic [3:0] id;
    int o;
    int d;
    int beat_of_end;
    standard_layout();
    capture("reuse");
    beat_of_end = m_template_len / 8;

    // a start with the pending ID resolves it bad, at several points of the frame
    foreach (reuse_points[i]) begin
      o = cyc + 4;
      d = o + 1;
      id = open_frame(1, cyc + 1);
      ord = random_order();
      set_trigger(ord, 1, id);
      send_order(ord, o);
      frame_start(1, id, d + beat_of_end + reuse_points[i]);
      // the new frame's good verdict comes later and must not change the order
      frame_done(1, id, 1, d + beat_of_end + reuse_points[i] + 3);
      wait_quiet();
    end

    // start and done of one ID in one cycle, the done decides
    for (int good = 0; good <= 1; good++) begin
      o = cyc + 4;
      d = o + 1;
      id = open_frame(2, cyc + 1);
      ord = random_order();
      set_trigger(ord, 2, id);
      send_order(ord, o);
      frame_start(2, id, d + beat_of_end + 2);
      frame_done(2, id, good, d + beat_of_end + 2);
      wait_quiet();
    end

    // reuse in the capture cycle
    o = cyc + 4;
    id = open_frame(0, cyc + 1);
    ord = random_order();
    set_trigger(ord, 0, id);
    frame_start(0, id, o);
    send_order(ord, o);
    wait_quiet();
  endtask

  task automatic dr1_capture();
    order_t ord;
    logic [3:0] id;
    int o;
    standard_layout();
    capture("dr1");

    // short trigger frame whose good verdict went by long before the order
    for (int gap = 1; gap <= 20; gap += 19) begin
      o = cyc + 30;
      id = open_frame(2, cyc + 1);
      frame_done(2, id, 1, o - gap);
      ord = random_order();
      set_trigger(ord, 2, id);
      send_order(ord, o);
      wait_quiet();
      expect_outcome(ord, 0, 0);
    end

    // verdict broadcast in the capture cycle, the scoreboard still pending
    o = cyc + 6;
    id = open_frame(2, cyc + 1);
    frame_done(2, id, 1, o);
    ord = random_order();
    set_trigger(ord, 2, id);
    send_order(ord, o);
    wait_quiet();
    expect_outcome(ord, 0, 0);

    // one cycle after capture
    o = cyc + 6;
    id = open_frame(0, cyc + 1);
    frame_done(0, id, 1, o + 1);
    ord = random_order();
    set_trigger(ord, 0, id);
    send_order(ord, o);
    wait_quiet();
    expect_outcome(ord, 0, 0);

    // three ports, the scoreboard, the capture broadcast and a later one
    o = cyc + 8;
    ord = random_order();
    id = open_frame(0, cyc + 1);
    frame_done(0, id, 1, o - 3);
    set_trigger(ord, 0, id);
    id = open_frame(1, cyc + 1);
    frame_done(1, id, 1, o);
    set_trigger(ord, 1, id);
    id = open_frame(2, cyc + 1);
    frame_done(2, id, 1, o + 4);
    set_trigger(ord, 2, id);
    send_order(ord, o);
    wait_quiet();
    expect_outcome(ord, 0, 0);

    // the same with a bad scoreboard entry
    o = cyc + 8;
    ord = random_order();
    id = open_frame(0, cyc + 1);
    frame_done(0, id, 0, o - 1);
    set_trigger(ord, 0, id);
    id = open_frame(2, cyc + 1);
    frame_done(2, id, 1, o);
    set_trigger(ord, 2, id);
    send_order(ord, o);
    wait_quiet();
    expect_outcome(ord, 0, 1);
  endtask

  task automatic dr2_trigger_frames();
    int after[NumPorts];
    bit good[NumPorts];
    order_t ord;
    logic [3:0] other;
    standard_layout();
    capture("dr2");

    // two trigger frames, one bad
    after = '{2, 6, -1000};
    good = '{1, 0, 1};
    trigger_order(3'b011, after, good, ord);
    wait_quiet();
    expect_outcome(ord, 7, 1);
    after = '{9, -1000, 1};
    good = '{0, 1, 1};
    trigger_order(3'b101, after, good, ord);
    wait_quiet();
    expect_outcome(ord, 10, 1);

    // both good, the later verdict sets the pad
    after = '{1, -1000, 7};
    good = '{1, 1, 1};
    trigger_order(3'b101, after, good, ord);
    wait_quiet();
    expect_outcome(ord, 8, 0);
    after = '{-1000, 4, 3};
    trigger_order(3'b110, after, good, ord);
    wait_quiet();
    expect_outcome(ord, 5, 0);
    after = '{2, 5, 3};
    trigger_order(3'b111, after, good, ord);
    wait_quiet();
    expect_outcome(ord, 6, 0);

    // bad verdicts of other frames on the same ports never touch the order
    after = '{3, -1000, 4};
    good = '{1, 1, 1};
    other = open_frame(0, cyc + 2);
    trigger_order(3'b101, after, good, ord);
    frame_done(0, other, 0, cyc + 6);
    other = open_frame(2, cyc + 2);
    frame_done(2, other, 0, cyc + 8);
    wait_quiet();
    expect_outcome(ord, 5, 0);
  endtask

  task automatic dr3_late_verdict();
    standard_layout();
    capture("dr3");
    // a good verdict after the template's last byte gives pad beats and a good FCS
    one_trigger(2, 1, 1);
    one_trigger(2, 5, 1);
    one_trigger(0, 30, 1);
    one_trigger(1, 90, 1);
  endtask

  task automatic back_to_back();
    order_t ord;
    for (int lane = 0; lane < 8; lane++) begin
      Layout layout = new();
      if (!layout.build(rng, rng.range(0, 1), 0, 0, -1, 0, (lane + 4) % 8))
        fail("testbench: layout does not fit");
      load_layout(layout);
      capture($sformatf("lane%0d", lane));
      for (int burst = 0; burst < 2; burst++) begin
        int o = cyc + 4;
        for (int i = 0; i < 4; i++) begin
          ord = random_order();
          if (burst == 1 && i % 2 == 0) begin
            logic [3:0] id = open_frame(i % 3, cyc + 1);
            set_trigger(ord, i % 3, id);
            frame_done(i % 3, id, 1, o + 20 + 12 * i);
          end
          send_order(ord, o + i);
        end
        wait_quiet();
      end
    end
  endtask

  task automatic kill_queued();
    order_t ord;
    order_t first;
    logic [3:0] id;
    OrderRec rec;
    int o;
    int e;
    standard_layout();
    capture("kill");

    // three orders queued behind a padded frame, then kill
    o = cyc + 4;
    first = random_order();
    id = open_frame(0, cyc + 1);
    set_trigger(first, 0, id);
    frame_done(0, id, 1, o + 1 + m_template_len / 8 + 25);
    send_order(first, o);
    for (int i = 1; i <= 3; i++) begin
      ord = random_order();
      send_order(ord, o + i);
    end
    schedule_kill(o + 15);
    ord = random_order();
    send_order(ord, o + 30);
    wait_quiet();

    // kill in the cycle of an arriving order, and again two cycles later
    o = cyc + 4;
    first = random_order();
    id = open_frame(1, cyc + 1);
    set_trigger(first, 1, id);
    frame_done(1, id, 1, o + 1 + m_template_len / 8 + 20);
    send_order(first, o);
    ord = random_order();
    send_order(ord, o + 3);
    ord = random_order();
    send_order(ord, o + 6);
    schedule_kill(o + 6);
    ord = random_order();
    send_order(ord, o + 7);
    schedule_kill(o + 8);
    ord = random_order();
    send_order(ord, o + 9);
    wait_quiet();

    // kill in the cycle the head would start
    o = cyc + 4;
    ord = random_order();
    send_order(ord, o);
    schedule_kill(o + 1);
    wait_quiet();

    // kill with an empty queue during a frame
    ord = random_order();
    send_order(ord, cyc + 2);
    schedule_kill(cyc + 6);
    wait_quiet();

    // purge that meets the release of a poisoned frame
    for (int shift = -3; shift <= 1; shift++) begin
      o = cyc + 4;
      first = random_order();
      id = open_frame(2, cyc + 1);
      set_trigger(first, 2, id);
      frame_done(2, id, 0, o + 4);
      send_order(first, o);
      for (int i = 1; i <= 3; i++) begin
        ord = random_order();
        send_order(ord, o + i);
      end
      e = o + 3 + (m_template_len + 4) / 8;
      schedule_kill(e - 2 + shift);
      wait_quiet();
    end
    read_all_registers();
  endtask

  // the last marked order leaves in the cycle the port becomes free, with an unmarked one behind
  task automatic kill_then_start();
    order_t ord;
    int o;
    int e;
    int gap;
    standard_layout();
    capture("kill_start");
    gap = ((m_template_len + 4) % 8 <= 3) ? 1 : 2;
    for (int shift = -4; shift <= 1; shift++) begin
      o = cyc + 4;
      ord = random_order();
      send_order(ord, o);
      for (int i = 1; i <= 2; i++) begin
        ord = random_order();
        send_order(ord, o + i);
      end
      e = o + 3 + (m_template_len + 4) / 8;
      schedule_kill(e + gap - 3 + shift);
      ord = random_order();
      send_order(ord, e + gap - 2 + shift);
      wait_quiet();
    end
  endtask

  task automatic reset_mid_frame();
    order_t ord;
    logic [3:0] id;
    logic [31:0] value;
    bit err;
    int o;
    for (int round = 0; round < 4; round++) begin
      standard_layout();
      load_instruments();
      capture("before");
      o = cyc + 4;
      ord = random_order();
      id = open_frame(2, cyc + 1);
      set_trigger(ord, 2, id);
      send_order(ord, o);
      for (int i = 1; i <= 2; i++) begin
        ord = random_order();
        send_order(ord, o + i);
      end
      wait_until(o + 2 + 4 * round + (round == 3 ? 40 : 0));

      // reset, then an access in the first cycle after it
      rst_ni = 0;
      order_fifo.delete();
      foreach (sched_vbus[p]) sched_vbus[p].delete();
      sched_kill.delete();
      foreach (next_frame_id[p]) next_frame_id[p] = 0;
      wait_cycles(2 + round);
      rst_ni = 1;
      capture("after");
      case (round)
        0: reg_access(0, RegTemplateLen, 0, 0, value, err);
        1: reg_access(1, RegSendPtr, 32'h1000_0000, 4'hF, value, err);
        2: reg_access(0, RegStatus, 0, 0, value, err);
        default: reg_access(0, RegOrdersSent, 0, 0, value, err);
      endcase

      // an order at the first cycle the queue has room
      ord = random_order();
      send_order(ord, cyc + 1);
      wait_quiet();
      read_all_registers();
    end
  endtask

  task automatic session_counters();
    order_t ord;
    logic [31:0] value;
    int o;
    int e;
    standard_layout();
    capture("wrap");
    reg_write(RegIpId, 16'hFFFE);
    reg_write(RegSendPtr, 32'hFFFF_FFFF - plain_layout.tcp_payload + 1 - plain_layout.tcp_payload);
    for (int i = 0; i < 4; i++) begin
      ord = random_order();
      send_order(ord, cyc + 2);
      wait_quiet();
    end
    reg_read(RegIpId, value);
    reg_read(RegSendPtr, value);

    // send pointer written in the ack cycle e - 1 of a good frame, the write wins
    for (int shift = -2; shift <= 1; shift++) begin
      o = cyc + 4;
      ord = random_order();
      send_order(ord, o);
      e = o + 3 + (m_template_len + 4) / 8;
      capture($sformatf("write%0d", shift));
      wait_until(e - 2 + shift);
      reg_write(RegSendPtr, rng.next32());
      wait_quiet();
      reg_read(RegSendPtr, value);
    end

    // receive pointer and identification written while an order waits
    capture("pointers");
    o = cyc + 4;
    ord = random_order();
    id_trigger_blocker(o);
    ord = random_order();
    send_order(ord, o + 1);
    wait_until(o + 5);
    rcv_ptr = rng.next32();
    reg_write(RegIpId, rng.next32());
    wait_quiet();
    read_all_registers();
  endtask

  // length and maximum frame length written while a frame is sent, which must keep its own
  task automatic length_in_flight();
    int after[NumPorts] = '{-1000, -1000, 12};
    bit good[NumPorts] = '{1, 1, 1};
    order_t ord;
    standard_layout();
    for (int round = 0; round < 4; round++) begin
      capture($sformatf("round%0d", round));
      trigger_order(3'b100, after, good, ord);
      wait_cycles(6 + 3 * round);
      reg_write(RegMaxFrameLen, round % 2 ? 11'd64 : 11'h7FF);
      reg_write(RegTemplateLen, rng.range(60, 128));
      wait_quiet();
      expect_outcome(ord, 13, 0);
      reg_write(RegTemplateLen, plain_layout.length);
      reg_write(RegMaxFrameLen, 1518);
    end
  endtask

  task automatic id_trigger_blocker(int o);
    order_t blocker = random_order();
    logic [3:0] id = open_frame(0, cyc + 1);
    set_trigger(blocker, 0, id);
    frame_done(0, id, 1, o + 1 + m_template_len / 8 + 15);
    send_order(blocker, o);
  endtask

  task automatic random_traffic();
    int length = 6000;
    int end_cycle;
    logic [31:0] value;
    standard_layout(rng.range(0, 2));
    load_instruments();
    reg_write(RegMaxFrameLen, rng.chance(50) ? 1518 : m_template_len + 4 + 8 * rng.range(0, 30));
    capture("random");
    end_cycle = cyc + length;
    while (cyc < end_cycle) begin
      // an order now and then, bursts included
      if (order_fifo.size() < 2 && rng.chance(8)) begin
        order_t ord = random_order();
        int o = cyc + 3;
        for (int p = 0; p < NumPorts; p++) begin
          if (rng.chance(40)) begin
            logic [3:0] id = open_frame(p, cyc + 1);
            int verdict = o + rng.range(-1, 40);
            set_trigger(ord, p, id);
            if (rng.chance(95)) begin
              while (sched_vbus[p].exists(verdict) && sched_vbus[p][verdict].done) verdict++;
              frame_done(p, id, rng.chance(80), verdict);
            end
          end
        end
        send_order(ord, o);
      end
      if (rng.chance(1)) schedule_kill(cyc + 1 + rng.range(0, 5));
      if (rng.chance(3)) begin
        logic [13:0] pick[6] = '{RegStatus, RegOrdersSent, RegOrdersPoisoned, RegOrdersPurged,
                                 RegPadBeats, RegSendPtr};
        reg_read(pick[rng.range(0, 5)], value);
      end else if (rng.chance(1)) begin
        rcv_ptr = rng.next32();
        next_cycle();
      end else begin
        next_cycle();
      end
    end
    wait_quiet();
    read_all_registers();
  endtask

  // host frames

  HostLayout host_layout;

  // buffer words 0 to the frame end, from a layout or random bytes
  task automatic load_host_bytes(byte unsigned bytes[256], int length);
    for (int i = 0; i < (length + 3) / 4; i++)
      reg_write(RegHostBuf0 + 4 * i, {bytes[4*i+3], bytes[4*i+2], bytes[4*i+1], bytes[4*i]});
    reg_write(RegHostLen, length);
  endtask

  task automatic load_host_random(int length, bit invert = 0);
    byte unsigned bytes[256];
    foreach (bytes[i]) bytes[i] = rng.range(0, 255);
    load_host_bytes(bytes, length);
    reg_write(RegHostCtrl, {30'd0, invert, 1'b0});
    reg_write(RegHostPayloadLen, rng.range(1, 200));
    m_host_consistent = 2;
  endtask

  // a real segment of the session, patched unless told otherwise
  task automatic load_host_layout(int length, bit patch = 1, bit invert = 0, int vlans = -1);
    host_layout = new();
    if (vlans < 0) vlans = rng.range(0, 2);
    if (!host_layout.build(rng, length, vlans, rng.range(0, 2), rng.range(0, 2),
                           rng.chance(30) ? rng.range(1, 3) : 0) &&
        !host_layout.build(rng, length, 0, 0, 0, 0))
      fail("testbench: host layout does not fit");
    load_host_bytes(host_layout.bytes, host_layout.length);
    reg_write(RegHostCtrl, {30'd0, invert, patch});
    reg_write(RegHostPayloadLen, host_layout.tcp_payload);
    reg_write(RegHostIpCsumBase, host_layout.ip_base);
    reg_write(RegHostTcpCsumBase, host_layout.tcp_base);
    for (int field = 0; field < HostFields; field++)
      reg_write(RegHostField0 + 4 * field, {23'd0, host_layout.enable[field],
                                            host_layout.offset[field]});
    m_host_consistent = patch ? 1 : 2;
  endtask

  // send command, returns with the frame pending from this cycle
  task automatic host_send();
    reg_write(RegHostSend, 1);
  endtask

  task automatic wait_host_idle();
    int limit = cyc + 5000;
    while (m_host_busy && cyc < limit) next_cycle();
    if (m_host_busy) fail("host frame never ended");
  endtask

  task automatic host_lengths();
    int lengths[$] = '{60, 61, 62, 63, 64, 65, 66, 67, 128, 200, 252, 253, 255, 256};
    capture("host_raw");
    foreach (lengths[i]) begin
      logic [31:0] value;
      load_host_random(lengths[i], i % 5 == 4);
      host_send();
      wait_quiet();
      reg_read(RegSendPtr, value);
      reg_read(RegIpId, value);
    end
    capture("host_shortest");
    load_host_layout(60, 1, 0, 0);
    host_send();
    wait_quiet();
    host_send();
    wait_quiet();
    capture("host_unpatched");
    load_host_layout(rng.range(60, 256), 0);
    host_send();
    wait_quiet();
    capture("host_longest");
    load_host_layout(256);
    host_send();
    wait_quiet();
    host_send();
    wait_quiet();
    read_all_registers();
  endtask

  task automatic host_patch_layouts();
    for (int round = 0; round < 12; round++) begin
      load_host_layout(rng.range(60, 256), 1, round % 6 == 5);
      reg_write(RegSendPtr, rng.next32());
      reg_write(RegIpId, rng.next32());
      rcv_ptr = rng.next32();
      capture($sformatf("host_layout%0d", round));
      for (int i = 0; i < 3; i++) begin
        host_send();
        wait_quiet();
        if (i == 1) rcv_ptr = rng.next32();
      end
    end
  endtask

  // fields anywhere, overlapping, in bytes 0 to 7 and past the frame end, checked by the sum rule
  task automatic host_field_edges();
    capture("host_edges");
    for (int round = 0; round < 16; round++) begin
      int length = rng.range(60, 256);
      load_host_random(length);
      reg_write(RegHostCtrl, 1);
      reg_write(RegHostIpCsumBase, rng.next32());
      reg_write(RegHostTcpCsumBase, rng.next32());
      reg_write(RegHostPayloadLen, rng.range(0, 200));
      for (int field = 0; field < HostFields; field++) begin
        int offset = rng.range(0, 255);
        if (field == HostFieldIpCsum) offset = rng.range(16, 255);
        if (field == HostFieldTcpCsum) offset = rng.range(32, 255);
        if (round % 4 == 0 && field < HostFieldIpCsum) offset = rng.range(0, 9);
        if (round % 4 == 1) offset = length - rng.range(0, 3);
        reg_write(RegHostField0 + 4 * field, {23'd0, 1'(rng.chance(85)), 8'(offset)});
      end
      m_host_consistent = 0;
      reg_write(RegSendPtr, rng.next32());
      rcv_ptr = rng.next32();
      host_send();
      wait_quiet();
    end
  endtask

  // the same buffer sent again as soon as busy falls, and host frames behind orders
  task automatic host_back_to_back();
    order_t ord;
    standard_layout();
    foreach (host_gap_lengths[i]) begin
      load_host_layout(host_gap_lengths[i]);
      capture($sformatf("host_b2b%0d", i));
      host_send();
      for (int k = 0; k < 3; k++) begin
        wait_host_idle();
        host_send();
      end
      wait_quiet();

      // host frame pending behind a burst of orders, then orders behind the host frame
      for (int j = 0; j < 3; j++) begin
        ord = random_order();
        send_order(ord, cyc + 3 + j);
      end
      host_send();
      for (int j = 0; j < 2; j++) begin
        ord = random_order();
        send_order(ord, cyc + 40 + 10 * j);
      end
      wait_quiet();
    end
  endtask

  // an order at every cycle from the host frame's start cycle to past its gap, the wait counted
  // from its request two cycles ahead
  task automatic host_wait_sweep(int length, int extra);
    order_t ord;
    OrderRec rec;
    OrderRec host;
    int o;
    int q;
    int wait_cycles_seen;
    int expected;
    for (int k = 0; k <= (length + 4) / 8 + extra; k++) begin
      o = cyc + 2 + k;
      ord = random_order();
      send_order(ord, o);
      host_send();
      wait_quiet();
      rec = find_order(ord.order_id);
      host = hosts[hosts.size()-1];
      if (rec == null || rec.s < 0) begin
        fail("order of the wait sweep not sent");
        continue;
      end
      q = rec.o - RequestAhead;
      wait_cycles_seen = rec.s - (rec.o + 2);
      expected = (host.d < q) ? host.e + host.g - q - 3 : 0;
      if (expected < 0) expected = 0;
      if (wait_cycles_seen != expected)
        fail($sformatf("order at host offset %0d waited %0d cycles, expected %0d", k,
                       wait_cycles_seen, expected));
      if (wait_cycles_seen > HostWaitBound)
        fail($sformatf("order waited %0d cycles, beyond the bound of %0d", wait_cycles_seen,
                       HostWaitBound));
      if (q <= host.d && rec.d > host.d)
        fail($sformatf("host frame started in cycle %0d ahead of an order requested in %0d",
                       host.d, q));
      if (wait_cycles_seen > host_wait_max) host_wait_max = wait_cycles_seen;
      if (wait_cycles_seen == HostWaitBound) covers[CoverHostWaitBound]++;
    end
  endtask

  task automatic host_order_wait();
    standard_layout();
    load_instruments();
    capture("host_wait256");
    load_host_layout(256);
    host_wait_sweep(256, 4);
    foreach (host_gap_lengths[i]) begin
      capture($sformatf("host_wait%0d", host_gap_lengths[i]));
      load_host_layout(host_gap_lengths[i]);
      host_wait_sweep(host_gap_lengths[i], 3);
    end
    $display("host frame wait: longest %0d cycles, bound %0d", host_wait_max, HostWaitBound);
  endtask

  function automatic string offset(int value);
    return value < 0 ? $sformatf(" - %0d", -value) : $sformatf(" + %0d", value);
  endfunction

  // HOST_SEND acknowledged in cycle a against an order request in cycle a + k, passed by the risk
  // gate or refused. A request in cycle d or d - 1 holds the host frame back from cycle d.
  task automatic host_request_sweep();
    int lengths[2] = '{256, 64};
    standard_layout();
    load_instruments();
    foreach (lengths[i]) begin
      load_host_layout(lengths[i]);
      capture($sformatf("host_request%0d", lengths[i]));
      for (int refused = 0; refused < 2; refused++) begin
        for (int k = -3; k <= 4; k++) begin
          order_t ord;
          OrderRec rec;
          OrderRec host;
          int c;
          int a;
          int q;
          int expected;
          wait_quiet();
          c = cyc + 5;
          a = c + 1;
          q = a + k;
          if (refused) begin
            schedule_request(q);
          end else begin
            ord = random_order();
            send_order(ord, q + RequestAhead);
          end
          wait_until(c);
          host_send();
          wait_quiet();
          host = hosts[hosts.size()-1];
          if (m_host_send_ack != a) begin
            fail($sformatf("testbench: send acknowledged in cycle %0d, planned %0d",
                           m_host_send_ack, a));
            continue;
          end
          if (refused) begin
            expected = (k == 0 || k == 1) ? q + RequestAhead : a + 1;
            if (host.d != expected)
              fail($sformatf("refused request at a%s: host frame started in a%s, expected a%s",
                             offset(k), offset(host.d - a), offset(expected - a)));
            continue;
          end
          rec = find_order(ord.order_id);
          if (rec == null || rec.s < 0 || rec.o != q + RequestAhead) begin
            fail($sformatf("testbench: order of request a%s not on order_i two cycles later",
                           offset(k)));
            continue;
          end
          if (k <= 1) begin
            if (rec.s != rec.o + 2)
              fail($sformatf("order requested at a%s waited %0d cycles for a later host frame",
                             offset(k), rec.s - rec.o - 2));
            if (host.d != rec.e + rec.g)
              fail($sformatf("host frame behind the order of a%s started in e%s, expected e%s",
                             offset(k), offset(host.d - rec.e), offset(rec.g)));
          end else begin
            expected = host.e + host.g - q - 3;
            if (expected < 0) expected = 0;
            if (host.d != a + 1)
              fail($sformatf("host frame started in a%s with a request at a%s", offset(host.d - a),
                             offset(k)));
            if (rec.s - (rec.o + 2) != expected)
              fail($sformatf("order requested at a%s waited %0d cycles, expected %0d", offset(k),
                             rec.s - rec.o - 2, expected));
          end
        end
      end
    end
  endtask

  task automatic host_kill();
    order_t ord;
    order_t first;
    logic [3:0] id;
    int o;
    standard_layout();
    load_host_layout(rng.range(60, 256));
    capture("host_kill");

    // host frame pending behind orders that a kill purges
    o = cyc + 4;
    first = random_order();
    id = open_frame(0, cyc + 1);
    set_trigger(first, 0, id);
    frame_done(0, id, 1, o + 1 + m_template_len / 8 + 20);
    send_order(first, o);
    for (int i = 1; i <= 3; i++) begin
      ord = random_order();
      send_order(ord, o + i);
    end
    host_send();
    schedule_kill(cyc + 4);
    wait_quiet();

    // kill during a host frame, with orders queued behind it
    for (int shift = 0; shift < 3; shift++) begin
      host_send();
      for (int i = 0; i < 3; i++) begin
        ord = random_order();
        send_order(ord, cyc + 2 + i);
      end
      schedule_kill(cyc + 5 + 4 * shift);
        wait_quiet();
    end

    // kill with only the host frame pending, in its start cycle
    schedule_kill(cyc + 2);
    host_send();
    wait_quiet();
    read_all_registers();
  endtask

  task automatic host_reset();
    logic [31:0] value;
    bit err;
    order_t ord;
    for (int round = 0; round < 5; round++) begin
      standard_layout();
      load_host_layout(256);
      reg_write(RegSendPtr, rng.next32());
      capture("host_before");
      ord = random_order();
      if (round == 0) send_order(ord, cyc + 3);
      host_send();
      wait_cycles(round == 0 ? 1 : 4 * round + 3);

      rst_ni = 0;
      order_fifo.delete();
      foreach (sched_vbus[p]) sched_vbus[p].delete();
      sched_kill.delete();
      foreach (next_frame_id[p]) next_frame_id[p] = 0;
      wait_cycles(2);
      rst_ni = 1;
      capture("host_after");
      case (round)
        0: reg_access(0, RegHostStatus, 0, 0, value, err);
        1: reg_access(1, RegHostBuf0, 32'h1234_5678, 4'hF, value, err);
        2: reg_access(1, RegHostSend, 1, 4'hF, value, err);
        3: reg_access(0, RegHostBuf0 + 4 * 63, 0, 0, value, err);
        default: reg_access(0, RegHostSent, 0, 0, value, err);
      endcase
      wait_quiet();
      read_all_registers();
      load_host_layout(rng.range(60, 256));
      host_send();
      wait_quiet();
    end
  endtask

  // every host frame register refuses writes from the send command to cycle e - 1
  task automatic host_buffer_write();
    logic [31:0] value;
    OrderRec host;
    order_t ord;
    logic [13:0] targets[$] = '{RegHostBuf0, RegHostBuf0 + 4 * 30, RegHostLen, RegHostCtrl,
                                RegHostSend, RegHostPayloadLen, RegHostIpCsumBase,
                                RegHostTcpCsumBase, RegHostField0, RegHostField0 + 16};
    standard_layout();
    load_host_layout(200);
    capture("host_write");

    // refused while pending behind orders and while sent, reads served
    for (int i = 0; i < 3; i++) begin
      ord = random_order();
      send_order(ord, cyc + 2 + i);
    end
    host_send();
    foreach (targets[i]) begin
      reg_write(targets[i], rng.next32());
      reg_read(targets[i], value);
      reg_read(RegHostStatus, value);
    end
    wait_quiet();

    // a write in cycle e - 1 is refused and one in cycle e is taken
    for (int shift = -1; shift <= 0; shift++) begin
      int sent_before = hosts.size();
      host_send();
      while (hosts.size() == sent_before || !hosts[hosts.size()-1].decided) next_cycle();
      host = hosts[hosts.size()-1];
      wait_until(host.e + shift);
      reg_write(RegHostBuf0 + 4 * 2, rng.next32());
      reg_read(RegHostBuf0 + 4 * 2, value);
      wait_quiet();
      load_host_layout(200);
    end
    host_send();
    wait_quiet();
  endtask

  // patched host frames around orders, a poisoned one consuming no sequence space
  task automatic host_poison_between();
    order_t ord;
    logic [3:0] id;
    OrderRec first;
    OrderRec second;
    int o;
    standard_layout();
    load_instruments();
    load_host_layout(rng.range(80, 256));
    for (int round = 0; round < 2; round++) begin
      capture($sformatf("host_poison%0d", round));
      host_send();
      wait_quiet();
      first = hosts[hosts.size()-1];

      o = cyc + 4;
      ord = random_order();
      id = open_frame(1, cyc + 1);
      set_trigger(ord, 1, id);
      frame_done(1, id, round == 1, o + 4);
      send_order(ord, o);
      wait_quiet();
      expect_outcome(ord, 0, round == 0);

      host_send();
      wait_quiet();
      second = hosts[hosts.size()-1];
      if (second.seq != first.seq + m_host_payload_len + (round == 1 ? m_tcp_payload_len : 0))
        fail($sformatf("host frame sequence %08x after %08x", second.seq, first.seq));
    end
  endtask

  task automatic host_random();
    int end_cycle;
    logic [31:0] value;
    standard_layout(rng.range(0, 2));
    load_instruments();
    load_host_layout(rng.range(60, 256));
    capture("host_random");
    end_cycle = cyc + 6000;
    while (cyc < end_cycle) begin
      if (order_fifo.size() < 2 && rng.chance(6)) begin
        order_t ord = random_order();
        int o = cyc + 3;
        for (int p = 0; p < NumPorts; p++) begin
          if (rng.chance(30)) begin
            logic [3:0] id = open_frame(p, cyc + 1);
            int verdict = o + rng.range(-1, 30);
            set_trigger(ord, p, id);
            while (sched_vbus[p].exists(verdict) && sched_vbus[p][verdict].done) verdict++;
            frame_done(p, id, rng.chance(85), verdict);
          end
        end
        send_order(ord, o);
      end
      if (rng.chance(2)) schedule_request(cyc + 1 + rng.range(0, 3));
      if (rng.chance(1)) schedule_kill(cyc + 1 + rng.range(0, 5));
      if (rng.chance(2)) rcv_ptr = rng.next32();
      if (!m_host_busy && rng.chance(3)) begin
        if (rng.chance(15)) load_host_layout(rng.range(60, 256), rng.chance(80), rng.chance(10));
        host_send();
      end else if (rng.chance(3)) begin
        logic [13:0] pick[5] = '{RegHostStatus, RegHostSent, RegSendPtr, RegStatus, RegHostBuf0};
        reg_read(pick[rng.range(0, 4)], value);
      end else if (m_host_busy && rng.chance(1)) begin
        reg_write(RegHostBuf0 + 4 * rng.range(0, 63), rng.next32());
      end else begin
        next_cycle();
      end
    end
    wait_quiet();
    read_all_registers();
  endtask

  // reset held for 100 cycles in the middle of a frame, every block a control block
  task automatic reset_idle();
    order_t ord;
    OrderRec rec;
    int held;
    int after;
    standard_layout();
    load_instruments();
    ord = random_order();
    send_order(ord, cyc + 2);
    wait_started(ord, rec);
    wait_until(rec.s + 3);
    if (tx_block[1:0] !== SyncData) fail("testbench: reset not in the data blocks of a frame");
    held = 0;
    after = 0;
    fork
      do_reset(100);
      begin
        @(negedge rst_ni);
        while (after < 20) begin
          @(posedge clk);
          if (!rst_ni) held++;
          else after++;
          if (tx_block[1:0] !== SyncControl)
            fail($sformatf("sync header %b %0d cycles into reset", tx_block[1:0], held + after));
        end
      end
    join
    if (held != 100) fail($sformatf("testbench: reset held for %0d cycles", held));
  endtask

  // session failover: outcome of one order by the report the transmitter gave
  task automatic expect_resolved(order_t ord, resolve_e resolve, bit inverted);
    if (!seen_reports.exists(ord.order_id)) begin
      fail($sformatf("order %x gave no report", ord.order_id));
      return;
    end
    if (seen_reports[ord.order_id].resolve != resolve ||
        seen_reports[ord.order_id].fcs_inverted != inverted)
      fail($sformatf("order %x resolved %s inverted %b, expected %s and %b", ord.order_id,
                     seen_reports[ord.order_id].resolve.name(),
                     seen_reports[ord.order_id].fcs_inverted, resolve.name(), inverted));
    if (resolve == ResolvePurged && seen_reports[ord.order_id].tx_stamp != '0)
      fail($sformatf("purged order %x reported a stamp", ord.order_id));
  endtask

  task automatic expect_count(logic [13:0] addr, int expected);
    logic [31:0] value;
    reg_read(addr, value);
    if (value != 32'(expected)) fail($sformatf("counter %03x reads %0d, expected %0d", addr, value,
                                               expected));
  endtask

  // failures from three cycles before to three after the start block's encode cycle d = o + 1
  task automatic fo6_offsets();
    order_t ord;
    int o;
    standard_layout();
    load_instruments();
    capture("fo6");
    for (int offset = -3; offset <= 3; offset++) begin
      o = cyc + 6;
      ord = random_order();
      send_order(ord, o);
      schedule_failure(o + 1 + offset, 20);
      wait_quiet();
      expect_resolved(ord, offset < 0 ? ResolvePurged : ResolvePoisoned, offset >= 0);
    end
    expect_count(RegFailPurged, 3);
    expect_count(RegFailPoisoned, 4);
    expect_count(RegOrdersPurged, 0);
    expect_count(RegOrdersPoisoned, 4);
  endtask

  // failures around the cycle c that encodes the first fcs byte and the frame end e
  task automatic fo_fcs_boundary();
    order_t ord;
    int o;
    int d;
    int e;
    int c;
    int length;
    int poisoned = 0;
    capture("fo_fcs");
    load_instruments();
    for (int vlans = 0; vlans <= 1; vlans++) begin
      standard_layout(vlans);
      length = m_template_len + 4;
      for (int offset = -1; offset <= 2; offset++) begin
        o = cyc + 6;
        d = o + 1;
        e = d + 2 + length / 8;
        c = (length % 8 >= 4) ? e - 1 : e - 2;
        ord = random_order();
        send_order(ord, o);
        // offsets -1 and 0 fall on c - 1 and c, 1 and 2 on c + 1 and e + 1
        schedule_failure(offset <= 0 ? c + offset : (offset == 1 ? c + 1 : e + 1), 12);
        wait_quiet();
        if (offset <= 0) begin
          expect_resolved(ord, ResolvePoisoned, 1);
          poisoned++;
        end else if (offset == 1) begin
          expect_resolved(ord, ResolveOrphaned, 0);
        end else begin
          expect_resolved(ord, ResolveNone, 0);
        end
      end
      if (length % 8 < 4) begin
        // e is a cycle after c + 1 only when the fcs spans two blocks
        o = cyc + 6;
        e = o + 3 + length / 8;
        ord = random_order();
        send_order(ord, o);
        schedule_failure(e, 12);
        wait_quiet();
        expect_resolved(ord, ResolveOrphaned, 0);
      end
    end
    expect_count(RegFailPoisoned, poisoned);
    expect_count(RegFailPurged, 0);
  endtask

  // queued orders behind a padded frame, arrivals while down, and a kill in the failure cycle
  task automatic fo_queue_purge();
    order_t ord;
    order_t first;
    order_t queued[3];
    logic [3:0] id;
    int o;
    int e;
    int c;
    int length;
    standard_layout();
    load_instruments();
    capture("fo_queue");

    o = cyc + 4;
    first = random_order();
    id = open_frame(0, cyc + 1);
    set_trigger(first, 0, id);
    frame_done(0, id, 1, o + 1 + m_template_len / 8 + 12);
    send_order(first, o);
    foreach (queued[i]) begin
      queued[i] = random_order();
      send_order(queued[i], o + 1 + i);
    end
    schedule_failure(o + 8, 30);
    ord = random_order();
    send_order(ord, o + 20);
    wait_quiet();
    expect_resolved(first, ResolvePoisoned, 1);
    foreach (queued[i]) expect_resolved(queued[i], ResolvePurged, 0);
    expect_resolved(ord, ResolvePurged, 0);

    // a kill and a failure in one cycle purge once, as the failure
    o = cyc + 4;
    first = random_order();
    id = open_frame(1, cyc + 1);
    set_trigger(first, 1, id);
    frame_done(1, id, 1, o + 1 + m_template_len / 8 + 12);
    send_order(first, o);
    ord = random_order();
    send_order(ord, o + 2);
    schedule_kill(o + 5);
    schedule_failure(o + 5, 10);
    wait_quiet();
    expect_resolved(ord, ResolvePurged, 0);
    expect_count(RegOrdersPurged, 0);

    // the purge behind an order meets that order's e - 1 and waits a cycle
    length = m_template_len + 4;
    o = cyc + 4;
    e = o + 3 + length / 8;
    c = (length % 8 >= 4) ? e - 1 : e - 2;
    first = random_order();
    send_order(first, o);
    ord = random_order();
    send_order(ord, o + 2);
    schedule_failure(e - 2, 10);
    wait_quiet();
    expect_resolved(first, (e - 2 <= c) ? ResolvePoisoned : ResolveOrphaned, e - 2 <= c);
    expect_resolved(ord, ResolvePurged, 0);
    expect_count(RegFailPurged, 6);
  endtask

  // host frames start and finish in every state of the session
  task automatic fo_host_down();
    logic [31:0] value;
    capture("fo_host");
    load_host_layout(100, 1, 0, 0);
    schedule_failure(cyc + 3, 60);
    wait_cycles(6);
    host_send();
    wait_host_idle();
    wait_quiet();
    load_host_layout(200, 1, 0, 0);
    host_send();
    wait_cycles(8);
    schedule_failure(cyc + 2, 10);
    wait_host_idle();
    wait_quiet();
    reg_read(RegHostSent, value);
    if (value != 2) fail($sformatf("HOST_SENT %0d, expected 2", value));
    expect_count(RegFailPurged, 0);
    expect_count(RegFailPoisoned, 0);
  endtask

  task automatic run_test(int index);
    case (TestNames[index])
      "reset_values": reset_values();
      "reg_access": reg_access_test();
      "single_order": single_order();
      "field_align": field_align();
      "checksum_layouts": checksum_layouts();
      "session_align": session_align();
      "field_edges": field_edges();
      "checksum_corners": checksum_corners();
      "pad_lengths": pad_lengths();
      "pad_limits": pad_limits();
      "bad_verdict_timing": bad_verdict_timing();
      "missing_verdict": missing_verdict();
      "id_reuse": id_reuse();
      "dr1_capture": dr1_capture();
      "dr2_trigger_frames": dr2_trigger_frames();
      "dr3_late_verdict": dr3_late_verdict();
      "back_to_back": back_to_back();
      "kill_queued": kill_queued();
      "kill_then_start": kill_then_start();
      "reset_mid_frame": reset_mid_frame();
      "session_counters": session_counters();
      "length_in_flight": length_in_flight();
      "random_traffic": random_traffic();
      "host_lengths": host_lengths();
      "host_patch_layouts": host_patch_layouts();
      "host_field_edges": host_field_edges();
      "host_back_to_back": host_back_to_back();
      "host_order_wait": host_order_wait();
      "host_request_sweep": host_request_sweep();
      "host_kill": host_kill();
      "host_reset": host_reset();
      "host_buffer_write": host_buffer_write();
      "host_poison_between": host_poison_between();
      "host_random": host_random();
      "reset_idle": reset_idle();
      "fo6_offsets": fo6_offsets();
      "fo_fcs_boundary": fo_fcs_boundary();
      "fo_queue_purge": fo_queue_purge();
      "fo_host_down": fo_host_down();
      default: fail("testbench: unknown test");
    endcase
  endtask
