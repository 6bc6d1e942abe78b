// every order that enters while none is followed is tracked
bind lpt_order_tx lpt_order_tx_props u_order_tx_props (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .track_i          (1'b1),
    .order_i          (order_i),
    .vbus_i           (vbus_i),
    .vsb_i            (vsb_i),
    .release_o        (release_o),
    .report_o         (report_o),
    .capture_o        (),
    .tracking_o       (),
    .tracked_id_o     (),
    .tracked_entry_o  (),
    .tracked_report_o (),
    .verdict_pending_o(),
    .verdict_bad_o    (),
    .verdict_frame_o  (),
    .trigger_bad_o    (),
    .trigger_pending_o()
);
