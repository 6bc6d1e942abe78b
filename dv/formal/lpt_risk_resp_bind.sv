bind lpt_risk_resp lpt_risk_resp_props u_risk_resp_props (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .resp_head     (resp_head),
    .resp_head_bad (resp_head_bad),
    .applied_o     (applied_o),
    .resp_rec_o    (resp_rec_o),
    .applied_good_o(),
    .record_good_o ()
);
