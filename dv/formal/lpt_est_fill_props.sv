module lpt_est_fill_props
  import lpt_pkg::*;
  import lpt_est_pkg::*;
#(
    parameter int unsigned NumPriceRows = 2048,
    localparam int unsigned PriceAddrW = (NumPriceRows > 1) ? $clog2(NumPriceRows) : 1
) (
    input logic  clk,
    input logic  rst_ni,
    input logic  clear_i,
    input slot_t slot_i,
    input lane_prod_t prod_i,
    input logic  fill_applied_i,
    input logic  fill_refused_i,

    // state of the lane
    input logic                          unit_reads_i,
    input logic                          unit_constituent_i,
    input logic         [PriceAddrW-1:0] unit_row_i,
    input logic                          unit_write_i,
    input logic         [PriceAddrW-1:0] unit_write_row_i,
    input logic signed  [    PriceW-1:0] unit_write_price_i,
    input logic         [      TagW-1:0] unit_write_tag_i,
    input logic         [      SeqW-1:0] unit_write_seq_i,
    input logic         [LoadCountW-1:0] unit_write_load_i,
    input logic                          unit_fresh_write_i,
    input logic signed  [    PriceW-1:0] unit_old_price_i,
    input logic         [      TagW-1:0] unit_old_tag_i,
    input logic         [      SeqW-1:0] unit_old_seq_i,
    input logic         [LoadCountW-1:0] unit_old_load_i,

    output logic refused_o,
    output logic written_o,
    output logic product_o,
    output logic decided_o,
    output logic stale_o,
    output logic refused_forward_o,
    output logic applied_wrap_o,
    output logic applied_wrap_forward_o,
    output logic refused_wrap_o,
    output logic applied_half_o
);

  // every price row as the lane's writes left it
  logic [NumPriceRows-1:0] known_q;
  logic signed [NumPriceRows-1:0][PriceW-1:0] price_q;
  logic [NumPriceRows-1:0][TagW-1:0] tag_q;
  logic [NumPriceRows-1:0][SeqW-1:0] seq_q;
  logic [NumPriceRows-1:0][LoadCountW-1:0] load_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (unit_write_i) begin
      known_q[unit_write_row_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_write_i) begin
      price_q[unit_write_row_i] <= unit_write_price_i;
      tag_q[unit_write_row_i] <= unit_write_tag_i;
      seq_q[unit_write_row_i] <= unit_write_seq_i;
      load_q[unit_write_row_i] <= unit_write_load_i;
    end
  end

  // feed updates from the port to stage 3
  localparam int unsigned Stage3 = 3;

  logic [Stage3-1:0] feed_q;
  logic [Stage3-1:0] fill_q;
  logic [Stage3-1:0][SeqW-1:0] update_seq_q;
  logic [Stage3-1:0][LoadCountW-1:0] update_load_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q <= '0;
      fill_q <= '0;
    end else begin
      feed_q <= {feed_q[Stage3-2:0], slot_i.valid && slot_i.hit && !clear_i};
      fill_q <= {fill_q[Stage3-2:0], slot_i.fill};
    end
  end

  always_ff @(posedge clk) begin
    update_seq_q <= {update_seq_q[Stage3-2:0], slot_i.seq};
    update_load_q <= {update_load_q[Stage3-2:0], slot_i.load_count};
  end

  // fill decision by the rule of the specification, with numbers modulo 2^64
  localparam logic [SeqW-1:0] HalfRange = {1'b1, {(SeqW - 1) {1'b0}}};

  logic fill_here;
  logic same_load;
  logic [SeqW-1:0] ahead;
  logic newer;
  logic refused;

  assign fill_here = feed_q[Stage3-1] && fill_q[Stage3-1] && unit_constituent_i && known_q[unit_row_i];
  assign same_load = update_load_q[Stage3-1] == load_q[unit_row_i];
  assign ahead = update_seq_q[Stage3-1] - seq_q[unit_row_i];
  assign newer = !same_load || ((ahead != '0) && (ahead <= HalfRange));
  assign refused = fill_here && !newer;

  // products of a refused fill leave three cycles later
  logic [Stage3-1:0] refused_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      refused_q <= {refused_q[Stage3-2:0], refused};
    end
  end

  // a refusal against the word that the operation before it wrote
  logic write_q;
  logic [PriceAddrW-1:0] write_row_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_row_q <= '0;
    end else begin
      write_q <= unit_write_i;
      write_row_q <= unit_write_row_i;
    end
  end

  assign refused_forward_o = refused && write_q && (write_row_q == unit_row_i);

  // decisions that the integer order of the numbers would turn round
  logic wrapped;

  assign wrapped = update_seq_q[Stage3-1] < seq_q[unit_row_i];
  assign applied_wrap_o = fill_here && same_load && !refused && wrapped;
  assign applied_wrap_forward_o = applied_wrap_o && write_q && (write_row_q == unit_row_i);
  assign refused_wrap_o = fill_here && same_load && refused && !wrapped && (ahead != '0);
  assign applied_half_o = fill_here && same_load && !refused && (ahead == HalfRange) && wrapped;
  assign refused_o = refused;
  assign written_o = refused && (unit_write_i || unit_fresh_write_i);
  assign product_o = refused_q[Stage3-1] &&
      ((prod_i.enable != '0) || (prod_i.touched != '0) || prod_i.fill_update);
  assign decided_o = fill_here && ((fill_refused_i != refused) || (fill_applied_i != !refused));
  assign stale_o = unit_reads_i && known_q[unit_row_i] &&
      ((unit_old_price_i != price_q[unit_row_i]) || (unit_old_tag_i != tag_q[unit_row_i]) ||
       (unit_old_seq_i != seq_q[unit_row_i]) || (unit_old_load_i != load_q[unit_row_i]));

  p_refused_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_ni) !written_o)
  else $error("refused fill wrote its price row or fresh flag");

  p_refused_adds_nothing :
  assert property (@(posedge clk) disable iff (!rst_ni) !product_o)
  else $error("refused fill reached an accumulator");

  p_fill_decided :
  assert property (@(posedge clk) disable iff (!rst_ni) !decided_o)
  else $error("fill applied or refused against the rule on its price row");

  p_row_as_left :
  assert property (@(posedge clk) disable iff (!rst_ni) !stale_o)
  else $error("operation saw its price row other than as the earlier operations left it");

endmodule
