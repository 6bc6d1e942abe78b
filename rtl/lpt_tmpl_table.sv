module lpt_tmpl_table
  import lpt_pkg::*;
#(
    localparam int unsigned NumFields = 6,
    localparam int unsigned NumKeys = 4,
    localparam int unsigned OffW = 16,
    localparam int unsigned IdxW = $clog2(NumTemplates),
    localparam int unsigned NumLanes = 8
) (
    input logic clk,
    input logic rst_ni,

    // staging registers
    input  logic [          2:0]           stage_kind_i,
    input  logic [NumFields-1:0]           stage_enable_i,
    input  logic [NumFields-1:0][OffW-1:0] stage_start_i,
    output logic [          2:0]           stage_code_o,
    output logic [     OffW-1:0]           stage_extent_o,
    output logic [  NumKeys-1:0][OffW-1:0] stage_last_o,

    // commands, applied in the cycle they are given
    input logic                           load_i,
    input logic                           load_ok_i,
    input logic [          2:0]           load_kind_i,
    input logic [NumFields-1:0]           load_enable_i,
    input logic [NumFields-1:0][OffW-1:0] load_start_i,
    input logic [  NumKeys-1:0][OffW-1:0] load_last_i,
    input logic [     OffW-1:0]           load_extent_i,
    input logic                           invalidate_i,
    input logic [     IdxW-1:0]           cmd_index_i,
    input logic                           type_write_i,
    input logic [     IdxW-1:0]           type_index_i,
    input logic [          7:0]           type_value_i,
    input logic                           type_valid_i,

    // host view
    output logic [NumTemplates-1:0]           tmpl_valid_o,
    output logic [NumTemplates-1:0][     7:0] type_value_o,
    output logic [NumTemplates-1:0]           type_valid_o,
    input  logic [        IdxW-1:0]           readback_index_i,
    output logic [             2:0]           readback_kind_o,
    output logic [   NumFields-1:0]           readback_enable_o,
    output logic [   NumFields-1:0][OffW-1:0] readback_start_o,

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

  // field numbers, the first four are the record fields
  localparam int unsigned FieldPrice = 1;
  localparam int unsigned FieldSide = 3;
  localparam int unsigned FieldOrderId = 4;

  // field sets by kind
  localparam logic [NumFields-1:0] FieldsCash = 6'b000011;
  localparam logic [NumFields-1:0] FieldsFutures = 6'b001111;
  localparam logic [NumFields-1:0] FieldsResponse = 6'b010000;
  localparam logic [NumFields-1:0] FieldsResponseAllowed = 6'b110110;

  localparam int unsigned EndW = OffW + 1;
  localparam logic [EndW-1:0] LastByte = EndW'(65534);

  localparam logic [2:0] CodeOk = 3'd0;
  localparam logic [2:0] CodeFieldSet = 3'd2;
  localparam logic [2:0] CodeRange = 3'd3;
  localparam logic [2:0] CodeHeader = 3'd4;
  localparam logic [2:0] CodeOverlap = 3'd5;
  localparam logic [2:0] CodePriceEarly = 3'd6;
  localparam logic [2:0] CodeKeyLate = 3'd7;

  function automatic logic [EndW-1:0] field_span(int unsigned field);
    case (field)
      FieldSide: return EndW'(0);
      FieldOrderId: return EndW'(7);
      default: return EndW'(3);
    endcase
  endfunction

  typedef struct packed {
    msg_kind_e kind;
    logic [NumFields-1:0] enable;
    logic [NumFields-1:0][OffW-1:0] start;
    logic [NumKeys-1:0][OffW-1:0] last;
    logic [OffW-1:0] extent;
  } tmpl_t;

  tmpl_t [NumTemplates-1:0] tmpl_q;
  logic [NumTemplates-1:0] tmpl_valid_q;
  logic [NumTemplates-1:0][7:0] type_value_q;
  logic [NumTemplates-1:0] type_valid_q;

  logic [2:0] code_q;
  logic [2:0] code_d;
  logic [OffW-1:0] extent_q;
  logic [OffW-1:0] extent_d;
  logic [NumFields-1:0][EndW-1:0] stage_end;
  logic [NumKeys-1:0][OffW-1:0] stage_last_q;

  // staging checks
  always_comb begin
    logic [NumFields-1:0] required;
    logic [NumFields-1:0] allowed;
    logic range_bad;
    logic header_bad;
    logic overlap_bad;
    logic price_early;
    logic key_late;
    logic trigger_kind;
    logic [EndW-1:0] key_limit;

    for (int field = 0; field < NumFields; field++) begin
      stage_end[field] = EndW'(stage_start_i[field]) + field_span(field);
    end

    required = '0;
    allowed  = '0;
    case (stage_kind_i)
      KindCash: begin
        required = FieldsCash;
        allowed  = FieldsCash;
      end
      KindFutures: begin
        required = FieldsFutures;
        allowed  = FieldsFutures;
      end
      KindAccepted, KindFill, KindDone, KindCancel, KindReject: begin
        required = FieldsResponse;
        allowed  = FieldsResponseAllowed;
      end
      default: ;
    endcase
    trigger_kind = (stage_kind_i == KindCash) || (stage_kind_i == KindFutures);

    range_bad = 1'b0;
    header_bad = 1'b0;
    overlap_bad = 1'b0;
    extent_d = '0;
    for (int field = 0; field < NumFields; field++) begin
      if (stage_enable_i[field]) begin
        range_bad |= stage_end[field] > LastByte;
        header_bad |= stage_start_i[field] < OffW'(3);
        if (stage_end[field][OffW-1:0] + 1'b1 > extent_d) begin
          extent_d = stage_end[field][OffW-1:0] + 1'b1;
        end
      end
      for (int other = field + 1; other < NumFields; other++) begin
        if (stage_enable_i[field] && stage_enable_i[other] &&
            !(stage_end[field] < EndW'(stage_start_i[other]) ||
              stage_end[other] < EndW'(stage_start_i[field]))) begin
          overlap_bad = 1'b1;
        end
      end
    end

    price_early = trigger_kind && (stage_start_i[FieldPrice] < OffW'(7));
    key_limit = EndW'(stage_start_i[FieldPrice]) + EndW'(11);
    key_late = 1'b0;
    for (int field = 0; field < NumKeys; field++) begin
      if (trigger_kind && stage_enable_i[field] && stage_end[field] > key_limit) begin
        key_late = 1'b1;
      end
    end

    if ((stage_enable_i & required) != required || (stage_enable_i & ~allowed) != '0) begin
      code_d = CodeFieldSet;
    end else if (range_bad) begin
      code_d = CodeRange;
    end else if (header_bad) begin
      code_d = CodeHeader;
    end else if (overlap_bad) begin
      code_d = CodeOverlap;
    end else if (price_early) begin
      code_d = CodePriceEarly;
    end else if (key_late) begin
      code_d = CodeKeyLate;
    end else begin
      code_d = CodeOk;
    end
  end

  // the check result lags the staging registers by one cycle, and a command
  // never follows a staging write in the next cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= CodeOk;
      extent_q <= '0;
      stage_last_q <= '0;
    end else begin
      code_q   <= code_d;
      extent_q <= extent_d;
      for (int field = 0; field < NumKeys; field++) begin
        stage_last_q[field] <= stage_end[field][OffW-1:0];
      end
    end
  end

  assign stage_code_o   = code_q;
  assign stage_extent_o = extent_q;
  assign stage_last_o   = stage_last_q;

  // table writes
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tmpl_q <= '0;
      tmpl_valid_q <= '0;
      type_value_q <= '0;
      type_valid_q <= '0;
    end else begin
      if (load_i) begin
        tmpl_valid_q[cmd_index_i] <= load_ok_i;
        if (load_ok_i) begin
          tmpl_q[cmd_index_i].kind   <= msg_kind_e'(load_kind_i);
          tmpl_q[cmd_index_i].enable <= load_enable_i;
          tmpl_q[cmd_index_i].start  <= load_start_i;
          tmpl_q[cmd_index_i].last   <= load_last_i;
          tmpl_q[cmd_index_i].extent <= load_extent_i;
        end
      end else if (invalidate_i) begin
        tmpl_valid_q[cmd_index_i] <= 1'b0;
      end

      if (type_write_i) begin
        type_value_q[type_index_i] <= type_value_i;
        type_valid_q[type_index_i] <= type_valid_i;
      end
    end
  end

  // host view
  assign tmpl_valid_o = tmpl_valid_q;
  assign type_value_o = type_value_q;
  assign type_valid_o = type_valid_q;
  assign readback_kind_o = tmpl_q[readback_index_i].kind;
  assign readback_enable_o = tmpl_q[readback_index_i].enable;
  assign readback_start_o = tmpl_q[readback_index_i].start;

  // type lookup, lowest entry wins
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_hit_o[lane]  = 1'b0;
      lane_tmpl_o[lane] = '0;
      for (int entry = NumTemplates - 1; entry >= 0; entry--) begin
        if (type_valid_q[entry] && tmpl_valid_q[entry] && type_value_q[entry] == lane_byte_i[lane]) begin
          lane_hit_o[lane]  = 1'b1;
          lane_tmpl_o[lane] = IdxW'(entry);
        end
      end
      lane_extent_o[lane] = tmpl_q[lane_tmpl_o[lane]].extent;
    end
  end

  // template read
  assign read_kind_o = tmpl_q[read_index_i].kind;
  assign read_enable_o = tmpl_q[read_index_i].enable[NumKeys-1:0];
  assign read_end_o = tmpl_q[read_index_i].last;
  assign read_extent_o = tmpl_q[read_index_i].extent;
  assign resp_kind_o = tmpl_q[resp_index_i].kind;
  assign resp_enable_o = tmpl_q[resp_index_i].enable;
  assign resp_start_o = tmpl_q[resp_index_i].start;

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_ni) !(load_i && invalidate_i))
  else $error("template load and invalidate in one cycle");
  a_loaded_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) load_i && load_ok_i |=> tmpl_valid_q[$past(
      cmd_index_i
  )])
  else $error("accepted template not valid");

endmodule
