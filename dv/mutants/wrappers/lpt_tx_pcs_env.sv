module lpt_tx_pcs_env (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        beat_valid_i,
    input  logic        beat_fcs_i,
    input  logic        beat_term_i,
    input  logic [ 2:0] fcs_lane_i,
    input  logic [63:0] beat_data_i,
    input  logic        invert_i,
    output logic [65:0] tx_block_o
);

  // The frame builder sends a terminate block without the fcs only in the
  // cycle after a beat that carries it. Every other terminate is dropped here,
  // so the encoder sees exactly the input sequences that keep this rule.
  logic fcs_beat_q;
  logic term_kept;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_beat_q <= 1'b0;
    end else begin
      fcs_beat_q <= beat_valid_i && beat_fcs_i;
    end
  end

  assign term_kept = beat_term_i && (beat_fcs_i || !beat_valid_i || fcs_beat_q);

  lpt_tx_pcs u_pcs (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .beat_valid_i(beat_valid_i),
      .beat_fcs_i  (beat_fcs_i),
      .beat_term_i (term_kept),
      .fcs_lane_i  (fcs_lane_i),
      .beat_data_i (beat_data_i),
      .invert_i    (invert_i),
      .tx_block_o  (tx_block_o)
  );

endmodule
