+incdir+dv/tb
dv/tb/lpt_tb_pkg.sv
dv/tb/lpt_tb_axil_master.sv
dv/tb/lpt_tb_axis_monitor.sv
dv/tb/tb_top.sv
dv/tb/lpt_tb_cover.sv
