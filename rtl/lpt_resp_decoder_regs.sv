module lpt_resp_decoder_regs
  import lpt_pkg::*;
#(
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t,
    localparam int unsigned NumFields = 6,
    localparam int unsigned NumKeys = 4,
    localparam int unsigned OffW = 16,
    localparam int unsigned IdxW = $clog2(NumTemplates)
) (
    input  logic clk,
    input  logic rst_ni,
    input  req_t reg_req_i,
    output rsp_t reg_rsp_o,
    input  logic idle_i,

    // staging registers and their load checks
    output logic [          2:0]           stage_kind_o,
    output logic [NumFields-1:0]           stage_enable_o,
    output logic [NumFields-1:0][OffW-1:0] stage_start_o,
    input  logic [          2:0]           stage_code_i,
    input  logic [     OffW-1:0]           stage_extent_i,
    input  logic [  NumKeys-1:0][OffW-1:0] stage_last_i,

    // table commands, applied while idle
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

    // response stream
    output logic       resp_reset_o,
    input  logic [3:0] resp_state_i,
    input  logic       count_malformed_i,
    input  logic       count_response_i
);

  localparam int unsigned WordW = 12;
  localparam int unsigned CountW = 32;
  localparam int unsigned PendingBit = 8;

  // the feed decoder's offsets, as word addresses
  localparam logic [WordW-1:0] WordKind = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] WordId = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] WordPrice = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] WordSize = WordW'('h00C >> 2);
  localparam logic [WordW-1:0] WordSide = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] WordOrderId = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] WordCmd = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] WordStatus = WordW'('h01C >> 2);
  localparam logic [WordW-1:0] WordExtent = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] WordValid = WordW'('h024 >> 2);
  localparam logic [WordW-1:0] WordLeaves = WordW'('h028 >> 2);
  localparam logic [WordW-1:0] WordTypeBase = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] WordMalformed = WordW'('h210 >> 2);
  localparam logic [WordW-1:0] WordResponses = WordW'('h220 >> 2);
  localparam logic [WordW-1:0] WordRespReset = WordW'('h240 >> 2);
  localparam logic [WordW-1:0] WordRespState = WordW'('h244 >> 2);

  localparam logic [1:0] OpLoad = 2'd0;
  localparam logic [1:0] OpReadBack = 2'd1;
  localparam logic [1:0] OpInvalidate = 2'd2;

  typedef enum logic [1:0] {
    DeferLoad,
    DeferInvalidate,
    DeferType
  } defer_e;

  // a deferred command holds what it took in its acknowledge cycle
  typedef struct packed {
    defer_e op;
    logic [IdxW-1:0] index;
    logic load_ok;
    logic [2:0] kind;
    logic [NumFields-1:0] enable;
    logic [NumFields-1:0][OffW-1:0] start;
    logic [NumKeys-1:0][OffW-1:0] last;
    logic [OffW-1:0] extent;
    logic [7:0] type_value;
    logic type_valid;
  } defer_t;

  logic [2:0] kind_q;
  logic [NumFields-1:0] enable_q;
  logic [NumFields-1:0][OffW-1:0] start_q;
  logic [2:0] code_q;
  logic pending_q;
  defer_t defer_q;
  defer_t defer_d;
  logic acked_q;
  logic running_q;
  logic [CountW-1:0] malformed_count_q;
  logic [CountW-1:0] response_count_q;

  // decode of the request
  logic [WordW-1:0] word;
  logic [1:0] op;
  logic request;
  logic ack;
  logic write;
  logic mapped;
  logic field_word;
  logic type_word;
  logic [2:0] field;
  logic defer;
  logic refuse;
  logic err;
  logic [31:0] rdata;
  logic unused_strobe;

  assign word = reg_req_i.addr[13:2];
  assign op = reg_req_i.wdata[9:8];
  assign write = reg_req_i.write;
  assign unused_strobe = ^reg_req_i.wstrb;

  // no request is taken in the cycle after an acknowledge, which also covers
  // the cycle that the load checks lag the staging registers
  assign request = reg_req_i.valid && !acked_q && running_q;
  assign ack = request;

  assign type_word = word[WordW-1:4] == WordTypeBase[WordW-1:4];

  always_comb begin
    field_word = 1'b1;
    case (word)
      WordId: field = 3'd0;
      WordPrice: field = 3'd1;
      WordSize: field = 3'd2;
      WordSide: field = 3'd3;
      WordOrderId: field = 3'd4;
      WordLeaves: field = 3'd5;
      default: begin
        field = 3'd0;
        field_word = 1'b0;
      end
    endcase
  end

  always_comb begin
    mapped = 1'b1;
    defer  = 1'b0;
    err    = 1'b0;
    rdata  = '0;
    if (reg_req_i.addr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (field_word) begin
      rdata = {enable_q[field], 15'd0, start_q[field]};
    end else if (type_word) begin
      rdata = {23'd0, type_valid_i[word[IdxW-1:0]], type_value_i[word[IdxW-1:0]]};
      defer = write;
    end else begin
      case (word)
        WordKind: rdata = 32'(kind_q);
        WordCmd: begin
          defer = write && (op == OpLoad || op == OpInvalidate);
          err   = write && (op == 2'd3 || (op == OpLoad && stage_code_i != 3'd0));
        end
        WordStatus: begin
          rdata = 32'(code_q);
          rdata[PendingBit] = pending_q;
        end
        WordExtent: rdata = 32'(stage_extent_i);
        WordValid: rdata = 32'(tmpl_valid_i);
        WordMalformed: rdata = malformed_count_q;
        WordResponses: rdata = response_count_q;
        WordRespReset: rdata = '0;
        WordRespState: rdata = 32'(resp_state_i);
        default: mapped = 1'b0;
      endcase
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
  end

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.ack = ack;
    reg_rsp_o.err = ack && err;
    reg_rsp_o.rdata = ack ? rdata : '0;
  end

  // deferred command
  always_comb begin
    defer_d.index = reg_req_i.wdata[IdxW-1:0];
    defer_d.op = (op == OpLoad) ? DeferLoad : DeferInvalidate;
    if (type_word) begin
      defer_d.index = word[IdxW-1:0];
      defer_d.op = DeferType;
    end
    defer_d.load_ok = stage_code_i == 3'd0;
    defer_d.kind = kind_q;
    defer_d.enable = enable_q;
    defer_d.start = start_q;
    defer_d.last = stage_last_i;
    defer_d.extent = stage_extent_i;
    defer_d.type_value = reg_req_i.wdata[7:0];
    defer_d.type_valid = reg_req_i.wdata[8];
  end

  logic apply;
  logic command;

  assign apply = pending_q && idle_i;
  assign command = ack && write && mapped;

  assign load_o = apply && defer_q.op == DeferLoad;
  assign invalidate_o = apply && defer_q.op == DeferInvalidate;
  assign type_write_o = apply && defer_q.op == DeferType;
  assign load_ok_o = defer_q.load_ok;
  assign load_kind_o = defer_q.kind;
  assign load_enable_o = defer_q.enable;
  assign load_start_o = defer_q.start;
  assign load_last_o = defer_q.last;
  assign load_extent_o = defer_q.extent;
  assign cmd_index_o = defer_q.index;
  assign type_index_o = defer_q.index;
  assign type_value_o = defer_q.type_value;
  assign type_valid_o = defer_q.type_valid;
  assign readback_index_o = reg_req_i.wdata[IdxW-1:0];
  assign resp_reset_o = command && word == WordRespReset;

  // staging registers, command buffer and status
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
      enable_q <= '0;
      start_q <= '0;
      code_q <= '0;
      pending_q <= 1'b0;
      acked_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      acked_q   <= ack;

      if (ack && write && defer && !refuse) begin
        pending_q <= 1'b1;
        if (word == WordCmd && op == OpLoad) begin
          code_q <= stage_code_i;
        end
      end else if (apply) begin
        pending_q <= 1'b0;
      end

      if (command && word == WordKind) begin
        kind_q <= reg_req_i.wdata[2:0];
      end
      if (command && field_word) begin
        enable_q[field] <= reg_req_i.wdata[31];
        start_q[field]  <= reg_req_i.wdata[OffW-1:0];
      end
      if (command && word == WordCmd && op == OpReadBack) begin
        kind_q   <= readback_kind_i;
        enable_q <= readback_enable_i;
        start_q  <= readback_start_i;
      end
    end
  end

  // deferred command, read only while pending
  always_ff @(posedge clk) begin
    if (ack && write && defer && !refuse) begin
      defer_q <= defer_d;
    end
  end

  // counters, wrapping
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      malformed_count_q <= '0;
      response_count_q  <= '0;
    end else begin
      malformed_count_q <= malformed_count_q + CountW'(count_malformed_i);
      response_count_q  <= response_count_q + CountW'(count_response_i);
    end
  end

  assign stage_kind_o   = kind_q;
  assign stage_enable_o = enable_q;
  assign stage_start_o  = start_q;

  // assertions
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register request acknowledged twice");

  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");

  a_ack_at_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
    reg_req_i.valid && !acked_q && running_q |-> reg_rsp_o.ack)
  else $error("register access not answered at once");

  a_commands_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
    load_o || invalidate_o || type_write_o |-> idle_i)
  else $error("table command with a response beat at the input");

  a_refused_keeps :
  assert property (@(posedge clk) disable iff (!rst_ni)
    ack && write && defer && pending_q |-> reg_rsp_o.err)
  else $error("deferred command taken over a waiting one");

endmodule
