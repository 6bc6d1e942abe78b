module lpt_kalman_mul #(
    parameter int unsigned OperandW = 64,
    parameter int unsigned ProductW = 128
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [OperandW-1:0] a_i,
    input  logic signed [OperandW-1:0] b_i,
    input  logic signed [OperandW-1:0] addend_i,
    output logic                       valid_o,
    output logic signed [ProductW-1:0] product_o
);

  localparam int unsigned LimbW = 16;
  localparam int unsigned NumLimbs = OperandW / LimbW;
  localparam int unsigned PartW = 2 * (LimbW + 1);
  localparam int unsigned RowW = PartW + (NumLimbs - 1) * LimbW;
  localparam int unsigned PairW = RowW + LimbW;
  localparam int unsigned Latency = 5;

  if (OperandW != 4 * LimbW) begin : g_width_check
    $error("the multiplier adds four rows of 16-bit limbs");
  end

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

  // operands
  logic signed [OperandW-1:0] a_q;
  logic signed [OperandW-1:0] b_q;
  logic signed [OperandW-1:0] addend_q;

  always_ff @(posedge clk) begin
    a_q      <= a_i;
    b_q      <= b_i;
    addend_q <= addend_i;
  end

  // limbs, the top one signed and the others zero-extended
  logic signed [LimbW:0] limb_a[NumLimbs];
  logic signed [LimbW:0] limb_b[NumLimbs];

  always_comb begin
    for (int i = 0; i < NumLimbs; i++) begin
      if (i == NumLimbs - 1) begin
        limb_a[i] = {a_q[OperandW-1], a_q[i*LimbW+:LimbW]};
        limb_b[i] = {b_q[OperandW-1], b_q[i*LimbW+:LimbW]};
      end else begin
        limb_a[i] = {1'b0, a_q[i*LimbW+:LimbW]};
        limb_b[i] = {1'b0, b_q[i*LimbW+:LimbW]};
      end
    end
  end

  // partial products
  logic signed [   PartW-1:0] part_q        [NumLimbs][NumLimbs];
  logic signed [OperandW-1:0] part_addend_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumLimbs; i++) begin
      for (int j = 0; j < NumLimbs; j++) begin
        part_q[i][j] <= limb_a[i] * limb_b[j];
      end
    end
    part_addend_q <= addend_q;
  end

  // one row per limb of a
  logic signed [    RowW-1:0] row          [NumLimbs];
  logic signed [    RowW-1:0] row_q        [NumLimbs];
  logic signed [OperandW-1:0] row_addend_q;

  always_comb begin
    for (int i = 0; i < NumLimbs; i++) begin
      row[i] = '0;
      for (int j = 0; j < NumLimbs; j++) begin
        row[i] = row[i] + (RowW'(part_q[i][j]) <<< (j * LimbW));
      end
    end
  end

  always_ff @(posedge clk) begin
    row_q        <= row;
    row_addend_q <= part_addend_q;
  end

  // rows in pairs, the addend with the low pair
  logic signed [PairW-1:0] pair_low_q;
  logic signed [PairW-1:0] pair_high_q;

  always_ff @(posedge clk) begin
    pair_low_q  <= PairW'(row_q[0]) + (PairW'(row_q[1]) <<< LimbW) + PairW'(row_addend_q);
    pair_high_q <= PairW'(row_q[2]) + (PairW'(row_q[3]) <<< LimbW);
  end

  // sum of the pairs
  logic signed [ProductW-1:0] product_q;

  always_ff @(posedge clk) begin
    product_q <= ProductW'(pair_low_q) + (ProductW'(pair_high_q) <<< (2 * LimbW));
  end

  assign product_o = product_q;

  // assertions
  a_product_exact :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> ##(Latency) product_o == $past(
      ProductW'(a_i) * ProductW'(b_i) + ProductW'(addend_i), Latency
  ))
  else $error("product differs from the exact sum");

endmodule
