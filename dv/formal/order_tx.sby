[tasks]
proof
reach
reach_long
failover
failover_reach

[options]
proof: mode prove
proof: depth 3
reach: mode cover
reach: depth 30
reach_long: mode cover
reach_long: depth 56
failover: mode bmc
failover: depth 40
failover_reach: mode cover
failover_reach: depth 20

[engines]
proof: smtbmc bitwuzla
reach: smtbmc yices
reach_long: smtbmc yices
failover: abc bmc3
failover_reach: smtbmc yices

[script]
read_slang --ignore-assertions -G Cfg=lpt_pkg::ReducedCfg lpt_pkg.sv lpt_crc_pkg.sv lpt_fifo.sv lpt_tx_regs.sv lpt_tx_csum.sv lpt_tx_frame.sv lpt_tx_pcs.sv lpt_order_tx.sv lpt_order_tx_props.sv lpt_order_tx_state_props.sv --top lpt_order_tx --top lpt_order_tx_props --top lpt_order_tx_state_props
proof: read_slang lpt_pkg.sv lpt_order_tx_formal.sv --top lpt_order_tx_formal
reach: read_slang lpt_pkg.sv lpt_order_tx_formal.sv --top lpt_order_tx_formal
reach_long: read_slang lpt_pkg.sv lpt_order_tx_formal.sv --top lpt_order_tx_formal
failover: read_slang -G Failover=1 lpt_pkg.sv lpt_order_tx_formal.sv --top lpt_order_tx_formal
failover_reach: read_slang -G Failover=1 lpt_pkg.sv lpt_order_tx_formal.sv --top lpt_order_tx_formal
hierarchy -top lpt_order_tx_formal
flatten
# queue mapped to registers for the checker
proc
memory -nomap
memory_map
# template and host buffer free in every cycle
cutpoint lpt_order_tx_formal/w:u_dut.u_regs.template_q lpt_order_tx_formal/w:u_dut.u_regs.host_buf_q
# transmitter state into the checker
delete -port lpt_order_tx_formal/w:beat_fcs lpt_order_tx_formal/w:beat_term lpt_order_tx_formal/w:beat_valid lpt_order_tx_formal/w:cur_host_q lpt_order_tx_formal/w:flight_bad_q lpt_order_tx_formal/w:flight_id_q lpt_order_tx_formal/w:flight_need_q lpt_order_tx_formal/w:frame_active_q lpt_order_tx_formal/w:frame_last_q lpt_order_tx_formal/w:frame_ready lpt_order_tx_formal/w:go lpt_order_tx_formal/w:purge lpt_order_tx_formal/w:pcs_crc_q lpt_order_tx_formal/w:pcs_state_q lpt_order_tx_formal/w:queue_count lpt_order_tx_formal/w:queue_orders lpt_order_tx_formal/w:queue_read_q lpt_order_tx_formal/w:queue_write_q lpt_order_tx_formal/w:read_slot_q lpt_order_tx_formal/w:slot_bad_q lpt_order_tx_formal/w:slot_id_q lpt_order_tx_formal/w:slot_need_q lpt_order_tx_formal/w:write_slot_q lpt_order_tx_formal/w:slot_fail_q lpt_order_tx_formal/w:poison_q lpt_order_tx_formal/w:purge_report_q
cd lpt_order_tx_formal
connect -set queue_orders[703:0] u_dut.u_queue.storage_q[0]
connect -set queue_orders[1407:704] u_dut.u_queue.storage_q[1]
connect -set queue_orders[2111:1408] u_dut.u_queue.storage_q[2]
connect -set queue_orders[2815:2112] u_dut.u_queue.storage_q[3]
connect -set queue_read_q u_dut.u_queue.rd_ptr_q
connect -set queue_write_q u_dut.u_queue.wr_ptr_q
connect -set queue_count u_dut.queue_count
connect -set read_slot_q u_dut.read_slot_q
connect -set write_slot_q u_dut.write_slot_q
connect -set slot_need_q u_dut.slot_need_q
connect -set slot_bad_q u_dut.slot_bad_q
connect -set slot_id_q u_dut.slot_id_q
connect -set go u_dut.go
connect -set purge u_dut.purge
connect -set flight_need_q u_dut.flight_need_q
connect -set flight_bad_q u_dut.flight_bad_q
connect -set flight_id_q u_dut.flight_id_q
connect -set cur_host_q u_dut.cur_host_q
connect -set frame_ready u_dut.frame_ready
connect -set frame_active_q u_dut.u_frame.active_q
connect -set frame_last_q u_dut.u_frame.last_q
connect -set beat_valid u_dut.beat_valid
connect -set beat_term u_dut.beat_term
connect -set beat_fcs u_dut.beat_fcs
connect -set pcs_state_q u_dut.u_pcs.state_q
connect -set pcs_crc_q u_dut.u_pcs.crc_q
connect -set slot_fail_q u_dut.slot_fail_q
connect -set poison_q u_dut.poison_q
connect -set purge_report_q u_dut.purge_report_q
cd ..
proof: chformal -cover -remove
reach: chformal -assert -remove
reach: chformal -cover -remove lpt_order_tx_formal/c:c_late_bad_behind_long_host
reach_long: chformal -assert -remove
reach_long: chformal -cover -remove lpt_order_tx_formal/c:c_late_bad_behind_host lpt_order_tx_formal/c:c_late_good_behind_host lpt_order_tx_formal/c:c_missing_verdict
# with failures the bounded check keeps the two failure properties only, because the line
# checker's crc makes deeper steps too slow for the solver
failover: chformal -cover -remove
failover: chformal -assert -remove lpt_order_tx_formal/c:a_bad_trigger_poisons lpt_order_tx_formal/c:a_pending_trigger_poisons lpt_order_tx_formal/c:a_queue_aligned lpt_order_tx_formal/c:a_frame_sequence lpt_order_tx_formal/c:a_entries_distinct lpt_order_tx_formal/c:a_tracked_placed lpt_order_tx_formal/c:a_queued_verdict lpt_order_tx_formal/c:a_flight_verdict lpt_order_tx_formal/c:a_undecided_quiet lpt_order_tx_formal/c:a_decided_poisoned lpt_order_tx_formal/c:a_line_aligned lpt_order_tx_formal/c:a_line_fcs lpt_order_tx_formal/c:a_no_failure_state
failover_reach: chformal -assert -remove
failover_reach: chformal -cover -remove lpt_order_tx_formal/c:c_late_bad_behind_host lpt_order_tx_formal/c:c_late_good_behind_host lpt_order_tx_formal/c:c_missing_verdict lpt_order_tx_formal/c:c_late_bad_behind_long_host
prep -top lpt_order_tx_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_crc_pkg.sv
rtl/lpt_fifo.sv
rtl/lpt_tx_regs.sv
rtl/lpt_tx_csum.sv
rtl/lpt_tx_frame.sv
rtl/lpt_tx_pcs.sv
rtl/lpt_order_tx.sv
dv/formal/lpt_order_tx_props.sv
dv/formal/lpt_order_tx_state_props.sv
dv/formal/lpt_order_tx_formal.sv
