module lpt_seq_tracker
  import lpt_pkg::*;
#(
    localparam int unsigned CountW = 16
) (
    input logic clk,
    input logic rst_ni,

    // packet header from the framer, aligned with the extraction stage
    input logic                first_i,
    input logic [   ChanW-1:0] first_channel_i,
    input logic                header_done_i,
    input logic [    SeqW-1:0] seq_i,
    input logic [  CountW-1:0] count_i,
    input logic [   ChanW-1:0] channel_i,
    input logic [FrameIdW-1:0] frame_i,

    // skip count for the extraction stage
    output logic              skip_valid_o,
    output logic [CountW-1:0] skip_o,

    // packet end from the extraction stage
    input logic              end_i,
    input logic [CountW-1:0] done_i,
    input logic              header_ok_i,

    // verdicts of the port
    input vbus_t vbus_i,
    input vsb_t  vsb_i,

    // host load, only while idle
    input  logic                                   load_i,
    input  logic [      ChanW-1:0]                 load_channel_i,
    input  logic [       SeqW-1:0]                 load_value_i,
    output logic [NumChannels-1:0][LoadCountW-1:0] load_count_o,

    // fault events
    output logic                gap_o,
    output logic [   ChanW-1:0] gap_channel_o,
    output logic [FrameIdW-1:0] gap_frame_o,
    output logic [        39:0] gap_seq_o,
    output logic                held_bad_o,
    output logic [   ChanW-1:0] held_channel_o,
    output logic [FrameIdW-1:0] held_frame_o,
    output logic                capture_bad_o,
    output logic [   ChanW-1:0] capture_channel_o,
    output logic [FrameIdW-1:0] capture_frame_o,

    output logic busy_o,

    // host view
    input  logic [ChanW-1:0] read_channel_i,
    output logic [ SeqW-1:0] read_committed_o,
    output logic [ SeqW-1:0] read_spec_o
);

  localparam int unsigned DiffW = SeqW + 1;

  logic [NumChannels-1:0][SeqW-1:0] spec_q;
  logic [NumChannels-1:0][SeqW-1:0] committed_q;
  logic [NumChannels-1:0][LoadCountW-1:0] load_count_q;

  // expected value of the open packet
  logic [SeqW-1:0] expected_q;
  logic [SeqW-1:0] expected;

  // sequence compare
  logic compare_q;
  logic [DiffW-1:0] diff_q;
  logic [CountW-1:0] compare_count_q;
  logic [ChanW-1:0] compare_channel_q;
  logic [FrameIdW-1:0] compare_frame_q;
  logic [39:0] compare_seq_q;
  logic [DiffW-1:0] diff;
  logic below;
  logic equal;
  logic many;
  logic gap;
  logic [CountW-1:0] skip_d;
  logic skip_valid_q;
  logic [CountW-1:0] skip_q;

  // packet end
  logic end_q;
  logic [CountW-1:0] done_q;
  logic [SeqW-1:0] end_seq_q;
  logic end_header_q;
  logic [SeqW-1:0] end_expected_q;
  logic [ChanW-1:0] end_channel_q;
  logic [FrameIdW-1:0] end_frame_q;
  logic sum_valid_q;
  logic [SeqW-1:0] sum_q;
  logic sum_header_q;
  logic [SeqW-1:0] sum_expected_q;
  logic [ChanW-1:0] sum_channel_q;
  logic [FrameIdW-1:0] sum_frame_q;
  logic next_valid_q;
  logic [SeqW-1:0] next_q;
  logic [ChanW-1:0] next_channel_q;
  logic [FrameIdW-1:0] next_frame_q;

  // verdict capture and the held capture
  logic capture;
  logic capture_pending;
  logic capture_resolved;
  logic capture_bad;
  logic held_q;
  logic [ChanW-1:0] held_channel_q;
  logic [FrameIdW-1:0] held_frame_q;
  logic [SeqW-1:0] held_value_q;
  logic held_done_hit;
  logic held_start_hit;
  logic held_resolved;
  logic held_bad;
  logic held_good;

  // compare against the expected value, a one-beat packet ends in its first cycle
  assign expected = first_i ? spec_q[first_channel_i] : expected_q;
  assign diff = {1'b0, expected_q} - {1'b0, seq_i};

  always_comb begin
    equal = diff_q == '0;
    below = !diff_q[SeqW] && !equal;
    gap   = compare_q && diff_q[SeqW];
    many  = (diff_q[SeqW-1:CountW] != '0) || (diff_q[CountW-1:0] >= compare_count_q);
    if (!below) begin
      skip_d = '0;
    end else if (many) begin
      skip_d = compare_count_q;
    end else begin
      skip_d = diff_q[CountW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      compare_q <= 1'b0;
      diff_q <= '0;
      compare_count_q <= '0;
      compare_channel_q <= '0;
      compare_frame_q <= '0;
      compare_seq_q <= '0;
      skip_valid_q <= 1'b0;
      skip_q <= '0;
    end else begin
      if (first_i) begin
        expected_q <= spec_q[first_channel_i];
      end
      compare_q <= header_done_i;
      if (header_done_i) begin
        diff_q <= diff;
        compare_count_q <= count_i;
        compare_channel_q <= channel_i;
        compare_frame_q <= frame_i;
        compare_seq_q <= seq_i[39:0];
      end
      if (first_i) begin
        skip_valid_q <= 1'b0;
      end else if (compare_q) begin
        skip_valid_q <= 1'b1;
        skip_q <= skip_d;
      end
    end
  end

  assign skip_valid_o = skip_valid_q;
  assign skip_o = skip_q;
  assign gap_o = gap;
  assign gap_channel_o = compare_channel_q;
  assign gap_frame_o = compare_frame_q;
  assign gap_seq_o = compare_seq_q;

  // speculative value at the packet end
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= 1'b0;
      done_q <= '0;
      end_seq_q <= '0;
      end_header_q <= 1'b0;
      end_expected_q <= '0;
      end_channel_q <= '0;
      end_frame_q <= '0;
      sum_valid_q <= 1'b0;
      sum_q <= '0;
      sum_header_q <= 1'b0;
      sum_expected_q <= '0;
      sum_channel_q <= '0;
      sum_frame_q <= '0;
      next_valid_q <= 1'b0;
      next_q <= '0;
      next_channel_q <= '0;
      next_frame_q <= '0;
    end else begin
      end_q <= end_i;
      if (end_i) begin
        done_q <= done_i;
        end_seq_q <= seq_i;
        end_header_q <= header_ok_i;
        end_expected_q <= expected;
        end_channel_q <= channel_i;
        end_frame_q <= frame_i;
      end
      sum_valid_q <= end_q;
      if (end_q) begin
        sum_q <= end_seq_q + SeqW'(done_q);
        sum_header_q <= end_header_q;
        sum_expected_q <= end_expected_q;
        sum_channel_q <= end_channel_q;
        sum_frame_q <= end_frame_q;
      end
      next_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        next_q <= (sum_header_q && sum_q > sum_expected_q) ? sum_q : sum_expected_q;
        next_channel_q <= sum_channel_q;
        next_frame_q <= sum_frame_q;
      end
    end
  end

  // verdict at capture, from the scoreboard and this cycle's broadcast
  always_comb begin
    capture = next_valid_q;
    capture_pending = vsb_i.pending[next_frame_q];
    capture_resolved = 1'b1;
    capture_bad = vsb_i.bad[next_frame_q];
    if (capture_pending) begin
      if (vbus_i.done && vbus_i.done_id == next_frame_q) begin
        capture_bad = !vbus_i.good;
      end else if (vbus_i.start && vbus_i.start_id == next_frame_q) begin
        capture_bad = 1'b1;
      end else begin
        capture_resolved = 1'b0;
        capture_bad = 1'b0;
      end
    end

    held_done_hit = vbus_i.done && vbus_i.done_id == held_frame_q;
    held_start_hit = vbus_i.start && vbus_i.start_id == held_frame_q;
    held_resolved = held_q && (held_done_hit || held_start_hit || capture);
    held_bad = held_resolved && !(held_done_hit && vbus_i.good);
    held_good = held_resolved && held_done_hit && vbus_i.good;
  end

  // sequence copies, a restore wins over a write to the same channel
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
      committed_q <= '0;
      held_q <= 1'b0;
      held_channel_q <= '0;
      held_frame_q <= '0;
      held_value_q <= '0;
      load_count_q <= '0;
    end else begin
      if (held_good) begin
        committed_q[held_channel_q] <= held_value_q;
      end
      if (capture) begin
        spec_q[next_channel_q] <= next_q;
        if (capture_resolved && !capture_bad) begin
          committed_q[next_channel_q] <= next_q;
        end
      end
      if (held_bad) begin
        spec_q[held_channel_q] <= committed_q[held_channel_q];
      end
      if (capture && capture_resolved && capture_bad) begin
        spec_q[next_channel_q] <= committed_q[next_channel_q];
      end
      if (load_i) begin
        spec_q[load_channel_i] <= load_value_i;
        committed_q[load_channel_i] <= load_value_i;
        load_count_q[load_channel_i] <= load_count_q[load_channel_i] + 1'b1;
      end

      if (capture && !capture_resolved) begin
        held_q <= 1'b1;
        held_channel_q <= next_channel_q;
        held_frame_q <= next_frame_q;
        held_value_q <= next_q;
      end else if (held_resolved) begin
        held_q <= 1'b0;
      end
    end
  end

  assign held_bad_o = held_bad;
  assign held_channel_o = held_channel_q;
  assign held_frame_o = held_frame_q;
  assign capture_bad_o = capture && capture_resolved && capture_bad;
  assign capture_channel_o = next_channel_q;
  assign capture_frame_o = next_frame_q;

  assign busy_o = end_q || sum_valid_q || next_valid_q || held_q;

  assign load_count_o = load_count_q;
  assign read_committed_o = committed_q[read_channel_i];
  assign read_spec_o = spec_q[read_channel_i];

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
    load_i |-> !(capture || held_q || sum_valid_q || end_q || end_i))
  else $error("sequence load while a packet is open");
  // the mac sends every verdict long before the next packet ends, so this case is only covered
  c_held_overrun :
  cover property (@(posedge clk) disable iff (!rst_ni)
    capture && held_q && !held_done_hit && !held_start_hit);
  a_skip_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) skip_valid_q |-> skip_q <= compare_count_q)
  else $error("skip count above the message count");

endmodule
