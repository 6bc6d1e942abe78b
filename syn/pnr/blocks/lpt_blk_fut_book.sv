module lpt_blk_fut_book
  import lpt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  trig_t                          trig_i,
    input  logic        [MaxContracts-1:0] clear_i,
    output book_t       [MaxContracts-1:0] book_o,
    output logic        [MaxContracts-1:0] book_upd_o,
    output trig_frame_t                    fut_trig_o,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o
);

  lpt_fut_book #(
      .Cfg   (BuildCfg),
      .trig_t(trig_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_fut_book (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .trig_i    (trig_i),
      .clear_i   (clear_i),
      .book_o    (book_o),
      .book_upd_o(book_upd_o),
      .fut_trig_o(fut_trig_o),
      .reg_req_i (reg_req_i),
      .reg_rsp_o (reg_rsp_o)
  );

endmodule
