[tasks]
prove
prove_once
reach

[options]
prove: mode prove
prove: depth 16
prove_once: mode prove
prove_once: depth 3
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
prove_once: smtbmc yices
reach: smtbmc yices

[script]
read_slang --ignore-assertions -G Cfg=lpt_pkg::ReducedCfg -G Session=1 lpt_pkg.sv lpt_crc_pkg.sv lpt_fifo.sv lpt_tx_regs.sv lpt_tx_csum.sv lpt_tx_frame.sv lpt_tx_pcs.sv lpt_order_tx.sv --top lpt_order_tx
rename lpt_order_tx lpt_order_tx_session1
read_slang --ignore-assertions -G Cfg=lpt_pkg::ReducedCfg lpt_pkg.sv lpt_crc_pkg.sv lpt_fifo.sv lpt_tx_regs.sv lpt_tx_csum.sv lpt_tx_frame.sv lpt_tx_pcs.sv lpt_order_tx.sv lpt_two_port_props.sv --top lpt_order_tx --top lpt_two_port_props
read_slang lpt_pkg.sv lpt_two_port_formal.sv --top lpt_two_port_formal
hierarchy -top lpt_two_port_formal
flatten
proc
memory -nomap
# template and host buffer free in every cycle
cutpoint lpt_two_port_formal/w:u_tx0.u_regs.template_q lpt_two_port_formal/w:u_tx0.u_regs.host_buf_q lpt_two_port_formal/w:u_tx1.u_regs.template_q lpt_two_port_formal/w:u_tx1.u_regs.host_buf_q
# transmitter state into the checker
delete -port lpt_two_port_formal/w:go lpt_two_port_formal/w:head lpt_two_port_formal/w:push lpt_two_port_formal/w:pop lpt_two_port_formal/w:queue_count lpt_two_port_formal/w:cur_order_q lpt_two_port_formal/w:frame_active_q lpt_two_port_formal/w:beat_valid lpt_two_port_formal/w:beat_fcs lpt_two_port_formal/w:beat_term lpt_two_port_formal/w:frame_ready lpt_two_port_formal/w:cur_host_q lpt_two_port_formal/w:inverted lpt_two_port_formal/w:poison_now
cd lpt_two_port_formal
connect -set go[0] u_tx0.go
connect -set go[1] u_tx1.go
connect -set head[703:0] u_tx0.head
connect -set head[1407:704] u_tx1.head
connect -set push[0] u_tx0.push
connect -set push[1] u_tx1.push
connect -set pop[0] u_tx0.pop
connect -set pop[1] u_tx1.pop
connect -set queue_count[2:0] u_tx0.queue_count
connect -set queue_count[5:3] u_tx1.queue_count
connect -set cur_order_q[703:0] u_tx0.cur_order_q
connect -set cur_order_q[1407:704] u_tx1.cur_order_q
connect -set frame_active_q[0] u_tx0.u_frame.active_q
connect -set frame_active_q[1] u_tx1.u_frame.active_q
connect -set beat_valid[0] u_tx0.beat_valid
connect -set beat_valid[1] u_tx1.beat_valid
connect -set beat_fcs[0] u_tx0.beat_fcs
connect -set beat_fcs[1] u_tx1.beat_fcs
connect -set beat_term[0] u_tx0.beat_term
connect -set beat_term[1] u_tx1.beat_term
connect -set frame_ready[0] u_tx0.frame_ready
connect -set frame_ready[1] u_tx1.frame_ready
connect -set cur_host_q[0] u_tx0.cur_host_q
connect -set cur_host_q[1] u_tx1.cur_host_q
connect -set inverted[0] u_tx0.inverted
connect -set inverted[1] u_tx1.inverted
connect -set poison_now[0] u_tx0.poison_now
connect -set poison_now[1] u_tx1.poison_now
cd ..
prove: chformal -cover -remove
prove: chformal -assert -remove lpt_two_port_formal/c:a_one_outcome
# the assertions of prove, proved there, hold the induction of a_one_outcome
prove_once: chformal -cover -remove
prove_once: chformal -assert -assert2assume lpt_two_port_formal/c:a_term_closes lpt_two_port_formal/c:a_own_port lpt_two_port_formal/c:a_held lpt_two_port_formal/c:a_flight lpt_two_port_formal/c:a_end_placed lpt_two_port_formal/c:a_started_kept lpt_two_port_formal/c:a_no_start_down lpt_two_port_formal/c:a_fail_fcs lpt_two_port_formal/c:a_fail_report
reach: chformal -assert -remove
prep -top lpt_two_port_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_crc_pkg.sv
rtl/lpt_fifo.sv
rtl/lpt_tx_regs.sv
rtl/lpt_tx_csum.sv
rtl/lpt_tx_frame.sv
rtl/lpt_tx_pcs.sv
rtl/lpt_order_tx.sv
dv/formal/lpt_two_port_props.sv
dv/formal/lpt_two_port_formal.sv
