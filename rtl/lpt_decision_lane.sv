module lpt_decision_lane
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    localparam int unsigned TermW = 56,
    localparam int unsigned MidW = PriceW + 1
) (
    input logic clk,
    input logic rst_ni,

    // decision cycle d
    input logic                     eval_i,
    input logic                     block_i,
    input logic                     obs_ok_i,
    input logic        [IndexW-1:0] index_sel_i,
    input book_t                    book_i,
    input logic signed [  FixW-1:0] basis_i,

    // resolved index of the contract in d + 2
    input logic [AccW-1:0] index_value_i,

    // configuration, each read in its own stage
    input logic signed [  FixW-1:0] buy_thr_i,
    input logic signed [  FixW-1:0] sell_thr_i,
    input logic        [       5:0] shift_i,
    input logic signed [  FixW-1:0] hyst_i,
    input logic signed [RatioW-1:0] ratio_i,
    input logic signed [PriceW-1:0] aggr_i,
    input logic        [ SizeW-1:0] clip_i,

    // d + 5
    output logic                    obs_ok_o,
    output logic signed [ MidW-1:0] mid_o,
    output logic signed [TermW-1:0] term_o,

    // d + 6
    output logic                         eval_o,
    output logic                         block_o,
    output logic                         buy_fire_o,
    output logic                         buy_rearm_o,
    output logic                         sell_fire_o,
    output logic                         sell_rearm_o,
    output logic        [    IndexW-1:0] index_sel_o,
    output book_t                        book_o,
    output logic signed [      FixW-1:0] basis_o,
    output logic signed [IndexTermW-1:0] index_term_o,
    output logic signed [      FixW-1:0] fair_o,
    output logic signed [    PriceW-1:0] buy_price_o,
    output logic signed [    PriceW-1:0] sell_price_o,
    output logic        [     SizeW-1:0] buy_qty_o,
    output logic        [     SizeW-1:0] sell_qty_o
);

  localparam int unsigned NumIndices = Cfg.NumIndices;
  localparam int unsigned BoundW = 67;
  localparam int unsigned QW = 66;
  localparam int unsigned XW = 48;
  localparam int unsigned ProductW = XW + RatioW;
  localparam int unsigned ShiftedW = PriceW + 16;
  localparam int unsigned LowW = 34;
  localparam int unsigned HighW = BoundW - LowW;

  // The bounds are 67-bit sums of up to three terms, which miss the clock in
  // one stage at the slow corner. Each is compressed to two terms, added below
  // bit LowW in one stage and above it in the next.
  typedef struct packed {
    logic [HighW-1:0] high_a;
    logic [HighW-1:0] high_b;
    logic [LowW:0]    low;
  } split_t;

  function automatic split_t split_sum(logic [BoundW-1:0] a, logic [BoundW-1:0] b, logic carry_in);
    split_t result;
    result.high_a = a[BoundW-1:LowW];
    result.high_b = b[BoundW-1:LowW];
    result.low = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]} + (LowW + 1)'(carry_in);
    return result;
  endfunction

  function automatic logic signed [BoundW-1:0] split_high(split_t part);
    logic [HighW-1:0] high;
    high = part.high_a + part.high_b + HighW'(part.low[LowW]);
    return {high, part.low[LowW-1:0]};
  endfunction

  // a - b
  function automatic split_t split_sub(logic signed [BoundW-1:0] a, logic signed [BoundW-1:0] b);
    return split_sum(a, ~b, 1'b1);
  endfunction

  // a + b - c, or a - b - c with negate_b, through one carry-save row
  function automatic split_t split_three(logic signed [BoundW-1:0] a, logic signed [BoundW-1:0] b,
                                         logic signed [BoundW-1:0] c, logic negate_b);
    logic [BoundW-1:0] b_term;
    logic [BoundW-1:0] c_term;
    logic [BoundW-1:0] sum;
    logic [BoundW-1:0] carry;
    b_term = negate_b ? ~b : b;
    c_term = ~c;
    sum = a ^ b_term ^ c_term;
    carry = {
      (a[BoundW-2:0] & b_term[BoundW-2:0]) | (a[BoundW-2:0] & c_term[BoundW-2:0])
             | (b_term[BoundW-2:0] & c_term[BoundW-2:0]),
      negate_b
    };
    return split_sum(sum, carry, 1'b1);
  endfunction

  localparam int unsigned Depth = 6;

  localparam logic signed [BoundW-1:0] FixMax = BoundW'({1'b0, {(FixW - 1) {1'b1}}});
  localparam logic signed [BoundW-1:0] FixMin = -FixMax - 1;

  // control pipeline, index d + 1 .. d + 6
  logic [  Depth:1] eval_q;
  logic [  Depth:1] block_q;
  logic [Depth-1:1] obs_ok_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q   <= '0;
      block_q  <= '0;
      obs_ok_q <= '0;
    end else begin
      eval_q   <= {eval_q[Depth-1:1], eval_i};
      block_q  <= {block_q[Depth-1:1], block_i};
      obs_ok_q <= {obs_ok_q[Depth-2:1], obs_ok_i};
    end
  end

  // data carried along
  book_t [Depth:1] book_q;
  logic [Depth:1][FixW-1:0] basis_q;
  logic [Depth:1][IndexW-1:0] index_sel_q;

  always_ff @(posedge clk) begin
    book_q <= {book_q[Depth-1:1], book_i};
    basis_q <= {basis_q[Depth-1:1], basis_i};
    index_sel_q <= {index_sel_q[Depth-1:1], index_sel_i};
  end

  // stage 1: touch prices against the thresholds
  logic signed [ShiftedW-1:0] ask_shifted;
  logic signed [ShiftedW-1:0] bid_shifted;
  logic signed [QW-1:0] buy_fire_q2;
  logic signed [QW-1:0] sell_fire_q2;

  assign ask_shifted = {book_q[1].ask_px, 16'h0000};
  assign bid_shifted = {book_q[1].bid_px, 16'h0000};

  always_ff @(posedge clk) begin
    buy_fire_q2  <= QW'(buy_thr_i) + QW'(ask_shifted);
    sell_fire_q2 <= QW'(bid_shifted) - QW'(sell_thr_i);
  end

  // stage 2: index select, shift and saturation, bounds against the basis
  logic signed [AccW-1:0] index_selected;
  logic signed [AccW-1:0] index_shifted;
  logic index_fits;
  logic signed [XW-1:0] x_q3;
  split_t buy_rearm_part_q3;
  split_t sell_rearm_part_q3;
  split_t buy_rearm_bound_part_q3;
  split_t sell_rearm_bound_part_q3;
  split_t buy_fire_part_q3;
  split_t sell_fire_part_q3;
  logic buy_fire_low_q3;
  logic buy_fire_high_q3;
  logic sell_fire_low_q3;
  logic sell_fire_high_q3;

  assign index_selected = index_value_i;

  assign index_shifted = index_selected >>> shift_i;
  assign index_fits = (index_shifted[AccW-1:XW-1] == '0) || (index_shifted[AccW-1:XW-1] == '1);

  always_ff @(posedge clk) begin
    if (index_fits) begin
      x_q3 <= index_shifted[XW-1:0];
    end else begin
      x_q3 <= {index_shifted[AccW-1], {(XW - 1) {!index_shifted[AccW-1]}}};
    end
    buy_rearm_part_q3 <= split_sub(BoundW'(buy_fire_q2), BoundW'(hyst_i));
    sell_rearm_part_q3 <= split_sum(BoundW'(sell_fire_q2), BoundW'(hyst_i), 1'b0);
    buy_fire_part_q3 <= split_sub(BoundW'(buy_fire_q2), BoundW'($signed(basis_q[2])));
    sell_fire_part_q3 <= split_sub(BoundW'(sell_fire_q2), BoundW'($signed(basis_q[2])));
    buy_rearm_bound_part_q3 <= split_three(
        BoundW'(buy_fire_q2), BoundW'(hyst_i), BoundW'($signed(basis_q[2])), 1'b1
    );
    sell_rearm_bound_part_q3 <= split_three(
        BoundW'(sell_fire_q2), BoundW'(hyst_i), BoundW'($signed(basis_q[2])), 1'b0
    );
    buy_fire_low_q3 <= BoundW'(buy_fire_q2) <= FixMin;
    buy_fire_high_q3 <= BoundW'(buy_fire_q2) > FixMax;
    sell_fire_low_q3 <= BoundW'(sell_fire_q2) < FixMin;
    sell_fire_high_q3 <= BoundW'(sell_fire_q2) >= FixMax;
  end

  // stages 3 and 4: index term, remaining bounds
  logic signed [ProductW-1:0] product;
  logic signed [BoundW-1:0] buy_rearm_q4;
  logic signed [BoundW-1:0] sell_rearm_q4;
  logic signed [BoundW-1:0] buy_rearm_bound_q4;
  logic signed [BoundW-1:0] sell_rearm_bound_q4;
  logic signed [BoundW-1:0] buy_fire_bound_q4;
  logic signed [BoundW-1:0] sell_fire_bound_q4;
  logic [3:0] fire_flags_q4;

  lpt_decision_mult u_mult (
      .clk(clk),
      .a_i(x_q3),
      .b_i(ratio_i),
      .p_o(product)
  );

  always_ff @(posedge clk) begin
    buy_rearm_q4 <= split_high(buy_rearm_part_q3);
    sell_rearm_q4 <= split_high(sell_rearm_part_q3);
    buy_rearm_bound_q4 <= split_high(buy_rearm_bound_part_q3);
    sell_rearm_bound_q4 <= split_high(sell_rearm_bound_part_q3);
    buy_fire_bound_q4 <= split_high(buy_fire_part_q3);
    sell_fire_bound_q4 <= split_high(sell_fire_part_q3);
    fire_flags_q4 <= {buy_fire_low_q3, buy_fire_high_q3, sell_fire_low_q3, sell_fire_high_q3};
  end

  logic signed [BoundW-1:0] buy_rearm_bound_q5;
  logic signed [BoundW-1:0] sell_rearm_bound_q5;
  logic signed [BoundW-1:0] buy_fire_bound_q5;
  logic signed [BoundW-1:0] sell_fire_bound_q5;
  logic [3:0] fire_flags_q5;
  logic [3:0] rearm_flags_q5;
  logic signed [TermW-1:0] term_q5;
  logic signed [MidW-1:0] mid_q5;

  always_ff @(posedge clk) begin
    buy_rearm_bound_q5 <= buy_rearm_bound_q4;
    sell_rearm_bound_q5 <= sell_rearm_bound_q4;
    buy_fire_bound_q5 <= buy_fire_bound_q4;
    sell_fire_bound_q5 <= sell_fire_bound_q4;
    fire_flags_q5 <= fire_flags_q4;
    rearm_flags_q5 <= {
      buy_rearm_q4 <= FixMin, buy_rearm_q4 > FixMax, sell_rearm_q4 < FixMin, sell_rearm_q4 >= FixMax
    };
    mid_q5 <= MidW'(book_q[4].bid_px) + MidW'(book_q[4].ask_px);
  end

  // the multiplier output is the d + 5 register, and the floor shift drops
  // its low 24 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [23:0] unused_product;
  assign unused_product = product[23:0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign term_q5 = product[ProductW-1:24];

  assign obs_ok_o = obs_ok_q[Depth-1];
  assign mid_o = mid_q5;
  assign term_o = term_q5;

  // stage 5: compare the index term with every bound, fair value, order fields
  logic signed [BoundW-1:0] term_wide;
  logic buy_fire;
  logic buy_at_least_rearm;
  logic sell_fire;
  logic sell_at_most_rearm;
  logic signed [FixW:0] fair_sum;
  logic signed [FixW-1:0] fair;
  logic signed [IndexTermW-1:0] term_narrow;
  logic signed [PriceW:0] buy_price_sum;
  logic signed [PriceW:0] sell_price_sum;

  // the fair value saturates, so each comparison of it with a bound reduces
  // to a test of the bound alone outside the 64-bit range
  assign term_wide = BoundW'(term_q5);
  assign buy_fire = fire_flags_q5[3] || (!fire_flags_q5[2] && (term_wide >= buy_fire_bound_q5));
  assign sell_fire = fire_flags_q5[0] || (!fire_flags_q5[1] && (term_wide <= sell_fire_bound_q5));
  assign buy_at_least_rearm = rearm_flags_q5[3]
                           || (!rearm_flags_q5[2] && (term_wide >= buy_rearm_bound_q5));
  assign sell_at_most_rearm = rearm_flags_q5[0]
                           || (!rearm_flags_q5[1] && (term_wide <= sell_rearm_bound_q5));

  assign fair_sum = (FixW + 1)'(term_q5) + (FixW + 1)'($signed(basis_q[5]));
  always_comb begin
    if (fair_sum[FixW] != fair_sum[FixW-1]) begin
      fair = {fair_sum[FixW], {(FixW - 1) {!fair_sum[FixW]}}};
    end else begin
      fair = fair_sum[FixW-1:0];
    end
  end

  always_comb begin
    if ((term_q5[TermW-1:IndexTermW-1] == '0) || (term_q5[TermW-1:IndexTermW-1] == '1)) begin
      term_narrow = term_q5[IndexTermW-1:0];
    end else begin
      term_narrow = {term_q5[TermW-1], {(IndexTermW - 1) {!term_q5[TermW-1]}}};
    end
  end

  function automatic logic signed [PriceW-1:0] sat_price(logic signed [PriceW:0] value);
    if (value[PriceW] != value[PriceW-1]) begin
      return {value[PriceW], {(PriceW - 1) {!value[PriceW]}}};
    end
    return value[PriceW-1:0];
  endfunction

  assign buy_price_sum  = (PriceW + 1)'(book_q[5].ask_px) + (PriceW + 1)'(aggr_i);
  assign sell_price_sum = (PriceW + 1)'(book_q[5].bid_px) - (PriceW + 1)'(aggr_i);

  always_ff @(posedge clk) begin
    buy_fire_o <= buy_fire;
    buy_rearm_o <= !buy_at_least_rearm;
    sell_fire_o <= sell_fire;
    sell_rearm_o <= !sell_at_most_rearm;
    fair_o <= fair;
    index_term_o <= term_narrow;
    buy_price_o <= sat_price(buy_price_sum);
    sell_price_o <= sat_price(sell_price_sum);
    buy_qty_o <= (clip_i < book_q[5].ask_sz) ? clip_i : book_q[5].ask_sz;
    sell_qty_o <= (clip_i < book_q[5].bid_sz) ? clip_i : book_q[5].bid_sz;
  end

  assign eval_o = eval_q[Depth];
  assign block_o = block_q[Depth];
  assign index_sel_o = index_sel_q[Depth];
  assign book_o = book_q[Depth];
  assign basis_o = basis_q[Depth];

  // assertions
  a_obs_two_sided :
  assert property (@(posedge clk) disable iff (!rst_ni)
    obs_ok_q[Depth-1] |-> (book_q[Depth-1].bid_sz != '0) && (book_q[Depth-1].ask_sz != '0)
                          && (book_q[Depth-1].bid_px < book_q[Depth-1].ask_px))
  else $error("observation of a one-sided or crossed book");
  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    obs_ok_q[2] |-> 32'(index_sel_q[2]) < NumIndices)
  else $error("observation on an index that is not built");

endmodule
