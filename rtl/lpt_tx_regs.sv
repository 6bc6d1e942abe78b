module lpt_tx_regs
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t,
    localparam int unsigned NumFields = 10,
    localparam int unsigned HostFields = 5,
    localparam int unsigned TemplateWords = 16,
    localparam int unsigned HostWords = 32
) (
    input  logic clk,
    input  logic rst_ni,
    input  req_t reg_req_i,
    output rsp_t reg_rsp_o,

    // configuration
    output logic [TemplateWords-1:0][       63:0] template_o,
    output logic [              7:0]              template_len_o,
    output logic [             10:0]              max_frame_len_o,
    output logic [             15:0]              ip_base_o,
    output logic [             15:0]              tcp_base_o,
    output logic [    NumFields-1:0][        6:0] field_offset_o,
    output logic [    NumFields-1:0]              field_enable_o,
    output logic [ MaxContracts-1:0][InstIdW-1:0] instrument_o,

    // host frame
    output logic [ HostWords-1:0][63:0] host_words_o,
    output logic [           8:0]       host_len_o,
    output logic                        host_patch_o,
    output logic                        host_invert_o,
    output logic [          15:0]       host_ip_base_o,
    output logic [          15:0]       host_tcp_base_o,
    output logic [HostFields-1:0][ 7:0] host_offset_o,
    output logic [HostFields-1:0]       host_enable_o,
    output logic                        host_pending_o,
    input  logic                        host_start_i,
    input  logic                        host_end_i,

    // session
    output logic [15:0] ip_id_o,
    output logic [31:0] send_ptr_o,
    input  logic [31:0] rcv_ptr_i,
    input  logic        ip_id_step_i,
    input  logic        send_advance_i,
    input  logic        send_host_i,

    // counts and status
    input logic       count_sent_i,
    input logic       count_poisoned_i,
    input logic       count_purged_i,
    input logic       count_fail_purged_i,
    input logic       count_fail_poisoned_i,
    input logic       count_missing_i,
    input logic [7:0] pad_beats_i,
    input logic [2:0] queue_count_i,
    input logic       busy_i
);

  localparam int unsigned WordAddrW = 12;
  localparam int unsigned TemplateRegs = 2 * TemplateWords;
  localparam logic [7:0] MinTemplateLen = 8'd60;
  localparam logic [7:0] MaxTemplateLen = 8'd128;
  localparam logic [8:0] MinHostLen = 9'd60;
  localparam logic [8:0] MaxHostLen = 9'd256;
  localparam int unsigned HostRegs = 2 * HostWords;

  // word addresses (byte offset / 4)
  localparam logic [WordAddrW-1:0] AddrStatus = 12'h000;
  localparam logic [WordAddrW-1:0] AddrTemplateLen = 12'h001;
  localparam logic [WordAddrW-1:0] AddrMaxFrameLen = 12'h002;
  localparam logic [WordAddrW-1:0] AddrPayloadLen = 12'h003;
  localparam logic [WordAddrW-1:0] AddrIpId = 12'h004;
  localparam logic [WordAddrW-1:0] AddrSendPtr = 12'h005;
  localparam logic [WordAddrW-1:0] AddrRecvPtr = 12'h006;
  localparam logic [WordAddrW-1:0] AddrIpBase = 12'h007;
  localparam logic [WordAddrW-1:0] AddrTcpBase = 12'h008;
  localparam logic [WordAddrW-1:0] AddrHostSend = 12'h009;
  localparam logic [WordAddrW-1:0] AddrHostCtrl = 12'h00A;
  localparam logic [WordAddrW-1:0] AddrHostLen = 12'h00B;
  localparam logic [WordAddrW-1:0] AddrHostStatus = 12'h00C;
  localparam logic [WordAddrW-1:0] AddrHostPayloadLen = 12'h00D;
  localparam logic [WordAddrW-1:0] AddrHostIpBase = 12'h00E;
  localparam logic [WordAddrW-1:0] AddrHostTcpBase = 12'h00F;
  localparam logic [WordAddrW-1:0] AddrFieldBase = 12'h010;
  localparam logic [WordAddrW-1:0] AddrInstBase = 12'h020;
  localparam logic [WordAddrW-1:0] AddrHostFieldBase = 12'h028;
  localparam logic [WordAddrW-1:0] AddrSent = 12'h030;
  localparam logic [WordAddrW-1:0] AddrPoisoned = 12'h031;
  localparam logic [WordAddrW-1:0] AddrPurged = 12'h032;
  localparam logic [WordAddrW-1:0] AddrPadBeats = 12'h033;
  localparam logic [WordAddrW-1:0] AddrMissing = 12'h034;
  localparam logic [WordAddrW-1:0] AddrHostSent = 12'h035;
  localparam logic [WordAddrW-1:0] AddrFailPurged = 12'h036;
  localparam logic [WordAddrW-1:0] AddrFailPoisoned = 12'h037;
  localparam logic [WordAddrW-1:0] AddrTemplateBase = 12'h040;
  localparam logic [WordAddrW-1:0] AddrHostBufBase = 12'h080;

  logic [TemplateRegs-1:0][31:0] template_q;
  logic [7:0] template_len_q;
  logic [10:0] max_frame_len_q;
  logic [15:0] payload_len_q;
  logic [15:0] ip_base_q;
  logic [15:0] tcp_base_q;
  logic [NumFields-1:0][6:0] field_offset_q;
  logic [NumFields-1:0] field_enable_q;
  logic [Cfg.NumContracts-1:0][InstIdW-1:0] instrument_q;
  logic [15:0] ip_id_q;
  logic [31:0] send_ptr_q;
  logic [HostRegs-1:0][31:0] host_buf_q;
  logic [8:0] host_len_q;
  logic host_patch_q;
  logic host_invert_q;
  logic [15:0] host_payload_len_q;
  logic [15:0] host_ip_base_q;
  logic [15:0] host_tcp_base_q;
  logic [HostFields-1:0][7:0] host_offset_q;
  logic [HostFields-1:0] host_enable_q;
  logic host_pending_q;
  logic host_busy_q;
  logic [31:0] host_sent_q;
  logic [31:0] sent_q;
  logic [31:0] poisoned_q;
  logic [31:0] purged_q;
  logic [31:0] pad_beats_q;
  logic [31:0] missing_q;
  logic [31:0] fail_purged_q;
  logic [31:0] fail_poisoned_q;

  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;

  logic [WordAddrW-1:0] word_addr;
  logic hit;
  logic host_reg;
  logic refused;
  logic [31:0] rdata;
  logic write_now;
  logic [7:0] written_len;
  logic [8:0] written_host_len;
  logic host_send;

  assign word_addr = reg_req_i.addr[13:2];

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] wdata,
                                        logic [3:0] wstrb);
    logic [31:0] result;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      result[8*byte_index+:8] = wstrb[byte_index] ? wdata[8*byte_index+:8]
                                                  : old_value[8*byte_index+:8];
    end
    return result;
  endfunction

  // read decode
  always_comb begin
    hit = 1'b1;
    host_reg = 1'b0;
    rdata = '0;
    unique case (word_addr)
      AddrStatus: begin
        rdata[2:0] = queue_count_i;
        rdata[8]   = busy_i;
      end
      AddrTemplateLen: rdata[7:0] = template_len_q;
      AddrMaxFrameLen: rdata[10:0] = max_frame_len_q;
      AddrPayloadLen: rdata[15:0] = payload_len_q;
      AddrIpId: rdata[15:0] = ip_id_q;
      AddrSendPtr: rdata = send_ptr_q;
      AddrRecvPtr: rdata = rcv_ptr_i;
      AddrIpBase: rdata[15:0] = ip_base_q;
      AddrTcpBase: rdata[15:0] = tcp_base_q;
      AddrHostSend: host_reg = 1'b1;
      AddrHostCtrl: begin
        host_reg = 1'b1;
        rdata[0] = host_patch_q;
        rdata[1] = host_invert_q;
      end
      AddrHostLen: begin
        host_reg   = 1'b1;
        rdata[8:0] = host_len_q;
      end
      AddrHostStatus: begin
        rdata[0] = host_pending_q;
        rdata[1] = host_busy_q;
      end
      AddrHostPayloadLen: begin
        host_reg = 1'b1;
        rdata[15:0] = host_payload_len_q;
      end
      AddrHostIpBase: begin
        host_reg = 1'b1;
        rdata[15:0] = host_ip_base_q;
      end
      AddrHostTcpBase: begin
        host_reg = 1'b1;
        rdata[15:0] = host_tcp_base_q;
      end
      AddrHostSent: rdata = host_sent_q;
      AddrSent: rdata = sent_q;
      AddrPoisoned: rdata = poisoned_q;
      AddrPurged: rdata = purged_q;
      AddrPadBeats: rdata = pad_beats_q;
      AddrMissing: rdata = missing_q;
      AddrFailPurged: rdata = fail_purged_q;
      AddrFailPoisoned: rdata = fail_poisoned_q;
      default: begin
        hit = 1'b0;
        for (int field = 0; field < NumFields; field++) begin
          if (word_addr == AddrFieldBase + WordAddrW'(field)) begin
            hit = 1'b1;
            rdata[6:0] = field_offset_q[field];
            rdata[8] = field_enable_q[field];
          end
        end
        for (int contract = 0; contract < int'(Cfg.NumContracts); contract++) begin
          if (word_addr == AddrInstBase + WordAddrW'(contract)) begin
            hit   = 1'b1;
            rdata = instrument_q[contract];
          end
        end
        for (int word = 0; word < TemplateRegs; word++) begin
          if (word_addr == AddrTemplateBase + WordAddrW'(word)) begin
            hit   = 1'b1;
            rdata = template_q[word];
          end
        end
        for (int field = 0; field < HostFields; field++) begin
          if (word_addr == AddrHostFieldBase + WordAddrW'(field)) begin
            hit = 1'b1;
            host_reg = 1'b1;
            rdata[7:0] = host_offset_q[field];
            rdata[8] = host_enable_q[field];
          end
        end
        for (int word = 0; word < HostRegs; word++) begin
          if (word_addr == AddrHostBufBase + WordAddrW'(word)) begin
            hit = 1'b1;
            host_reg = 1'b1;
            rdata = host_buf_q[word];
          end
        end
      end
    endcase
  end

  // host frame registers hold still from the send command to the frame end
  assign refused = reg_req_i.write && host_reg && host_busy_q;

  // acknowledge in the cycle after the request, write in the ack cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= reg_req_i.valid && !ack_q;
      err_q   <= reg_req_i.valid && !ack_q && (!hit || refused);
      rdata_q <= (reg_req_i.valid && !ack_q && !reg_req_i.write) ? rdata : '0;
    end
  end

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.ack = ack_q;
    reg_rsp_o.err = err_q;
    reg_rsp_o.rdata = rdata_q;
  end

  assign write_now = ack_q && !err_q && reg_req_i.valid && reg_req_i.write;
  assign written_len = 8'(merge({24'd0, template_len_q}, reg_req_i.wdata, reg_req_i.wstrb));
  assign written_host_len = 9'(merge({23'd0, host_len_q}, reg_req_i.wdata, reg_req_i.wstrb));
  assign host_send = write_now && (word_addr == AddrHostSend) && reg_req_i.wstrb[0] &&
      reg_req_i.wdata[0];

  // configuration registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      template_q <= '0;
      template_len_q <= MinTemplateLen;
      max_frame_len_q <= 11'd1518;
      payload_len_q <= '0;
      ip_base_q <= '0;
      tcp_base_q <= '0;
      field_offset_q <= '0;
      field_enable_q <= '0;
      instrument_q <= '0;
    end else if (write_now) begin
      unique case (word_addr)
        AddrTemplateLen: begin
          if (written_len < MinTemplateLen) begin
            template_len_q <= MinTemplateLen;
          end else if (written_len > MaxTemplateLen) begin
            template_len_q <= MaxTemplateLen;
          end else begin
            template_len_q <= written_len;
          end
        end
        AddrMaxFrameLen: begin
          max_frame_len_q <= 11'(merge({21'd0, max_frame_len_q}, reg_req_i.wdata, reg_req_i.wstrb));
        end
        AddrPayloadLen: begin
          payload_len_q <= 16'(merge({16'd0, payload_len_q}, reg_req_i.wdata, reg_req_i.wstrb));
        end
        AddrIpBase: ip_base_q <= 16'(merge({16'd0, ip_base_q}, reg_req_i.wdata, reg_req_i.wstrb));
        AddrTcpBase:
        tcp_base_q <= 16'(merge({16'd0, tcp_base_q}, reg_req_i.wdata, reg_req_i.wstrb));
        default: begin
          for (int field = 0; field < NumFields; field++) begin
            if (word_addr == AddrFieldBase + WordAddrW'(field)) begin
              if (reg_req_i.wstrb[0]) begin
                field_offset_q[field] <= reg_req_i.wdata[6:0];
              end
              if (reg_req_i.wstrb[1]) begin
                field_enable_q[field] <= reg_req_i.wdata[8];
              end
            end
          end
          for (int contract = 0; contract < int'(Cfg.NumContracts); contract++) begin
            if (word_addr == AddrInstBase + WordAddrW'(contract)) begin
              instrument_q[contract] <=
                  merge(instrument_q[contract], reg_req_i.wdata, reg_req_i.wstrb);
            end
          end
          for (int word = 0; word < TemplateRegs; word++) begin
            if (word_addr == AddrTemplateBase + WordAddrW'(word)) begin
              template_q[word] <= merge(template_q[word], reg_req_i.wdata, reg_req_i.wstrb);
            end
          end
        end
      endcase
    end
  end

  // host frame buffer and its settings
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_buf_q <= '0;
      host_len_q <= MinHostLen;
      host_patch_q <= 1'b0;
      host_invert_q <= 1'b0;
      host_payload_len_q <= '0;
      host_ip_base_q <= '0;
      host_tcp_base_q <= '0;
      host_offset_q <= '0;
      host_enable_q <= '0;
    end else if (write_now) begin
      unique case (word_addr)
        AddrHostCtrl: begin
          if (reg_req_i.wstrb[0]) begin
            host_patch_q  <= reg_req_i.wdata[0];
            host_invert_q <= reg_req_i.wdata[1];
          end
        end
        AddrHostLen: begin
          if (written_host_len < MinHostLen) begin
            host_len_q <= MinHostLen;
          end else if (written_host_len > MaxHostLen) begin
            host_len_q <= MaxHostLen;
          end else begin
            host_len_q <= written_host_len;
          end
        end
        AddrHostPayloadLen: begin
          host_payload_len_q <=
              16'(merge({16'd0, host_payload_len_q}, reg_req_i.wdata, reg_req_i.wstrb));
        end
        AddrHostIpBase: begin
          host_ip_base_q <= 16'(merge({16'd0, host_ip_base_q}, reg_req_i.wdata, reg_req_i.wstrb));
        end
        AddrHostTcpBase: begin
          host_tcp_base_q <= 16'(merge({16'd0, host_tcp_base_q}, reg_req_i.wdata, reg_req_i.wstrb));
        end
        default: begin
          for (int field = 0; field < HostFields; field++) begin
            if (word_addr == AddrHostFieldBase + WordAddrW'(field)) begin
              if (reg_req_i.wstrb[0]) begin
                host_offset_q[field] <= reg_req_i.wdata[7:0];
              end
              if (reg_req_i.wstrb[1]) begin
                host_enable_q[field] <= reg_req_i.wdata[8];
              end
            end
          end
          for (int word = 0; word < HostRegs; word++) begin
            if (word_addr == AddrHostBufBase + WordAddrW'(word)) begin
              host_buf_q[word] <= merge(host_buf_q[word], reg_req_i.wdata, reg_req_i.wstrb);
            end
          end
        end
      endcase
    end
  end

  // host frame state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
      host_busy_q <= 1'b0;
    end else begin
      if (host_send) begin
        host_pending_q <= 1'b1;
        host_busy_q <= 1'b1;
      end
      if (host_start_i) begin
        host_pending_q <= 1'b0;
      end
      if (host_end_i) begin
        host_busy_q <= 1'b0;
      end
    end
  end

  // session values, a host write wins over the hardware update
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_id_q <= '0;
      send_ptr_q <= '0;
    end else begin
      if (write_now && word_addr == AddrIpId) begin
        ip_id_q <= 16'(merge({16'd0, ip_id_q}, reg_req_i.wdata, reg_req_i.wstrb));
      end else if (ip_id_step_i) begin
        ip_id_q <= ip_id_q + 16'd1;
      end
      if (write_now && word_addr == AddrSendPtr) begin
        send_ptr_q <= merge(send_ptr_q, reg_req_i.wdata, reg_req_i.wstrb);
      end else if (send_advance_i) begin
        send_ptr_q <= send_ptr_q + {16'd0, send_host_i ? host_payload_len_q : payload_len_q};
      end
    end
  end

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      poisoned_q <= '0;
      purged_q <= '0;
      pad_beats_q <= '0;
      missing_q <= '0;
      host_sent_q <= '0;
      fail_purged_q <= '0;
      fail_poisoned_q <= '0;
    end else begin
      if (count_sent_i) begin
        sent_q <= sent_q + 32'd1;
        pad_beats_q <= pad_beats_q + {24'd0, pad_beats_i};
      end
      if (count_poisoned_i) begin
        poisoned_q <= poisoned_q + 32'd1;
      end
      if (count_purged_i) begin
        purged_q <= purged_q + 32'd1;
      end
      if (count_missing_i) begin
        missing_q <= missing_q + 32'd1;
      end
      if (host_end_i) begin
        host_sent_q <= host_sent_q + 32'd1;
      end
      if (count_fail_purged_i) begin
        fail_purged_q <= fail_purged_q + 32'd1;
      end
      if (count_fail_poisoned_i) begin
        fail_poisoned_q <= fail_poisoned_q + 32'd1;
      end
    end
  end

  // outputs
  for (genvar word = 0; word < TemplateWords; word++) begin : gen_template
    assign template_o[word] = {template_q[2*word+1], template_q[2*word]};
  end

  for (genvar word = 0; word < HostWords; word++) begin : gen_host_words
    assign host_words_o[word] = {host_buf_q[2*word+1], host_buf_q[2*word]};
  end

  for (genvar contract = 0; contract < MaxContracts; contract++) begin : gen_instrument
    if (contract < Cfg.NumContracts) begin : gen_present
      assign instrument_o[contract] = instrument_q[contract];
    end else begin : gen_absent
      assign instrument_o[contract] = '0;
    end
  end

  assign template_len_o = template_len_q;
  assign max_frame_len_o = max_frame_len_q;
  assign ip_base_o = ip_base_q;
  assign tcp_base_o = tcp_base_q;
  assign field_offset_o = field_offset_q;
  assign field_enable_o = field_enable_q;
  assign ip_id_o = ip_id_q;
  assign send_ptr_o = send_ptr_q;
  assign host_len_o = host_len_q;
  assign host_patch_o = host_patch_q;
  assign host_invert_o = host_invert_q;
  assign host_ip_base_o = host_ip_base_q;
  assign host_tcp_base_o = host_tcp_base_q;
  assign host_offset_o = host_offset_q;
  assign host_enable_o = host_enable_q;
  assign host_pending_o = host_pending_q;

  a_single_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) ack_q |=> !ack_q)
  else $error("register ack held for two cycles");
  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) err_q |-> ack_q)
  else $error("register err without ack");
  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    template_len_q >= MinTemplateLen && template_len_q <= MaxTemplateLen)
  else $error("template length out of range");
  a_host_len_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    host_len_q >= MinHostLen && host_len_q <= MaxHostLen)
  else $error("host frame length out of range");
  a_host_pending_busy :
  assert property (@(posedge clk) disable iff (!rst_ni) host_pending_q |-> host_busy_q)
  else $error("host frame pending without busy");
  a_host_send_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) host_send |-> !host_busy_q)
  else $error("host frame send accepted while busy");
  a_host_start_pending :
  assert property (@(posedge clk) disable iff (!rst_ni) host_start_i |-> host_pending_q)
  else $error("host frame started without a send command");
  a_host_end_busy :
  assert property (@(posedge clk) disable iff (!rst_ni) host_end_i |-> host_busy_q && !host_pending_q)
  else $error("host frame ended without being sent");

endmodule
