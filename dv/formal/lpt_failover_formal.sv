module lpt_failover_formal
  import lpt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_ni,
    input logic                         track_i,
    input logic       [            1:0] track_slot_i,
    input sess_fail_t [NumSessions-1:0] fail_i,
    input logic                         link_up_i,
    input reg_req_t                     reg_req_i
);

  fo_state_t fo;
  event_t event_out;
  reg_rsp_t reg_rsp;

  lpt_failover u_dut (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .fail_i   (fail_i),
      .link_up_i(link_up_i),
      .fo_o     (fo),
      .event_o  (event_out),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp)
  );

  logic failover;
  logic no_standby;
  logic switch;
  logic refused;
  logic [3:0] reason;
  logic dropped;
  logic delivered;
  logic one_active_ok;
  logic active_moves_ok;
  logic failover_ok;
  logic route_ok;
  logic no_standby_ok;
  logic standby_fail_ok;
  logic fo_ok;
  logic down_ok;
  logic refused_ok;
  logic disabled_ok;
  logic event_ok;
  logic same_state_ok;
  logic queue_ok;
  logic status_ok;
  logic reset_ok;

  // the unit state inputs are connected by the proof script after flattening
  lpt_failover_props u_props (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .track_i          (track_i),
      .track_slot_i     (track_slot_i),
      .fail_i           (fail_i),
      .link_up_i        (link_up_i),
      .reg_req_i        (reg_req_i),
      .reg_rsp_i        (reg_rsp),
      .fo_i             (fo),
      .event_i          (event_out),
      .unit_state_i     (),
      .unit_halt_i      (),
      .unit_cause_i     (),
      .unit_count_i     (),
      .unit_read_ptr_i  (),
      .unit_write_ptr_i (),
      .unit_queue_i     (),
      .failover_o       (failover),
      .no_standby_o     (no_standby),
      .switch_o         (switch),
      .refused_o        (refused),
      .reason_o         (reason),
      .dropped_o        (dropped),
      .delivered_o      (delivered),
      .one_active_ok_o  (one_active_ok),
      .active_moves_ok_o(active_moves_ok),
      .failover_ok_o    (failover_ok),
      .route_ok_o       (route_ok),
      .no_standby_ok_o  (no_standby_ok),
      .standby_fail_ok_o(standby_fail_ok),
      .fo_ok_o          (fo_ok),
      .down_ok_o        (down_ok),
      .refused_ok_o     (refused_ok),
      .disabled_ok_o    (disabled_ok),
      .event_ok_o       (event_ok),
      .same_state_ok_o  (same_state_ok),
      .queue_ok_o       (queue_ok),
      .status_ok_o      (status_ok),
      .reset_ok_o       (reset_ok)
  );

  // Start in reset, with every input free after it. The register bus needs no
  // protocol, because the unit and the model both take a write from the
  // request of its ack cycle.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_one_active : assert (one_active_ok);
      a_active_moves : assert (active_moves_ok);
      a_failover : assert (failover_ok);
      a_route : assert (route_ok);
      a_no_standby : assert (no_standby_ok);
      a_standby_fail : assert (standby_fail_ok);
      a_fo : assert (fo_ok);
      a_down : assert (down_ok);
      a_refused : assert (refused_ok);
      a_disabled : assert (disabled_ok);
      a_event : assert (event_ok);
      a_same_state : assert (same_state_ok);
      a_queue : assert (queue_ok);
      a_status : assert (status_ok);
    end else begin
      a_reset : assert (reset_ok);
    end
  end

  // reach a failover to each session, the other outcomes and a full queue
  logic switch_seen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_seen_q <= 1'b0;
    end else if (switch) begin
      switch_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_failover_to_1 : cover (failover && !fo.active);
      c_failover_to_0 : cover (failover && fo.active);
      c_no_standby : cover (no_standby && !(&fo.fail));
      c_both_fail : cover (&fo.fail);
      c_switch_back : cover (switch && switch_seen_q);
      c_refused_failure : cover (refused && (reason == 4'd5));
      c_refused_link : cover (refused && (reason == 4'd3));
      c_dropped : cover (dropped);
      c_delivered_failover : cover (delivered && (event_out.code == EvFailover));
    end
  end

endmodule
