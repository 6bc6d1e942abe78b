module lpt_two_port_formal
  import lpt_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_ni,
    input logic                                      track_i,
    input logic                                      order_valid_i,
    input logic      [     EntryW-2:0]               order_entry_i,
    input logic                                      order_contract_i,
    input side_e                                     order_side_i,
    input logic      [   NumPorts-1:0]               trig_valid_i,
    input logic      [   NumPorts-1:0][FrameIdW-1:0] trig_frame_i,
    input logic                                      order_req_valid_i,
    input logic                                      kill_i,
    input fo_state_t                                 fo_i,
    input vbus_t     [   NumPorts-1:0]               vbus_i,
    input reg_req_t  [NumSessions-1:0]               reg_req_i,

    // transmitter state, which the proof script connects after flattening
    input logic   [NumSessions-1:0]      push,
    input logic   [NumSessions-1:0]      pop,
    input logic   [NumSessions-1:0]      go,
    input order_t [NumSessions-1:0]      head,
    input logic   [NumSessions-1:0][2:0] queue_count,
    input order_t [NumSessions-1:0]      cur_order_q,
    input logic   [NumSessions-1:0]      frame_active_q,
    input logic   [NumSessions-1:0]      beat_valid,
    input logic   [NumSessions-1:0]      beat_fcs,
    input logic   [NumSessions-1:0]      beat_term,
    input logic   [NumSessions-1:0]      frame_ready,
    input logic   [NumSessions-1:0]      cur_host_q,
    input logic   [NumSessions-1:0]      inverted,
    input logic   [NumSessions-1:0]      poison_now
);

  order_t order;
  vsb_t [NumPorts-1:0] vsb;
  logic [NumSessions-1:0][65:0] tx_block;
  logic [NumSessions-1:0] order_room;
  release_t [NumSessions-1:0] release_o;
  order_rpt_t [NumSessions-1:0] report_o;
  event_t [NumSessions-1:0] event_o;
  host_rpt_t [NumSessions-1:0] host_rpt;
  reg_rsp_t [NumSessions-1:0] reg_rsp;

  // the followed order takes entry 32 and every other order one below it, so
  // its entry and order ID are unique over the whole trace. The transmitters
  // only carry entries, so the choice loses no trace.
  localparam logic [EntryW-1:0] TrackedEntry = EntryW'(32);

  logic ever_q = 1'b0;
  logic pick;
  fo_state_t fo_q;

  assign pick = track_i && !ever_q;

  always_ff @(posedge clk) begin
    if (order.req.valid && pick) begin
      ever_q <= 1'b1;
    end
  end

  always_comb begin
    order = '0;
    order.req.valid = order_valid_i;
    order.req.contract = ContractW'(order_contract_i);
    order.req.side = order_side_i;
    order.req.qty = SizeW'(1);
    for (int port = 0; port < NumPorts; port++) begin
      order.req.trig[port].valid = trig_valid_i[port];
      order.req.trig[port].frame_id = trig_frame_i[port];
    end
    order.entry = pick ? TrackedEntry : EntryW'(order_entry_i);
    order.order_id = OrderIdW'(order.entry);
    order.session = fo_q.active;
  end

  // both built with Cfg set to the reduced build by the proof script, the
  // second also with Session = 1
  lpt_order_tx u_tx0 (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .order_i          (order),
      .order_req_valid_i(order_req_valid_i),
      .kill_i           (kill_i),
      .fail_i           (fo_i.fail[0]),
      .down_i           (fo_i.down[0]),
      .vbus_i           (vbus_i),
      .vsb_i            (vsb),
      .tod_i            ('0),
      .rcv_ptr_i        ('0),
      .tx_block_o       (tx_block[0]),
      .order_room_o     (order_room[0]),
      .release_o        (release_o[0]),
      .report_o         (report_o[0]),
      .event_o          (event_o[0]),
      .host_rpt_o       (host_rpt[0]),
      .reg_req_i        (reg_req_i[0]),
      .reg_rsp_o        (reg_rsp[0])
  );

  lpt_order_tx_session1 u_tx1 (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .order_i          (order),
      .order_req_valid_i(order_req_valid_i),
      .kill_i           (kill_i),
      .fail_i           (fo_i.fail[1]),
      .down_i           (fo_i.down[1]),
      .vbus_i           (vbus_i),
      .vsb_i            (vsb),
      .tod_i            ('0),
      .rcv_ptr_i        ('0),
      .tx_block_o       (tx_block[1]),
      .order_room_o     (order_room[1]),
      .release_o        (release_o[1]),
      .report_o         (report_o[1]),
      .event_o          (event_o[1]),
      .host_rpt_o       (host_rpt[1]),
      .reg_req_i        (reg_req_i[1]),
      .reg_rsp_o        (reg_rsp[1])
  );

  logic capture;
  logic tracking;
  logic done;
  logic done_entry;
  logic [EntryW-1:0] tracked_entry;
  logic [NumSessions-1:0] outcome;
  logic [NumSessions-1:0] flight;
  logic [NumSessions-1:0] fail_hit;
  logic own_port_ok;
  logic one_outcome_ok;
  logic held_ok;
  logic flight_ok;
  logic end_placed_ok;
  logic started_kept_ok;
  logic no_start_down_ok;
  logic fail_fcs_ok;
  logic fail_report_ok;

  lpt_two_port_props u_props (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .track_i           (pick),
      .order_i           (order),
      .fail_i            (fo_i.fail),
      .down_i            (fo_i.down),
      .report_i          (report_o),
      .release_i         (release_o),
      .push_i            (push),
      .pop_i             (pop),
      .go_i              (go),
      .head_i            (head),
      .queue_count_i     (queue_count),
      .cur_order_i       (cur_order_q),
      .frame_open_i      (~cur_host_q & (frame_active_q | beat_valid)),
      .fcs_encoded_i     (beat_valid & beat_fcs & ~cur_host_q),
      .fcs_invert_i      (inverted | poison_now),
      .capture_o         (capture),
      .tracking_o        (tracking),
      .done_o            (done),
      .done_entry_o      (done_entry),
      .tracked_entry_o   (tracked_entry),
      .outcome_o         (outcome),
      .flight_o          (flight),
      .fail_hit_o        (fail_hit),
      .own_port_ok_o     (own_port_ok),
      .one_outcome_ok_o  (one_outcome_ok),
      .held_ok_o         (held_ok),
      .flight_ok_o       (flight_ok),
      .end_placed_ok_o   (end_placed_ok),
      .started_kept_ok_o (started_kept_ok),
      .no_start_down_ok_o(no_start_down_ok),
      .fail_fcs_ok_o     (fail_fcs_ok),
      .fail_report_ok_o  (fail_report_ok)
  );

  // start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // failover state as the failover unit drives it: zero in reset and while
  // disabled, fail for one cycle of a session that is not down, down from
  // the next cycle while enabled, and down rising only after a failure or
  // while failover was disabled
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fo_q <= '0;
    end else begin
      fo_q <= fo_i;
    end
  end

  always_comb begin
    if (!rst_ni || !fo_i.enable) begin
      assume ((fo_i.fail == '0) && (fo_i.down == '0) && !fo_i.halt);
    end
    if (!rst_ni) begin
      assume (fo_i == '0);
    end
    for (int session = 0; session < NumSessions; session++) begin
      assume (!(fo_i.fail[session] && fo_i.down[session]));
      if (rst_ni && fo_q.fail[session]) begin
        assume (!fo_i.fail[session]);
        assume (!fo_i.enable || fo_i.down[session]);
      end
      if (rst_ni && fo_i.down[session] && !fo_q.down[session]) begin
        assume (fo_q.fail[session] || !fo_q.enable);
      end
    end
  end

  // the risk gate passes at most one order a cycle, to the session active in
  // its check cycle, and only with room on that session's queue and no halt
  logic [NumSessions-1:0] room_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= order_room;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!order_valid_i);
    end
    if (rst_ni && order_valid_i) begin
      assume (room_q[fo_q.active]);
      assume (!fo_q.halt);
    end
  end

  // verdict scoreboard of each port, as the receive MAC keeps it
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vsb <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (vbus_i[port].start) begin
          vsb[port].pending[vbus_i[port].start_id] <= 1'b1;
          vsb[port].bad[vbus_i[port].start_id] <= 1'b0;
        end
        if (vbus_i[port].done) begin
          vsb[port].pending[vbus_i[port].done_id] <= 1'b0;
          vsb[port].bad[vbus_i[port].done_id] <= !vbus_i[port].good;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      assume (vbus_i[port].start || (vbus_i[port].start_id == '0));
      assume (vbus_i[port].done || ((vbus_i[port].done_id == '0) && !vbus_i[port].good));
    end
  end

  // register bus of each transmitter: a request holds until its acknowledge
  // and drops after it
  reg_req_t [NumSessions-1:0] request_q;
  logic [NumSessions-1:0] acked_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      acked_q   <= '0;
    end else begin
      request_q <= reg_req_i;
      for (int session = 0; session < NumSessions; session++) begin
        acked_q[session] <= reg_rsp[session].ack;
      end
    end
  end

  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      if (rst_ni && request_q[session].valid && !acked_q[session]) begin
        assume (reg_req_i[session] == request_q[session]);
      end
      if (rst_ni && acked_q[session]) begin
        assume (!reg_req_i[session].valid);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a frame ends with the sequencer closed, as the RTL asserts in simulation
      a_term_closes : assert ((beat_valid & beat_term & (frame_active_q | frame_ready)) == '0);
      // one order is followed in the whole trace, and no other order takes its
      // entry, so it stays watched by its entry once it has ended
      a_one_followed :
      assert (!(tracking && done) && (!(tracking || done) ||
                                        (ever_q && (tracked_entry == TrackedEntry))));
      a_done_watched : assert (!done || done_entry);
      a_own_port : assert (own_port_ok);
      a_one_outcome : assert (one_outcome_ok);
      a_held : assert (held_ok);
      a_flight : assert (flight_ok);
      a_end_placed : assert (end_placed_ok);
      a_started_kept : assert (started_kept_ok);
      a_no_start_down : assert (no_start_down_ok);
      a_fail_fcs : assert (fail_fcs_ok);
      a_fail_report : assert (fail_report_ok);
    end
  end

  // the traces of interest stay open
  logic [NumSessions-1:0] fcs_good_q;
  logic [NumSessions-1:0] fcs_encoded;

  assign fcs_encoded = beat_valid & beat_fcs & ~cur_host_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_good_q <= '0;
    end else begin
      fcs_good_q <= flight & (fcs_good_q | (fcs_encoded & ~inverted & ~poison_now));
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_started_port3 : cover (flight[1]);
      c_purged_by_failure :
      cover (|(outcome & {report_o[1].resolve == ResolvePurged, report_o[0].resolve == ResolvePurged}));
      c_purged_by_kill :
      cover (|(outcome & ~{report_o[1].order.req.valid, report_o[0].order.req.valid}));
      c_poisoned_by_failure : cover (|(flight & fail_hit & fcs_encoded));
      c_failure_after_good_fcs : cover (|(fcs_good_q & fo_i.fail));
    end
  end

endmodule
