module lpt_blk_decision
  import lpt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_ni,
    input  acc_cs_t     [  MaxIndices-1:0]           index_i,
    input  logic        [  MaxIndices-1:0]           index_upd_i,
    input  trig_frame_t [NumCashPorts-1:0]           lane_trig_i,
    input  book_t       [MaxContracts-1:0]           book_i,
    input  logic        [MaxContracts-1:0]           book_upd_i,
    input  trig_frame_t                              fut_trig_i,
    input  logic        [MaxContracts-1:0][FixW-1:0] basis_i,
    input  logic        [  MaxIndices-1:0]           index_block_i,
    input  logic        [MaxContracts-1:0]           fut_block_i,
    input  logic                                     halt_i,
    input  vsb_t        [    NumPorts-1:0]           vsb_i,
    output obs_t                                     obs_o,
    output order_req_t                               order_req_o,
    input  reg_req_t                                 reg_req_i,
    output reg_rsp_t                                 reg_rsp_o
);

  lpt_decision #(
      .Cfg        (BuildCfg),
      .obs_t      (obs_t),
      .order_req_t(order_req_t),
      .req_t      (reg_req_t),
      .rsp_t      (reg_rsp_t)
  ) u_decision (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .index_i      (index_i),
      .index_upd_i  (index_upd_i),
      .lane_trig_i  (lane_trig_i),
      .book_i       (book_i),
      .book_upd_i   (book_upd_i),
      .fut_trig_i   (fut_trig_i),
      .basis_i      (basis_i),
      .index_block_i(index_block_i),
      .fut_block_i  (fut_block_i),
      .halt_i       (halt_i),
      .vsb_i        (vsb_i),
      .obs_o        (obs_o),
      .order_req_o  (order_req_o),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o)
  );

endmodule
