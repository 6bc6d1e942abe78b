module lpt_blk_hdr_parser_3
  import lpt_pkg::*;
(
    input  logic      clk,
    input  logic      rst_ni,
    input  beat_t     beat_i,
    output pbeat_t    pbeat_o,
    output vflag_t    flag_o,
    input  sess_cfg_t session_i,
    output seg_hdr_t  segment_o,
    input  reg_req_t  reg_req_i,
    output reg_rsp_t  reg_rsp_o
);

  lpt_hdr_parser #(
      .Port   (OrderPort1),
      .beat_t (beat_t),
      .pbeat_t(pbeat_t),
      .req_t  (reg_req_t),
      .rsp_t  (reg_rsp_t)
  ) u_hdr_parser (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .beat_i   (beat_i),
      .pbeat_o  (pbeat_o),
      .flag_o   (flag_o),
      .session_i(session_i),
      .segment_o(segment_o),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o)
  );

endmodule
