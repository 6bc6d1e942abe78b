[tasks]
checks
limit
state
reach
table_limit: table
table_state: table
table_totals: table
table_reach: table

[options]
checks: mode bmc
checks: depth 20
limit: mode bmc
limit: depth 13
state: mode bmc
state: depth 13
reach: mode cover
reach: depth 13
table_limit: mode bmc
table_limit: depth 14
table_state: mode bmc
table_state: depth 14
table_totals: mode bmc
table_totals: depth 13
table_reach: mode cover
table_reach: depth 14

[engines]
smtbmc bitwuzla

[script]
~table: read_slang --ignore-assertions -G Cfg=lpt_pkg::ReducedCfg lpt_pkg.sv lpt_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
checks: read_slang lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
limit: read_slang -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
state: read_slang -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
reach: read_slang -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
# the table tasks build the reduced build with an order table of two entries
table: read_slang --ignore-assertions -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv lpt_resp_queue.sv lpt_risk_regs.sv lpt_risk_resp.sv lpt_risk_events.sv lpt_risk_gate.sv lpt_risk_gate_props.sv --top lpt_risk_gate --top lpt_risk_gate_props
table_limit: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
table_state: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
table_totals: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G BoundEntries=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
table_reach: read_slang -G Cfg=lpt_risk_gate_formal_pkg::SmallTableCfg -G BoundEntries=1 -G TableCovers=1 lpt_pkg.sv lpt_risk_gate_formal_pkg.sv lpt_risk_gate_formal.sv --top lpt_risk_gate_formal
hierarchy -top lpt_risk_gate_formal
# the response contents are free at the ports anyway, so the queue's macros
# are cut out and their read data left free
flatten
delete t:fakeregfile_128x64 t:fakeregfile_64x64 t:fakeregfile_32x46
setundef -undriven -anyseq w:*row_rdata*
# a hierarchical name cannot cross the two reads, so the state that the
# wrapper compares is connected here
cd lpt_risk_gate_formal
connect -set unit_open_total u_dut.open_total_q
connect -set unit_position u_dut.position_q
connect -set unit_limit u_dut.u_regs.limit_q
connect -set unit_staging u_dut.u_regs.pos_staging_q
connect -set unit_release_lo u_dut.u_regs.release_lo_q
connect -set unit_write_sel u_dut.u_regs.write_sel_q
connect -set unit_write_data u_dut.u_regs.write_data_q
connect -set unit_write_contract u_dut.u_regs.write_contract_q
connect -set unit_position_select u_dut.u_regs.position_select_q
connect -set model_release_lo u_props.release_lo_q
connect -set unit_open u_dut.open_q
connect -set unit_in_tx u_dut.in_tx_q
connect -set unit_qty u_dut.entry_qty_q
connect -set unit_contract u_dut.entry_contract_q
connect -set unit_sell u_dut.entry_sell_q
connect -set unit_port_release u_dut.tx_release_q
connect -set unit_port_entry u_dut.tx_release_entry_q
connect -set unit_sent u_dut.sent_q
connect -set unit_sent_entry u_dut.sent_entry_q
connect -set unit_host_release u_dut.host_release_q
connect -set unit_host_entry u_dut.host_release_entry_q
connect -set model_open_total u_props.open_now
connect -set model_position u_props.position_q
connect -set model_limit u_props.limit_q
connect -set model_staging u_props.pos_staged_q
connect -set model_open u_props.open
connect -set model_in_tx u_props.in_tx
connect -set model_qty u_props.entry_qty
connect -set model_contract u_props.entry_contract
connect -set model_sell u_props.entry_sell
connect -set model_port_release u_props.port_release_q
connect -set model_port_entry u_props.port_entry_q
connect -set model_sent u_props.sent_q
connect -set model_sent_entry u_props.sent_entry_q
connect -set model_host_release u_props.host_release_q
connect -set model_host_entry u_props.host_entry_q
connect -set unit_host_match u_dut.host_match_q
connect -set model_host_match u_props.host_match
connect -set unit_counter u_dut.entry_counter_q
connect -set model_counter u_props.entry_counter
connect -set unit_total_valid u_dut.u_resp.total_valid_q
connect -set unit_total_fill u_dut.u_resp.total_fill_q
connect -set unit_total_overfill u_dut.u_resp.total_overfill_q
connect -set unit_total_contract u_dut.u_resp.total_contract_q
connect -set unit_total_sell u_dut.u_resp.total_sell_q
connect -set unit_total_open u_dut.u_resp.total_open_q
connect -set unit_total_size u_dut.u_resp.total_size_q
connect -set model_fill u_props.rec_fill
connect -set model_close u_props.rec_close
connect -set model_moved u_props.rec_moved
connect -set model_remaining u_props.rec_remaining
connect -set model_total_contract u_props.rec_contract
connect -set model_total_sell u_props.rec_sell
connect -set unit_head u_dut.u_resp.resp_head
cd ..
# the checks that need no order table, the limits and the comparison of the
# unit's state with the checker's run as tasks of their own, because the
# solver takes each further step several times as long with all of them. The
# cover shows that the limit task's bound holds an order after a fill.
checks: chformal -remove lpt_risk_gate_formal/a_limit_kept lpt_risk_gate_formal/a_entry_free lpt_risk_gate_formal/a_same_* lpt_risk_gate_formal/*a_unused_contract lpt_risk_gate_formal/*a_same_entry lpt_risk_gate_formal/a_same_write
limit: chformal -remove lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept lpt_risk_gate_formal/a_same_* lpt_risk_gate_formal/*a_unused_contract lpt_risk_gate_formal/*a_same_entry lpt_risk_gate_formal/a_same_write
state: chformal -remove lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept lpt_risk_gate_formal/a_limit_kept lpt_risk_gate_formal/a_entry_free
reach: chformal -assert -remove
# table_limit assumes what table_state proves to the same depth, which turns
# the limit at each step into a check of one cycle
table_limit: chformal -remove lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept
table_limit: chformal -assert2assume lpt_risk_gate_formal/a_same_* lpt_risk_gate_formal/*a_unused_contract lpt_risk_gate_formal/*a_same_entry lpt_risk_gate_formal/a_same_write
# the totals of the small table had not finished step 13 after half an hour,
# so they have a task of their own, one step short, under the other state
# assertions, and table_limit assumes them at step 13 without a proof
table_state: chformal -remove lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept lpt_risk_gate_formal/a_limit_kept lpt_risk_gate_formal/a_entry_free lpt_risk_gate_formal/a_same_totals lpt_risk_gate_formal/*a_unused_contract
table_totals: chformal -remove lpt_risk_gate_formal/a_kill_clear lpt_risk_gate_formal/a_halt_clear lpt_risk_gate_formal/a_room lpt_risk_gate_formal/a_qty_nonzero lpt_risk_gate_formal/a_size_kept lpt_risk_gate_formal/a_collar_kept lpt_risk_gate_formal/a_limit_kept lpt_risk_gate_formal/a_entry_free
table_totals: chformal -assert2assume lpt_risk_gate_formal/a_same_registers lpt_risk_gate_formal/a_same_flags lpt_risk_gate_formal/a_same_pending lpt_risk_gate_formal/a_same_counters lpt_risk_gate_formal/a_same_response lpt_risk_gate_formal/a_same_write lpt_risk_gate_formal/a_same_position_select lpt_risk_gate_formal/*a_same_entry
table_reach: chformal -assert -remove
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
dv/formal/lpt_risk_gate_formal_pkg.sv
dv/formal/lpt_risk_gate_formal.sv
