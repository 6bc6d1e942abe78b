module lpt_blk_feed_decoder_1
  import lpt_pkg::*;
(
    input  logic           clk,
    input  logic           rst_ni,
    input  pbeat_t         pbeat_i,
    input  seg_hdr_t       segment_i,
    input  vbus_t          vbus_i,
    input  vsb_t           vsb_i,
    input  logic           link_up_i,
    output trig_t          trig_o,
    output vflag_t         bad_o,
    output logic     [7:0] inhibit_o,
    output event_t         event_o,
    input  reg_req_t       reg_req_i,
    output reg_rsp_t       reg_rsp_o
);

  // a cash port has no session drop, and its responses, losses and fault
  // pulses are left open in lpt_top
  lpt_feed_decoder #(
      .Port   (1),
      .pbeat_t(pbeat_t),
      .seg_hdr_t(seg_hdr_t),
      .trig_t (trig_t),
      .resp_t (resp_t),
      .req_t  (reg_req_t),
      .rsp_t  (reg_rsp_t)
  ) u_feed_decoder (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .pbeat_i      (pbeat_i),
      .segment_i    (segment_i),
      .drop_i       ('0),
      .vbus_i       (vbus_i),
      .vsb_i        (vsb_i),
      .link_up_i    (link_up_i),
      .trig_o       (trig_o),
      .resp_o       (),
      .bad_o        (bad_o),
      .inhibit_o    (inhibit_o),
      .fault_pulse_o(),
      .event_o      (event_o),
      .lost_o       (),
      .lost_cause_o (),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o)
  );

endmodule
