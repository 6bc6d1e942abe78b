module lpt_risk_resp
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type resp_t = lpt_pkg::resp_t,
    parameter type rec_t = lpt_pkg::resp_rec_t,
    parameter int unsigned Session = 0,
    localparam int unsigned NumEntries = Cfg.NumOrderEntries,
    localparam int unsigned TableIndexW = $clog2(NumEntries),
    localparam int unsigned CounterW = OrderIdW - EntryW,
    localparam int unsigned LevelW = 9,
    localparam int unsigned QueueLevelW = $clog2(Cfg.NumRespEntries + 1),
    localparam int unsigned EarlyW = $clog2(Cfg.NumRespEntries + 2)
) (
    input  logic                                  clk,
    input  logic                                  rst_ni,
    input  resp_t                                 resp_i,
    input  logic                                  tag_i,
    input  logic                                  fail_i,
    input  vbus_t                                 vbus_i,
    input  vsb_t                                  vsb_i,
    // host fill or close in its acknowledge cycle
    input  logic                                  host_valid_i,
    input  logic                                  host_close_i,
    input  logic  [  OrderIdW-1:0]                host_id_i,
    input  logic  [     SizeW-1:0]                host_qty_i,
    input  logic  [    PriceW-1:0]                host_price_i,
    // order table after this cycle's releases
    input  logic  [NumEntries-1:0]                open_i,
    input  logic  [NumEntries-1:0]                orphan_i,
    input  logic  [NumEntries-1:0]                orphan_early_i,
    input  logic  [NumEntries-1:0]                entry_session_i,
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
    output logic                                  not_applied_o,
    output logic                                  host_resolved_o,
    output logic                                  host_unknown_o,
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

  // host command, in the queue's slot from x + 1
  typedef struct packed {
    logic close;
    logic [OrderIdW-1:0] id;
    logic [SizeW-1:0] qty;
    logic [PriceW-1:0] price;
  } host_cmd_t;

  logic host_slot_q;
  logic host_read_q;
  logic host_head_q;
  host_cmd_t host_slot_cmd_q;
  host_cmd_t host_cmd_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_slot_q <= 1'b0;
      host_read_q <= 1'b0;
      host_head_q <= 1'b0;
    end else begin
      host_slot_q <= host_valid_i;
      host_read_q <= host_slot_q;
      host_head_q <= host_read_q;
    end
  end

  // writes can be acknowledged two cycles apart, so a second command can
  // enter while the first waits for the apply stage
  always_ff @(posedge clk) begin
    if (host_valid_i) begin
      host_slot_cmd_q.close <= host_close_i;
      host_slot_cmd_q.id <= host_id_i;
      host_slot_cmd_q.qty <= host_close_i ? '0 : host_qty_i;
      host_slot_cmd_q.price <= host_close_i ? '0 : host_price_i;
    end
    if (host_slot_q) begin
      host_cmd_q <= host_slot_cmd_q;
    end
  end

  // response queue
  resp_t queue_head;
  logic queue_head_bad;
  logic queue_head_tag;
  logic queue_in_flight;
  logic [QueueLevelW-1:0] queue_level;

  lpt_resp_queue #(
      .resp_t        (resp_t),
      .Depth         (Cfg.NumRespEntries),
      .NumFrameGroups(Cfg.NumRespGroups)
  ) u_resp_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .resp_i     (resp_i),
      .tag_i      (tag_i),
      .vbus_i     (vbus_i),
      .vsb_i      (vsb_i),
      .hold_i     (host_slot_q),
      .head_o     (queue_head),
      .head_bad_o (queue_head_bad),
      .head_tag_o (queue_head_tag),
      .in_flight_o(queue_in_flight),
      .lost_o     (lost_o),
      .level_o    (queue_level)
  );

  assign level_o = LevelW'(queue_level);

  // responses captured before the session's latest down cycle d that are
  // judged from d + 1 on, when the orphan flags of d are already visible
  logic [EarlyW-1:0] early_count_q;
  logic early;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      early_count_q <= '0;
    end else if (fail_i) begin
      early_count_q <= EarlyW'(queue_level) + EarlyW'(queue_in_flight);
    end else if (queue_head.valid && early) begin
      early_count_q <= early_count_q - 1'b1;
    end
  end

  assign early = (early_count_q != '0);

  // the host command takes the head in its slot
  resp_t resp_head;
  logic  resp_head_bad;
  logic  resp_head_tag;

  always_comb begin
    resp_head = queue_head;
    resp_head_bad = queue_head_bad && !host_head_q;
    resp_head_tag = queue_head_tag && !host_head_q;
    if (host_head_q) begin
      resp_head = '0;
      resp_head.valid = 1'b1;
      resp_head.kind = host_cmd_q.close ? KindDone : KindFill;
      resp_head.order_id = host_cmd_q.id;
      resp_head.price = host_cmd_q.price;
      resp_head.size = host_cmd_q.qty;
    end
  end

  // response judged against the order table in cycle u
  logic [EntryW-1:0] resp_entry;
  logic [TableIndexW-1:0] resp_index;
  logic [CounterW-1:0] resp_counter;
  logic resp_is_response;
  logic resp_in_table;
  logic resp_open;
  logic resp_own;
  logic resp_current;
  logic resp_orphan;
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
  assign resp_in_table = (32'(resp_entry) < NumEntries);
  assign resp_open = resp_in_table && open_i[resp_index];
  assign resp_own = (entry_session_i[resp_index] == 1'(Session));
  assign resp_current = (entry_counter_i[resp_index] == resp_counter);
  // an early response acts on an entry orphaned at the same down cycle
  assign resp_orphan = orphan_i[resp_index] && !(early && orphan_early_i[resp_index]);
  assign remaining = entry_qty_i[resp_index];
  assign resp_over = (resp_head.size > remaining);
  assign moved = resp_over ? remaining : resp_head.size;

  always_comb begin
    if (host_head_q) begin
      if (resp_open && resp_own && resp_current && orphan_i[resp_index]) begin
        outcome = host_cmd_q.close ? RespHostClose : RespHostFill;
      end else begin
        outcome = RespUnknown;
      end
    end else if (resp_head_bad) begin
      outcome = RespDropped;
    end else if (!resp_is_response) begin
      outcome = RespNotResponse;
    end else if (!resp_open || !resp_own) begin
      outcome = RespUnknown;
    end else if (!resp_current) begin
      outcome = RespStale;
    end else if (resp_orphan) begin
      outcome = RespOrphan;
    end else if ((resp_head.kind == KindFill) && resp_over) begin
      outcome = RespOverfill;
    end else begin
      outcome = RespApplied;
    end
  end

  assign resp_takes_effect = resp_head.valid && !resp_head_tag
                          && ((outcome == RespApplied) || (outcome == RespOverfill)
                          || (outcome == RespHostFill) || (outcome == RespHostClose));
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
    rec_q.session <= 1'(Session);
    rec_q.not_applied <= resp_head_tag;
  end

  always_comb begin
    resp_rec_o = rec_q;
    resp_rec_o.valid = rec_valid_q;
  end

  // counted outcomes
  logic venue;
  logic held_back;

  assign venue = resp_head.valid && !host_head_q;
  assign held_back = resp_head_tag || (outcome == RespOrphan);

  assign entry_o = resp_entry;
  assign remaining_o = remaining - moved;
  assign fill_o = resp_fill;
  assign close_o = resp_close;
  assign applied_o = venue && !held_back && ((outcome == RespApplied) || (outcome == RespOverfill));
  assign dropped_o = venue && !held_back && (outcome == RespDropped);
  assign ignored_o = venue && !held_back && ((outcome == RespUnknown) || (outcome == RespStale)
                  || (outcome == RespNotResponse));
  assign not_applied_o = venue && held_back;
  assign host_resolved_o = host_head_q && (outcome != RespUnknown);
  assign host_unknown_o = host_head_q && (outcome == RespUnknown);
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
      {applied_o, dropped_o, ignored_o, not_applied_o, host_resolved_o, host_unknown_o}
  ))
  else $error("response without exactly one outcome");
  a_moved_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) fill_o |-> moved <= remaining)
  else $error("fill moved more than the remaining quantity");
  a_fill_or_close :
  assert property (@(posedge clk) disable iff (!rst_ni) !(fill_o && close_o))
  else $error("response both fills and closes");
  a_host_slot_free :
  assert property (@(posedge clk) disable iff (!rst_ni) host_head_q |-> !queue_head.valid)
  else $error("host command met a response in the apply stage");
  a_host_commands_apart :
  assert property (@(posedge clk) disable iff (!rst_ni) host_valid_i |-> !host_slot_q)
  else $error("host commands in consecutive cycles");
  a_tagged_no_change :
  assert property (@(posedge clk) disable iff (!rst_ni)
    resp_head.valid && resp_head_tag |-> !fill_o && !close_o)
  else $error("tagged response changed the order table");
  a_orphan_own_session :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (fill_o || close_o) |-> resp_own && (host_head_q ? orphan_i[resp_index] : !resp_orphan))
  else $error("response applied to another session's entry or to an orphan");
  a_early_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(early_count_q) <= 32'(queue_level) + 32'(queue_in_flight) + 32'(queue_head.valid))
  else $error("more early responses than responses on their way");

endmodule
