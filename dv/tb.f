+incdir+dv/tb
dv/tb/lpt_tb_pkg.sv
dv/tb/lpt_tb_lines.sv
dv/tb/lpt_tb_axil_master.sv
dv/tb/lpt_tb_axis_monitor.sv
dv/tb/tb_top.sv
dv/tb/lpt_tb_cover.sv
dv/formal/lpt_inst_lookup_props.sv
dv/formal/lpt_risk_gate_props.sv
dv/formal/lpt_order_tx_props.sv
dv/formal/lpt_order_tx_state_props.sv
dv/formal/lpt_resp_queue_props.sv
dv/formal/lpt_risk_resp_props.sv
dv/formal/lpt_seq_range_props.sv
dv/formal/lpt_seq_record_props.sv
dv/formal/lpt_est_fill_props.sv
dv/formal/lpt_two_port_props.sv
dv/formal/lpt_failover_props.sv
dv/formal/lpt_inst_lookup_bind.sv
dv/formal/lpt_risk_gate_bind.sv
dv/formal/lpt_order_tx_bind.sv
dv/formal/lpt_order_tx_state_bind.sv
dv/formal/lpt_resp_queue_bind.sv
dv/formal/lpt_risk_resp_bind.sv
dv/formal/lpt_seq_range_bind.sv
dv/formal/lpt_seq_record_bind.sv
dv/formal/lpt_est_fill_bind.sv
dv/formal/lpt_two_port_bind.sv
dv/formal/lpt_failover_bind.sv
