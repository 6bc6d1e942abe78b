// cover points of the top-level test plan, read by hierarchical name
module lpt_tb_cover;
  import lpt_pkg::*;

  logic clk;
  logic rst_n;
  assign clk = tb.clk;
  assign rst_n = tb.dut.rst_n;

  // host interface
  logic write_done, read_done;
  assign write_done = tb.bvalid && tb.bready;
  assign read_done = tb.rvalid && tb.rready;

  reset_to_ready: cover property (@(posedge clk) !tb.dut.ready ##1 tb.dut.ready);
  access_while_clearing: cover property (@(posedge clk) rst_n && !tb.dut.ready &&
                                         ((tb.awvalid && tb.awready) || (tb.arvalid && tb.arready)));
  unit_access_held: cover property (@(posedge clk) rst_n && !tb.dut.ready && tb.arvalid && !tb.arready ##1
                                    tb.arvalid && !tb.arready);

  covergroup host_response_cg @(posedge clk);
    write_response: coverpoint tb.bresp iff (write_done) {
      bins okay = {2'b00};
      bins slave_error = {2'b10};
      bins decode_error = {2'b11};
    }
    read_response: coverpoint tb.rresp iff (read_done) {
      bins okay = {2'b00};
      bins slave_error = {2'b10};
      bins decode_error = {2'b11};
    }
  endgroup

  covergroup host_region_cg @(posedge clk);
    read_region: coverpoint tb.araddr[19:16] iff (tb.arvalid && tb.arready) {
      bins region[] = {[0:14]};
    }
    read_instance: coverpoint tb.araddr[15:14] iff (tb.arvalid && tb.arready) {
      bins number[] = {[0:2]};
    }
    write_region: coverpoint tb.awaddr[19:16] iff (tb.awvalid && tb.awready) {
      bins region[] = {[0:14]};
    }
  endgroup

  host_response_cg host_response = new();
  host_region_cg host_region = new();

  address_before_data: cover property (@(posedge clk) rst_n && tb.awvalid && !tb.wvalid);
  data_before_address: cover property (@(posedge clk) rst_n && tb.wvalid && !tb.awvalid);
  address_with_data: cover property (@(posedge clk) rst_n && tb.awvalid && tb.wvalid && tb.awready && tb.wready);

  // time of day
  time_set: cover property (@(posedge clk) tb.dut.u_time.set_pending_q);
  time_increment: cover property (@(posedge clk) tb.dut.u_time.incr_pending_q);
  time_offset: cover property (@(posedge clk) tb.dut.u_time.offset_now);
  time_carry: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.tod.sec == $past(tb.dut.tod.sec) + 48'd1);
  time_borrow: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.tod.sec < $past(tb.dut.tod.sec));

  // receive lanes
  logic [NumPorts-1:0] in_frame;
  logic [NumPorts-1:0] lock_q;
  logic [NumPorts-1:0] lock_lost;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n) in_frame[p] <= 1'b0;
      else if (tb.dut.mac_beat[p].valid && tb.dut.mac_beat[p].eof) in_frame[p] <= 1'b0;
      else if (tb.dut.mac_beat[p].valid && tb.dut.mac_beat[p].sof) in_frame[p] <= 1'b1;
      lock_q[p] <= tb.dut.pcs_status[p].block_lock;
      if (!rst_n) lock_lost[p] <= 1'b0;
      else if (lock_q[p] && !tb.dut.pcs_status[p].block_lock) lock_lost[p] <= 1'b1;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    slip: cover property (@(posedge clk) disable iff (!rst_n) tb.rx_slip[p]);
    lock: cover property (@(posedge clk) disable iff (!rst_n) $rose(tb.dut.pcs_status[p].block_lock));
    lock_loss: cover property (@(posedge clk) disable iff (!rst_n) $fell(tb.dut.pcs_status[p].block_lock));
    relock: cover property (@(posedge clk) disable iff (!rst_n)
                            lock_lost[p] && $rose(tb.dut.pcs_status[p].block_lock));
    hi_ber_set: cover property (@(posedge clk) disable iff (!rst_n) $rose(tb.dut.pcs_status[p].hi_ber));
    hi_ber_clear: cover property (@(posedge clk) disable iff (!rst_n) $fell(tb.dut.pcs_status[p].hi_ber));
    bubble_in_frame: cover property (@(posedge clk) disable iff (!rst_n) in_frame[p] && !tb.rx_valid[p]);
    trigger: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.trig[p].valid);
  end

  // the cash ports' receive causes, which the lock loss test drives on port 0
  cause_link: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.gen_rx[0].u_rx_mac.early_causes[5]);
  cause_code: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.gen_rx[0].u_rx_mac.early_causes[1]);
  cause_no_terminate: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.gen_rx[0].u_rx_mac.early_causes[6]);

  // frame ends and payload starts of every port, out of reset only, as the
  // registers hold random values until the reset reaches them
  logic frame_done, payload_first;
  logic [7:0] frame_end_keep;
  logic [2:0] payload_start;

  always_comb begin
    frame_done = 1'b0;
    frame_end_keep = '0;
    payload_first = 1'b0;
    payload_start = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n && tb.dut.mac_beat[p].valid && tb.dut.mac_beat[p].eof) begin
        frame_done = 1'b1;
        frame_end_keep = tb.dut.mac_beat[p].keep;
      end
      if (rst_n && tb.dut.pbeat[p].valid && tb.dut.pbeat[p].pay_first) begin
        payload_first = 1'b1;
        payload_start = tb.dut.pbeat[p].pay_start;
      end
    end
  end

  covergroup frame_end_cg @(posedge clk);
    last_bytes: coverpoint frame_end_keep iff (frame_done) {
      bins one = {8'h01};
      bins two = {8'h03};
      bins three = {8'h07};
      bins four = {8'h0F};
      bins five = {8'h1F};
      bins six = {8'h3F};
      bins seven = {8'h7F};
      bins eight = {8'hFF};
    }
    payload_start: coverpoint payload_start iff (payload_first) {
      bins lane[] = {[0:7]};
    }
  endgroup

  frame_end_cg frame_end = new();

  // events, interrupt and reset
  logic [NumEventSources-1:0] sequence_gap, refused, poisoned;

  always_comb
    for (int s = 0; s < NumEventSources; s++) begin
      sequence_gap[s] = tb.dut.events[s].valid && tb.dut.events[s].code == EvSeqGap;
      refused[s] = tb.dut.events[s].valid && tb.dut.events[s].code == EvRiskRefuse;
      poisoned[s] = tb.dut.events[s].valid && tb.dut.events[s].code == EvOrderPoisoned;
    end

  event_queue_full: cover property (@(posedge clk) disable iff (!rst_n)
                                    tb.dut.u_event_log.u_event_queue.event_free == '0);
  interrupt: cover property (@(posedge clk) disable iff (!rst_n) $rose(tb.irq));
  reset_in_frame: cover property (@(posedge clk) tb.rst_ni && |in_frame ##1 !tb.rst_ni);

  // trading
  logic [MaxContracts-1:0] disarmed;

  always_ff @(posedge clk)
    for (int c = 0; c < MaxContracts; c++)
      if (!rst_n) disarmed[c] <= 1'b0;
      else if (!tb.dut.u_decision.armed_buy_q[c]) disarmed[c] <= 1'b1;

  covergroup order_cg @(posedge clk);
    side: coverpoint tb.dut.order_req.side iff (tb.dut.order_req.valid) {
      bins buy = {SideBuy};
      bins sell = {SideSell};
    }
  endgroup

  order_cg order_side = new();

  one_sided_book: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.book_upd[0] &&
                  ((tb.dut.book[0].bid_sz == '0) != (tb.dut.book[0].ask_sz == '0)));
  crossed_book: cover property (@(posedge clk) disable iff (!rst_n)
                  tb.dut.book_upd[0] && tb.dut.book[0].bid_sz != '0 && tb.dut.book[0].ask_sz != '0 &&
                  tb.dut.book[0].bid_px >= tb.dut.book[0].ask_px);
  rearm: cover property (@(posedge clk) disable iff (!rst_n) disarmed[0] && $rose(tb.dut.u_decision.armed_buy_q[0]));
  both_venues: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.slot[0].valid && tb.dut.slot[1].valid);
  gap_inhibit: cover property (@(posedge clk) disable iff (!rst_n) |sequence_gap && (|tb.dut.inhibit[0]));
  update_at_swap: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.u_index_est.swap &&
                  (tb.dut.slot[0].valid || tb.dut.slot[1].valid));
  orders_queued: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.u_order_tx.queue_count > 1);
  refusal: cover property (@(posedge clk) disable iff (!rst_n) |refused);
  poisoned_release: cover property (@(posedge clk) disable iff (!rst_n) |poisoned);
  full_rate: cover property (@(posedge clk) disable iff (!rst_n)
                             (tb.dut.mac_beat[0].valid && tb.dut.mac_beat[1].valid) [* 64]);
  bad_fcs_with_pad: cover property (@(posedge clk) disable iff (!rst_n) tb.dut.order_rpt[0].order.req.valid &&
                  tb.dut.order_rpt[0].fcs_inverted && tb.dut.order_rpt[0].pad_beats != '0);

  // feed lines and gap fill, each point over every port
  logic [NumPorts-1:0][1:0] line_record, line_fill, line_opening;
  logic [NumPorts-1:0] range_filled;
  logic [NumPorts-1:0][7:1] range_fault;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_lines
    logic range_event;

    assign range_event = tb.dut.gen_rx[p].u_feed_decoder.event_o.valid &&
                         tb.dut.gen_rx[p].u_feed_decoder.event_o.code == EvRangeFault;
    for (genvar l = 0; l < 2; l++) begin : gen_line
      assign line_record[p][l] = tb.dut.gen_rx[p].u_feed_decoder.trig_o.valid &&
                                 tb.dut.gen_rx[p].u_feed_decoder.u_extract.line_q == line_e'(l);
      assign line_fill[p][l] = tb.dut.gen_rx[p].u_feed_decoder.count_fills[l];
      assign line_opening[p][l] = tb.dut.gen_rx[p].u_feed_decoder.count_opened[l];
    end
    assign range_filled[p] = tb.dut.gen_rx[p].u_feed_decoder.u_faults.filled_any;
    for (genvar c = 1; c <= 7; c++) begin : gen_cause
      assign range_fault[p][c] = range_event && tb.dut.gen_rx[p].u_feed_decoder.event_o.data[11:8] == 4'(c);
    end
  end

  function automatic logic any_port_line(input logic [NumPorts-1:0][1:0] seen, input int line);
    for (int p = 0; p < NumPorts; p++)
      if (seen[p][line]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic any_port_cause(input logic [NumPorts-1:0][7:1] seen, input int cause);
    for (int p = 0; p < NumPorts; p++)
      if (seen[p][cause]) return 1'b1;
    return 1'b0;
  endfunction

  record_line_a: cover property (@(posedge clk) disable iff (!rst_n) any_port_line(line_record, 0));
  record_line_b: cover property (@(posedge clk) disable iff (!rst_n) any_port_line(line_record, 1));
  fill_line_a: cover property (@(posedge clk) disable iff (!rst_n) any_port_line(line_fill, 0));
  fill_line_b: cover property (@(posedge clk) disable iff (!rst_n) any_port_line(line_fill, 1));
  opening_line_a: cover property (@(posedge clk) disable iff (!rst_n) any_port_line(line_opening, 0));
  opening_line_b: cover property (@(posedge clk) disable iff (!rst_n) any_port_line(line_opening, 1));
  range_closed_filled: cover property (@(posedge clk) disable iff (!rst_n) |range_filled);
  range_fault_deadline: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 1));
  range_fault_second_gap: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 2));
  range_fault_lost_both: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 3));
  range_fault_gap_too_long: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 4));
  range_fault_seq_load: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 5));
  range_fault_bad_verdict: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 6));
  range_fault_malformed: cover property (@(posedge clk) disable iff (!rst_n) any_port_cause(range_fault, 7));

  // session failover, from the records on the report stream as the testbench decodes them
  covergroup failover_down_cg @(posedge clk);
    cause: coverpoint tb.fo_cover_cause iff (tb.fo_cover_down) {
      bins reset = {FailReset};
      bins close = {FailClose};
      bins gap = {FailGap};
      bins lost = {FailLost};
      bins timeout = {FailTimeout};
      bins link = {FailLink};
    }
    session: coverpoint tb.fo_cover_session iff (tb.fo_cover_down) {
      bins number[] = {[0:1]};
    }
    cause_session: cross cause, session;
  endgroup

  covergroup failover_resolve_cg @(posedge clk);
    resolve: coverpoint tb.fo_cover_resolve iff (tb.fo_cover_report) {
      bins none = {ResolveNone};
      bins purged = {ResolvePurged};
      bins poisoned = {ResolvePoisoned};
      bins orphaned = {ResolveOrphaned};
    }
    session: coverpoint tb.fo_cover_session iff (tb.fo_cover_report) {
      bins number[] = {[0:1]};
    }
    resolve_session: cross resolve, session;
  endgroup

  covergroup failover_response_cg @(posedge clk);
    outcome: coverpoint tb.fo_cover_outcome iff (tb.fo_cover_response) {
      bins applied = {RespApplied};
      bins unknown = {RespUnknown};
      bins orphan = {RespOrphan};
      bins host_fill = {RespHostFill};
      bins host_close = {RespHostClose};
    }
    not_applied: coverpoint tb.fo_cover_not_applied iff (tb.fo_cover_response) {
      bins applied = {0};
      bins not_applied = {1};
    }
    session: coverpoint tb.fo_cover_session iff (tb.fo_cover_response) {
      bins number[] = {[0:1]};
    }
    not_applied_session: cross not_applied, session;
  endgroup

  covergroup failover_refusal_cg @(posedge clk);
    reason: coverpoint tb.fo_cover_refusal iff (tb.fo_cover_refused) {
      bins not_standby = {1};
      bins not_down = {2};
      bins link_down = {3};
      bins none_active = {4};
      bins same_cycle_failure = {5};
    }
  endgroup

  failover_down_cg failover_down = new();
  failover_resolve_cg failover_resolve = new();
  failover_response_cg failover_response = new();
  failover_refusal_cg failover_refusal = new();

endmodule
