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
  localparam int unsigned RecipW = 33;
  localparam int unsigned NormShiftW = 6;
  localparam int unsigned ShiftW = 8;
  localparam int unsigned CycleW = 6;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned RecipLatency = 11;
  localparam int unsigned LastCycle = 47;
  localparam logic signed [ValueW-1:0] MaxValue = {1'b0, {(ValueW - 1) {1'b1}}};
  localparam logic signed [ValueW-1:0] MaxGain = ValueW'(64'h4000_0000_0000_0000);
  localparam logic [31:0] MaxInterval = '1;
  localparam int unsigned RoundBit = 31;

  typedef enum logic [3:0] {
    StepNone,
    StepP01Pred,
    StepLevelPred,
    StepP00Noise,
    StepP00Pred,
    StepP11Pred,
    StepGainLevel,
    StepGainDrift,
    StepLevelUpd,
    StepDriftUpd,
    StepP00Upd,
    StepP01Upd,
    StepP11Upd
  } step_e;

  // issue cycles, counted from the start cycle
  localparam logic [CycleW-1:0] CycleLoad = 6'd1;
  localparam logic [CycleW-1:0] CycleDelta = 6'd2;
  localparam logic [CycleW-1:0] CycleInterval = 6'd3;
  localparam logic [CycleW-1:0] CycleP01Pred = 6'd4;
  localparam logic [CycleW-1:0] CycleLevelPred = 6'd5;
  localparam logic [CycleW-1:0] CycleP00Noise = 6'd6;
  localparam logic [CycleW-1:0] CycleP11Pred = 6'd7;
  localparam logic [CycleW-1:0] CycleSum = CycleP01Pred + 6'(MulLatency + 2);
  localparam logic [CycleW-1:0] CycleP00Pred = CycleSum + 6'd1;
  localparam logic [CycleW-1:0] CycleInnovation = CycleLevelPred + 6'(MulLatency + 2);
  localparam logic [CycleW-1:0] CycleVariance = CycleP00Pred + 6'(MulLatency + 2);
  localparam logic [CycleW-1:0] CycleGainLevel = CycleVariance + 6'(RecipLatency);
  localparam logic [CycleW-1:0] CycleGainDrift = CycleGainLevel + 6'd1;
  localparam logic [CycleW-1:0] CycleLevelUpd = CycleGainLevel + 6'(MulLatency + 1);
  localparam logic [CycleW-1:0] CycleDriftUpd = CycleLevelUpd + 6'd1;
  localparam logic [CycleW-1:0] CycleP00Upd = CycleLevelUpd + 6'd2;
  localparam logic [CycleW-1:0] CycleP01Upd = CycleLevelUpd + 6'd3;
  localparam logic [CycleW-1:0] CycleP11Upd = CycleLevelUpd + 6'd4;

  if (CycleP11Upd + 6'(MulLatency + 2) != CycleW'(LastCycle)) begin : g_length_check
    $error("the schedule does not end in the last cycle of the update");
  end

  // sequence
  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (start_i) begin
      cycle_q <= CycleW'(1);
    end else if (cycle_q == CycleW'(LastCycle)) begin
      cycle_q <= '0;
    end else if (cycle_q != '0) begin
      cycle_q <= cycle_q + CycleW'(1);
    end
  end

  assign busy_o = (cycle_q != '0);
  assign done_o = (cycle_q == CycleW'(LastCycle));

  // working registers
  logic signed [    LevelW-1:0] level_q;
  logic signed [    ValueW-1:0] drift_q;
  logic signed [    ValueW-1:0] p00_q;
  logic signed [    ValueW-1:0] p01_q;
  logic signed [    ValueW-1:0] p11_q;
  logic signed [    ValueW-1:0] p01_old_q;
  logic signed [    ValueW-1:0] sum_p01_q;
  param_t                       param_q;
  logic signed [      FixW-1:0] obs_value_q;
  tod_t                         obs_stamp_q;
  tod_t                         last_stamp_q;
  logic                         last_valid_q;
  logic        [          31:0] interval_q;
  logic signed [    ValueW-1:0] innovation_q;
  logic                         variance_zero_q;
  logic        [NormShiftW-1:0] norm_shift_q;
  logic signed [    ValueW-1:0] recip_q;
  logic signed [    ValueW-1:0] gain_level_q;
  logic signed [    ValueW-1:0] gain_drift_q;
  logic signed [      FixW-1:0] basis_q;

  // interval from the stamps
  logic signed [          48:0] delta_sec_q;
  logic signed [          32:0] delta_ns_q;
  logic signed [          34:0] delta;
  logic        [          31:0] interval;
  logic        [          32:0] whole_seconds;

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

  // the reciprocal's output changes every cycle, so the level gain takes it
  // straight from the unit and the drift gain from the copy taken then
  logic                   recip_valid;
  logic  [    RecipW-1:0] recip;
  logic  [NormShiftW-1:0] recip_norm_shift;

  // product issued this cycle
  step_e                  issue_step;

  always_comb begin
    unique case (cycle_q)
      CycleP01Pred: issue_step = StepP01Pred;
      CycleLevelPred: issue_step = StepLevelPred;
      CycleP00Noise: issue_step = StepP00Noise;
      CycleP11Pred: issue_step = StepP11Pred;
      CycleP00Pred: issue_step = StepP00Pred;
      CycleGainLevel: issue_step = StepGainLevel;
      CycleGainDrift: issue_step = StepGainDrift;
      CycleLevelUpd: issue_step = StepLevelUpd;
      CycleDriftUpd: issue_step = StepDriftUpd;
      CycleP00Upd: issue_step = StepP00Upd;
      CycleP01Upd: issue_step = StepP01Upd;
      CycleP11Upd: issue_step = StepP11Upd;
      default: issue_step = StepNone;
    endcase
  end

  // operands
  logic signed [ValueW-1:0] operand_a;
  logic signed [ValueW-1:0] operand_b;
  logic signed [ValueW-1:0] interval_value;
  logic signed [ValueW-1:0] r_value;

  assign interval_value = $signed({32'h0, interval_q});
  assign r_value = $signed({32'h0, param_q.r_obs});

  always_comb begin
    unique case (issue_step)
      StepP01Pred, StepP00Pred: operand_a = interval_value;
      StepLevelPred: operand_a = drift_q;
      StepP00Noise: operand_a = $signed({32'h0, param_q.q_level});
      StepP11Pred: operand_a = $signed({32'h0, param_q.q_drift});
      StepGainLevel: operand_a = p00_q;
      StepGainDrift: operand_a = p01_q;
      StepLevelUpd, StepP00Upd: operand_a = gain_level_q;
      default: operand_a = gain_drift_q;
    endcase
    unique case (issue_step)
      StepP01Pred: operand_b = p11_q;
      StepP00Pred: operand_b = sum_p01_q;
      StepLevelPred, StepP00Noise, StepP11Pred: operand_b = interval_value;
      StepGainLevel: operand_b = $signed(ValueW'(recip));
      StepGainDrift: operand_b = recip_q;
      StepLevelUpd, StepDriftUpd: operand_b = innovation_q;
      StepP11Upd: operand_b = p01_q;
      default: operand_b = r_value;
    endcase
  end

  // right shift of each product, negative for a left shift
  function automatic logic signed [ShiftW-1:0] step_shift(step_e step,
                                                          logic [NormShiftW-1:0] norm_shift);
    unique case (step)
      StepP00Noise: return 8'sd8;
      StepP11Pred, StepP01Upd: return 8'sd16;
      StepGainLevel: return 8'sd32 - $signed({2'b00, norm_shift});
      StepGainDrift: return 8'sd54 - $signed({2'b00, norm_shift});
      StepLevelUpd: return 8'sd46;
      StepDriftUpd: return 8'sd24;
      StepP00Upd: return 8'sd38;
      StepP11Upd: return 8'sd40;
      default: return 8'sd32;
    endcase
  endfunction

  logic signed [    ShiftW-1:0] issue_shift;
  logic signed [    ValueW-1:0] round_addend;
  logic        [NormShiftW-1:0] issue_norm_shift;

  assign issue_norm_shift = (issue_step == StepGainLevel) ? recip_norm_shift : norm_shift_q;
  assign issue_shift = step_shift(issue_step, issue_norm_shift);
  assign round_addend = (issue_shift > 0) ? ValueW'(1) << (issue_shift - 8'sd1) : '0;

  // shared multiplier
  logic                    product_valid;
  logic signed [WideW-1:0] product;

  lpt_kalman_mul #(
      .OperandW(ValueW),
      .ProductW(WideW)
  ) u_mul (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .valid_i  (issue_step != StepNone),
      .a_i      (operand_a),
      .b_i      (operand_b),
      .addend_i (round_addend),
      .valid_o  (product_valid),
      .product_o(product)
  );

  // step and shift of each product in flight
  step_e                    flight_step_q [MulLatency];
  logic signed [ShiftW-1:0] flight_shift_q[MulLatency];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MulLatency; i++) begin
        flight_step_q[i] <= StepNone;
      end
    end else begin
      flight_step_q[0] <= issue_step;
      for (int i = 1; i < MulLatency; i++) begin
        flight_step_q[i] <= flight_step_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    flight_shift_q[0] <= issue_shift;
    for (int i = 1; i < MulLatency; i++) begin
      flight_shift_q[i] <= flight_shift_q[i-1];
    end
  end

  // product to term: shift, then limit to 64 bits, or 80 for the level correction
  step_e                    term_step;
  logic signed [ShiftW-1:0] term_shift;
  logic signed [ WideW-1:0] shifted;
  logic signed [ TermW-1:0] term;
  logic signed [ValueW-1:0] term_low;
  step_e                    term_step_q;
  logic signed [ TermW-1:0] term_q;

  assign term_step  = flight_step_q[MulLatency-1];
  assign term_shift = flight_shift_q[MulLatency-1];

  always_comb begin
    if (term_shift < 0) begin
      shifted = product <<< (-term_shift);
    end else begin
      shifted = product >>> term_shift;
    end
    if (term_step == StepLevelUpd) begin
      term = sat_term(shifted, TermW);
    end else begin
      term = sat_term(shifted, ValueW);
    end
  end

  assign term_low = term[ValueW-1:0];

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

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      term_step_q <= StepNone;
    end else if (term_step == StepGainLevel || term_step == StepGainDrift) begin
      term_step_q <= StepNone;
    end else begin
      term_step_q <= term_step;
    end
  end

  always_ff @(posedge clk) begin
    term_q <= term;
    if (term_step == StepGainLevel) begin
      gain_level_q <= variance_zero_q ? '0 : (term_low > MaxGain) ? MaxGain : term_low;
    end
    if (term_step == StepGainDrift) begin
      gain_drift_q <= variance_zero_q ? '0 : term_low;
    end
  end

  // write-back sums
  logic signed [ValueW-1:0] term_value;
  logic signed [ValueW-1:0] base;
  logic signed [  ValueW:0] sum;
  logic signed [ValueW-1:0] sum_sat;
  logic signed [  LevelW:0] level_sum;
  logic signed [LevelW-1:0] level_sat;

  assign term_value = term_q[ValueW-1:0];

  always_comb begin
    unique case (term_step_q)
      StepP01Pred: base = p01_q;
      StepP00Noise, StepP00Pred: base = p00_q;
      StepP11Pred, StepP11Upd: base = p11_q;
      default: base = drift_q;
    endcase
  end

  assign sum = (term_step_q == StepP11Upd) ? (ValueW + 1)'(base) - (ValueW + 1)'(term_value)
                                           : (ValueW + 1)'(base) + (ValueW + 1)'(term_value);
  assign sum_sat = sat_value(sum);
  assign level_sum = (LevelW + 1)'(level_q) + (LevelW + 1)'(term_q);
  assign level_sat = (level_sum[LevelW] != level_sum[LevelW-1])
                   ? {level_sum[LevelW], {(LevelW - 1) {!level_sum[LevelW]}}}
                   : level_sum[LevelW-1:0];

  // innovation z x 2^32 - level, rounded to 2^-32 ticks
  logic signed [   LevelW:0] innovation_full;
  logic signed [LevelW-16:0] innovation_shifted;
  logic signed [ ValueW-1:0] innovation;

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

  // innovation variance and its reciprocal
  logic [ValueW:0] variance_sum;
  logic signed [ValueW-1:0] variance;
  assign variance_sum = {1'b0, p00_q} + {9'h0, param_q.r_obs, 24'h0};
  assign variance = variance_sum[ValueW:ValueW-1] != 2'b00 ? MaxValue : variance_sum[ValueW-1:0];

  lpt_kalman_recip #(
      .OperandW(ValueW - 1),
      .RecipW  (RecipW),
      .ShiftW  (NormShiftW)
  ) u_recip (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .valid_i  (cycle_q == CycleVariance),
      .operand_i(variance[ValueW-2:0]),
      .valid_o  (recip_valid),
      .recip_o  (recip),
      .shift_o  (recip_norm_shift)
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

    if (cycle_q == CycleLoad) begin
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

    if (cycle_q == CycleDelta) begin
      delta_sec_q <= $signed({1'b0, obs_stamp_q.sec}) - $signed({1'b0, last_stamp_q.sec});
      delta_ns_q  <= $signed({1'b0, obs_stamp_q.ns}) - $signed({1'b0, last_stamp_q.ns});
    end

    if (cycle_q == CycleInterval) begin
      interval_q <= interval;
    end

    if (cycle_q == CycleSum) begin
      sum_p01_q <= sat_value((ValueW + 1)'(p01_old_q) + (ValueW + 1)'(p01_q));
    end

    if (cycle_q == CycleInnovation) begin
      innovation_q <= innovation;
    end

    if (cycle_q == CycleVariance) begin
      variance_zero_q <= (variance == '0);
    end

    if (cycle_q == CycleGainLevel) begin
      recip_q      <= $signed(ValueW'(recip));
      norm_shift_q <= recip_norm_shift;
    end

    unique case (term_step_q)
      StepP01Pred:   p01_q <= sum_sat;
      StepLevelPred: level_q <= level_sat;
      StepP00Noise:  p00_q <= sum_sat;
      StepP00Pred:   p00_q <= positive(sum_sat);
      StepP11Pred:   p11_q <= positive(sum_sat);
      StepLevelUpd:  if (!variance_zero_q) level_q <= level_sat;
      StepDriftUpd:  if (!variance_zero_q) drift_q <= sum_sat;
      StepP00Upd:    if (!variance_zero_q) p00_q <= term_value;
      StepP11Upd:    if (!variance_zero_q) p11_q <= positive(sum_sat);
      StepP01Upd:    if (!variance_zero_q) p01_q <= term_value;
      default:       ;
    endcase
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
  a_product_on_time :
  assert property (@(posedge clk) disable iff (!rst_ni) term_step != StepNone |-> product_valid)
  else $error("product missing in its term cycle");
  a_recip_on_time :
  assert property (@(posedge clk) disable iff (!rst_ni) cycle_q == CycleGainLevel |-> recip_valid)
  else $error("reciprocal missing when the gains issue");
  a_products_in_window :
  assert property (@(posedge clk) disable iff (!rst_ni)
    issue_step != StepNone |-> cycle_q >= CycleP01Pred && cycle_q <= CycleP11Upd)
  else $error("product issued outside the update");
  a_gain_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cycle_q > CycleLevelUpd |-> gain_level_q >= 0 && gain_level_q <= MaxGain)
  else $error("level gain outside 0 to 1");

endmodule
