module lpt_blk_tcp_session_0
  import lpt_pkg::*;
(
    input  logic              clk,
    input  logic              rst_ni,
    input  seg_hdr_t          segment_i,
    input  vbus_t             vbus_i,
    input  vflag_t            lost_i,
    input  logic       [ 3:0] lost_cause_i,
    output sess_cfg_t         session_o,
    output logic       [31:0] rcv_ptr_o,
    output logic              halt_o,
    output sess_fail_t        fail_o,
    output vflag_t            drop_o,
    output seg_rpt_t          seg_rpt_o,
    output event_t            event_o,
    input  reg_req_t          reg_req_i,
    output reg_rsp_t          reg_rsp_o
);

  // lpt_top ties the link of session 0 high, and only session 1 reads it
  lpt_tcp_session #(
      .Session   (0),
      .sess_cfg_t(sess_cfg_t),
      .seg_hdr_t (seg_hdr_t),
      .seg_rpt_t (seg_rpt_t),
      .fail_t    (sess_fail_t),
      .req_t     (reg_req_t),
      .rsp_t     (reg_rsp_t)
  ) u_tcp_session (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .segment_i   (segment_i),
      .vbus_i      (vbus_i),
      .lost_i      (lost_i),
      .lost_cause_i(lost_cause_i),
      .link_up_i   (1'b1),
      .session_o   (session_o),
      .rcv_ptr_o   (rcv_ptr_o),
      .halt_o      (halt_o),
      .fail_o      (fail_o),
      .drop_o      (drop_o),
      .seg_rpt_o   (seg_rpt_o),
      .event_o     (event_o),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o)
  );

endmodule
