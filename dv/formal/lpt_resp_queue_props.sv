module lpt_resp_queue_props
  import lpt_pkg::*;
#(
    parameter int unsigned Depth = 256
) (
    input  logic  clk,
    input  logic  rst_ni,
    input  logic  track_i,
    input  resp_t resp_i,
    input  logic  tag_i,
    input  vbus_t vbus_i,
    input  vsb_t  vsb_i,
    input  logic  hold_i,
    input  resp_t head_o,
    input  logic  head_bad_o,
    input  logic  head_tag_o,
    input  logic  lost_o,
    output logic  extra_o,
    output logic  tracked_out_o,
    output logic  same_content_o,
    output logic  resolved_o,
    output logic  same_verdict_o,
    output logic  stalled_o,
    output logic  slot_kept_o
);

  // a response is released two cycles after the queue pops it
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned CountW = $clog2(Depth + ReadLatency + 2);

  // responses taken and not yet on head_o
  logic accept;
  logic [CountW-1:0] outstanding_q;

  assign accept = resp_i.valid && !lost_o;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountW'(accept) - CountW'(head_o.valid);
    end
  end

  assign extra_o = head_o.valid && (outstanding_q == '0);

  // one accepted response at a time is followed, picked by track_i
  logic tracking_q;
  resp_t tracked_q;
  logic tracked_tag_q;
  logic [CountW-1:0] ahead_q;
  logic capture;
  logic tracked_out;

  assign capture = accept && track_i && !tracking_q;
  assign tracked_out = tracking_q && head_o.valid && (ahead_q == '0);

  // verdict of the tracked frame: scoreboard at capture, then every broadcast
  logic pending_q;
  logic bad_q;
  logic pending;
  logic bad;

  always_comb begin
    if (capture) begin
      pending = vsb_i.pending[resp_i.frame_id];
      bad = !pending && vsb_i.bad[resp_i.frame_id];
    end else begin
      pending = pending_q;
      bad = bad_q;
    end
    if (pending && vbus_i.done && (vbus_i.done_id == (capture ? resp_i.frame_id :
                                                      tracked_q.frame_id))) begin
      pending = 1'b0;
      bad = !vbus_i.good;
    end else if (pending && vbus_i.start && (vbus_i.start_id == (capture ? resp_i.frame_id :
                                                                 tracked_q.frame_id))) begin
      pending = 1'b0;
      bad = 1'b1;
    end
  end

  // the verdict as the queue saw it when it popped the response
  logic [ReadLatency-1:0] pending_history_q;
  logic [ReadLatency-1:0] bad_history_q;
  logic [1:0] wait_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q <= '0;
      tracked_tag_q <= 1'b0;
      ahead_q <= '0;
      pending_q <= 1'b0;
      bad_q <= 1'b0;
      pending_history_q <= '0;
      bad_history_q <= '0;
      wait_q <= '0;
    end else begin
      pending_q <= pending;
      bad_q <= bad;
      pending_history_q <= {pending_history_q[ReadLatency-2:0], pending_q};
      bad_history_q <= {bad_history_q[ReadLatency-2:0], bad_q};
      if (capture) begin
        tracking_q <= 1'b1;
        tracked_q <= resp_i;
        tracked_tag_q <= tag_i;
        ahead_q <= outstanding_q - CountW'(head_o.valid);
      end else if (tracked_out) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && head_o.valid) begin
        ahead_q <= ahead_q - 1'b1;
      end
      // a host slot holds the queue for its cycle and is not counted
      if (tracking_q && !tracked_out && (ahead_q == '0) && !pending_q) begin
        wait_q <= wait_q + 2'(!hold_i);
      end else begin
        wait_q <= '0;
      end
    end
  end

  // nothing leaves the queue in a host slot
  logic [ReadLatency-1:0] hold_history_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_history_q <= '0;
    end else begin
      hold_history_q <= {hold_history_q[ReadLatency-2:0], hold_i};
    end
  end

  assign slot_kept_o = !(head_o.valid && hold_history_q[ReadLatency-1]);

  // the stamp is not kept by the queue
  assign tracked_out_o = tracked_out;
  assign same_content_o = (head_o.kind == tracked_q.kind) && (head_o.frame_id == tracked_q.frame_id)
                       && (head_o.order_id == tracked_q.order_id) && (head_o.price == tracked_q.price)
                       && (head_o.size == tracked_q.size) && (head_o.leaves == tracked_q.leaves)
                       && (head_tag_o == tracked_tag_q);
  assign resolved_o = !pending_history_q[ReadLatency-1];
  assign same_verdict_o = (head_bad_o == bad_history_q[ReadLatency-1]);
  assign stalled_o = (wait_q > 2'(ReadLatency));

  p_no_extra :
  assert property (@(posedge clk) disable iff (!rst_ni) !extra_o)
  else $error("response released that was never taken");

  p_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) tracked_out_o |-> same_content_o)
  else $error("response lost, repeated or out of order in the response queue");

  p_resolved :
  assert property (@(posedge clk) disable iff (!rst_ni) tracked_out_o |-> resolved_o)
  else $error("response released before its frame's verdict");

  p_same_verdict :
  assert property (@(posedge clk) disable iff (!rst_ni) tracked_out_o |-> same_verdict_o)
  else $error("response released with another verdict than its frame's");

  p_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) slot_kept_o)
  else $error("response left the queue in a host slot");

  p_progress :
  assert property (@(posedge clk) disable iff (!rst_ni) !stalled_o)
  else $error("resolved response at the head not released");

endmodule
