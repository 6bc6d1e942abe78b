module lpt_order_tx_formal
  import lpt_pkg::*;
#(
    parameter bit Failover = 1'b0
) (
    input logic                    clk,
    input logic                    rst_ni,
    input logic                    track_i,
    input order_t                  order_i,
    input logic                    order_req_valid_i,
    input logic                    kill_i,
    input logic                    fail_i,
    input logic                    down_i,
    input vbus_t    [NumPorts-1:0] vbus_i,
    input tod_t                    tod_i,
    input logic     [        31:0] rcv_ptr_i,
    input reg_req_t                reg_req_i,

    // transmitter state, which the proof script connects after flattening
    input order_t [         3:0]                             queue_orders,
    input logic   [         1:0]                             queue_read_q,
    input logic   [         1:0]                             queue_write_q,
    input logic   [         2:0]                             queue_count,
    input logic   [         1:0]                             read_slot_q,
    input logic   [         1:0]                             write_slot_q,
    input logic   [         3:0][NumPorts-1:0]               slot_need_q,
    input logic   [         3:0][NumPorts-1:0]               slot_bad_q,
    input logic   [         3:0][NumPorts-1:0][FrameIdW-1:0] slot_id_q,
    input logic                                              go,
    input logic                                              purge,
    input logic   [NumPorts-1:0]                             flight_need_q,
    input logic   [NumPorts-1:0]                             flight_bad_q,
    input logic   [NumPorts-1:0][FrameIdW-1:0]               flight_id_q,
    input logic                                              cur_host_q,
    input logic                                              frame_ready,
    input logic                                              frame_active_q,
    input logic                                              frame_last_q,
    input logic                                              beat_valid,
    input logic                                              beat_term,
    input logic                                              beat_fcs,
    input logic   [        57:0]                             pcs_state_q,
    input logic   [        31:0]                             pcs_crc_q,
    input logic   [         3:0]                             slot_fail_q,
    input logic                                              poison_q,
    input logic                                              purge_report_q
);

  vsb_t [NumPorts-1:0] vsb_i;
  logic [65:0] tx_block_o;
  logic order_room_o;
  release_t release_o;
  order_rpt_t report_o;
  event_t event_o;
  host_rpt_t host_rpt_o;
  reg_rsp_t reg_rsp_o;

  // built with Cfg set to the reduced build by the proof script
  lpt_order_tx u_dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .order_i          (order_i),
      .order_req_valid_i(order_req_valid_i),
      .kill_i           (kill_i),
      .fail_i           (fail_i),
      .down_i           (down_i),
      .vbus_i           (vbus_i),
      .vsb_i            (vsb_i),
      .tod_i            (tod_i),
      .rcv_ptr_i        (rcv_ptr_i),
      .tx_block_o       (tx_block_o),
      .order_room_o     (order_room_o),
      .release_o        (release_o),
      .report_o         (report_o),
      .event_o          (event_o),
      .host_rpt_o       (host_rpt_o),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o)
  );

  logic capture;
  logic tracking;
  logic [OrderIdW-1:0] tracked_id;
  logic [EntryW-1:0] tracked_entry;
  logic tracked_report;
  logic [NumPorts-1:0] verdict_pending;
  logic [NumPorts-1:0] verdict_bad;
  logic [NumPorts-1:0][FrameIdW-1:0] verdict_frame;
  logic trigger_bad;
  logic trigger_pending;
  logic line_fresh;
  logic line_open_next;
  logic [31:0] line_crc;
  logic [31:0] line_crc_next;
  logic line_fcs_ok;
  logic fail_hit;

  lpt_order_tx_props u_props (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .track_i          (track_i),
      .order_i          (order_i),
      .vbus_i           (vbus_i),
      .vsb_i            (vsb_i),
      .release_o        (release_o),
      .report_o         (report_o),
      .tx_block_o       (tx_block_o),
      .fail_i           (fail_i),
      .down_i           (down_i),
      .go_i             (go),
      .head_id_i        (queue_orders[queue_read_q].order_id),
      .fcs_encoded_i    (beat_valid && beat_fcs),
      .capture_o        (capture),
      .tracking_o       (tracking),
      .tracked_id_o     (tracked_id),
      .tracked_entry_o  (tracked_entry),
      .tracked_report_o (tracked_report),
      .verdict_pending_o(verdict_pending),
      .verdict_bad_o    (verdict_bad),
      .verdict_frame_o  (verdict_frame),
      .trigger_bad_o    (trigger_bad),
      .trigger_pending_o(trigger_pending),
      .line_fresh_o     (line_fresh),
      .line_open_next_o (line_open_next),
      .line_crc_o       (line_crc),
      .line_crc_next_o  (line_crc_next),
      .line_fcs_ok_o    (line_fcs_ok),
      .fail_hit_o       (fail_hit)
  );

  logic [MaxOrderEntries-1:0] busy_entries;
  logic queue_aligned;
  logic frame_sequence;
  logic entries_distinct;
  logic tracked_placed;
  logic queued_verdict;
  logic flight_verdict;
  logic undecided_quiet;
  logic decided_poisoned;
  logic line_aligned;

  lpt_order_tx_state_props u_state (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .order_i           (order_i),
      .order_room_o      (order_room_o),
      .release_o         (release_o),
      .report_o          (report_o),
      .capture_i         (capture),
      .tracking_i        (tracking),
      .tracked_id_i      (tracked_id),
      .tracked_entry_i   (tracked_entry),
      .tracked_pending_i (verdict_pending),
      .tracked_bad_i     (verdict_bad),
      .tracked_frame_i   (verdict_frame),
      .queue_orders      (queue_orders),
      .queue_read_q      (queue_read_q),
      .queue_write_q     (queue_write_q),
      .queue_count       (queue_count),
      .read_slot_q       (read_slot_q),
      .write_slot_q      (write_slot_q),
      .slot_need_q       (slot_need_q),
      .slot_bad_q        (slot_bad_q),
      .slot_id_q         (slot_id_q),
      .go                (go),
      .purge             (purge),
      .flight_need_q     (flight_need_q),
      .flight_bad_q      (flight_bad_q),
      .flight_id_q       (flight_id_q),
      .cur_host_q        (cur_host_q),
      .frame_ready       (frame_ready),
      .frame_active_q    (frame_active_q),
      .frame_last_q      (frame_last_q),
      .beat_valid        (beat_valid),
      .beat_term         (beat_term),
      .beat_fcs          (beat_fcs),
      .pcs_state_q       (pcs_state_q),
      .pcs_crc_q         (pcs_crc_q),
      .tx_block_o        (tx_block_o),
      .line_fresh_i      (line_fresh),
      .line_open_next_i  (line_open_next),
      .line_crc_i        (line_crc),
      .line_crc_next_i   (line_crc_next),
      .busy_entries_o    (busy_entries),
      .queue_aligned_o   (queue_aligned),
      .frame_sequence_o  (frame_sequence),
      .entries_distinct_o(entries_distinct),
      .tracked_placed_o  (tracked_placed),
      .queued_verdict_o  (queued_verdict),
      .flight_verdict_o  (flight_verdict),
      .undecided_quiet_o (undecided_quiet),
      .decided_poisoned_o(decided_poisoned),
      .line_aligned_o    (line_aligned)
  );

  // session failure as the failover unit gives it: a one-cycle fail of a session that is not
  // down, then down from the next cycle until the host makes it standby
  logic fail_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
    end else begin
      fail_q <= fail_i;
    end
  end

  always_comb begin
    if (!Failover || !rst_ni) begin
      assume (!fail_i && !down_i);
    end else begin
      assume (!(fail_i && down_i));
      assume (!fail_q || down_i);
    end
  end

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

  // verdict scoreboard of each port, as the receive MAC keeps it
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vsb_i <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (vbus_i[port].start) begin
          vsb_i[port].pending[vbus_i[port].start_id] <= 1'b1;
          vsb_i[port].bad[vbus_i[port].start_id] <= 1'b0;
        end
        if (vbus_i[port].done) begin
          vsb_i[port].pending[vbus_i[port].done_id] <= 1'b0;
          vsb_i[port].bad[vbus_i[port].done_id] <= !vbus_i[port].good;
        end
      end
    end
  end

  // broadcast fields are zero while their flag is low
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      assume (vbus_i[port].start || (vbus_i[port].start_id == '0));
      assume (vbus_i[port].done || ((vbus_i[port].done_id == '0) && !vbus_i[port].good));
    end
  end

  // the risk gate sends an order only after room in the cycle before, counts
  // its orders in the upper order ID bits, and never reuses the entry of an
  // order still in the transmitter
  logic room_q;
  logic [OrderIdW-EntryW-1:0] order_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
      order_count_q <= '0;
    end else begin
      room_q <= order_room_o;
      order_count_q <= order_count_q + (OrderIdW - EntryW)'(order_i.req.valid);
    end
  end

  // the other session's orders never enter this instance, so only its own are presented
  always_comb begin
    if (rst_ni && order_i.req.valid) begin
      assume (order_i.session == 1'b0);
      assume (room_q);
      assume (order_i.order_id == {order_count_q, order_i.entry});
    end
    if (rst_ni && order_i.req.valid) begin
      assume (!busy_entries[order_i.entry]);
    end
  end

  // register bus: a request holds until its acknowledge and drops after it
  reg_req_t request_q;
  logic acked_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      acked_q   <= 1'b0;
    end else begin
      request_q <= reg_req_i;
      acked_q   <= reg_rsp_o.ack;
    end
  end

  always_comb begin
    if (rst_ni && request_q.valid && !acked_q) begin
      assume (reg_req_i == request_q);
    end
    if (rst_ni && acked_q) begin
      assume (!reg_req_i.valid);
    end
  end

  // followed order queued behind a host frame, and the length of that frame
  logic behind_host_q;
  logic [8:0] host_length_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_host_q <= 1'b0;
      host_length_q <= '0;
    end else begin
      if (capture) begin
        behind_host_q <= cur_host_q && (frame_active_q || beat_valid);
      end
      if (host_rpt_o.valid) begin
        host_length_q <= host_rpt_o.length;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_late_bad_behind_host :
      cover (tracked_report && behind_host_q && trigger_bad && (report_o.pad_beats != '0));
      c_late_good_behind_host :
      cover (tracked_report && behind_host_q && !trigger_bad && !trigger_pending &&
             (report_o.pad_beats != '0) && !report_o.fcs_inverted);
      c_missing_verdict : cover (tracked_report && trigger_pending);
      c_late_bad_behind_long_host :
      cover (tracked_report && behind_host_q && (host_length_q == 9'd256) && trigger_bad &&
             (report_o.pad_beats != '0));
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_bad_trigger_poisons : assert (!(tracked_report && trigger_bad) || report_o.fcs_inverted);
      a_pending_trigger_poisons :
      assert (!(tracked_report && trigger_pending) || report_o.fcs_inverted);
      a_queue_aligned : assert (queue_aligned);
      a_frame_sequence : assert (frame_sequence);
      a_entries_distinct : assert (entries_distinct);
      a_tracked_placed : assert (tracked_placed);
      a_queued_verdict : assert (queued_verdict);
      a_flight_verdict : assert (flight_verdict);
      a_undecided_quiet : assert (undecided_quiet);
      a_decided_poisoned : assert (decided_poisoned);
      a_line_aligned : assert (line_aligned);
      a_line_fcs : assert (line_fcs_ok);
      a_fail_poisons : assert (!(tracked_report && fail_hit) || report_o.fcs_inverted);
      a_no_start_down : assert (!(down_i && go));
      // without a failure the failure state stays clear, which the induction needs to know
      a_no_failure_state :
      assert (Failover || ((slot_fail_q == '0) && !poison_q && !purge_report_q && !fail_hit));
    end
  end

  always_comb begin
    if (rst_ni && Failover) begin
      c_fail_poisoned : cover (tracked_report && fail_hit);
      c_fail_purged : cover (report_o.order.req.valid && (report_o.resolve == ResolvePurged));
    end
  end

endmodule
