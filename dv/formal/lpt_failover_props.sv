module lpt_failover_props
  import lpt_pkg::*;
#(
    parameter int unsigned EventDepth = 8,
    localparam int unsigned PtrW = $clog2(EventDepth),
    localparam int unsigned CountW = $clog2(EventDepth + 1),
    localparam int unsigned RecordW = 56,
    localparam int unsigned NumSlots = 4
) (
    input logic       clk,
    input logic       rst_ni,
    input logic       track_i,
    input logic [1:0] track_slot_i,

    input sess_fail_t [NumSessions-1:0] fail_i,
    input logic                         link_up_i,
    input reg_req_t                     reg_req_i,
    input reg_rsp_t                     reg_rsp_i,
    input fo_state_t                    fo_i,
    input event_t                       event_i,

    // unit state, compared with the model
    input sess_state_e [NumSessions-1:0]              unit_state_i,
    input logic                                       unit_halt_i,
    input fail_cause_e [NumSessions-1:0]              unit_cause_i,
    input logic        [     CountW-1:0]              unit_count_i,
    input logic        [       PtrW-1:0]              unit_read_ptr_i,
    input logic        [       PtrW-1:0]              unit_write_ptr_i,
    input logic        [ EventDepth-1:0][RecordW-1:0] unit_queue_i,

    output logic failover_o,
    output logic no_standby_o,
    output logic switch_o,
    output logic refused_o,
    output logic [3:0] reason_o,
    output logic dropped_o,
    output logic delivered_o,
    output logic one_active_ok_o,
    output logic active_moves_ok_o,
    output logic failover_ok_o,
    output logic route_ok_o,
    output logic no_standby_ok_o,
    output logic standby_fail_ok_o,
    output logic fo_ok_o,
    output logic down_ok_o,
    output logic refused_ok_o,
    output logic disabled_ok_o,
    output logic event_ok_o,
    output logic same_state_ok_o,
    output logic queue_ok_o,
    output logic status_ok_o,
    output logic reset_ok_o
);

  localparam logic [11:0] WordControl = 12'h000;
  localparam logic [11:0] WordStatus = 12'h001;
  localparam logic [11:0] WordCommand = 12'h002;
  localparam logic [1:0] OpNone = 2'd0;
  localparam logic [1:0] OpStandby = 2'd1;
  localparam logic [1:0] OpSwitch = 2'd2;
  localparam logic [1:0] OpHaltClear = 2'd3;

  // model of the session states, built from the ports
  sess_state_e [NumSessions-1:0] state_q;
  sess_state_e [NumSessions-1:0] state_d;
  logic active_q;
  logic active_d;
  logic halt_q;
  logic halt_d;
  logic enable_q;
  logic [1:0] op_q;
  logic op_session_q;

  // register writes, which act at the edge that ends the ack cycle
  logic byte0_write;
  logic control_write;
  logic command_write;

  assign byte0_write   = reg_rsp_i.ack && reg_req_i.valid && reg_req_i.write && reg_req_i.wstrb[0];
  assign control_write = byte0_write && (reg_req_i.addr[13:2] == WordControl);
  assign command_write = byte0_write && (reg_req_i.addr[13:2] == WordCommand);

  // failures of this cycle
  logic [NumSessions-1:0] taken;
  logic any_fail;
  logic target;
  logic active_fails;
  logic target_ready;
  logic failover;
  logic no_standby;

  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      taken[session] = enable_q && fail_i[session].valid && (state_q[session] != SessDown);
    end
  end

  assign any_fail = enable_q && (fail_i[0].valid || fail_i[1].valid);
  assign target = !active_q;
  assign active_fails = taken[active_q] && (state_q[active_q] == SessActive);
  assign target_ready = (state_q[target] == SessStandby) && (!target || link_up_i);
  assign failover = active_fails && target_ready && !(&taken);
  assign no_standby = (&taken) || (active_fails && !failover);

  // command of this cycle, refused for the first reason that applies
  logic [3:0] reason;
  logic command_taken;
  logic command_refused;

  always_comb begin
    reason = 4'd0;
    if (op_q != OpNone) begin
      if (any_fail) begin
        reason = 4'd5;
      end else if ((op_q == OpSwitch) && (state_q[op_session_q] != SessStandby)) begin
        reason = 4'd1;
      end else if ((op_q == OpStandby) && (state_q[op_session_q] != SessDown)) begin
        reason = 4'd2;
      end else if ((op_q == OpSwitch) && op_session_q && !link_up_i) begin
        reason = 4'd3;
      end else if ((op_q == OpHaltClear) && (state_q[0] != SessActive) &&
                   (state_q[1] != SessActive)) begin
        reason = 4'd4;
      end
    end
  end

  assign command_refused = (op_q != OpNone) && (reason != 4'd0);
  assign command_taken   = (op_q != OpNone) && (reason == 4'd0);

  // state after the edge
  always_comb begin
    state_d  = state_q;
    active_d = active_q;
    halt_d   = halt_q;
    for (int session = 0; session < NumSessions; session++) begin
      if (taken[session]) begin
        state_d[session] = SessDown;
      end
    end
    if (failover) begin
      state_d[target] = SessActive;
      active_d = target;
    end
    if (no_standby) begin
      halt_d = 1'b1;
    end
    if (command_taken && (op_q == OpStandby)) begin
      state_d[op_session_q] = SessStandby;
    end
    if (command_taken && (op_q == OpSwitch)) begin
      for (int session = 0; session < NumSessions; session++) begin
        if (state_q[session] == SessActive) begin
          state_d[session] = SessStandby;
        end
      end
      state_d[op_session_q] = SessActive;
      active_d = op_session_q;
    end
    if (command_taken && (op_q == OpHaltClear)) begin
      halt_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {SessDown, SessActive};
      active_q <= 1'b0;
      halt_q <= 1'b0;
      enable_q <= 1'b0;
      op_q <= OpNone;
      op_session_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      active_q <= active_d;
      halt_q   <= halt_d;
      if (control_write) begin
        enable_q <= reg_req_i.wdata[0];
      end
      op_q <= command_write ? reg_req_i.wdata[1:0] : OpNone;
      if (command_write) begin
        op_session_q <= reg_req_i.wdata[4];
      end
    end
  end

  // STATUS as a read of this cycle returns it, with the causes stored when a
  // session goes down
  fail_cause_e [NumSessions-1:0] cause_q;
  logic [31:0] status;
  logic status_read;
  logic status_read_q;
  logic [31:0] status_q;

  always_comb begin
    status = '0;
    status[1:0] = state_q[0];
    status[3:2] = state_q[1];
    status[4] = active_q;
    status[5] = halt_q;
    status[10:8] = cause_q[0];
    status[14:12] = cause_q[1];
    status[16] = link_up_i;
  end

  assign status_read = reg_req_i.valid && !reg_req_i.write && !reg_rsp_i.ack &&
      (reg_req_i.addr[13:2] == WordStatus);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= {FailNone, FailNone};
      status_read_q <= 1'b0;
      status_q <= '0;
    end else begin
      for (int session = 0; session < NumSessions; session++) begin
        if (taken[session]) begin
          cause_q[session] <= fail_i[session].cause;
        end
      end
      status_read_q <= status_read;
      status_q <= status;
    end
  end

  // events of this cycle in queue order, as code and data
  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0][7:0] slot_code;
  logic [NumSlots-1:0][15:0] slot_low;
  logic [NumSlots-1:0][RecordW-1:0] slot_record;

  always_comb begin
    slot_valid = '0;
    slot_code  = '0;
    slot_low   = '0;

    for (int session = 0; session < NumSessions; session++) begin
      slot_valid[session] = taken[session];
      slot_code[session] = EvSessionDown;
      slot_low[session][0] = 1'(session);
      slot_low[session][6:4] = fail_i[session].cause;
      slot_low[session][9:8] = state_q[session];
    end

    slot_valid[2]  = failover || no_standby;
    slot_low[2][0] = active_q;
    if (failover) begin
      slot_code[2]   = EvFailover;
      slot_low[2][4] = target;
    end else begin
      slot_code[2] = EvNoStandby;
      slot_low[2][9:8] = state_q[target];
    end

    if (command_refused) begin
      slot_valid[3] = 1'b1;
      slot_code[3] = EvSwitchRefused;
      slot_low[3][1:0] = op_q;
      slot_low[3][4] = op_session_q;
      slot_low[3][9:8] = state_q[op_session_q];
      slot_low[3][15:12] = reason;
    end else if (command_taken && (op_q == OpSwitch)) begin
      slot_valid[3]  = 1'b1;
      slot_code[3]   = EvHostSwitch;
      slot_low[3][0] = active_q;
      slot_low[3][4] = op_session_q;
    end else if (command_taken && (op_q == OpStandby)) begin
      slot_valid[3]  = 1'b1;
      slot_code[3]   = EvSessionStandby;
      slot_low[3][0] = op_session_q;
    end

    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_record[slot] = {slot_code[slot], 32'd0, slot_low[slot]};
    end
  end

  // event queue level, counted as in the decision cycle
  logic [CountW-1:0] count_q;
  logic [NumSlots-1:0] fits;
  logic [NumSlots-1:0][CountW-1:0] place;
  logic [CountW-1:0] pushed;
  logic pop;

  always_comb begin
    pushed = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      place[slot] = count_q + pushed;
      fits[slot]  = slot_valid[slot] && ((count_q + pushed) < CountW'(EventDepth));
      if (fits[slot]) begin
        pushed = pushed + CountW'(1);
      end
    end
  end

  assign pop = (count_q != '0);

  // one event at a time is followed from its decision cycle to event_i, the
  // first that fits at or after slot track_slot_i
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  logic [RecordW-1:0] tracked_q;
  logic leaving;
  logic leaving_q;
  logic event_valid_q;
  logic [1:0] pick;
  logic pick_valid;
  logic capture;

  always_comb begin
    pick = track_slot_i;
    pick_valid = 1'b0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (fits[slot] && (2'(slot) >= track_slot_i)) begin
        pick = 2'(slot);
        pick_valid = 1'b1;
      end
    end
  end

  assign capture = track_i && !tracking_q && pick_valid;
  assign leaving = tracking_q && pop && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_q <= '0;
      leaving_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      count_q <= count_q + pushed - CountW'(pop);
      leaving_q <= leaving;
      event_valid_q <= pop;
      if (capture) begin
        tracking_q <= 1'b1;
        tracked_q <= slot_record[pick];
        ahead_q <= place[pick] - CountW'(pop);
      end else if (leaving) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && pop) begin
        ahead_q <= ahead_q - CountW'(1);
      end
    end
  end

  // the previous cycle, of the model and of the unit
  logic last_failover_q;
  logic last_no_standby_q;
  logic last_switch_q;
  logic last_refused_q;
  logic last_quiet_q;
  logic last_active_q;
  logic last_halt_q;
  logic last_target_q;
  logic last_session_q;
  logic [NumSessions-1:0] last_taken_q;
  logic [NumSessions-1:0] last_standby_fail_q;
  logic [NumSessions-1:0] last_reopen_q;
  sess_state_e [NumSessions-1:0] last_unit_state_q;
  logic last_unit_halt_q;
  logic last_fo_active_q;
  logic [CountW-1:0] last_unit_count_q;

  // An order that passes in this cycle took fo_i.active of its check cycle,
  // the cycle before, so route_q is its session. The moves are one and two
  // cycles back.
  logic route_q;
  logic [1:0] moved_q;
  logic [1:0] moved_from_q;
  logic [1:0] moved_to_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_failover_q <= 1'b0;
      last_no_standby_q <= 1'b0;
      last_switch_q <= 1'b0;
      last_refused_q <= 1'b0;
      last_quiet_q <= 1'b0;
      last_active_q <= 1'b0;
      last_halt_q <= 1'b0;
      last_target_q <= 1'b0;
      last_session_q <= 1'b0;
      last_taken_q <= '0;
      last_standby_fail_q <= '0;
      last_reopen_q <= '0;
      last_unit_state_q <= {SessDown, SessActive};
      last_unit_halt_q <= 1'b0;
      last_fo_active_q <= 1'b0;
      last_unit_count_q <= '0;
      route_q <= 1'b0;
      moved_q <= '0;
      moved_from_q <= '0;
      moved_to_q <= '0;
    end else begin
      last_failover_q <= failover;
      last_no_standby_q <= no_standby;
      last_switch_q <= command_taken && (op_q == OpSwitch);
      last_refused_q <= command_refused && !any_fail;
      last_quiet_q <= !enable_q && (op_q == OpNone);
      last_active_q <= active_q;
      last_halt_q <= halt_q;
      last_target_q <= target;
      last_session_q <= op_session_q;
      last_taken_q <= taken;
      for (int session = 0; session < NumSessions; session++) begin
        last_standby_fail_q[session] <= taken[session] && !taken[1-session] &&
            (state_q[session] == SessStandby);
        last_reopen_q[session] <= command_taken && (op_q == OpStandby) &&
            (op_session_q == 1'(session));
      end
      last_unit_state_q <= unit_state_i;
      last_unit_halt_q <= unit_halt_i;
      last_fo_active_q <= fo_i.active;
      last_unit_count_q <= unit_count_i;
      route_q <= fo_i.active;
      moved_q <= {moved_q[0], failover || (command_taken && (op_q == OpSwitch))};
      moved_from_q <= {moved_from_q[0], active_q};
      moved_to_q <= {moved_to_q[0], failover ? target : op_session_q};
    end
  end

  // each check reads true when it holds
  logic one_active_ok;
  logic active_moves_ok;
  logic failover_ok;
  logic route_ok;
  logic no_standby_ok;
  logic standby_fail_ok;
  logic fo_ok;
  logic down_ok;
  logic refused_ok;
  logic disabled_ok;
  logic event_ok;
  logic same_state_ok;
  logic queue_ok;
  logic status_ok;
  logic reset_ok;

  always_comb begin
    one_active_ok = (unit_state_i[!fo_i.active] != SessActive) &&
        ((unit_state_i[fo_i.active] == SessActive) || unit_halt_i) &&
        (!fo_i.enable || fo_i.halt || !fo_i.down[fo_i.active]);

    active_moves_ok = ((fo_i.active == last_fo_active_q) || last_failover_q || last_switch_q) &&
        (!last_failover_q || (fo_i.active == last_target_q)) &&
        (!last_switch_q || (fo_i.active == last_session_q));

    failover_ok = !last_failover_q ||
        ((unit_state_i[last_target_q] == SessActive) && (unit_state_i[!last_target_q] == SessDown) &&
         (unit_halt_i == last_unit_halt_q));

    route_ok = (!moved_q[0] || (route_q == moved_from_q[0])) &&
        (!moved_q[1] || moved_q[0] || (route_q == moved_to_q[1]));

    no_standby_ok = !last_no_standby_q ||
        (unit_halt_i && (fo_i.active == last_fo_active_q) &&
         (unit_state_i[last_fo_active_q] == SessDown));

    standby_fail_ok = 1'b1;
    down_ok = 1'b1;
    fo_ok = (fo_i.enable == enable_q) && (fo_i.active == active_q) &&
        (fo_i.halt == (halt_q && enable_q)) && (fo_i.fail == taken);
    for (int session = 0; session < NumSessions; session++) begin
      if (last_standby_fail_q[session] &&
          ((unit_state_i[session] != SessDown) ||
           (unit_state_i[1-session] != last_unit_state_q[1-session]) ||
           (fo_i.active != last_fo_active_q) || (unit_halt_i != last_unit_halt_q))) begin
        standby_fail_ok = 1'b0;
      end
      if (fo_i.down[session] != (enable_q && (state_q[session] == SessDown))) begin
        fo_ok = 1'b0;
      end
      if (last_taken_q[session] && (unit_state_i[session] != SessDown)) begin
        down_ok = 1'b0;
      end
      if (fo_i.fail[session] && (unit_state_i[session] == SessDown)) begin
        down_ok = 1'b0;
      end
      if ((unit_state_i[session] != SessDown) && (last_unit_state_q[session] == SessDown) &&
          !last_reopen_q[session]) begin
        down_ok = 1'b0;
      end
    end

    refused_ok = !last_refused_q ||
        ((unit_state_i == last_unit_state_q) && (unit_halt_i == last_unit_halt_q) &&
         (fo_i.active == last_fo_active_q));

    disabled_ok = (fo_i.enable || ((fo_i.fail == '0) && (fo_i.down == '0) && !fo_i.halt)) &&
        (!last_quiet_q ||
         ((unit_state_i == last_unit_state_q) && (unit_halt_i == last_unit_halt_q) &&
          (fo_i.active == last_fo_active_q) &&
          (unit_count_i == last_unit_count_q - CountW'(last_unit_count_q != '0))));

    event_ok = (event_i.valid == event_valid_q) &&
        (!event_i.valid || (event_i.source == 8'(EvSrcFailover))) &&
        (!leaving_q || ({event_i.code, event_i.data} == tracked_q));

    same_state_ok = (unit_state_i == state_q) && (unit_halt_i == halt_q) && (unit_cause_i == cause_q);

    queue_ok = (unit_count_i == count_q) && (count_q <= CountW'(EventDepth)) &&
        (unit_write_ptr_i == unit_read_ptr_i + PtrW'(count_q)) &&
        (!tracking_q || ((ahead_q < count_q) &&
                         (unit_queue_i[unit_read_ptr_i+PtrW'(ahead_q)] == tracked_q)));

    status_ok = !status_read_q ||
        (reg_rsp_i.ack && !reg_rsp_i.err && (reg_rsp_i.rdata == status_q));

    reset_ok = rst_ni || ((fo_i == '0) && !event_i.valid);
  end

  assign failover_o = failover;
  assign no_standby_o = no_standby;
  assign switch_o = command_taken && (op_q == OpSwitch);
  assign refused_o = command_refused;
  assign reason_o = reason;
  assign dropped_o = |(slot_valid & ~fits);
  assign delivered_o = leaving_q;
  assign one_active_ok_o = one_active_ok;
  assign active_moves_ok_o = active_moves_ok;
  assign failover_ok_o = failover_ok;
  assign route_ok_o = route_ok;
  assign no_standby_ok_o = no_standby_ok;
  assign standby_fail_ok_o = standby_fail_ok;
  assign fo_ok_o = fo_ok;
  assign down_ok_o = down_ok;
  assign refused_ok_o = refused_ok;
  assign disabled_ok_o = disabled_ok;
  assign event_ok_o = event_ok;
  assign same_state_ok_o = same_state_ok;
  assign queue_ok_o = queue_ok;
  assign status_ok_o = status_ok;
  assign reset_ok_o = reset_ok;

  p_one_active :
  assert property (@(posedge clk) disable iff (!rst_ni) one_active_ok)
  else $error("a second session active, or none active without the failover halt");
  p_active_moves :
  assert property (@(posedge clk) disable iff (!rst_ni) active_moves_ok)
  else $error("active session changed other than by a failover or a host switch");
  p_failover :
  assert property (@(posedge clk) disable iff (!rst_ni) failover_ok)
  else $error("standby session not active after a failure of the active one");
  p_route :
  assert property (@(posedge clk) disable iff (!rst_ni) route_ok)
  else $error("orders of cycle d + 1 and d + 2 not routed to the old and new session");
  p_no_standby :
  assert property (@(posedge clk) disable iff (!rst_ni) no_standby_ok)
  else $error("failover halt not set by a failure with no standby");
  p_standby_fail :
  assert property (@(posedge clk) disable iff (!rst_ni) standby_fail_ok)
  else $error("failure of the standby session moved more than that session");
  p_fo :
  assert property (@(posedge clk) disable iff (!rst_ni) fo_ok)
  else $error("fo_o differs from the session states");
  p_down :
  assert property (@(posedge clk) disable iff (!rst_ni) down_ok)
  else $error("failed session not down, failed again while down or reopened without STANDBY");
  p_refused :
  assert property (@(posedge clk) disable iff (!rst_ni) refused_ok)
  else $error("refused command changed the session state");
  p_disabled :
  assert property (@(posedge clk) disable iff (!rst_ni) disabled_ok)
  else $error("failure acted with failover disabled");
  p_event :
  assert property (@(posedge clk) disable iff (!rst_ni) event_ok)
  else $error("failover event missing, extra, out of order or with wrong contents");
  p_same_state :
  assert property (@(posedge clk) disable iff (!rst_ni) same_state_ok)
  else $error("session states differ from the model");
  p_queue :
  assert property (@(posedge clk) disable iff (!rst_ni) queue_ok)
  else $error("event queue differs from the model");
  p_status :
  assert property (@(posedge clk) disable iff (!rst_ni) status_ok)
  else $error("STATUS read differs from the session states of its request cycle");
  // A reset input that starts low gives no falling edge, so the unit takes its
  // reset at the first clock edge. The check starts one cycle into the reset,
  // and its flag has a start value because a random start could set it.
  logic reset_before_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_before_q <= (rst_ni === 1'b0);
  end

  p_reset :
  assert property (@(posedge clk) disable iff (rst_ni !== 1'b0) !reset_before_q || reset_ok)
  else $error("fo_o or event_o.valid set in reset");

endmodule
