module lpt_seq_range_props
  import lpt_pkg::*;
(
    input logic                              clk,
    input logic                              rst_ni,
    input logic [NumChannels-1:0]            fill_open_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_low_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_high_i,
    input logic [NumChannels-1:0][SeqW-1:0] expected_i,
    input logic                              opening_i,
    input logic [ChanW-1:0]                  opening_channel_i,
    input logic                              capture_i,

    output logic [NumChannels-1:0] above_o,
    output logic [NumChannels-1:0] order_o,
    output logic [NumChannels-1:0] grown_o
);

  // a range is opened by the packet in hand, whose capture then moves the
  // expected number past it
  logic [NumChannels-1:0] opener_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      opener_q <= '0;
    end else if (opening_i) begin
      opener_q <= NumChannels'(1) << opening_channel_i;
    end else if (capture_i) begin
      opener_q <= '0;
    end
  end

  // the range of the cycle before
  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0][SeqW-1:0] low_q;
  logic [NumChannels-1:0][SeqW-1:0] high_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      low_q  <= '0;
      high_q <= '0;
    end else begin
      open_q <= fill_open_i;
      low_q  <= fill_low_i;
      high_q <= fill_high_i;
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      above_o[channel] = fill_open_i[channel] && !opener_q[channel] &&
          (fill_high_i[channel] >= expected_i[channel]);
      order_o[channel] = fill_open_i[channel] && (fill_low_i[channel] > fill_high_i[channel]);
      grown_o[channel] = fill_open_i[channel] && open_q[channel] &&
          ((fill_high_i[channel] != high_q[channel]) || (fill_low_i[channel] < low_q[channel]));
    end
  end

  p_range_below_expected :
  assert property (@(posedge clk) disable iff (!rst_ni) above_o == '0)
  else $error("open range reaches the expected number of its channel");

  p_range_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o == '0)
  else $error("open range with its lowest number above its highest");

  p_range_never_grows :
  assert property (@(posedge clk) disable iff (!rst_ni) grown_o == '0)
  else $error("open range grew or its lowest number fell");

endmodule
