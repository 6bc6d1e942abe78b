rtl/lpt_pkg.sv
rtl/lpt_tmpl_table.sv
rtl/lpt_tmpl_regs.sv
rtl/lpt_feed_framer.sv
rtl/lpt_feed_extract.sv
rtl/lpt_seq_tracker.sv
rtl/lpt_feed_faults.sv
rtl/lpt_feed_regs.sv
rtl/lpt_feed_resp.sv
rtl/lpt_feed_decoder.sv
