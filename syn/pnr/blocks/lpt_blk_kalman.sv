module lpt_blk_kalman
  import lpt_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_ni,
    input  obs_t                                  obs_i,
    input  vbus_t    [    NumPorts-1:0]           vbus_i,
    input  vsb_t     [    NumPorts-1:0]           vsb_i,
    output logic     [MaxContracts-1:0][FixW-1:0] basis_o,
    input  reg_req_t                              reg_req_i,
    output reg_rsp_t                              reg_rsp_o
);

  lpt_kalman #(
      .Cfg  (BuildCfg),
      .obs_t(obs_t),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_kalman (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .obs_i    (obs_i),
      .vbus_i   (vbus_i),
      .vsb_i    (vsb_i),
      .basis_o  (basis_o),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o)
  );

endmodule
