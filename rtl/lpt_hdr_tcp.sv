module lpt_hdr_tcp
  import lpt_pkg::*;
#(
    parameter type sess_cfg_t = lpt_pkg::sess_cfg_t,
    parameter type seg_hdr_t = lpt_pkg::seg_hdr_t,
    parameter type flag_t = lpt_pkg::vflag_t,
    localparam int unsigned BeatW = 14,
    localparam int unsigned HdrPosW = 7
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic                     beat_i,
    input  logic                     examined_i,
    input  logic                     sof_i,
    input  logic                     eof_i,
    input  logic      [        63:0] data_i,
    input  logic      [FrameIdW-1:0] frame_id_i,
    input  tod_t                     stamp_i,
    input  logic      [   BeatW-1:0] beat_index_i,
    input  logic      [ HdrPosW-1:0] ip_start_i,
    input  logic      [ HdrPosW-1:0] tcp_start_i,
    input  logic      [   BeatW-1:0] last_beat_i,
    input  logic      [         2:0] last_lane_i,
    input  logic      [        15:0] total_length_i,
    input  logic      [         3:0] ihl_i,
    input  sess_cfg_t                session_i,
    input  logic                     segment_i,
    output logic                     offset_valid_o,
    output logic      [   BeatW-1:0] decision_beat_o,
    output logic      [         2:0] pay_start_o,
    output logic                     header_ok_o,
    output logic                     nonempty_o,
    output logic                     tuple_ok_o,
    output logic                     admit_o,
    output seg_hdr_t                 segment_o,
    output flag_t                    flag_o
);

  localparam int unsigned PayPosW = HdrPosW + 1;
  localparam int unsigned SumW = 32;
  localparam int unsigned BeatSumW = 18;
  localparam int unsigned PseudoW = 19;
  localparam int unsigned TotalW = SumW + 1;
  localparam int unsigned FoldW = 18;
  localparam int unsigned FirstTcpBeat = 4;
  localparam int unsigned FirstLastBeat = 5;
  localparam logic [3:0] MinOffset = 4'd5;
  localparam logic [15:0] ProtoTcpWord = 16'd6;
  localparam int unsigned FlagFin = 0;
  localparam int unsigned FlagSyn = 1;
  localparam int unsigned FlagRst = 2;

  // header words by frame position
  typedef enum logic [3:0] {
    WordSrcIpHigh = 4'd0,
    WordSrcIpLow = 4'd1,
    WordDstIpHigh = 4'd2,
    WordDstIpLow = 4'd3,
    WordSrcPort = 4'd4,
    WordDstPort = 4'd5,
    WordSeqHigh = 4'd6,
    WordSeqLow = 4'd7,
    WordAckHigh = 4'd8,
    WordAckLow = 4'd9,
    WordOffsetFlags = 4'd10
  } word_e;
  localparam int unsigned NumWords = 11;

  // words start on even lanes, because every header here does
  function automatic logic [15:0] word_at(logic [63:0] data, logic [1:0] slot);
    return {data[16*slot+:8], data[16*slot+8+:8]};
  endfunction

  // field capture
  logic [NumWords-1:0][PayPosW-1:0] word_pos;
  logic [NumWords-1:0][15:0] word_q;
  logic offset_valid_q;
  logic [3:0] offset;
  logic [7:0] flags;
  logic [31:0] seq;
  logic [31:0] ack;

  always_comb begin
    for (int index = 0; index < NumWords; index++) begin
      if (index <= int'(WordDstIpLow)) begin
        word_pos[index] = PayPosW'(ip_start_i) + PayPosW'(12 + 2 * index);
      end else begin
        word_pos[index] = PayPosW'(tcp_start_i) + PayPosW'(2 * (index - int'(WordSrcPort)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      offset_valid_q <= 1'b0;
    end else begin
      if (beat_i && sof_i) begin
        offset_valid_q <= 1'b0;
      end
      for (int index = 0; index < NumWords; index++) begin
        if (examined_i && beat_index_i >= BeatW'(FirstTcpBeat - 1)
            && beat_index_i == BeatW'(word_pos[index][PayPosW-1:3])) begin
          word_q[index] <= word_at(data_i, word_pos[index][2:1]);
          if (index == int'(WordOffsetFlags) && beat_index_i >= BeatW'(FirstTcpBeat)) begin
            offset_valid_q <= 1'b1;
          end
        end
      end
    end
  end

  assign offset = word_q[WordOffsetFlags][15:12];
  assign flags = word_q[WordOffsetFlags][7:0];
  assign seq = {word_q[WordSeqHigh], word_q[WordSeqLow]};
  assign ack = {word_q[WordAckHigh], word_q[WordAckLow]};

  // layout from the data offset
  logic [3:0] offset_floor;
  logic [PayPosW-1:0] decision_pos;
  logic [2:0] pay_lane;
  logic [15:0] headers_length;

  assign offset_floor = (offset < MinOffset) ? MinOffset : offset;
  assign decision_pos = PayPosW'(tcp_start_i) + PayPosW'({offset_floor, 2'b00});
  assign pay_lane = tcp_start_i[2:0] + {offset[0], 2'b00};
  assign headers_length = {10'd0, ihl_i, 2'b00} + {10'd0, offset, 2'b00};

  assign offset_valid_o = offset_valid_q;
  assign decision_beat_o = BeatW'(decision_pos >> 3);
  assign pay_start_o = pay_lane;
  assign header_ok_o = (offset >= MinOffset) && (headers_length <= total_length_i);
  assign nonempty_o = headers_length < total_length_i;

  // session match and admission in the decision cycle
  logic in_order;
  logic [15:0] seg_length;
  logic [31:0] behind;
  logic [16:0] seg_end;
  logic trimmed;
  logic trim_pay;

  assign tuple_ok_o = session_i.enable
                   && {word_q[WordSrcIpHigh], word_q[WordSrcIpLow]} == session_i.remote_ip
                   && {word_q[WordDstIpHigh], word_q[WordDstIpLow]} == session_i.local_ip
                   && word_q[WordSrcPort] == session_i.remote_port
                   && word_q[WordDstPort] == session_i.local_port;
  assign in_order = seq == session_i.expected;
  assign admit_o = (in_order || trim_pay) && !session_i.halted && !flags[FlagRst]
                && !flags[FlagSyn];

  // a segment that starts below the pointer and ends above it, the fin counting as its last
  assign seg_length = total_length_i - headers_length;
  assign behind = session_i.expected - seq;
  assign seg_end = {1'b0, seg_length} + 17'(flags[FlagFin]);
  assign trimmed = (behind[31:16] == '0) && (behind[15:0] != '0) && ({1'b0, behind[15:0]} < seg_end);
  assign trim_pay = trimmed && (behind[15:0] < seg_length);

  // segment header to the session
  seg_hdr_t segment_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q <= '0;
    end else begin
      segment_q.valid <= segment_i;
      if (segment_i) begin
        segment_q.in_order <= in_order;
        segment_q.trimmed <= trimmed;
        segment_q.skip <= trimmed ? behind[15:0] : '0;
        segment_q.halted <= session_i.halted;
        segment_q.frame_id <= frame_id_i;
        segment_q.stamp <= stamp_i;
        segment_q.seq <= seq;
        segment_q.ack <= ack;
        segment_q.flags <= flags;
        segment_q.length <= seg_length;
      end
    end
  end

  assign segment_o = segment_q;

  // checksum over the segment bytes of each beat
  logic [BeatW-1:0] start_beat;
  logic [7:0] lane_in;
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] sum_d;

  assign start_beat = BeatW'(tcp_start_i[HdrPosW-1:3]);

  always_comb begin
    logic from_start;
    logic to_end;
    for (int lane = 0; lane < 8; lane++) begin
      from_start = (beat_index_i > start_beat)
                || (beat_index_i == start_beat && 3'(lane) >= tcp_start_i[2:0]);
      to_end = (beat_index_i < last_beat_i)
            || (beat_index_i == last_beat_i && 3'(lane) <= last_lane_i);
      lane_in[lane] = (beat_index_i >= BeatW'(FirstTcpBeat)) && from_start && to_end;
    end
  end

  always_comb begin
    logic [63:0] masked;
    logic [BeatSumW-1:0] beat_sum;
    for (int lane = 0; lane < 8; lane++) begin
      masked[8*lane+:8] = lane_in[lane] ? data_i[8*lane+:8] : 8'd0;
    end
    beat_sum = '0;
    for (int slot = 0; slot < 4; slot++) begin
      beat_sum = beat_sum + BeatSumW'(word_at(masked, 2'(slot)));
    end
    sum_d = (sof_i ? '0 : sum_q) + SumW'(beat_sum);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (beat_i) begin
      sum_q <= sum_d;
    end
  end

  // pseudo header, settled long before the check
  logic [PseudoW-1:0] pseudo_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pseudo_q <= '0;
    end else begin
      pseudo_q <= PseudoW'(word_q[WordSrcIpHigh]) + PseudoW'(word_q[WordSrcIpLow])
                + PseudoW'(word_q[WordDstIpHigh]) + PseudoW'(word_q[WordDstIpLow])
                + PseudoW'(ProtoTcpWord) + PseudoW'(total_length_i - {10'd0, ihl_i, 2'b00});
    end
  end

  // check at the later of the decision and the last segment byte
  logic last_now;
  logic last_done;
  logic last_seen_q;
  logic open_q;
  logic check_now;

  assign last_now = examined_i && (beat_index_i >= BeatW'(FirstLastBeat))
                 && (beat_index_i == last_beat_i);
  assign last_done = last_seen_q || last_now;
  assign check_now = (segment_i && (last_done || eof_i))
                  || (open_q && beat_i && !sof_i && (last_now || eof_i));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q <= 1'b0;
      open_q <= 1'b0;
    end else if (beat_i) begin
      last_seen_q <= !sof_i && last_done;
      if (check_now || sof_i) begin
        open_q <= 1'b0;
      end else if (segment_i) begin
        open_q <= 1'b1;
      end
    end
  end

  // two stages of sum and fold
  logic check1_q;
  logic cut1_q;
  logic [FrameIdW-1:0] id1_q;
  logic check2_q;
  logic cut2_q;
  logic [FrameIdW-1:0] id2_q;
  logic [TotalW-1:0] total2_q;
  logic [FoldW-1:0] fold;
  logic sum_ok;
  flag_t flag_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_q <= 1'b0;
      cut1_q <= 1'b0;
      id1_q <= '0;
      check2_q <= 1'b0;
      cut2_q <= 1'b0;
      id2_q <= '0;
      total2_q <= '0;
      flag_q <= '0;
    end else begin
      check1_q <= check_now;
      cut1_q <= !last_done;
      id1_q <= frame_id_i;
      check2_q <= check1_q;
      cut2_q <= cut1_q;
      id2_q <= id1_q;
      total2_q <= TotalW'(sum_q) + TotalW'(pseudo_q);
      flag_q.valid <= check2_q && (cut2_q || !sum_ok);
      flag_q.frame_id <= check2_q ? id2_q : '0;
    end
  end

  // a non-zero multiple of 0xFFFF folds to 0xFFFF
  assign fold   = FoldW'(total2_q[15:0]) + FoldW'(total2_q[TotalW-1:16]);
  assign sum_ok = (fold == 18'h0FFFF) || (fold == 18'h1FFFE) || (fold == 18'h2FFFD);

  assign flag_o = flag_q;

  // assertions
  a_check_after_offset :
  assert property (@(posedge clk) disable iff (!rst_ni) segment_i |-> offset_valid_q)
  else $error("session segment before its data offset");

  a_one_check :
  assert property (@(posedge clk) disable iff (!rst_ni) check_now |-> segment_i || open_q)
  else $error("tcp check outside a session segment");

  a_flag_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) flag_o.valid |=> !flag_o.valid)
  else $error("tcp flag longer than one cycle");

endmodule
