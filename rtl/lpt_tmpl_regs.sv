module lpt_tmpl_regs
  import lpt_pkg::*;
#(
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t,
    parameter int unsigned ValueW = 1,
    localparam int unsigned NumFields = 6,
    localparam int unsigned NumKeys = 4,
    localparam int unsigned OffW = 16,
    localparam int unsigned IdxW = $clog2(NumTemplates),
    localparam int unsigned NumLanes = 8
) (
    input  logic clk,
    input  logic rst_ni,
    input  req_t reg_req_i,
    output rsp_t reg_rsp_o,
    input  logic idle_i,

    // words of the decoder's own register block
    output logic              ack_o,
    input  logic              local_hit_i,
    input  logic [      31:0] local_rdata_i,
    input  logic              local_defer_i,
    input  logic [ValueW-1:0] local_value_i,
    output logic              local_apply_o,
    output logic [  IdxW-1:0] local_index_o,
    output logic [ValueW-1:0] local_value_o,

    // type lookup for every lane of the input beat
    input  logic [NumLanes-1:0][     7:0] lane_byte_i,
    output logic [NumLanes-1:0]           lane_hit_o,
    output logic [NumLanes-1:0][IdxW-1:0] lane_tmpl_o,
    output logic [NumLanes-1:0][OffW-1:0] lane_extent_o,

    // template read for the extraction stage
    input  logic      [   IdxW-1:0]           read_index_i,
    output msg_kind_e                         read_kind_o,
    output logic      [NumKeys-1:0]           read_enable_o,
    output logic      [NumKeys-1:0][OffW-1:0] read_end_o,
    output logic      [   OffW-1:0]           read_extent_o,

    // template read for the response path
    input  logic      [     IdxW-1:0]           resp_index_i,
    output msg_kind_e                           resp_kind_o,
    output logic      [NumFields-1:0]           resp_enable_o,
    output logic      [NumFields-1:0][OffW-1:0] resp_start_o
);

  localparam int unsigned WordW = 12;
  localparam int unsigned FieldLeaves = 5;
  localparam int unsigned PendingBit = 8;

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

  localparam logic [1:0] OpLoad = 2'd0;
  localparam logic [1:0] OpReadBack = 2'd1;
  localparam logic [1:0] OpInvalidate = 2'd2;

  typedef enum logic [1:0] {
    CmdLoad,
    CmdInvalidate,
    CmdType,
    CmdLocal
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
    logic [ValueW-1:0] value;
  } cmd_t;

  // template table
  logic [2:0] stage_code;
  logic [OffW-1:0] stage_extent;
  logic [NumKeys-1:0][OffW-1:0] stage_last;
  logic load;
  logic invalidate;
  logic type_write;
  logic [NumTemplates-1:0] tmpl_valid;
  logic [NumTemplates-1:0][7:0] type_values;
  logic [NumTemplates-1:0] type_valids;
  logic [2:0] readback_kind;
  logic [NumFields-1:0] readback_enable;
  logic [NumFields-1:0][OffW-1:0] readback_start;

  // staging registers, command buffer and status
  logic [2:0] kind_q;
  logic [NumFields-1:0] enable_q;
  logic [NumFields-1:0][OffW-1:0] start_q;
  logic [2:0] status_q;
  logic pending_q;
  cmd_t cmd_q;
  cmd_t cmd_d;
  logic acked_q;
  logic running_q;

  // decode of the request
  logic [WordW-1:0] word;
  logic [2:0] field;
  logic [1:0] op;
  logic write;
  logic request;
  logic ack;
  logic field_word;
  logic type_word;
  logic hit;
  logic mapped;
  logic defer;
  logic take;
  logic refuse;
  logic accept;
  logic err;
  logic [31:0] tmpl_rdata;
  logic [31:0] rdata;
  logic command;
  logic apply;
  logic unused_strobe;

  assign word = reg_req_i.addr[13:2];
  assign field = (word == WordLeaves) ? 3'(FieldLeaves) : 3'(word - WordFieldFirst);
  assign op = reg_req_i.wdata[9:8];
  assign write = reg_req_i.write;
  assign unused_strobe = ^reg_req_i.wstrb;
  assign field_word = (word >= WordFieldFirst && word <= WordFieldLast) || word == WordLeaves;
  assign type_word = word >= WordTypeFirst && word <= WordTypeLast;

  // the load checks lag the staging registers by one cycle, which the bus
  // never fills because no request is taken in the cycle after an acknowledge
  assign request = reg_req_i.valid && !acked_q && running_q;
  assign ack = request;

  always_comb begin
    hit = 1'b1;
    defer = 1'b0;
    err = 1'b0;
    tmpl_rdata = '0;
    if (reg_req_i.addr[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (word == WordKind) begin
      tmpl_rdata = 32'(kind_q);
    end else if (field_word) begin
      for (int index = 0; index < NumFields; index++) begin
        if (field == 3'(index)) begin
          tmpl_rdata = {enable_q[index], 15'd0, start_q[index]};
        end
      end
    end else if (word == WordCmd) begin
      if (write) begin
        defer = (op == OpLoad) || (op == OpInvalidate);
        err   = (op == 2'd3) || (op == OpLoad && stage_code != 3'd0);
      end
    end else if (word == WordStatus) begin
      tmpl_rdata = 32'(status_q);
      tmpl_rdata[PendingBit] = pending_q;
    end else if (word == WordExtent) begin
      tmpl_rdata = 32'(stage_extent);
    end else if (word == WordValid) begin
      tmpl_rdata = 32'(tmpl_valid);
    end else if (type_word) begin
      tmpl_rdata = {23'd0, type_valids[word[IdxW-1:0]], type_values[word[IdxW-1:0]]};
      defer = write;
    end else begin
      hit = 1'b0;
    end
  end

  // one command waits at a time, from the template words or the decoder's own
  assign mapped = hit || local_hit_i;
  assign take = (hit && defer) || (local_hit_i && local_defer_i);
  assign refuse = take && pending_q;
  assign accept = ack && take && !pending_q;
  assign command = ack && write && hit;

  always_comb begin
    rdata = '0;
    if (!write && hit) begin
      rdata = tmpl_rdata;
    end else if (!write && local_hit_i) begin
      rdata = local_rdata_i;
    end
  end

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.ack = ack;
    reg_rsp_o.err = ack && (!mapped || err || refuse);
    reg_rsp_o.rdata = ack ? rdata : '0;
  end

  assign ack_o = ack;

  // deferred command
  always_comb begin
    cmd_d.op = CmdType;
    cmd_d.index = reg_req_i.wdata[IdxW-1:0];
    cmd_d.load_ok = stage_code == 3'd0;
    cmd_d.kind = kind_q;
    cmd_d.enable = enable_q;
    cmd_d.start = start_q;
    cmd_d.last = stage_last;
    cmd_d.extent = stage_extent;
    cmd_d.type_value = reg_req_i.wdata[7:0];
    cmd_d.type_valid = reg_req_i.wdata[8];
    cmd_d.value = local_value_i;
    if (!hit) begin
      cmd_d.op = CmdLocal;
    end else if (word == WordCmd) begin
      cmd_d.op = (op == OpLoad) ? CmdLoad : CmdInvalidate;
    end else begin
      cmd_d.index = word[IdxW-1:0];
    end
  end

  assign apply = pending_q && idle_i;
  assign load = apply && cmd_q.op == CmdLoad;
  assign invalidate = apply && cmd_q.op == CmdInvalidate;
  assign type_write = apply && cmd_q.op == CmdType;
  assign local_apply_o = apply && cmd_q.op == CmdLocal;
  assign local_index_o = cmd_q.index;
  assign local_value_o = cmd_q.value;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
      enable_q <= '0;
      start_q <= '0;
      status_q <= '0;
      pending_q <= 1'b0;
      cmd_q <= '0;
      acked_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      acked_q   <= ack;

      pending_q <= accept || (pending_q && !apply);
      if (accept) begin
        cmd_q <= cmd_d;
      end
      if (accept && hit && word == WordCmd && op == OpLoad) begin
        status_q <= stage_code;
      end

      if (command && word == WordKind) begin
        kind_q <= reg_req_i.wdata[2:0];
      end
      if (command && field_word) begin
        for (int index = 0; index < NumFields; index++) begin
          if (field == 3'(index)) begin
            enable_q[index] <= reg_req_i.wdata[31];
            start_q[index]  <= reg_req_i.wdata[OffW-1:0];
          end
        end
      end
      if (command && word == WordCmd && op == OpReadBack) begin
        kind_q   <= readback_kind;
        enable_q <= readback_enable;
        start_q  <= readback_start;
      end
    end
  end

  lpt_tmpl_table u_table (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .stage_kind_i     (kind_q),
      .stage_enable_i   (enable_q),
      .stage_start_i    (start_q),
      .stage_code_o     (stage_code),
      .stage_extent_o   (stage_extent),
      .stage_last_o     (stage_last),
      .load_i           (load),
      .load_ok_i        (cmd_q.load_ok),
      .load_kind_i      (cmd_q.kind),
      .load_enable_i    (cmd_q.enable),
      .load_start_i     (cmd_q.start),
      .load_last_i      (cmd_q.last),
      .load_extent_i    (cmd_q.extent),
      .invalidate_i     (invalidate),
      .cmd_index_i      (cmd_q.index),
      .type_write_i     (type_write),
      .type_index_i     (cmd_q.index),
      .type_value_i     (cmd_q.type_value),
      .type_valid_i     (cmd_q.type_valid),
      .tmpl_valid_o     (tmpl_valid),
      .type_value_o     (type_values),
      .type_valid_o     (type_valids),
      .readback_index_i (reg_req_i.wdata[IdxW-1:0]),
      .readback_kind_o  (readback_kind),
      .readback_enable_o(readback_enable),
      .readback_start_o (readback_start),
      .lane_byte_i      (lane_byte_i),
      .lane_hit_o       (lane_hit_o),
      .lane_tmpl_o      (lane_tmpl_o),
      .lane_extent_o    (lane_extent_o),
      .read_index_i     (read_index_i),
      .read_kind_o      (read_kind_o),
      .read_enable_o    (read_enable_o),
      .read_end_o       (read_end_o),
      .read_extent_o    (read_extent_o),
      .resp_index_i     (resp_index_i),
      .resp_kind_o      (resp_kind_o),
      .resp_enable_o    (resp_enable_o),
      .resp_start_o     (resp_start_o)
  );

  // assertions
  a_one_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register request acknowledged twice");

  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");

  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
    reg_req_i.valid && !acked_q && running_q |-> reg_rsp_o.ack)
  else $error("register access not answered at once");

  a_commands_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
    load || invalidate || type_write || local_apply_o |-> idle_i)
  else $error("table command while a packet is open");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_ni) ack && write && take && pending_q |-> reg_rsp_o.err)
  else $error("deferred command overwrote a waiting one");

  a_local_apart :
  assert property (@(posedge clk) disable iff (!rst_ni) !(hit && local_hit_i))
  else $error("decoder word on a template offset");

  a_local_defer_write :
  assert property (@(posedge clk) disable iff (!rst_ni) local_hit_i && local_defer_i |-> write)
  else $error("deferred command of the decoder on a read");

endmodule
