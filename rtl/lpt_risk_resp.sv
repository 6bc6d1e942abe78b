module lpt_risk_resp
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type resp_t = lpt_pkg::resp_t,
    parameter type rec_t = lpt_pkg::resp_rec_t,
    localparam int unsigned NumEntries = Cfg.NumOrderEntries,
    localparam int unsigned TableIndexW = $clog2(NumEntries),
    localparam int unsigned CounterW = OrderIdW - EntryW,
    localparam int unsigned LevelW = 9,
    localparam int unsigned QueueLevelW = $clog2(Cfg.NumRespEntries + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_ni,
    input  resp_t                                 resp_i,
    input  vbus_t                                 vbus_i,
    input  vsb_t                                  vsb_i,
    // order table after this cycle's releases
    input  logic  [NumEntries-1:0]                open_i,
    input  logic  [NumEntries-1:0][ContractW-1:0] entry_contract_i,
    input  logic  [NumEntries-1:0]                entry_sell_i,
    input  logic  [NumEntries-1:0][    SizeW-1:0] entry_qty_i,
    input  logic  [NumEntries-1:0][ CounterW-1:0] entry_counter_i,
    // judged response, applied to the table at the end of this cycle
    output rec_t                                  resp_rec_o,
    output logic  [    EntryW-1:0]                entry_o,
    output logic  [     SizeW-1:0]                remaining_o,
    output logic                                  fill_o,
    output logic                                  close_o,
    output logic                                  applied_o,
    output logic                                  dropped_o,
    output logic                                  ignored_o,
    // the same response one cycle later, for the totals
    output logic                                  total_valid_o,
    output logic                                  total_fill_o,
    output logic                                  total_overfill_o,
    output logic  [ ContractW-1:0]                total_contract_o,
    output logic                                  total_sell_o,
    output logic  [     SizeW-1:0]                total_open_o,
    output logic  [     SizeW-1:0]                total_size_o,
    output logic                                  lost_o,
    output logic  [    LevelW-1:0]                level_o
);

  logic total_valid_q;
  logic total_fill_q;
  logic total_overfill_q;
  logic [ContractW-1:0] total_contract_q;
  logic total_sell_q;
  logic [SizeW-1:0] total_open_q;
  logic [SizeW-1:0] total_size_q;

  // response queue
  resp_t resp_head;
  logic resp_head_bad;
  logic [QueueLevelW-1:0] queue_level;

  lpt_resp_queue #(
      .resp_t        (resp_t),
      .Depth         (Cfg.NumRespEntries),
      .NumFrameGroups(Cfg.NumRespGroups)
  ) u_resp_queue (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .resp_i    (resp_i),
      .vbus_i    (vbus_i),
      .vsb_i     (vsb_i),
      .head_o    (resp_head),
      .head_bad_o(resp_head_bad),
      .lost_o    (lost_o),
      .level_o   (queue_level)
  );

  assign level_o = LevelW'(queue_level);

  // response judged against the order table in cycle u
  logic [EntryW-1:0] resp_entry;
  logic [TableIndexW-1:0] resp_index;
  logic [CounterW-1:0] resp_counter;
  logic resp_is_response;
  logic resp_open;
  logic [SizeW-1:0] remaining;
  logic resp_over;
  logic [SizeW-1:0] moved;
  resp_outcome_e outcome;
  logic resp_takes_effect;
  logic resp_fill;
  logic resp_close;

  assign resp_entry = resp_head.order_id[EntryW-1:0];
  assign resp_index = resp_entry[TableIndexW-1:0];
  assign resp_counter = resp_head.order_id[OrderIdW-1:EntryW];
  assign resp_is_response = (resp_head.kind == KindAccepted) || (resp_head.kind == KindFill)
                         || (resp_head.kind == KindDone) || (resp_head.kind == KindCancel)
                         || (resp_head.kind == KindReject);
  // an order ID past the table is never open
  assign resp_open = (32'(resp_entry) < NumEntries) && open_i[resp_index];
  assign remaining = entry_qty_i[resp_index];
  assign resp_over = (resp_head.size > remaining);
  assign moved = resp_over ? remaining : resp_head.size;

  always_comb begin
    if (resp_head_bad) begin
      outcome = RespDropped;
    end else if (!resp_is_response) begin
      outcome = RespNotResponse;
    end else if (!resp_open) begin
      outcome = RespUnknown;
    end else if (entry_counter_i[resp_index] != resp_counter) begin
      outcome = RespStale;
    end else if ((resp_head.kind == KindFill) && resp_over) begin
      outcome = RespOverfill;
    end else begin
      outcome = RespApplied;
    end
  end

  assign resp_takes_effect = resp_head.valid
                          && ((outcome == RespApplied) || (outcome == RespOverfill));
  assign resp_fill = resp_takes_effect && (resp_head.kind == KindFill);
  assign resp_close = resp_takes_effect && ((resp_head.kind == KindDone)
                   || (resp_head.kind == KindCancel) || (resp_head.kind == KindReject));

  // totals follow in u + 1
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
      total_fill_q <= 1'b0;
      total_overfill_q <= 1'b0;
    end else begin
      total_valid_q <= resp_fill || resp_close;
      total_fill_q <= resp_fill;
      total_overfill_q <= resp_fill && resp_over;
    end
  end

  always_ff @(posedge clk) begin
    total_contract_q <= entry_contract_i[resp_index];
    total_sell_q <= entry_sell_i[resp_index];
    total_open_q <= resp_fill ? moved : remaining;
    total_size_q <= resp_head.size;
  end

  // response record in u + 1
  logic rec_valid_q;
  rec_t rec_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= resp_head.valid;
    end
  end

  always_ff @(posedge clk) begin
    rec_q.valid <= 1'b1;
    rec_q.outcome <= outcome;
    rec_q.kind <= resp_head.kind;
    rec_q.frame_id <= resp_head.frame_id;
    rec_q.order_id <= resp_head.order_id;
    rec_q.price <= resp_head.price;
    rec_q.size <= resp_head.size;
    rec_q.leaves <= resp_head.leaves;
  end

  always_comb begin
    resp_rec_o = rec_q;
    resp_rec_o.valid = rec_valid_q;
  end

  assign entry_o = resp_entry;
  assign remaining_o = remaining - moved;
  assign fill_o = resp_fill;
  assign close_o = resp_close;
  assign applied_o = resp_takes_effect;
  assign dropped_o = resp_head.valid && (outcome == RespDropped);
  assign ignored_o = resp_head.valid && ((outcome == RespUnknown) || (outcome == RespStale)
                  || (outcome == RespNotResponse));
  assign total_valid_o = total_valid_q;
  assign total_fill_o = total_fill_q;
  assign total_overfill_o = total_overfill_q;
  assign total_contract_o = total_contract_q;
  assign total_sell_o = total_sell_q;
  assign total_open_o = total_open_q;
  assign total_size_o = total_size_q;

  // the queue keeps no stamp
  // verilator lint_off UNUSEDSIGNAL
  tod_t unused_stamp;
  assign unused_stamp = resp_head.stamp;
  // verilator lint_on UNUSEDSIGNAL

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_ni) resp_head.valid |-> $onehot(
      {applied_o, dropped_o, ignored_o}
  ))
  else $error("response without exactly one outcome");
  a_moved_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) fill_o |-> moved <= remaining)
  else $error("fill moved more than the remaining quantity");
  a_fill_or_close :
  assert property (@(posedge clk) disable iff (!rst_ni) !(fill_o && close_o))
  else $error("response both fills and closes");

endmodule
