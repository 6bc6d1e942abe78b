module lpt_feed_decoder
  import lpt_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter type pbeat_t = lpt_pkg::pbeat_t,
    parameter type seg_hdr_t = lpt_pkg::seg_hdr_t,
    parameter type trig_t = lpt_pkg::trig_t,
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
    input  logic           link_up_i,
    output trig_t          trig_o,
    output resp_t          resp_o,
    output vflag_t         bad_o,
    output logic     [7:0] inhibit_o,
    output logic     [7:0] fault_pulse_o,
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
  localparam int unsigned CountW = 16;
  localparam int unsigned LenW = 16;
  localparam int unsigned MaskW = 8;
  localparam int unsigned FaultCountW = 8;

  // template table
  logic [NumLanes-1:0][7:0] lane_byte;
  logic [NumLanes-1:0] lane_hit;
  logic [NumLanes-1:0][IdxW-1:0] lane_tmpl;
  logic [NumLanes-1:0][OffW-1:0] lane_extent;
  logic [IdxW-1:0] read_index;
  msg_kind_e read_kind;
  logic [NumKeys-1:0] read_enable;
  logic [NumKeys-1:0][OffW-1:0] read_end;
  logic [OffW-1:0] read_extent;
  logic [IdxW-1:0] resp_index;
  msg_kind_e resp_kind;
  logic [NumFields-1:0] resp_enable;
  logic [NumFields-1:0][OffW-1:0] resp_start;

  // registers
  logic ack;
  logic local_hit;
  logic [31:0] local_rdata;
  logic local_defer;
  logic [SeqW-1:0] seq_stage;
  logic [IdxW-1:0] seq_index;

  // response path
  logic resp_reset;
  logic [3:0] resp_state;
  logic resp_malformed;
  logic [ChanW-1:0] resp_channel;
  logic [FrameIdW-1:0] resp_frame;
  logic [3:0] resp_cause;
  logic tcp_beat;

  // framer to extraction stage
  logic framer_busy;
  logic beat_valid;
  logic beat_pay;
  logic beat_first;
  logic beat_pay_last;
  logic beat_eof;
  logic [63:0] beat_data;
  logic [ChanW-1:0] beat_channel;
  line_e beat_line;
  logic [FrameIdW-1:0] beat_frame;
  tod_t beat_stamp;
  logic start;
  logic [CountW-1:0] start_index;
  logic short_len;
  logic [CountW-1:0] short_index;
  logic type_seen;
  logic [CountW-1:0] type_msg_index;
  logic signed [3:0] type_rel;
  logic [LenW-1:0] type_len;
  logic type_hit;
  logic [IdxW-1:0] type_tmpl;
  logic packet_ends;
  logic cut;
  logic [CountW-1:0] cut_index;
  logic [CountW-1:0] framed;
  logic header_done;
  logic header_ok;
  logic [SeqW-1:0] seq;
  logic [CountW-1:0] count;

  // extraction stage to sequence tracker
  logic skip_valid;
  logic [CountW-1:0] skip;
  logic [CountW-1:0] fill_first;
  logic [CountW-1:0] fill_end;
  logic delivered;
  logic [1:0] count_fills;
  logic extract_busy;
  logic [ChanW-1:0] packet_channel;
  logic [FrameIdW-1:0] packet_frame;
  logic malformed;
  logic [CountW-1:0] malformed_index;
  logic [3:0] malformed_cause;
  logic packet_end;
  logic [CountW-1:0] packet_done;
  logic packet_header;
  logic count_message;
  logic count_duplicate;
  logic count_miss;
  logic count_record;

  // sequence tracker
  logic seq_load;
  logic [ChanW-1:0] seq_load_channel;
  logic [SeqW-1:0] seq_load_value;
  logic [ChanW-1:0] seq_read_channel;
  logic [SeqW-1:0] seq_committed;
  logic [SeqW-1:0] seq_spec;
  logic [NumChannels-1:0][LoadCountW-1:0] load_count;
  logic [NumChannels-1:0][SeqW-1:0] seq_expected;
  logic compare_fault;
  logic compare_event;
  logic [7:0] compare_code;
  logic [39:0] compare_data;
  logic [ChanW-1:0] compare_channel;
  logic [FrameIdW-1:0] compare_frame;
  logic open;
  logic [SeqW-1:0] open_low;
  logic [SeqW-1:0] open_high;
  line_e open_line;
  logic update;
  logic [ChanW-1:0] update_channel;
  logic [SeqW-1:0] update_low;
  logic update_passes;
  line_e update_line;
  logic [FrameIdW-1:0] update_frame;
  logic held_bad;
  logic [ChanW-1:0] held_channel;
  logic [FrameIdW-1:0] held_frame;
  logic capture_bad;
  logic [ChanW-1:0] capture_channel;
  logic [FrameIdW-1:0] capture_frame;
  logic [1:0] count_delivered;
  logic [1:0] count_skipped;
  logic [1:0][1:0] count_skipped_bad;
  logic [1:0] count_opened;
  logic tracker_busy;

  // faults
  logic clear;
  logic [ChanW-1:0] clear_channel;
  logic [FaultCountW-1:0] clear_count;
  logic mask_write;
  logic [1:0] mask_word;
  logic [31:0] mask_data;
  logic [NumChannels-1:0] fault;
  logic [NumChannels-1:0][FaultCountW-1:0] fault_count;
  logic [NumChannels-1:0][MaskW-1:0] mask;
  logic count_gap;
  logic count_malformed;
  logic [1:0] count_bad;
  logic [4:0] count_drop;
  logic idle;

  // fill ranges
  logic [FillWindowW-1:0] window;
  logic [NumChannels-1:0] fill_open;
  logic [NumChannels-1:0][SeqW-1:0] fill_low;
  logic [NumChannels-1:0][SeqW-1:0] fill_high;
  logic [NumChannels-1:0] fill_line;
  logic [NumChannels-1:0][FillWindowW-1:0] fill_deadline;
  logic [NumChannels-1:0][FillLenW-1:0] fill_length;
  logic opened;

  lpt_feed_framer #(
      .pbeat_t(pbeat_t)
  ) u_framer (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .pbeat_i        (pbeat_i),
      .lane_byte_o    (lane_byte),
      .lane_hit_i     (lane_hit),
      .lane_tmpl_i    (lane_tmpl),
      .busy_o         (framer_busy),
      .beat_valid_o   (beat_valid),
      .beat_pay_o     (beat_pay),
      .beat_first_o   (beat_first),
      .beat_pay_last_o(beat_pay_last),
      .beat_eof_o     (beat_eof),
      .beat_data_o    (beat_data),
      .beat_channel_o (beat_channel),
      .beat_line_o    (beat_line),
      .beat_frame_o   (beat_frame),
      .beat_stamp_o   (beat_stamp),
      .start_o        (start),
      .start_index_o  (start_index),
      .short_o        (short_len),
      .short_index_o  (short_index),
      .type_o         (type_seen),
      .type_index_o   (type_msg_index),
      .type_rel_o     (type_rel),
      .type_len_o     (type_len),
      .type_hit_o     (type_hit),
      .type_tmpl_o    (type_tmpl),
      .end_o          (packet_ends),
      .cut_o          (cut),
      .cut_index_o    (cut_index),
      .framed_o       (framed),
      .header_done_o  (header_done),
      .header_ok_o    (header_ok),
      .seq_o          (seq),
      .count_o        (count)
  );

  lpt_feed_extract #(
      .Port  (Port),
      .trig_t(trig_t)
  ) u_extract (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .beat_valid_i     (beat_valid),
      .beat_pay_i       (beat_pay),
      .beat_first_i     (beat_first),
      .beat_pay_last_i  (beat_pay_last),
      .beat_eof_i       (beat_eof),
      .beat_data_i      (beat_data),
      .beat_channel_i   (beat_channel),
      .beat_line_i      (beat_line),
      .beat_frame_i     (beat_frame),
      .beat_stamp_i     (beat_stamp),
      .start_i          (start),
      .start_index_i    (start_index),
      .short_i          (short_len),
      .short_index_i    (short_index),
      .type_i           (type_seen),
      .type_index_i     (type_msg_index),
      .type_rel_i       (type_rel),
      .type_len_i       (type_len),
      .type_hit_i       (type_hit),
      .type_tmpl_i      (type_tmpl),
      .end_i            (packet_ends),
      .cut_i            (cut),
      .cut_index_i      (cut_index),
      .framed_i         (framed),
      .header_ok_i      (header_ok),
      .count_i          (count),
      .seq_i            (seq),
      .load_count_i     (load_count),
      .tmpl_index_o     (read_index),
      .tmpl_kind_i      (read_kind),
      .tmpl_enable_i    (read_enable),
      .tmpl_end_i       (read_end),
      .tmpl_extent_i    (read_extent),
      .skip_valid_i     (skip_valid),
      .skip_i           (skip),
      .fill_first_i     (fill_first),
      .fill_end_i       (fill_end),
      .fill_open_i      (fill_open[packet_channel]),
      .fill_low_i       (fill_low[packet_channel]),
      .fill_high_i      (fill_high[packet_channel]),
      .expected_i       (seq_expected[packet_channel]),
      .trig_o           (trig_o),
      .busy_o           (extract_busy),
      .channel_o        (packet_channel),
      .frame_o          (packet_frame),
      .malformed_o      (malformed),
      .malformed_index_o(malformed_index),
      .malformed_cause_o(malformed_cause),
      .packet_end_o     (packet_end),
      .packet_done_o    (packet_done),
      .packet_header_o  (packet_header),
      .delivered_o      (delivered),
      .count_message_o  (count_message),
      .count_duplicate_o(count_duplicate),
      .count_miss_o     (count_miss),
      .count_record_o   (count_record),
      .count_fill_o     (count_fills)
  );

  lpt_seq_tracker u_seq_tracker (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .first_i            (beat_first),
      .first_channel_i    (beat_channel),
      .first_line_i       (beat_line),
      .header_done_i      (header_done),
      .seq_i              (seq),
      .count_i            (count),
      .channel_i          (packet_channel),
      .frame_i            (packet_frame),
      .skip_valid_o       (skip_valid),
      .skip_o             (skip),
      .fill_first_o       (fill_first),
      .fill_end_o         (fill_end),
      .end_i              (packet_end),
      .done_i             (packet_done),
      .header_ok_i        (packet_header),
      .delivered_i        (delivered),
      .vbus_i             (vbus_i),
      .vsb_i              (vsb_i),
      .load_i             (seq_load),
      .load_channel_i     (seq_load_channel),
      .load_value_i       (seq_load_value),
      .load_count_o       (load_count),
      .window_i           (window),
      .fault_i            (fault),
      .fill_open_i        (fill_open),
      .fill_low_i         (fill_low),
      .fill_high_i        (fill_high),
      .fill_line_i        (fill_line),
      .fault_o            (compare_fault),
      .gap_count_o        (count_gap),
      .event_o            (compare_event),
      .event_code_o       (compare_code),
      .event_data_o       (compare_data),
      .compare_channel_o  (compare_channel),
      .compare_frame_o    (compare_frame),
      .open_o             (open),
      .open_low_o         (open_low),
      .open_high_o        (open_high),
      .open_line_o        (open_line),
      .update_o           (update),
      .update_channel_o   (update_channel),
      .update_low_o       (update_low),
      .update_passes_o    (update_passes),
      .update_line_o      (update_line),
      .update_frame_o     (update_frame),
      .held_bad_o         (held_bad),
      .held_channel_o     (held_channel),
      .held_frame_o       (held_frame),
      .capture_bad_o      (capture_bad),
      .capture_channel_o  (capture_channel),
      .capture_frame_o    (capture_frame),
      .delivered_count_o  (count_delivered),
      .skipped_count_o    (count_skipped),
      .skipped_bad_count_o(count_skipped_bad),
      .busy_o             (tracker_busy),
      .read_channel_i     (seq_read_channel),
      .read_committed_o   (seq_committed),
      .read_spec_o        (seq_spec),
      .expected_o         (seq_expected)
  );

  assign count_opened = {opened && open_line == LineB, opened && open_line == LineA};

  lpt_feed_faults #(
      .Port(Port)
  ) u_faults (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .link_up_i          (link_up_i),
      .compare_fault_i    (compare_fault),
      .compare_event_i    (compare_event),
      .compare_code_i     (compare_code),
      .compare_data_i     (compare_data),
      .compare_channel_i  (compare_channel),
      .compare_frame_i    (compare_frame),
      .malformed_i        (malformed),
      .malformed_channel_i(packet_channel),
      .malformed_frame_i  (packet_frame),
      .malformed_index_i  (malformed_index),
      .malformed_cause_i  (malformed_cause),
      .resp_malformed_i   (resp_malformed),
      .resp_channel_i     (resp_channel),
      .resp_frame_i       (resp_frame),
      .resp_cause_i       (resp_cause),
      .held_bad_i         (held_bad),
      .held_channel_i     (held_channel),
      .held_frame_i       (held_frame),
      .capture_bad_i      (capture_bad),
      .capture_channel_i  (capture_channel),
      .capture_frame_i    (capture_frame),
      .load_i             (seq_load),
      .load_channel_i     (seq_load_channel),
      .open_i             (open),
      .open_low_i         (open_low),
      .open_high_i        (open_high),
      .open_line_i        (open_line),
      .window_i           (window),
      .update_i           (update),
      .update_channel_i   (update_channel),
      .update_low_i       (update_low),
      .update_passes_i    (update_passes),
      .update_line_i      (update_line),
      .update_frame_i     (update_frame),
      .fill_open_o        (fill_open),
      .fill_low_o         (fill_low),
      .fill_high_o        (fill_high),
      .fill_line_o        (fill_line),
      .fill_deadline_o    (fill_deadline),
      .fill_length_o      (fill_length),
      .opened_o           (opened),
      .clear_i            (clear),
      .clear_channel_i    (clear_channel),
      .clear_count_i      (clear_count),
      .mask_write_i       (mask_write),
      .mask_word_i        (mask_word),
      .mask_data_i        (mask_data),
      .fault_o            (fault),
      .fault_count_o      (fault_count),
      .mask_o             (mask),
      .inhibit_o          (inhibit_o),
      .fault_pulse_o      (fault_pulse_o),
      .event_o            (event_o),
      .bad_o              (bad_o),
      .malformed_count_o  (count_malformed),
      .bad_count_o        (count_bad),
      .drop_count_o       (count_drop)
  );

  assign tcp_beat = pbeat_i.valid && pbeat_i.pay && pbeat_i.kind == PayTcp;
  assign idle = !framer_busy && !extract_busy && !tracker_busy && !tcp_beat;

  lpt_tmpl_regs #(
      .req_t (req_t),
      .rsp_t (rsp_t),
      .ValueW(SeqW)
  ) u_templates (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .idle_i       (idle),
      .ack_o        (ack),
      .local_hit_i  (local_hit),
      .local_rdata_i(local_rdata),
      .local_defer_i(local_defer),
      .local_value_i(seq_stage),
      .local_apply_o(seq_load),
      .local_index_o(seq_index),
      .local_value_o(seq_load_value),
      .lane_byte_i  (lane_byte),
      .lane_hit_o   (lane_hit),
      .lane_tmpl_o  (lane_tmpl),
      .lane_extent_o(lane_extent),
      .read_index_i (read_index),
      .read_kind_o  (read_kind),
      .read_enable_o(read_enable),
      .read_end_o   (read_end),
      .read_extent_o(read_extent),
      .resp_index_i (resp_index),
      .resp_kind_o  (resp_kind),
      .resp_enable_o(resp_enable),
      .resp_start_o (resp_start)
  );

  assign seq_load_channel = ChanW'(seq_index);

  lpt_feed_regs #(
      .req_t(req_t)
  ) u_regs (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .reg_req_i          (reg_req_i),
      .ack_i              (ack),
      .hit_o              (local_hit),
      .rdata_o            (local_rdata),
      .defer_o            (local_defer),
      .seq_stage_o        (seq_stage),
      .seq_read_channel_o (seq_read_channel),
      .seq_committed_i    (seq_committed),
      .seq_spec_i         (seq_spec),
      .clear_o            (clear),
      .clear_channel_o    (clear_channel),
      .clear_count_o      (clear_count),
      .mask_write_o       (mask_write),
      .mask_word_o        (mask_word),
      .mask_data_o        (mask_data),
      .fault_i            (fault),
      .fault_count_i      (fault_count),
      .mask_i             (mask),
      .load_count_i       (load_count),
      .window_o           (window),
      .fill_open_i        (fill_open),
      .fill_line_i        (fill_line),
      .fill_length_i      (fill_length),
      .fill_low_i         (fill_low),
      .fill_deadline_i    (fill_deadline),
      .resp_reset_o       (resp_reset),
      .resp_state_i       (resp_state),
      .count_message_i    (count_message),
      .count_duplicate_i  (count_duplicate),
      .count_miss_i       (count_miss),
      .count_gap_i        (count_gap),
      .count_malformed_i  (count_malformed),
      .count_record_i     (count_record),
      .count_bad_i        (count_bad),
      .count_drop_i       (count_drop),
      .count_response_i   (resp_o.valid),
      .count_delivered_i  (count_delivered),
      .count_skipped_i    (count_skipped),
      .count_opened_i     (count_opened),
      .count_fills_i      (count_fills),
      .count_skipped_bad_i(count_skipped_bad)
  );

  // order responses on the futures port only
  if (Port == FutPort) begin : gen_resp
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
        .malformed_o        (resp_malformed),
        .malformed_channel_o(resp_channel),
        .malformed_frame_o  (resp_frame),
        .malformed_cause_o  (resp_cause),
        .lost_o             (lost_o),
        .lost_cause_o       (lost_cause_o)
    );
  end else begin : gen_no_resp
    logic unused_resp;
    assign unused_resp = resp_reset ^ (|resp_kind) ^ (|resp_enable) ^ (|resp_start) ^ (|lane_extent)
                       ^ (|segment_i) ^ (|drop_i);
    assign resp_index = '0;
    assign resp_state = '0;
    assign resp_o = '0;
    assign resp_malformed = 1'b0;
    assign resp_channel = '0;
    assign resp_frame = '0;
    assign resp_cause = '0;
    assign lost_o = '0;
    assign lost_cause_o = '0;
  end

  a_record_port :
  assert property (@(posedge clk) disable iff (!rst_ni)
    trig_o.valid |-> trig_o.port == PortW'(Port))
  else $error("record with a foreign port");
  a_record_kind :
  assert property (@(posedge clk) disable iff (!rst_ni)
    trig_o.valid |-> trig_o.kind inside {KindCash, KindFutures})
  else $error("record of a kind without records");
  a_response_kind :
  assert property (@(posedge clk) disable iff (!rst_ni)
    resp_o.valid |-> resp_o.kind inside {KindAccepted, KindFill, KindDone, KindCancel, KindReject})
  else $error("response of a kind without responses");

endmodule
