module lpt_blk_index_est
  import lpt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  slot_t       [NumCashPorts-1:0] slot_i,
    output acc_cs_t     [  MaxIndices-1:0] index_o,
    output logic        [  MaxIndices-1:0] index_upd_o,
    output trig_frame_t [NumCashPorts-1:0] lane_trig_o,
    output logic                           init_done_o,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o
);

  lpt_index_est #(
      .Cfg   (BuildCfg),
      .slot_t(slot_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_index_est (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .slot_i     (slot_i),
      .index_o    (index_o),
      .index_upd_o(index_upd_o),
      .lane_trig_o(lane_trig_o),
      .init_done_o(init_done_o),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o)
  );

endmodule
