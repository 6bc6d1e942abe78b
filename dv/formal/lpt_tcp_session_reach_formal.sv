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
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [CountW-1:0] PayloadBeat = CountW'(6);

  sess_cfg_t session_o;
  logic [31:0] rcv_ptr_o;
  logic halt_o;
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
      .session_o   (session_o),
      .rcv_ptr_o   (rcv_ptr_o),
      .halt_o      (halt_o),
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

  // pending bits as the mac keeps them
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

  // frames on the parser's output, one cycle behind the mac's beats and starts
  logic sof;
  logic start_q;
  logic [FrameIdW-1:0] start_id_q;
  logic [FrameIdW-1:0] sof_id_q;
  logic [CountW-1:0] beat_count_q;
  logic [CountW-1:0] beat_index;
  logic in_frame_q;

  assign sof = beat_valid_i && beat_sof_i;
  assign beat_index = beat_sof_i ? '0 : beat_count_q;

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
        sof_id_q <= beat_id_i;
      end
      if (beat_valid_i) begin
        beat_count_q <= (beat_index == CountMax) ? CountMax : beat_index + 1'b1;
        in_frame_q   <= !beat_eof_i;
      end
    end
  end

  // last beat from frame byte 48 on, which only a frame that claimed its ID reaches
  logic late_beat;
  logic late_seen_q;
  logic [FrameIdW-1:0] late_id_q;
  logic [CountW:0] since_late_q;

  assign late_beat = beat_valid_i && (beat_index >= PayloadBeat);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      late_seen_q <= 1'b0;
      late_id_q <= '0;
      since_late_q <= '0;
    end else if (late_beat) begin
      late_seen_q <= 1'b1;
      late_id_q <= beat_id_i;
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

  assign late_end = late_beat && beat_eof_i;
  assign waiting_done = waiting_q && vbus_i.done && (vbus_i.done_id == waiting_id_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_id_q <= '0;
      waiting_for_q <= '0;
    end else if (late_end) begin
      waiting_q <= 1'b1;
      waiting_id_q <= beat_id_i;
      waiting_for_q <= CountW'(1);
    end else if (waiting_done) begin
      waiting_q <= 1'b0;
    end else if (waiting_q && (waiting_for_q != CountMax)) begin
      waiting_for_q <= waiting_for_q + 1'b1;
    end
  end

  // segment header seen in the frame
  logic header_seen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      header_seen_q <= 1'b0;
    end else if (sof) begin
      header_seen_q <= 1'b0;
    end else if (segment_i.valid) begin
      header_seen_q <= 1'b1;
    end
  end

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
