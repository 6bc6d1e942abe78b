module lpt_blk_risk_gate
  import lpt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    input  order_req_t                   order_req_i,
    input  resp_t                        resp_i,
    input  vbus_t                        vbus_i,
    input  vsb_t                         vsb_i,
    input  resp_t                        resp1_i,
    input  vbus_t                        vbus1_i,
    input  vsb_t                         vsb1_i,
    input  release_t   [NumSessions-1:0] release_i,
    input  order_rpt_t [NumSessions-1:0] sent_i,
    input  logic                         session_halt_i,
    input  fo_state_t                    fo_i,
    input  logic       [NumSessions-1:0] order_room_i,
    input  logic                         report_room_i,
    output order_t                       order_o,
    output resp_rec_t  [NumSessions-1:0] resp_rec_o,
    output logic                         halt_o,
    output logic                         kill_o,
    output event_t                       event_o,
    output event_t                       alert_o,
    input  reg_req_t                     reg_req_i,
    output reg_rsp_t                     reg_rsp_o
);

  lpt_risk_gate #(
      .Cfg        (BuildCfg),
      .order_req_t(order_req_t),
      .order_t    (order_t),
      .resp_t     (resp_t),
      .rpt_t      (order_rpt_t),
      .rec_t      (resp_rec_t),
      .req_t      (reg_req_t),
      .rsp_t      (reg_rsp_t)
  ) u_risk_gate (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .order_req_i   (order_req_i),
      .resp_i        (resp_i),
      .vbus_i        (vbus_i),
      .vsb_i         (vsb_i),
      .resp1_i       (resp1_i),
      .vbus1_i       (vbus1_i),
      .vsb1_i        (vsb1_i),
      .release_i     (release_i),
      .sent_i        (sent_i),
      .session_halt_i(session_halt_i),
      .fo_i          (fo_i),
      .order_room_i  (order_room_i),
      .report_room_i (report_room_i),
      .order_o       (order_o),
      .resp_rec_o    (resp_rec_o),
      .halt_o        (halt_o),
      .kill_o        (kill_o),
      .event_o       (event_o),
      .alert_o       (alert_o),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o)
  );

endmodule
