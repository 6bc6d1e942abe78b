module lpt_kalman
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg   = DefaultCfg,
    parameter type  obs_t = lpt_pkg::obs_t,
    parameter type  req_t = lpt_pkg::reg_req_t,
    parameter type  rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic                               clk,
    input  logic                               rst_ni,
    input  obs_t                               obs_i,
    input  vbus_t [    NumPorts-1:0]           vbus_i,
    input  vsb_t  [    NumPorts-1:0]           vsb_i,
    output logic  [MaxContracts-1:0][FixW-1:0] basis_o,
    input  req_t                               reg_req_i,
    output rsp_t                               reg_rsp_o
);

  localparam int unsigned NumContracts = Cfg.NumContracts;
  localparam int unsigned StateW = 96;
  localparam int unsigned NumValues = 5;
  localparam int unsigned WordsPerValue = StateW / 32;
  localparam int unsigned NumWords = NumValues * WordsPerValue;
  localparam int unsigned NumShadow = 5;
  localparam int unsigned RoundBit = 31;
  localparam int unsigned DropBits = 32;


  typedef enum logic [1:0] {
    OpNone = 2'd0,
    OpInit = 2'd1,
    OpCapture = 2'd2,
    OpUnused = 2'd3
  } op_e;

  typedef enum logic [3:0] {
    WordBasisLo = 4'd0,
    WordBasisHi = 4'd1,
    WordObsStatus = 4'd2,
    WordReadyValueLo = 4'd4,
    WordReadyValueHi = 4'd5,
    WordReadyNs = 4'd6,
    WordReadySecLo = 4'd7,
    WordReadySecHi = 4'd8,
    WordReadyFrame = 4'd9,
    WordQLevel = 4'd10,
    WordQDrift = 4'd11,
    WordRObs = 4'd12,
    WordInterval = 4'd13,
    WordInnovationLo = 4'd14,
    WordInnovationHi = 4'd15
  } word_e;

  // filter state, host words in the order level, drift, p00, p01, p11
  kal_state_t [MaxContracts-1:0] state_q;
  tod_t [MaxContracts-1:0] last_stamp_q;
  logic [MaxContracts-1:0] last_valid_q;
  kal_param_t [MaxContracts-1:0] param_q;
  logic [MaxContracts-1:0][31:0] interval_q;
  logic [MaxContracts-1:0][63:0] innovation_q;
  logic [NumWords-1:0][31:0] staging_q;
  logic [NumWords-1:0][31:0] capture_q;
  logic [MaxContracts-1:0][FixW-1:0] basis_q;
  logic [MaxContracts-1:0] freeze_q;

  // staged values, the narrow ones saturated
  function automatic logic signed [KalValueW-1:0] narrow(logic [StateW-1:0] value);
    if (value[StateW-1:KalValueW-1] == '0 || value[StateW-1:KalValueW-1] == '1) begin
      return value[KalValueW-1:0];
    end
    return {value[StateW-1], {(KalValueW - 1) {!value[StateW-1]}}};
  endfunction

  kal_state_t staged_state;

  assign staged_state = '{
          level: {staging_q[2], staging_q[1], staging_q[0]},
          drift: narrow({staging_q[5], staging_q[4], staging_q[3]}),
          p00: narrow({staging_q[8], staging_q[7], staging_q[6]}),
          p01: narrow({staging_q[11], staging_q[10], staging_q[9]}),
          p11: narrow({staging_q[14], staging_q[13], staging_q[12]})
      };

  // snapshot of the staged level, rounded to nearest with ties up
  logic signed [StateW-DropBits:0] level_shifted;
  logic signed [FixW-1:0] staged_basis;

  // adding half an output LSB before the floor shift is adding bit 31 after it
  assign level_shifted = $signed(
      {staging_q[2][31], staging_q[2], staging_q[1]}
  ) + (StateW - DropBits + 1)'(staging_q[0][RoundBit]);

  always_comb begin
    if (level_shifted[StateW-DropBits] != level_shifted[FixW-1]) begin
      staged_basis = {
        level_shifted[StateW-DropBits], {(FixW - 1) {!level_shifted[StateW-DropBits]}}
      };
    end else begin
      staged_basis = level_shifted[FixW-1:0];
    end
  end

  // observation slots
  logic [MaxContracts-1:0] capture;
  logic [MaxContracts-1:0] take;
  logic [MaxContracts-1:0] pending;
  logic [MaxContracts-1:0] ready;
  logic [MaxContracts-1:0][FixW-1:0] ready_value;
  tod_t [MaxContracts-1:0] ready_stamp;
  logic [MaxContracts-1:0][FrameIdW-1:0] ready_frame_id;
  logic [MaxContracts-1:0][1:0] discarded;
  logic [MaxContracts-1:0] replaced;
  logic [MaxContracts-1:0][1:0] became_ready;
  logic obs_built;
  logic frozen_drop;

  assign obs_built   = obs_i.valid && (32'(obs_i.contract) < NumContracts);
  assign frozen_drop = obs_built && freeze_q[obs_i.contract];

  for (genvar c = 0; c < MaxContracts; c++) begin : gen_obs
    if (c < NumContracts) begin : gen_built
      assign capture[c] = obs_built && (obs_i.contract == ContractW'(c)) && !freeze_q[c];

      lpt_kalman_obs u_obs (
          .clk             (clk),
          .rst_ni          (rst_ni),
          .capture_i       (capture[c]),
          .take_i          (take[c]),
          .value_i         (obs_i.value),
          .stamp_i         (obs_i.stamp),
          .frame_id_i      (obs_i.frame_id),
          .wait_set_i      (obs_i.wait_set),
          .vbus_i          (vbus_i),
          .vsb_i           (vsb_i),
          .pending_o       (pending[c]),
          .ready_o         (ready[c]),
          .ready_value_o   (ready_value[c]),
          .ready_stamp_o   (ready_stamp[c]),
          .ready_frame_id_o(ready_frame_id[c]),
          .discarded_o     (discarded[c]),
          .replaced_o      (replaced[c]),
          .became_ready_o  (became_ready[c])
      );
    end else begin : gen_absent
      assign capture[c] = 1'b0;
      assign pending[c] = 1'b0;
      assign ready[c] = 1'b0;
      assign ready_value[c] = '0;
      assign ready_stamp[c] = '0;
      assign ready_frame_id[c] = '0;
      assign discarded[c] = '0;
      assign replaced[c] = 1'b0;
      assign became_ready[c] = '0;
    end
  end

  // round-robin start of one update at a time
  logic [MaxContracts-1:0] eligible;
  logic [ContractW-1:0] next_q;
  logic [ContractW-1:0] pick;
  logic pick_valid;
  logic engine_busy;
  logic start;
  logic [ContractW-1:0] busy_contract_q;
  logic cancel_q;

  assign eligible = ready & ~freeze_q;

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int offset = MaxContracts - 1; offset >= 0; offset--) begin
      if (eligible[ContractW'(next_q+ContractW'(offset))]) begin
        pick = ContractW'(next_q + ContractW'(offset));
        pick_valid = 1'b1;
      end
    end
  end

  assign start = pick_valid && !engine_busy;

  always_comb begin
    take = '0;
    take[pick] = start;
  end

  logic engine_done;
  kal_state_t engine_state;
  logic signed [FixW-1:0] engine_basis;
  logic [31:0] engine_interval;
  logic signed [63:0] engine_innovation;
  tod_t engine_stamp;

  lpt_kalman_engine u_engine (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .obs_value_i (ready_value[pick]),
      .obs_stamp_i (ready_stamp[pick]),
      .state_i     (state_q[busy_contract_q]),
      .last_stamp_i(last_stamp_q[busy_contract_q]),
      .last_valid_i(last_valid_q[busy_contract_q]),
      .param_i     (param_q[busy_contract_q]),
      .busy_o      (engine_busy),
      .done_o      (engine_done),
      .state_o     (engine_state),
      .basis_o     (engine_basis),
      .interval_o  (engine_interval),
      .innovation_o(engine_innovation),
      .stamp_o     (engine_stamp)
  );

  // counters
  logic [31:0] taken_q;
  logic [31:0] discarded_q;
  logic [31:0] replaced_q;
  logic [31:0] ready_count_q;
  logic [31:0] frozen_q;
  logic [31:0] updates_q;
  logic [31:0] cancelled_q;
  logic [ 4:0] discarded_sum;
  logic [ 4:0] ready_sum;
  logic [ 3:0] replaced_sum;

  always_comb begin
    discarded_sum = '0;
    ready_sum = '0;
    replaced_sum = '0;
    for (int c = 0; c < MaxContracts; c++) begin
      discarded_sum += 5'(discarded[c]);
      ready_sum += 5'(became_ready[c]);
      replaced_sum += 4'(replaced[c]);
    end
  end

  // counters add the events of the cycle before
  logic taken_event_q;
  logic frozen_event_q;
  logic [4:0] discarded_sum_q;
  logic [4:0] ready_sum_q;
  logic [3:0] replaced_sum_q;
  logic update_event_q;
  logic cancel_event_q;
  logic update_write;
  logic update_cancel;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_event_q <= 1'b0;
      frozen_event_q <= 1'b0;
      discarded_sum_q <= '0;
      ready_sum_q <= '0;
      replaced_sum_q <= '0;
      update_event_q <= 1'b0;
      cancel_event_q <= 1'b0;
    end else begin
      taken_event_q <= |capture;
      frozen_event_q <= frozen_drop;
      discarded_sum_q <= discarded_sum;
      ready_sum_q <= ready_sum;
      replaced_sum_q <= replaced_sum;
      update_event_q <= update_write;
      cancel_event_q <= update_cancel;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      discarded_q <= '0;
      replaced_q <= '0;
      ready_count_q <= '0;
      frozen_q <= '0;
      updates_q <= '0;
      cancelled_q <= '0;
    end else begin
      taken_q <= taken_q + 32'(taken_event_q);
      discarded_q <= discarded_q + 32'(discarded_sum_q);
      replaced_q <= replaced_q + 32'(replaced_sum_q);
      ready_count_q <= ready_count_q + 32'(ready_sum_q);
      frozen_q <= frozen_q + 32'(frozen_event_q);
      updates_q <= updates_q + 32'(update_event_q);
      cancelled_q <= cancelled_q + 32'(cancel_event_q);
    end
  end

  // register access
  rsp_t rsp_q;
  logic reg_answer;
  logic reg_write;
  logic reg_read;
  logic in_global;
  logic in_contract;
  logic [ContractW-1:0] contract;
  word_e word;
  logic reg_hit;
  logic [31:0] reg_rdata;
  logic [NumShadow-1:0][31:0] shadow_q;
  logic shadow_basis;
  logic shadow_ready;
  logic shadow_innovation;
  logic [ContractW-1:0] cmd_contract;
  op_e cmd_op;
  logic cmd_ok;
  logic [3:0] global_word;

  assign reg_answer = reg_req_i.valid && !rsp_q.ack;
  assign reg_write = reg_req_i.valid && rsp_q.ack && reg_req_i.write && !rsp_q.err;
  assign reg_read = reg_answer && !reg_req_i.write;
  assign in_global = (reg_req_i.addr[13:8] == 6'h00);
  assign global_word = reg_req_i.addr[5:2];
  assign contract = reg_req_i.addr[8:6];
  assign word = word_e'(reg_req_i.addr[5:2]);
  assign in_contract = (reg_req_i.addr[13:9] == 5'h01) && (32'(contract) < NumContracts);
  assign cmd_contract = reg_req_i.wdata[ContractW-1:0];
  assign cmd_op = op_e'(reg_req_i.wdata[9:8]);
  assign cmd_ok = (32'(cmd_contract) < NumContracts) && ((cmd_op == OpInit) || (cmd_op == OpCapture));

  always_comb begin
    reg_hit = 1'b0;
    reg_rdata = '0;
    shadow_basis = 1'b0;
    shadow_ready = 1'b0;
    shadow_innovation = 1'b0;
    if (reg_req_i.addr[1:0] != 2'b00) begin
      reg_hit = 1'b0;
    end else if (in_global) begin
      reg_hit = 1'b1;
      unique case (reg_req_i.addr[7:6])
        2'b00: begin
          unique case (reg_req_i.addr[5:2])
            4'h0: reg_hit = !reg_req_i.write || cmd_ok;
            4'h1: reg_rdata = 32'(freeze_q);
            4'h4: reg_rdata = taken_q;
            4'h5: reg_rdata = discarded_q;
            4'h6: reg_rdata = replaced_q;
            4'h7: reg_rdata = ready_count_q;
            4'h8: reg_rdata = frozen_q;
            4'h9: reg_rdata = updates_q;
            4'hA: reg_rdata = cancelled_q;
            default: reg_hit = 1'b0;
          endcase
        end
        2'b01: begin
          reg_hit = 32'(global_word) < NumWords;
          for (int w = 0; w < NumWords; w++) begin
            if (32'(global_word) == w) begin
              reg_rdata = staging_q[w];
            end
          end
        end
        2'b10: begin
          reg_hit = 32'(global_word) < NumWords;
          for (int w = 0; w < NumWords; w++) begin
            if (32'(global_word) == w) begin
              reg_rdata = capture_q[w];
            end
          end
        end
        default: reg_hit = 1'b0;
      endcase
    end else if (in_contract) begin
      reg_hit = 1'b1;
      unique case (word)
        WordBasisLo: begin
          reg_rdata = basis_q[contract][31:0];
          shadow_basis = 1'b1;
        end
        WordBasisHi, WordReadyValueHi, WordInnovationHi: reg_rdata = shadow_q[0];
        WordObsStatus: reg_rdata = {30'h0, ready[contract], pending[contract]};
        WordReadyValueLo: begin
          reg_rdata = ready_value[contract][31:0];
          shadow_ready = 1'b1;
        end
        WordReadyNs: reg_rdata = shadow_q[1];
        WordReadySecLo: reg_rdata = shadow_q[2];
        WordReadySecHi: reg_rdata = shadow_q[3];
        WordReadyFrame: reg_rdata = shadow_q[4];
        WordQLevel: reg_rdata = param_q[contract].q_level;
        WordQDrift: reg_rdata = param_q[contract].q_drift;
        WordRObs: reg_rdata = param_q[contract].r_obs;
        WordInterval: reg_rdata = interval_q[contract];
        WordInnovationLo: begin
          reg_rdata = innovation_q[contract][31:0];
          shadow_innovation = 1'b1;
        end
        default: reg_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      shadow_q <= '0;
    end else begin
      rsp_q.ack   <= reg_answer;
      rsp_q.err   <= reg_answer && !reg_hit;
      rsp_q.rdata <= (reg_read && reg_hit) ? reg_rdata : '0;
      if (reg_read && reg_hit && shadow_basis) begin
        shadow_q[0] <= basis_q[contract][63:32];
      end
      if (reg_read && reg_hit && shadow_innovation) begin
        shadow_q[0] <= innovation_q[contract][63:32];
      end
      if (reg_read && reg_hit && shadow_ready) begin
        shadow_q[0] <= ready_value[contract][63:32];
        shadow_q[1] <= ready_stamp[contract].ns;
        shadow_q[2] <= ready_stamp[contract].sec[31:0];
        shadow_q[3] <= 32'(ready_stamp[contract].sec[47:32]);
        shadow_q[4] <= 32'(ready_frame_id[contract]);
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // writes and commands in the acknowledge cycle
  logic cmd_write;
  logic staging_write;
  logic param_write;
  logic init;
  logic cancel_now;

  assign cmd_write = reg_write && in_global && (reg_req_i.addr[7:2] == 6'h00);
  assign staging_write = reg_write && in_global && (reg_req_i.addr[7:6] == 2'b01)
                      && (32'(global_word) < NumWords);
  assign param_write = reg_write && in_contract
                    && (word == WordQLevel || word == WordQDrift || word == WordRObs);
  assign init = cmd_write && (cmd_op == OpInit);

  // an initialization of the contract under update wins over the update
  assign cancel_now = init && ((start && cmd_contract == pick)
                    || (engine_busy && cmd_contract == busy_contract_q));
  assign update_write = engine_done && !cancel_q && !cancel_now;
  assign update_cancel = engine_done && (cancel_q || cancel_now);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      busy_contract_q <= '0;
      cancel_q <= 1'b0;
    end else begin
      if (start) begin
        next_q <= pick + ContractW'(1);
        busy_contract_q <= pick;
        cancel_q <= cancel_now;
      end else if (cancel_now) begin
        cancel_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      last_stamp_q <= '0;
      last_valid_q <= '0;
      param_q      <= '0;
      interval_q   <= '0;
      innovation_q <= '0;
      staging_q    <= '0;
      capture_q    <= '0;
      basis_q      <= '0;
      freeze_q     <= '0;
    end else begin
      if (staging_write) begin
        staging_q[global_word] <= reg_req_i.wdata;
      end
      if (reg_write && in_global && (reg_req_i.addr[7:2] == 6'h01)) begin
        freeze_q <= reg_req_i.wdata[MaxContracts-1:0] & MaxContracts'((1 << NumContracts) - 1);
      end
      if (param_write) begin
        unique case (word)
          WordQLevel: param_q[contract].q_level <= reg_req_i.wdata;
          WordQDrift: param_q[contract].q_drift <= reg_req_i.wdata;
          default: param_q[contract].r_obs <= reg_req_i.wdata;
        endcase
      end
      if (update_write) begin
        state_q[busy_contract_q] <= engine_state;
        basis_q[busy_contract_q] <= engine_basis;
        last_stamp_q[busy_contract_q] <= engine_stamp;
        last_valid_q[busy_contract_q] <= 1'b1;
        interval_q[busy_contract_q] <= engine_interval;
        innovation_q[busy_contract_q] <= engine_innovation;
      end
      if (init) begin
        state_q[cmd_contract] <= staged_state;
        basis_q[cmd_contract] <= staged_basis;
        last_valid_q[cmd_contract] <= 1'b0;
      end
      if (cmd_write && (cmd_op == OpCapture)) begin
        capture_q <= {
          StateW'(state_q[cmd_contract].p11),
          StateW'(state_q[cmd_contract].p01),
          StateW'(state_q[cmd_contract].p00),
          StateW'(state_q[cmd_contract].drift),
          state_q[cmd_contract].level
        };
      end
    end
  end

  assign basis_o = basis_q;

  // the bus writes no partial words
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_strobe;
  assign unused_strobe = ^reg_req_i.wstrb;
  /* verilator lint_on UNUSEDSIGNAL */

  // assertions
  a_single_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |=> !rsp_q.ack)
  else $error("register request acknowledged twice");
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");
  a_obs_contract :
  assert property (@(posedge clk) disable iff (!rst_ni)
    obs_i.valid |-> 32'(obs_i.contract) < NumContracts)
  else $error("observation of a contract that is not built");
  for (genvar c = 0; c < MaxContracts; c++) begin : gen_basis_checks
    logic own_write;
    logic own_write_q;
    logic [FixW-1:0] basis_past_q;

    assign own_write = (update_write && busy_contract_q == ContractW'(c))
                    || (init && cmd_contract == ContractW'(c));

    // the write flag and the old snapshot are registered beside the snapshot
    // itself, so the check does not depend on when a simulator samples them
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        own_write_q <= 1'b1;
      end else begin
        own_write_q <= own_write;
      end
    end

    always_ff @(posedge clk) begin
      basis_past_q <= basis_o[c];
    end

    a_basis_on_own_write :
    assert property (@(posedge clk) disable iff (!rst_ni) !own_write_q |-> basis_o[c] == basis_past_q)
    else $error("snapshot of contract %0d changed without its own write", c);
  end
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(take))
  else $error("two ready slots taken in one cycle");
  a_start_eligible :
  assert property (@(posedge clk) disable iff (!rst_ni) start |-> ready[pick] && !freeze_q[pick])
  else $error("update started without a ready observation");
  a_done_busy_contract :
  assert property (@(posedge clk) disable iff (!rst_ni)
    update_write |-> 32'(busy_contract_q) < NumContracts)
  else $error("update of a contract that is not built");

endmodule
