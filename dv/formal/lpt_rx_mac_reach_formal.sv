module lpt_rx_mac_reach_formal
  import lpt_pkg::*;
#(
    parameter int unsigned ReuseCycles   = 8,
    parameter int unsigned VerdictCycles = 5
) (
    input logic        clk,
    input logic        rst_ni,
    input xgmii_t      xgmii_i,
    input pcs_status_t status_i,
    input tod_t        stamp_i,
    input vflag_t      parser_flag_i,
    input vflag_t      decoder_flag_i,
    input reg_req_t    reg_req_i
);

  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] PayloadBeat = CountW'(6);

  beat_t beat_o;
  vbus_t vbus_o;
  vsb_t vsb_o;
  reg_rsp_t reg_rsp_o;

  lpt_rx_mac u_dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .xgmii_i       (xgmii_i),
      .status_i      (status_i),
      .stamp_i       (stamp_i),
      .parser_flag_i (parser_flag_i),
      .decoder_flag_i(decoder_flag_i),
      .beat_o        (beat_o),
      .vbus_o        (vbus_o),
      .vsb_o         (vsb_o),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o)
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

  // frames on the mac's output
  logic [NumFrameIds-1:0] pending_q;
  logic sof;
  logic [FrameIdW-1:0] sof_id_q;
  logic [CountW-1:0] beat_index;
  logic in_frame_q;
  logic late_beat;
  logic late_seen_q;
  logic [FrameIdW-1:0] late_id_q;
  logic [CountW:0] since_late_q;
  logic late_end;
  logic waiting_q;
  logic [CountW-1:0] waiting_for_q;
  logic waiting_done;

  lpt_frame_monitor_formal #(
      .CountW     (CountW),
      .PayloadBeat(PayloadBeat)
  ) u_monitor (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_o.valid),
      .beat_sof_i    (beat_o.sof),
      .beat_eof_i    (beat_o.eof),
      .beat_id_i     (beat_o.frame_id),
      .vbus_i        (vbus_o),
      .pay_first_i   (1'b0),
      .header_i      (1'b0),
      .pending_o     (pending_q),
      .start_o       (),
      .start_id_o    (),
      .sof_o         (sof),
      .sof_id_o      (sof_id_q),
      .beat_index_o  (beat_index),
      .in_frame_o    (in_frame_q),
      .late_beat_o   (late_beat),
      .late_seen_o   (late_seen_q),
      .late_id_o     (late_id_q),
      .since_late_o  (since_late_q),
      .late_end_o    (late_end),
      .waiting_o     (waiting_q),
      .waiting_for_o (waiting_for_q),
      .waiting_done_o(waiting_done),
      .pay_seen_o    (),
      .header_seen_o ()
  );

  // frame ID of a beat after its start cycle
  logic body_beat_q;
  logic [FrameIdW-1:0] body_id_q;
  logic body_beat;

  assign body_beat = beat_o.valid && !beat_o.sof;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      body_beat_q <= 1'b0;
      body_id_q   <= '0;
    end else begin
      body_beat_q <= body_beat;
      body_id_q   <= beat_o.frame_id;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_scoreboard : assert (vsb_o.pending == pending_q);
      a_sof_starts : assert (!sof || (vbus_o.start && (vbus_o.start_id == beat_o.frame_id)));
      a_start_has_sof : assert (!vbus_o.start || sof);
      a_frame_opens : assert (!beat_o.valid || beat_o.sof || in_frame_q);
      a_frame_closes : assert (!sof || !in_frame_q);
      a_same_frame : assert (!beat_o.valid || beat_o.sof || (beat_o.frame_id == sof_id_q));
      a_whole_beats : assert (!beat_o.valid || beat_o.eof || (beat_o.keep == 8'hFF));
      a_verdict_in_time :
      assert (!waiting_q || waiting_done || (waiting_for_q < CountW'(VerdictCycles)));
      a_no_early_verdict :
      assert (!late_end || !(vbus_o.done && (vbus_o.done_id == beat_o.frame_id)));
      a_body_pending : assert (!body_beat || vsb_o.pending[beat_o.frame_id]);
      a_body_open : assert (!body_beat || !(vbus_o.done && (vbus_o.done_id == beat_o.frame_id)));
      a_body_open_next :
      assert (!body_beat_q || (vsb_o.pending[body_id_q]
                                 && !(vbus_o.done && (vbus_o.done_id == body_id_q))));
      a_no_reuse :
      assert (!late_seen_q || (since_late_q > (CountW + 1)'(ReuseCycles))
                           || !(vbus_o.start && (vbus_o.start_id == late_id_q)));
    end
  end

endmodule
