module lpt_kalman_recip #(
    parameter int unsigned OperandW = 63,
    parameter int unsigned RecipW   = 33,
    parameter int unsigned ShiftW   = 6
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [OperandW-1:0] operand_i,
    output logic                valid_o,
    output logic [  RecipW-1:0] recip_o,
    output logic [  ShiftW-1:0] shift_o
);

  localparam int unsigned Latency = 11;

  if (OperandW != 63 || RecipW != 33 || ShiftW != 6) begin : g_width_check
    $error("the iterations are sized for a 63-bit operand");
  end
  localparam int unsigned MantissaW = 33;
  localparam int unsigned SeedW = 10;
  localparam int unsigned CoarseW = 25;
  localparam int unsigned ErrorW = 27;
  localparam int unsigned FirstW = 24;
  localparam int unsigned ResidualW = 40;
  localparam int unsigned FineW = 20;
  localparam int unsigned HalfW = 12;
  localparam int unsigned LowW = 16;

  // valid through the stages
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // operand
  logic [OperandW-1:0] operand_q;

  always_ff @(posedge clk) begin
    operand_q <= operand_i;
  end

  // leading one
  logic [  ShiftW-1:0] msb;
  logic [  ShiftW-1:0] shift_q;
  logic [OperandW-1:0] lead_operand_q;

  always_comb begin
    msb = '0;
    for (int b = 0; b < OperandW; b++) begin
      if (operand_q[b]) begin
        msb = ShiftW'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    shift_q        <= ShiftW'(OperandW - 1) - msb;
    lead_operand_q <= operand_q;
  end

  // mantissa and seed
  logic [          OperandW-1:0] normalized;
  logic [OperandW-MantissaW-1:0] unused_normalized;
  logic [         MantissaW-1:0] mantissa_q;
  logic [             SeedW-1:0] seed;
  logic [             SeedW-1:0] seed_q;
  logic [            ShiftW-1:0] seed_shift_q;

  assign normalized = lead_operand_q << shift_q;
  assign unused_normalized = normalized[OperandW-MantissaW-1:0];

  lpt_kalman_seed u_seed (
      .index_i(normalized[OperandW-2-:8]),
      .seed_o (seed)
  );

  always_ff @(posedge clk) begin
    mantissa_q   <= normalized[OperandW-1-:MantissaW];
    seed_q       <= seed;
    seed_shift_q <= shift_q;
  end

  // step 6, a x r0
  logic [           CoarseW-1:0] coarse;
  logic [        LowW+SeedW-1:0] coarse_low_q;
  logic [CoarseW-LowW+SeedW-1:0] coarse_high_q;
  logic [             SeedW-1:0] seed_s4_q;
  logic [         MantissaW-1:0] mantissa_s4_q;
  logic [            ShiftW-1:0] shift_s4_q;

  assign coarse = mantissa_q[MantissaW-1-:CoarseW];

  always_ff @(posedge clk) begin
    coarse_low_q  <= coarse[LowW-1:0] * seed_q;
    coarse_high_q <= coarse[CoarseW-1:LowW] * seed_q;
    seed_s4_q     <= seed_q;
    mantissa_s4_q <= mantissa_q;
    shift_s4_q    <= seed_shift_q;
  end

  // e1 = 2^34 - a x r0
  localparam int unsigned CoarseProductW = CoarseW + SeedW;
  localparam logic [CoarseProductW-1:0] CoarseOne = CoarseProductW'(1) << (CoarseProductW - 1);

  logic [CoarseProductW-1:0] coarse_product;
  logic signed [ErrorW-1:0] error1_q;
  logic [SeedW-1:0] seed_s5_q;
  logic [MantissaW-1:0] mantissa_s5_q;
  logic [ShiftW-1:0] shift_s5_q;

  assign coarse_product = CoarseProductW'(coarse_low_q) + (CoarseProductW'(coarse_high_q) << LowW);

  always_ff @(posedge clk) begin
    error1_q      <= ErrorW'(CoarseOne - coarse_product);
    seed_s5_q     <= seed_s4_q;
    mantissa_s5_q <= mantissa_s4_q;
    shift_s5_q    <= shift_s4_q;
  end

  // step 7, r0 x e1
  localparam int unsigned ErrorHighW = ErrorW - LowW;

  logic        [    LowW+SeedW-1:0] correct1_low_q;
  logic signed [ErrorHighW+SeedW:0] correct1_high_q;
  logic        [         SeedW-1:0] seed_s6_q;
  logic        [     MantissaW-1:0] mantissa_s6_q;
  logic        [        ShiftW-1:0] shift_s6_q;

  always_ff @(posedge clk) begin
    correct1_low_q  <= error1_q[LowW-1:0] * seed_s5_q;
    correct1_high_q <= $signed(error1_q[ErrorW-1:LowW]) * $signed({1'b0, seed_s5_q});
    seed_s6_q       <= seed_s5_q;
    mantissa_s6_q   <= mantissa_s5_q;
    shift_s6_q      <= shift_s5_q;
  end

  // r1 = r0 x 2^14 + rnd(r0 x e1, 20)
  localparam int unsigned CorrectW = ErrorW + SeedW + 1;
  localparam int unsigned FirstShift = 20;

  logic signed [CorrectW-1:0] correct1;
  logic [FirstW-1:0] first_q;
  logic [MantissaW-1:0] mantissa_s7_q;
  logic [ShiftW-1:0] shift_s7_q;

  assign correct1 = $signed(
      CorrectW'(correct1_low_q)
  ) + (CorrectW'(correct1_high_q) <<< LowW) + CorrectW'(1 << (FirstShift - 1));

  always_ff @(posedge clk) begin
    first_q       <= (FirstW'(seed_s6_q) << (FirstW - SeedW)) + FirstW'(correct1 >>> FirstShift);
    mantissa_s7_q <= mantissa_s6_q;
    shift_s7_q    <= shift_s6_q;
  end

  // step 8, x x r1, only the low bits of which differ from 2^56
  localparam int unsigned MantissaLowW = LowW;
  localparam int unsigned MantissaHighW = MantissaW - LowW;

  logic [MantissaLowW+HalfW-1:0] residual_ll_q;
  logic [MantissaLowW+HalfW-1:0] residual_lh_q;
  logic [MantissaHighW+HalfW-1:0] residual_hl_q;
  logic [MantissaHighW+HalfW-1:0] residual_hh_q;
  logic [FirstW-1:0] first_s8_q;
  logic [ShiftW-1:0] shift_s8_q;

  always_ff @(posedge clk) begin
    residual_ll_q <= mantissa_s7_q[LowW-1:0] * first_q[HalfW-1:0];
    residual_lh_q <= mantissa_s7_q[LowW-1:0] * first_q[FirstW-1:HalfW];
    residual_hl_q <= mantissa_s7_q[MantissaW-1:LowW] * first_q[HalfW-1:0];
    residual_hh_q <= mantissa_s7_q[MantissaW-1:LowW] * first_q[FirstW-1:HalfW];
    first_s8_q    <= first_q;
    shift_s8_q    <= shift_s7_q;
  end

  // e2 = floor((2^56 - x x r1) / 2^20)
  logic [ResidualW-1:0] residual_product;
  logic [ResidualW-1:0] residual;
  logic [ResidualW-FineW-1:0] unused_residual;
  logic signed [FineW-1:0] error2_q;
  logic [FirstW-1:0] first_s9_q;
  logic [ShiftW-1:0] shift_s9_q;

  assign residual_product = ResidualW'(residual_ll_q)
                          + (ResidualW'(residual_lh_q) << HalfW)
                          + (ResidualW'(residual_hl_q) << LowW)
                          + (ResidualW'(residual_hh_q) << (LowW + HalfW));
  assign residual = '0 - residual_product;
  assign unused_residual = residual[ResidualW-FineW-1:0];

  always_ff @(posedge clk) begin
    error2_q   <= $signed(residual[ResidualW-1-:FineW]);
    first_s9_q <= first_s8_q;
    shift_s9_q <= shift_s8_q;
  end

  // step 9, r1 x e2
  localparam int unsigned CorrectLowW = HalfW + FineW + 1;

  logic signed [CorrectLowW-1:0] correct2_low_q;
  logic signed [CorrectLowW-1:0] correct2_high_q;
  logic        [     FirstW-1:0] first_s10_q;
  logic        [     ShiftW-1:0] shift_s10_q;

  always_ff @(posedge clk) begin
    correct2_low_q  <= $signed({1'b0, first_s9_q[HalfW-1:0]}) * error2_q;
    correct2_high_q <= $signed({1'b0, first_s9_q[FirstW-1:HalfW]}) * error2_q;
    first_s10_q     <= first_s9_q;
    shift_s10_q     <= shift_s9_q;
  end

  // r2 = r1 x 2^8 + rnd(r1 x e2, 28)
  localparam int unsigned Correct2W = FirstW + FineW + 1;
  localparam int unsigned FineShift = 28;

  logic signed [Correct2W-1:0] correct2;
  logic [RecipW-1:0] recip_q;
  logic [ShiftW-1:0] shift_out_q;

  assign correct2 = Correct2W'(correct2_low_q)
                  + (Correct2W'(correct2_high_q) <<< HalfW)
                  + Correct2W'(1 << (FineShift - 1));

  always_ff @(posedge clk) begin
    recip_q <= (RecipW'(first_s10_q) << (RecipW - FirstW - 1)) + RecipW'(correct2 >>> FineShift);
    shift_out_q <= shift_s10_q;
  end

  assign recip_o = recip_q;
  assign shift_o = shift_out_q;

  // assertions
  a_mantissa_normal :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_q[2] && mantissa_q != '0 |-> mantissa_q[MantissaW-1])
  else $error("reciprocal operand not normalized");
  a_first_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_q[6] && mantissa_s7_q[MantissaW-1] |-> first_q[FirstW-1] || first_q[FirstW-2])
  else $error("first iteration out of its range");
  a_recip_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_q[9] && first_s10_q[FirstW-1] |=> recip_q[RecipW-1] || recip_q[RecipW-2])
  else $error("reciprocal out of its range");

endmodule
