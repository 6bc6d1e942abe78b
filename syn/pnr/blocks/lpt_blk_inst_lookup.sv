module lpt_blk_inst_lookup
  import lpt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_ni,
    input  trig_t    [NumCashPorts-1:0] trig_i,
    output slot_t    [NumCashPorts-1:0] slot_o,
    output logic     [NumCashPorts-1:0] init_done_o,
    output event_t   [NumCashPorts-1:0] event_o,
    input  reg_req_t [NumCashPorts-1:0] reg_req_i,
    output reg_rsp_t [NumCashPorts-1:0] reg_rsp_o
);

  for (genvar lane = 0; lane < NumCashPorts; lane++) begin : gen_lookup
    lpt_inst_lookup #(
        .Cfg   (BuildCfg),
        .Lane  (lane),
        .trig_t(trig_t),
        .slot_t(slot_t),
        .req_t (reg_req_t),
        .rsp_t (reg_rsp_t)
    ) u_inst_lookup (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .trig_i     (trig_i[lane]),
        .slot_o     (slot_o[lane]),
        .init_done_o(init_done_o[lane]),
        .event_o    (event_o[lane]),
        .reg_req_i  (reg_req_i[lane]),
        .reg_rsp_o  (reg_rsp_o[lane])
    );
  end

endmodule
