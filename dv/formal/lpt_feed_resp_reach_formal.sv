module lpt_feed_resp_reach_formal
  import lpt_pkg::*;
#(
    parameter int unsigned ReuseCycles   = 6,
    parameter int unsigned VerdictCycles = 6
) (
    input logic                              clk,
    input logic                              rst_ni,
    input pbeat_t                            pbeat_i,
    input logic      [            7:0]       lane_hit_i,
    input logic      [            7:0][ 3:0] lane_tmpl_i,
    input logic      [            7:0][15:0] lane_extent_i,
    input msg_kind_e                         tmpl_kind_i,
    input logic      [            5:0]       tmpl_enable_i,
    input logic      [            5:0][15:0] tmpl_start_i,
    input vbus_t                             vbus_i,
    input logic      [NumFrameIds-1:0]       bad_i,
    input logic                              reset_i
);

  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] PayloadBeat = CountW'(6);

  vsb_t vsb_i;
  logic [3:0] tmpl_index_o;
  logic [3:0] state_o;
  resp_t resp_o;
  logic malformed_o;
  logic [ChanW-1:0] malformed_channel_o;
  logic [FrameIdW-1:0] malformed_frame_o;
  logic [3:0] malformed_cause_o;
  vflag_t lost_o;
  logic [3:0] lost_cause_o;

  lpt_feed_resp u_dut (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .pbeat_i            (pbeat_i),
      .segment_i          ('0),
      .drop_i             ('0),
      .lane_hit_i         (lane_hit_i),
      .lane_tmpl_i        (lane_tmpl_i),
      .lane_extent_i      (lane_extent_i),
      .tmpl_index_o       (tmpl_index_o),
      .tmpl_kind_i        (tmpl_kind_i),
      .tmpl_enable_i      (tmpl_enable_i),
      .tmpl_start_i       (tmpl_start_i),
      .vbus_i             (vbus_i),
      .vsb_i              (vsb_i),
      .reset_i            (reset_i),
      .state_o            (state_o),
      .resp_o             (resp_o),
      .malformed_o        (malformed_o),
      .malformed_channel_o(malformed_channel_o),
      .malformed_frame_o  (malformed_frame_o),
      .malformed_cause_o  (malformed_cause_o),
      .lost_o             (lost_o),
      .lost_cause_o       (lost_cause_o)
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

  // frames at the input, one parser cycle behind the mac's beats and starts,
  // with pending bits as the mac keeps them and bad bits free
  logic [NumFrameIds-1:0] pending_q;
  logic sof;
  logic start_q;
  logic [FrameIdW-1:0] start_id_q;
  logic [FrameIdW-1:0] sof_id_q;
  logic [CountW-1:0] beat_index;
  logic in_frame_q;
  logic late_beat;
  logic late_seen_q;
  logic [FrameIdW-1:0] late_id_q;
  logic [CountW:0] since_late_q;
  logic waiting_q;
  logic [CountW-1:0] waiting_for_q;
  logic waiting_done;
  logic pay_seen_q;
  logic tcp;

  lpt_frame_monitor_formal #(
      .CountW     (CountW),
      .PayloadBeat(PayloadBeat)
  ) u_monitor (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .beat_valid_i  (pbeat_i.valid),
      .beat_sof_i    (pbeat_i.sof),
      .beat_eof_i    (pbeat_i.eof),
      .beat_id_i     (pbeat_i.frame_id),
      .vbus_i        (vbus_i),
      .pay_first_i   (pbeat_i.valid && pbeat_i.pay && pbeat_i.pay_first),
      .header_i      (1'b0),
      .pending_o     (pending_q),
      .start_o       (start_q),
      .start_id_o    (start_id_q),
      .sof_o         (sof),
      .sof_id_o      (sof_id_q),
      .beat_index_o  (beat_index),
      .in_frame_o    (in_frame_q),
      .late_beat_o   (late_beat),
      .late_seen_o   (late_seen_q),
      .late_id_o     (late_id_q),
      .since_late_o  (since_late_q),
      .late_end_o    (),
      .waiting_o     (waiting_q),
      .waiting_for_o (waiting_for_q),
      .waiting_done_o(waiting_done),
      .pay_seen_o    (pay_seen_q),
      .header_seen_o ()
  );

  assign vsb_i.pending = pending_q;
  assign vsb_i.bad = bad_i;
  assign tcp = pbeat_i.valid && pbeat_i.pay && (pbeat_i.kind == PayTcp);

  // the mac's guarantees, one cycle later
  always_comb begin
    if (rst_ni) begin
      assume (sof == start_q);
      assume (!sof || (pbeat_i.frame_id == start_id_q));
      assume (!pbeat_i.valid || pbeat_i.sof || in_frame_q);
      assume (!sof || !in_frame_q);
      assume (!pbeat_i.valid || pbeat_i.sof || (pbeat_i.frame_id == sof_id_q));
      assume (!late_beat || !(vbus_i.start && (vbus_i.start_id == pbeat_i.frame_id)));
      assume (!late_seen_q || (since_late_q > (CountW + 1)'(ReuseCycles))
              || !(vbus_i.start && (vbus_i.start_id == late_id_q)));
      assume (!waiting_q || waiting_done || (waiting_for_q < CountW'(VerdictCycles)));
    end
  end

  // the parser's guarantees: one payload per frame, past the headers
  always_comb begin
    if (rst_ni) begin
      assume (!tcp || (!pbeat_i.sof && (beat_index >= PayloadBeat)));
      assume (!(pbeat_i.valid && pbeat_i.pay && pbeat_i.pay_first) || !pay_seen_q);
    end
  end

  // The engine puts a payload start at least three cycles after any verdict or start on the
  // broadcast (the frame's closing word, then the next frame's headers), which this environment
  // would not give by itself. Without it the stop behind a bad verdict is reached one cycle after
  // the verdict.
  logic broadcast_q;

  always_ff @(posedge clk) begin
    broadcast_q <= vbus_i.done || vbus_i.start;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(tcp && pbeat_i.pay_first) || !broadcast_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_never_stopped : assert (!state_o[3]);
    end
  end

  // reach: a second held capture
  logic held_prev_q;
  logic [1:0] held_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_prev_q  <= 1'b0;
      held_count_q <= '0;
    end else begin
      held_prev_q <= state_o[1];
      if (state_o[1] && !held_prev_q && (held_count_q != '1)) begin
        held_count_q <= held_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_held_again : cover (held_count_q == 2'd2);
    end
  end

endmodule
