// a record is followed for 100,000 cycles, so that one test checks many numbers
bind lpt_feed_decoder lpt_seq_record_props #(
    .FollowCycles(100000)
) u_record_props (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .track_i          (1'b1),
    .record_i         (trig_o.valid),
    .record_channel_i (trig_o.channel),
    .record_seq_i     (trig_o.seq),
    .held_bad_i       (held_bad),
    .held_channel_i   (held_channel),
    .capture_bad_i    (capture_bad),
    .capture_channel_i(capture_channel),
    .load_i           (seq_load),
    .load_channel_i   (seq_load_channel),
    .repeat_o         ()
);
