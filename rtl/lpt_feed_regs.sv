module lpt_feed_regs
  import lpt_pkg::*;
#(
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t,
    localparam int unsigned NumFields = 6,
    localparam int unsigned NumKeys = 4,
    localparam int unsigned OffW = 16,
    localparam int unsigned IdxW = $clog2(NumTemplates),
    localparam int unsigned MaskW = 8,
    localparam int unsigned FaultCountW = 8
) (
    input  logic clk,
    input  logic rst_ni,
    input  req_t reg_req_i,
    output rsp_t reg_rsp_o,
    input  logic idle_i,

    // templates and type table
    output logic [          2:0]           stage_kind_o,
    output logic [NumFields-1:0]           stage_enable_o,
    output logic [NumFields-1:0][OffW-1:0] stage_start_o,
    input  logic [          2:0]           stage_code_i,
    input  logic [     OffW-1:0]           stage_extent_i,
    input  logic [  NumKeys-1:0][OffW-1:0] stage_last_i,

    // deferred commands, applied while idle
    output logic                              load_o,
    output logic                              load_ok_o,
    output logic [             2:0]           load_kind_o,
    output logic [   NumFields-1:0]           load_enable_o,
    output logic [   NumFields-1:0][OffW-1:0] load_start_o,
    output logic [     NumKeys-1:0][OffW-1:0] load_last_o,
    output logic [        OffW-1:0]           load_extent_o,
    output logic                              invalidate_o,
    output logic [        IdxW-1:0]           cmd_index_o,
    output logic                              type_write_o,
    output logic [        IdxW-1:0]           type_index_o,
    output logic [             7:0]           type_value_o,
    output logic                              type_valid_o,
    input  logic [NumTemplates-1:0]           tmpl_valid_i,
    input  logic [NumTemplates-1:0][     7:0] type_value_i,
    input  logic [NumTemplates-1:0]           type_valid_i,
    output logic [        IdxW-1:0]           readback_index_o,
    input  logic [             2:0]           readback_kind_i,
    input  logic [   NumFields-1:0]           readback_enable_i,
    input  logic [   NumFields-1:0][OffW-1:0] readback_start_i,

    // sequence numbers
    output logic             seq_load_o,
    output logic [ChanW-1:0] seq_load_channel_o,
    output logic [ SeqW-1:0] seq_load_value_o,
    output logic [ChanW-1:0] seq_read_channel_o,
    input  logic [ SeqW-1:0] seq_committed_i,
    input  logic [ SeqW-1:0] seq_spec_i,

    // faults
    output logic                                    clear_o,
    output logic [      ChanW-1:0]                  clear_channel_o,
    output logic [FaultCountW-1:0]                  clear_count_o,
    output logic                                    mask_write_o,
    output logic [            1:0]                  mask_word_o,
    output logic [           31:0]                  mask_data_o,
    input  logic [NumChannels-1:0]                  fault_i,
    input  logic [NumChannels-1:0][FaultCountW-1:0] fault_count_i,
    input  logic [NumChannels-1:0][      MaskW-1:0] mask_i,
    input  logic [NumChannels-1:0][ LoadCountW-1:0] load_count_i,

    // fill ranges
    output logic [FillWindowW-1:0]                  window_o,
    input  logic [NumChannels-1:0]                  fill_open_i,
    input  logic [NumChannels-1:0]                  fill_line_i,
    input  logic [NumChannels-1:0][   FillLenW-1:0] fill_length_i,
    input  logic [NumChannels-1:0][       SeqW-1:0] fill_low_i,
    input  logic [NumChannels-1:0][FillWindowW-1:0] fill_deadline_i,

    // response stream
    output logic       resp_reset_o,
    input  logic [3:0] resp_state_i,

    // counter increments
    input logic       count_message_i,
    input logic       count_duplicate_i,
    input logic       count_miss_i,
    input logic       count_gap_i,
    input logic       count_malformed_i,
    input logic       count_record_i,
    input logic [1:0] count_bad_i,
    input logic [4:0] count_drop_i,
    input logic       count_response_i,

    // per line counter increments, index 0 for line A
    input logic [1:0]      count_delivered_i,
    input logic [1:0]      count_skipped_i,
    input logic [1:0]      count_opened_i,
    input logic [1:0]      count_fills_i,
    input logic [1:0][1:0] count_skipped_bad_i
);

  localparam int unsigned NumCounters = 9;
  localparam int unsigned NumLineCounters = 10;
  localparam int unsigned StepW = 5;
  localparam int unsigned WordW = 12;

  // word addresses
  localparam logic [WordW-1:0] WordKind = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] WordFieldFirst = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] WordFieldLast = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] WordCmd = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] WordStatus = WordW'('h01C >> 2);
  localparam logic [WordW-1:0] WordExtent = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] WordValid = WordW'('h024 >> 2);
  localparam logic [WordW-1:0] WordLeaves = WordW'('h028 >> 2);
  localparam logic [WordW-1:0] WordTypeFirst = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] WordTypeLast = WordW'('h07C >> 2);
  localparam logic [WordW-1:0] WordSeqLow = WordW'('h080 >> 2);
  localparam logic [WordW-1:0] WordSeqHigh = WordW'('h084 >> 2);
  localparam logic [WordW-1:0] WordSeqCmd = WordW'('h088 >> 2);
  localparam logic [WordW-1:0] WordFault = WordW'('h0C0 >> 2);
  localparam logic [WordW-1:0] WordClear = WordW'('h0C4 >> 2);
  localparam logic [WordW-1:0] WordCountFirst = WordW'('h0D0 >> 2);
  localparam logic [WordW-1:0] WordCountLast = WordW'('h0DC >> 2);
  localparam logic [WordW-1:0] WordMaskFirst = WordW'('h0E0 >> 2);
  localparam logic [WordW-1:0] WordMaskLast = WordW'('h0EC >> 2);
  localparam logic [WordW-1:0] WordLoadFirst = WordW'('h0F0 >> 2);
  localparam logic [WordW-1:0] WordLoadLast = WordW'('h0FC >> 2);
  localparam logic [WordW-1:0] WordSeqFirst = WordW'('h100 >> 2);
  localparam logic [WordW-1:0] WordSeqLast = WordW'('h1FC >> 2);
  localparam logic [WordW-1:0] WordCounterFirst = WordW'('h200 >> 2);
  localparam logic [WordW-1:0] WordCounterLast = WordW'('h220 >> 2);
  localparam logic [WordW-1:0] WordRespReset = WordW'('h240 >> 2);
  localparam logic [WordW-1:0] WordRespState = WordW'('h244 >> 2);
  localparam logic [WordW-1:0] WordWindow = WordW'('h0A0 >> 2);
  localparam logic [WordW-1:0] WordSelect = WordW'('h0A4 >> 2);
  localparam logic [WordW-1:0] WordFillState = WordW'('h0A8 >> 2);
  localparam logic [WordW-1:0] WordFillLow = WordW'('h0AC >> 2);
  localparam logic [WordW-1:0] WordFillHigh = WordW'('h0B0 >> 2);
  localparam logic [WordW-1:0] WordDeadline = WordW'('h0B4 >> 2);
  localparam logic [WordW-1:0] WordFillOpen = WordW'('h0B8 >> 2);
  localparam logic [WordW-1:0] WordBlocked = WordW'('h0BC >> 2);
  localparam logic [WordW-1:0] WordLineFirst = WordW'('h260 >> 2);
  localparam logic [WordW-1:0] WordLineLast = WordW'('h284 >> 2);
  localparam int unsigned FieldLeaves = 5;
  localparam int unsigned PendingBit = 8;

  typedef enum logic [1:0] {
    CmdLoad,
    CmdInvalidate,
    CmdType,
    CmdSeq
  } cmd_e;

  // one deferred command, with the contents it took at its acknowledge
  typedef struct packed {
    cmd_e op;
    logic [IdxW-1:0] index;
    logic load_ok;
    logic [2:0] kind;
    logic [NumFields-1:0] enable;
    logic [NumFields-1:0][OffW-1:0] start;
    logic [NumKeys-1:0][OffW-1:0] last;
    logic [OffW-1:0] extent;
    logic [7:0] type_value;
    logic type_valid;
    logic [SeqW-1:0] seq;
  } cmd_t;

  localparam logic [1:0] OpLoad = 2'd0;
  localparam logic [1:0] OpReadBack = 2'd1;
  localparam logic [1:0] OpInvalidate = 2'd2;

  logic [2:0] kind_q;
  logic [NumFields-1:0] enable_q;
  logic [NumFields-1:0][OffW-1:0] start_q;
  logic [SeqW-1:0] seq_stage_q;
  logic [31:0] shadow_q;
  logic acked_q;
  logic running_q;
  logic [NumCounters-1:0][31:0] counter_q;
  logic [NumCounters-1:0][StepW-1:0] counter_step;
  logic [NumLineCounters-1:0][31:0] line_counter_q;
  logic [NumLineCounters-1:0][1:0] line_step;
  logic [FillWindowW-1:0] window_q;
  logic [ChanW-1:0] select_q;
  logic [31:0] fill_shadow_q;
  logic fill_shadow_load;
  logic [2:0] status_q;
  logic pending_q;
  cmd_t cmd_q;
  cmd_t cmd_d;
  logic defer;
  logic refuse;
  logic apply;

  logic [WordW-1:0] word;
  logic [2:0] field;
  logic unused_strobe;
  logic request;
  logic write;
  logic mapped;
  logic ack;
  logic err;
  logic [31:0] rdata;
  logic [1:0] op;
  logic shadow_load;
  logic [31:0] shadow_d;

  assign word = reg_req_i.addr[13:2];
  assign field = (word == WordLeaves) ? 3'(FieldLeaves) : 3'(word - WordFieldFirst);
  assign unused_strobe = ^reg_req_i.wstrb;
  assign request = reg_req_i.valid && !acked_q && running_q;
  assign write = reg_req_i.write;
  assign op = reg_req_i.wdata[9:8];

  // decode and read data
  always_comb begin
    mapped = 1'b1;
    defer = 1'b0;
    err = 1'b0;
    rdata = '0;
    shadow_load = 1'b0;
    fill_shadow_load = 1'b0;
    shadow_d = shadow_q;
    seq_read_channel_o = word[5:2];

    if (reg_req_i.addr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (word == WordKind) begin
      rdata = 32'(kind_q);
    end else if ((word >= WordFieldFirst && word <= WordFieldLast) || word == WordLeaves) begin
      for (int index = 0; index < NumFields; index++) begin
        if (field == 3'(index)) begin
          rdata = {enable_q[index], 15'd0, start_q[index]};
        end
      end
    end else if (word == WordCmd) begin
      if (write) begin
        defer = (op == OpLoad) || (op == OpInvalidate);
        err   = (op == 2'd3) || (op == OpLoad && stage_code_i != 3'd0);
      end
    end else if (word == WordStatus) begin
      rdata = 32'(status_q);
      rdata[PendingBit] = pending_q;
    end else if (word == WordExtent) begin
      rdata = 32'(stage_extent_i);
    end else if (word == WordValid) begin
      rdata = 32'(tmpl_valid_i);
    end else if (word >= WordTypeFirst && word <= WordTypeLast) begin
      rdata = {23'd0, type_valid_i[word[3:0]], type_value_i[word[3:0]]};
      defer = write;
    end else if (word == WordSeqLow) begin
      rdata = seq_stage_q[31:0];
    end else if (word == WordSeqHigh) begin
      rdata = seq_stage_q[63:32];
    end else if (word == WordSeqCmd) begin
      defer = write;
    end else if (word == WordFault) begin
      rdata = 32'(fault_i);
    end else if (word == WordClear) begin
      rdata = '0;
    end else if (word >= WordCountFirst && word <= WordCountLast) begin
      rdata = fault_count_i[4*word[1:0]+:4];
    end else if (word >= WordMaskFirst && word <= WordMaskLast) begin
      rdata = mask_i[4*word[1:0]+:4];
    end else if (word >= WordLoadFirst && word <= WordLoadLast) begin
      rdata = load_count_i[4*word[1:0]+:4];
    end else if (word == WordWindow) begin
      rdata = 32'(window_q);
    end else if (word == WordSelect) begin
      rdata = 32'(select_q);
    end else if (word == WordFillState) begin
      rdata = {fill_length_i[select_q], 11'd0, fill_line_i[select_q], 3'd0, fill_open_i[select_q]};
    end else if (word == WordFillLow) begin
      rdata = fill_low_i[select_q][31:0];
      fill_shadow_load = !write;
    end else if (word == WordFillHigh) begin
      rdata = fill_shadow_q;
    end else if (word == WordDeadline) begin
      rdata = 32'(fill_deadline_i[select_q]);
    end else if (word == WordFillOpen) begin
      rdata = 32'(fill_open_i);
    end else if (word == WordBlocked) begin
      rdata = 32'(fill_open_i | fault_i);
    end else if (word >= WordLineFirst && word <= WordLineLast) begin
      for (int index = 0; index < NumLineCounters; index++) begin
        if (word == WordLineFirst + WordW'(index)) begin
          rdata = line_counter_q[index];
        end
      end
    end else if (word >= WordSeqFirst && word <= WordSeqLast) begin
      case (word[1:0])
        2'd0: begin
          rdata = seq_committed_i[31:0];
          shadow_d = seq_committed_i[63:32];
          shadow_load = !write;
        end
        2'd2: begin
          rdata = seq_spec_i[31:0];
          shadow_d = seq_spec_i[63:32];
          shadow_load = !write;
        end
        default: rdata = shadow_q;
      endcase
    end else if (word >= WordCounterFirst && word <= WordCounterLast) begin
      for (int index = 0; index < NumCounters; index++) begin
        if (word == WordCounterFirst + WordW'(index)) begin
          rdata = counter_q[index];
        end
      end
    end else if (word == WordRespReset) begin
      rdata = '0;
    end else if (word == WordRespState) begin
      rdata = 32'(resp_state_i);
    end else begin
      mapped = 1'b0;
    end

    if (!mapped) begin
      err   = 1'b1;
      defer = 1'b0;
    end
    refuse = defer && pending_q;
    if (refuse) begin
      err = 1'b1;
    end
    if (write) begin
      rdata = '0;
    end

    // the load checks lag the staging registers by one cycle, which the bus
    // never fills because no request is taken in the cycle after an acknowledge
    ack = request;
  end

  // deferred command, taken at its acknowledge
  always_comb begin
    cmd_d = cmd_q;
    cmd_d.index = reg_req_i.wdata[IdxW-1:0];
    cmd_d.load_ok = stage_code_i == 3'd0;
    cmd_d.kind = kind_q;
    cmd_d.enable = enable_q;
    cmd_d.start = start_q;
    cmd_d.last = stage_last_i;
    cmd_d.extent = stage_extent_i;
    cmd_d.type_value = reg_req_i.wdata[7:0];
    cmd_d.type_valid = reg_req_i.wdata[8];
    cmd_d.seq = seq_stage_q;
    if (word == WordCmd) begin
      cmd_d.op = (op == OpLoad) ? CmdLoad : CmdInvalidate;
    end else if (word == WordSeqCmd) begin
      cmd_d.op = CmdSeq;
    end else begin
      cmd_d.op = CmdType;
      cmd_d.index = word[IdxW-1:0];
    end
  end

  assign apply = pending_q && idle_i;

  // commands
  always_comb begin
    logic command;
    command = ack && write && mapped;
    load_o = apply && cmd_q.op == CmdLoad;
    load_ok_o = cmd_q.load_ok;
    load_kind_o = cmd_q.kind;
    load_enable_o = cmd_q.enable;
    load_start_o = cmd_q.start;
    load_last_o = cmd_q.last;
    load_extent_o = cmd_q.extent;
    invalidate_o = apply && cmd_q.op == CmdInvalidate;
    cmd_index_o = cmd_q.index;
    readback_index_o = reg_req_i.wdata[IdxW-1:0];
    type_write_o = apply && cmd_q.op == CmdType;
    type_index_o = cmd_q.index;
    type_value_o = cmd_q.type_value;
    type_valid_o = cmd_q.type_valid;
    seq_load_o = apply && cmd_q.op == CmdSeq;
    seq_load_channel_o = cmd_q.index;
    seq_load_value_o = cmd_q.seq;
    resp_reset_o = command && word == WordRespReset;
    clear_o = command && word == WordClear;
    clear_channel_o = reg_req_i.wdata[ChanW-1:0];
    clear_count_o = reg_req_i.wdata[15:8];
    mask_write_o = command && word >= WordMaskFirst && word <= WordMaskLast;
    mask_word_o = word[1:0];
    mask_data_o = reg_req_i.wdata;
  end

  // staging registers and counters
  always_comb begin
    counter_step[0] = StepW'(count_message_i);
    counter_step[1] = StepW'(count_duplicate_i);
    counter_step[2] = StepW'(count_miss_i);
    counter_step[3] = StepW'(count_gap_i);
    counter_step[4] = StepW'(count_malformed_i);
    counter_step[5] = StepW'(count_record_i);
    counter_step[6] = StepW'(count_bad_i);
    counter_step[7] = count_drop_i;
    counter_step[8] = StepW'(count_response_i);
    for (int line = 0; line < 2; line++) begin
      line_step[line]   = 2'(count_delivered_i[line]);
      line_step[2+line] = 2'(count_skipped_i[line]);
      line_step[4+line] = 2'(count_opened_i[line]);
      line_step[6+line] = 2'(count_fills_i[line]);
      line_step[8+line] = count_skipped_bad_i[line];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
      enable_q <= '0;
      start_q <= '0;
      seq_stage_q <= '0;
      shadow_q <= '0;
      acked_q <= 1'b0;
      running_q <= 1'b0;
      counter_q <= '0;
      line_counter_q <= '0;
      window_q <= '0;
      select_q <= '0;
      fill_shadow_q <= '0;
      status_q <= '0;
      pending_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      acked_q <= ack;
      if (ack && write && defer && !refuse) begin
        pending_q <= 1'b1;
        cmd_q <= cmd_d;
        if (word == WordCmd && op == OpLoad) begin
          status_q <= stage_code_i;
        end
      end else if (apply) begin
        pending_q <= 1'b0;
      end
      running_q <= 1'b1;
      if (ack && !write && shadow_load) begin
        shadow_q <= shadow_d;
      end
      if (ack && fill_shadow_load) begin
        fill_shadow_q <= fill_low_i[select_q][63:32];
      end
      if (ack && write && mapped) begin
        if (word == WordKind) begin
          kind_q <= reg_req_i.wdata[2:0];
        end
        if ((word >= WordFieldFirst && word <= WordFieldLast) || word == WordLeaves) begin
          for (int index = 0; index < NumFields; index++) begin
            if (field == 3'(index)) begin
              enable_q[index] <= reg_req_i.wdata[31];
              start_q[index]  <= reg_req_i.wdata[OffW-1:0];
            end
          end
        end
        if (word == WordCmd && op == OpReadBack) begin
          kind_q   <= readback_kind_i;
          enable_q <= readback_enable_i;
          start_q  <= readback_start_i;
        end
        if (word == WordSeqLow) begin
          seq_stage_q[31:0] <= reg_req_i.wdata;
        end
        if (word == WordSeqHigh) begin
          seq_stage_q[63:32] <= reg_req_i.wdata;
        end
        if (word == WordWindow) begin
          window_q <= reg_req_i.wdata[FillWindowW-1:0];
        end
        if (word == WordSelect) begin
          select_q <= reg_req_i.wdata[ChanW-1:0];
        end
      end
      for (int index = 0; index < NumCounters; index++) begin
        counter_q[index] <= counter_q[index] + 32'(counter_step[index]);
      end
      for (int index = 0; index < NumLineCounters; index++) begin
        line_counter_q[index] <= line_counter_q[index] + 32'(line_step[index]);
      end
    end
  end

  assign window_o = window_q;
  assign stage_kind_o = kind_q;
  assign stage_enable_o = enable_q;
  assign stage_start_o = start_q;

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.ack = ack;
    reg_rsp_o.err = ack && err;
    reg_rsp_o.rdata = ack ? rdata : '0;
  end

  a_one_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register request acknowledged twice");
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");
  a_commands_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
    load_o || invalidate_o || type_write_o || seq_load_o |-> idle_i)
  else $error("table command while a packet is open");
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_ni) ack && write && defer && pending_q |-> err)
  else $error("deferred command overwrote a waiting one");
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
    reg_req_i.valid && !acked_q && running_q |-> ack)
  else $error("register access not answered at once");

endmodule
