module lpt_feed_framer
  import lpt_pkg::*;
#(
    parameter type pbeat_t = lpt_pkg::pbeat_t,
    localparam int unsigned IdxW = $clog2(NumTemplates),
    localparam int unsigned NumLanes = 8,
    localparam int unsigned CountW = 16,
    localparam int unsigned LenW = 16
) (
    input logic   clk,
    input logic   rst_ni,
    input pbeat_t pbeat_i,

    // type lookup of every lane
    output logic [NumLanes-1:0][     7:0] lane_byte_o,
    input  logic [NumLanes-1:0]           lane_hit_i,
    input  logic [NumLanes-1:0][IdxW-1:0] lane_tmpl_i,

    output logic busy_o,

    // beat of the extraction stage
    output logic                 beat_valid_o,
    output logic                 beat_pay_o,
    output logic                 beat_first_o,
    output logic                 beat_pay_last_o,
    output logic                 beat_eof_o,
    output logic  [        63:0] beat_data_o,
    output logic  [   ChanW-1:0] beat_channel_o,
    output line_e                beat_line_o,
    output logic  [FrameIdW-1:0] beat_frame_o,
    output tod_t                 beat_stamp_o,

    // framing results of that beat
    output logic                     start_o,
    output logic        [CountW-1:0] start_index_o,
    output logic                     short_o,
    output logic        [CountW-1:0] short_index_o,
    output logic                     type_o,
    output logic        [CountW-1:0] type_index_o,
    output logic signed [       3:0] type_rel_o,
    output logic        [  LenW-1:0] type_len_o,
    output logic                     type_hit_o,
    output logic        [  IdxW-1:0] type_tmpl_o,
    output logic                     end_o,
    output logic                     cut_o,
    output logic        [CountW-1:0] cut_index_o,
    output logic        [CountW-1:0] framed_o,

    // packet header
    output logic              header_done_o,
    output logic              header_ok_o,
    output logic [  SeqW-1:0] seq_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PosW = 17;
  localparam int unsigned HeaderLen = 10;
  localparam logic [PosW-1:0] PosStop = '1;

  logic [NumLanes-1:0][7:0] lane;
  logic unused_sof;
  logic pay_beat;
  logic first;
  logic active;
  logic [2:0] lane_end;

  // framing state
  logic open_q;
  logic [PosW-1:0] next_q;
  logic [PosW-1:0] next_d;
  logic len_wait_q;
  logic len_wait_d;
  logic [7:0] len_low_q;
  logic [7:0] len_low_d;
  logic type_wait_q;
  logic type_wait_d;
  logic type_wait_lane_q;
  logic type_wait_lane_d;
  logic [CountW-1:0] type_wait_index_q;
  logic [CountW-1:0] type_wait_index_d;
  logic [LenW-1:0] type_wait_len_q;
  logic [LenW-1:0] type_wait_len_d;
  logic [CountW-1:0] msg_count_q;
  logic [CountW-1:0] msg_count_d;

  // header state
  logic [2:0] hdr_start_q;
  logic [1:0] hdr_beat_q;
  logic [HeaderLen-1:0][7:0] hdr_q;
  logic [HeaderLen-1:0][7:0] hdr_d;
  logic hdr_ok_q;
  logic hdr_done;

  // this beat
  logic [2:0] start_lane;
  logic start_here;
  logic start_after_wait;
  logic start;
  logic [LenW-1:0] len_here;
  logic [LenW-1:0] len_wait;
  logic short_here;
  logic short_wait;
  logic [PosW-1:0] boundary;
  logic type_from_wait;
  logic type_from_start;
  logic [2:0] type_lane;
  logic [CountW-1:0] type_index;
  logic signed [3:0] type_rel;
  logic [LenW-1:0] type_len;
  logic end_here;
  logic end_eof;
  logic cut;
  logic [CountW-1:0] framed;

  for (genvar index = 0; index < NumLanes; index++) begin : gen_lane
    assign lane[index] = pbeat_i.data[8*index+:8];
  end

  assign lane_byte_o = lane;
  assign unused_sof = pbeat_i.sof;

  assign pay_beat = pbeat_i.valid && pbeat_i.pay && (pbeat_i.kind == PayUdp);
  assign first = pay_beat && pbeat_i.pay_first;
  assign active = first || (pay_beat && open_q);
  assign lane_end = pbeat_i.pay_last ? pbeat_i.pay_end : 3'd7;

  // message starts and lengths
  always_comb begin
    start_lane = next_q[2:0];
    len_wait = {lane[0], len_low_q};
    len_here = {lane[3'(start_lane+3'd1)], lane[start_lane]};

    start_here = active && !first && !len_wait_q && next_q < PosW'(8) && start_lane <= lane_end;
    start_after_wait = active && !first && len_wait_q && len_wait == LenW'(8) && lane_end == 3'd7;
    start = start_here || start_after_wait;

    short_here = start_here && start_lane != 3'd7 && start_lane < lane_end && len_here < LenW'(8);
    short_wait = active && !first && len_wait_q && len_wait < LenW'(8);

    // boundary is the next message start, counted from lane 0 of this beat
    if (first) begin
      boundary = PosW'(pbeat_i.pay_start) + PosW'(HeaderLen);
    end else if (next_q == PosStop || short_here || short_wait) begin
      boundary = PosStop;
    end else if (len_wait_q) begin
      boundary = PosW'(len_wait) - PosW'(1);
    end else if (start_here && start_lane != 3'd7) begin
      boundary = PosW'(start_lane) + PosW'(len_here);
    end else begin
      boundary = next_q;
    end

    len_wait_d = len_wait_q;
    len_low_d  = len_low_q;
    if (active) begin
      len_wait_d = start_after_wait || (start_here && start_lane == 3'd7);
      len_low_d  = lane[7];
    end

    if (!active) begin
      next_d = next_q;
    end else if (len_wait_d) begin
      next_d = '0;
    end else if (boundary == PosStop) begin
      next_d = PosStop;
    end else begin
      next_d = boundary - PosW'(8);
    end

    msg_count_d = msg_count_q;
    if (first) begin
      msg_count_d = '0;
    end else if (start) begin
      msg_count_d = msg_count_q + 1'b1;
    end
  end

  // message type, at most one per beat
  always_comb begin
    type_from_wait = active && !first && type_wait_q && {2'b00, type_wait_lane_q} <= lane_end;
    type_from_start = start_here && start_lane <= 3'd5 && start_lane + 3'd2 <= lane_end;
    type_lane = type_from_wait ? {2'b00, type_wait_lane_q} : start_lane + 3'd2;
    type_index = type_from_wait ? type_wait_index_q : msg_count_q;
    type_rel = type_from_wait ? (type_wait_lane_q ? -4'sd1 : -4'sd2) : $signed({1'b0, start_lane});
    if (type_from_wait) begin
      type_len = type_wait_lane_q ? len_wait : type_wait_len_q;
    end else begin
      type_len = len_here;
    end

    type_wait_d = type_wait_q;
    type_wait_lane_d = type_wait_lane_q;
    type_wait_index_d = type_wait_index_q;
    type_wait_len_d = type_wait_len_q;
    if (active) begin
      type_wait_d = start_after_wait || (start_here && start_lane >= 3'd6);
      type_wait_lane_d = start_after_wait || start_lane == 3'd7;
      type_wait_index_d = msg_count_q;
      type_wait_len_d = len_here;
    end
  end

  // packet header bytes
  always_comb begin
    logic [2:0] hdr_start;
    logic [1:0] hdr_beat;
    logic [4:0] position;

    hdr_start = first ? pbeat_i.pay_start : hdr_start_q;
    hdr_beat = first ? 2'd0 : hdr_beat_q;
    hdr_d = hdr_q;
    for (int index = 0; index < HeaderLen; index++) begin
      position = 5'(hdr_start) + 5'(index);
      if (active && position[4:3] == hdr_beat && position[2:0] <= lane_end) begin
        hdr_d[index] = lane[position[2:0]];
      end
    end
    position = 5'(hdr_start) + 5'(HeaderLen - 1);
    hdr_done = active && position[4:3] == hdr_beat && position[2:0] <= lane_end;
  end

  // packet end
  always_comb begin
    end_here = active && pbeat_i.pay_last;
    end_eof  = (open_q || first) && pbeat_i.valid && pbeat_i.eof && !end_here;
    if (end_here) begin
      cut = len_wait_d || boundary != PosW'(pbeat_i.pay_end) + PosW'(1);
      framed = msg_count_d;
    end else if (active) begin
      cut = len_wait_d || boundary != PosW'(8);
      framed = msg_count_d;
    end else begin
      cut = len_wait_q || next_q != '0;
      framed = msg_count_q;
    end
  end

  // input stage state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      next_q <= '0;
      len_wait_q <= 1'b0;
      len_low_q <= '0;
      type_wait_q <= 1'b0;
      type_wait_lane_q <= 1'b0;
      type_wait_index_q <= '0;
      type_wait_len_q <= '0;
      msg_count_q <= '0;
      hdr_start_q <= '0;
      hdr_beat_q <= '0;
      hdr_q <= '0;
      hdr_ok_q <= 1'b0;
    end else begin
      if (end_here || end_eof) begin
        open_q <= 1'b0;
      end else if (first) begin
        open_q <= 1'b1;
      end
      next_q <= next_d;
      len_wait_q <= len_wait_d;
      len_low_q <= len_low_d;
      type_wait_q <= type_wait_d;
      type_wait_lane_q <= type_wait_lane_d;
      type_wait_index_q <= type_wait_index_d;
      type_wait_len_q <= type_wait_len_d;
      msg_count_q <= msg_count_d;
      hdr_q <= hdr_d;
      if (first) begin
        hdr_start_q <= pbeat_i.pay_start;
        hdr_beat_q <= 2'd1;
        hdr_ok_q <= hdr_done;
      end else if (active) begin
        if (hdr_beat_q != 2'd3) begin
          hdr_beat_q <= hdr_beat_q + 2'd1;
        end
        if (hdr_done) begin
          hdr_ok_q <= 1'b1;
        end
      end
    end
  end

  // extraction stage beat
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
      beat_pay_o <= 1'b0;
      beat_first_o <= 1'b0;
      beat_pay_last_o <= 1'b0;
      beat_eof_o <= 1'b0;
      start_o <= 1'b0;
      short_o <= 1'b0;
      type_o <= 1'b0;
      end_o <= 1'b0;
      cut_o <= 1'b0;
      header_done_o <= 1'b0;
    end else begin
      beat_valid_o <= pbeat_i.valid;
      beat_pay_o <= active;
      beat_first_o <= first;
      beat_pay_last_o <= end_here;
      beat_eof_o <= pbeat_i.valid && pbeat_i.eof;
      start_o <= start;
      short_o <= short_here || short_wait;
      type_o <= type_from_wait || type_from_start;
      end_o <= end_here || end_eof;
      cut_o <= cut;
      header_done_o <= hdr_done;
    end
  end

  always_ff @(posedge clk) begin
    beat_data_o <= pbeat_i.data;
    beat_channel_o <= pbeat_i.channel;
    beat_line_o <= pbeat_i.line;
    beat_frame_o <= pbeat_i.frame_id;
    beat_stamp_o <= pbeat_i.stamp;
    start_index_o <= msg_count_q;
    short_index_o <= short_wait ? msg_count_q - 1'b1 : msg_count_q;
    type_index_o <= type_index;
    type_rel_o <= type_rel;
    type_len_o <= type_len;
    type_hit_o <= lane_hit_i[type_lane];
    type_tmpl_o <= lane_tmpl_i[type_lane];
    cut_index_o <= (framed == '0) ? '0 : framed - 1'b1;
    framed_o <= framed;
  end

  assign header_ok_o = hdr_ok_q;
  assign busy_o = pay_beat || open_q;

  for (genvar index = 0; index < 8; index++) begin : gen_seq
    assign seq_o[8*index+:8] = hdr_q[index];
  end
  assign count_o = {hdr_q[9], hdr_q[8]};

  a_one_type :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !(type_from_wait && type_from_start && !short_here && !short_wait))
  else $error("two message types in one beat");
  a_start_in_payload :
  assert property (@(posedge clk) disable iff (!rst_ni) start |-> active)
  else $error("message start outside a payload beat");
  a_first_closes :
  assert property (@(posedge clk) disable iff (!rst_ni) first |-> !open_q)
  else $error("new packet while a packet is open");

endmodule
