module lpt_risk_resp_props
  import lpt_pkg::*;
(
    input  logic      clk,
    input  logic      rst_ni,
    input  resp_t     resp_head,
    input  logic      resp_head_bad,
    input  logic      resp_head_tag,
    input  logic      head_host,
    input  logic      head_orphan,
    input  logic      head_early,
    input  logic      head_early_mark,
    input  logic      head_own,
    input  logic      applied_o,
    input  logic      fill_o,
    input  logic      close_o,
    input  resp_rec_t resp_rec_o,
    output logic      applied_good_o,
    output logic      record_good_o,
    output logic      tagged_kept_o,
    output logic      orphan_kept_o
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

  // a tagged response changes nothing, a venue response changes an orphan
  // only when it was captured before the down cycle that orphaned the entry,
  // a host command changes only an orphan, and each only its own session's
  // entries
  assign tagged_kept_o = !(resp_head.valid && resp_head_tag) || (!fill_o && !close_o);
  assign orphan_kept_o = !(fill_o || close_o)
                      || (head_own && (head_host ? head_orphan
                      : (!head_orphan || (head_early && head_early_mark))));

  p_applied_good :
  assert property (@(posedge clk) disable iff (!rst_ni) applied_good_o)
  else $error("response applied without a good verdict of its frame");

  p_record_good :
  assert property (@(posedge clk) disable iff (!rst_ni) record_good_o)
  else $error("response recorded as applied without a good verdict of its frame");

  p_tagged_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) tagged_kept_o)
  else $error("response of a down session changed the order table");

  p_orphan_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) orphan_kept_o)
  else $error("response changed an orphan, or a host command a live order");

endmodule
