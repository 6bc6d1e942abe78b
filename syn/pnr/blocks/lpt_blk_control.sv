module lpt_blk_control
  import lpt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         ready_i,
    input  logic                         s_axi_awvalid,
    output logic                         s_axi_awready,
    input  logic       [           19:0] s_axi_awaddr,
    input  logic       [            2:0] s_axi_awprot,
    input  logic                         s_axi_wvalid,
    output logic                         s_axi_wready,
    input  logic       [           31:0] s_axi_wdata,
    input  logic       [            3:0] s_axi_wstrb,
    output logic                         s_axi_bvalid,
    input  logic                         s_axi_bready,
    output logic       [            1:0] s_axi_bresp,
    input  logic                         s_axi_arvalid,
    output logic                         s_axi_arready,
    input  logic       [           19:0] s_axi_araddr,
    input  logic       [            2:0] s_axi_arprot,
    output logic                         s_axi_rvalid,
    input  logic                         s_axi_rready,
    output logic       [           31:0] s_axi_rdata,
    output logic       [            1:0] s_axi_rresp,
    output reg_req_t   [ NumTargets-1:0] reg_req_o,
    input  reg_rsp_t   [ NumTargets-1:0] reg_rsp_i,
    output tod_t                         tod_o,
    output tod_t                         rx_stamp_o,
    input  logic                         block_lock_i,
    output logic       [           65:0] tx_block_o,
    input  sess_fail_t [NumSessions-1:0] session_fail_i,
    input  logic                         link_up_i,
    output fo_state_t                    fo_o,
    output event_t                       event_o
);

  reg_req_t [NumTargets-1:0] reg_req;
  reg_rsp_t [NumTargets-1:0] reg_rsp;
  reg_rsp_t time_rsp;
  reg_rsp_t failover_rsp;

  // the time and failover units answer their own targets inside the block,
  // so reg_rsp_i of those two targets is left unread
  always_comb begin
    reg_rsp = reg_rsp_i;
    reg_rsp[TgtTime] = time_rsp;
    reg_rsp[TgtFailover] = failover_rsp;
  end

  assign reg_req_o = reg_req;

  lpt_csr #(
      .Cfg  (BuildCfg),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_csr (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .reg_req_o    (reg_req),
      .reg_rsp_i    (reg_rsp)
  );

  lpt_time #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_time (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req[TgtTime]),
      .reg_rsp_o (time_rsp),
      .tod_o     (tod_o),
      .rx_stamp_o(rx_stamp_o)
  );

  lpt_tx_idle u_tx_idle (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .block_lock_i(block_lock_i),
      .tx_block_o  (tx_block_o)
  );

  lpt_failover #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_failover (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .fail_i   (session_fail_i),
      .link_up_i(link_up_i),
      .fo_o     (fo_o),
      .event_o  (event_o),
      .reg_req_i(reg_req[TgtFailover]),
      .reg_rsp_o(failover_rsp)
  );

endmodule
