rtl/lpt_pkg.sv
rtl/lpt_failover.sv
+incdir+dv/failover
dv/formal/lpt_failover_props.sv
dv/formal/lpt_failover_bind.sv
dv/failover/tb_failover.sv
