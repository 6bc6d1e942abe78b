module lpt_est_fill_formal
  import lpt_pkg::*;
  import lpt_est_pkg::*;
#(
    parameter cfg_t Cfg = lpt_est_fill_formal_pkg::TwoRowCfg,
    // free low bits of every sequence number, load count and price, the upper bits of
    // load counts and prices are zero
    parameter int unsigned SeqBits = 3,
    parameter int unsigned LoadBits = 2,
    parameter int unsigned PriceBits = 2,
    parameter bit Covers = 1'b0
) (
    input logic                  clk,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic [ClearAddrW-1:0] clear_addr_i,
    input slot_t                 slot_i,
    input op_t                   op_i
);

  logic op_accept_o;
  logic busy_o;
  lane_prod_t prod_o;
  logic readback_valid_o;
  readback_t readback_o;
  logic [TagW-1:0] epoch_o;
  logic skip_o;
  logic weight_miss_o;
  logic fill_applied_o;
  logic fill_refused_o;
  slot_t slot;
  op_t op;

  // a number's free low bits are sign-extended to bit 62 under a free bit 63, so that
  // numbers lie on both sides of 2^63 - 1 and of 2^64 - 1
  function automatic logic [SeqW-1:0] free_seq(logic [SeqW-1:0] seq);
    return {seq[SeqW-1], (SeqW - 1)'(signed'(seq[SeqBits-1:0]))};
  endfunction

  always_comb begin
    slot = slot_i;
    slot.seq = free_seq(slot_i.seq);
    slot.load_count = LoadCountW'(slot_i.load_count[LoadBits-1:0]);
    slot.price = PriceW'(slot_i.price[PriceBits-1:0]);
    op = op_i;
    op.seq = free_seq(op_i.seq);
    op.load_count = LoadCountW'(op_i.load_count[LoadBits-1:0]);
    op.value = 32'(op_i.value[PriceBits-1:0]);
  end

  // built with the same Cfg by the proof script, with the checker bound in
  lpt_est_lane u_dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .clear_addr_i    (clear_addr_i),
      .slot_i          (slot),
      .op_i            (op),
      .op_accept_o     (op_accept_o),
      .busy_o          (busy_o),
      .prod_o          (prod_o),
      .readback_valid_o(readback_valid_o),
      .readback_o      (readback_o),
      .epoch_o         (epoch_o),
      .skip_o          (skip_o),
      .weight_miss_o   (weight_miss_o),
      .fill_applied_o  (fill_applied_o),
      .fill_refused_o  (fill_refused_o)
  );

  // outputs of the bound checker, connected by the proof script after flattening
  logic refused;
  logic written;
  logic product;
  logic decided;
  logic stale;
  logic refused_forward;
  logic applied_wrap;
  logic applied_wrap_forward;
  logic refused_wrap;
  logic applied_half;

  // start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // a host operation stays offered, unchanged, until the lane takes it
  logic offer_q;
  op_t offered_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      offered_q <= '0;
    end else begin
      offer_q <= op_i.valid && !op_accept_o;
      offered_q <= op;
    end
  end

  always_comb begin
    if (rst_ni && offer_q) begin
      assume (op == offered_q);
    end
  end

  // the estimator clears its tables only with no operation in the lane
  logic [2:0] entered_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else begin
      entered_q <= {entered_q[1:0], (slot.valid && slot.hit && !clear_i) || op_accept_o};
    end
  end

  always_comb begin
    if (rst_ni && clear_i) begin
      assume (entered_q == '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_refused_writes_nothing : assert (!written);
      a_refused_adds_nothing : assert (!product);
      a_fill_decided : assert (!decided);
      a_row_as_left : assert (!stale);
    end
  end

  always_comb begin
    if (rst_ni && Covers) begin
      c_refused : cover (refused);
      c_refused_forward : cover (refused_forward);
      c_applied_wrap : cover (applied_wrap);
      c_applied_wrap_forward : cover (applied_wrap_forward);
      c_refused_wrap : cover (refused_wrap);
      c_applied_half : cover (applied_half);
    end
  end

endmodule
