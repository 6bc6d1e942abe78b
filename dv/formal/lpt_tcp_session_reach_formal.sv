module lpt_tcp_session_reach_formal
  import lpt_pkg::*;
#(
    parameter int unsigned ReuseCycles   = 6,
    parameter int unsigned VerdictCycles = 6
) (
    input logic                    clk,
    input logic                    rst_ni,
    input seg_hdr_t                segment_i,
    input vbus_t                   vbus_i,
    input vflag_t                  lost_i,
    input logic     [         3:0] lost_cause_i,
    input reg_req_t                reg_req_i,
    // beats on the parser's output beside the segment header
    input logic                    beat_valid_i,
    input logic                    beat_sof_i,
    input logic                    beat_eof_i,
    input logic     [FrameIdW-1:0] beat_id_i
);

  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] PayloadBeat = CountW'(6);

  sess_cfg_t session_o;
  logic [31:0] rcv_ptr_o;
  logic halt_o;
  sess_fail_t fail_o;
  seg_rpt_t seg_rpt_o;
  event_t event_o;
  reg_rsp_t reg_rsp_o;

  lpt_tcp_session u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .segment_i   (segment_i),
      .vbus_i      (vbus_i),
      .lost_i      (lost_i),
      .lost_cause_i(lost_cause_i),
      .link_up_i   (1'b1),
      .session_o   (session_o),
      .rcv_ptr_o   (rcv_ptr_o),
      .halt_o      (halt_o),
      .fail_o      (fail_o),
      .drop_o      (),
      .seg_rpt_o   (seg_rpt_o),
      .event_o     (event_o),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o)
  );

  // the session's own followed-segment flag, connected by the proof script
  logic pending;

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

  // frames on the parser's output, one cycle behind the mac's beats and starts,
  // with pending bits as the mac keeps them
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
  logic header_seen_q;

  lpt_frame_monitor_formal #(
      .CountW     (CountW),
      .PayloadBeat(PayloadBeat)
  ) u_monitor (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid_i),
      .beat_sof_i    (beat_sof_i),
      .beat_eof_i    (beat_eof_i),
      .beat_id_i     (beat_id_i),
      .vbus_i        (vbus_i),
      .pay_first_i   (1'b0),
      .header_i      (segment_i.valid),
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
      .pay_seen_o    (),
      .header_seen_o (header_seen_q)
  );

  // the mac's guarantees, one cycle later
  always_comb begin
    if (rst_ni) begin
      assume (sof == start_q);
      assume (!sof || (beat_id_i == start_id_q));
      assume (!beat_valid_i || beat_sof_i || in_frame_q);
      assume (!sof || !in_frame_q);
      assume (!beat_valid_i || beat_sof_i || (beat_id_i == sof_id_q));
      assume (!late_beat || !(vbus_i.start && (vbus_i.start_id == beat_id_i)));
      assume (!late_seen_q || (since_late_q > (CountW + 1)'(ReuseCycles))
              || !(vbus_i.start && (vbus_i.start_id == late_id_q)));
      assume (!waiting_q || waiting_done || (waiting_for_q < CountW'(VerdictCycles)));
      assume (!(beat_valid_i && !beat_sof_i) || (pending_q[beat_id_i]
              && !(vbus_i.done && (vbus_i.done_id == beat_id_i))));
    end
  end

  // the parser's guarantees: one header per frame, with the decision beat
  always_comb begin
    if (rst_ni) begin
      assume (!segment_i.valid || (beat_valid_i && !beat_sof_i && (beat_index >= PayloadBeat)
                                   && (segment_i.frame_id == beat_id_i) && !header_seen_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_one_segment : assert (!segment_i.valid || !pending);
    end
  end

  // reach: a second segment followed after a verdict
  logic [1:0] header_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      header_count_q <= '0;
    end else if (segment_i.valid && (header_count_q != '1)) begin
      header_count_q <= header_count_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_second_segment : cover ((header_count_q == 2'd1) && segment_i.valid && !session_o.halted);
    end
  end

endmodule
