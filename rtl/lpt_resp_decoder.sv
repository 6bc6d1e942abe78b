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
  logic [2:0] stage_kind;
  logic [NumFields-1:0] stage_enable;
  logic [NumFields-1:0][OffW-1:0] stage_start;
  logic [2:0] stage_code;
  logic [OffW-1:0] stage_extent;
  logic [NumKeys-1:0][OffW-1:0] stage_last;
  logic tmpl_load;
  logic load_ok;
  logic [2:0] load_kind;
  logic [NumFields-1:0] load_enable;
  logic [NumFields-1:0][OffW-1:0] load_start;
  logic [NumKeys-1:0][OffW-1:0] load_last;
  logic [OffW-1:0] load_extent;
  logic tmpl_invalidate;
  logic [IdxW-1:0] cmd_index;
  logic type_write;
  logic [IdxW-1:0] type_index;
  logic [7:0] type_value;
  logic type_valid;
  logic [NumTemplates-1:0] tmpl_valid;
  logic [NumTemplates-1:0][7:0] type_values;
  logic [NumTemplates-1:0] type_valids;
  logic [IdxW-1:0] readback_index;
  logic [2:0] readback_kind;
  logic [NumFields-1:0] readback_enable;
  logic [NumFields-1:0][OffW-1:0] readback_start;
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

  lpt_tmpl_table u_tmpl_table (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .stage_kind_i     (stage_kind),
      .stage_enable_i   (stage_enable),
      .stage_start_i    (stage_start),
      .stage_code_o     (stage_code),
      .stage_extent_o   (stage_extent),
      .stage_last_o     (stage_last),
      .load_i           (tmpl_load),
      .load_ok_i        (load_ok),
      .load_kind_i      (load_kind),
      .load_enable_i    (load_enable),
      .load_start_i     (load_start),
      .load_last_i      (load_last),
      .load_extent_i    (load_extent),
      .invalidate_i     (tmpl_invalidate),
      .cmd_index_i      (cmd_index),
      .type_write_i     (type_write),
      .type_index_i     (type_index),
      .type_value_i     (type_value),
      .type_valid_i     (type_valid),
      .tmpl_valid_o     (tmpl_valid),
      .type_value_o     (type_values),
      .type_valid_o     (type_valids),
      .readback_index_i (readback_index),
      .readback_kind_o  (readback_kind),
      .readback_enable_o(readback_enable),
      .readback_start_o (readback_start),
      .lane_byte_i      (lane_byte),
      .lane_hit_o       (lane_hit),
      .lane_tmpl_o      (lane_tmpl),
      .lane_extent_o    (lane_extent),
      .read_index_i     ('0),
      .read_kind_o      (record_kind),
      .read_enable_o    (record_enable),
      .read_end_o       (record_end),
      .read_extent_o    (record_extent),
      .resp_index_i     (resp_index),
      .resp_kind_o      (resp_kind),
      .resp_enable_o    (resp_enable),
      .resp_start_o     (resp_start)
  );

  // port 3 has no records, so the extraction read of the table stays idle
  logic unused_record;
  assign unused_record = (|record_kind) ^ (|record_enable) ^ (|record_end) ^ (|record_extent);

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

  // table commands wait for a cycle without a response beat
  assign tcp_beat = pbeat_i.valid && pbeat_i.pay && pbeat_i.kind == PayTcp;
  assign idle = !tcp_beat;

  lpt_resp_decoder_regs #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_regs (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .idle_i           (idle),
      .stage_kind_o     (stage_kind),
      .stage_enable_o   (stage_enable),
      .stage_start_o    (stage_start),
      .stage_code_i     (stage_code),
      .stage_extent_i   (stage_extent),
      .stage_last_i     (stage_last),
      .load_o           (tmpl_load),
      .load_ok_o        (load_ok),
      .load_kind_o      (load_kind),
      .load_enable_o    (load_enable),
      .load_start_o     (load_start),
      .load_last_o      (load_last),
      .load_extent_o    (load_extent),
      .invalidate_o     (tmpl_invalidate),
      .cmd_index_o      (cmd_index),
      .type_write_o     (type_write),
      .type_index_o     (type_index),
      .type_value_o     (type_value),
      .type_valid_o     (type_valid),
      .tmpl_valid_i     (tmpl_valid),
      .type_value_i     (type_values),
      .type_valid_i     (type_valids),
      .readback_index_o (readback_index),
      .readback_kind_i  (readback_kind),
      .readback_enable_i(readback_enable),
      .readback_start_i (readback_start),
      .resp_reset_o     (resp_reset),
      .resp_state_i     (resp_state),
      .count_malformed_i(malformed),
      .count_response_i (resp_o.valid)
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
