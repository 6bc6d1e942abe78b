module lpt_frame_monitor_formal
  import lpt_pkg::*;
#(
    parameter int unsigned              CountW      = 3,
    parameter logic        [CountW-1:0] PayloadBeat = CountW'(6)
) (
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic                    beat_valid_i,
    input  logic                    beat_sof_i,
    input  logic                    beat_eof_i,
    input  logic  [   FrameIdW-1:0] beat_id_i,
    input  vbus_t                   vbus_i,
    input  logic                    pay_first_i,
    input  logic                    header_i,
    output logic  [NumFrameIds-1:0] pending_o,
    output logic                    start_o,
    output logic  [   FrameIdW-1:0] start_id_o,
    output logic                    sof_o,
    output logic  [   FrameIdW-1:0] sof_id_o,
    output logic  [     CountW-1:0] beat_index_o,
    output logic                    in_frame_o,
    output logic                    late_beat_o,
    output logic                    late_seen_o,
    output logic  [   FrameIdW-1:0] late_id_o,
    output logic  [       CountW:0] since_late_o,
    output logic                    late_end_o,
    output logic                    waiting_o,
    output logic  [     CountW-1:0] waiting_for_o,
    output logic                    waiting_done_o,
    output logic                    pay_seen_o,
    output logic                    header_seen_o
);

  localparam logic [CountW-1:0] CountMax = '1;

  // pending bits rebuilt from the broadcast
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_o <= '0;
    end else begin
      if (vbus_i.start) begin
        pending_o[vbus_i.start_id] <= 1'b1;
      end
      if (vbus_i.done) begin
        pending_o[vbus_i.done_id] <= 1'b0;
      end
    end
  end

  // beat index in the frame, and the frame's ID
  logic [CountW-1:0] beat_count_q;

  assign sof_o = beat_valid_i && beat_sof_i;
  assign beat_index_o = beat_sof_i ? '0 : beat_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_o <= 1'b0;
      start_id_o <= '0;
      sof_id_o <= '0;
      beat_count_q <= '0;
      in_frame_o <= 1'b0;
    end else begin
      start_o <= vbus_i.start;
      start_id_o <= vbus_i.start_id;
      if (sof_o) begin
        sof_id_o <= beat_id_i;
      end
      if (beat_valid_i) begin
        beat_count_q <= (beat_index_o == CountMax) ? CountMax : beat_index_o + 1'b1;
        in_frame_o   <= !beat_eof_i;
      end
    end
  end

  // last beat from frame byte 48 on, which only a frame that claimed its ID reaches
  assign late_beat_o = beat_valid_i && (beat_index_o >= PayloadBeat);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      late_seen_o <= 1'b0;
      late_id_o <= '0;
      since_late_o <= '0;
    end else if (late_beat_o) begin
      late_seen_o <= 1'b1;
      late_id_o <= beat_id_i;
      since_late_o <= (CountW + 1)'(1);
    end else if (since_late_o != '1) begin
      since_late_o <= since_late_o + 1'b1;
    end
  end

  // verdict of the last frame that ended from byte 48 on
  logic [FrameIdW-1:0] waiting_id_q;

  assign late_end_o = late_beat_o && beat_eof_i;
  assign waiting_done_o = waiting_o && vbus_i.done && (vbus_i.done_id == waiting_id_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_o <= 1'b0;
      waiting_id_q <= '0;
      waiting_for_o <= '0;
    end else if (late_end_o) begin
      waiting_o <= 1'b1;
      waiting_id_q <= beat_id_i;
      waiting_for_o <= CountW'(1);
    end else if (waiting_done_o) begin
      waiting_o <= 1'b0;
    end else if (waiting_o && (waiting_for_o != CountMax)) begin
      waiting_for_o <= waiting_for_o + 1'b1;
    end
  end

  // payload start and segment header seen in the frame
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_seen_o <= 1'b0;
      header_seen_o <= 1'b0;
    end else if (sof_o) begin
      pay_seen_o <= 1'b0;
      header_seen_o <= 1'b0;
    end else begin
      if (pay_first_i) begin
        pay_seen_o <= 1'b1;
      end
      if (header_i) begin
        header_seen_o <= 1'b1;
      end
    end
  end

endmodule
