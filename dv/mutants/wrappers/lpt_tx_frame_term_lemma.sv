module lpt_tx_frame_term_lemma
  import lpt_pkg::*;
#(
    localparam int unsigned NumFields = 10,
    localparam int unsigned HostFields = 5,
    localparam int unsigned TemplateWords = 16,
    localparam int unsigned HostWords = 32,
    localparam int unsigned PadW = 8
) (
    input logic                           clk,
    input logic                           rst_ni,
    input logic [TemplateWords-1:0][63:0] template_i,
    input logic [              7:0]       template_len_i,
    input logic [             10:0]       max_frame_len_i,
    input logic [    NumFields-1:0][ 6:0] field_offset_i,
    input logic [    NumFields-1:0]       field_enable_i,
    input logic [    HostWords-1:0][63:0] host_words_i,
    input logic [              8:0]       host_len_i,
    input logic [   HostFields-1:0][ 7:0] host_offset_i,
    input logic [   HostFields-1:0]       host_enable_i,
    input logic [     OrderIdW-1:0]       order_id_i,
    input logic [      InstIdW-1:0]       instrument_i,
    input logic [              7:0]       side_i,
    input logic [       PriceW-1:0]       price_i,
    input logic [        SizeW-1:0]       qty_i,
    input logic [             15:0]       ip_id_i,
    input logic [             31:0]       seq_i,
    input logic [             31:0]       ack_i,
    input logic [             15:0]       ip_csum_i,
    input logic [             15:0]       tcp_csum_i,
    input logic                           start_i,
    input logic                           start_host_i,
    input logic                           resolved_i,
    input logic                           bad_i
);

  logic ready_o;
  logic busy_o;
  logic beat_valid_o;
  logic beat_fcs_o;
  logic beat_term_o;
  logic [2:0] fcs_lane_o;
  logic [63:0] beat_data_o;
  logic [PadW-1:0] pad_beats_o;
  logic inverted_o;
  logic missing_o;

  lpt_tx_frame u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .template_i     (template_i),
      .template_len_i (template_len_i),
      .max_frame_len_i(max_frame_len_i),
      .field_offset_i (field_offset_i),
      .field_enable_i (field_enable_i),
      .host_words_i   (host_words_i),
      .host_len_i     (host_len_i),
      .host_offset_i  (host_offset_i),
      .host_enable_i  (host_enable_i),
      .order_id_i     (order_id_i),
      .instrument_i   (instrument_i),
      .side_i         (side_i),
      .price_i        (price_i),
      .qty_i          (qty_i),
      .ip_id_i        (ip_id_i),
      .seq_i          (seq_i),
      .ack_i          (ack_i),
      .ip_csum_i      (ip_csum_i),
      .tcp_csum_i     (tcp_csum_i),
      .start_i        (start_i),
      .start_host_i   (start_host_i),
      .resolved_i     (resolved_i),
      .bad_i          (bad_i),
      .ready_o        (ready_o),
      .busy_o         (busy_o),
      .beat_valid_o   (beat_valid_o),
      .beat_fcs_o     (beat_fcs_o),
      .beat_term_o    (beat_term_o),
      .fcs_lane_o     (fcs_lane_o),
      .beat_data_o    (beat_data_o),
      .pad_beats_o    (pad_beats_o),
      .inverted_o     (inverted_o),
      .missing_o      (missing_o)
  );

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

  logic fcs_beat_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_beat_q <= 1'b0;
    end else begin
      fcs_beat_q <= beat_valid_o && beat_fcs_o;
    end
  end

  always_comb begin
    if (rst_ni && beat_valid_o && beat_term_o && !beat_fcs_o) begin
      a_term_after_fcs : assert (fcs_beat_q);
    end
  end

endmodule
