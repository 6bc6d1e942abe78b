module lpt_order_tx_props
  import lpt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       track_i,
    input  order_t                     order_i,
    input  vbus_t        [NumPorts-1:0] vbus_i,
    input  vsb_t         [NumPorts-1:0] vsb_i,
    input  release_t                   release_o,
    input  order_rpt_t                 report_o,
    output logic                       capture_o,
    output logic                       tracking_o,
    output logic         [OrderIdW-1:0] tracked_id_o,
    output logic         [  EntryW-1:0] tracked_entry_o,
    output logic                       tracked_report_o,
    output logic         [NumPorts-1:0] verdict_pending_o,
    output logic         [NumPorts-1:0] verdict_bad_o,
    output logic [NumPorts-1:0][FrameIdW-1:0] verdict_frame_o,
    output logic                       trigger_bad_o,
    output logic                       trigger_pending_o
);

  // one order at a time is followed, picked by track_i when it enters
  logic tracking_q;
  logic [OrderIdW-1:0] id_q;
  logic [EntryW-1:0] entry_q;
  logic [NumPorts-1:0] pending_q;
  logic [NumPorts-1:0] bad_q;
  logic [NumPorts-1:0][FrameIdW-1:0] frame_q;
  logic capture;
  logic tracked_report;
  logic tracked_purge;

  assign capture = order_i.req.valid && track_i && !tracking_q;
  assign tracked_report = tracking_q && report_o.order.req.valid &&
      (report_o.order.order_id == id_q);
  assign tracked_purge = tracking_q && release_o.valid && (release_o.entry == entry_q);

  // verdict of each trigger: scoreboard at entry, then every broadcast
  logic [NumPorts-1:0] pending_next;
  logic [NumPorts-1:0] bad_next;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic [FrameIdW-1:0] frame;
      logic pending;
      logic bad;
      if (capture) begin
        frame = order_i.req.trig[port].frame_id;
        pending = order_i.req.trig[port].valid && vsb_i[port].pending[frame];
        bad = order_i.req.trig[port].valid && !vsb_i[port].pending[frame] &&
            vsb_i[port].bad[frame];
      end else begin
        frame = frame_q[port];
        pending = pending_q[port];
        bad = bad_q[port];
      end
      if (pending && vbus_i[port].done && (vbus_i[port].done_id == frame)) begin
        pending = 1'b0;
        bad = !vbus_i[port].good;
      end else if (pending && vbus_i[port].start && (vbus_i[port].start_id == frame)) begin
        pending = 1'b0;
        bad = 1'b1;
      end
      pending_next[port] = pending;
      bad_next[port] = bad;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      id_q <= '0;
      entry_q <= '0;
      pending_q <= '0;
      bad_q <= '0;
      frame_q <= '0;
    end else begin
      pending_q <= pending_next;
      bad_q <= bad_next;
      if (capture) begin
        tracking_q <= 1'b1;
        id_q <= order_i.order_id;
        entry_q <= order_i.entry;
        for (int port = 0; port < NumPorts; port++) begin
          frame_q[port] <= order_i.req.trig[port].frame_id;
        end
      end else if (tracked_report || tracked_purge) begin
        tracking_q <= 1'b0;
      end
    end
  end

  assign capture_o = capture;
  assign tracking_o = tracking_q;
  assign tracked_id_o = id_q;
  assign tracked_entry_o = entry_q;
  assign verdict_pending_o = pending_q;
  assign verdict_bad_o = bad_q;
  assign verdict_frame_o = frame_q;
  assign tracked_report_o = tracked_report;
  assign trigger_bad_o = |bad_q;
  assign trigger_pending_o = |pending_q;

  p_bad_trigger_poisons :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tracked_report && trigger_bad_o |-> report_o.fcs_inverted)
  else $error("order with a bad trigger frame left with a good fcs");

  p_pending_trigger_poisons :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tracked_report && trigger_pending_o |-> report_o.fcs_inverted)
  else $error("order with an unresolved trigger frame left with a good fcs");

endmodule
