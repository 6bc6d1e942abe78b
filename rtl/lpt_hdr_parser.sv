module lpt_hdr_parser
  import lpt_pkg::*;
  import lpt_hdr_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter type beat_t = lpt_pkg::beat_t,
    parameter type pbeat_t = lpt_pkg::pbeat_t,
    parameter type sess_cfg_t = lpt_pkg::sess_cfg_t,
    parameter type seg_hdr_t = lpt_pkg::seg_hdr_t,
    parameter type flag_t = lpt_pkg::vflag_t,
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t
) (
    input  logic      clk,
    input  logic      rst_ni,
    input  beat_t     beat_i,
    output pbeat_t    pbeat_o,
    output flag_t     flag_o,
    input  sess_cfg_t session_i,
    output seg_hdr_t  segment_o,
    input  req_t      reg_req_i,
    output rsp_t      reg_rsp_o
);

  localparam int unsigned GroupW = $clog2(NumGroups);

  typedef enum logic [1:0] {
    FrameIdle = 2'd0,
    FrameHeader = 2'd1,
    FrameAccepted = 2'd2,
    FrameDropped = 2'd3
  } frame_state_e;

  function automatic logic [15:0] word_at(logic [63:0] data, int unsigned lane);
    return {data[8*lane+:8], data[8*(lane+1)+:8]};
  endfunction

  // current beat
  logic [63:0] data;
  logic beat;
  logic examined;
  logic [BeatW-1:0] beat_index;
  logic [BeatW-1:0] beat_count_q;
  frame_state_e state_q;
  frame_state_e state_d;

  assign data = beat_i.data;
  assign beat = beat_i.valid && (beat_i.sof || state_q != FrameIdle);
  assign beat_index = beat_i.sof ? '0 : beat_count_q;
  assign examined = beat && (beat_i.keep != '0);

  // header walk, layout and checksum
  hdr_layout_t layout;
  hdr_check_t  header;

  lpt_hdr_walk #(
      .Port    (Port),
      .layout_t(hdr_layout_t),
      .check_t (hdr_check_t)
  ) u_walk (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .beat_i      (beat),
      .sof_i       (beat_i.sof),
      .data_i      (data),
      .beat_index_i(beat_index),
      .layout_o    (layout),
      .check_o     (header)
  );

  // group match in the beat of the destination port
  logic group_write;
  logic [GroupW-1:0] group_index;
  logic [1:0] group_word;
  logic [31:0] group_rdata;
  logic [15:0] dest_port_now;
  logic [15:0] udp_length_now;
  logic hit_now;
  logic [ChanW-1:0] channel_now;
  line_e line_now;
  logic port_beat;
  logic hit_q;
  logic [ChanW-1:0] channel_q;
  line_e line_q;
  logic udp_ok_q;
  logic udp_ok_now;

  assign dest_port_now = layout.port_high ? word_at(data, 4) : word_at(data, 0);
  assign udp_length_now = layout.port_high ? word_at(data, 6) : word_at(data, 2);
  assign udp_ok_now = udp_length_now == layout.udp_expect;

  // port 3 takes session segments only, so it has no group table
  if (Port != OrderPort1) begin : gen_groups
    lpt_hdr_groups u_groups (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .write_i    (group_write),
        .index_i    (group_index),
        .word_i     (group_word),
        .wdata_i    (reg_req_i.wdata),
        .wstrb_i    (reg_req_i.wstrb),
        .rdata_o    (group_rdata),
        .dest_addr_i(layout.dest_addr),
        .dest_port_i(dest_port_now),
        .hit_o      (hit_now),
        .channel_o  (channel_now),
        .line_o     (line_now)
    );
  end else begin : gen_no_groups
    logic unused_groups;
    assign unused_groups = group_write ^ (|group_index) ^ (|group_word) ^ (|dest_port_now)
                         ^ (|layout.dest_addr);
    assign group_rdata = '0;
    assign hit_now = 1'b0;
    assign channel_now = '0;
    assign line_now = LineA;
  end

  assign port_beat = examined && (beat_index == BeatW'(layout.port_beat));

  // tcp fields, checksum and session match of port 2
  logic tcp_offset_valid;
  logic [BeatW-1:0] tcp_decision_beat;
  logic [2:0] tcp_pay_start;
  logic tcp_header_ok;
  logic tcp_nonempty;
  logic tcp_tuple_ok;
  logic tcp_admit;
  logic segment_accept;

  lpt_hdr_tcp #(
      .sess_cfg_t(sess_cfg_t),
      .seg_hdr_t (seg_hdr_t),
      .flag_t    (flag_t)
  ) u_tcp (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .beat_i         (beat),
      .examined_i     (examined),
      .sof_i          (beat_i.sof),
      .eof_i          (beat && beat_i.eof),
      .data_i         (data),
      .frame_id_i     (beat_i.frame_id),
      .stamp_i        (beat_i.stamp),
      .beat_index_i   (beat_index),
      .ip_start_i     (layout.ip_start),
      .tcp_start_i    (layout.udp_start),
      .last_beat_i    (layout.last_beat),
      .last_lane_i    (layout.pay_end),
      .total_length_i (layout.total_length),
      .ihl_i          (layout.ihl),
      .session_i      (session_i),
      .segment_i      (segment_accept),
      .offset_valid_o (tcp_offset_valid),
      .decision_beat_o(tcp_decision_beat),
      .pay_start_o    (tcp_pay_start),
      .header_ok_o    (tcp_header_ok),
      .nonempty_o     (tcp_nonempty),
      .tuple_ok_o     (tcp_tuple_ok),
      .admit_o        (tcp_admit),
      .segment_o      (segment_o),
      .flag_o         (flag_o)
  );

  // decision in the first payload beat
  logic decision_beat;
  logic accept_now;
  logic group_ok;
  logic udp_ok;
  logic [ChanW-1:0] channel;
  line_e line;
  class_e decision_class;

  // the layout registers of a new frame settle by beat 4, and beat q is 5 or later
  assign decision_beat = examined && state_q == FrameHeader && (beat_index >= BeatW'(4))
                      && (header.tcp ? (tcp_offset_valid && beat_index == tcp_decision_beat)
                                     : (beat_index == BeatW'(layout.first_beat)));
  assign group_ok = port_beat ? hit_now : hit_q;
  assign udp_ok = port_beat ? udp_ok_now : udp_ok_q;
  assign channel = port_beat ? channel_now : channel_q;
  assign line = port_beat ? line_now : line_q;

  always_comb begin
    if (!header.checksum_ok) begin
      decision_class = ClassChecksum;
    end else if (header.tcp) begin
      if (!tcp_header_ok) begin
        decision_class = ClassTcpHeader;
      end else if (!tcp_tuple_ok) begin
        decision_class = ClassTcp;
      end else begin
        decision_class = ClassAccepted;
      end
    end else if (!udp_ok) begin
      decision_class = ClassUdpLength;
    end else if (!group_ok) begin
      decision_class = ClassGroup;
    end else begin
      decision_class = ClassAccepted;
    end
  end

  assign accept_now = decision_class == ClassAccepted;

  // frame state
  logic classify;
  class_e classify_class;
  logic header_state;
  logic [ChanW-1:0] frame_channel_q;
  line_e frame_line_q;
  logic frame_pay_q;
  logic frame_pay_now;

  assign header_state = beat_i.sof || state_q == FrameHeader;

  always_comb begin
    state_d = state_q;
    classify = 1'b0;
    classify_class = ClassShort;
    if (beat) begin
      if (beat_i.sof) begin
        state_d = FrameHeader;
      end
      if (header_state) begin
        if (examined && header.fail) begin
          state_d = FrameDropped;
          classify = 1'b1;
          classify_class = header.cause;
        end else if (decision_beat) begin
          state_d = accept_now ? FrameAccepted : FrameDropped;
          classify = 1'b1;
          classify_class = decision_class;
        end else if (beat_i.eof) begin
          classify = 1'b1;
          classify_class = ClassShort;
        end
      end
      if (beat_i.eof) begin
        state_d = FrameIdle;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FrameIdle;
      beat_count_q <= '0;
    end else begin
      state_q <= state_d;
      if (beat) begin
        beat_count_q <= (&beat_index) ? beat_index : beat_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= 1'b0;
      channel_q <= '0;
      line_q <= LineA;
      udp_ok_q <= 1'b0;
      frame_channel_q <= '0;
      frame_line_q <= LineA;
      frame_pay_q <= 1'b0;
    end else begin
      if (port_beat) begin
        hit_q <= hit_now;
        channel_q <= channel_now;
        line_q <= line_now;
        udp_ok_q <= udp_ok_now;
      end
      if (decision_beat) begin
        frame_channel_q <= channel;
        frame_line_q <= line;
        frame_pay_q <= frame_pay_now;
      end
    end
  end

  // payload marking, from the decision beat to the last payload byte
  logic decision_accept;
  logic pay;
  logic pay_first;
  logic pay_last;
  logic [2:0] pay_start;
  logic [ChanW-1:0] pay_channel;
  line_e pay_line;

  assign decision_accept = decision_beat && header_state && !header.fail && accept_now;
  assign segment_accept = decision_accept && header.tcp;
  assign frame_pay_now = header.tcp ? (tcp_admit && tcp_nonempty) : layout.nonempty;
  assign pay_first = decision_accept && frame_pay_now;
  assign pay = pay_first || (examined && state_q == FrameAccepted && !beat_i.sof && frame_pay_q
                          && (beat_index <= layout.last_beat));
  assign pay_last = pay && (beat_index == layout.last_beat);
  assign pay_start = header.tcp ? tcp_pay_start : layout.pay_start;
  assign pay_channel = header.tcp ? '0 : (state_q == FrameAccepted) ? frame_channel_q : channel;
  assign pay_line = header.tcp ? LineA : (state_q == FrameAccepted) ? frame_line_q : line;

  // output register
  logic out_valid_q;
  logic out_sof_q;
  logic out_eof_q;
  logic [63:0] out_data_q;
  logic [FrameIdW-1:0] out_id_q;
  tod_t out_stamp_q;
  logic [ChanW-1:0] out_channel_q;
  line_e out_line_q;
  pay_kind_e out_kind_q;
  logic out_pay_q;
  logic out_pay_first_q;
  logic [2:0] out_pay_start_q;
  logic out_pay_last_q;
  logic [2:0] out_pay_end_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_sof_q <= 1'b0;
      out_eof_q <= 1'b0;
      out_kind_q <= PayNone;
      out_channel_q <= '0;
      out_line_q <= LineA;
      out_pay_q <= 1'b0;
      out_pay_first_q <= 1'b0;
      out_pay_start_q <= '0;
      out_pay_last_q <= 1'b0;
      out_pay_end_q <= '0;
    end else begin
      out_valid_q <= beat_i.valid;
      out_sof_q <= beat_i.valid && beat_i.sof;
      out_eof_q <= beat_i.valid && beat_i.eof;
      out_kind_q <= !pay ? PayNone : header.tcp ? PayTcp : PayUdp;
      out_channel_q <= pay ? pay_channel : '0;
      out_line_q <= pay ? pay_line : LineA;
      out_pay_q <= pay;
      out_pay_first_q <= pay_first;
      out_pay_start_q <= pay_first ? pay_start : '0;
      out_pay_last_q <= pay_last;
      out_pay_end_q <= pay_last ? layout.pay_end : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= beat_i.data;
    out_id_q <= beat_i.frame_id;
    out_stamp_q <= beat_i.stamp;
  end

  assign pbeat_o.valid = out_valid_q;
  assign pbeat_o.sof = out_sof_q;
  assign pbeat_o.eof = out_eof_q;
  assign pbeat_o.data = out_data_q;
  assign pbeat_o.frame_id = out_id_q;
  assign pbeat_o.stamp = out_stamp_q;
  assign pbeat_o.channel = out_channel_q;
  assign pbeat_o.line = out_line_q;
  assign pbeat_o.kind = out_kind_q;
  assign pbeat_o.pay = out_pay_q;
  assign pbeat_o.pay_first = out_pay_first_q;
  assign pbeat_o.pay_start = out_pay_start_q;
  assign pbeat_o.pay_last = out_pay_last_q;
  assign pbeat_o.pay_end = out_pay_end_q;

  // registers and counters
  lpt_hdr_regs #(
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .HasGroups(Port != OrderPort1)
  ) u_regs (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .frame_i      (beat_i.valid && beat_i.sof),
      .classify_i   (classify),
      .class_i      (classify_class),
      .group_write_o(group_write),
      .group_index_o(group_index),
      .group_word_o (group_word),
      .group_rdata_i(group_rdata)
  );

  // assertions
  a_pay_in_frame :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pbeat_o.pay |-> pbeat_o.valid && pbeat_o.kind != PayNone)
  else $error("payload flag outside a beat");

  a_first_before_last :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pbeat_o.pay_first && pbeat_o.pay_last |-> pbeat_o.pay_start <= pbeat_o.pay_end)
  else $error("payload ends before it starts");

  a_start_lane :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pbeat_o.pay_first |-> pbeat_o.pay_start == 3'd2 || pbeat_o.pay_start == 3'd6)
  else $error("payload start off the header word grid");

  a_classify_once :
  assert property (@(posedge clk) disable iff (!rst_ni) classify |-> header_state)
  else $error("frame classified twice");

  a_line_of_payload :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pbeat_o.line == LineB |-> pbeat_o.pay && pbeat_o.kind == PayUdp)
  else $error("line B on a beat without udp payload");

  a_decision_late :
  assert property (@(posedge clk) disable iff (!rst_ni) decision_beat |-> beat_index >= BeatW'(5))
  else $error("decision before the header checks end");

  if (Port == OrderPort1) begin : gen_port3_checks
    a_port3_tcp_only :
    assert property (@(posedge clk) disable iff (!rst_ni)
      pbeat_o.pay |-> pbeat_o.kind == PayTcp && pbeat_o.channel == '0)
    else $error("payload other than a session segment on port 3");
  end

endmodule
