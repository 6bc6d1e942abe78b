module lpt_seq_tracker
  import lpt_pkg::*;
#(
    localparam int unsigned CountW = 16
) (
    input logic clk,
    input logic rst_ni,

    // packet header from the framer, aligned with the extraction stage
    input logic                 first_i,
    input logic  [   ChanW-1:0] first_channel_i,
    input line_e                first_line_i,
    input logic                 header_done_i,
    input logic  [    SeqW-1:0] seq_i,
    input logic  [  CountW-1:0] count_i,
    input logic  [   ChanW-1:0] channel_i,
    input logic  [FrameIdW-1:0] frame_i,

    // messages below the skip count are skipped, those from fill_first up to fill_end are fills
    output logic              skip_valid_o,
    output logic [CountW-1:0] skip_o,
    output logic [CountW-1:0] fill_first_o,
    output logic [CountW-1:0] fill_end_o,

    // packet end from the extraction stage
    input logic              end_i,
    input logic [CountW-1:0] done_i,
    input logic              header_ok_i,
    input logic              delivered_i,

    // verdicts of the port
    input vbus_t vbus_i,
    input vsb_t  vsb_i,

    // host load, only while idle
    input  logic                                   load_i,
    input  logic [      ChanW-1:0]                 load_channel_i,
    input  logic [       SeqW-1:0]                 load_value_i,
    output logic [NumChannels-1:0][LoadCountW-1:0] load_count_o,

    // fill state and faults of every channel
    input logic [FillWindowW-1:0]           window_i,
    input logic [NumChannels-1:0]           fault_i,
    input logic [NumChannels-1:0]           fill_open_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_low_i,
    input logic [NumChannels-1:0][SeqW-1:0] fill_high_i,
    input logic [NumChannels-1:0]           fill_line_i,

    // outcome of the sequence compare
    output logic                 fault_o,
    output logic                 gap_count_o,
    output logic                 event_o,
    output logic  [         7:0] event_code_o,
    output logic  [        39:0] event_data_o,
    output logic  [   ChanW-1:0] compare_channel_o,
    output logic  [FrameIdW-1:0] compare_frame_o,
    output logic                 open_o,
    output logic  [    SeqW-1:0] open_low_o,
    output logic  [    SeqW-1:0] open_high_o,
    output line_e                open_line_o,

    // fill packet at its capture
    output logic                 update_o,
    output logic  [   ChanW-1:0] update_channel_o,
    output logic  [    SeqW-1:0] update_low_o,
    output logic                 update_passes_o,
    output line_e                update_line_o,
    output logic  [FrameIdW-1:0] update_frame_o,

    // verdicts
    output logic                held_bad_o,
    output logic [   ChanW-1:0] held_channel_o,
    output logic [FrameIdW-1:0] held_frame_o,
    output logic                capture_bad_o,
    output logic [   ChanW-1:0] capture_channel_o,
    output logic [FrameIdW-1:0] capture_frame_o,

    // per line counts, index 0 for line A
    output logic [1:0]      delivered_count_o,
    output logic [1:0]      skipped_count_o,
    output logic [1:0][1:0] skipped_bad_count_o,

    output logic busy_o,

    // host view
    input  logic [ChanW-1:0] read_channel_i,
    output logic [ SeqW-1:0] read_committed_o,
    output logic [ SeqW-1:0] read_spec_o,

    // speculative copies, read by the record checks only
    output logic [NumChannels-1:0][SeqW-1:0] expected_o
);

  logic [NumChannels-1:0][SeqW-1:0] spec_q;
  logic [NumChannels-1:0][SeqW-1:0] committed_q;
  logic [NumChannels-1:0][LoadCountW-1:0] load_count_q;

  // expected value and fill range of the open packet
  logic [SeqW-1:0] expected_q;
  logic [SeqW-1:0] expected;
  logic [SeqW-1:0] range_low_q;
  logic [SeqW-1:0] range_high_q;
  logic range_line_q;
  line_e packet_line_q;

  // sequence compare
  logic compare_q;
  logic [SeqW-1:0] diff_q;
  logic [SeqW-1:0] rise_q;
  logic [SeqW-1:0] low_diff_q;
  logic [SeqW-1:0] high_diff_q;
  logic [CountW-1:0] compare_count_q;
  logic [ChanW-1:0] compare_channel_q;
  logic [FrameIdW-1:0] compare_frame_q;
  logic [SeqW-1:0] compare_seq_q;
  logic [SeqW-1:0] diff;
  logic below;
  logic equal;
  logic rise;
  logic many;
  logic range_open;
  logic other_line;
  logic low_inside;
  logic high_many;
  logic long_gap;
  logic window_on;
  logic [FillLenW-1:0] range_length;
  logic case_gap;
  logic case_open;
  logic case_long;
  logic case_second;
  logic case_lost;
  logic case_fill;
  logic whole;
  logic [CountW-1:0] skip_d;
  logic [CountW-1:0] fill_first_d;
  logic [CountW-1:0] fill_end_d;
  logic skip_valid_q;
  logic [CountW-1:0] skip_q;
  logic [CountW-1:0] fill_first_q;
  logic [CountW-1:0] fill_end_q;
  logic packet_fill_q;
  logic packet_whole_q;
  logic opener_q;
  logic [ChanW-1:0] opener_channel_q;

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
  logic sum_fill_q;
  logic sum_whole_q;
  line_e sum_line_q;
  logic [SeqW-1:0] sum_low_q;
  logic [SeqW-1:0] sum_high_q;
  logic next_valid_q;
  logic [SeqW-1:0] next_q;
  logic [ChanW-1:0] next_channel_q;
  logic [FrameIdW-1:0] next_frame_q;
  logic next_fill_q;
  logic next_whole_q;
  line_e next_line_q;
  logic [SeqW-1:0] next_low_q;
  logic next_passes_q;

  // verdict capture and the held capture
  logic capture;
  logic capture_pending;
  logic capture_resolved;
  logic capture_bad;
  logic capture_skipped;
  logic capture_restore;
  logic held_q;
  logic [ChanW-1:0] held_channel_q;
  logic [FrameIdW-1:0] held_frame_q;
  logic [SeqW-1:0] held_value_q;
  logic held_whole_q;
  line_e held_line_q;
  logic held_done_hit;
  logic held_start_hit;
  logic held_resolved;
  logic held_bad;
  logic held_good;
  logic held_skipped;
  logic held_restore;

  // compare against the expected value, a one-beat packet ends in its first cycle
  assign expected = first_i ? spec_q[first_channel_i] : expected_q;
  assign diff = expected_q - seq_i;

  // sequence and fill cases
  always_comb begin
    // a packet exactly 2^63 from the expected number is taken as a gap
    equal = diff_q == '0;
    rise  = diff_q[SeqW-1];
    below = !rise && !equal;
    many  = (diff_q[SeqW-1:CountW] != '0) || (diff_q[CountW-1:0] >= compare_count_q);
    if (!below) begin
      skip_d = '0;
    end else if (many) begin
      skip_d = compare_count_q;
    end else begin
      skip_d = diff_q[CountW-1:0];
    end

    window_on = window_i != '0;
    range_open = fill_open_i[compare_channel_q];
    other_line = packet_line_q != line_e'(range_line_q);
    low_inside = low_diff_q[SeqW-1:CountW] == '0 && low_diff_q[CountW-1:0] < compare_count_q;
    high_many = (high_diff_q[SeqW-1:CountW] != '0) || (high_diff_q[CountW-1:0] >= compare_count_q);
    long_gap = rise_q[SeqW-1:FillLenW] != '0;
    range_length = range_high_q[FillLenW-1:0] - range_low_q[FillLenW-1:0] + 1'b1;

    case_second = compare_q && range_open && rise;
    case_fill = compare_q && range_open && !rise && other_line && low_inside;
    case_lost = compare_q && range_open && other_line && low_diff_q[SeqW-1] && !rise;
    case_open = compare_q && !range_open && rise && !fault_i[compare_channel_q] && window_on &&
        !long_gap;
    case_long = compare_q && !range_open && rise && !fault_i[compare_channel_q] && window_on &&
        long_gap;
    case_gap = compare_q && !range_open && rise && !case_open && !case_long;
    whole = below && many && !case_fill;

    fill_first_d = '0;
    fill_end_d = '0;
    if (case_fill) begin
      fill_first_d = low_diff_q[CountW-1:0];
      fill_end_d   = high_many ? compare_count_q : high_diff_q[CountW-1:0] + 1'b1;
    end

    event_code_o = EvRangeFault;
    event_data_o = {16'd0, range_length, 3'd0, range_line_q, 4'd2};
    if (case_gap) begin
      event_code_o = EvSeqGap;
      event_data_o = compare_seq_q[39:0];
    end else if (case_open) begin
      event_code_o = EvRangeOpen;
      event_data_o = {23'd0, packet_line_q, rise_q[FillLenW-1:0]};
    end else if (case_long) begin
      event_data_o = {16'd0, 16'd0, 3'd0, packet_line_q, 4'd4};
    end else if (case_lost) begin
      event_data_o = {16'd0, range_length, 3'd0, range_line_q, 4'd3};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      range_low_q <= '0;
      range_high_q <= '0;
      range_line_q <= 1'b0;
      packet_line_q <= LineA;
      compare_q <= 1'b0;
      diff_q <= '0;
      rise_q <= '0;
      low_diff_q <= '0;
      high_diff_q <= '0;
      compare_count_q <= '0;
      compare_channel_q <= '0;
      compare_frame_q <= '0;
      compare_seq_q <= '0;
      skip_valid_q <= 1'b0;
      skip_q <= '0;
      fill_first_q <= '0;
      fill_end_q <= '0;
      packet_fill_q <= 1'b0;
      packet_whole_q <= 1'b0;
      opener_q <= 1'b0;
      opener_channel_q <= '0;
    end else begin
      if (first_i) begin
        expected_q <= spec_q[first_channel_i];
        range_low_q <= fill_low_i[first_channel_i];
        range_high_q <= fill_high_i[first_channel_i];
        range_line_q <= fill_line_i[first_channel_i];
        packet_line_q <= first_line_i;
      end
      compare_q <= header_done_i;
      if (header_done_i) begin
        diff_q <= diff;
        rise_q <= seq_i - expected_q;
        low_diff_q <= range_low_q - seq_i;
        high_diff_q <= range_high_q - seq_i;
        compare_count_q <= count_i;
        compare_channel_q <= channel_i;
        compare_frame_q <= frame_i;
        compare_seq_q <= seq_i;
      end
      if (first_i) begin
        skip_valid_q   <= 1'b0;
        packet_fill_q  <= 1'b0;
        packet_whole_q <= 1'b0;
      end else if (compare_q) begin
        skip_valid_q <= 1'b1;
        skip_q <= skip_d;
        fill_first_q <= fill_first_d;
        fill_end_q <= fill_end_d;
        packet_fill_q <= case_fill;
        packet_whole_q <= whole;
      end
      if (case_open) begin
        opener_q <= 1'b1;
        opener_channel_q <= compare_channel_q;
      end else if (capture) begin
        opener_q <= 1'b0;
      end
    end
  end

  assign skip_valid_o = skip_valid_q;
  assign skip_o = skip_q;
  assign fill_first_o = fill_first_q;
  assign fill_end_o = fill_end_q;
  assign fault_o = case_gap || case_long || case_second || case_lost;
  assign gap_count_o = case_gap || case_open || case_long || case_second;
  assign event_o = case_gap || case_open || case_long || case_second || case_lost;
  assign compare_channel_o = compare_channel_q;
  assign compare_frame_o = compare_frame_q;
  assign open_o = case_open;
  assign open_low_o = expected_q;
  assign open_high_o = compare_seq_q - 1'b1;
  assign open_line_o = packet_line_q;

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
      sum_fill_q <= 1'b0;
      sum_whole_q <= 1'b0;
      sum_line_q <= LineA;
      sum_low_q <= '0;
      sum_high_q <= '0;
      next_valid_q <= 1'b0;
      next_q <= '0;
      next_channel_q <= '0;
      next_frame_q <= '0;
      next_fill_q <= 1'b0;
      next_whole_q <= 1'b0;
      next_line_q <= LineA;
      next_low_q <= '0;
      next_passes_q <= 1'b0;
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
        sum_fill_q <= compare_q ? case_fill : packet_fill_q;
        sum_whole_q <= compare_q ? whole : packet_whole_q;
        sum_line_q <= packet_line_q;
        sum_low_q <= range_low_q;
        sum_high_q <= range_high_q;
      end
      next_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        next_q <= (sum_header_q && seq_after(sum_q, sum_expected_q)) ? sum_q : sum_expected_q;
        next_channel_q <= sum_channel_q;
        next_frame_q <= sum_frame_q;
        next_fill_q <= sum_fill_q && sum_header_q;
        next_whole_q <= sum_whole_q;
        next_line_q <= sum_line_q;
        next_low_q <= seq_after(sum_q, sum_low_q) ? sum_q : sum_low_q;
        next_passes_q <= seq_after(sum_q, sum_low_q) ? seq_after(sum_q, sum_high_q) :
            seq_after(sum_low_q, sum_high_q);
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

    // a bad verdict on a packet skipped whole is only counted while gap fill is on
    capture_skipped = capture && capture_resolved && capture_bad && next_whole_q && window_on;
    capture_restore = capture && capture_resolved && capture_bad && !capture_skipped;
    held_skipped = held_bad && held_whole_q && window_on;
    held_restore = held_bad && !held_skipped;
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
      held_whole_q <= 1'b0;
      held_line_q <= LineA;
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
      if (held_restore) begin
        spec_q[held_channel_q] <= committed_q[held_channel_q];
      end
      if (capture_restore) begin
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
        held_whole_q <= next_whole_q;
        held_line_q <= next_line_q;
      end else if (held_resolved) begin
        held_q <= 1'b0;
      end
    end
  end

  assign held_bad_o = held_restore;
  assign held_channel_o = held_channel_q;
  assign held_frame_o = held_frame_q;
  assign capture_bad_o = capture_restore;
  assign capture_channel_o = next_channel_q;
  assign capture_frame_o = next_frame_q;

  assign update_o = capture && next_fill_q;
  assign update_channel_o = next_channel_q;
  assign update_low_o = next_low_q;
  assign update_passes_o = next_passes_q;
  assign update_line_o = next_line_q;
  assign update_frame_o = next_frame_q;

  always_comb begin
    for (int line = 0; line < 2; line++) begin
      delivered_count_o[line] = capture && delivered_i && next_line_q == line_e'(line);
      skipped_count_o[line] = capture && next_whole_q && next_line_q == line_e'(line);
      skipped_bad_count_o[line] = 2'(capture_skipped && next_line_q == line_e'(line)) +
          2'(held_skipped && held_line_q == line_e'(line));
    end
  end

  assign busy_o = end_q || sum_valid_q || next_valid_q || held_q;

  assign load_count_o = load_count_q;
  assign read_committed_o = committed_q[read_channel_i];
  assign read_spec_o = spec_q[read_channel_i];
  assign expected_o = spec_q;

  // a restore between a packet's first beat and its capture can leave the channel after
  // the packet's own copy, and the capture then moves it back, so the checks keep that copy
  logic [SeqW-1:0] next_expected_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_expected_q <= '0;
    end else if (sum_valid_q) begin
      next_expected_q <= sum_expected_q;
    end
  end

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
  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !skip_valid_q || (fill_first_q <= fill_end_q && fill_end_q <= skip_q))
  else $error("fill messages outside the skipped ones");
  a_one_case :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {case_gap, case_open, case_long, case_second, case_lost, case_fill}
  ))
  else $error("packet in two sequence cases");

  // each check is one expression, as the proofs take them, and the range of the packet
  // that opened it lies before the expected number until that packet's capture
  for (genvar channel = 0; channel < NumChannels; channel++) begin : gen_checks
    a_range_below :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !fill_open_i[channel] || (opener_q && opener_channel_q == ChanW'(channel)) ||
        seq_after(spec_q[channel], fill_high_i[channel]))
    else $error("open range not before the expected number");
    a_spec_rises :
    assert property (@(posedge clk) disable iff (!rst_ni) $past(
        held_restore && held_channel_q == ChanW'(channel)
    ) || $past(
        capture_restore && next_channel_q == ChanW'(channel)
    ) || $past(
        load_i && load_channel_i == ChanW'(channel)
    ) || ($past(
        capture && next_channel_q == ChanW'(channel) && seq_after(spec_q[channel], next_expected_q)
    ) && !seq_after(
        $past(next_expected_q), spec_q[channel]
    )) || spec_q[channel] == $past(
        spec_q[channel]
    ) || seq_after(
        spec_q[channel], $past(spec_q[channel])
    ))
    else $error("expected number moved back without a restore or a load");
  end

endmodule
