module lpt_risk_resp_props
  import lpt_pkg::*;
(
    input  logic      clk,
    input  logic      rst_ni,
    input  resp_t     resp_head,
    input  logic      resp_head_bad,
    input  logic      applied_o,
    input  resp_rec_t resp_rec_o,
    output logic      applied_good_o,
    output logic      record_good_o
);

  logic head_good_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_good_q <= 1'b0;
    end else begin
      head_good_q <= resp_head.valid && !resp_head_bad;
    end
  end

  // the order table takes a response in its judging cycle and the record
  // follows one cycle later
  assign applied_good_o = !applied_o || (resp_head.valid && !resp_head_bad);
  assign record_good_o = !resp_rec_o.valid
                      || !((resp_rec_o.outcome == RespApplied) || (resp_rec_o.outcome == RespOverfill))
                      || head_good_q;

  p_applied_good :
  assert property (@(posedge clk) disable iff (!rst_ni) applied_good_o)
  else $error("response applied without a good verdict of its frame");

  p_record_good :
  assert property (@(posedge clk) disable iff (!rst_ni) record_good_o)
  else $error("response recorded as applied without a good verdict of its frame");

endmodule
