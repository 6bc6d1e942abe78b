module lpt_hdr_parser_reach_formal
  import lpt_pkg::*;
(
    input logic      clk,
    input logic      rst_ni,
    input beat_t     beat_i,
    input sess_cfg_t session_i,
    input reg_req_t  reg_req_i
);

  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] PayloadBeat = CountW'(6);

  pbeat_t   pbeat_o;
  vflag_t   flag_o;
  seg_hdr_t segment_o;
  reg_rsp_t reg_rsp_o;

  // built for port 2 or port 3 by the proof script
  lpt_hdr_parser u_dut (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .beat_i   (beat_i),
      .pbeat_o  (pbeat_o),
      .flag_o   (flag_o),
      .session_i(session_i),
      .segment_o(segment_o),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o)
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

  // frames at the input, as the mac sends them
  logic in_frame_q;
  logic [FrameIdW-1:0] frame_id_q;

  lpt_frame_monitor_formal #(
      .CountW     (CountW),
      .PayloadBeat(PayloadBeat)
  ) u_in_monitor (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_i.valid),
      .beat_sof_i    (beat_i.sof),
      .beat_eof_i    (beat_i.eof),
      .beat_id_i     (beat_i.frame_id),
      .vbus_i        ('0),
      .pay_first_i   (1'b0),
      .header_i      (1'b0),
      .pending_o     (),
      .start_o       (),
      .start_id_o    (),
      .sof_o         (),
      .sof_id_o      (frame_id_q),
      .beat_index_o  (),
      .in_frame_o    (in_frame_q),
      .late_beat_o   (),
      .late_seen_o   (),
      .late_id_o     (),
      .since_late_o  (),
      .late_end_o    (),
      .waiting_o     (),
      .waiting_for_o (),
      .waiting_done_o(),
      .pay_seen_o    (),
      .header_seen_o ()
  );

  always_comb begin
    if (rst_ni) begin
      assume (!beat_i.valid || beat_i.sof || in_frame_q);
      assume (!(beat_i.valid && beat_i.sof) || !in_frame_q);
      assume (!beat_i.valid || beat_i.sof || (beat_i.frame_id == frame_id_q));
      assume (!beat_i.valid || beat_i.eof || (beat_i.keep == 8'hFF));
    end
  end

  // the input beat one cycle later
  logic last_valid_q;
  logic last_sof_q;
  logic last_eof_q;
  logic [FrameIdW-1:0] last_id_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_sof_q <= 1'b0;
      last_eof_q <= 1'b0;
      last_id_q <= '0;
    end else begin
      last_valid_q <= beat_i.valid;
      last_sof_q <= beat_i.sof;
      last_eof_q <= beat_i.eof;
      last_id_q <= beat_i.frame_id;
    end
  end

  // output beats since the frame's sof beat
  logic [CountW-1:0] beat_index;
  logic pay_seen_q;
  logic header_seen_q;
  logic tcp;

  lpt_frame_monitor_formal #(
      .CountW     (CountW),
      .PayloadBeat(PayloadBeat)
  ) u_out_monitor (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .beat_valid_i  (pbeat_o.valid),
      .beat_sof_i    (pbeat_o.sof),
      .beat_eof_i    (pbeat_o.eof),
      .beat_id_i     (pbeat_o.frame_id),
      .vbus_i        ('0),
      .pay_first_i   (pbeat_o.valid && pbeat_o.pay && pbeat_o.pay_first),
      .header_i      (segment_o.valid),
      .pending_o     (),
      .start_o       (),
      .start_id_o    (),
      .sof_o         (),
      .sof_id_o      (),
      .beat_index_o  (beat_index),
      .in_frame_o    (),
      .late_beat_o   (),
      .late_seen_o   (),
      .late_id_o     (),
      .since_late_o  (),
      .late_end_o    (),
      .waiting_o     (),
      .waiting_for_o (),
      .waiting_done_o(),
      .pay_seen_o    (pay_seen_q),
      .header_seen_o (header_seen_q)
  );

  assign tcp = pbeat_o.valid && pbeat_o.pay && (pbeat_o.kind == PayTcp);

  always_comb begin
    if (rst_ni) begin
      a_beat_delay :
      assert ((pbeat_o.valid == last_valid_q)
                             && (!last_valid_q || ((pbeat_o.sof == last_sof_q)
                                                   && (pbeat_o.eof == last_eof_q)
                                                   && (pbeat_o.frame_id == last_id_q))));
      a_payload_late : assert (!tcp || (!pbeat_o.sof && (beat_index >= PayloadBeat)));
      a_one_payload : assert (!(pbeat_o.valid && pbeat_o.pay && pbeat_o.pay_first) || !pay_seen_q);
      a_header_beat :
      assert (!segment_o.valid || (pbeat_o.valid && !pbeat_o.sof
                                                   && (beat_index >= PayloadBeat)
                                                   && (segment_o.frame_id == pbeat_o.frame_id)
                                                   && !header_seen_q));
    end
  end

endmodule
