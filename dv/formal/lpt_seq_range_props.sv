module lpt_seq_range_props
  import lpt_pkg::*;
#(
    // the ports space packets, a unit testbench may not
    parameter bit Spaced = 1'b1,
    localparam int unsigned CountW = 16
) (
    input logic                             clk,
    input logic                             rst_ni,
    input logic [NumChannels-1:0]           fill_open_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_low_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_high_i,
    input logic [NumChannels-1:0]           fill_line_i,
    input logic [NumChannels-1:0][SeqW-1:0] expected_i,
    input logic                             opening_i,
    input logic [      ChanW-1:0]           opening_channel_i,
    input logic                             capture_i,

    // packet in the tracker, from its first beat to its capture
    input logic              first_i,
    input logic [ ChanW-1:0] first_channel_i,
    input logic [  SeqW-1:0] packet_expected_i,
    input logic [  SeqW-1:0] range_low_i,
    input logic [  SeqW-1:0] range_high_i,
    input logic              range_line_i,
    input logic              compared_i,
    input logic [  SeqW-1:0] compare_seq_i,
    input logic [CountW-1:0] compare_count_i,
    input logic [CountW-1:0] skip_i,
    input logic [CountW-1:0] fill_first_i,
    input logic [CountW-1:0] fill_end_i,
    input logic              packet_fill_i,
    input logic              end_valid_i,
    input logic              end_header_i,
    input logic [  SeqW-1:0] end_seq_i,
    input logic              sum_valid_i,
    input logic              sum_header_i,
    input logic [  SeqW-1:0] sum_i,
    input logic              next_fill_i,
    input logic [  SeqW-1:0] next_i,
    input logic [  SeqW-1:0] next_low_i,
    input logic              next_passes_i,

    output logic [NumChannels-1:0] above_o,
    output logic [NumChannels-1:0] order_o,
    output logic [NumChannels-1:0] grown_o,
    output logic                   range_ahead_o,
    output logic                   range_stale_o,
    output logic                   opener_lost_o,
    output logic                   skip_short_o,
    output logic                   fill_outside_o,
    output logic                   update_outside_o,
    output logic                   crowded_o,
    output logic                   relaxed_o,

    // packet in the tracker and the fill span it would deliver, for the record checks
    output logic             active_o,
    output logic [ChanW-1:0] active_channel_o,
    output logic             span_o
);

  // A number precedes another when their difference modulo 2^64 has its top bit set. The
  // numbers of a channel run on from 2^64 - 1 to 0, and this order holds across that wrap.
  function automatic logic precedes(input logic [SeqW-1:0] number, input logic [SeqW-1:0] other);
    logic [SeqW-1:0] difference;
    difference = number - other;
    return difference[SeqW-1];
  endfunction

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

  // packet in the tracker
  logic active_q;
  logic [ChanW-1:0] active_channel_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_channel_q <= '0;
    end else if (first_i) begin
      active_q <= 1'b1;
      active_channel_q <= first_channel_i;
    end else if (capture_i) begin
      active_q <= 1'b0;
    end
  end

  // a range can span 2^64 - 1, so its bounds are ordered modulo 2^64 only
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      above_o[channel] = fill_open_i[channel] && !opener_q[channel] &&
          !precedes(fill_high_i[channel], expected_i[channel]);
      order_o[channel] = fill_open_i[channel] && precedes(fill_high_i[channel], fill_low_i[channel]);
      grown_o[channel] = fill_open_i[channel] && open_q[channel] &&
          ((fill_high_i[channel] != high_q[channel]) ||
           precedes(fill_low_i[channel], low_q[channel]));
    end
  end

  // invariants of the packet in hand and the range it read
  logic range_kept;
  logic [SeqW-1:0] range_next;
  logic [SeqW-1:0] skip_top;
  logic [SeqW-1:0] fill_top;
  logic [SeqW-1:0] fill_length;
  logic [SeqW-1:0] range_length;

  assign range_kept = fill_open_i[active_channel_q] && !opener_q[active_channel_q];
  assign range_next = fill_high_i[active_channel_q] + 1'b1;
  assign skip_top = compare_seq_i + SeqW'(skip_i);
  assign fill_top = compare_seq_i + SeqW'(fill_end_i);
  assign fill_length = SeqW'(fill_end_i) - SeqW'(fill_first_i);
  assign range_length = range_high_i - range_low_i + 1'b1;

  always_comb begin
    range_ahead_o = active_q && range_kept &&
        !precedes(fill_high_i[active_channel_q], packet_expected_i);
    range_stale_o = active_q && range_kept && ((range_low_i != fill_low_i[active_channel_q]) ||
        (range_high_i != fill_high_i[active_channel_q]) ||
        (range_line_i != fill_line_i[active_channel_q]));
    opener_lost_o = (opener_q != '0) && (!active_q || (opener_q != (NumChannels'(1) << active_channel_q)) ||
        (!compared_i && !end_valid_i && !sum_valid_i && !capture_i) ||
        packet_fill_i ||
        (fill_open_i[active_channel_q] && ((compare_seq_i != range_next) ||
        (fill_low_i[active_channel_q] != packet_expected_i) ||
        (end_valid_i && (!end_header_i || end_seq_i != compare_seq_i)) ||
        (sum_valid_i && (!sum_header_i || precedes(sum_i, compare_seq_i))) ||
        (capture_i && precedes(next_i, compare_seq_i)))));
    // at exactly 2^63 from E each number precedes the other, and the packet is a gap
    skip_short_o = compared_i && (skip_i != compare_count_i) && (skip_top != packet_expected_i) &&
        !precedes(packet_expected_i, skip_top);
    fill_outside_o = compared_i && (packet_fill_i ?
        ((compare_seq_i + SeqW'(fill_first_i) != range_low_i) || (fill_first_i > fill_end_i) ||
        precedes(range_high_i, range_low_i) || (fill_length > range_length) ||
        precedes(packet_expected_i, fill_top)) :
        ((fill_first_i != '0) || (fill_end_i != '0)));
    update_outside_o = capture_i && next_fill_i && fill_open_i[active_channel_q] &&
        (precedes(next_low_i, fill_low_i[active_channel_q]) ||
         (!next_passes_i && precedes(fill_high_i[active_channel_q], next_low_i)));
  end

  // The next packet reads the expected number only after the capture has
  // written it. Without that spacing the invariants below do not hold, so a
  // testbench that drives closer packets checks them only up to the first one.
  logic crowded_seen_q;

  assign crowded_o = first_i && (end_valid_i || sum_valid_i || capture_i);
  assign relaxed_o = !Spaced && (crowded_seen_q || crowded_o);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      crowded_seen_q <= 1'b0;
    end else if (crowded_o) begin
      crowded_seen_q <= 1'b1;
    end
  end

  assign active_o = active_q;
  assign active_channel_o = active_channel_q;
  assign span_o = active_q && (packet_fill_i || range_kept);

  p_range_below_expected :
  assert property (@(posedge clk) disable iff (!rst_ni) above_o == '0)
  else $error("open range reaches the expected number of its channel");

  p_range_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o == '0)
  else $error("open range with its lowest number above its highest");

  p_range_never_grows :
  assert property (@(posedge clk) disable iff (!rst_ni) grown_o == '0)
  else $error("open range grew or its lowest number fell");

  p_range_below_packet :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_o) !range_ahead_o)
  else $error("open range reaches the expected number of the packet in hand");

  p_range_as_read :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_o) !range_stale_o)
  else $error("open range changed under the packet in hand");

  p_opener_in_hand :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_o) !opener_lost_o)
  else $error("range opener is not the packet in hand");

  p_skip_reaches_expected :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_o) !skip_short_o)
  else $error("live messages start below the expected number");

  p_fill_inside_range :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_o) !fill_outside_o)
  else $error("fill span outside the range read at the first beat");

  p_update_inside_range :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_o) !update_outside_o)
  else $error("fill capture moves the lowest number out of the range");

  p_packet_spacing :
  assert property (@(posedge clk) disable iff (!rst_ni || !Spaced) !crowded_o)
  else $error("first beat of a packet before the capture of the packet before");

endmodule
