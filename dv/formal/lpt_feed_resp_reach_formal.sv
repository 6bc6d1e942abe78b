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
  localparam logic [CountW-1:0] CountMax = '1;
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

  // pending bits as the mac keeps them, bad bits free
  logic [NumFrameIds-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      if (vbus_i.start) begin
        pending_q[vbus_i.start_id] <= 1'b1;
      end
      if (vbus_i.done) begin
        pending_q[vbus_i.done_id] <= 1'b0;
      end
    end
  end

  assign vsb_i.pending = pending_q;
  assign vsb_i.bad = bad_i;

  // frames at the input, one parser cycle behind the mac's beats and starts
  logic sof;
  logic start_q;
  logic [FrameIdW-1:0] start_id_q;
  logic [FrameIdW-1:0] sof_id_q;
  logic [CountW-1:0] beat_count_q;
  logic [CountW-1:0] beat_index;
  logic in_frame_q;

  assign sof = pbeat_i.valid && pbeat_i.sof;
  assign beat_index = pbeat_i.sof ? '0 : beat_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      start_id_q <= '0;
      sof_id_q <= '0;
      beat_count_q <= '0;
      in_frame_q <= 1'b0;
    end else begin
      start_q <= vbus_i.start;
      start_id_q <= vbus_i.start_id;
      if (sof) begin
        sof_id_q <= pbeat_i.frame_id;
      end
      if (pbeat_i.valid) begin
        beat_count_q <= (beat_index == CountMax) ? CountMax : beat_index + 1'b1;
        in_frame_q   <= !pbeat_i.eof;
      end
    end
  end

  // last beat from frame byte 48 on, which only a frame that claimed its ID reaches
  logic late_beat;
  logic late_seen_q;
  logic [FrameIdW-1:0] late_id_q;
  logic [CountW:0] since_late_q;

  assign late_beat = pbeat_i.valid && (beat_index >= PayloadBeat);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      late_seen_q <= 1'b0;
      late_id_q <= '0;
      since_late_q <= '0;
    end else if (late_beat) begin
      late_seen_q <= 1'b1;
      late_id_q <= pbeat_i.frame_id;
      since_late_q <= (CountW + 1)'(1);
    end else if (since_late_q != '1) begin
      since_late_q <= since_late_q + 1'b1;
    end
  end

  // verdict of the last frame that ended from byte 48 on
  logic late_end;
  logic waiting_q;
  logic [FrameIdW-1:0] waiting_id_q;
  logic [CountW-1:0] waiting_for_q;
  logic waiting_done;

  assign late_end = late_beat && pbeat_i.eof;
  assign waiting_done = waiting_q && vbus_i.done && (vbus_i.done_id == waiting_id_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_id_q <= '0;
      waiting_for_q <= '0;
    end else if (late_end) begin
      waiting_q <= 1'b1;
      waiting_id_q <= pbeat_i.frame_id;
      waiting_for_q <= CountW'(1);
    end else if (waiting_done) begin
      waiting_q <= 1'b0;
    end else if (waiting_q && (waiting_for_q != CountMax)) begin
      waiting_for_q <= waiting_for_q + 1'b1;
    end
  end

  // payload start seen in the frame
  logic tcp;
  logic pay_seen_q;

  assign tcp = pbeat_i.valid && pbeat_i.pay && (pbeat_i.kind == PayTcp);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_seen_q <= 1'b0;
    end else if (sof) begin
      pay_seen_q <= 1'b0;
    end else if (pbeat_i.valid && pbeat_i.pay && pbeat_i.pay_first) begin
      pay_seen_q <= 1'b1;
    end
  end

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
