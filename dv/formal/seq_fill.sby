[tasks]
bounded
reach

[options]
bounded: mode bmc
bounded: depth 18
reach: mode cover
reach: depth 24

[engines]
bounded: smtbmc yices
reach: smtbmc yices

[script]
read_slang --ignore-assertions lpt_pkg.sv lpt_seq_tracker.sv lpt_feed_faults.sv lpt_seq_range_props.sv lpt_seq_range_bind.sv lpt_seq_record_props.sv --top lpt_seq_tracker --top lpt_feed_faults --top lpt_seq_record_props
bounded: read_slang lpt_pkg.sv lpt_seq_fill_formal.sv --top lpt_seq_fill_formal
reach: read_slang -G Covers=1 lpt_pkg.sv lpt_seq_fill_formal.sv --top lpt_seq_fill_formal
hierarchy -top lpt_seq_fill_formal
flatten
cd lpt_seq_fill_formal
connect -set above u_dut.u_range_props.above_o
connect -set order u_dut.u_range_props.order_o
connect -set grown u_dut.u_range_props.grown_o
cd ..
reach: chformal -assert -remove
prep -top lpt_seq_fill_formal
opt -full

[files]
rtl/lpt_pkg.sv
rtl/lpt_seq_tracker.sv
rtl/lpt_feed_faults.sv
dv/formal/lpt_seq_range_props.sv
dv/formal/lpt_seq_range_bind.sv
dv/formal/lpt_seq_record_props.sv
dv/formal/lpt_seq_fill_formal.sv
