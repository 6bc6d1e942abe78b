module lpt_hdr_parser
  import lpt_pkg::*;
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

  localparam int unsigned BeatW = 14;
  localparam int unsigned PosW = 17;
  localparam int unsigned HdrPosW = 7;
  localparam int unsigned SumW = 21;
  localparam int unsigned AddrW = 48;
  localparam int unsigned GroupW = $clog2(NumGroups);

  localparam logic [15:0] TypeIpv4 = 16'h0800;
  localparam logic [15:0] TypeVlan = 16'h8100;
  localparam logic [15:0] TypeQinq = 16'h88A8;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam int unsigned EthHeaderLength = 14;
  localparam int unsigned UdpHeaderLength = 8;

  // classification, one counter each after the frame counter
  typedef enum logic [3:0] {
    ClassAccepted = 4'd0,
    ClassEthertype = 4'd1,
    ClassIpHeader = 4'd2,
    ClassLength = 4'd3,
    ClassFragment = 4'd4,
    ClassProtocol = 4'd5,
    ClassTcp = 4'd6,
    ClassChecksum = 4'd7,
    ClassUdpLength = 4'd8,
    ClassGroup = 4'd9,
    ClassShort = 4'd10,
    ClassTcpHeader = 4'd11
  } class_e;
  localparam int unsigned NumClasses = 12;

  typedef enum logic [1:0] {
    FrameIdle = 2'd0,
    FrameHeader = 2'd1,
    FrameAccepted = 2'd2,
    FrameDropped = 2'd3
  } frame_state_e;

  localparam int unsigned CountW = 32;
  localparam logic [13:0] AddrClear = 14'h000;
  localparam logic [13:0] AddrCountBase = 14'h010;
  localparam logic [3:0] AddrGroupRegion = 4'h4;

  function automatic logic [CountW-1:0] count_up(logic [CountW-1:0] count, logic enable);
    return (enable && !(&count)) ? count + 1'b1 : count;
  endfunction

  function automatic logic is_tag(logic [15:0] value);
    return (value == TypeVlan) || (value == TypeQinq);
  endfunction

  function automatic logic [15:0] word_at(logic [63:0] data, int unsigned lane);
    return {data[8*lane+:8], data[8*(lane+1)+:8]};
  endfunction

  // mf and the offset, ignoring df and the reserved bit
  function automatic logic fragmented(logic [15:0] value);
    return (value & 16'h3FFF) != '0;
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

  // layout registers
  logic tag1_q;
  logic tag2_q;
  logic [3:0] ihl_q;
  logic [15:0] total_length_q;
  logic [AddrW-1:0] dest_addr_q;

  // layout derived from the registers, one cycle later
  logic [HdrPosW-1:0] ip_start;
  logic [HdrPosW-1:0] udp_start_q;
  logic [3:0] port_beat_q;
  logic port_high_q;
  logic [3:0] first_beat_q;
  logic [2:0] pay_start_q;
  logic [BeatW-1:0] last_beat_q;
  logic [2:0] pay_end_q;
  logic [15:0] udp_expect_q;
  logic nonempty_q;
  logic [HdrPosW-1:0] udp_start;
  logic [HdrPosW-1:2] port_pos;
  logic [HdrPosW-1:0] pay_pos;
  logic [PosW-1:0] last_pos;

  assign ip_start = tag2_q ? HdrPosW'(EthHeaderLength + 8) :
                    tag1_q ? HdrPosW'(EthHeaderLength + 4) : HdrPosW'(EthHeaderLength);
  assign udp_start = ip_start + {1'b0, ihl_q, 2'b00};
  assign port_pos = (HdrPosW - 2)'((udp_start + HdrPosW'(2)) >> 2);
  assign pay_pos = udp_start + HdrPosW'(UdpHeaderLength);
  assign last_pos = PosW'(ip_start) + PosW'(total_length_q) - 1'b1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      udp_start_q <= '0;
      port_beat_q <= '0;
      port_high_q <= 1'b0;
      first_beat_q <= '0;
      pay_start_q <= '0;
      last_beat_q <= '0;
      pay_end_q <= '0;
      udp_expect_q <= '0;
      nonempty_q <= 1'b0;
    end else begin
      udp_start_q <= udp_start;
      port_beat_q <= port_pos[HdrPosW-1:3];
      port_high_q <= port_pos[2];
      first_beat_q <= pay_pos[HdrPosW-1:3];
      pay_start_q <= pay_pos[2:0];
      last_beat_q <= last_pos[PosW-1:3];
      pay_end_q <= last_pos[2:0];
      udp_expect_q <= total_length_q - {10'd0, ihl_q, 2'b00};
      nonempty_q <= total_length_q > ({10'd0, ihl_q, 2'b00} + 16'(UdpHeaderLength));
    end
  end

  // header checks of beats 1 to 3, first failure in field order
  logic type0_tag;
  logic type1_tag;
  logic header_fail;
  class_e header_class;
  logic capture_ihl;
  logic [3:0] ihl_now;
  logic capture_length;
  logic [15:0] length_now;
  logic capture_protocol;
  logic tcp_now;

  always_comb begin
    logic fail_ethertype;
    logic fail_ip_header;
    logic fail_length;
    logic fail_fragment;
    logic fail_protocol;
    logic [7:0] version_ihl;
    logic [7:0] protocol;
    logic [3:0] ihl_for_length;

    type0_tag = is_tag(word_at(data, 4));
    type1_tag = is_tag(word_at(data, 0));
    fail_ethertype = 1'b0;
    fail_ip_header = 1'b0;
    fail_length = 1'b0;
    fail_fragment = 1'b0;
    fail_protocol = 1'b0;
    version_ihl = '0;
    protocol = ProtoUdp;
    capture_ihl = 1'b0;
    capture_length = 1'b0;
    capture_protocol = 1'b0;
    ihl_now = data[51:48];
    length_now = word_at(data, 0);
    ihl_for_length = ihl_q;

    case (beat_index)
      BeatW'(1): begin
        if (!type0_tag) begin
          fail_ethertype = word_at(data, 4) != TypeIpv4;
          version_ihl = data[55:48];
          fail_ip_header = (version_ihl[7:4] != 4'd4) || (version_ihl[3:0] < 4'd5);
          capture_ihl = 1'b1;
          ihl_now = version_ihl[3:0];
        end
      end
      BeatW'(2): begin
        if (!tag1_q) begin
          length_now = word_at(data, 0);
          capture_length = 1'b1;
          fail_length = length_now < ({10'd0, ihl_for_length, 2'b00} + 16'(UdpHeaderLength));
          fail_fragment = fragmented(word_at(data, 4));
          protocol = data[63:56];
          capture_protocol = 1'b1;
        end else if (!type1_tag) begin
          fail_ethertype = word_at(data, 0) != TypeIpv4;
          version_ihl = data[23:16];
          fail_ip_header = (version_ihl[7:4] != 4'd4) || (version_ihl[3:0] < 4'd5);
          capture_ihl = 1'b1;
          ihl_now = version_ihl[3:0];
          ihl_for_length = version_ihl[3:0];
          length_now = word_at(data, 4);
          capture_length = 1'b1;
          fail_length = length_now < ({10'd0, ihl_for_length, 2'b00} + 16'(UdpHeaderLength));
        end else begin
          fail_ethertype = word_at(data, 4) != TypeIpv4;
          version_ihl = data[55:48];
          fail_ip_header = (version_ihl[7:4] != 4'd4) || (version_ihl[3:0] < 4'd5);
          capture_ihl = 1'b1;
          ihl_now = version_ihl[3:0];
        end
      end
      BeatW'(3): begin
        if (tag1_q && !tag2_q) begin
          fail_fragment = fragmented(word_at(data, 0));
          protocol = data[31:24];
          capture_protocol = 1'b1;
        end else if (tag2_q) begin
          length_now = word_at(data, 0);
          capture_length = 1'b1;
          fail_length = length_now < ({10'd0, ihl_for_length, 2'b00} + 16'(UdpHeaderLength));
          fail_fragment = fragmented(word_at(data, 4));
          protocol = data[63:56];
          capture_protocol = 1'b1;
        end
      end
      default: ;
    endcase

    tcp_now = (Port == FutPort) && (protocol == ProtoTcp);
    fail_protocol = (protocol != ProtoUdp) && !tcp_now;
    header_fail = 1'b1;
    if (fail_ethertype) begin
      header_class = ClassEthertype;
    end else if (fail_ip_header) begin
      header_class = ClassIpHeader;
    end else if (fail_length) begin
      header_class = ClassLength;
    end else if (fail_fragment) begin
      header_class = ClassFragment;
    end else if (fail_protocol) begin
      header_class = ClassProtocol;
    end else begin
      header_fail  = 1'b0;
      header_class = ClassAccepted;
    end
  end

  // checksum, four candidate words per beat
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] sum_d;
  logic [3:0] word_in_header;
  logic [16:0] fold_first;
  logic [15:0] fold_second;
  logic checksum_ok;

  always_comb begin
    logic [PosW-1:0] position;
    for (int slot = 0; slot < 4; slot++) begin
      position = {beat_index, 3'(2 * slot)};
      case (beat_index)
        BeatW'(0): word_in_header[slot] = 1'b0;
        BeatW'(1): word_in_header[slot] = (slot == 3) && !type0_tag;
        BeatW'(2): begin
          if (!tag1_q) begin
            word_in_header[slot] = 1'b1;
          end else if (!type1_tag) begin
            word_in_header[slot] = slot >= 1;
          end else begin
            word_in_header[slot] = slot == 3;
          end
        end
        BeatW'(3): word_in_header[slot] = 1'b1;
        default:   word_in_header[slot] = position < PosW'(udp_start_q);
      endcase
    end

    sum_d = beat_i.sof ? '0 : sum_q;
    for (int slot = 0; slot < 4; slot++) begin
      if (word_in_header[slot]) begin
        sum_d = sum_d + SumW'(word_at(data, 2 * slot));
      end
    end
  end

  assign fold_first  = {1'b0, sum_q[15:0]} + 17'(sum_q[SumW-1:16]);
  assign fold_second = fold_first[15:0] + 16'(fold_first[16]);
  assign checksum_ok = fold_second == 16'hFFFF;

  // group match in the beat of the destination port
  logic group_access;
  logic [GroupW-1:0] group_index;
  logic [1:0] group_word;
  logic [15:0] dest_port_now;
  logic [15:0] udp_length_now;
  logic hit_now;
  logic [ChanW-1:0] channel_now;
  logic port_beat;
  logic hit_q;
  logic [ChanW-1:0] channel_q;
  logic udp_ok_q;
  logic udp_ok_now;
  logic group_write;
  logic [31:0] group_rdata;

  assign dest_port_now = port_high_q ? word_at(data, 4) : word_at(data, 0);
  assign udp_length_now = port_high_q ? word_at(data, 6) : word_at(data, 2);
  assign udp_ok_now = udp_length_now == udp_expect_q;

  lpt_hdr_groups u_groups (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .write_i    (group_write),
      .index_i    (group_index),
      .word_i     (group_word),
      .wdata_i    (reg_req_i.wdata),
      .wstrb_i    (reg_req_i.wstrb),
      .rdata_o    (group_rdata),
      .dest_addr_i(dest_addr_q),
      .dest_port_i(dest_port_now),
      .hit_o      (hit_now),
      .channel_o  (channel_now)
  );

  assign port_beat = examined && (beat_index == BeatW'(port_beat_q));

  // tcp fields, checksum and session match of port 2
  logic tcp_q;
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
      .ip_start_i     (ip_start),
      .tcp_start_i    (udp_start_q),
      .last_beat_i    (last_beat_q),
      .last_lane_i    (pay_end_q),
      .total_length_i (total_length_q),
      .ihl_i          (ihl_q),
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
  class_e decision_class;

  // the layout registers of a new frame settle by beat 4, and beat q is 5 or later
  assign decision_beat = examined && state_q == FrameHeader && (beat_index >= BeatW'(4))
                      && (tcp_q ? (tcp_offset_valid && beat_index == tcp_decision_beat)
                                : (beat_index == BeatW'(first_beat_q)));
  assign group_ok = port_beat ? hit_now : hit_q;
  assign udp_ok = port_beat ? udp_ok_now : udp_ok_q;
  assign channel = port_beat ? channel_now : channel_q;

  always_comb begin
    if (!checksum_ok) begin
      decision_class = ClassChecksum;
    end else if (tcp_q) begin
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
        if (examined && header_fail) begin
          state_d = FrameDropped;
          classify = 1'b1;
          classify_class = header_class;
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

  always_ff @(posedge clk) begin
    if (beat && beat_i.sof) begin
      dest_addr_q <= {data[7:0], data[15:8], data[23:16], data[31:24], data[39:32], data[47:40]};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= 1'b0;
      tag2_q <= 1'b0;
      ihl_q <= '0;
      total_length_q <= '0;
      sum_q <= '0;
      hit_q <= 1'b0;
      channel_q <= '0;
      udp_ok_q <= 1'b0;
      frame_channel_q <= '0;
      tcp_q <= 1'b0;
      frame_pay_q <= 1'b0;
    end else begin
      if (beat && beat_i.sof) begin
        tcp_q <= 1'b0;
      end else if (beat && capture_protocol) begin
        tcp_q <= tcp_now;
      end
      if (beat && beat_index == BeatW'(1)) begin
        tag1_q <= type0_tag;
        tag2_q <= 1'b0;
      end
      if (beat && beat_index == BeatW'(2)) begin
        tag2_q <= tag1_q && type1_tag;
      end
      if (beat && capture_ihl) begin
        ihl_q <= ihl_now;
      end
      if (beat && capture_length) begin
        total_length_q <= length_now;
      end
      if (beat) begin
        sum_q <= sum_d;
      end
      if (port_beat) begin
        hit_q <= hit_now;
        channel_q <= channel_now;
        udp_ok_q <= udp_ok_now;
      end
      if (decision_beat) begin
        frame_channel_q <= channel;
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

  assign decision_accept = decision_beat && header_state && !header_fail && accept_now;
  assign segment_accept = decision_accept && tcp_q;
  assign frame_pay_now = tcp_q ? (tcp_admit && tcp_nonempty) : nonempty_q;
  assign pay_first = decision_accept && frame_pay_now;
  assign pay = pay_first || (examined && state_q == FrameAccepted && !beat_i.sof && frame_pay_q
                          && (beat_index <= last_beat_q));
  assign pay_last = pay && (beat_index == last_beat_q);
  assign pay_start = tcp_q ? tcp_pay_start : pay_start_q;
  assign pay_channel = tcp_q ? '0 : (state_q == FrameAccepted) ? frame_channel_q : channel;

  // output register
  logic out_valid_q;
  logic out_sof_q;
  logic out_eof_q;
  logic [63:0] out_data_q;
  logic [FrameIdW-1:0] out_id_q;
  tod_t out_stamp_q;
  logic [ChanW-1:0] out_channel_q;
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
      out_pay_q <= 1'b0;
      out_pay_first_q <= 1'b0;
      out_pay_start_q <= '0;
      out_pay_last_q <= 1'b0;
      out_pay_end_q <= '0;
    end else begin
      out_valid_q <= beat_i.valid;
      out_sof_q <= beat_i.valid && beat_i.sof;
      out_eof_q <= beat_i.valid && beat_i.eof;
      out_kind_q <= !pay ? PayNone : tcp_q ? PayTcp : PayUdp;
      out_channel_q <= pay ? pay_channel : '0;
      out_pay_q <= pay;
      out_pay_first_q <= pay_first;
      out_pay_start_q <= pay_first ? pay_start : '0;
      out_pay_last_q <= pay_last;
      out_pay_end_q <= pay_last ? pay_end_q : '0;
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
  assign pbeat_o.kind = out_kind_q;
  assign pbeat_o.pay = out_pay_q;
  assign pbeat_o.pay_first = out_pay_first_q;
  assign pbeat_o.pay_start = out_pay_start_q;
  assign pbeat_o.pay_last = out_pay_last_q;
  assign pbeat_o.pay_end = out_pay_end_q;

  // register bus
  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic mapped;
  logic request;
  logic write;
  logic counter_clear;
  logic [13:0] addr;
  logic [CountW-1:0] frame_count_q;
  logic [NumClasses-1:0][CountW-1:0] class_count_q;

  assign addr = {reg_req_i.addr[13:2], 2'b00};
  assign request = reg_req_i.valid && !ack_q;
  assign write = ack_q && reg_req_i.valid && reg_req_i.write;
  assign counter_clear = write && (addr == AddrClear) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
  assign group_access = (addr[13:10] == AddrGroupRegion) && (addr[3:2] != 2'd3);
  assign group_index = addr[9:4];
  assign group_word = addr[3:2];

  always_comb begin
    mapped  = 1'b0;
    rdata_d = '0;
    if (addr == AddrClear) begin
      mapped = 1'b1;
    end else if (addr == AddrCountBase) begin
      mapped  = 1'b1;
      rdata_d = frame_count_q;
    end else if (group_access) begin
      mapped  = 1'b1;
      rdata_d = group_rdata;
    end else begin
      for (int count = 0; count < NumClasses; count++) begin
        if (addr == AddrCountBase + 14'(4 + 4 * count)) begin
          mapped  = 1'b1;
          rdata_d = class_count_q[count];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= request;
      if (request) begin
        err_q   <= !mapped;
        rdata_q <= reg_req_i.write ? '0 : rdata_d;
      end
    end
  end

  assign reg_rsp_o.ack = ack_q;
  assign reg_rsp_o.err = err_q;
  assign reg_rsp_o.rdata = rdata_q;

  assign group_write = write && group_access;

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= '0;
      class_count_q <= '0;
    end else if (counter_clear) begin
      frame_count_q <= '0;
      class_count_q <= '0;
    end else begin
      frame_count_q <= count_up(frame_count_q, beat_i.valid && beat_i.sof);
      for (int count = 0; count < NumClasses; count++) begin
        class_count_q[count] <=
            count_up(class_count_q[count], classify && classify_class == class_e'(count));
      end
    end
  end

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

  a_decision_late :
  assert property (@(posedge clk) disable iff (!rst_ni) decision_beat |-> beat_index >= BeatW'(5))
  else $error("decision before the header checks end");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register ack longer than one cycle");

  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("register ack without a request");

endmodule
