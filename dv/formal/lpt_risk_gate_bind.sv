bind lpt_risk_gate lpt_risk_gate_props #(
    .Cfg(Cfg)
) u_risk_gate_props (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .release_i    (release_i),
    .sent_i       (sent_i),
    .order_room_i (order_room_i),
    .report_room_i(report_room_i),
    .order_o      (order_o),
    .resp_rec_o   (resp_rec_o),
    .reg_req_i    (reg_req_i),
    .reg_rsp_o    (reg_rsp_o),
    .kill_clear_o (),
    .halt_clear_o (),
    .room_o       (),
    .qty_nonzero_o(),
    .size_kept_o  (),
    .collar_kept_o(),
    .limit_kept_o (),
    .entry_free_o ()
);
