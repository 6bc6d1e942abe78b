rtl/lpt_pkg.sv
rtl/lpt_crc_pkg.sv
rtl/lpt_est_pkg.sv
rtl/lpt_reset_sync.sv
rtl/lpt_fifo.sv
rtl/lpt_ram_1rw.sv
rtl/lpt_ram_1r1w.sv
rtl/lpt_csr.sv
rtl/lpt_time.sv
rtl/lpt_log_queue.sv
rtl/lpt_event_queue.sv
rtl/lpt_event_log.sv
rtl/lpt_rx_pcs.sv
rtl/lpt_rx_mac.sv
rtl/lpt_tx_idle.sv
rtl/lpt_hdr_pkg.sv
rtl/lpt_hdr_groups.sv
rtl/lpt_hdr_tcp.sv
rtl/lpt_hdr_walk.sv
rtl/lpt_hdr_regs.sv
rtl/lpt_hdr_parser.sv
rtl/lpt_tmpl_table.sv
rtl/lpt_tmpl_regs.sv
rtl/lpt_feed_framer.sv
rtl/lpt_feed_extract.sv
rtl/lpt_seq_tracker.sv
rtl/lpt_feed_faults.sv
rtl/lpt_feed_regs.sv
rtl/lpt_feed_resp.sv
rtl/lpt_feed_decoder.sv
rtl/lpt_resp_decoder_regs.sv
rtl/lpt_resp_decoder.sv
rtl/lpt_inst_lookup.sv
rtl/lpt_est_mul.sv
rtl/lpt_est_acc.sv
rtl/lpt_est_fresh.sv
rtl/lpt_est_lane.sv
rtl/lpt_est_host.sv
rtl/lpt_index_est.sv
rtl/lpt_fut_book.sv
rtl/lpt_kalman_obs.sv
rtl/lpt_kalman_seed.sv
rtl/lpt_kalman_mul.sv
rtl/lpt_kalman_recip.sv
rtl/lpt_kalman_engine.sv
rtl/lpt_kalman.sv
rtl/lpt_decision_mult.sv
rtl/lpt_decision_lane.sv
rtl/lpt_decision_regs.sv
rtl/lpt_decision.sv
rtl/lpt_resp_queue.sv
rtl/lpt_risk_regs.sv
rtl/lpt_risk_resp.sv
rtl/lpt_risk_events.sv
rtl/lpt_risk_gate.sv
rtl/lpt_tx_regs.sv
rtl/lpt_tx_csum.sv
rtl/lpt_tx_frame.sv
rtl/lpt_tx_pcs.sv
rtl/lpt_order_tx.sv
rtl/lpt_tcp_session.sv
rtl/lpt_failover.sv
rtl/lpt_top.sv
