module lpt_est_host
  import lpt_pkg::*;
  import lpt_est_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type op_t = lpt_est_pkg::op_t,
    parameter type readback_t = lpt_est_pkg::readback_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic                                   clk,
    input  logic                                   rst_ni,
    input  logic                                   init_done_i,
    input  req_t                                   reg_req_i,
    output rsp_t                                   reg_rsp_o,
    output op_t       [NumCashPorts-1:0]           op_o,
    input  logic      [NumCashPorts-1:0]           op_accept_i,
    input  logic      [NumCashPorts-1:0]           busy_i,
    input  logic      [NumCashPorts-1:0]           readback_valid_i,
    input  readback_t [NumCashPorts-1:0]           readback_i,
    input  logic      [NumCashPorts-1:0][TagW-1:0] epoch_i,
    input  logic      [NumCashPorts-1:0]           skip_i,
    input  logic      [NumCashPorts-1:0]           weight_miss_i,
    input  logic      [NumCashPorts-1:0]           fill_applied_i,
    input  logic      [NumCashPorts-1:0]           fill_refused_i,
    input  logic      [NumCashPorts-1:0]           update_i,
    input  logic      [  MaxIndices-1:0]           active_i,
    output logic                                   swap_o,
    output logic      [  MaxIndices-1:0]           swap_mask_o,
    output logic                                   snap_o,
    output logic      [      IndexW-1:0]           snap_index_o,
    input  logic                                   result_valid_i,
    input  logic      [    NumBanks-1:0][AccW-1:0] result_i
);

  localparam int unsigned NumIndices = Cfg.NumIndices;
  localparam int unsigned NumRows = Cfg.NumConstituents;
  localparam int unsigned NumPriceRows = Cfg.NumIndices * Cfg.NumConstituents;
  localparam int unsigned CountW = 32;

  // register offsets
  localparam logic [13:0] OffStatus = 14'h000;
  localparam logic [13:0] OffActive = 14'h004;
  localparam logic [13:0] OffEpoch0 = 14'h008;
  localparam logic [13:0] OffEpoch1 = 14'h00C;
  localparam logic [13:0] OffUpdates0 = 14'h010;
  localparam logic [13:0] OffUpdates1 = 14'h014;
  localparam logic [13:0] OffHostOps = 14'h018;
  localparam logic [13:0] OffSkips0 = 14'h01C;
  localparam logic [13:0] OffSkips1 = 14'h020;
  localparam logic [13:0] OffFillsApplied0 = 14'h024;
  localparam logic [13:0] OffFillsApplied1 = 14'h028;
  localparam logic [13:0] OffFillsRefused0 = 14'h02C;
  localparam logic [13:0] OffFillsRefused1 = 14'h030;
  localparam logic [13:0] OffStgSlot = 14'h040;
  localparam logic [13:0] OffStgValue = 14'h044;
  localparam logic [13:0] OffStgRecord = 14'h048;
  localparam logic [13:0] OffStgMember0 = 14'h04C;
  localparam logic [13:0] OffStgSeqLow = 14'h05C;
  localparam logic [13:0] OffStgSeqHigh = 14'h060;
  localparam logic [13:0] OffStgLoadCount = 14'h064;
  localparam logic [13:0] OffCmdPrice = 14'h080;
  localparam logic [13:0] OffCmdWeight = 14'h084;
  localparam logic [13:0] OffCmdRecord = 14'h088;
  localparam logic [13:0] OffCmdRead = 14'h08C;
  localparam logic [13:0] OffCmdEpoch = 14'h090;
  localparam logic [13:0] OffCmdSwap = 14'h094;
  localparam logic [13:0] OffCmdAcc = 14'h098;
  localparam logic [13:0] OffRdRecord = 14'h0C0;
  localparam logic [13:0] OffRdMember0 = 14'h0C4;
  localparam logic [13:0] OffRdPrice = 14'h0D4;
  localparam logic [13:0] OffRdTag = 14'h0D8;
  localparam logic [13:0] OffRdWeight0 = 14'h0E0;
  localparam logic [13:0] OffRdWeight7 = 14'h0FC;
  localparam logic [13:0] OffAccALow = 14'h100;
  localparam logic [13:0] OffAccAMid = 14'h104;
  localparam logic [13:0] OffAccAHigh = 14'h108;
  localparam logic [13:0] OffAccBLow = 14'h10C;
  localparam logic [13:0] OffAccBMid = 14'h110;
  localparam logic [13:0] OffAccBHigh = 14'h114;
  localparam logic [13:0] OffRdSeqLow = 14'h118;
  localparam logic [13:0] OffRdSeqHigh = 14'h11C;
  localparam logic [13:0] OffRdLoadCount = 14'h120;

  // writable bits of the staging words
  localparam logic [31:0] MaskSlot = 32'h0000_0FFF;
  localparam logic [31:0] MaskRecord = 32'h8000_1FFF;
  localparam logic [31:0] MaskMember = 32'h8007_03FF;
  localparam logic [31:0] MaskLoadCount = 32'h0000_00FF;

  localparam int unsigned StatusMissBit = 8;

  typedef enum logic [2:0] {
    StIdle,
    StOffer,
    StReadWait,
    StDrainWait,
    StResolve
  } state_e;

  function automatic logic [31:0] apply_strobe(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      result[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                   : old_value[8*byte_index+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] member_word(input member_t member);
    return {member.valid, 12'b0, member.index, 6'b0, member.row};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the staging word keeps its fields at fixed positions
  function automatic member_t word_member(input logic [31:0] word);
    member_t member;
    member.valid = word[31];
    member.index = word[18:16];
    member.row   = word[9:0];
    return member;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // staging registers
  logic [31:0] stg_slot_q;
  logic [31:0] stg_value_q;
  logic [31:0] stg_record_q;
  logic [MaxMemberships-1:0][31:0] stg_member_q;
  logic [31:0] stg_seq_low_q;
  logic [31:0] stg_seq_high_q;
  logic [31:0] stg_load_count_q;
  record_t stg_record;

  always_comb begin
    stg_record.constituent = stg_record_q[31];
    stg_record.price_row   = stg_record_q[PriceRowW-1:0];
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      stg_record.member[member] = word_member(stg_member_q[member]);
    end
  end

  // record write check
  logic record_bad;

  always_comb begin
    record_bad = 32'(stg_record.price_row) >= NumPriceRows;
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      if (stg_record.member[member].valid) begin
        if ((32'(stg_record.member[member].index) >= NumIndices) ||
            (32'(stg_record.member[member].row) >= NumRows)) begin
          record_bad = 1'b1;
        end
        for (int unsigned other = member + 1; other < MaxMemberships; other++) begin
          if (stg_record.member[other].valid &&
              (stg_record.member[other].index == stg_record.member[member].index)) begin
            record_bad = 1'b1;
          end
        end
      end
    end
  end

  // request decode
  rsp_t rsp_q;
  state_e state_q;
  logic [13:0] offset;
  logic new_request;
  logic aligned;
  logic is_command;
  logic is_plain;
  logic [IndexW-1:0] command_index;
  logic command_bad;

  assign offset = reg_req_i.addr;
  assign new_request = reg_req_i.valid && !rsp_q.ack && (state_q == StIdle);
  assign aligned = offset[1:0] == 2'b00;
  assign is_command = aligned && (offset >= OffCmdPrice) && (offset <= OffCmdAcc);
  assign is_plain = aligned && (
      (offset <= OffFillsRefused1) ||
      ((offset >= OffStgSlot) && (offset <= OffStgLoadCount)) ||
      ((offset >= OffRdRecord) && (offset <= OffRdTag)) ||
      ((offset >= OffRdWeight0) && (offset <= OffRdWeight7)) ||
      ((offset >= OffAccALow) && (offset <= OffRdLoadCount)));

  always_comb begin
    command_index = '0;
    command_bad   = 1'b0;
    case (offset)
      OffCmdRecord: command_bad = record_bad;
      OffCmdWeight: begin
        command_index = reg_req_i.wdata[6:4];
        command_bad   = 32'(command_index) >= NumIndices;
      end
      OffCmdAcc: begin
        command_index = reg_req_i.wdata[2:0];
        command_bad   = 32'(command_index) >= NumIndices;
      end
      default: begin
        command_index = '0;
        command_bad   = 1'b0;
      end
    endcase
  end

  // operation for a lane
  op_t op_next;

  always_comb begin
    op_next = '0;
    op_next.valid = 1'b1;
    op_next.slot = stg_slot_q[SlotW-1:0];
    op_next.value = stg_value_q;
    op_next.bank = reg_req_i.wdata[1];
    op_next.index = command_index;
    op_next.record = stg_record;
    op_next.seq = {stg_seq_high_q, stg_seq_low_q};
    op_next.load_count = stg_load_count_q[LoadCountW-1:0];
    case (offset)
      OffCmdPrice: op_next.kind = reg_req_i.wdata[1] ? OpReload : OpPrice;
      OffCmdWeight: op_next.kind = OpWeight;
      OffCmdRecord: op_next.kind = OpRecord;
      OffCmdRead: op_next.kind = OpRead;
      OffCmdEpoch: op_next.kind = OpEpoch;
      default: op_next.kind = OpEpoch;
    endcase
  end

  // sequencer
  op_t op_q;
  logic lane_q;
  logic swap_pending_q;
  logic [MaxIndices-1:0] swap_mask_q;
  logic [IndexW-1:0] snap_index_q;
  logic lanes_idle;
  logic accepted;
  logic command_done;
  logic [31:0] read_value;

  assign lanes_idle = !busy_i[0] && !busy_i[1];
  assign accepted   = (state_q == StOffer) && op_accept_i[lane_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      rsp_q <= '0;
      op_q <= '0;
      lane_q <= 1'b0;
      swap_pending_q <= 1'b0;
      swap_mask_q <= '0;
      snap_index_q <= '0;
      command_done <= 1'b0;
    end else begin
      rsp_q.ack <= 1'b0;
      rsp_q.err <= 1'b0;
      rsp_q.rdata <= '0;
      command_done <= 1'b0;
      case (state_q)
        StIdle: begin
          if (new_request) begin
            if (is_plain) begin
              rsp_q.ack   <= 1'b1;
              rsp_q.rdata <= reg_req_i.write ? '0 : read_value;
            end else if (is_command && !reg_req_i.write) begin
              rsp_q.ack <= 1'b1;
            end else if (is_command && command_bad) begin
              rsp_q.ack <= 1'b1;
              rsp_q.err <= 1'b1;
            end else if (is_command && init_done_i) begin
              if ((offset == OffCmdSwap) || (offset == OffCmdAcc)) begin
                state_q <= StDrainWait;
                swap_pending_q <= (offset == OffCmdSwap);
                swap_mask_q <= reg_req_i.wdata[MaxIndices-1:0];
                snap_index_q <= command_index;
              end else begin
                state_q <= StOffer;
                op_q <= op_next;
                lane_q <= reg_req_i.wdata[0];
              end
            end else if (!is_command) begin
              rsp_q.ack <= 1'b1;
              rsp_q.err <= 1'b1;
            end
          end
        end
        StOffer: begin
          if (accepted) begin
            op_q.valid <= 1'b0;
            if (op_q.kind == OpRead) begin
              state_q <= StReadWait;
            end else begin
              state_q <= StIdle;
              rsp_q.ack <= 1'b1;
              command_done <= 1'b1;
            end
          end
        end
        StReadWait: begin
          if (readback_valid_i[lane_q]) begin
            state_q <= StIdle;
            rsp_q.ack <= 1'b1;
            command_done <= 1'b1;
          end
        end
        StDrainWait: begin
          if (lanes_idle) begin
            if (swap_pending_q) begin
              state_q <= StIdle;
              rsp_q.ack <= 1'b1;
              command_done <= 1'b1;
            end else begin
              state_q <= StResolve;
            end
          end
        end
        StResolve: begin
          if (result_valid_i) begin
            state_q <= StIdle;
            rsp_q.ack <= 1'b1;
            command_done <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign reg_rsp_o = rsp_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NumCashPorts; lane++) begin
      op_o[lane] = op_q;
      op_o[lane].valid = op_q.valid && (state_q == StOffer) && (lane_q == 1'(lane));
    end
  end

  assign swap_o = (state_q == StDrainWait) && lanes_idle && swap_pending_q;
  assign swap_mask_o = swap_mask_q;
  assign snap_o = (state_q == StDrainWait) && lanes_idle && !swap_pending_q;
  assign snap_index_o = snap_index_q;

  // slot read results
  readback_t readback_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_q <= '0;
    end else if ((state_q == StReadWait) && readback_valid_i[lane_q]) begin
      readback_q <= readback_i[lane_q];
    end
  end

  // accumulator read shadows
  logic [NumBanks-1:0][AccW-1:32] shadow_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (new_request && !reg_req_i.write) begin
      if (offset == OffAccALow) begin
        shadow_q[0] <= result_i[0][AccW-1:32];
      end
      if (offset == OffAccBLow) begin
        shadow_q[1] <= result_i[1][AccW-1:32];
      end
    end
  end

  // status and counters
  logic [NumCashPorts-1:0] weight_miss_q;
  logic [NumCashPorts-1:0][CountW-1:0] updates_q;
  logic [NumCashPorts-1:0][CountW-1:0] skips_q;
  logic [NumCashPorts-1:0][CountW-1:0] fills_applied_q;
  logic [NumCashPorts-1:0][CountW-1:0] fills_refused_q;
  logic [CountW-1:0] host_ops_q;
  logic plain_write;

  assign plain_write = rsp_q.ack && !rsp_q.err && reg_req_i.valid && reg_req_i.write && is_plain;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_miss_q <= '0;
      updates_q <= '0;
      skips_q <= '0;
      fills_applied_q <= '0;
      fills_refused_q <= '0;
      host_ops_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumCashPorts; lane++) begin
        if (weight_miss_i[lane]) begin
          weight_miss_q[lane] <= 1'b1;
        end else if (plain_write && (offset == OffStatus) && reg_req_i.wstrb[1] &&
                     reg_req_i.wdata[StatusMissBit+lane]) begin
          weight_miss_q[lane] <= 1'b0;
        end
        updates_q[lane] <= updates_q[lane] + CountW'(update_i[lane]);
        skips_q[lane] <= skips_q[lane] + CountW'(skip_i[lane]);
        fills_applied_q[lane] <= fills_applied_q[lane] + CountW'(fill_applied_i[lane]);
        fills_refused_q[lane] <= fills_refused_q[lane] + CountW'(fill_refused_i[lane]);
      end
      host_ops_q <= host_ops_q + CountW'(command_done);
    end
  end

  // staging writes land at the end of the acknowledge cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_slot_q <= '0;
      stg_value_q <= '0;
      stg_record_q <= '0;
      stg_member_q <= '0;
      stg_seq_low_q <= '0;
      stg_seq_high_q <= '0;
      stg_load_count_q <= '0;
    end else if (plain_write) begin
      case (offset)
        OffStgSlot:
        stg_slot_q <= apply_strobe(stg_slot_q, reg_req_i.wdata, reg_req_i.wstrb) & MaskSlot;
        OffStgValue: stg_value_q <= apply_strobe(stg_value_q, reg_req_i.wdata, reg_req_i.wstrb);
        OffStgSeqLow:
        stg_seq_low_q <= apply_strobe(stg_seq_low_q, reg_req_i.wdata, reg_req_i.wstrb);
        OffStgSeqHigh:
        stg_seq_high_q <= apply_strobe(stg_seq_high_q, reg_req_i.wdata, reg_req_i.wstrb);
        OffStgLoadCount:
        stg_load_count_q <= apply_strobe(
            stg_load_count_q, reg_req_i.wdata, reg_req_i.wstrb
        ) & MaskLoadCount;
        OffStgRecord:
        stg_record_q <= apply_strobe(stg_record_q, reg_req_i.wdata, reg_req_i.wstrb) & MaskRecord;
        default: begin
          for (int unsigned member = 0; member < MaxMemberships; member++) begin
            if (offset == OffStgMember0 + 14'(4 * member)) begin
              stg_member_q[member] <=
                  apply_strobe(stg_member_q[member], reg_req_i.wdata, reg_req_i.wstrb) & MaskMember;
            end
          end
        end
      endcase
    end
  end

  // read data
  always_comb begin
    read_value = '0;
    case (offset)
      OffStatus: read_value = 32'({weight_miss_q, 7'b0, init_done_i});
      OffActive: read_value = 32'(active_i);
      OffEpoch0: read_value = 32'(epoch_i[0]);
      OffEpoch1: read_value = 32'(epoch_i[1]);
      OffUpdates0: read_value = updates_q[0];
      OffUpdates1: read_value = updates_q[1];
      OffHostOps: read_value = host_ops_q;
      OffSkips0: read_value = skips_q[0];
      OffSkips1: read_value = skips_q[1];
      OffFillsApplied0: read_value = fills_applied_q[0];
      OffFillsApplied1: read_value = fills_applied_q[1];
      OffFillsRefused0: read_value = fills_refused_q[0];
      OffFillsRefused1: read_value = fills_refused_q[1];
      OffStgSlot: read_value = stg_slot_q;
      OffStgValue: read_value = stg_value_q;
      OffStgRecord: read_value = stg_record_q;
      OffStgSeqLow: read_value = stg_seq_low_q;
      OffStgSeqHigh: read_value = stg_seq_high_q;
      OffStgLoadCount: read_value = stg_load_count_q;
      OffRdRecord: read_value = {readback_q.record.constituent, 18'b0, readback_q.record.price_row};
      OffRdPrice: read_value = readback_q.price;
      OffRdTag: read_value = 32'(readback_q.tag);
      OffRdSeqLow: read_value = readback_q.seq[31:0];
      OffRdSeqHigh: read_value = readback_q.seq[63:32];
      OffRdLoadCount: read_value = 32'(readback_q.load_count);
      OffAccALow: read_value = result_i[0][31:0];
      OffAccAMid: read_value = shadow_q[0][63:32];
      OffAccAHigh: read_value = 32'(shadow_q[0][AccW-1:64]);
      OffAccBLow: read_value = result_i[1][31:0];
      OffAccBMid: read_value = shadow_q[1][63:32];
      OffAccBHigh: read_value = 32'(shadow_q[1][AccW-1:64]);
      default: begin
        for (int unsigned member = 0; member < MaxMemberships; member++) begin
          if (offset == OffStgMember0 + 14'(4 * member)) begin
            read_value = stg_member_q[member];
          end
          if (offset == OffRdMember0 + 14'(4 * member)) begin
            read_value = member_word(readback_q.record.member[member]);
          end
          for (int unsigned bank = 0; bank < NumBanks; bank++) begin
            if (offset == OffRdWeight0 + 14'(8 * member + 4 * bank)) begin
              read_value = readback_q.weight[member][bank];
            end
          end
        end
      end
    endcase
  end

  // assertions
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |=> !rsp_q.ack)
  else $error("register request acknowledged twice");
  a_ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
    reg_req_i.valid && !rsp_q.ack |=> reg_req_i.valid && $stable(
      reg_req_i
  ))
  else $error("register request changed before its acknowledge");
  a_one_offer :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0({op_o[1].valid, op_o[0].valid}))
  else $error("operation offered to both lanes");
  a_swap_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) swap_o || snap_o |-> lanes_idle)
  else $error("swap or accumulator read with host operations in flight");

endmodule
