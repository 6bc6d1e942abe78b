[tasks]
induct
induct_full_table
failover
reach
reach_failover

[options]
induct: mode prove
induct: depth 3
induct_full_table: mode prove
induct_full_table: depth 3
failover: mode prove
failover: depth 3
reach: mode cover
reach: depth 14
reach_failover: mode cover
reach_failover: depth 18

[engines]
smtbmc bitwuzla

[script]
failover: read_slang --ignore-assertions -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
induct: read_slang --ignore-assertions -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
reach_failover: read_slang --ignore-assertions -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
reach: read_slang --ignore-assertions -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
induct_full_table: read_slang --ignore-assertions -G Cfg=lpt_risk_gate_formal_pkg::FullTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
induct: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
failover: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G FreeSessions=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
induct_full_table: read_slang -G Cfg=lpt_risk_gate_formal_pkg::FullTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
reach_failover: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G FreeSessions=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
reach: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G TableCovers=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
hierarchy -top lpt_risk_gate_formal
# the response contents are free at the ports anyway, so the queue's memory
# is cut out and its read data left free
flatten
memory_collect
delete t:$mem_v2
# a hierarchical name cannot cross the two reads, so the state that the
# checker compares is connected here
cd lpt_risk_gate_formal
connect -set u_props.unit_open_total_i u_dut.open_total_q
connect -set u_props.unit_position_i u_dut.position_q
connect -set u_props.unit_kill_i u_dut.u_regs.kill_q
connect -set u_props.unit_halt_i u_dut.u_regs.halt_q
connect -set u_props.unit_limit_i u_dut.u_regs.limit_q
connect -set u_props.unit_max_size_i u_dut.u_regs.max_size_q
connect -set u_props.unit_collar_i u_dut.u_regs.collar_q
connect -set u_props.unit_staging_i u_dut.u_regs.pos_staging_q
connect -set u_props.unit_release_lo_i u_dut.u_regs.release_lo_q
connect -set u_props.unit_write_sel_i u_dut.u_regs.write_sel_q
connect -set u_props.unit_write_data_i u_dut.u_regs.write_data_q
connect -set u_props.unit_write_contract_i u_dut.u_regs.write_contract_q
connect -set u_props.unit_position_select_i u_dut.u_regs.position_select_q
connect -set unit_open u_dut.open_q
connect -set unit_orphan u_dut.orphan_q
connect -set unit_host_release_ok u_dut.host_release_ok
connect -set unit_port_release u_dut.tx_release
connect -set u_props.unit_open_i u_dut.open_q
connect -set u_props.unit_session_i u_dut.entry_session_q
connect -set u_props.unit_orphan_i u_dut.orphan_q
connect -set u_props.unit_orphan_early_i u_dut.orphan_early_q
connect -set u_props.unit_in_tx_i u_dut.in_tx_q
connect -set u_props.unit_qty_i u_dut.entry_qty_q
connect -set u_props.unit_contract_i u_dut.entry_contract_q
connect -set u_props.unit_sell_i u_dut.entry_sell_q
connect -set u_props.unit_port_release_i u_dut.tx_release_q
connect -set u_props.unit_port_entry_i u_dut.tx_release_entry_q
connect -set u_props.unit_sent_i u_dut.sent_q
connect -set u_props.unit_sent_entry_i u_dut.sent_entry_q
connect -set u_props.unit_host_release_i u_dut.host_release_q
connect -set u_props.unit_host_entry_i u_dut.host_release_entry_q
connect -set u_props.unit_host_match_i u_dut.host_match_q
connect -set u_props.unit_port1_release_i u_dut.tx_release1_q
connect -set u_props.unit_port1_entry_i u_dut.tx_release_entry1_q
connect -set u_props.unit_sent1_i u_dut.sent1_q
connect -set u_props.unit_sent1_entry_i u_dut.sent_entry1_q
connect -set u_props.unit_counter_i u_dut.entry_counter_q
connect -set u_props.unit_order_count_i u_dut.order_count_q
connect -set u_props.unit_total_valid_i u_dut.u_resp.total_valid_q
connect -set u_props.unit_total_fill_i u_dut.u_resp.total_fill_q
connect -set u_props.unit_total_overfill_i u_dut.u_resp.total_overfill_q
connect -set u_props.unit_total_contract_i u_dut.u_resp.total_contract_q
connect -set u_props.unit_total_sell_i u_dut.u_resp.total_sell_q
connect -set u_props.unit_total_open_i u_dut.u_resp.total_open_q
connect -set u_props.unit_total_size_i u_dut.u_resp.total_size_q
connect -set u_props.unit_total1_valid_i u_dut.u_resp1.total_valid_q
connect -set u_props.unit_total1_fill_i u_dut.u_resp1.total_fill_q
connect -set u_props.unit_total1_overfill_i u_dut.u_resp1.total_overfill_q
connect -set u_props.unit_total1_contract_i u_dut.u_resp1.total_contract_q
connect -set u_props.unit_total1_sell_i u_dut.u_resp1.total_sell_q
connect -set u_props.unit_total1_open_i u_dut.u_resp1.total_open_q
connect -set u_props.unit_total1_size_i u_dut.u_resp1.total_size_q
connect -set u_props.unit_lost_i u_dut.resp1_lost,u_dut.resp_lost
connect -set u_props.unit_level_i u_dut.resp_level
connect -set u_props.unit_in_flight_i u_dut.u_resp1.queue_in_flight,u_dut.u_resp.queue_in_flight
connect -set u_props.unit_head_valid_i u_dut.u_resp1.u_resp_queue.head_valid_q,u_dut.u_resp.u_resp_queue.head_valid_q
connect -set u_props.unit_host_slot_i u_dut.u_resp1.host_slot_q,u_dut.u_resp.host_slot_q
connect -set u_props.unit_host_read_i u_dut.u_resp1.host_read_q,u_dut.u_resp.host_read_q
connect -set u_props.unit_host_head_i u_dut.u_resp1.host_head_q,u_dut.u_resp.host_head_q
connect -set u_props.unit_early_count_i u_dut.u_resp1.early_count_q,u_dut.u_resp.early_count_q
connect -set u_props.unit_host_id_entry_i u_dut.host_entry
connect -set unit_head u_dut.u_resp.queue_head
connect -set unit_head1 u_dut.u_resp1.queue_head
cd ..
# the read data of the cut memory is the only undriven net left here, and it
# becomes free in every cycle
setundef -undriven -anyseq
reach: chformal -assert -remove
reach_failover: chformal -assert -remove
prep -top lpt_risk_gate_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_ram_1r1w.sv
rtl/lpt_resp_queue.sv
rtl/lpt_risk_regs.sv
rtl/lpt_risk_resp.sv
rtl/lpt_risk_events.sv
rtl/lpt_risk_gate.sv
dv/formal/lpt_risk_gate_props.sv
dv/formal/lpt_risk_gate_formal_pkg.sv
dv/formal/lpt_risk_gate_formal.sv
