module lpt_blk_rx_3
  import lpt_pkg::*;
(
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               ready_i,
    input  logic        [65:0] rx_block_i,
    input  logic               rx_block_valid_i,
    output logic               rx_slip_o,
    output pcs_status_t        status_o,
    output event_t             event_o,
    input  tod_t               stamp_i,
    input  vflag_t             parser_flag_i,
    input  vflag_t             decoder_flag_i,
    output beat_t              beat_o,
    output vbus_t              vbus_o,
    output vsb_t               vsb_o,
    input  reg_req_t           pcs_reg_req_i,
    output reg_rsp_t           pcs_reg_rsp_o,
    input  reg_req_t           mac_reg_req_i,
    output reg_rsp_t           mac_reg_rsp_o
);

  xgmii_t xgmii;

  lpt_rx_pcs #(
      .Port (OrderPort1),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_rx_pcs (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .ready_i         (ready_i),
      .rx_block_i      (rx_block_i),
      .rx_block_valid_i(rx_block_valid_i),
      .rx_slip_o       (rx_slip_o),
      .xgmii_o         (xgmii),
      .status_o        (status_o),
      .event_o         (event_o),
      .reg_req_i       (pcs_reg_req_i),
      .reg_rsp_o       (pcs_reg_rsp_o)
  );

  lpt_rx_mac #(
      .Port  (OrderPort1),
      .beat_t(beat_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_rx_mac (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .xgmii_i       (xgmii),
      .status_i      (status_o),
      .stamp_i       (stamp_i),
      .parser_flag_i (parser_flag_i),
      .decoder_flag_i(decoder_flag_i),
      .beat_o        (beat_o),
      .vbus_o        (vbus_o),
      .vsb_o         (vsb_o),
      .reg_req_i     (mac_reg_req_i),
      .reg_rsp_o     (mac_reg_rsp_o)
  );

endmodule
