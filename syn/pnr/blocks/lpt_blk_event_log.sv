module lpt_blk_event_log
  import lpt_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_ni,
    input  event_t     [NumEventSources-1:0] event_i,
    input  order_rpt_t [    NumSessions-1:0] report_i,
    output logic                             report_room_o,
    input  host_rpt_t  [    NumSessions-1:0] host_rpt_i,
    input  resp_rec_t  [    NumSessions-1:0] resp_rec_i,
    input  seg_rpt_t   [    NumSessions-1:0] seg_rpt_i,
    input  tod_t                             tod_i,
    output logic                             m_axis_tvalid,
    input  logic                             m_axis_tready,
    output logic       [               63:0] m_axis_tdata,
    output logic       [                7:0] m_axis_tkeep,
    output logic                             m_axis_tlast,
    output logic                             irq_o,
    input  reg_req_t                         reg_req_i,
    output reg_rsp_t                         reg_rsp_o
);

  lpt_event_log #(
      .rpt_t (order_rpt_t),
      .host_t(host_rpt_t),
      .rec_t (resp_rec_t),
      .seg_t (seg_rpt_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_event_log (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .event_i      (event_i),
      .report_i     (report_i),
      .report_room_o(report_room_o),
      .host_rpt_i   (host_rpt_i),
      .resp_rec_i   (resp_rec_i),
      .seg_rpt_i    (seg_rpt_i),
      .tod_i        (tod_i),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .irq_o        (irq_o),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o)
  );

endmodule
