`ifdef LPT_SEQ_UNSPACED
`define LPT_SEQ_SPACED 1'b0
`else
`define LPT_SEQ_SPACED 1'b1
`endif

bind lpt_seq_tracker lpt_seq_range_props #(
    .Spaced(`LPT_SEQ_SPACED)
) u_range_props (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .fill_open_i      (fill_open_i),
    .fill_low_i       (fill_low_i),
    .fill_high_i      (fill_high_i),
    .fill_line_i      (fill_line_i),
    .expected_i       (spec_q),
    .opening_i        (open_o),
    .opening_channel_i(compare_channel_q),
    .capture_i        (capture),
    .first_i          (first_i),
    .first_channel_i  (first_channel_i),
    .packet_expected_i(expected_q),
    .range_low_i      (range_low_q),
    .range_high_i     (range_high_q),
    .range_line_i     (range_line_q),
    .compared_i       (skip_valid_q),
    .compare_seq_i    (compare_seq_q),
    .compare_count_i  (compare_count_q),
    .skip_i           (skip_q),
    .fill_first_i     (fill_first_q),
    .fill_end_i       (fill_end_q),
    .packet_fill_i    (packet_fill_q),
    .end_valid_i      (end_q),
    .end_header_i     (end_header_q),
    .end_seq_i        (end_seq_q),
    .sum_valid_i      (sum_valid_q),
    .sum_header_i     (sum_header_q),
    .sum_i            (sum_q),
    .next_fill_i      (next_fill_q),
    .next_i           (next_q),
    .next_low_i       (next_low_q),
    .next_passes_i    (next_passes_q),
    .above_o          (),
    .order_o          (),
    .grown_o          (),
    .range_ahead_o    (),
    .range_stale_o    (),
    .opener_lost_o    (),
    .skip_short_o     (),
    .fill_outside_o   (),
    .update_outside_o (),
    .crowded_o        (),
    .relaxed_o        (),
    .active_o         (),
    .active_channel_o (),
    .span_o           ()
);
