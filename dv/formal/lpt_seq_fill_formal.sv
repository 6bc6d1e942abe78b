module lpt_seq_fill_formal
  import lpt_pkg::*;
#(
    // free low bits of every sequence number above a base
    parameter int unsigned SeqBits = 5,
    // the base lies this far below 2^64, or at 0
    parameter int unsigned BelowWrap = 0,
    // free low bits of the message count and the fill window
    parameter int unsigned CountBits = 2,
    parameter int unsigned WindowBits = 5,
    parameter bit Covers = 1'b0
) (
    input logic clk,
    input logic rst_ni,

    // packets
    input logic                  start_i,
    input logic                  header_i,
    input logic                  end_i,
    input logic                  channel_i,
    input line_e                 line_i,
    input logic  [  SeqBits-1:0] seq_i,
    input logic  [CountBits-1:0] count_i,
    input logic  [ FrameIdW-1:0] frame_i,
    input logic  [CountBits-1:0] done_i,
    input logic                  delivered_i,
    input logic  [CountBits-1:0] pick_i,
    input logic                  track_i,
    input vbus_t                 vbus_i,
    input vsb_t                  vsb_i,

    // host and other fault sources
    input logic                  load_i,
    input logic                  load_channel_i,
    input logic [   SeqBits-1:0] load_value_i,
    input logic [WindowBits-1:0] window_i,
    input logic                  link_up_i,
    input logic                  malformed_i,
    input logic                  malformed_channel_i,
    input logic                  clear_i,
    input logic                  clear_channel_i,
    input logic [           7:0] clear_count_i,
    input logic [     ChanW-1:0] read_channel_i
);

  localparam int unsigned CountW = 16;
  localparam logic [SeqW-1:0] Base = SeqW'(0) - SeqW'(BelowWrap);

  // start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // packet framing: one packet at a time, the header done once at least a
  // cycle after the first beat, the end at or after the header
  logic in_packet_q;
  logic header_seen_q;
  logic [2:0] since_end_q;
  logic first;
  logic header;
  logic packet_end;
  logic [ChanW-1:0] packet_channel_q;
  line_e packet_line_q;
  logic [SeqW-1:0] packet_seq_q;
  logic [CountW-1:0] packet_count_q;
  logic [FrameIdW-1:0] packet_frame_q;

  assign first = start_i && !in_packet_q && (since_end_q >= 3'd3) && !load_i;
  assign header = header_i && in_packet_q && !header_seen_q;
  assign packet_end = end_i && in_packet_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      header_seen_q <= 1'b0;
      since_end_q <= 3'd4;
      packet_channel_q <= '0;
      packet_line_q <= LineA;
      packet_seq_q <= '0;
      packet_count_q <= '0;
      packet_frame_q <= '0;
    end else begin
      if (first) begin
        in_packet_q <= 1'b1;
        header_seen_q <= 1'b0;
        packet_channel_q <= ChanW'(channel_i);
        packet_line_q <= line_i;
        packet_seq_q <= Base + SeqW'(seq_i);
        packet_count_q <= CountW'(count_i);
        packet_frame_q <= frame_i;
      end else begin
        if (header) begin
          header_seen_q <= 1'b1;
        end
        if (packet_end) begin
          in_packet_q <= 1'b0;
        end
      end
      if (packet_end) begin
        since_end_q <= '0;
      end else if (since_end_q != 3'd4) begin
        since_end_q <= since_end_q + 1'b1;
      end
    end
  end

  // a packet ends with at most its count of messages, and the framer flags
  // its header as whole from the cycle of header_done on
  logic header_ok;
  logic [CountW-1:0] done;

  assign header_ok = header_seen_q || header;
  assign done = CountW'(done_i);

  always_comb begin
    if (rst_ni && packet_end && header_ok) begin
      assume (done <= packet_count_q);
    end
  end

  // tracker and fill ranges, wired as in the decoder
  logic skip_valid;
  logic [CountW-1:0] skip;
  logic [CountW-1:0] fill_first;
  logic [CountW-1:0] fill_end;
  logic [NumChannels-1:0][LoadCountW-1:0] load_count;
  logic [FillWindowW-1:0] window;
  logic [NumChannels-1:0] fault;
  logic [NumChannels-1:0] fill_open;
  logic [NumChannels-1:0][SeqW-1:0] fill_low;
  logic [NumChannels-1:0][SeqW-1:0] fill_high;
  logic [NumChannels-1:0] fill_line;
  logic [NumChannels-1:0][FillWindowW-1:0] fill_deadline;
  logic [NumChannels-1:0][FillLenW-1:0] fill_length;
  logic compare_fault;
  logic gap_count;
  logic compare_event;
  logic [7:0] event_code;
  logic [39:0] event_data;
  logic [ChanW-1:0] compare_channel;
  logic [FrameIdW-1:0] compare_frame;
  logic open;
  logic [SeqW-1:0] open_low;
  logic [SeqW-1:0] open_high;
  logic open_line;
  logic update;
  logic [ChanW-1:0] update_channel;
  logic [SeqW-1:0] update_low;
  logic update_passes;
  logic update_line;
  logic [FrameIdW-1:0] update_frame;
  logic held_bad;
  logic [ChanW-1:0] held_channel;
  logic [FrameIdW-1:0] held_frame;
  logic capture_bad;
  logic [ChanW-1:0] capture_channel;
  logic [FrameIdW-1:0] capture_frame;
  logic [1:0] delivered_count;
  logic [1:0] skipped_count;
  logic [1:0][1:0] skipped_bad_count;
  logic busy;
  logic [SeqW-1:0] read_committed;
  logic [SeqW-1:0] read_spec;
  logic [NumChannels-1:0][SeqW-1:0] expected;
  logic load;

  assign window = FillWindowW'(window_i);
  assign load   = load_i && !in_packet_q && !busy && !end_i;

  lpt_seq_tracker u_dut (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .first_i            (first),
      .first_channel_i    (first ? ChanW'(channel_i) : packet_channel_q),
      .first_line_i       (first ? line_i : packet_line_q),
      .header_done_i      (header),
      .seq_i              (packet_seq_q),
      .count_i            (packet_count_q),
      .channel_i          (packet_channel_q),
      .frame_i            (packet_frame_q),
      .skip_valid_o       (skip_valid),
      .skip_o             (skip),
      .fill_first_o       (fill_first),
      .fill_end_o         (fill_end),
      .end_i              (packet_end),
      .done_i             (done),
      .header_ok_i        (header_ok),
      .delivered_i        (delivered_i),
      .vbus_i             (vbus_i),
      .vsb_i              (vsb_i),
      .load_i             (load),
      .load_channel_i     (ChanW'(load_channel_i)),
      .load_value_i       (Base + SeqW'(load_value_i)),
      .load_count_o       (load_count),
      .window_i           (window),
      .fault_i            (fault),
      .fill_open_i        (fill_open),
      .fill_low_i         (fill_low),
      .fill_high_i        (fill_high),
      .fill_line_i        (fill_line),
      .fault_o            (compare_fault),
      .gap_count_o        (gap_count),
      .event_o            (compare_event),
      .event_code_o       (event_code),
      .event_data_o       (event_data),
      .compare_channel_o  (compare_channel),
      .compare_frame_o    (compare_frame),
      .open_o             (open),
      .open_low_o         (open_low),
      .open_high_o        (open_high),
      .open_line_o        (open_line),
      .update_o           (update),
      .update_channel_o   (update_channel),
      .update_low_o       (update_low),
      .update_passes_o    (update_passes),
      .update_line_o      (update_line),
      .update_frame_o     (update_frame),
      .held_bad_o         (held_bad),
      .held_channel_o     (held_channel),
      .held_frame_o       (held_frame),
      .capture_bad_o      (capture_bad),
      .capture_channel_o  (capture_channel),
      .capture_frame_o    (capture_frame),
      .delivered_count_o  (delivered_count),
      .skipped_count_o    (skipped_count),
      .skipped_bad_count_o(skipped_bad_count),
      .busy_o             (busy),
      .read_channel_i     (read_channel_i),
      .read_committed_o   (read_committed),
      .read_spec_o        (read_spec),
      .expected_o         (expected)
  );

  // The fault unit holds the fill ranges beside the faults that close them.
  // A malformed packet, a link loss and the host's clear of a fault are left
  // free, and the masks are not written.
  logic [NumChannels-1:0][7:0] fault_count;
  logic [NumChannels-1:0][7:0] mask;
  logic [7:0] inhibit;
  logic [7:0] fault_pulse;
  event_t fault_event;
  vflag_t bad;
  logic malformed_count;
  logic [1:0] bad_count;
  logic [4:0] drop_count;
  logic opened;

  lpt_feed_faults u_faults (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .link_up_i          (link_up_i),
      .compare_fault_i    (compare_fault),
      .compare_event_i    (compare_event),
      .compare_code_i     (event_code),
      .compare_data_i     (event_data),
      .compare_channel_i  (compare_channel),
      .compare_frame_i    (compare_frame),
      .malformed_i        (malformed_i),
      .malformed_channel_i(ChanW'(malformed_channel_i)),
      .malformed_frame_i  (packet_frame_q),
      .malformed_index_i  (done),
      .malformed_cause_i  (4'd5),
      .resp_malformed_i   (1'b0),
      .resp_channel_i     ('0),
      .resp_frame_i       ('0),
      .resp_cause_i       ('0),
      .held_bad_i         (held_bad),
      .held_channel_i     (held_channel),
      .held_frame_i       (held_frame),
      .capture_bad_i      (capture_bad),
      .capture_channel_i  (capture_channel),
      .capture_frame_i    (capture_frame),
      .load_i             (load),
      .load_channel_i     (ChanW'(load_channel_i)),
      .open_i             (open),
      .open_low_i         (open_low),
      .open_high_i        (open_high),
      .open_line_i        (open_line),
      .window_i           (window),
      .update_i           (update),
      .update_channel_i   (update_channel),
      .update_low_i       (update_low),
      .update_passes_i    (update_passes),
      .update_line_i      (update_line),
      .update_frame_i     (update_frame),
      .fill_open_o        (fill_open),
      .fill_low_o         (fill_low),
      .fill_high_o        (fill_high),
      .fill_line_o        (fill_line),
      .fill_deadline_o    (fill_deadline),
      .fill_length_o      (fill_length),
      .opened_o           (opened),
      .clear_i            (clear_i),
      .clear_channel_i    (ChanW'(clear_channel_i)),
      .clear_count_i      (clear_count_i),
      .mask_write_i       (1'b0),
      .mask_word_i        ('0),
      .mask_data_i        ('0),
      .fault_o            (fault),
      .fault_count_o      (fault_count),
      .mask_o             (mask),
      .inhibit_o          (inhibit),
      .fault_pulse_o      (fault_pulse),
      .event_o            (fault_event),
      .bad_o              (bad),
      .malformed_count_o  (malformed_count),
      .bad_count_o        (bad_count),
      .drop_count_o       (drop_count)
  );

  // The packet is captured three cycles after its end. Message i is decoded
  // when it lies below the packet's done count and at or above the skip
  // count or in the fill span, which is how the extraction stage takes the
  // tracker's counts. One of them, picked by pick_i, is handed to the checker
  // as a record in the capture cycle.
  logic [2:0] end_q;
  logic [CountW-1:0] done_q;
  logic header_ok_q;
  logic [CountW-1:0] index;
  logic decoded;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= '0;
      done_q <= '0;
      header_ok_q <= 1'b0;
    end else begin
      end_q <= {end_q[1:0], packet_end};
      if (packet_end) begin
        done_q <= done;
        header_ok_q <= header_ok;
      end
    end
  end

  assign index = CountW'(pick_i);
  assign decoded = end_q[2] && header_ok_q && skip_valid && (index < done_q) &&
      ((index >= skip) || ((index >= fill_first) && (index < fill_end)));

  // Signals of the tracker and of the checker bound into it, connected by the
  // proof script after flattening. Those that feed the record checker are
  // nets, because the reader drives an undriven variable with x.
  logic [NumChannels-1:0] above;
  logic [NumChannels-1:0] order;
  logic [NumChannels-1:0] grown;
  logic range_ahead;
  logic range_stale;
  logic opener_lost;
  logic skip_short;
  logic fill_outside;
  logic update_outside;
  logic crowded;
  wire active;
  wire [ChanW-1:0] active_channel;
  wire span;
  wire tracker_capture;
  logic [NumChannels-1:0][SeqW-1:0] committed;
  logic held;
  logic [SeqW-1:0] held_value;
  wire [SeqW-1:0] packet_expected;
  wire [SeqW-1:0] range_low;
  wire [SeqW-1:0] range_high;
  logic compare;
  logic compared;
  logic [SeqW-1:0] compare_seq;
  logic [CountW-1:0] compare_count;

  logic repeat_seen;
  logic settled_above;
  logic settled_in_range;
  logic settled_in_span;
  logic settled_above_packet;
  logic following;
  logic settled;
  logic [ChanW-1:0] followed_channel;
  logic [SeqW-1:0] followed_seq;

  lpt_seq_record_props u_record_props (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .track_i               (track_i),
      .record_i              (decoded),
      .record_channel_i      (packet_channel_q),
      .record_seq_i          (packet_seq_q + SeqW'(index)),
      .held_bad_i            (held_bad),
      .held_channel_i        (held_channel),
      .capture_bad_i         (capture_bad),
      .capture_channel_i     (capture_channel),
      .load_i                (load),
      .load_channel_i        (ChanW'(load_channel_i)),
      .capture_i             (tracker_capture),
      .expected_i            (expected),
      .fill_open_i           (fill_open),
      .fill_low_i            (fill_low),
      .fill_high_i           (fill_high),
      .active_i              (active),
      .active_channel_i      (active_channel),
      .active_expected_i     (packet_expected),
      .span_i                (span),
      .relaxed_i             (1'b0),
      .span_low_i            (range_low),
      .span_high_i           (range_high),
      .repeat_o              (repeat_seen),
      .settled_above_o       (settled_above),
      .settled_in_range_o    (settled_in_range),
      .settled_in_span_o     (settled_in_span),
      .settled_above_packet_o(settled_above_packet)
  );

  always_comb begin
    if (rst_ni) begin
      a_one_record_per_number : assert (!repeat_seen);
      a_range_below_expected : assert (above == '0);
      a_range_in_order : assert (order == '0);
      a_range_never_grows : assert (grown == '0);
    end
  end

  // strengthening invariants of the design, also run in simulation by the checkers
  always_comb begin
    if (rst_ni) begin
      a_range_below_packet : assert (!range_ahead);
      a_range_as_read : assert (!range_stale);
      a_opener_in_hand : assert (!opener_lost);
      a_skip_reaches_expected : assert (!skip_short);
      a_fill_inside_range : assert (!fill_outside);
      a_update_inside_range : assert (!update_outside);
      a_packet_spacing : assert (!crowded);
      a_settled_below_expected : assert (!settled_above);
      a_settled_outside_range : assert (!settled_in_range);
      a_settled_outside_span : assert (!settled_in_span);
      a_settled_below_packet : assert (!settled_above_packet);
      a_open_without_fault : assert ((fault & fill_open) == '0);
      a_skip_bound :
      assert (!compared || (skip <= compare_count && fill_first <= fill_end && fill_end <= skip));
    end
  end

  // invariants of this wrapper's packet model and of the small size
  localparam logic [SeqW-1:0] SeqLimit = SeqW'(2) << SeqBits;
  logic [2:0] stage;
  logic sizes_kept;

  function automatic logic bounded(input logic [SeqW-1:0] number);
    return number - Base < SeqLimit;
  endfunction

  assign stage = in_packet_q ? 3'd4 : since_end_q;

  // channels 2 to 15 stay at reset, and every number of 0 and 1 stays small
  always_comb begin
    sizes_kept = bounded(packet_expected) && bounded(range_low) && bounded(range_high);
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (channel < 2) begin
        sizes_kept &= bounded(expected[channel]) && bounded(committed[channel]) &&
            bounded(fill_low[channel]) && bounded(fill_high[channel]);
      end else begin
        sizes_kept &= expected[channel] == '0 && committed[channel] == '0 && !fill_open[channel] &&
            fill_low[channel] == '0 && fill_high[channel] == '0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_model_packet : assert (active == (in_packet_q || end_q != '0));
      a_model_stages :
      assert (in_packet_q ? (end_q == '0 && since_end_q == 3'd4) :
                                 (end_q == ((stage < 3'd3) ? (3'd1 << stage) : 3'd0)));
      a_model_channel : assert (!active || active_channel == packet_channel_q);
      a_model_header : assert (!in_packet_q || header_seen_q == (compare || compared));
      a_model_compare :
      assert (!(compare || compared) || (compare_seq == packet_seq_q &&
                                              compare_count == packet_count_q &&
                                              compare_channel == packet_channel_q));
      a_model_follow :
      assert (!following || (followed_channel < ChanW'(2) && bounded(followed_seq)));
      a_model_settled : assert (!following || settled);
      a_model_held : assert (!held || (held_channel < ChanW'(2) && bounded(held_value)));
      a_model_packet_seq :
      assert (packet_channel_q < ChanW'(2) &&
                                   packet_count_q < CountW'(1 << CountBits) &&
                                   done_q < CountW'(1 << CountBits) && packet_seq_q - Base < SeqW'(1) << SeqBits);
      a_model_small : assert (sizes_kept);
    end
  end

  // reach: each way a range closes
  always_comb begin
    if (rst_ni && Covers) begin
      c_open : cover (open);
      c_filled : cover (update && update_passes && fill_open[update_channel]);
      c_fill_record :
      cover (decoded && (index < fill_end) && (index >= fill_first) && (index < skip));
      c_expire : cover (fill_open[0] && (fill_deadline[0] == FillWindowW'(1)) && !update);
      c_second_gap : cover (compare_fault && fill_open[compare_channel]);
      c_load_close : cover (load && fill_open[ChanW'(load_channel_i)]);
      c_restore_close :
      cover ((capture_bad || held_bad) && (fill_open[capture_channel] || fill_open[held_channel]));
      c_skipped_bad : cover (skipped_bad_count != '0);
    end
  end

  // reach: numbers that pass 2^64 - 1
  function automatic logic before_wrap(input logic [SeqW-1:0] number);
    return number - Base < SeqW'(BelowWrap);
  endfunction

  always_comb begin
    if (rst_ni && Covers && BelowWrap != 0) begin
      c_wrap_record :
      cover (decoded && before_wrap(packet_seq_q) && !before_wrap(packet_seq_q + SeqW'(index)));
      c_wrap_filled :
      cover (update && update_passes && fill_open[update_channel] &&
             before_wrap(fill_low[update_channel]) && !before_wrap(update_low));
      c_wrap_copy_skipped :
      cover (compared && (compare_count != '0) && (skip == compare_count) && (packet_line_q == LineB) &&
             before_wrap(packet_seq_q) && !before_wrap(packet_expected) && following && settled &&
             (followed_channel == packet_channel_q) && (followed_seq - packet_seq_q < compare_count));
      c_wrap_open_filled :
      cover (update && update_passes && fill_open[update_channel] &&
             (update_line != fill_line[update_channel]) && before_wrap(fill_high[update_channel]) &&
             !before_wrap(expected[update_channel]));
      c_wrap_gap :
      cover (gap_count && compare_fault && !fill_open[compare_channel] && (compare_count != '0) &&
             before_wrap(packet_expected) && !before_wrap(compare_seq - 1'b1));
      c_wrap_gap_range :
      cover (open && (compare_count != '0) && before_wrap(open_low) && !before_wrap(open_high));
    end
  end

endmodule
