module lpt_kalman_engine
  import lpt_pkg::*;
#(
    parameter type state_t = lpt_pkg::kal_state_t,
    parameter type param_t = lpt_pkg::kal_param_t
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic signed [FixW-1:0] obs_value_i,
    input  tod_t                   obs_stamp_i,
    input  state_t                 state_i,
    input  tod_t                   last_stamp_i,
    input  logic                   last_valid_i,
    input  param_t                 param_i,
    output logic                   busy_o,
    output logic                   done_o,
    output state_t                 state_o,
    output logic signed [FixW-1:0] basis_o,
    output logic        [    31:0] interval_o,
    output logic signed [    63:0] innovation_o,
    output tod_t                   stamp_o
);

  localparam int unsigned ValueW = KalValueW;
  localparam int unsigned LevelW = KalLevelW;
  localparam int unsigned WideW = 2 * ValueW;
  localparam int unsigned TermW = 80;
  localparam int unsigned MantissaW = 33;
  localparam int unsigned SeedW = 10;
  localparam int unsigned ShiftW = 8;
  localparam int unsigned CycleW = 8;
  localparam int unsigned NumSteps = 16;
  localparam int unsigned StepCycles = 9;
  localparam int unsigned NumPasses = 4;
  localparam int unsigned SetupCycles = 4;
  localparam int unsigned LastCycle = SetupCycles + NumSteps * StepCycles;
  localparam logic [3:0] PhaseTerm = 4'd7;
  localparam logic [3:0] PhaseWrite = 4'd8;
  localparam logic signed [ValueW-1:0] MaxValue = {1'b0, {(ValueW - 1) {1'b1}}};
  localparam logic signed [ValueW-1:0] MaxGain = ValueW'(64'h4000_0000_0000_0000);
  localparam logic [31:0] MaxInterval = '1;
  localparam int unsigned RoundBit = 31;

  typedef enum logic [3:0] {
    StepP01Pred = 4'd0,
    StepLevelPred = 4'd1,
    StepP00Noise = 4'd2,
    StepP00Pred = 4'd3,
    StepP11Pred = 4'd4,
    StepResidual0 = 4'd5,
    StepRecip1 = 4'd6,
    StepResidual1 = 4'd7,
    StepRecip2 = 4'd8,
    StepGainLevel = 4'd9,
    StepGainDrift = 4'd10,
    StepLevelUpd = 4'd11,
    StepDriftUpd = 4'd12,
    StepP00Upd = 4'd13,
    StepP11Upd = 4'd14,
    StepP01Upd = 4'd15
  } step_e;

  // sequence
  logic  [CycleW-1:0] cycle_q;
  logic               running_q;
  step_e              step_q;
  logic  [       3:0] phase_q;
  logic               step_end;

  assign step_end = running_q && (phase_q == PhaseWrite);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q   <= '0;
      running_q <= 1'b0;
      step_q    <= StepP01Pred;
      phase_q   <= '0;
    end else begin
      if (start_i) begin
        cycle_q <= CycleW'(1);
      end else if (cycle_q == CycleW'(LastCycle)) begin
        cycle_q <= '0;
      end else if (cycle_q != '0) begin
        cycle_q <= cycle_q + CycleW'(1);
      end

      if (cycle_q == CycleW'(SetupCycles - 1)) begin
        running_q <= 1'b1;
        step_q    <= StepP01Pred;
        phase_q   <= '0;
      end else if (step_end) begin
        phase_q <= '0;
        if (step_q == StepP01Upd) begin
          running_q <= 1'b0;
        end else begin
          step_q <= step_e'(step_q + 4'd1);
        end
      end else if (running_q) begin
        phase_q <= phase_q + 4'd1;
      end
    end
  end

  assign busy_o = (cycle_q != '0);
  assign done_o = (cycle_q == CycleW'(LastCycle));

  // working registers
  logic signed [   LevelW-1:0] level_q;
  logic signed [   ValueW-1:0] drift_q;
  logic signed [   ValueW-1:0] p00_q;
  logic signed [   ValueW-1:0] p01_q;
  logic signed [   ValueW-1:0] p11_q;
  logic signed [   ValueW-1:0] p01_old_q;
  logic signed [   ValueW-1:0] sum_p01_q;
  param_t                      param_q;
  logic signed [     FixW-1:0] obs_value_q;
  tod_t                        obs_stamp_q;
  tod_t                        last_stamp_q;
  logic                        last_valid_q;
  logic        [         31:0] interval_q;
  logic signed [   ValueW-1:0] innovation_q;
  logic signed [   ValueW-1:0] variance_q;
  logic                        variance_zero_q;
  logic        [          5:0] norm_shift_q;
  logic        [MantissaW-1:0] mantissa_q;
  logic signed [   ValueW-1:0] recip_q;
  logic signed [   ValueW-1:0] residual_q;
  logic signed [   ValueW-1:0] gain_level_q;
  logic signed [   ValueW-1:0] gain_drift_q;
  logic signed [     FixW-1:0] basis_q;
  logic signed [    TermW-1:0] term_q;

  // interval from the stamps
  logic signed [         48:0] delta_sec_q;
  logic signed [         32:0] delta_ns_q;
  logic signed [         34:0] delta;
  logic        [         31:0] interval;

  logic        [         32:0] whole_seconds;

  always_comb begin
    unique case (delta_sec_q[2:0])
      3'd1: whole_seconds = 33'd1_000_000_000;
      3'd2: whole_seconds = 33'd2_000_000_000;
      3'd3: whole_seconds = 33'd3_000_000_000;
      3'd4: whole_seconds = 33'd4_000_000_000;
      3'd5: whole_seconds = 33'd5_000_000_000;
      default: whole_seconds = '0;
    endcase
  end

  always_comb begin
    delta = $signed({2'b00, whole_seconds}) + 35'(delta_ns_q);
    if (!last_valid_q || delta_sec_q < 0) begin
      interval = '0;
    end else if (delta_sec_q > 49'sd5) begin
      interval = MaxInterval;
    end else if (delta < 0) begin
      interval = '0;
    end else if (delta > $signed({3'b000, MaxInterval})) begin
      interval = MaxInterval;
    end else begin
      interval = delta[31:0];
    end
  end

  // operands of each step
  logic signed [ValueW-1:0] operand_a;
  logic signed [ValueW-1:0] operand_b;
  logic signed [ValueW-1:0] interval_value;
  logic signed [ValueW-1:0] mantissa_value;
  logic signed [ValueW-1:0] r_value;

  assign interval_value = $signed({32'h0, interval_q});
  assign mantissa_value = $signed(ValueW'(mantissa_q));
  assign r_value = $signed({32'h0, param_q.r_obs});

  always_comb begin
    unique case (step_q)
      StepP01Pred: operand_a = interval_value;
      StepLevelPred: operand_a = drift_q;
      StepP00Noise: operand_a = $signed({32'h0, param_q.q_level});
      StepP00Pred: operand_a = interval_value;
      StepP11Pred: operand_a = $signed({32'h0, param_q.q_drift});
      StepResidual0, StepResidual1: operand_a = mantissa_value;
      StepRecip1, StepRecip2: operand_a = recip_q;
      StepGainLevel: operand_a = p00_q;
      StepGainDrift: operand_a = p01_q;
      StepLevelUpd, StepP00Upd: operand_a = gain_level_q;
      default: operand_a = gain_drift_q;
    endcase
    unique case (step_q)
      StepP01Pred: operand_b = p11_q;
      StepP00Pred: operand_b = sum_p01_q;
      StepLevelPred, StepP00Noise, StepP11Pred: operand_b = interval_value;
      StepResidual0, StepResidual1, StepGainLevel, StepGainDrift: operand_b = recip_q;
      StepRecip1, StepRecip2: operand_b = residual_q;
      StepLevelUpd, StepDriftUpd: operand_b = innovation_q;
      StepP11Upd: operand_b = p01_q;
      default: operand_b = r_value;
    endcase
  end

  // right shift of each step's product, negative for a left shift
  logic signed [ShiftW-1:0] shift;
  logic signed [ShiftW-1:0] norm_shift;

  assign norm_shift = $signed({2'b00, norm_shift_q});

  always_comb begin
    unique case (step_q)
      StepP00Noise: shift = 8'sd8;
      StepP11Pred, StepP01Upd: shift = 8'sd16;
      StepResidual0, StepResidual1: shift = 8'sd0;
      StepRecip1, StepRecip2: shift = 8'sd64;
      StepGainLevel: shift = 8'sd32 - norm_shift;
      StepGainDrift: shift = 8'sd54 - norm_shift;
      StepLevelUpd: shift = 8'sd46;
      StepDriftUpd: shift = 8'sd24;
      StepP00Upd: shift = 8'sd38;
      StepP11Upd: shift = 8'sd40;
      default: shift = 8'sd32;
    endcase
  end

  // shared multiplier, rounding constant preloaded on the first pass
  logic                    issue;
  logic        [WideW-1:0] preload;
  logic signed [WideW-1:0] acc;

  assign issue   = running_q && (phase_q < 4'(NumPasses));

  assign preload = (shift > 0) ? WideW'(1) << (shift - 8'sd1) : '0;

  lpt_kalman_mul #(
      .OperandW(ValueW),
      .AccW    (WideW)
  ) u_mul (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .issue_i  (issue),
      .first_i  (phase_q == 4'd0),
      .pass_i   (phase_q[1:0]),
      .a_i      (operand_a),
      .b_i      (operand_b),
      .preload_i(preload),
      .acc_o    (acc)
  );

  // product term: shift, then limit to 64 bits, or 80 for the level correction
  logic signed [WideW-1:0] shifted;
  logic signed [WideW-1:0] residual;
  logic signed [TermW-1:0] term;

  assign residual = $signed({{(WideW - ValueW - 1) {1'b0}}, 1'b1, {ValueW{1'b0}}}) - acc;

  always_comb begin
    if (step_q == StepResidual0 || step_q == StepResidual1) begin
      shifted = residual;
    end else if (shift < 0) begin
      shifted = acc <<< (-shift);
    end else begin
      shifted = acc >>> shift;
    end
    if (step_q == StepLevelUpd) begin
      term = sat_term(shifted, TermW);
    end else begin
      term = sat_term(shifted, ValueW);
    end
  end

  function automatic logic signed [TermW-1:0] sat_term(logic signed [WideW-1:0] value,
                                                       int unsigned width);
    logic high_ones;
    logic high_zeros;
    high_ones  = 1'b1;
    high_zeros = 1'b1;
    for (int b = ValueW - 1; b < WideW; b++) begin
      if (b >= int'(width) - 1) begin
        high_ones  = high_ones & value[b];
        high_zeros = high_zeros & !value[b];
      end
    end
    if (high_ones || high_zeros) begin
      return value[TermW-1:0];
    end else if (value[WideW-1]) begin
      return -(TermW'(1) <<< (width - 1));
    end else begin
      return (TermW'(1) <<< (width - 1)) - TermW'(1);
    end
  endfunction

  function automatic logic signed [ValueW-1:0] sat_value(logic signed [ValueW:0] value);
    if (value[ValueW] != value[ValueW-1]) begin
      return {value[ValueW], {(ValueW - 1) {!value[ValueW]}}};
    end
    return value[ValueW-1:0];
  endfunction

  function automatic logic signed [ValueW-1:0] positive(logic signed [ValueW-1:0] value);
    return value[ValueW-1] ? '0 : value;
  endfunction

  // write-back sums
  logic signed [ValueW-1:0] term_value;
  logic signed [ValueW-1:0] base;
  logic signed [  ValueW:0] sum;
  logic signed [ValueW-1:0] sum_sat;
  logic signed [  LevelW:0] level_sum;
  logic signed [LevelW-1:0] level_sat;

  assign term_value = term_q[ValueW-1:0];

  always_comb begin
    unique case (step_q)
      StepP01Pred: base = p01_q;
      StepP00Noise, StepP00Pred: base = p00_q;
      StepP11Pred, StepP11Upd: base = p11_q;
      StepRecip1, StepRecip2: base = recip_q;
      default: base = drift_q;
    endcase
  end

  assign sum = (step_q == StepP11Upd) ? (ValueW + 1)'(base) - (ValueW + 1)'(term_value)
                                      : (ValueW + 1)'(base) + (ValueW + 1)'(term_value);
  assign sum_sat = sat_value(sum);
  assign level_sum = (LevelW + 1)'(level_q) + (LevelW + 1)'(term_q);
  assign level_sat = (level_sum[LevelW] != level_sum[LevelW-1])
                   ? {level_sum[LevelW], {(LevelW - 1) {!level_sum[LevelW]}}}
                   : level_sum[LevelW-1:0];

  // innovation z x 2^32 - level, rounded to 2^-32 ticks
  logic signed [LevelW:0] innovation_full;
  logic signed [LevelW-16:0] innovation_shifted;
  logic signed [ValueW-1:0] innovation;

  assign innovation_full = $signed(
      {obs_value_q[FixW-1], obs_value_q, 32'h0000_8000}
  ) - (LevelW + 1)'(level_q);
  assign innovation_shifted = (LevelW - 15)'(innovation_full >>> 16);

  always_comb begin
    if (innovation_shifted[LevelW-16:ValueW-1] == '0
        || innovation_shifted[LevelW-16:ValueW-1] == '1) begin
      innovation = innovation_shifted[ValueW-1:0];
    end else begin
      innovation = {innovation_shifted[LevelW-16], {(ValueW - 1) {!innovation_shifted[LevelW-16]}}};
    end
  end

  // innovation variance, its normalizing shift, mantissa and seed
  logic        [     ValueW:0] variance_sum;
  logic signed [   ValueW-1:0] variance;
  logic        [          5:0] msb;
  logic        [MantissaW-1:0] normalized;
  logic        [    SeedW-1:0] seed;

  assign variance_sum = {1'b0, p00_q} + {9'h0, param_q.r_obs, 24'h0};
  assign variance = variance_sum[ValueW:ValueW-1] != 2'b00 ? MaxValue : variance_sum[ValueW-1:0];

  always_comb begin
    msb = '0;
    for (int b = 0; b < ValueW - 1; b++) begin
      if (variance_q[b]) begin
        msb = 6'(b);
      end
    end
  end

  assign normalized = MantissaW'((variance_q[ValueW-2:0] << norm_shift_q) >> 30);

  lpt_kalman_seed u_seed (
      .index_i(mantissa_q[31:24]),
      .seed_o (seed)
  );

  // snapshot of the working level
  logic signed [LevelW-32:0] level_rounded;

  assign level_rounded = $signed(
      {level_q[LevelW-1], level_q[LevelW-1:32]}
  ) + $signed(
      {{(LevelW - 32) {1'b0}}, level_q[RoundBit]}
  );

  always_ff @(posedge clk) begin
    basis_q <= (level_rounded[LevelW-32] != level_rounded[FixW-1])
             ? {level_rounded[LevelW-32], {(FixW - 1) {!level_rounded[LevelW-32]}}}
             : level_rounded[FixW-1:0];
  end

  // load, setup and write-back
  always_ff @(posedge clk) begin
    if (start_i) begin
      obs_value_q <= obs_value_i;
      obs_stamp_q <= obs_stamp_i;
    end

    if (cycle_q == CycleW'(1)) begin
      level_q      <= state_i.level;
      drift_q      <= state_i.drift;
      p00_q        <= state_i.p00;
      p01_q        <= state_i.p01;
      p11_q        <= state_i.p11;
      p01_old_q    <= state_i.p01;
      param_q      <= param_i;
      last_stamp_q <= last_stamp_i;
      last_valid_q <= last_valid_i;
    end

    if (cycle_q == CycleW'(2)) begin
      delta_sec_q <= $signed({1'b0, obs_stamp_q.sec}) - $signed({1'b0, last_stamp_q.sec});
      delta_ns_q  <= $signed({1'b0, obs_stamp_q.ns}) - $signed({1'b0, last_stamp_q.ns});
    end

    if (cycle_q == CycleW'(3)) begin
      interval_q <= interval;
    end

    if (running_q && phase_q == PhaseTerm) begin
      term_q <= term;
    end

    // setup work in the idle phases of the step after each of its inputs
    if (running_q && step_q == StepP11Pred) begin
      unique case (phase_q)
        4'd0: variance_q <= variance;
        4'd1: begin
          norm_shift_q    <= 6'd62 - msb;
          variance_zero_q <= (variance_q == '0);
        end
        4'd2: mantissa_q <= normalized;
        4'd3: recip_q <= $signed(ValueW'({seed, 22'h0}));
        default: ;
      endcase
    end

    if (step_end) begin
      unique case (step_q)
        StepP01Pred:                  p01_q <= sum_sat;
        StepLevelPred: begin
          level_q   <= level_sat;
          sum_p01_q <= sat_value((ValueW + 1)'(p01_old_q) + (ValueW + 1)'(p01_q));
        end
        StepP00Noise: begin
          p00_q        <= sum_sat;
          innovation_q <= innovation;
        end
        StepP00Pred:                  p00_q <= positive(sum_sat);
        StepP11Pred:                  p11_q <= positive(sum_sat);
        StepResidual0, StepResidual1: residual_q <= term_value;
        StepRecip1, StepRecip2:       recip_q <= sum_sat;
        StepGainLevel:                gain_level_q <= (term_value > MaxGain) ? MaxGain : term_value;
        StepGainDrift:                gain_drift_q <= term_value;
        StepLevelUpd:                 if (!variance_zero_q) level_q <= level_sat;
        StepDriftUpd:                 if (!variance_zero_q) drift_q <= sum_sat;
        StepP00Upd:                   if (!variance_zero_q) p00_q <= term_value;
        StepP11Upd:                   if (!variance_zero_q) p11_q <= positive(sum_sat);
        StepP01Upd:                   if (!variance_zero_q) p01_q <= term_value;
        default:                      ;
      endcase
    end
  end

  assign state_o = '{level: level_q, drift: drift_q, p00: p00_q, p01: p01_q, p11: p11_q};
  assign basis_o = basis_q;
  assign interval_o = interval_q;
  assign innovation_o = innovation_q;
  assign stamp_o = obs_stamp_q;

  // assertions
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("update started while another is running");
  a_fixed_length :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> ##(LastCycle) done_o)
  else $error("update did not end after its fixed length");
  a_steps_in_window :
  assert property (@(posedge clk) disable iff (!rst_ni)
    running_q |-> (cycle_q >= CycleW'(SetupCycles)) && (cycle_q < CycleW'(LastCycle)))
  else $error("step outside the update window");
  a_mantissa_normal :
  assert property (@(posedge clk) disable iff (!rst_ni)
    running_q && step_q == StepResidual0 && !variance_zero_q |-> mantissa_q[MantissaW-1])
  else $error("reciprocal operand not normalized");
  a_gain_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    running_q && step_q > StepGainLevel |-> gain_level_q >= 0 && gain_level_q <= MaxGain)
  else $error("level gain outside 0 to 1");

endmodule
