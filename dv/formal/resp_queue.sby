[tasks]
queue
queue_wide
record
reach

[options]
queue: mode prove
# pdr ignores the depth, which the bounded copies of deliberate test bugs use
queue: depth 10
queue_wide: mode bmc
queue_wide: depth 10
record: mode prove
record: depth 8
reach: mode cover
reach: depth 12

[engines]
queue: abc pdr
queue_wide: abc bmc3
record: abc pdr
reach: smtbmc bitwuzla

[script]
queue: read_slang --ignore-assertions -G Depth=2 -G NumFrameGroups=2 lpt_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_resp_queue_props.sv --top lpt_resp_queue --top lpt_resp_queue_props
queue: read_slang -G Depth=2 -G NarrowPayload=1 lpt_pkg.sv lpt_resp_queue_formal.sv --top lpt_resp_queue_formal
reach: read_slang --ignore-assertions -G Depth=2 -G NumFrameGroups=2 lpt_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_resp_queue_props.sv --top lpt_resp_queue --top lpt_resp_queue_props
reach: read_slang -G Depth=2 -G NarrowPayload=1 lpt_pkg.sv lpt_resp_queue_formal.sv --top lpt_resp_queue_formal
reach: chformal -assert -remove
queue_wide: read_slang --ignore-assertions -G Depth=4 -G NumFrameGroups=4 lpt_pkg.sv lpt_ram_1r1w.sv lpt_resp_queue.sv lpt_resp_queue_props.sv --top lpt_resp_queue --top lpt_resp_queue_props
queue_wide: read_slang -G Depth=4 lpt_pkg.sv lpt_resp_queue_formal.sv --top lpt_resp_queue_formal
record: read_slang --ignore-assertions lpt_pkg.sv lpt_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv lpt_resp_queue.sv lpt_risk_resp.sv lpt_risk_resp_props.sv --top lpt_risk_resp --top lpt_risk_resp_props
record: read_slang lpt_pkg.sv lpt_risk_resp_formal.sv --top lpt_risk_resp_formal
# the queue is proved on its own, so here its outputs are left free, and
# because the reader inlines it they are cut as wires
record: hierarchy -top lpt_risk_resp_formal
record: cutpoint lpt_risk_resp/w:queue_head lpt_risk_resp/w:queue_head_bad lpt_risk_resp/w:queue_head_tag lpt_risk_resp/w:queue_in_flight lpt_risk_resp/w:queue_level lpt_risk_resp/w:lost_o
record: flatten
record: cd lpt_risk_resp_formal
record: connect -set u_props.resp_head u_dut.resp_head
record: connect -set u_props.resp_head_bad u_dut.resp_head_bad
record: connect -set u_props.resp_head_tag u_dut.resp_head_tag
record: connect -set u_props.head_host u_dut.host_head_q
record: connect -set u_props.head_early u_dut.early
record: cd ..
queue: prep -top lpt_resp_queue_formal
queue_wide: prep -top lpt_resp_queue_formal
reach: prep -top lpt_resp_queue_formal
record: prep -top lpt_risk_resp_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/lpt_resp_queue.sv
rtl/lpt_risk_resp.sv
dv/formal/lpt_resp_queue_props.sv
dv/formal/lpt_resp_queue_formal.sv
dv/formal/lpt_risk_resp_props.sv
dv/formal/lpt_risk_resp_formal.sv
