rtl/lpt_pkg.sv
rtl/lpt_tcp_session.sv
dv/resp_decoder/tb_session_fail.sv
