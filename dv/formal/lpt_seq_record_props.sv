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

    output logic repeat_o
);

  localparam int unsigned AgeW = (FollowCycles > 1) ? $clog2(FollowCycles + 1) : 1;

  // one delivered number at a time is followed, picked by track_i
  logic following_q;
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
  assign release_now = cleared(channel_q) || ((FollowCycles != 0) && (age_q == AgeW'(FollowCycles)));

  // a record whose own frame is restored in its cycle is not followed
  assign start = track_i && record_i && !cleared(record_channel_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q <= 1'b0;
      channel_q <= '0;
      seq_q <= '0;
      age_q <= '0;
    end else if (following_q) begin
      age_q <= age_q + AgeW'(FollowCycles != 0);
      if (release_now) begin
        following_q <= 1'b0;
      end
    end else if (start) begin
      following_q <= 1'b1;
      channel_q <= record_channel_i;
      seq_q <= record_seq_i;
      age_q <= '0;
    end
  end

  assign repeat_o = again;

  p_one_record_per_number :
  assert property (@(posedge clk) disable iff (!rst_ni) !repeat_o)
  else $error("sequence number of a channel delivered twice without a load or bad verdict between");

endmodule
