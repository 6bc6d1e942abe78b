[tasks]
checks
limit
state
reach

[options]
checks: mode bmc
checks: depth 20
limit: mode bmc
limit: depth 13
state: mode bmc
state: depth 13
reach: mode cover
reach: depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -G Cfg=lpt_pkg::ReducedCfg lpt_pkg.sv lpt_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
checks: read_slang lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
limit: read_slang -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
state: read_slang -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
reach: read_slang -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
hierarchy -top lpt_risk_gate_formal
# the response contents are free at the ports anyway, so the queue's macros
# are cut out and their read data left free
flatten
delete t:fakeregfile_128x64 t:fakeregfile_64x64 t:fakeregfile_32x46
setundef -undriven -anyseq w:*row_rdata*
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
# the checks that need no order table, the limits and the comparison of the
# unit's state with the checker's run as tasks of their own, because the
# solver takes each further step several times as long with all of them. The
# cover shows that the limit task's bound holds an order after a fill.
checks: chformal -remove lpt_risk_gate_formal/a_limit_kept lpt_risk_gate_formal/a_entry_free lpt_risk_gate_formal/a_order_id_counted lpt_risk_gate_formal/a_same_* lpt_risk_gate_formal/*a_unused_contract lpt_risk_gate_formal/*a_same_entry lpt_risk_gate_formal/a_same_write
limit: chformal -remove lpt_risk_gate_formal/a_order_id_counted lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept lpt_risk_gate_formal/a_same_* lpt_risk_gate_formal/*a_unused_contract lpt_risk_gate_formal/*a_same_entry lpt_risk_gate_formal/a_same_write
state: chformal -remove lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept lpt_risk_gate_formal/a_limit_kept lpt_risk_gate_formal/a_entry_free
reach: chformal -assert -remove
prep -top lpt_risk_gate_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/lpt_resp_queue.sv
rtl/lpt_risk_regs.sv
rtl/lpt_risk_resp.sv
rtl/lpt_risk_events.sv
rtl/lpt_risk_gate.sv
dv/formal/lpt_risk_gate_props.sv
dv/formal/lpt_risk_gate_formal.sv
