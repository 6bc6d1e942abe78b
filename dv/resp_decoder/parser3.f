rtl/lpt_pkg.sv
rtl/lpt_hdr_pkg.sv
rtl/lpt_hdr_groups.sv
rtl/lpt_hdr_tcp.sv
rtl/lpt_hdr_walk.sv
rtl/lpt_hdr_regs.sv
rtl/lpt_hdr_parser.sv
dv/resp_decoder/tb_parser3.sv
