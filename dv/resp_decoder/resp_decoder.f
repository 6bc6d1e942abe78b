rtl/lpt_pkg.sv
rtl/lpt_tmpl_table.sv
rtl/lpt_tmpl_regs.sv
rtl/lpt_feed_resp.sv
rtl/lpt_resp_decoder_regs.sv
rtl/lpt_resp_decoder.sv
dv/resp_decoder/tb_resp_decoder.sv
