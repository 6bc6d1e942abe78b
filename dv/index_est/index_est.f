+incdir+dv/index_est
rtl/lpt_pkg.sv
rtl/lpt_est_pkg.sv
rtl/lpt_ram_1rw.sv
rtl/lpt_ram_1r1w.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/lpt_inst_lookup.sv
rtl/lpt_est_mul.sv
rtl/lpt_est_acc.sv
rtl/lpt_est_fresh.sv
rtl/lpt_est_lane.sv
rtl/lpt_est_host.sv
rtl/lpt_index_est.sv
dv/formal/lpt_inst_lookup_props.sv
dv/formal/lpt_inst_lookup_bind.sv
dv/formal/lpt_est_fill_props.sv
dv/formal/lpt_est_fill_bind.sv
dv/index_est/tb_index_est.sv
