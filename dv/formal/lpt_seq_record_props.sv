module lpt_seq_record_props
  import lpt_pkg::*;
#(
    // a followed record is let go after this many cycles, or never when 0
    parameter int unsigned FollowCycles = 0
) (
    input logic             clk,
    input logic             rst_ni,
    input logic             track_i,
    input logic             record_i,
    input logic [ChanW-1:0] record_channel_i,
    input logic [ SeqW-1:0] record_seq_i,

    // events after which a number may be delivered again
    input logic             held_bad_i,
    input logic [ChanW-1:0] held_channel_i,
    input logic             capture_bad_i,
    input logic [ChanW-1:0] capture_channel_i,
    input logic             load_i,
    input logic [ChanW-1:0] load_channel_i,

    // sequence state that a delivered number must stay out of
    input logic                             capture_i,
    input logic [NumChannels-1:0][SeqW-1:0] expected_i,
    input logic [NumChannels-1:0]           fill_open_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_low_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_high_i,
    input logic                             active_i,
    input logic [      ChanW-1:0]           active_channel_i,
    input logic [       SeqW-1:0]           active_expected_i,
    input logic                             span_i,
    input logic                             relaxed_i,
    input logic [       SeqW-1:0]           span_low_i,
    input logic [       SeqW-1:0]           span_high_i,

    output logic repeat_o,
    output logic settled_above_o,
    output logic settled_in_range_o,
    output logic settled_in_span_o,
    output logic settled_above_packet_o
);

  localparam int unsigned AgeW = (FollowCycles > 1) ? $clog2(FollowCycles + 1) : 1;

  // order of sequence numbers across the wrap, as in lpt_seq_range_props
  function automatic logic precedes(input logic [SeqW-1:0] number, input logic [SeqW-1:0] other);
    logic [SeqW-1:0] difference;
    difference = number - other;
    return difference[SeqW-1];
  endfunction

  function automatic logic between(input logic [SeqW-1:0] number, input logic [SeqW-1:0] low,
                                   input logic [SeqW-1:0] high);
    return !precedes(number, low) && !precedes(high, number);
  endfunction

  // one delivered number at a time is followed, picked by track_i
  logic following_q;
  logic settled_q;
  logic [ChanW-1:0] channel_q;
  logic [SeqW-1:0] seq_q;
  logic [AgeW-1:0] age_q;
  logic again;
  logic release_now;
  logic start;

  function automatic logic cleared(input logic [ChanW-1:0] channel);
    return (held_bad_i && (held_channel_i == channel)) || (capture_bad_i && (capture_channel_i == channel)) ||
        (load_i && (load_channel_i == channel));
  endfunction

  assign again = following_q && record_i && (record_channel_i == channel_q) && (record_seq_i == seq_q);
  assign release_now = cleared(
      channel_q
  ) || ((FollowCycles != 0) && (age_q == AgeW'(FollowCycles)));

  // a record whose own frame is restored in its cycle is not followed
  assign start = track_i && record_i && !cleared(record_channel_i);

  // The number settles at the first capture of its channel from its record on,
  // which is the capture of its own packet. Only then has the expected number
  // moved past it.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q <= 1'b0;
      settled_q <= 1'b0;
      channel_q <= '0;
      seq_q <= '0;
      age_q <= '0;
    end else if (following_q) begin
      age_q <= age_q + AgeW'(FollowCycles != 0);
      if (capture_i && capture_channel_i == channel_q) begin
        settled_q <= 1'b1;
      end
      if (release_now) begin
        following_q <= 1'b0;
      end
    end else if (start) begin
      following_q <= 1'b1;
      settled_q <= capture_i && capture_channel_i == record_channel_i;
      channel_q <= record_channel_i;
      seq_q <= record_seq_i;
      age_q <= '0;
    end
  end

  // the followed number against the sequence state
  logic above_expected;
  logic in_range;
  logic in_span;
  logic above_packet;

  assign above_expected = !precedes(seq_q, expected_i[channel_q]);
  assign in_range = between(seq_q, fill_low_i[channel_q], fill_high_i[channel_q]);
  assign in_span = between(seq_q, span_low_i, span_high_i);
  assign above_packet = !precedes(seq_q, active_expected_i);

  assign repeat_o = again;
  assign settled_above_o = following_q && settled_q && above_expected;
  assign settled_in_range_o = following_q && settled_q && fill_open_i[channel_q] && in_range;
  assign settled_in_span_o = following_q && settled_q && span_i && (active_channel_i == channel_q) &&
      in_span;
  assign settled_above_packet_o = following_q && settled_q && active_i && (active_channel_i == channel_q) &&
      above_packet;

  p_one_record_per_number :
  assert property (@(posedge clk) disable iff (!rst_ni) !repeat_o)
  else $error("sequence number of a channel delivered twice without a load or bad verdict between");

  p_settled_below_expected :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_i) !settled_above_o)
  else $error("delivered number not below the expected number after its capture");

  p_settled_outside_range :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_i) !settled_in_range_o)
  else $error("delivered number inside the open range of its channel");

  p_settled_outside_span :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_i) !settled_in_span_o)
  else $error("delivered number inside the fill span of the packet in hand");

  p_settled_below_packet :
  assert property (@(posedge clk) disable iff (!rst_ni || relaxed_i) !settled_above_packet_o)
  else $error("delivered number not below the expected number of the packet in hand");

endmodule
