bind lpt_inst_lookup lpt_inst_lookup_props u_lookup_props (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .trig_i     (trig_i),
    .slot_o     (slot_o),
    .init_done_o(init_done_o)
);
