// every response taken while none is followed is tracked
bind lpt_resp_queue lpt_resp_queue_props #(
    .Depth(Depth)
) u_resp_queue_props (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .track_i       (1'b1),
    .resp_i        (resp_i),
    .tag_i         (tag_i),
    .vbus_i        (vbus_i),
    .vsb_i         (vsb_i),
    .hold_i        (hold_i),
    .head_o        (head_o),
    .head_bad_o    (head_bad_o),
    .head_tag_o    (head_tag_o),
    .lost_o        (lost_o),
    .extra_o       (),
    .tracked_out_o (),
    .same_content_o(),
    .resolved_o    (),
    .same_verdict_o(),
    .stalled_o     (),
    .slot_kept_o   ()
);
