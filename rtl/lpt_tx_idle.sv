module lpt_tx_idle (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        block_lock_i,
    output logic [65:0] tx_block_o
);

  localparam int unsigned PayloadW = 64;
  localparam int unsigned ScramblerW = 58;
  localparam int unsigned ScramblerTap = 39;
  localparam logic [1:0] SyncCtrl = 2'b01;
  localparam logic [PayloadW-1:0] IdleBlock = 64'h0000_0000_0000_001E;
  localparam logic [PayloadW-1:0] RemoteFaultBlock = 64'h0000_0000_0200_004B;

  logic [ScramblerW-1:0] scrambler_q;
  logic [PayloadW-1:0] payload;
  logic [PayloadW+ScramblerW-1:0] line_bits;
  logic [65:0] block_q;

  assign payload = block_lock_i ? IdleBlock : RemoteFaultBlock;

  // bits at or past the tap depend on bits of the same block, so fill in line order
  always_comb begin
    line_bits = {{PayloadW{1'b0}}, scrambler_q};
    for (int bit_index = 0; bit_index < PayloadW; bit_index++) begin
      line_bits[bit_index+ScramblerW] = payload[bit_index]
                                      ^ line_bits[bit_index+ScramblerW-ScramblerTap]
                                      ^ line_bits[bit_index];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrambler_q <= '1;
      block_q <= {IdleBlock, SyncCtrl};
    end else begin
      scrambler_q <= line_bits[PayloadW+ScramblerW-1:PayloadW];
      block_q <= {line_bits[PayloadW+ScramblerW-1:ScramblerW], SyncCtrl};
    end
  end

  // an unscrambled idle holds the line through reset, so the link partner keeps block lock
  assign tx_block_o = block_q;

  a_control_sync :
  assert property (@(posedge clk) disable iff (!rst_ni) tx_block_o[1:0] == SyncCtrl)
  else $error("idle transmitter sent a block without a control sync header");

endmodule
