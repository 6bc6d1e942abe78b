// a record is followed for 100,000 cycles, so that one test checks many numbers
bind lpt_feed_decoder lpt_seq_record_props #(
    .FollowCycles(100000)
) u_record_props (
    .clk                   (clk),
    .rst_ni                (rst_ni),
    .track_i               (1'b1),
    .record_i              (trig_o.valid),
    .record_channel_i      (trig_o.channel),
    .record_seq_i          (trig_o.seq),
    .held_bad_i            (held_bad),
    .held_channel_i        (held_channel),
    .capture_bad_i         (capture_bad),
    .capture_channel_i     (capture_channel),
    .load_i                (seq_load),
    .load_channel_i        (seq_load_channel),
    .capture_i             (u_seq_tracker.capture),
    .expected_i            (seq_expected),
    .fill_open_i           (fill_open),
    .fill_low_i            (fill_low),
    .fill_high_i           (fill_high),
    .active_i              (u_seq_tracker.u_range_props.active_o),
    .active_channel_i      (u_seq_tracker.u_range_props.active_channel_o),
    .active_expected_i     (u_seq_tracker.expected_q),
    .span_i                (u_seq_tracker.u_range_props.span_o),
    .relaxed_i             (u_seq_tracker.u_range_props.relaxed_o),
    .span_low_i            (u_seq_tracker.range_low_q),
    .span_high_i           (u_seq_tracker.range_high_q),
    .repeat_o              (),
    .settled_above_o       (),
    .settled_in_range_o    (),
    .settled_in_span_o     (),
    .settled_above_packet_o()
);
