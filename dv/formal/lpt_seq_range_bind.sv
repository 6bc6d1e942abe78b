bind lpt_seq_tracker lpt_seq_range_props u_range_props (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .fill_open_i      (fill_open_i),
    .fill_low_i       (fill_low_i),
    .fill_high_i      (fill_high_i),
    .expected_i       (spec_q),
    .opening_i        (open_o),
    .opening_channel_i(compare_channel_q),
    .capture_i        (capture),
    .above_o          (),
    .order_o          (),
    .grown_o          ()
);
