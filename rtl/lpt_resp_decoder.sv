module lpt_resp_decoder
  import lpt_pkg::*;
#(
    parameter type pbeat_t = lpt_pkg::pbeat_t,
    parameter type seg_hdr_t = lpt_pkg::seg_hdr_t,
    parameter type resp_t = lpt_pkg::resp_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic           clk,
    input  logic           rst_ni,
    input  pbeat_t         pbeat_i,
    input  seg_hdr_t       segment_i,
    input  vflag_t         drop_i,
    input  vbus_t          vbus_i,
    input  vsb_t           vsb_i,
    output resp_t          resp_o,
    output vflag_t         bad_o,
    output event_t         event_o,
    output vflag_t         lost_o,
    output logic     [3:0] lost_cause_o,
    input  req_t           reg_req_i,
    output rsp_t           reg_rsp_o
);

  localparam int unsigned NumFields = 6;
  localparam int unsigned NumKeys = 4;
  localparam int unsigned NumLanes = 8;
  localparam int unsigned IdxW = $clog2(NumTemplates);
  localparam int unsigned OffW = 16;

  // template table
  logic [NumLanes-1:0][7:0] lane_byte;
  logic [NumLanes-1:0] lane_hit;
  logic [NumLanes-1:0][IdxW-1:0] lane_tmpl;
  logic [NumLanes-1:0][OffW-1:0] lane_extent;
  msg_kind_e record_kind;
  logic [NumKeys-1:0] record_enable;
  logic [NumKeys-1:0][OffW-1:0] record_end;
  logic [OffW-1:0] record_extent;
  logic [IdxW-1:0] resp_index;
  msg_kind_e resp_kind;
  logic [NumFields-1:0] resp_enable;
  logic [NumFields-1:0][OffW-1:0] resp_start;

  // registers
  logic ack;
  logic local_hit;
  logic [31:0] local_rdata;
  logic local_apply;
  logic [IdxW-1:0] local_index;
  logic local_value;

  // response stream
  logic resp_reset;
  logic [3:0] resp_state;
  logic malformed;
  logic [ChanW-1:0] malformed_channel;
  logic [FrameIdW-1:0] malformed_frame;
  logic [3:0] malformed_cause;
  logic tcp_beat;
  logic idle;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    assign lane_byte[lane] = pbeat_i.data[8*lane+:8];
  end

  // table commands wait for a cycle without a response beat
  assign tcp_beat = pbeat_i.valid && pbeat_i.pay && pbeat_i.kind == PayTcp;
  assign idle = !tcp_beat;

  lpt_tmpl_regs #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_templates (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .idle_i       (idle),
      .ack_o        (ack),
      .local_hit_i  (local_hit),
      .local_rdata_i(local_rdata),
      .local_defer_i(1'b0),
      .local_value_i(1'b0),
      .local_apply_o(local_apply),
      .local_index_o(local_index),
      .local_value_o(local_value),
      .lane_byte_i  (lane_byte),
      .lane_hit_o   (lane_hit),
      .lane_tmpl_o  (lane_tmpl),
      .lane_extent_o(lane_extent),
      .read_index_i ('0),
      .read_kind_o  (record_kind),
      .read_enable_o(record_enable),
      .read_end_o   (record_end),
      .read_extent_o(record_extent),
      .resp_index_i (resp_index),
      .resp_kind_o  (resp_kind),
      .resp_enable_o(resp_enable),
      .resp_start_o (resp_start)
  );

  // port 3 has no records and no command of its own, so these stay idle
  logic unused_record;
  assign unused_record = (|record_kind) ^ (|record_enable) ^ (|record_end) ^ (|record_extent)
                       ^ local_apply ^ (|local_index) ^ local_value;

  lpt_resp_decoder_regs #(
      .req_t(req_t)
  ) u_regs (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .ack_i            (ack),
      .hit_o            (local_hit),
      .rdata_o          (local_rdata),
      .resp_reset_o     (resp_reset),
      .resp_state_i     (resp_state),
      .count_malformed_i(malformed),
      .count_response_i (resp_o.valid)
  );

  lpt_feed_resp #(
      .pbeat_t  (pbeat_t),
      .seg_hdr_t(seg_hdr_t),
      .resp_t   (resp_t)
  ) u_resp (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .pbeat_i            (pbeat_i),
      .segment_i          (segment_i),
      .drop_i             (drop_i),
      .lane_hit_i         (lane_hit),
      .lane_tmpl_i        (lane_tmpl),
      .lane_extent_i      (lane_extent),
      .tmpl_index_o       (resp_index),
      .tmpl_kind_i        (resp_kind),
      .tmpl_enable_i      (resp_enable),
      .tmpl_start_i       (resp_start),
      .vbus_i             (vbus_i),
      .vsb_i              (vsb_i),
      .reset_i            (resp_reset),
      .state_o            (resp_state),
      .resp_o             (resp_o),
      .malformed_o        (malformed),
      .malformed_channel_o(malformed_channel),
      .malformed_frame_o  (malformed_frame),
      .malformed_cause_o  (malformed_cause),
      .lost_o             (lost_o),
      .lost_cause_o       (lost_cause_o)
  );

  // malformed stream, to the verdict flags and the event log one cycle later
  vflag_t bad_q;
  event_t event_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q   <= '0;
      event_q <= '0;
    end else begin
      bad_q.valid <= malformed;
      bad_q.frame_id <= malformed ? malformed_frame : '0;
      event_q <= '0;
      if (malformed) begin
        event_q.valid  <= 1'b1;
        event_q.code   <= EvMalformed;
        event_q.source <= 8'(EvSrcRespDecoder);
        event_q.data   <= {20'd0, malformed_cause, 16'd0, malformed_frame, malformed_channel};
      end
    end
  end

  assign bad_o   = bad_q;
  assign event_o = event_q;

  // assertions
  a_response_kind :
  assert property (@(posedge clk) disable iff (!rst_ni)
    resp_o.valid |-> resp_o.kind inside {KindAccepted, KindFill, KindDone, KindCancel, KindReject})
  else $error("response of a kind without responses");

  a_bad_with_event :
  assert property (@(posedge clk) disable iff (!rst_ni) bad_o.valid |-> event_o.valid)
  else $error("malformed segment flagged without its event");

  a_malformed_cause :
  assert property (@(posedge clk) disable iff (!rst_ni)
    malformed |-> malformed_cause inside {4'd5, 4'd6})
  else $error("response stream finding with a packet cause");

  a_malformed_is_lost :
  assert property (@(posedge clk) disable iff (!rst_ni)
    malformed |-> lost_o.valid && lost_o.frame_id == malformed_frame)
  else $error("malformed response stream not reported as lost");

  a_response_after_beat :
  assert property (@(posedge clk) disable iff (!rst_ni) !tcp_beat |-> ##3 !resp_o.valid)
  else $error("response three cycles after a beat without session payload");

endmodule
