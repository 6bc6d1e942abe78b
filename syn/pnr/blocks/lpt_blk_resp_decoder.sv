module lpt_blk_resp_decoder
  import lpt_pkg::*;
(
    input  logic           clk,
    input  logic           rst_ni,
    input  pbeat_t         pbeat_i,
    input  seg_hdr_t       segment_i,
    input  vflag_t         drop_i,
    input  vbus_t          vbus_i,
    input  vsb_t           vsb_i,
    output resp_t          resp_o,
    output vflag_t         bad_o,
    output event_t         event_o,
    output vflag_t         lost_o,
    output logic     [3:0] lost_cause_o,
    input  reg_req_t       reg_req_i,
    output reg_rsp_t       reg_rsp_o
);

  lpt_resp_decoder #(
      .pbeat_t  (pbeat_t),
      .seg_hdr_t(seg_hdr_t),
      .resp_t   (resp_t),
      .req_t    (reg_req_t),
      .rsp_t    (reg_rsp_t)
  ) u_resp_decoder (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .pbeat_i     (pbeat_i),
      .segment_i   (segment_i),
      .drop_i      (drop_i),
      .vbus_i      (vbus_i),
      .vsb_i       (vsb_i),
      .resp_o      (resp_o),
      .bad_o       (bad_o),
      .event_o     (event_o),
      .lost_o      (lost_o),
      .lost_cause_o(lost_cause_o),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o)
  );

endmodule
