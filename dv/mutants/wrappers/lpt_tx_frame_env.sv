module lpt_tx_frame_env
  import lpt_pkg::*;
#(
    localparam int unsigned NumFields = 10,
    localparam int unsigned HostFields = 5,
    localparam int unsigned TemplateWords = 16,
    localparam int unsigned HostWords = 32,
    localparam int unsigned PadW = 8
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic [TemplateWords-1:0][63:0] template_i,
    input  logic [              7:0]       template_len_i,
    input  logic [             10:0]       max_frame_len_i,
    input  logic [    NumFields-1:0][ 6:0] field_offset_i,
    input  logic [    NumFields-1:0]       field_enable_i,
    input  logic [    HostWords-1:0][63:0] host_words_i,
    input  logic [              8:0]       host_len_i,
    input  logic [   HostFields-1:0][ 7:0] host_offset_i,
    input  logic [   HostFields-1:0]       host_enable_i,
    input  logic [     OrderIdW-1:0]       order_id_i,
    input  logic [      InstIdW-1:0]       instrument_i,
    input  logic [              7:0]       side_i,
    input  logic [       PriceW-1:0]       price_i,
    input  logic [        SizeW-1:0]       qty_i,
    input  logic [             15:0]       ip_id_i,
    input  logic [             31:0]       seq_i,
    input  logic [             31:0]       ack_i,
    input  logic [             15:0]       ip_csum_i,
    input  logic [             15:0]       tcp_csum_i,
    input  logic                           start_i,
    input  logic                           start_host_i,
    input  logic                           resolved_i,
    input  logic                           bad_i,
    output logic                           ready_o,
    output logic                           busy_o,
    output logic                           beat_valid_o,
    output logic                           beat_fcs_o,
    output logic                           beat_term_o,
    output logic [              2:0]       fcs_lane_o,
    output logic [             63:0]       beat_data_o,
    output logic [         PadW-1:0]       pad_beats_o,
    output logic                           inverted_o,
    output logic                           missing_o
);

  // The transmitter holds the verdict of a host frame resolved from its start
  // to the next start. The verdict is forced high over that span here, so the
  // frame builder sees exactly the input sequences that keep this rule.
  logic host_frame_q;
  logic resolved_kept;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_frame_q <= 1'b0;
    end else if (start_i) begin
      host_frame_q <= start_host_i;
    end
  end

  assign resolved_kept = resolved_i || host_frame_q;

  lpt_tx_frame u_frame (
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
      .resolved_i     (resolved_kept),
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

endmodule
