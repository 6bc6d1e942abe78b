rtl/lpt_pkg.sv
rtl/lpt_failover.sv
+incdir+dv/failover
dv/failover/tb_failover.sv
