// coverage build, one image per part
// the tests are split because verilator inlines every task into one coroutine, whose compile memory grows with them
task automatic run_coverage_test(input string name);
  case (name)
`ifdef TB_COVERAGE_PART_1
    // front end, orders and trading
    "reset_only": test_reset_only();
    "first_access": test_first_access();
    "back_to_back": test_back_to_back();
    "stamps": test_stamps();
    "reg_reset": test_reg_reset();
    "reg_access": test_reg_access();
    "pcs_lock": test_pcs_lock();
    "hi_ber": test_hi_ber();
    "lock_loss_mid_frame": test_lock_loss_mid_frame();
    "crc_lengths": test_crc_lengths();
    "parser_layouts": run_case(case_dir("parser_layouts.txt"));
    "feed_align": run_case(case_dir("feed_align.txt"));
    "feed_align_bubbles": run_case(case_dir("feed_align.txt"), 100);
    "orders_directed": test_orders_directed();
    "orders_random": test_orders_random();
    "orders_same_cycle": test_orders_same_cycle();
    "orders_poison": test_orders_poison();
    "orders_dense": test_orders_dense();
    "orders_gap": test_orders_gap();
    "orders_swap": test_orders_swap();
    "trading_risk_limits": test_trading_risk_limits();
    "throughput": test_throughput();
`elsif TB_COVERAGE_PART_2
    // registers, session, host frames and filter
    "bad_address": test_bad_address();
    "time": test_time();
    "event_queue_full": test_event_queue_full();
    "reset_mid_traffic": test_reset_mid_traffic();
    "review_dr5_one_sided": test_review_dr5_one_sided();
    "session_bad_frames": test_session_bad_frames();
    "session_random": test_session_random();
    "session_trim_random": test_session_trim_random();
    "session_trim_lanes": test_session_trim_lanes();
    "session_trim_behind_bad": test_session_trim_behind_bad();
    "orders_host_random": test_orders_host_random();
    "kalman_max_innovation": test_kalman_max_innovation();
    "kalman_all_contracts": test_kalman_all_contracts();
    "kalman_random": test_kalman_random();
    "kalman_dense": test_kalman_dense();
    "reset_model_compare": test_reset_model_compare();
`elsif TB_COVERAGE_PART_3
    // feed lines a and b with gap fill
    "ab_fill_basic": test_ab_fill_basic();
    "review_ab1_seq_load": test_review_ab1_seq_load();
    "review_ab2_refused_forward": test_review_ab2_refused_forward();
    "review_ab3_host_price": test_review_ab3_host_price();
    "review_ab3_load_lower": test_review_ab3_load_lower();
    "review_ab4_filter": test_review_ab4_filter();
    "review_ab5_skipped_bad": test_review_ab5_skipped_bad();
    "ab_both_lost": test_ab_both_lost();
    "ab_deadline": test_ab_deadline();
    "ab_second_gap": test_ab_second_gap();
    "ab_gap_too_long": test_ab_gap_too_long();
    "ab_fill_mixed": test_ab_fill_mixed();
    "ab_fill_multi": test_ab_fill_multi();
    "ab_bad_open": test_ab_bad_open();
    "ab_bad_fill": test_ab_bad_fill();
    "ab_window_write": test_ab_window_write();
    "ab_reset_mid_fill": test_ab_reset_mid_fill();
    "ab_futures": test_ab_futures();
    "ab_fill_swap": test_ab_fill_swap();
    "ab_fill_live_same_cycle": test_ab_fill_live_same_cycle();
    "ab_random": test_ab_random();
    "ab_range_faults": test_ab_range_faults();
    "seq_wrap_in_order": test_seq_wrap_in_order();
    "seq_wrap_fill": test_seq_wrap_fill();
    "seq_wrap_gap": test_seq_wrap_gap();
    "seq_wrap_copy": test_seq_wrap_copy();
    "seq_wrap_range": test_seq_wrap_range();
    "seq_wrap_fill_newer": test_seq_wrap_fill_newer();
`elsif TB_COVERAGE_PART_4
    // second order port and session failover
    "fo_registers": test_fo_registers();
    "review_fo1": test_review_fo1();
    "review_fo2": test_review_fo2();
    "review_fo3": test_review_fo3();
    "review_fo4": test_review_fo4();
    "review_fo5": test_review_fo5();
    "review_fo6": test_review_fo6();
    "fo_timeout": test_fo_timeout();
    "fo_host_switch": test_fo_host_switch();
    "fo_refused": test_fo_refused();
    "fo_no_standby": test_fo_no_standby();
    "fo_segments": test_fo_segments();
    "fo_host_close": test_fo_host_close();
    "fo_causes": test_fo_causes();
    "fo_around": test_fo_around();
    "fo_reset_mid": test_fo_reset_mid();
    "fo_same_cycle": test_fo_same_cycle();
    "fo_two_ports": test_fo_two_ports();
    "fo_random": test_fo_random();
    "fo_queue_full": test_fo_queue_full();
    "fo_random_traffic": test_fo_random_traffic();
    "fo_queue_full_both": test_fo_queue_full_both();
`endif
    default: fail($sformatf("test %s is not in this part of the coverage build", name));
  endcase
endtask
