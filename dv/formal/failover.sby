[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 16

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang --ignore-assertions lpt_pkg.sv lpt_failover.sv lpt_failover_props.sv --top lpt_failover --top lpt_failover_props
read_slang lpt_pkg.sv lpt_failover_formal.sv --top lpt_failover_formal
hierarchy -top lpt_failover_formal
flatten
# a hierarchical name cannot cross the two reads, so the unit state that the
# checker compares is connected here
cd lpt_failover_formal
connect -set u_props.unit_state_i u_dut.state_q
connect -set u_props.unit_halt_i u_dut.halt_q
connect -set u_props.unit_cause_i u_dut.cause_q
connect -set u_props.unit_count_i u_dut.count_q
connect -set u_props.unit_read_ptr_i u_dut.read_ptr_q
connect -set u_props.unit_write_ptr_i u_dut.write_ptr_q
connect -set u_props.unit_queue_i u_dut.queue_q
cd ..
reach: chformal -assert -remove
prep -top lpt_failover_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_failover.sv
dv/formal/lpt_failover_props.sv
dv/formal/lpt_failover_formal.sv
