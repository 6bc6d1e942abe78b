module lpt_kalman_mul #(
    parameter int unsigned OperandW = 64,
    parameter int unsigned AccW     = 128
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       issue_i,
    input  logic                       first_i,
    input  logic        [         1:0] pass_i,
    input  logic signed [OperandW-1:0] a_i,
    input  logic signed [OperandW-1:0] b_i,
    input  logic        [    AccW-1:0] preload_i,
    output logic signed [    AccW-1:0] acc_o
);

  localparam int unsigned LimbW = OperandW / 2;
  localparam int unsigned PartW = LimbW + 1;
  localparam int unsigned HalfW = LimbW / 2;
  localparam int unsigned TopW = PartW - HalfW;
  localparam int unsigned ProductW = 2 * PartW;

  // pass 0 low x low, 1 low x high, 2 high x low, 3 high x high
  logic signed [PartW-1:0] limb_a;
  logic signed [PartW-1:0] limb_b;

  always_comb begin
    if (pass_i[1]) begin
      limb_a = {a_i[OperandW-1], a_i[OperandW-1:LimbW]};
    end else begin
      limb_a = {1'b0, a_i[LimbW-1:0]};
    end
    if (pass_i[0]) begin
      limb_b = {b_i[OperandW-1], b_i[OperandW-1:LimbW]};
    end else begin
      limb_b = {1'b0, b_i[LimbW-1:0]};
    end
  end

  // issue register
  logic                    issue_q;
  logic                    first_q;
  logic        [      1:0] pass_q;
  logic signed [PartW-1:0] limb_a_q;
  logic signed [PartW-1:0] limb_b_q;
  logic        [ AccW-1:0] preload_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue_i;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_i) begin
      first_q   <= first_i;
      pass_q    <= pass_i;
      limb_a_q  <= limb_a;
      limb_b_q  <= limb_b;
      preload_q <= preload_i;
    end
  end

  // stage 1, four partial products of at most 17 x 17 bits
  logic signed [   TopW-1:0] a_high;
  logic signed [   TopW-1:0] b_high;
  logic signed [    HalfW:0] a_low;
  logic signed [    HalfW:0] b_low;
  logic signed [ 2*TopW-1:0] part_hh;
  logic signed [ 2*TopW-1:0] part_hl;
  logic signed [ 2*TopW-1:0] part_lh;
  logic        [2*HalfW-1:0] part_ll;

  assign a_high = limb_a_q[PartW-1:HalfW];
  assign b_high = limb_b_q[PartW-1:HalfW];
  assign a_low  = {1'b0, limb_a_q[HalfW-1:0]};
  assign b_low  = {1'b0, limb_b_q[HalfW-1:0]};

  logic                      stage1_q;
  logic                      stage1_first_q;
  logic        [        1:0] stage1_pass_q;
  logic        [   AccW-1:0] stage1_preload_q;
  logic signed [ 2*TopW-1:0] part_hh_q;
  logic signed [ 2*TopW-1:0] part_hl_q;
  logic signed [ 2*TopW-1:0] part_lh_q;
  logic        [2*HalfW-1:0] part_ll_q;

  assign part_hh = a_high * b_high;
  assign part_hl = a_high * b_low;
  assign part_lh = a_low * b_high;
  assign part_ll = limb_a_q[HalfW-1:0] * limb_b_q[HalfW-1:0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= issue_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      stage1_first_q   <= first_q;
      stage1_pass_q    <= pass_q;
      stage1_preload_q <= preload_q;
      part_hh_q        <= part_hh;
      part_hl_q        <= part_hl;
      part_lh_q        <= part_lh;
      part_ll_q        <= part_ll;
    end
  end

  // stage 2, sum of the partial products
  logic signed [ProductW-1:0] product;

  assign product = (ProductW'(part_hh_q) <<< (2 * HalfW))
                 + (ProductW'(part_hl_q) <<< HalfW)
                 + (ProductW'(part_lh_q) <<< HalfW)
                 + ProductW'($signed(
      {1'b0, part_ll_q}
  ));

  logic                       stage2_q;
  logic                       stage2_first_q;
  logic        [         1:0] stage2_pass_q;
  logic        [    AccW-1:0] stage2_preload_q;
  logic signed [ProductW-1:0] product_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_q <= 1'b0;
    end else begin
      stage2_q <= stage1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_q) begin
      stage2_first_q   <= stage1_first_q;
      stage2_pass_q    <= stage1_pass_q;
      stage2_preload_q <= stage1_preload_q;
      product_q        <= product;
    end
  end

  // stage 3, accumulate at the weight of the pass
  logic signed [AccW-1:0] weighted;
  logic signed [AccW-1:0] acc_q;

  always_comb begin
    unique case (stage2_pass_q)
      2'd0: weighted = AccW'(product_q);
      2'd3: weighted = AccW'(product_q) <<< (2 * LimbW);
      default: weighted = AccW'(product_q) <<< LimbW;
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage2_q) begin
      acc_q <= (stage2_first_q ? $signed(stage2_preload_q) : acc_q) + weighted;
    end
  end

  assign acc_o = acc_q;

  // assertions
  a_first_on_pass_zero :
  assert property (@(posedge clk) disable iff (!rst_ni) issue_i && first_i |-> pass_i == 2'd0)
  else $error("product started on a later pass");

endmodule
