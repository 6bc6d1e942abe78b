module lpt_order_tx_host_lemma
  import lpt_pkg::*;
(
    input logic                    clk,
    input logic                    rst_ni,
    input order_t                  order_i,
    input logic                    order_req_valid_i,
    input logic                    kill_i,
    input vbus_t    [NumPorts-1:0] vbus_i,
    input vsb_t     [NumPorts-1:0] vsb_i,
    input tod_t                    tod_i,
    input logic     [        31:0] rcv_ptr_i,
    input reg_req_t                reg_req_i
);

  logic [65:0] tx_block_o;
  logic order_room_o;
  release_t release_o;
  order_rpt_t report_o;
  event_t event_o;
  host_rpt_t host_rpt_o;
  reg_rsp_t reg_rsp_o;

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

  // kind of the last frame that the frame builder started
  logic host_frame_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_frame_q <= 1'b0;
    end else if (u_dut.u_frame.start_i) begin
      host_frame_q <= u_dut.u_frame.start_host_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_host_resolved : assert (!host_frame_q || u_dut.u_frame.resolved_i);
    end
  end

endmodule
