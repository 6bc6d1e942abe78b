[tasks]
prove
reach
wrap
wrap_reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 24
wrap: mode prove
wrap: depth 8
wrap_reach: mode cover
wrap_reach: depth 24

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions lpt_pkg.sv lpt_seq_tracker.sv lpt_feed_faults.sv lpt_seq_range_props.sv lpt_seq_range_bind.sv lpt_seq_record_props.sv --top lpt_seq_tracker --top lpt_feed_faults --top lpt_seq_record_props
prove: read_slang lpt_pkg.sv lpt_seq_fill_formal.sv --top lpt_seq_fill_formal
reach: read_slang -G Covers=1 lpt_pkg.sv lpt_seq_fill_formal.sv --top lpt_seq_fill_formal
wrap: read_slang -G BelowWrap=16 lpt_pkg.sv lpt_seq_fill_formal.sv --top lpt_seq_fill_formal
wrap_reach: read_slang -G Covers=1 -G BelowWrap=16 lpt_pkg.sv lpt_seq_fill_formal.sv --top lpt_seq_fill_formal
hierarchy -top lpt_seq_fill_formal
flatten
cd lpt_seq_fill_formal
connect -set above u_dut.u_range_props.above_o
connect -set order u_dut.u_range_props.order_o
connect -set grown u_dut.u_range_props.grown_o
connect -set range_ahead u_dut.u_range_props.range_ahead_o
connect -set range_stale u_dut.u_range_props.range_stale_o
connect -set opener_lost u_dut.u_range_props.opener_lost_o
connect -set skip_short u_dut.u_range_props.skip_short_o
connect -set fill_outside u_dut.u_range_props.fill_outside_o
connect -set update_outside u_dut.u_range_props.update_outside_o
connect -set crowded u_dut.u_range_props.crowded_o
connect -set active u_dut.u_range_props.active_o
connect -set active_channel u_dut.u_range_props.active_channel_o
connect -set span u_dut.u_range_props.span_o
connect -set tracker_capture u_dut.next_valid_q
connect -set committed u_dut.committed_q
connect -set held u_dut.held_q
connect -set held_value u_dut.held_value_q
connect -set packet_expected u_dut.expected_q
connect -set range_low u_dut.range_low_q
connect -set range_high u_dut.range_high_q
connect -set compare u_dut.compare_q
connect -set compared u_dut.skip_valid_q
connect -set compare_seq u_dut.compare_seq_q
connect -set compare_count u_dut.compare_count_q
# a net set here is cut from the ports it fed, so the checker's inputs are set as well
connect -set u_record_props.capture_i u_dut.next_valid_q
connect -set u_record_props.active_i u_dut.u_range_props.active_o
connect -set u_record_props.active_channel_i u_dut.u_range_props.active_channel_o
connect -set u_record_props.active_expected_i u_dut.expected_q
connect -set u_record_props.span_i u_dut.u_range_props.span_o
connect -set u_record_props.span_low_i u_dut.range_low_q
connect -set u_record_props.span_high_i u_dut.range_high_q
connect -set following u_record_props.following_q
connect -set settled u_record_props.settled_q
connect -set followed_channel u_record_props.channel_q
connect -set followed_seq u_record_props.seq_q
cd ..
reach: chformal -assert -remove
wrap_reach: chformal -assert -remove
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
