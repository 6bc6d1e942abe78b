module lpt_blk_order_tx_0
  import lpt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_ni,
    input  order_t                    order_i,
    input  logic                      order_req_valid_i,
    input  logic                      kill_i,
    input  logic                      fail_i,
    input  logic                      down_i,
    input  vbus_t      [NumPorts-1:0] vbus_i,
    input  vsb_t       [NumPorts-1:0] vsb_i,
    input  tod_t                      tod_i,
    input  logic       [        31:0] rcv_ptr_i,
    output logic       [        65:0] tx_block_o,
    output logic                      order_room_o,
    output release_t                  release_o,
    output order_rpt_t                report_o,
    output event_t                    event_o,
    output host_rpt_t                 host_rpt_o,
    input  reg_req_t                  reg_req_i,
    output reg_rsp_t                  reg_rsp_o
);

  lpt_order_tx #(
      .Cfg    (BuildCfg),
      .Session(0),
      .order_t(order_t),
      .rpt_t  (order_rpt_t),
      .host_t (host_rpt_t),
      .req_t  (reg_req_t),
      .rsp_t  (reg_rsp_t)
  ) u_order_tx (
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

endmodule
