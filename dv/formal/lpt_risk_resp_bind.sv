bind lpt_risk_resp lpt_risk_resp_props u_risk_resp_props (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .resp_head     (resp_head),
    .resp_head_bad (resp_head_bad),
    .resp_head_tag (resp_head_tag),
    .head_host     (host_head_q),
    .head_orphan   (orphan_i[resp_index]),
    .head_own      (resp_own),
    .applied_o     (applied_o),
    .fill_o        (fill_o),
    .close_o       (close_o),
    .resp_rec_o    (resp_rec_o),
    .applied_good_o(),
    .record_good_o (),
    .tagged_kept_o (),
    .orphan_kept_o ()
);
