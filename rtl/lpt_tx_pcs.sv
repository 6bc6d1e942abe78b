module lpt_tx_pcs
  import lpt_crc_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    // block selection
    input logic        start_i,
    input logic        beat_valid_i,
    input logic        beat_fcs_i,
    input logic        beat_term_i,
    input logic [ 2:0] fcs_lane_i,
    input logic [63:0] beat_data_i,
    input logic        invert_i,

    output logic [65:0] tx_block_o
);

  localparam int unsigned StateW = 58;
  localparam logic [1:0] SyncData = 2'b10;
  localparam logic [1:0] SyncControl = 2'b01;
  localparam logic [63:0] IdlePayload = 64'h0000_0000_0000_001E;
  localparam logic [63:0] StartPayload = 64'hD555_5555_5555_5578;

  logic [31:0] crc_q;
  logic [23:0] fcs_tail_q;
  logic [StateW-1:0] state_q;

  logic [31:0] crc_full;
  logic [31:0] crc_part;
  logic [31:0] fcs;
  logic [87:0] fcs_placed;
  logic [63:0] merged;
  logic [2:0] term_count;
  logic [55:0] term_bytes;
  logic [63:0] payload;
  logic [1:0] sync;
  logic [63:0] scrambled;
  logic [StateW+63:0] stream;

  function automatic logic [7:0] term_type(logic [2:0] count);
    unique case (count)
      3'd0: return 8'h87;
      3'd1: return 8'h99;
      3'd2: return 8'hAA;
      3'd3: return 8'hB4;
      3'd4: return 8'hCC;
      3'd5: return 8'hD2;
      3'd6: return 8'hE1;
      default: return 8'hFF;
    endcase
  endfunction

  // crc of the beat and the fcs after its first fcs_lane_i bytes
  assign crc_full = crc32_lanes(crc_q, beat_data_i, 4'd8);
  assign crc_part = crc32_lanes(crc_q, beat_data_i, {1'b0, fcs_lane_i});
  assign fcs = invert_i ? crc_part : ~crc_part;
  assign fcs_placed = {56'd0, fcs} << (8 * fcs_lane_i);
  assign merged = beat_data_i | (beat_fcs_i ? fcs_placed[63:0] : 64'd0);

  // terminate contents
  always_comb begin
    if (beat_fcs_i) begin
      term_count = fcs_lane_i + 3'd4;
      term_bytes = merged[55:0];
    end else begin
      term_count = fcs_lane_i - 3'd4;
      term_bytes = {32'd0, fcs_tail_q};
    end
  end

  // block encode
  always_comb begin
    if (start_i) begin
      sync = SyncControl;
      payload = StartPayload;
    end else if (!beat_valid_i) begin
      sync = SyncControl;
      payload = IdlePayload;
    end else if (beat_term_i) begin
      sync = SyncControl;
      payload = {term_bytes, term_type(term_count)};
    end else begin
      sync = SyncData;
      payload = merged;
    end
  end

  // scrambler, s[k] = u[k] ^ s[k-39] ^ s[k-58] with the oldest state bit at index 0
  always_comb begin
    stream = '0;
    stream[StateW-1:0] = state_q;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      stream[StateW+bit_index] = payload[bit_index] ^ stream[bit_index+19] ^ stream[bit_index];
    end
    scrambled = stream[StateW+63:StateW];
  end

  // the line holds an unscrambled idle through reset, so the link partner keeps block lock
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_block_o <= {IdlePayload, SyncControl};
      state_q <= '1;
    end else begin
      tx_block_o <= {scrambled, sync};
      state_q <= scrambled[63:64-StateW];
    end
  end

  // crc runs over data beats, the fcs tail waits for the terminate block
  always_ff @(posedge clk) begin
    if (start_i) begin
      crc_q <= CrcInit;
    end else if (beat_valid_i && !beat_fcs_i && !beat_term_i) begin
      crc_q <= crc_full;
    end
    if (beat_valid_i && beat_fcs_i) begin
      fcs_tail_q <= fcs_placed[87:64];
    end
  end

  a_no_start_in_frame :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !beat_valid_i)
  else $error("start block requested inside a frame");
  a_short_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_valid_i && beat_fcs_i && beat_term_i |-> fcs_lane_i <= 3'd3)
  else $error("fcs and terminate in one block with more than seven bytes");
  a_long_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_valid_i && beat_fcs_i && !beat_term_i |-> fcs_lane_i >= 3'd4)
  else $error("fcs split over two blocks with a short tail");
  a_term_follows_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_valid_i && beat_fcs_i && !beat_term_i |=> beat_valid_i && beat_term_i && !beat_fcs_i)
  else $error("fcs data block not followed by its terminate block");

endmodule
