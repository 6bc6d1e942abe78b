// reset values and read-write fields of every register of the second order port's units
task automatic test_fo_registers();
  int checked = 0;
  start_engine();
  port3_used = 1;
  foreach (reg_table[i]) begin
    reg_entry_t r = reg_table[i];
    for (int inst = 0; inst < 4; inst++) begin
      logic [31:0] value;
      logic [1:0] resp;
      logic [31:0] readable = r.ro | r.rw | r.w1c;
      logic [19:0] addr = {r.region, 2'(inst), r.offset};
      if (!r.added[inst]) continue;
      u_axil.read(addr, value, resp);
      // port 3's parser has no group table
      if (r.unit == "parser" && r.name.len() > 5 && r.name.substr(0, 4) == "GROUP") begin
        if (resp !== 2'b10) fail($sformatf("parser.%s[3] answered %b, expected err", r.name, resp));
        continue;
      end
      if (resp !== 2'b00) begin
        fail($sformatf("%s.%s[%0d] read answered %b", r.unit, r.name, inst, resp));
        continue;
      end
      // port 3 is driven from reset on, so its link registers follow the line
      if (!(r.unit inside {"pcs", "mac", "parser"} || (r.unit == "failover" && r.name == "STATUS"))
          && value !== (build_value(r) & readable))
        fail($sformatf("%s.%s[%0d] resets to %h, expected %h", r.unit, r.name, inst, value, build_value(r) & readable));
      if (r.rw != 0 && !(r.unit == "session" && r.name == "CONTROL")) begin
        logic [31:0] pattern = pattern_for(r, 0);
        u_axil.write(addr, pattern, resp);
        u_axil.read(addr, value, resp);
        if ((value & r.rw) !== (rw_readback(r, pattern) & r.rw))
          fail($sformatf("%s.%s[%0d] reads %h after %h (rw mask %h)", r.unit, r.name, inst, value, pattern, r.rw));
        u_axil.write(addr, build_value(r), resp);
      end
      checked++;
    end
  end
  reg_expect("failover", "STATUS", 32'h0000_0002, 2, 32'h0000_7FFF);
  note($sformatf("%0d registers of the added instances checked", checked));
endtask

// FO-3: failover disabled and session 1 unused, port 2 loses its link with three resting orders, and their
// fills after the relock are applied as in release 1.1
task automatic test_review_fo3();
  logic [63:0] id;
  int mark;
  session_contract = 0;
  review_start();
  stream_ready_draw();
  session_rx_open();
  session_configure();
  fo_load("fo3_fills.txt");
  for (int k = 0; k < 3; k++) begin
    session_fire(0, id, "FO-3 resting buy");
    session_expect_id(id, k, k, "FO-3 resting buy");
  end
  fo_expect_position(0, 3 * Clip, 0, "FO-3 resting");
  mark = fo_event_mark();

  // about 10 us without lock on port 2
  serdes[FutPort].inject_bad_sh(3906);
  repeat (4200) @(posedge clk);
  wait_lock(FutPort);
  expect_halt(0, "FO-3 after the link loss");
  fo_expect_state(SessActive, SessDown, 0, 0, "FO-3 after the link loss");
  fo_expect_cause(0, FailNone, "FO-3");
  fo_expect_events(mark, EvSessionDown, 0, "FO-3");
  if (count_events(EvLinkDown, EvSrcPcs + FutPort) == 0) fail("FO-3: no link-down event of port 2");

  fo_send("fills");
  fo_expect_position(3 * Clip, 0, 0, "FO-3 fills after the relock");
  expect_free('1, "FO-3 every entry done");

  // the books were emptied, so trading resumes once the fault is cleared and the book sent again
  clear_fault(FutPort, 0);
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  session_fire(0, id, "FO-3 buy after the clear");
  fo_expect_counter(1, 0, 0, "FO-3");
  fo_expect_counter(3, 0, 0, "FO-3");
  if (fo_frames_on(OrderPort1) != 0) fail("FO-3: port 3 sent a frame");
  session_finish("FO-3");
endtask

// FO-6: a receive timeout puts the active session down in cycle D at every offset from -3 to +3 of an order's
// start block encode cycle. The sessions take turns, so that both fail and both take over.
task automatic test_review_fo6();
  int active = 0;
  int purged[2] = '{0, 0};
  int poisoned[2] = '{0, 0};
  fo_start("");
  for (int k = -3; k <= 3; k++) begin
    lpt_tb_frame f;
    longint t;
    longint down;
    longint h;
    int other = 1 - active;
    int old_port = active ? OrderPort1 : FutPort;
    int new_port = active ? FutPort : OrderPort1;
    int base_old = fo_frames_on(old_port);
    int base_new = fo_frames_on(new_port);
    int mark = fo_event_mark();
    logic [31:0] pointer;
    string what = $sformatf("FO-6 offset %0d, session %0d", k, active);
    reg_read("session", "RCV_PTR", pointer, active);

    host_timed_trigger(540, f, t);
    // on an idle port the start block is encoded in t + 28 and on the pins in t + 29
    down = t + 28 + k;
    h = cycle + 4;
    if (down - h - 4 < 1) fail($sformatf("%s: trigger too close for the timeout write", what));
    fo_write_at("session", "TIMEOUT", 32'(down - h - 4), active, h);
    wait_serdes_idle(0);
    repeat (250) @(posedge clk);

    if (k == -3) begin
      // passes in D + 2 and leaves on the new active session's port
      if (fo_frames_on(new_port) != base_new + 1 || fo_frames_on(old_port) != base_old)
        fail($sformatf("%s: orders %0d on port %0d and %0d on port %0d, expected one on the new port", what,
                       fo_frames_on(new_port) - base_new, new_port, fo_frames_on(old_port) - base_old, old_port));
      else begin
        if (fo_last_frame(new_port).fcs != FcsGood) fail($sformatf("%s: order FCS not good", what));
        fo_expect_last_report(frame_order_id(fo_last_frame(new_port)), ResolveNone, other, what);
        release_order(frame_order_id(fo_last_frame(new_port)));
      end
    end else if (k < 0) begin
      if (fo_frames_on(new_port) != base_new || fo_frames_on(old_port) != base_old)
        fail($sformatf("%s: an order started, expected it purged", what));
      fo_expect_last_report('1, ResolvePurged, active, what);
      purged[active]++;
    end else begin
      if (fo_frames_on(old_port) != base_old + 1 || fo_frames_on(new_port) != base_new)
        fail($sformatf("%s: expected one order on port %0d", what, old_port));
      else begin
        if (fo_last_frame(old_port).fcs != FcsInverted) fail($sformatf("%s: order FCS not inverted", what));
        fo_expect_last_report(frame_order_id(fo_last_frame(old_port)), ResolvePoisoned, active, what);
      end
      poisoned[active]++;
    end
    fo_expect_state(active ? SessActive : SessDown, active ? SessDown : SessActive, other, 0, what);
    fo_expect_cause(active, FailTimeout, what);
    fo_expect_events(mark, EvSessionDown, 1, what);
    fo_expect_events(mark, EvFailover, 1, what);
    fo_expect_position(0, 0, 0, what);

    send_feed(0, '{cash(CashIdA, 500)});
    wait_serdes_idle(0);
    fo_reopen(active, pointer);
    active = other;
  end
  // D near the frame's end: poisoned while its FCS block is not yet encoded, and a good FCS encoded before D
  // gives a report with resolve 3 in the Terminate cycle; the model gives the exact cycle of each
  begin
    int seen[4] = '{0, 0, 0, 0};
    for (int k = 9; k <= 14; k++) begin
      lpt_tb_frame f;
      longint t;
      longint h;
      int other = 1 - active;
      int old_port = active ? OrderPort1 : FutPort;
      int base_old = fo_frames_on(old_port);
      logic [31:0] pointer;
      string what = $sformatf("FO-6 end offset %0d, session %0d", k, active);
      reg_read("session", "RCV_PTR", pointer, active);
      host_timed_trigger(540, f, t);
      h = cycle + 4;
      fo_write_at("session", "TIMEOUT", 32'((t + 28 + k) - h - 4), active, h);
      wait_serdes_idle(0);
      repeat (250) @(posedge clk);
      if (fo_frames_on(old_port) != base_old + 1) fail($sformatf("%s: expected one order on port %0d", what, old_port));
      else begin
        lpt_tb_axis_record r;
        lpt_tb_tx_frame o = fo_last_frame(old_port);
        if (!fo_last_report(r) || r.beats[1] != frame_order_id(o)) fail($sformatf("%s: no report of the order", what));
        else begin
          int resolve = report_resolve(r);
          seen[resolve]++;
          if ((o.fcs == FcsInverted) != (resolve == ResolvePoisoned) || resolve == ResolvePurged)
            fail($sformatf("%s: FCS %s with resolve %0d", what, o.fcs.name(), resolve));
          if (resolve == ResolvePoisoned) poisoned[active]++;
          else release_order(frame_order_id(o));
        end
      end
      send_feed(0, '{cash(CashIdA, 500)});
      wait_serdes_idle(0);
      fo_reopen(active, pointer);
      active = other;
    end
    if (seen[ResolvePoisoned] == 0 || seen[ResolveOrphaned] == 0)
      fail($sformatf("FO-6 end: %0d poisoned and %0d orphaned reports, expected both", seen[ResolvePoisoned],
                     seen[ResolveOrphaned]));
  end

  // an order in its pad beats, its trigger frame still arriving, is poisoned as well
  begin
    lpt_tb_frame f;
    feed_msg_t msgs[$];
    longint t;
    longint h;
    int old_port = active ? OrderPort1 : FutPort;
    int base_old = fo_frames_on(old_port);
    logic [31:0] pointer;
    reg_read("session", "RCV_PTR", pointer, active);
    msgs.push_back(cash(CashIdA, 540));
    for (int i = 0; i < 30; i++) msgs.push_back(filler(40));
    send_feed(0, msgs);
    f = sent_feed[sent_feed.size() - 1];
    wait_frame_start(f);
    t = f.block_cycle[0] + 1 + f.price_end[0] / 8;
    h = cycle + 4;
    fo_write_at("session", "TIMEOUT", 32'((t + 28 + 20) - h - 4), active, h);
    wait_serdes_idle(0);
    repeat (250) @(posedge clk);
    if (fo_frames_on(old_port) != base_old + 1) fail("FO-6 pad: expected one order on the old port");
    else begin
      lpt_tb_axis_record r;
      if (fo_last_frame(old_port).fcs != FcsInverted) fail("FO-6 pad: order FCS not inverted");
      if (fo_last_report(r) && r.beats[0][31:24] == 0) fail("FO-6 pad: the order sent no pad beats");
      fo_expect_last_report(frame_order_id(fo_last_frame(old_port)), ResolvePoisoned, active, "FO-6 pad");
    end
    poisoned[active]++;
    send_feed(0, '{cash(CashIdA, 500)});
    wait_serdes_idle(0);
    fo_reopen(active, pointer);
    active = 1 - active;
  end

  // an order queued behind a host frame on the active port when its session fails is purged
  begin
    host_frame_t hf = fo_host_frame(active, 7);
    lpt_tb_frame f;
    longint t;
    longint pass;
    int old_port = active ? OrderPort1 : FutPort;
    int base_old = fo_frames_on(old_port);
    logic [31:0] pointer;
    reg_read("session", "RCV_PTR", pointer, active);
    fo_host_load(hf, active);
    host_timed_trigger(540, f, t);
    pass = t + 27;
    fo_write_at("session", "TIMEOUT", 30, active, pass - 24);
    fo_write_at("order_tx", "HOST_SEND", 1, active, pass - 18);
    wait_serdes_idle(0);
    repeat (300) @(posedge clk);
    if (fo_frames_on(old_port) != base_old + 1 || !is_host_frame(fo_last_frame(old_port)))
      fail("FO-6 queued: expected the host frame alone on the old port");
    fo_expect_last_report('1, ResolvePurged, active, "FO-6 queued");
    purged[active]++;
    send_feed(0, '{cash(CashIdA, 500)});
    wait_serdes_idle(0);
    fo_reopen(active, pointer);
    active = 1 - active;
  end

  for (int s = 0; s < 2; s++) begin
    fo_expect_counter(1, s, purged[s], "FO-6 purged");
    fo_expect_counter(2, s, poisoned[s], "FO-6 poisoned");
  end
  fo_finish("FO-6");
endtask

// receive timeout: heartbeats, pure acknowledgments and keep-alives restart the timer, and silence puts the
// session down in exactly cycle h + T + 4 after the TIMEOUT write of handshake h
localparam int FoTimeout = 900;

task automatic test_fo_timeout();
  logic [63:0] id;
  longint h;
  int mark;
  fo_start("fo_timeout.txt");
  reg_write("session", "TIMEOUT", FoTimeout, 0);
  for (int k = 0; k < 4; k++) begin
    fo_send($sformatf("ack%0d", k), 300);
    fo_send($sformatf("keep%0d", k), 300);
  end
  fo_expect_state(SessActive, SessStandby, 0, 0, "timeout kept off by heartbeats");
  fo_fire(0, FutPort, id, "buy while heartbeats arrive");
  release_order(id);

  mark = fo_event_mark();
  h = cycle + 4;
  fo_write_at("session", "TIMEOUT", FoTimeout, 0, h);
  while (cycle < h + FoTimeout - 20) @(posedge clk);
  fo_expect_state(SessActive, SessStandby, 0, 0, "timeout before its cycle");
  while (cycle < h + FoTimeout + 40) @(posedge clk);
  fo_expect_state(SessDown, SessActive, 1, 0, "timeout");
  fo_expect_cause(0, FailTimeout, "timeout");
  fo_expect_events(mark, EvSessionDown, 1, "timeout");
  fo_expect_events(mark, EvFailover, 1, "timeout");
`ifdef TB_MODEL
  if (lpt_model_down_cycle(0, 0) != h + FoTimeout + 4)
    fail($sformatf("timeout: model down cycle %0d, expected %0d", lpt_model_down_cycle(0, 0), h + FoTimeout + 4));
`endif
  fo_expect_counter(0, 0, 1, "timeout");
  fo_fire(0, OrderPort1, id, "buy after the failover");
  fo_finish("timeout");
endtask

// planned switch with orders in flight: an order that passes in w + 3 or later leaves on the new port, w being
// the acknowledge cycle (handshake + 3) of the SWITCH
task automatic test_fo_host_switch();
  int active = 0;
  fo_start("");
  for (int j = 3; j <= 8; j++) begin
    lpt_tb_frame f;
    longint t;
    longint pass;
    int mark = fo_event_mark();
    int target = 1 - active;
    int expected_port;
    int base[2];
    string what = $sformatf("switch %0d cycles before the pass", j);
    base[0] = fo_frames_on(FutPort);
    base[1] = fo_frames_on(OrderPort1);
    host_timed_trigger(540, f, t);
    pass = t + 27;
    fo_command_at(FoSwitch, target, pass - j);
    // handshake h, acknowledge h + 3, effect m = h + 4, new port from m + 2
    expected_port = (pass >= pass - j + 6) ? (target ? OrderPort1 : FutPort) : (active ? OrderPort1 : FutPort);
    wait_serdes_idle(0);
    repeat (200) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      int p = k ? OrderPort1 : FutPort;
      int n = fo_frames_on(p) - base[k];
      if (n != ((p == expected_port) ? 1 : 0)) fail($sformatf("%s: %0d orders on port %0d", what, n, p));
    end
    if (fo_frames_on(expected_port) > 0) begin
      lpt_tb_tx_frame o = fo_last_frame(expected_port);
      if (o.fcs != FcsGood) fail($sformatf("%s: FCS %s", what, o.fcs.name()));
      release_order(frame_order_id(o));
    end
    fo_expect_state(target ? SessStandby : SessActive, target ? SessActive : SessStandby, target, 0, what);
    fo_expect_events(mark, EvHostSwitch, 1, what);
    send_feed(0, '{cash(CashIdA, 500)});
    wait_serdes_idle(0);
    repeat (40) @(posedge clk);
    active = target;
  end
  reg_expect("failover", "SWITCHES", 6, 2);
  fo_expect_position(0, 0, 0, "host switch");
  fo_finish("host switch");
endtask

// refused commands, each with its reason, and a failback by host commands
task automatic test_fo_refused();
  int mark;
  logic [63:0] id;
  fo_start("");
  mark = fo_event_mark();
  fo_command(FoStandby, 0);
  fo_command(FoSwitch, 0);
  fo_command(FoStandby, 1);
  repeat (20) @(posedge clk);
  fo_expect_events(mark, EvSwitchRefused, 3, "refused");
  reg_expect("failover", "REFUSED", 3, 2);
  fo_expect_state(SessActive, SessStandby, 0, 0, "refused");
  collect_records();
  for (int i = mark; i < events_seen.size(); i++)
    if (events_seen[i].code == EvSwitchRefused) begin
      int reason = int'(events_seen[i].data[15:12]);
      if (!(reason inside {RefuseNotStandby, RefuseNotDown}))
        fail($sformatf("refused: reason %0d", reason));
    end

  // switch to 1, then fail back to 0
  fo_command(FoSwitch, 1);
  repeat (20) @(posedge clk);
  fo_expect_state(SessStandby, SessActive, 1, 0, "switch to 1");
  fo_fire(0, OrderPort1, id, "buy on session 1");
  release_order(id);
  fo_command(FoSwitch, 0);
  repeat (20) @(posedge clk);
  fo_expect_state(SessActive, SessStandby, 0, 0, "failback to 0");
  fo_fire(0, FutPort, id, "buy on session 0 after the failback");
  release_order(id);

  // a switch to session 1 while port 3 has no link, with session 1 disabled so that the loss fails nothing
  reg_write("session", "CONTROL", 0, 1);
  mark = fo_event_mark();
  serdes[OrderPort1].inject_bad_sh(600);
  repeat (200) @(posedge clk);
  fo_command(FoSwitch, 1);
  repeat (20) @(posedge clk);
  fo_expect_events(mark, EvSwitchRefused, 1, "switch with port 3 down");
  collect_records();
  for (int i = mark; i < events_seen.size(); i++)
    if (events_seen[i].code == EvSwitchRefused && events_seen[i].data[15:12] != 3)
      fail($sformatf("switch with port 3 down: reason %0d", events_seen[i].data[15:12]));
  fo_expect_state(SessActive, SessStandby, 0, 0, "switch with port 3 down");
  wait_lock(OrderPort1);
  fo_finish("refused");
endtask

// failure with no standby: the failover halt refuses orders until the host recovers a session
task automatic test_fo_no_standby();
  logic [63:0] id;
  logic [31:0] pointer;
  longint h;
  int mark;
  fo_start("", 1, 1_000_000, 0);
  reg_read("session", "RCV_PTR", pointer, 0);
  mark = fo_event_mark();
  h = cycle + 4;
  fo_write_at("session", "TIMEOUT", 200, 0, h);
  repeat (400) @(posedge clk);
  fo_expect_state(SessDown, SessDown, 0, 1, "no standby");
  fo_expect_cause(0, FailTimeout, "no standby");
  fo_expect_events(mark, EvSessionDown, 1, "no standby");
  fo_expect_events(mark, EvNoStandby, 1, "no standby");
  fo_expect_events(mark, EvFailover, 0, "no standby");
  fo_fire(0, -1, id, "buy under the failover halt");
  send_feed(0, '{cash(CashIdA, 500)});
  wait_serdes_idle(0);

  // no session is active, so the clear is refused
  mark = fo_event_mark();
  fo_command(FoHaltClear, 0);
  repeat (20) @(posedge clk);
  fo_expect_events(mark, EvSwitchRefused, 1, "halt clear with no session active");
  fo_expect_state(SessDown, SessDown, 0, 1, "halt clear refused");

  // recovery: reopen, standby, switch, clear
  fo_reopen(0, pointer);
  fo_command(FoSwitch, 0);
  fo_command(FoHaltClear, 0);
  repeat (20) @(posedge clk);
  fo_expect_state(SessActive, SessDown, 0, 0, "recovered");
  fo_fire(0, FutPort, id, "buy after the recovery");
  fo_finish("no standby");
endtask

// every register against the model, with no value of the test
task automatic fo_model_position(input string what);
`ifdef TB_MODEL
  logic [31:0] low;
  logic [31:0] high;
  longint seen[3];
  string names[3] = '{"POS", "OPEN_BUY", "OPEN_SELL"};
  if (!model_on) return;
  foreach (names[i]) begin
    reg_read("risk", session_reg({names[i], "_LO"}), low);
    reg_read("risk", session_reg({names[i], "_HI"}), high);
    seen[i] = {high, low};
    if (seen[i] != lpt_model_risk_total(cycle - 2, session_contract, i))
      fail($sformatf("%s: %s %0d, model %0d", what, names[i], seen[i], lpt_model_risk_total(cycle - 2, session_contract, i)));
  end
`endif
endtask

task automatic fo_expect_risk_clear(input bit queue_full, input string what);
  logic [31:0] value;
  reg_read("risk", "STATUS", value);
  if (value[3] !== queue_full) fail($sformatf("%s: queue-full halt %b", what, value[3]));
endtask

// o0 and o1 on session 0, then a switch and o2 on session 1
task automatic fo_three_orders(input string what);
  logic [63:0] id;
  fo_fire(0, FutPort, id, {what, ": o0 on session 0"});
  session_expect_id(id, 0, 0, what);
  fo_fire(0, FutPort, id, {what, ": o1 on session 0"});
  session_expect_id(id, 1, 1, what);
  fo_command(FoSwitch, 1);
  repeat (20) @(posedge clk);
  fo_expect_state(SessStandby, SessActive, 1, 0, {what, ": switch"});
  fo_fire(0, OrderPort1, id, {what, ": o2 on session 1"});
  session_expect_id(id, 2, 2, what);
  fo_expect_position(0, 3 * Clip, 0, what);
endtask

// FO-1: both order ports receive back-to-back segments of the shortest responses at once
localparam int FoBurstSegments = 3;
localparam int FoBurstResponses = 1460 / 11;

task automatic fo_bursts(input string what);
  string tags[$];
  logic [31:0] applied_before;
  logic [31:0] applied_after;
  reg_read("risk", "RESP_APPLIED", applied_before);
  for (int k = 0; k < FoBurstSegments; k++) begin
    tags.push_back($sformatf("s0_burst%0d", k));
    tags.push_back($sformatf("s1_burst%0d", k));
  end
  fo_send_both(tags, 600);
  reg_read("risk", "RESP_APPLIED", applied_after);
  if (applied_after - applied_before != 2 * FoBurstSegments * FoBurstResponses)
    fail($sformatf("%s: %0d responses applied, expected %0d", what, applied_after - applied_before,
                   2 * FoBurstSegments * FoBurstResponses));
  fo_expect_risk_clear(0, what);
  reg_expect("risk", "RESP_LEVEL", 0);
endtask

task automatic test_review_fo1();
  string tags[$] = '{"s0_fill0", "s1_accept2", "s1_keep", "s1_ack", "s1_fill2", "s1_other"};
  fo_start("fo_segments.txt");
  fo_three_orders("FO-1");
  // the segments before the bursts in the file, so that the bursts are in order on both sessions
  foreach (tags[i]) fo_send(tags[i], 40);
  fo_expect_position(Clip + 2, 2 * Clip - 2, 0, "FO-1 before the bursts");
  fo_bursts("FO-1");
  fo_expect_position(Clip + 2, 2 * Clip - 2, 0, "FO-1 after the bursts");
  fo_expect_state(SessStandby, SessActive, 1, 0, "FO-1");
  fo_finish("FO-1");
endtask

// both sessions in one test: responses on both ports, heartbeats, a response naming the other session's
// entry, a gap of the active session with an in-order segment right behind it, then a close with no standby
task automatic test_fo_segments();
  int mark;
  logic [31:0] value;
  fo_start("fo_segments.txt");
  fo_three_orders("segments");
  fo_send("s0_fill0");
  fo_expect_position(Clip, 2 * Clip, 0, "standby session 0 fills o0");
  fo_send("s1_accept2");
  fo_send("s1_keep");
  fo_send("s1_ack");
  fo_send("s1_fill2");
  fo_expect_position(Clip + 2, 2 * Clip - 2, 0, "session 1 fills o2");
  reg_read("risk", "RESP_IGNORED", value);
  fo_send("s1_other");
  fo_expect_position(Clip + 2, 2 * Clip - 2, 0, "session 1 names entry 1 of session 0");
  reg_expect("risk", "RESP_IGNORED", value + 1);
  fo_bursts("segments");

  mark = fo_event_mark();
  fo_send_both('{"s1_gap", "s1_late"});
  fo_expect_state(SessActive, SessDown, 0, 0, "gap of session 1");
  fo_expect_cause(1, FailGap, "gap of session 1");
  fo_expect_events(mark, EvFailover, 1, "gap of session 1");
  fo_expect_position(Clip + 2, 2 * Clip - 2, 0, "segment behind the gap not applied");
  fo_expect_counter(3, 1, 1, "o2 orphaned");

  mark = fo_event_mark();
  fo_send("s0_fin");
  fo_expect_state(SessDown, SessDown, 0, 1, "close of session 0 with no standby");
  fo_expect_cause(0, FailClose, "close of session 0");
  fo_expect_events(mark, EvNoStandby, 1, "close of session 0");
  fo_send("s1_rst");
  fo_expect_events(mark, EvSessionDown, 1, "reset of a session already down");
  fo_model_position("segments");
  fo_finish("segments");
endtask

// host fill or close of the staged order ID
task automatic fo_host_resolve(input logic [63:0] id, input bit close, input int qty = 0, input int price = 0);
  reg_write("risk", "HOST_ID_LO", id[31:0]);
  reg_write("risk", "HOST_ID_HI", id[63:32]);
  if (!close) begin
    reg_write("risk", "HOST_QTY", qty);
    reg_write("risk", "HOST_PRICE", price);
  end
  reg_write("risk", close ? "HOST_CLOSE" : "HOST_FILL", 1);
endtask

// o0 orphaned on session 0 by a receive timeout, o1 then trades on session 1
task automatic fo_orphan_setup(output logic [63:0] orphan, output logic [63:0] other, input string what);
  longint h;
  fo_fire(0, FutPort, orphan, {what, ": o0"});
  session_expect_id(orphan, 0, 0, what);
  h = cycle + 4;
  fo_write_at("session", "TIMEOUT", 100, 0, h);
  repeat (200) @(posedge clk);
  fo_expect_state(SessDown, SessActive, 1, 0, {what, ": session 0 down"});
  fo_expect_counter(3, 0, 1, {what, ": o0 orphaned"});
  fo_fire(0, OrderPort1, other, {what, ": o1 on session 1"});
  session_expect_id(other, 1, 1, what);
  fo_expect_position(0, 2 * Clip, 0, {what, ": both open"});
endtask

// FO-2: the host fills the orphan while session 1's fills of the same contract arrive in the cycles around
// it, and a buy at the limit then passes and one over it is refused
task automatic test_review_fo2();
  logic [63:0] orphan;
  logic [63:0] other;
  logic [63:0] id;
  string tags[$];
  fo_start("fo2_orphan.txt", 1, 4 * Clip);
  fo_orphan_setup(orphan, other, "FO-2");
  // a late venue fill of the orphan on the down session changes nothing
  fo_send("s0_late_fill");
  fo_expect_position(0, 2 * Clip, 0, "FO-2 late fill of the orphan");

  for (int k = 0; k < 4; k++) serdes[OrderPort1].push(fo_frame($sformatf("s1_fill%0d", k)));
  repeat (30) @(posedge clk);
  fo_host_resolve(orphan, 0, Clip, SessionBuyPrice);
  wait_serdes_idle(OrderPort1);
  repeat (200) @(posedge clk);
  fo_expect_position(Clip + 4, 1, 0, "FO-2 host fill among session 1's fills");
  reg_expect("risk", "HOST_RESOLVED", 1);

  // limit 20: 9 + 1 open, a buy of 5 passes, a second one reaches the limit, a third is refused
  fo_fire(0, OrderPort1, id, "FO-2 buy below the limit");
  fo_fire(0, OrderPort1, id, "FO-2 buy at the limit");
  fo_expect_position(Clip + 4, 2 * Clip + 1, 0, "FO-2 at the limit");
  fo_fire(0, -1, id, "FO-2 buy over the limit");
  expect_refusal(8, "FO-2 buy over the limit");
  fo_finish("FO-2");
endtask

// host close of an orphan releases its rest, and host commands that name no orphan change nothing
task automatic test_fo_host_close();
  logic [63:0] orphan;
  logic [63:0] other;
  fo_start("fo2_orphan.txt");
  fo_orphan_setup(orphan, other, "host close");
  fo_host_resolve(other, 1);
  fo_host_resolve(other, 0, 1, SessionBuyPrice);
  repeat (20) @(posedge clk);
  reg_expect("risk", "HOST_UNKNOWN", 2);
  fo_expect_position(0, 2 * Clip, 0, "host commands on a live order");
  fo_host_resolve(orphan, 1);
  repeat (20) @(posedge clk);
  fo_expect_position(0, Clip, 0, "host close of the orphan");
  expect_free(~64'h2, "orphan freed by the close");
  reg_expect("risk", "HOST_RESOLVED", 1);
  fo_finish("host close");
endtask

// FO-4: port 2's link loss fails no session, port 3's fails session 1 and session 0 takes over
task automatic test_review_fo4();
  logic [63:0] id;
  logic [31:0] value;
  int mark;
  fo_start("");
  mark = fo_event_mark();
  serdes[FutPort].inject_bad_sh(2000);
  repeat (2300) @(posedge clk);
  wait_lock(FutPort);
  fo_expect_state(SessActive, SessStandby, 0, 0, "FO-4 port 2 link loss");
  fo_expect_events(mark, EvSessionDown, 0, "FO-4 port 2 link loss");
  reg_read("decoder", "FAULT", value, FutPort);
  if (value[0] !== 1'b1) fail("FO-4: futures channel 0 not faulted by the link loss");
  clear_fault(FutPort, 0);
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});

  fo_command(FoSwitch, 1);
  repeat (20) @(posedge clk);
  fo_fire(0, OrderPort1, id, "FO-4 buy on session 1");
  mark = fo_event_mark();
  serdes[OrderPort1].inject_bad_sh(2000);
  repeat (2300) @(posedge clk);
  wait_lock(OrderPort1);
  fo_expect_state(SessActive, SessDown, 0, 0, "FO-4 port 3 link loss");
  fo_expect_cause(1, FailLink, "FO-4 port 3 link loss");
  fo_expect_events(mark, EvFailover, 1, "FO-4 port 3 link loss");
  fo_expect_counter(3, 1, 1, "FO-4 resting order of session 1 orphaned");
  fo_fire(0, FutPort, id, "FO-4 buy on session 0 after the failover");
  fo_finish("FO-4");
endtask

// host frame on a port's transmitter
task automatic fo_host_load(input host_frame_t h, input int session);
  logic [15:0] ip_base;
  logic [15:0] tcp_base;
  for (int i = 0; i < (h.length + 3) / 4; i++) begin
    logic [31:0] word = 0;
    for (int b = 0; b < 4; b++) if (4 * i + b < h.length) word[8*b+:8] = h.data[4*i+b];
    reg_write("order_tx", $sformatf("HOST_BUF_%0d", i), word, session);
  end
  host_bases(h, ip_base, tcp_base);
  reg_write("order_tx", "HOST_LEN", h.length, session);
  reg_write("order_tx", "HOST_CTRL", {30'h0, h.invert, h.patch}, session);
  reg_write("order_tx", "HOST_PAYLOAD_LEN", h.patch ? h.length - HostHeaderLength : 0, session);
  reg_write("order_tx", "HOST_IP_CSUM_BASE", ip_base, session);
  reg_write("order_tx", "HOST_TCP_CSUM_BASE", tcp_base, session);
endtask

// unpatched host frame with the addresses of a session's port
function automatic host_frame_t fo_host_frame(input int session, input int fill);
  host_frame_t h = host_frame(256, 0, 0, fill);
  logic [15:0] sum;
  if (session == 0) return h;
  foreach (h.data[i]) if (i < 12 || i inside {[26:33]}) h.data[i] = fo_template1[i];
  h.data[OffIpCsum] = 0;
  h.data[OffIpCsum + 1] = 0;
  sum = ~csum_bytes(h.data, 14, 33);
  h.data[OffIpCsum] = sum[15:8];
  h.data[OffIpCsum + 1] = sum[7:0];
  return h;
endfunction

// FO-5: after a planned switch an order of session 0 waits behind a host frame on port 2, and session 0,
// now standby, fails before it starts: the order is purged and nothing starts on port 2 after the failure
task automatic test_review_fo5();
  host_frame_t h;
  lpt_tb_frame f;
  longint t;
  longint pass;
  int base[2];
  int mark;
  fo_start("");
  h = host_frame(256, 0, 0, 5);
  fo_host_load(h, 0);
  base[0] = fo_frames_on(FutPort);
  base[1] = fo_frames_on(OrderPort1);
  mark = fo_event_mark();
  host_timed_trigger(540, f, t);
  pass = t + 27;
  fo_write_at("session", "TIMEOUT", 32'((pass + 10) - (pass - 24) - 4), 0, pass - 24);
  fo_write_at("order_tx", "HOST_SEND", 1, 0, pass - 18);
  fo_command_at(FoSwitch, 1, pass - 3);
  wait_serdes_idle(0);
  repeat (300) @(posedge clk);
  if (fo_frames_on(FutPort) != base[0] + 1) fail($sformatf("FO-5: %0d frames on port 2, expected the host frame",
                                                          fo_frames_on(FutPort) - base[0]));
  else if (!is_host_frame(fo_last_frame(FutPort))) fail("FO-5: an order started on port 2");
  if (fo_frames_on(OrderPort1) != base[1]) fail("FO-5: an order started on port 3");
  fo_expect_last_report('1, ResolvePurged, 0, "FO-5");
  fo_expect_state(SessDown, SessActive, 1, 0, "FO-5 standby failed");
  fo_expect_events(mark, EvHostSwitch, 1, "FO-5");
  fo_expect_events(mark, EvSessionDown, 1, "FO-5");
  fo_expect_events(mark, EvFailover, 0, "FO-5");
  fo_expect_position(0, 0, 0, "FO-5");
  fo_finish("FO-5");
endtask

// each failure cause of the active session with the standby ready and a resting order, the sessions in turn
task automatic test_fo_causes();
  string tags[4] = '{"rst", "fin", "gap", "lost"};
  int causes[4] = '{FailReset, FailClose, FailGap, FailLost};
  logic [31:0] pointer[2];
  int active = 0;
  int orphans[2] = '{0, 0};
  fo_start("fo_causes.txt");
  pointer[0] = session_recv_start;
  pointer[1] = Session1RecvStart;
  for (int round = 0; round < 8; round++) begin
    logic [63:0] id;
    int mark;
    int c = round / 2;
    string what = $sformatf("cause %s of session %0d", tags[c], active);
    fo_fire(0, active ? OrderPort1 : FutPort, id, what);
    release_order(id);
    fo_fire(0, active ? OrderPort1 : FutPort, id, what);
    mark = fo_event_mark();
    fo_send($sformatf("%s%0d", tags[c], active));
    fo_expect_state(active ? SessActive : SessDown, active ? SessDown : SessActive, 1 - active, 0, what);
    fo_expect_cause(active, causes[c], what);
    fo_expect_events(mark, EvFailover, 1, what);
    orphans[active]++;
    fo_expect_counter(3, active, orphans[active], what);
    release_order(id);
    if (causes[c] == FailLost) reg_write(active ? "resp_decoder" : "decoder", "RESP_RESET", 1,
                                         active ? OrderPort1 : FutPort);
    fo_reopen(active, pointer[active]);
    active = 1 - active;
  end
  fo_expect_position(0, 0, 0, "causes");
  fo_finish("causes");
endtask

// responses of the old session decoded before the down cycle are applied, from it on they are not
task automatic test_fo_around();
  lpt_tb_frame f;
  logic [31:0] applied[2];
  logic [31:0] not_applied;
  logic [63:0] id;
  fo_start("fo_around.txt");
  fo_fire(0, FutPort, id, "around: o0");
  reg_read("risk", "RESP_APPLIED", applied[0]);
  f = fo_frame("around");
  serdes[FutPort].push(f);
  wait_frame_start(f);
  // the segment has about 170 blocks, the failure lands near its middle
  fo_write_at("session", "TIMEOUT", 80, 0, cycle + 4);
  wait_serdes_idle(FutPort);
  fo_rx_record(f);
  repeat (300) @(posedge clk);
  reg_read("risk", "RESP_APPLIED", applied[1]);
  reg_read("risk", "NOT_APPLIED_0", not_applied);
  note($sformatf("around: %0d responses applied, %0d not applied, frame from cycle %0d to %0d", applied[1] - applied[0],
                 not_applied, f.start_cycle(), f.end_cycle()));
`ifdef TB_MODEL
  note($sformatf("around: model down cycle %0d", lpt_model_down_cycle(0, 0)));
`endif
  if (applied[1] - applied[0] == 0 || not_applied == 0)
    fail("around: the failure did not fall inside the segment's responses");
  fo_expect_state(SessDown, SessActive, 1, 0, "around");

  // the same on session 1, now active with session 0 down, so that its failure also sets the halt
  fo_fire(0, OrderPort1, id, "around: o1");
  reg_read("risk", "RESP_APPLIED", applied[0]);
  f = fo_frame("around1");
  serdes[OrderPort1].push(f);
  wait_frame_start(f);
  fo_write_at("session", "TIMEOUT", 80, 1, cycle + 4);
  wait_serdes_idle(OrderPort1);
  fo_rx_record(f);
  repeat (300) @(posedge clk);
  reg_read("risk", "RESP_APPLIED", applied[1]);
  reg_read("risk", "NOT_APPLIED_1", not_applied);
  note($sformatf("around: session 1, %0d responses applied, %0d not applied", applied[1] - applied[0], not_applied));
  if (applied[1] - applied[0] == 0 || not_applied == 0)
    fail("around: the failure of session 1 did not fall inside the segment's responses");
  fo_expect_state(SessDown, SessDown, 1, 1, "around, both down");
  fo_model_position("around");
  fo_finish("around");
endtask

// engine reset in mid-failover, with accesses in the first cycle after it
task automatic test_fo_reset_mid();
  int read_id;
  int global_id;
  int write_id;
  logic [31:0] data;
  logic [1:0] resp;
  longint h;
  fo_start("");
  fo_command(FoSwitch, 1);
  h = cycle + 4;
  fo_write_at("session", "TIMEOUT", 40, 1, h);
  while (cycle < h + 45) @(posedge clk);
  assert_reset(4);
  global_id = u_axil.post_read(20'h00000);
  read_id = u_axil.post_read(reg_addr("failover", "STATUS", 2));
  write_id = u_axil.post_write(reg_addr("failover", "CONTROL", 2), 1);
  u_axil.wait_read(global_id, data, resp);
  if (u_axil.read_accept_cycle[global_id] != reset_rise_cycle + 3)
    fail($sformatf("reset mid-failover: first read accepted in cycle %0d, expected %0d",
                   u_axil.read_accept_cycle[global_id], reset_rise_cycle + 3));
  u_axil.wait_read(read_id, data, resp);
  if (resp !== 2'b00 || data[14:0] !== 15'h0002)
    fail($sformatf("reset mid-failover: STATUS %h answered %b", data, resp));
  u_axil.wait_write(write_id, resp);
  wait_ready();
  port3_used = 1;
  // the CONTROL write of the first cycle was taken after the reset, and every state is the reset state
  fo_expect_state(SessActive, SessDown, 0, 0, "after the reset");
  reg_expect("failover", "CONTROL", 1, 2);
  reg_expect("session", "CONTROL", 0, 1);
  reg_expect("session", "TIMEOUT", 0, 1);
  reg_expect("risk", "RESP_LEVEL", 0);
  for (int s = 0; s < 2; s++) fo_expect_counter(0, s, 0, "after the reset");
endtask

// a failure in the cycle of a switch, of the other session's failure, of a kill and of a trigger
task automatic test_fo_same_cycle();
  logic [63:0] id;
  lpt_tb_frame f;
  longint t;
  longint h;
  int mark;
  fo_start("");

  // failure of session 0 with D equal to the switch's effect cycle: failover, the switch refused with reason 5
  mark = fo_event_mark();
  h = cycle + 6;
  fo_write_at("session", "TIMEOUT", 60, 0, h);
  fo_command_at(FoSwitch, 1, h + 60);
  repeat (100) @(posedge clk);
  fo_expect_state(SessDown, SessActive, 1, 0, "failure with a switch");
  fo_expect_events(mark, EvSwitchRefused, 1, "failure with a switch");
  fo_expect_events(mark, EvFailover, 1, "failure with a switch");
  collect_records();
  for (int i = mark; i < events_seen.size(); i++)
    if (events_seen[i].code == EvSwitchRefused && events_seen[i].data[15:12] != RefuseFailure)
      fail($sformatf("failure with a switch: reason %0d", events_seen[i].data[15:12]));
  fo_reopen(0, session_recv_start);

  // both sessions fail in one cycle: both down and the halt
  mark = fo_event_mark();
  h = cycle + 6;
  fo_write_at("session", "TIMEOUT", 80, 0, h);
  fo_write_at("session", "TIMEOUT", 80 - 10, 1, h + 10);
  repeat (150) @(posedge clk);
  fo_expect_state(SessDown, SessDown, 1, 1, "both fail");
  fo_expect_events(mark, EvSessionDown, 2, "both fail");
  fo_expect_events(mark, EvNoStandby, 1, "both fail");
  fo_reopen(0, session_recv_start);
  fo_reopen(1, Session1RecvStart);
  fo_command(FoSwitch, 0);
  fo_command(FoHaltClear, 0);
  repeat (20) @(posedge clk);
  fo_expect_state(SessActive, SessStandby, 0, 0, "recovered from both");

  // failure in the cycle of a trigger: its order passes long after D + 2 and leaves on the new port
  host_timed_trigger(540, f, t);
  fo_write_at("session", "TIMEOUT", 32'(t - (cycle + 4) - 4), 0, cycle + 4);
  wait_serdes_idle(0);
  repeat (200) @(posedge clk);
  fo_expect_state(SessDown, SessActive, 1, 0, "failure with a trigger");
  if (fo_frames_on(OrderPort1) == 0 || fo_last_frame(OrderPort1).fcs != FcsGood)
    fail("failure with a trigger: no good order on port 3");
  else release_order(frame_order_id(fo_last_frame(OrderPort1)));
  send_feed(0, '{cash(CashIdA, 500)});
  wait_serdes_idle(0);
  fo_reopen(0, session_recv_start);

  // failure of session 1 in the cycle of a kill's pulse, with session 1's order on the transmitter's input
  // in that cycle: purged once and counted as purged by the failure
  host_timed_trigger(540, f, t);
  h = (t + 27) - 4;
  fo_write_at("session", "TIMEOUT", 30, 1, h - 30);
  fo_write_at("risk", "CONTROL", 1, 0, h);
  wait_serdes_idle(0);
  repeat (200) @(posedge clk);
  reg_write("risk", "CONTROL", 0);
  fo_expect_state(SessActive, SessDown, 0, 0, "failure with a kill");
  fo_expect_last_report('1, ResolvePurged, 1, "failure with a kill");
  reg_expect("order_tx", "ORDERS_PURGED", 0, 1);
  fo_expect_counter(1, 1, 1, "failure with a kill");
  fo_expect_position(0, 0, 0, "failure with a kill");
  fo_model_counters("failure with a kill");
  fo_finish("same cycle");
endtask

// L = 29 with a spread of zero on both ports, and the bounded wait behind a host frame on port 3
task automatic test_fo_two_ports();
  lpt_tb_frame f;
  longint t;
  host_frame_t h;
  fo_start("");
  for (int round = 0; round < 6; round++) begin
    int port = (round % 2) ? OrderPort1 : FutPort;
    int base = fo_frames_on(port);
    fo_command(FoSwitch, round % 2);
    repeat (20) @(posedge clk);
    host_timed_trigger(540, f, t);
    wait_serdes_idle(0);
    repeat (120) @(posedge clk);
    if (fo_frames_on(port) != base + 1) fail($sformatf("two ports: no order on port %0d", port));
    else begin
      lpt_tb_tx_frame o = fo_last_frame(port);
      if (o.start_cycle - t != 29)
        fail($sformatf("two ports: latency %0d on port %0d, expected 29", o.start_cycle - t, port));
      release_order(frame_order_id(o));
    end
    send_feed(0, '{cash(CashIdA, 500)});
    wait_serdes_idle(0);
  end

  // host frame of 256 bytes started on port 3 before the order's request: the order waits behind it
  h = fo_host_frame(1, 9);
  fo_host_load(h, 1);
  host_timed_trigger(540, f, t);
  fo_write_at("order_tx", "HOST_SEND", 1, 1, t + 27 - 20);
  wait_serdes_idle(0);
  repeat (200) @(posedge clk);
  begin
    int n = fo_frames_on(OrderPort1);
    if (n < 2 || !is_host_frame(tx_decoder[OrderPort1].frames[n - 2]))
      fail("two ports: the host frame and the order are not on port 3 in that order");
    else begin
      lpt_tb_tx_frame o = tx_decoder[OrderPort1].frames[n - 1];
      if (o.start_cycle - t - 29 > HostLongestWait)
        fail($sformatf("two ports: order waited %0d cycles behind the host frame", o.start_cycle - t - 29));
      note($sformatf("two ports: order waited %0d cycles behind the host frame on port 3", o.start_cycle - t - 29));
    end
  end
  fo_finish("two ports");
endtask

// random triggers, switches, failures, reopenings and host frames on fixed seeds
task automatic test_fo_random();
  lpt_tb_rng rng = new(seed * 7919 + 3);
  logic [31:0] pointer[2];
  int rounds = 40;
  fo_start("");
  pointer[0] = session_recv_start;
  pointer[1] = Session1RecvStart;
  for (int round = 0; round < rounds; round++) begin
    fo_status_t s;
    int choice = rng.below(10);
    fo_read_status(s);
    if (choice < 4) begin
      if (rng.chance(500)) send_feed(0, '{cash(CashIdA, 540), filler(8 + 8 * rng.below(4)), cash(CashIdA, 500)});
      else send_feed(0, '{cash(CashIdA, 460), filler(8 + 8 * rng.below(4)), cash(CashIdA, 500)});
      repeat (rng.range(0, 40)) @(posedge clk);
    end else if (choice < 6) begin
      fo_command(FoSwitch, rng.below(2));
    end else if (choice < 8) begin
      int victim = rng.below(2);
      if (s.state[victim] != SessDown) fo_write_at("session", "TIMEOUT", rng.range(1, 120), victim, cycle + 4);
    end else begin
      for (int k = 0; k < 2; k++) if (s.state[k] == SessDown) fo_reopen(k, pointer[k]);
      if (s.halt && rng.chance(700)) begin
        fo_command(FoSwitch, rng.below(2));
        fo_command(FoHaltClear, 0);
      end
    end
    wait_serdes_idle(0);
    repeat (rng.range(10, 200)) @(posedge clk);
    // resting orders are released, so that the table never fills
    if (round % 8 == 7) begin
      repeat (200) @(posedge clk);
      release_entries();
      for (int p = FutPort; p <= OrderPort1; p++)
        foreach (tx_decoder[p].frames[i])
          if (tx_decoder[p].frames[i].fcs == FcsGood) release_order(frame_order_id(tx_decoder[p].frames[i]));
    end
  end
  repeat (400) @(posedge clk);
  fo_model_position("random");
  fo_random_check();
  fo_finish("random");
endtask

// every order report names an order sent once on its session's port or purged
function automatic void fo_random_check();
  int sent[logic [63:0]];
  int reports = 0;
  for (int p = FutPort; p <= OrderPort1; p++)
    foreach (tx_decoder[p].frames[i])
      if (!is_host_frame(tx_decoder[p].frames[i])) sent[frame_order_id(tx_decoder[p].frames[i])] += (p == OrderPort1) ? 16 : 1;
  collect_records();
  foreach (u_axis.records[i]) begin
    lpt_tb_axis_record r = u_axis.records[i];
    logic [63:0] id;
    int expected;
    if (r.beats[0][7:0] != 8'h02 || r.beats.size() != 14) continue;
    reports++;
    id = r.beats[1];
    expected = (report_resolve(r) == ResolvePurged) ? 0 : (report_session(r) ? 16 : 1);
    if (!sent.exists(id) && expected != 0) fail($sformatf("random: order %h reported but never sent", id));
    else if (sent.exists(id) && sent[id] != expected)
      fail($sformatf("random: order %h sent %0d times on port 2 and %0d on port 3, report resolve %0d session %0d", id,
                     sent[id] % 16, sent[id] / 16, report_resolve(r), report_session(r)));
  end
  note($sformatf("random: %0d order reports checked", reports));
  if (reports == 0) fail("random: no order");
endfunction

// one frame of 300 responses of session 1 outruns port 3's queue, and the queue-full alert names queue 1
task automatic test_fo_queue_full();
  logic [31:0] value;
  int alerts = 0;
  fo_start("fo_queue_full.txt");
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, OrderPort1);
  fo_send("flood1", 800);
  reg_expect("risk", "RESP_LOST", 300 - 256);
  reg_read("risk", "STATUS", value);
  if (value[3] !== 1'b1) fail($sformatf("risk STATUS %h after a lost response of queue 1, expected queue_full", value));
  collect_records();
  foreach (events_seen[i]) begin
    if (events_seen[i].code == EvRespQueueFull && events_seen[i].source == EvSrcRisk) begin
      alerts++;
      if (events_seen[i].data[16] !== 1'b1) fail($sformatf("queue-full alert data %h does not name queue 1", events_seen[i].data));
    end
  end
  if (alerts != 1) fail($sformatf("%0d queue-full alerts, expected one", alerts));
  reg_write("risk", "STATUS", 32'h8);
  reg_expect("risk", "STATUS", 0, 0, 32'h8);
  fo_finish("queue full");
endtask

task automatic run_failover_test(input string name, output bit known);
  known = 1;
  case (name)
    "fo_registers": test_fo_registers();
    "review_fo3": test_review_fo3();
    "review_fo6": test_review_fo6();
    "fo_timeout": test_fo_timeout();
    "fo_host_switch": test_fo_host_switch();
    "fo_refused": test_fo_refused();
    "fo_no_standby": test_fo_no_standby();
    "review_fo1": test_review_fo1();
    "fo_segments": test_fo_segments();
    "review_fo2": test_review_fo2();
    "fo_host_close": test_fo_host_close();
    "review_fo4": test_review_fo4();
    "review_fo5": test_review_fo5();
    "fo_causes": test_fo_causes();
    "fo_around": test_fo_around();
    "fo_reset_mid": test_fo_reset_mid();
    "fo_same_cycle": test_fo_same_cycle();
    "fo_two_ports": test_fo_two_ports();
    "fo_random": test_fo_random();
    "fo_queue_full": test_fo_queue_full();
    "fo_random_traffic": test_fo_random_traffic();
    "fo_queue_full_both": test_fo_queue_full_both();
    default: known = 0;
  endcase
endtask
