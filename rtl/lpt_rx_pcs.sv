module lpt_rx_pcs
  import lpt_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               ready_i,
    input  logic        [65:0] rx_block_i,
    input  logic               rx_block_valid_i,
    output logic               rx_slip_o,
    output xgmii_t             xgmii_o,
    output pcs_status_t        status_o,
    output event_t             event_o,
    input  req_t               reg_req_i,
    output rsp_t               reg_rsp_o
);

  localparam int unsigned PayloadW = 64;
  localparam int unsigned ScramblerW = 58;
  localparam int unsigned ScramblerTap = 39;
  localparam logic [1:0] SyncData = 2'b10;
  localparam logic [1:0] SyncCtrl = 2'b01;

  localparam int unsigned ShWindow = 64;
  localparam int unsigned ShInvalidMax = 16;
  localparam int unsigned ShCountW = $clog2(ShWindow + 1);
  localparam int unsigned InvalidCountW = $clog2(ShInvalidMax + 1);
  localparam int unsigned SlipWait = 3;
  localparam int unsigned SlipWaitW = 2;

  localparam int unsigned BerThreshold = 97;
  localparam int unsigned BerCountW = 7;
  localparam int unsigned TimerW = 24;
  localparam logic [TimerW-1:0] HiBerTimerReset = 24'd781250;

  localparam int unsigned CountW = 32;
  localparam logic [13:0] AddrClear = 14'h000;
  localparam logic [13:0] AddrStatus = 14'h004;
  localparam logic [13:0] AddrTimer = 14'h008;
  localparam logic [13:0] AddrLockCount = 14'h010;
  localparam logic [13:0] AddrLockLossCount = 14'h014;
  localparam logic [13:0] AddrSlipCount = 14'h018;
  localparam logic [13:0] AddrHiBerCount = 14'h01C;
  localparam logic [13:0] AddrBadShCount = 14'h020;
  localparam logic [13:0] AddrErrorBlockCount = 14'h024;

  // xgmii characters
  localparam logic [7:0] CharIdle = 8'h07;
  localparam logic [7:0] CharLpi = 8'h06;
  localparam logic [7:0] CharStart = 8'hFB;
  localparam logic [7:0] CharTerm = 8'hFD;
  localparam logic [7:0] CharError = 8'hFE;
  localparam logic [7:0] CharSeq = 8'h9C;
  localparam logic [7:0] CharSignal = 8'h5C;

  typedef struct packed {
    logic error;
    logic [7:0] ctrl;
    logic [63:0] data;
  } decoded_t;

  // control code to character, bit 8 flags a valid code
  function automatic logic [8:0] control_char(logic [6:0] code);
    case (code)
      7'h00:   control_char = {1'b1, CharIdle};
      7'h06:   control_char = {1'b1, CharLpi};
      7'h1E:   control_char = {1'b1, CharError};
      7'h2D:   control_char = {1'b1, 8'h1C};
      7'h33:   control_char = {1'b1, 8'h3C};
      7'h4B:   control_char = {1'b1, 8'h7C};
      7'h55:   control_char = {1'b1, 8'hBC};
      7'h66:   control_char = {1'b1, 8'hDC};
      7'h78:   control_char = {1'b1, 8'hF7};
      default: control_char = {1'b0, CharError};
    endcase
  endfunction

  function automatic logic [8:0] ordered_char(logic [3:0] code);
    case (code)
      4'h0: ordered_char = {1'b1, CharSeq};
      4'hF: ordered_char = {1'b1, CharSignal};
      default: ordered_char = {1'b0, CharError};
    endcase
  endfunction

  function automatic decoded_t decode_block(logic [1:0] sync, logic [PayloadW-1:0] payload);
    decoded_t result;
    logic [7:0][8:0] control;
    logic [8:0] ordered_0;
    logic [8:0] ordered_4;
    logic [7:0] codes_valid;
    logic [7:0] block_type;
    int unsigned term_lane;

    for (int lane = 0; lane < 8; lane++) begin
      control[lane] = control_char(payload[8+7*lane+:7]);
      codes_valid[lane] = control[lane][8];
    end
    ordered_0 = ordered_char(payload[35:32]);
    ordered_4 = ordered_char(payload[39:36]);
    block_type = payload[7:0];

    result.error = 1'b0;
    result.ctrl = '0;
    result.data = payload;
    term_lane = 8;

    if (sync == SyncData) begin
      result.error = 1'b0;
    end else if (sync != SyncCtrl) begin
      result.error = 1'b1;
    end else begin
      case (block_type)
        8'h1E: begin
          result.ctrl = 8'hFF;
          for (int lane = 0; lane < 8; lane++) begin
            result.data[8*lane+:8] = control[lane][7:0];
          end
          result.error = !(&codes_valid);
        end
        8'h2D: begin
          result.ctrl = 8'h1F;
          for (int lane = 0; lane < 4; lane++) begin
            result.data[8*lane+:8] = control[lane][7:0];
          end
          result.data[39:32] = ordered_4[7:0];
          result.error = !(&codes_valid[3:0]) || !ordered_4[8];
        end
        8'h55: begin
          result.ctrl = 8'h11;
          result.data[7:0] = ordered_0[7:0];
          result.data[39:32] = ordered_4[7:0];
          result.error = !ordered_0[8] || !ordered_4[8];
        end
        8'h78: begin
          result.ctrl = 8'h01;
          result.data[7:0] = CharStart;
        end
        8'h4B: begin
          result.ctrl = 8'hF1;
          result.data[7:0] = ordered_0[7:0];
          for (int lane = 4; lane < 8; lane++) begin
            result.data[8*lane+:8] = control[lane][7:0];
          end
          result.error = !ordered_0[8] || !(&codes_valid[7:4]);
        end
        8'h87:   term_lane = 0;
        8'h99:   term_lane = 1;
        8'hAA:   term_lane = 2;
        8'hB4:   term_lane = 3;
        8'hCC:   term_lane = 4;
        8'hD2:   term_lane = 5;
        8'hE1:   term_lane = 6;
        8'hFF:   term_lane = 7;
        // 0x33 and 0x66 start in lane 4, which 25GBASE-R never sends
        default: result.error = 1'b1;
      endcase

      if (term_lane < 8) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (lane < term_lane) begin
            result.data[8*lane+:8] = payload[8+8*lane+:8];
          end else if (lane == term_lane) begin
            result.ctrl[lane] = 1'b1;
            result.data[8*lane+:8] = CharTerm;
          end else begin
            result.ctrl[lane] = 1'b1;
            result.data[8*lane+:8] = control[lane][7:0];
            if (!codes_valid[lane]) begin
              result.error = 1'b1;
            end
          end
        end
      end
    end

    if (result.error) begin
      result.ctrl = 8'hFF;
      result.data = {8{CharError}};
    end
    return result;
  endfunction

  function automatic logic [CountW-1:0] count_up(logic [CountW-1:0] count, logic enable);
    return (enable && !(&count)) ? count + 1'b1 : count;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] wdata,
                                               logic [3:0] wstrb);
    logic [31:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = wstrb[byte_index] ? wdata[8*byte_index+:8] : old[8*byte_index+:8];
    end
    return merged;
  endfunction

  // input register
  logic [65:0] block_q;
  logic accept_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= rx_block_valid_i && ready_i;
    end
  end

  always_ff @(posedge clk) begin
    block_q <= rx_block_i;
  end

  // block lock
  logic lock_q;
  logic lock_d;
  logic [ShCountW-1:0] sh_count_q;
  logic [ShCountW-1:0] sh_count_d;
  logic [ShCountW-1:0] sh_count_next;
  logic [InvalidCountW-1:0] invalid_count_q;
  logic [InvalidCountW-1:0] invalid_count_d;
  logic [InvalidCountW-1:0] invalid_count_next;
  logic [SlipWaitW-1:0] slip_wait_q;
  logic [SlipWaitW-1:0] slip_wait_d;
  logic slip_q;
  logic slip_d;
  logic sh_valid;
  logic test;

  assign sh_valid = block_q[1] ^ block_q[0];
  assign test = accept_q && (slip_wait_q == '0);
  assign sh_count_next = sh_count_q + 1'b1;
  assign invalid_count_next = invalid_count_q + InvalidCountW'(!sh_valid);

  always_comb begin
    lock_d = lock_q;
    sh_count_d = sh_count_q;
    invalid_count_d = invalid_count_q;
    slip_d = 1'b0;
    slip_wait_d = (slip_wait_q != '0) ? slip_wait_q - 1'b1 : '0;

    if (test) begin
      sh_count_d = sh_count_next;
      invalid_count_d = invalid_count_next;
      if ((!lock_q && !sh_valid) || (lock_q && invalid_count_next == InvalidCountW'(ShInvalidMax)))
      begin
        lock_d = 1'b0;
        slip_d = 1'b1;
        slip_wait_d = SlipWaitW'(SlipWait);
        sh_count_d = '0;
        invalid_count_d = '0;
      end else if (sh_count_next == ShCountW'(ShWindow)) begin
        lock_d = 1'b1;
        sh_count_d = '0;
        invalid_count_d = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      sh_count_q <= '0;
      invalid_count_q <= '0;
      slip_wait_q <= '0;
      slip_q <= 1'b0;
    end else begin
      lock_q <= lock_d;
      sh_count_q <= sh_count_d;
      invalid_count_q <= invalid_count_d;
      slip_wait_q <= slip_wait_d;
      slip_q <= slip_d;
    end
  end

  assign rx_slip_o = slip_q;

  // hi-ber monitor
  logic [TimerW-1:0] timer_reg_q;
  logic [TimerW-1:0] ber_timer_q;
  logic [TimerW-1:0] ber_timer_d;
  logic [BerCountW-1:0] ber_count_q;
  logic [BerCountW-1:0] ber_count_d;
  logic [BerCountW-1:0] ber_count_next;
  logic hi_ber_q;
  logic hi_ber_d;
  logic window_end;
  logic ber_full;

  assign ber_full = (ber_count_q == BerCountW'(BerThreshold));
  assign ber_count_next = ber_count_q + BerCountW'(test && !sh_valid && !ber_full);
  assign window_end = ({1'b0, ber_timer_q} + 1'b1) >= {1'b0, timer_reg_q};

  always_comb begin
    if (!lock_q || !lock_d) begin
      hi_ber_d = 1'b0;
      ber_count_d = '0;
      ber_timer_d = '0;
    end else if (window_end) begin
      hi_ber_d = (ber_count_next == BerCountW'(BerThreshold));
      ber_count_d = '0;
      ber_timer_d = '0;
    end else begin
      hi_ber_d = hi_ber_q || (ber_count_next == BerCountW'(BerThreshold));
      ber_count_d = ber_count_next;
      ber_timer_d = ber_timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_ber_q <= 1'b0;
      ber_count_q <= '0;
      ber_timer_q <= '0;
    end else begin
      hi_ber_q <= hi_ber_d;
      ber_count_q <= ber_count_d;
      ber_timer_q <= ber_timer_d;
    end
  end

  assign status_o.block_lock = lock_q;
  assign status_o.hi_ber = hi_ber_q;

  // descramble and decode
  logic [ScramblerW-1:0] scrambler_q;
  logic [PayloadW+ScramblerW-1:0] line_bits;
  logic [PayloadW-1:0] payload;
  decoded_t decoded;

  assign line_bits = {block_q[65:2], scrambler_q};

  always_comb begin
    for (int bit_index = 0; bit_index < PayloadW; bit_index++) begin
      payload[bit_index] = line_bits[bit_index+ScramblerW]
                         ^ line_bits[bit_index+ScramblerW-ScramblerTap]
                         ^ line_bits[bit_index];
    end
  end

  assign decoded = decode_block(block_q[1:0], payload);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrambler_q <= '1;
    end else if (accept_q) begin
      scrambler_q <= block_q[65:65-ScramblerW+1];
    end
  end

  // delivery
  logic out_valid_q;
  logic out_error_q;
  logic [7:0] out_ctrl_q;
  logic [63:0] out_data_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= accept_q && lock_q && !hi_ber_q;
    end
  end

  always_ff @(posedge clk) begin
    out_error_q <= decoded.error;
    out_ctrl_q  <= decoded.ctrl;
    out_data_q  <= decoded.data;
  end

  assign xgmii_o.valid = out_valid_q;
  assign xgmii_o.ctrl  = out_ctrl_q;
  assign xgmii_o.data  = out_data_q;

  // events
  logic event_valid_q;
  logic [7:0] event_code_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_code_q  <= '0;
    end else begin
      event_valid_q <= (lock_d != lock_q) || (hi_ber_d && !hi_ber_q);
      if (lock_d && !lock_q) begin
        event_code_q <= EvLinkUp;
      end else if (!lock_d && lock_q) begin
        event_code_q <= EvLinkDown;
      end else begin
        event_code_q <= EvHiBer;
      end
    end
  end

  assign event_o.valid  = event_valid_q;
  assign event_o.code   = event_code_q;
  assign event_o.source = (Port == OrderPort1) ? 8'(EvSrcPcs3) : 8'(EvSrcPcs + Port);
  assign event_o.data   = {46'd0, hi_ber_q, lock_q};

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

  logic [CountW-1:0] lock_count_q;
  logic [CountW-1:0] lock_loss_count_q;
  logic [CountW-1:0] slip_count_q;
  logic [CountW-1:0] hi_ber_count_q;
  logic [CountW-1:0] bad_sh_count_q;
  logic [CountW-1:0] error_block_count_q;

  assign addr = {reg_req_i.addr[13:2], 2'b00};
  assign request = reg_req_i.valid && !ack_q;
  assign write = ack_q && reg_req_i.valid && reg_req_i.write;
  assign counter_clear = write && (addr == AddrClear) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];

  always_comb begin
    mapped  = 1'b1;
    rdata_d = '0;
    case (addr)
      AddrClear: rdata_d = '0;
      AddrStatus: rdata_d = {30'd0, hi_ber_q, lock_q};
      AddrTimer: rdata_d = {8'd0, timer_reg_q};
      AddrLockCount: rdata_d = lock_count_q;
      AddrLockLossCount: rdata_d = lock_loss_count_q;
      AddrSlipCount: rdata_d = slip_count_q;
      AddrHiBerCount: rdata_d = hi_ber_count_q;
      AddrBadShCount: rdata_d = bad_sh_count_q;
      AddrErrorBlockCount: rdata_d = error_block_count_q;
      default: mapped = 1'b0;
    endcase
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

  assign reg_rsp_o.ack   = ack_q;
  assign reg_rsp_o.err   = err_q;
  assign reg_rsp_o.rdata = rdata_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_reg_q <= HiBerTimerReset;
    end else if (write && addr == AddrTimer) begin
      timer_reg_q <= TimerW'(strobe_merge({8'd0, timer_reg_q}, reg_req_i.wdata, reg_req_i.wstrb));
    end
  end

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q <= '0;
      lock_loss_count_q <= '0;
      slip_count_q <= '0;
      hi_ber_count_q <= '0;
      bad_sh_count_q <= '0;
      error_block_count_q <= '0;
    end else if (counter_clear) begin
      lock_count_q <= '0;
      lock_loss_count_q <= '0;
      slip_count_q <= '0;
      hi_ber_count_q <= '0;
      bad_sh_count_q <= '0;
      error_block_count_q <= '0;
    end else begin
      lock_count_q <= count_up(lock_count_q, event_valid_q && event_code_q == EvLinkUp);
      lock_loss_count_q <= count_up(lock_loss_count_q, event_valid_q && event_code_q == EvLinkDown);
      slip_count_q <= count_up(slip_count_q, slip_q);
      hi_ber_count_q <= count_up(hi_ber_count_q, event_valid_q && event_code_q == EvHiBer);
      bad_sh_count_q <= count_up(bad_sh_count_q, test && !sh_valid && lock_q);
      error_block_count_q <= count_up(error_block_count_q, out_valid_q && out_error_q);
    end
  end

  // assertions
  a_slip_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) rx_slip_o |=> !rx_slip_o)
  else $error("slip request longer than one cycle");

  a_slip_unlocked :
  assert property (@(posedge clk) disable iff (!rst_ni) rx_slip_o |-> !status_o.block_lock)
  else $error("slip with block lock");

  a_hi_ber_locked :
  assert property (@(posedge clk) disable iff (!rst_ni) status_o.hi_ber |-> status_o.block_lock)
  else $error("hi_ber without block lock");

  a_valid_locked :
  assert property (@(posedge clk) disable iff (!rst_ni) xgmii_o.valid |-> $past(
      status_o.block_lock && !status_o.hi_ber
  ))
  else $error("word delivered without link");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register ack longer than one cycle");

  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("register ack without a request");

  a_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    sh_count_q < ShCountW'(ShWindow) && invalid_count_q < InvalidCountW'(ShInvalidMax))
  else $error("block lock counts out of range");

endmodule
