// every order that passes while none is followed is tracked
bind lpt_top lpt_two_port_props u_two_port_props (
    .clk(clk),
    .rst_ni(rst_n),
    .track_i(1'b1),
    .order_i(order),
    .fail_i(fo_state.fail),
    .down_i(fo_state.down),
    .report_i({u_order_tx1.report_o, u_order_tx.report_o}),
    .release_i({u_order_tx1.release_o, u_order_tx.release_o}),
    .push_i({u_order_tx1.push, u_order_tx.push}),
    .pop_i({u_order_tx1.pop, u_order_tx.pop}),
    .go_i({u_order_tx1.go, u_order_tx.go}),
    .head_i({u_order_tx1.head, u_order_tx.head}),
    .queue_count_i({u_order_tx1.queue_count, u_order_tx.queue_count}),
    .cur_order_i({u_order_tx1.cur_order_q, u_order_tx.cur_order_q}),
    .frame_open_i({
      !u_order_tx1.cur_host_q && (u_order_tx1.u_frame.active_q || u_order_tx1.beat_valid),
      !u_order_tx.cur_host_q && (u_order_tx.u_frame.active_q || u_order_tx.beat_valid)
    }),
    .fcs_encoded_i({
      u_order_tx1.beat_valid && u_order_tx1.beat_fcs && !u_order_tx1.cur_host_q,
      u_order_tx.beat_valid && u_order_tx.beat_fcs && !u_order_tx.cur_host_q
    }),
    .fcs_invert_i({
      u_order_tx1.inverted || u_order_tx1.poison_now, u_order_tx.inverted || u_order_tx.poison_now
    }),
    .capture_o(),
    .tracking_o(),
    .done_o(),
    .done_entry_o(),
    .tracked_entry_o(),
    .outcome_o(),
    .flight_o(),
    .fail_hit_o(),
    .own_port_ok_o(),
    .one_outcome_ok_o(),
    .held_ok_o(),
    .flight_ok_o(),
    .end_placed_ok_o(),
    .started_kept_ok_o(),
    .no_start_down_ok_o(),
    .fail_fcs_ok_o(),
    .fail_report_ok_o()
);
