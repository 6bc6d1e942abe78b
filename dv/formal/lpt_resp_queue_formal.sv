module lpt_resp_queue_formal
  import lpt_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter bit NarrowPayload = 1'b0
) (
    input logic  clk,
    input logic  rst_ni,
    input logic  track_i,
    input resp_t resp_i,
    input logic  tag_i,
    input logic  hold_i,
    input vbus_t vbus_i
);

  vsb_t vsb_i;
  resp_t head_o;
  logic head_bad_o;
  logic head_tag_o;
  logic lost_o;
  logic [$clog2(Depth+1)-1:0] level_o;

  // built with the same Depth and with NumFrameGroups set by the proof script
  lpt_resp_queue u_dut (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .resp_i    (resp_i),
      .tag_i     (tag_i),
      .vbus_i    (vbus_i),
      .vsb_i     (vsb_i),
      .hold_i    (hold_i),
      .head_o    (head_o),
      .head_bad_o(head_bad_o),
      .head_tag_o(head_tag_o),
      .lost_o    (lost_o),
      .level_o   (level_o)
  );

  logic extra;
  logic tracked_out;
  logic same_content;
  logic resolved;
  logic same_verdict;
  logic stalled;
  logic slot_kept;

  lpt_resp_queue_props u_props (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .track_i       (track_i),
      .resp_i        (resp_i),
      .tag_i         (tag_i),
      .vbus_i        (vbus_i),
      .vsb_i         (vsb_i),
      .hold_i        (hold_i),
      .head_o        (head_o),
      .head_bad_o    (head_bad_o),
      .head_tag_o    (head_tag_o),
      .lost_o        (lost_o),
      .extra_o       (extra),
      .tracked_out_o (tracked_out),
      .same_content_o(same_content),
      .resolved_o    (resolved),
      .same_verdict_o(same_verdict),
      .stalled_o     (stalled),
      .slot_kept_o   (slot_kept)
  );

  // start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // The queue stores order ID, price, size and leaves without looking at them,
  // so one bit of each tells responses apart as well as all of them. The
  // unbounded task holds the other bits at zero, without which it does not
  // converge.
  always_comb begin
    if (NarrowPayload) begin
      assume (resp_i.order_id[OrderIdW-1:1] == '0);
      assume (resp_i.price[PriceW-1:1] == '0);
      assume (resp_i.size[SizeW-1:1] == '0);
      assume (resp_i.leaves[SizeW-1:1] == '0);
    end
  end

  // verdict scoreboard, as the receive MAC keeps it
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vsb_i <= '0;
    end else begin
      if (vbus_i.start) begin
        vsb_i.pending[vbus_i.start_id] <= 1'b1;
        vsb_i.bad[vbus_i.start_id] <= 1'b0;
      end
      if (vbus_i.done) begin
        vsb_i.pending[vbus_i.done_id] <= 1'b0;
        vsb_i.bad[vbus_i.done_id] <= !vbus_i.good;
      end
    end
  end

  // a verdict ends a frame that started
  always_comb begin
    assume (vbus_i.start || (vbus_i.start_id == '0));
    assume (vbus_i.done || ((vbus_i.done_id == '0) && !vbus_i.good));
    assume (!vbus_i.done || vsb_i.pending[vbus_i.done_id]);
  end

  // A response comes from the payload of a frame that started earlier, and the
  // MAC reuses a frame ID only 16 frames later, so no start of the named frame
  // falls in the capture cycle.
  always_comb begin
    if (resp_i.valid) begin
      assume (!(vbus_i.start && (vbus_i.start_id == resp_i.frame_id)));
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_no_extra : assert (!extra);
      a_in_order : assert (!tracked_out || same_content);
      a_resolved : assert (!tracked_out || resolved);
      a_same_verdict : assert (!tracked_out || same_verdict);
      a_progress : assert (!stalled);
      a_slot_kept : assert (slot_kept);
    end
  end

  // reach: a response leaves after the queue was full
  logic full_seen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      full_seen_q <= 1'b0;
    end else if (level_o == Depth) begin
      full_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_out_after_full : cover (tracked_out && full_seen_q);
    end
  end

endmodule
