module lpt_failover
  import lpt_pkg::*;
#(
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input logic clk,
    input logic rst_ni,

    input sess_fail_t [NumSessions-1:0] fail_i,
    input logic                         link_up_i,

    output fo_state_t fo_o,
    output event_t    event_o,

    input  req_t reg_req_i,
    output rsp_t reg_rsp_o
);

  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventPtrW = $clog2(EventDepth);
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);
  localparam int unsigned NumCandidates = 4;
  localparam int unsigned WordAddrW = 12;

  typedef enum logic [1:0] {
    OpNone = 2'd0,
    OpStandby = 2'd1,
    OpSwitch = 2'd2,
    OpHaltClear = 2'd3
  } op_e;

  typedef enum logic [3:0] {
    ReasonNone = 4'd0,
    ReasonNotStandby = 4'd1,
    ReasonNotDown = 4'd2,
    ReasonLinkDown = 4'd3,
    ReasonNoActive = 4'd4,
    ReasonFailure = 4'd5
  } reason_e;

  typedef struct packed {
    logic [7:0]  code;
    logic [47:0] data;
  } record_t;

  // word addresses (byte offset / 4)
  localparam logic [WordAddrW-1:0] AddrControl = 12'h000;
  localparam logic [WordAddrW-1:0] AddrStatus = 12'h001;
  localparam logic [WordAddrW-1:0] AddrCommand = 12'h002;
  localparam logic [WordAddrW-1:0] AddrFailovers = 12'h004;
  localparam logic [WordAddrW-1:0] AddrDown = 12'h006;
  localparam logic [WordAddrW-1:0] AddrSwitches = 12'h008;
  localparam logic [WordAddrW-1:0] AddrRefused = 12'h009;
  localparam logic [WordAddrW-1:0] AddrDropped = 12'h00A;

  // session state
  sess_state_e [NumSessions-1:0] state_q;
  sess_state_e [NumSessions-1:0] state_d;
  logic active_q;
  logic active_d;
  logic halt_q;
  logic halt_d;
  logic enable_q;
  logic enable_d;
  fail_cause_e [NumSessions-1:0] cause_q;

  // failures and command of the decision cycle
  logic [NumSessions-1:0] fail;
  logic fail_seen;
  op_e op_q;
  logic op_session_q;

  // decision
  logic other;
  logic active_up;
  logic target_up;
  logic failover;
  logic no_standby;
  logic command_taken;
  logic command_refused;
  reason_e reason;
  logic [NumCandidates-1:0] candidate_valid;
  record_t [NumCandidates-1:0] candidate;

  // event queue
  record_t [EventDepth-1:0] queue_q;
  logic [EventPtrW-1:0] write_ptr_q;
  logic [EventPtrW-1:0] read_ptr_q;
  logic [EventCountW-1:0] count_q;
  logic [NumCandidates-1:0][EventCountW-1:0] position;
  logic [NumCandidates-1:0] candidate_fits;
  logic [EventCountW-1:0] pushed;
  logic [EventCountW-1:0] dropped;
  logic pop;
  event_t event_q;

  // registers
  logic [WordAddrW-1:0] addr;
  logic request;
  logic write;
  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic mapped;
  logic [NumSessions-1:0][31:0] failovers_q;
  logic [NumSessions-1:0][31:0] down_count_q;
  logic [31:0] switches_q;
  logic [31:0] refused_q;
  logic [31:0] dropped_q;

  function automatic logic [47:0] pack_data(logic [15:0] low);
    return {32'd0, low};
  endfunction

  // register bus
  assign addr = reg_req_i.addr[13:2];
  assign request = reg_req_i.valid && !ack_q;
  assign write = ack_q && reg_req_i.valid && reg_req_i.write;

  always_comb begin
    enable_d = enable_q;
    if (write && (addr == AddrControl) && reg_req_i.wstrb[0]) begin
      enable_d = reg_req_i.wdata[0];
    end
  end

  // a failure is taken in the cycle it arrives, which the session unit makes its down cycle
  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      fail[session] = fail_i[session].valid && enable_q && (state_q[session] != SessDown);
    end
  end

  assign fail_seen = enable_q && (fail_i[0].valid || fail_i[1].valid);

  // decision on the failures and the command of this cycle
  assign other = !active_q;
  assign active_up = (state_q[active_q] == SessActive);
  assign target_up = op_session_q ? link_up_i : 1'b1;

  always_comb begin
    state_d = state_q;
    active_d = active_q;
    halt_d = halt_q;
    failover = 1'b0;
    no_standby = 1'b0;
    command_taken = 1'b0;
    command_refused = 1'b0;
    reason = ReasonNone;

    for (int session = 0; session < NumSessions; session++) begin
      if (fail[session]) begin
        state_d[session] = SessDown;
      end
    end

    if (&fail) begin
      halt_d = 1'b1;
      no_standby = 1'b1;
    end else if (active_up && fail[active_q]) begin
      if ((state_q[other] == SessStandby) && (other ? link_up_i : 1'b1)) begin
        state_d[other] = SessActive;
        active_d = other;
        failover = 1'b1;
      end else begin
        halt_d = 1'b1;
        no_standby = 1'b1;
      end
    end

    if (op_q != OpNone) begin
      if (fail_seen) begin
        reason = ReasonFailure;
      end else begin
        unique case (op_q)
          OpStandby: begin
            if (state_q[op_session_q] != SessDown) begin
              reason = ReasonNotDown;
            end else begin
              state_d[op_session_q] = SessStandby;
            end
          end
          OpSwitch: begin
            if (state_q[op_session_q] != SessStandby) begin
              reason = ReasonNotStandby;
            end else if (!target_up) begin
              reason = ReasonLinkDown;
            end else begin
              if (active_up) begin
                state_d[active_q] = SessStandby;
              end
              state_d[op_session_q] = SessActive;
              active_d = op_session_q;
            end
          end
          default: begin
            if ((state_q[0] != SessActive) && (state_q[1] != SessActive)) begin
              reason = ReasonNoActive;
            end else begin
              halt_d = 1'b0;
            end
          end
        endcase
      end
      command_taken   = (reason == ReasonNone);
      command_refused = (reason != ReasonNone);
    end
  end

  // events of this cycle in queue order
  always_comb begin
    candidate_valid = '0;
    candidate = '0;
    for (int session = 0; session < NumSessions; session++) begin
      candidate_valid[session] = fail[session];
      candidate[session].code = EvSessionDown;
      candidate[session].data =
          pack_data({6'd0, state_q[session], 1'b0, fail_i[session].cause, 3'd0, 1'(session)});
    end

    candidate_valid[2] = failover || no_standby;
    if (failover) begin
      candidate[2].code = EvFailover;
      candidate[2].data = pack_data({11'd0, other, 3'd0, active_q});
    end else begin
      candidate[2].code = EvNoStandby;
      candidate[2].data = pack_data({6'd0, state_q[other], 7'd0, active_q});
    end

    candidate_valid[3] = command_refused || (command_taken && (op_q != OpHaltClear));
    if (command_refused) begin
      candidate[3].code = EvSwitchRefused;
      candidate[3].data =
          pack_data({reason, 2'd0, state_q[op_session_q], 3'd0, op_session_q, 2'd0, op_q});
    end else if (op_q == OpSwitch) begin
      candidate[3].code = EvHostSwitch;
      candidate[3].data = pack_data({11'd0, op_session_q, 3'd0, active_q});
    end else begin
      candidate[3].code = EvSessionStandby;
      candidate[3].data = pack_data({15'd0, op_session_q});
    end
  end

  // place each event behind the ones before it, dropping what does not fit
  always_comb begin
    pushed  = '0;
    dropped = '0;
    for (int index = 0; index < NumCandidates; index++) begin
      position[index] = pushed;
      candidate_fits[index] = candidate_valid[index] &&
          ((count_q + pushed) < EventCountW'(EventDepth));
      if (candidate_fits[index]) begin
        pushed = pushed + EventCountW'(1);
      end else if (candidate_valid[index]) begin
        dropped = dropped + EventCountW'(1);
      end
    end
  end

  assign pop = (count_q != '0);

  always_ff @(posedge clk) begin
    for (int index = 0; index < NumCandidates; index++) begin
      if (candidate_fits[index]) begin
        queue_q[write_ptr_q+EventPtrW'(position[index])] <= candidate[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      event_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + EventPtrW'(pushed);
      count_q <= count_q + pushed - EventCountW'(pop);
      event_q <= '0;
      if (pop) begin
        read_ptr_q <= read_ptr_q + EventPtrW'(1);
        event_q.valid <= 1'b1;
        event_q.code <= queue_q[read_ptr_q].code;
        event_q.source <= 8'(EvSrcFailover);
        event_q.data <= queue_q[read_ptr_q].data;
      end
    end
  end

  assign event_o = event_q;

  // state, and the failures and command for the next cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {SessDown, SessActive};
      active_q <= 1'b0;
      halt_q <= 1'b0;
      enable_q <= 1'b0;
      cause_q <= {FailNone, FailNone};
      op_q <= OpNone;
      op_session_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      active_q <= active_d;
      halt_q   <= halt_d;
      enable_q <= enable_d;
      for (int session = 0; session < NumSessions; session++) begin
        if (fail[session]) begin
          cause_q[session] <= fail_i[session].cause;
        end
      end
      op_q <= OpNone;
      if (write && (addr == AddrCommand) && reg_req_i.wstrb[0]) begin
        op_q <= op_e'(reg_req_i.wdata[1:0]);
        op_session_q <= reg_req_i.wdata[4];
      end
    end
  end

  always_comb begin
    fo_o = '0;
    fo_o.enable = enable_q;
    fo_o.active = active_q;
    fo_o.halt = halt_q && enable_q;
    fo_o.fail = fail;
    for (int session = 0; session < NumSessions; session++) begin
      fo_o.down[session] = enable_q && (state_q[session] == SessDown);
    end
  end

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      failovers_q <= '0;
      down_count_q <= '0;
      switches_q <= '0;
      refused_q <= '0;
      dropped_q <= '0;
    end else begin
      for (int session = 0; session < NumSessions; session++) begin
        if (failover && (active_q == 1'(session))) begin
          failovers_q[session] <= failovers_q[session] + 32'd1;
        end
        if (fail[session]) begin
          down_count_q[session] <= down_count_q[session] + 32'd1;
        end
      end
      if (command_taken && (op_q == OpSwitch)) begin
        switches_q <= switches_q + 32'd1;
      end
      if (command_refused) begin
        refused_q <= refused_q + 32'd1;
      end
      dropped_q <= dropped_q + 32'(dropped);
    end
  end

  // register reads
  always_comb begin
    mapped  = 1'b1;
    rdata_d = '0;
    unique case (addr)
      AddrControl: rdata_d = {31'd0, enable_q};
      AddrStatus: begin
        rdata_d[1:0] = state_q[0];
        rdata_d[3:2] = state_q[1];
        rdata_d[4] = active_q;
        rdata_d[5] = halt_q;
        rdata_d[10:8] = cause_q[0];
        rdata_d[14:12] = cause_q[1];
        rdata_d[16] = link_up_i;
      end
      AddrCommand: rdata_d = '0;
      AddrFailovers: rdata_d = failovers_q[0];
      AddrFailovers + 12'd1: rdata_d = failovers_q[1];
      AddrDown: rdata_d = down_count_q[0];
      AddrDown + 12'd1: rdata_d = down_count_q[1];
      AddrSwitches: rdata_d = switches_q;
      AddrRefused: rdata_d = refused_q;
      AddrDropped: rdata_d = dropped_q;
      default: mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= request;
      if (request) begin
        err_q   <= !mapped;
        rdata_q <= reg_req_i.write ? '0 : rdata_d;
      end
    end
  end

  assign reg_rsp_o.ack   = ack_q;
  assign reg_rsp_o.err   = err_q;
  assign reg_rsp_o.rdata = rdata_q;

  a_one_active :
  assert property (@(posedge clk) disable iff (!rst_ni) state_q[!active_q] != SessActive)
  else $error("a session other than the named one is active");
  a_active_or_halt :
  assert property (@(posedge clk) disable iff (!rst_ni) state_q[active_q] != SessActive |-> halt_q)
  else $error("no session active and no failover halt");
  a_down_not_active :
  assert property (@(posedge clk) disable iff (!rst_ni) fo_o.down[fo_o.active] |-> fo_o.halt)
  else $error("orders go to a down session without the failover halt");
  a_fail_enabled :
  assert property (@(posedge clk) disable iff (!rst_ni) (|fo_o.fail) |-> fo_o.enable)
  else $error("session failure passed on with failover disabled");
  a_fail_once :
  assert property (@(posedge clk) disable iff (!rst_ni) fo_o.fail[0] |=> !fo_o.fail[0] && (state_q[0] == SessDown))
  else $error("session 0 failure not followed by its down state");
  a_fail_once_1 :
  assert property (@(posedge clk) disable iff (!rst_ni) fo_o.fail[1] |=> !fo_o.fail[1] && (state_q[1] == SessDown))
  else $error("session 1 failure not followed by its down state");
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) count_q <= EventCountW'(EventDepth))
  else $error("event queue count past its depth");
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register ack longer than one cycle");
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("register ack without a request");

endmodule
