rtl/lpt_tmpl_table.sv
rtl/lpt_tmpl_regs.sv
rtl/lpt_feed_framer.sv
rtl/lpt_feed_extract.sv
rtl/lpt_seq_tracker.sv
rtl/lpt_feed_faults.sv
rtl/lpt_feed_regs.sv
rtl/lpt_feed_resp.sv
rtl/lpt_feed_decoder.sv
rtl/lpt_inst_lookup.sv
rtl/lpt_est_mul.sv
rtl/lpt_est_acc.sv
rtl/lpt_est_fresh.sv
rtl/lpt_est_lane.sv
rtl/lpt_est_host.sv
rtl/lpt_index_est.sv
rtl/lpt_fut_book.sv
