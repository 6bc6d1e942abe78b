module lpt_order_tx_formal
  import lpt_pkg::*;
(
    input logic                        clk,
    input logic                        rst_ni,
    input logic                        track_i,
    input order_t                      order_i,
    input logic                        order_req_valid_i,
    input logic                        kill_i,
    input vbus_t        [NumPorts-1:0] vbus_i,
    input tod_t                        tod_i,
    input logic         [        31:0] rcv_ptr_i,
    input reg_req_t                    reg_req_i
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

  logic tracking;
  logic [EntryW-1:0] tracked_entry;
  logic tracked_report;
  logic trigger_bad;
  logic trigger_pending;

  lpt_order_tx_props u_props (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .track_i          (track_i),
      .order_i          (order_i),
      .vbus_i           (vbus_i),
      .vsb_i            (vsb_i),
      .release_o        (release_o),
      .report_o         (report_o),
      .tracking_o       (tracking),
      .tracked_entry_o  (tracked_entry),
      .tracked_report_o (tracked_report),
      .trigger_bad_o    (trigger_bad),
      .trigger_pending_o(trigger_pending)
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

  always_comb begin
    if (rst_ni && order_i.req.valid) begin
      assume (room_q);
      assume (order_i.order_id == {order_count_q, order_i.entry});
    end
    if (rst_ni && order_i.req.valid && tracking) begin
      assume (order_i.entry != tracked_entry);
    end
  end

  // register bus: a request holds until its acknowledge and drops after it
  reg_req_t request_q;
  logic acked_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      acked_q <= 1'b0;
    end else begin
      request_q <= reg_req_i;
      acked_q <= reg_rsp_o.ack;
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

  always_comb begin
    if (rst_ni) begin
      a_bad_trigger_poisons : assert (!(tracked_report && trigger_bad) || report_o.fcs_inverted);
      a_pending_trigger_poisons :
      assert (!(tracked_report && trigger_pending) || report_o.fcs_inverted);
    end
  end

endmodule
