module lpt_hdr_walk
  import lpt_pkg::*;
  import lpt_hdr_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter type layout_t = lpt_hdr_pkg::hdr_layout_t,
    parameter type check_t = lpt_hdr_pkg::hdr_check_t
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                beat_i,
    input  logic                sof_i,
    input  logic    [     63:0] data_i,
    input  logic    [BeatW-1:0] beat_index_i,
    output layout_t             layout_o,
    output check_t              check_o
);

  localparam int unsigned SumW = 21;
  localparam bit TcpOnly = Port == OrderPort1;
  localparam bit TcpPort = (Port == FutPort) || TcpOnly;

  localparam logic [15:0] TypeIpv4 = 16'h0800;
  localparam logic [15:0] TypeVlan = 16'h8100;
  localparam logic [15:0] TypeQinq = 16'h88A8;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam int unsigned EthHeaderLength = 14;
  localparam int unsigned UdpHeaderLength = 8;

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

  // layout registers
  logic tag1_q;
  logic tag2_q;
  logic [3:0] ihl_q;
  logic [15:0] total_length_q;
  logic [AddrW-1:0] dest_addr_q;
  logic tcp_q;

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

    type0_tag = is_tag(word_at(data_i, 4));
    type1_tag = is_tag(word_at(data_i, 0));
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
    ihl_now = data_i[51:48];
    length_now = word_at(data_i, 0);
    ihl_for_length = ihl_q;

    case (beat_index_i)
      BeatW'(1): begin
        if (!type0_tag) begin
          fail_ethertype = word_at(data_i, 4) != TypeIpv4;
          version_ihl = data_i[55:48];
          fail_ip_header = (version_ihl[7:4] != 4'd4) || (version_ihl[3:0] < 4'd5);
          capture_ihl = 1'b1;
          ihl_now = version_ihl[3:0];
        end
      end
      BeatW'(2): begin
        if (!tag1_q) begin
          length_now = word_at(data_i, 0);
          capture_length = 1'b1;
          fail_length = length_now < ({10'd0, ihl_for_length, 2'b00} + 16'(UdpHeaderLength));
          fail_fragment = fragmented(word_at(data_i, 4));
          protocol = data_i[63:56];
          capture_protocol = 1'b1;
        end else if (!type1_tag) begin
          fail_ethertype = word_at(data_i, 0) != TypeIpv4;
          version_ihl = data_i[23:16];
          fail_ip_header = (version_ihl[7:4] != 4'd4) || (version_ihl[3:0] < 4'd5);
          capture_ihl = 1'b1;
          ihl_now = version_ihl[3:0];
          ihl_for_length = version_ihl[3:0];
          length_now = word_at(data_i, 4);
          capture_length = 1'b1;
          fail_length = length_now < ({10'd0, ihl_for_length, 2'b00} + 16'(UdpHeaderLength));
        end else begin
          fail_ethertype = word_at(data_i, 4) != TypeIpv4;
          version_ihl = data_i[55:48];
          fail_ip_header = (version_ihl[7:4] != 4'd4) || (version_ihl[3:0] < 4'd5);
          capture_ihl = 1'b1;
          ihl_now = version_ihl[3:0];
        end
      end
      BeatW'(3): begin
        if (tag1_q && !tag2_q) begin
          fail_fragment = fragmented(word_at(data_i, 0));
          protocol = data_i[31:24];
          capture_protocol = 1'b1;
        end else if (tag2_q) begin
          length_now = word_at(data_i, 0);
          capture_length = 1'b1;
          fail_length = length_now < ({10'd0, ihl_for_length, 2'b00} + 16'(UdpHeaderLength));
          fail_fragment = fragmented(word_at(data_i, 4));
          protocol = data_i[63:56];
          capture_protocol = 1'b1;
        end
      end
      default: ;
    endcase

    tcp_now = TcpPort && (protocol == ProtoTcp);
    if (TcpOnly) begin
      fail_protocol = capture_protocol && !tcp_now;
    end else begin
      fail_protocol = (protocol != ProtoUdp) && !tcp_now;
    end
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
      position = {beat_index_i, 3'(2 * slot)};
      case (beat_index_i)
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

    sum_d = sof_i ? '0 : sum_q;
    for (int slot = 0; slot < 4; slot++) begin
      if (word_in_header[slot]) begin
        sum_d = sum_d + SumW'(word_at(data_i, 2 * slot));
      end
    end
  end

  assign fold_first  = {1'b0, sum_q[15:0]} + 17'(sum_q[SumW-1:16]);
  assign fold_second = fold_first[15:0] + 16'(fold_first[16]);
  assign checksum_ok = fold_second == 16'hFFFF;

  // layout capture
  always_ff @(posedge clk) begin
    if (beat_i && sof_i) begin
      dest_addr_q <= {
        data_i[7:0], data_i[15:8], data_i[23:16], data_i[31:24], data_i[39:32], data_i[47:40]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= 1'b0;
      tag2_q <= 1'b0;
      ihl_q <= '0;
      total_length_q <= '0;
      sum_q <= '0;
      tcp_q <= 1'b0;
    end else begin
      if (beat_i && sof_i) begin
        tcp_q <= 1'b0;
      end else if (beat_i && capture_protocol) begin
        tcp_q <= tcp_now;
      end
      if (beat_i && beat_index_i == BeatW'(1)) begin
        tag1_q <= type0_tag;
        tag2_q <= 1'b0;
      end
      if (beat_i && beat_index_i == BeatW'(2)) begin
        tag2_q <= tag1_q && type1_tag;
      end
      if (beat_i && capture_ihl) begin
        ihl_q <= ihl_now;
      end
      if (beat_i && capture_length) begin
        total_length_q <= length_now;
      end
      if (beat_i) begin
        sum_q <= sum_d;
      end
    end
  end

  assign layout_o.dest_addr = dest_addr_q;
  assign layout_o.ihl = ihl_q;
  assign layout_o.total_length = total_length_q;
  assign layout_o.ip_start = ip_start;
  assign layout_o.udp_start = udp_start_q;
  assign layout_o.port_beat = port_beat_q;
  assign layout_o.port_high = port_high_q;
  assign layout_o.first_beat = first_beat_q;
  assign layout_o.pay_start = pay_start_q;
  assign layout_o.last_beat = last_beat_q;
  assign layout_o.pay_end = pay_end_q;
  assign layout_o.udp_expect = udp_expect_q;
  assign layout_o.nonempty = nonempty_q;

  assign check_o.fail = header_fail;
  assign check_o.cause = header_class;
  assign check_o.tcp = tcp_q;
  assign check_o.checksum_ok = checksum_ok;

  // assertions
  a_tags_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) tag2_q |-> tag1_q)
  else $error("second tag without a first");

  a_ihl_captured :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_i && capture_ihl && !header_fail |-> ihl_now >= 4'd5)
  else $error("header length below five words passed the check");

  if (TcpOnly) begin : gen_tcp_only_checks
    a_tcp_only :
    assert property (@(posedge clk) disable iff (!rst_ni)
      beat_i && capture_protocol && !header_fail |-> tcp_now)
    else $error("frame other than tcp passed the protocol check of port 3");
  end

endmodule
