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
`endif
    default: fail($sformatf("test %s is not in this part of the coverage build", name));
  endcase
endtask
