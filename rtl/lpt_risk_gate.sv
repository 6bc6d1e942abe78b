module lpt_risk_gate
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type order_req_t = lpt_pkg::order_req_t,
    parameter type order_t = lpt_pkg::order_t,
    parameter type resp_t = lpt_pkg::resp_t,
    parameter type rpt_t = lpt_pkg::order_rpt_t,
    parameter type rec_t = lpt_pkg::resp_rec_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic       clk,
    input  logic       rst_ni,
    input  order_req_t order_req_i,
    input  resp_t      resp_i,
    input  vbus_t      vbus_i,
    input  vsb_t       vsb_i,
    input  release_t   release_i,
    input  rpt_t       sent_i,
    input  logic       session_halt_i,
    input  logic       order_room_i,
    input  logic       report_room_i,
    output order_t     order_o,
    output rec_t       resp_rec_o,
    output logic       halt_o,
    output logic       kill_o,
    output event_t     event_o,
    output event_t     alert_o,
    input  req_t       reg_req_i,
    output rsp_t       reg_rsp_o
);

  localparam int unsigned NumContracts = Cfg.NumContracts;
  localparam int unsigned NumEntries = Cfg.NumOrderEntries;
  localparam int unsigned TableIndexW = $clog2(NumEntries);
  localparam int unsigned CounterW = OrderIdW - EntryW;
  localparam int unsigned PosW = 48;
  localparam int unsigned OpenW = 40;
  localparam int unsigned TokenW = 16;
  localparam int unsigned LevelW = 9;
  localparam int unsigned NumChecks = 10;
  localparam int unsigned NumCounts = 11;
  localparam int unsigned CollarW = PriceW + 4;
  localparam int unsigned ExcessW = PosW + 3;
  localparam int unsigned EventDataW = 48;

  // check order, which is also the priority of the reported code
  localparam int unsigned ChkKill = 0;
  localparam int unsigned ChkHalt = 1;
  localparam int unsigned ChkOrderRoom = 2;
  localparam int unsigned ChkReportRoom = 3;
  localparam int unsigned ChkZero = 4;
  localparam int unsigned ChkSize = 5;
  localparam int unsigned ChkCollar = 6;
  localparam int unsigned ChkLimit = 7;
  localparam int unsigned ChkToken = 8;
  localparam int unsigned ChkTable = 9;

  // host state
  logic kill_q;
  logic halt_q;
  logic [SizeW-1:0] max_size_q;
  logic [PriceW-1:0] collar_q;
  logic [31:0] interval_q;
  logic [TokenW-1:0] depth_q;
  logic [MaxContracts-1:0][SizeW-1:0] limit_q;

  // host commands in the acknowledge cycle
  logic host_release;
  logic [OrderIdW-1:0] host_release_id;
  logic [EntryW-1:0] host_release_entry;
  logic [CounterW-1:0] host_release_counter;
  logic tokens_write;
  logic [TokenW-1:0] tokens_value;
  logic interval_write;
  logic kill_set;
  logic [MaxContracts-1:0] position_write;
  logic [PosW-1:0] position_value;
  logic queue_full_clear;

  // trading state
  logic [31:0] refill_count_q;
  logic [TokenW-1:0] tokens_q;
  logic [NumEntries-1:0] open_q;
  logic [NumEntries-1:0] in_tx_q;
  logic [NumEntries-1:0] free;
  logic [NumEntries-1:0][ContractW-1:0] entry_contract_q;
  logic [NumEntries-1:0] entry_sell_q;
  logic [NumEntries-1:0][SizeW-1:0] entry_qty_q;
  logic [NumEntries-1:0][CounterW-1:0] entry_counter_q;
  logic [MaxContracts-1:0][PosW-1:0] position_q;
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_total_q;
  logic [CounterW-1:0] order_count_q;

  // halts
  logic session_halt;
  logic queue_full;
  logic halt_any;

  assign free = ~open_q & ~in_tx_q;
  assign halt_any = halt_q || session_halt || queue_full;

  // stage 0: checks on the request alone
  order_req_t req_q;
  logic req_valid_q;
  logic zero_q;
  logic size_q;
  logic signed [CollarW-1:0] price_high_q;
  logic signed [CollarW-1:0] price_low_q;
  logic signed [CollarW-1:0] touch_sum_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= order_req_i.valid;
    end
  end

  // the collar test is split over both stages, and only the collar of cycle q
  // enters it
  always_ff @(posedge clk) begin
    req_q <= order_req_i;
    zero_q <= (order_req_i.qty == '0);
    size_q <= (order_req_i.qty > max_size_q);
    price_high_q <= (CollarW'(order_req_i.price) <<< 1) - (CollarW'({1'b0, collar_q}) <<< 1);
    price_low_q <= -(CollarW'(order_req_i.price) <<< 1) - (CollarW'({1'b0, collar_q}) <<< 1);
    touch_sum_q <= CollarW'(order_req_i.book.bid_px) + CollarW'(order_req_i.book.ask_px);
  end

  // response reaching the totals in this cycle, from registers of u_resp
  logic total_valid_q;
  logic total_fill_q;
  logic total_overfill_q;
  logic [ContractW-1:0] total_contract_q;
  logic total_sell_q;
  logic [SizeW-1:0] total_open_q;
  logic [SizeW-1:0] total_size_q;

  // stage 1: checks on the state
  logic [ContractW-1:0] contract;
  logic sell;
  logic signed [PosW-1:0] position;
  logic [OpenW-1:0] open_side;
  logic signed [ExcessW-1:0] excess;
  logic overfill_here;
  logic [NumChecks-1:0] failed;
  logic pass;
  logic refuse;
  logic [TableIndexW-1:0] alloc_index;
  logic [EntryW-1:0] alloc_entry;
  logic [7:0] refuse_code;

  assign contract = req_q.contract;
  assign sell = (req_q.side == SideSell);
  assign position = position_q[contract];
  assign open_side = open_total_q[contract][sell];
  assign excess = (sell ? -ExcessW'(position) : ExcessW'(position))
                + ExcessW'(open_side)
                + ExcessW'(req_q.qty)
                - ExcessW'(limit_q[contract]);

  // an overfill raises its side's exposure at the edge that ends this cycle
  assign overfill_here = total_valid_q && total_overfill_q && (total_contract_q == contract)
                      && (total_sell_q == sell);

  always_comb begin
    failed = '0;
    failed[ChkKill] = kill_q;
    failed[ChkHalt] = halt_any;
    failed[ChkOrderRoom] = !order_room_i;
    failed[ChkReportRoom] = !report_room_i;
    failed[ChkZero] = zero_q;
    failed[ChkSize] = size_q;
    failed[ChkCollar] = (price_high_q - touch_sum_q > 0) || (price_low_q + touch_sum_q > 0);
    failed[ChkLimit] = (excess > 0) || overfill_here;
    failed[ChkToken] = (tokens_q == '0);
    failed[ChkTable] = (free == '0);
  end

  assign pass   = req_valid_q && (failed == '0);
  assign refuse = req_valid_q && (failed != '0);

  always_comb begin
    alloc_index = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (free[e]) begin
        alloc_index = TableIndexW'(e);
      end
    end
  end

  assign alloc_entry = EntryW'(alloc_index);

  always_comb begin
    refuse_code = '0;
    for (int i = NumChecks - 1; i >= 0; i--) begin
      if (failed[i]) begin
        refuse_code = 8'(i + 1);
      end
    end
  end

  // order out in q + 2
  logic   order_valid_q;
  order_t order_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= pass;
    end
  end

  always_ff @(posedge clk) begin
    order_q.req <= req_q;
    order_q.order_id <= {order_count_q, alloc_entry};
    order_q.entry <= alloc_entry;
  end

  always_comb begin
    order_o = order_q;
    order_o.req.valid = order_valid_q;
  end

  // releases and order reports, applied one cycle after they are named
  logic tx_release_q;
  logic [EntryW-1:0] tx_release_entry_q;
  logic sent_q;
  logic [EntryW-1:0] sent_entry_q;
  logic host_release_q;
  logic [EntryW-1:0] host_release_entry_q;
  logic host_match_q;
  logic [EventDataW-1:0] host_release_data_q;
  logic host_match;
  logic host_named;
  logic mismatch;
  logic tx_release;
  logic host_release_ok;
  logic stray_tx;
  logic stray_host;

  // an entry named from outside can lie past a table of fewer than 64
  // entries, so each such entry is checked before its index is used
  logic host_release_in_table;
  logic tx_in_table;
  logic sent_in_table;
  logic host_in_table;
  logic [TableIndexW-1:0] host_release_index;
  logic [TableIndexW-1:0] tx_index;
  logic [TableIndexW-1:0] sent_index;
  logic [TableIndexW-1:0] host_index;
  logic tx_open;
  logic host_open;

  assign host_release_entry = host_release_id[EntryW-1:0];
  assign host_release_counter = host_release_id[OrderIdW-1:EntryW];
  assign host_release_in_table = (32'(host_release_entry) < NumEntries);
  assign host_release_index = host_release_entry[TableIndexW-1:0];

  // the entry's counter as it will stand in the next cycle, with this
  // cycle's allocation taken last because pass is late
  assign host_match = host_release_in_table
                    && ((pass && (alloc_entry == host_release_entry))
                    ? (order_count_q == host_release_counter)
                    : (entry_counter_q[host_release_index] == host_release_counter));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_release_q <= 1'b0;
      tx_release_entry_q <= '0;
      sent_q <= 1'b0;
      sent_entry_q <= '0;
      host_release_q <= 1'b0;
      host_release_entry_q <= '0;
      host_match_q <= 1'b0;
      host_release_data_q <= '0;
    end else begin
      tx_release_q <= release_i.valid;
      tx_release_entry_q <= release_i.entry;
      sent_q <= sent_i.order.req.valid;
      sent_entry_q <= sent_i.order.entry;
      host_release_q <= host_release;
      host_release_entry_q <= host_release_entry;
      host_match_q <= host_match;
      host_release_data_q <= host_release_id[EventDataW-1:0];
    end
  end

  assign tx_in_table = (32'(tx_release_entry_q) < NumEntries);
  assign sent_in_table = (32'(sent_entry_q) < NumEntries);
  assign host_in_table = (32'(host_release_entry_q) < NumEntries);
  assign tx_index = tx_release_entry_q[TableIndexW-1:0];
  assign sent_index = sent_entry_q[TableIndexW-1:0];
  assign host_index = host_release_entry_q[TableIndexW-1:0];
  assign tx_open = tx_in_table && open_q[tx_index];
  assign host_open = host_in_table && open_q[host_index];

  assign host_named = host_release_q && host_match_q;
  assign mismatch = host_release_q && !host_match_q;
  assign tx_release = tx_release_q && tx_open;
  assign stray_tx = tx_release_q && !tx_open;
  assign host_release_ok = host_named && host_open
                        && !(tx_release_q && (tx_release_entry_q == host_release_entry_q));
  assign stray_host = host_named && !host_open
                   && !(tx_release_q && (tx_release_entry_q == host_release_entry_q));

  // responses
  logic [NumEntries-1:0] release_named;
  logic [EntryW-1:0] resp_entry;
  logic [TableIndexW-1:0] resp_index;
  logic [SizeW-1:0] resp_remaining;
  logic resp_fill;
  logic resp_close;
  logic resp_applied;
  logic resp_dropped;
  logic resp_ignored;
  logic resp_lost;
  logic [LevelW-1:0] resp_level;

  always_comb begin
    release_named = '0;
    if (tx_release_q && tx_in_table) begin
      release_named[tx_index] = 1'b1;
    end
    if (host_named) begin
      release_named[host_index] = 1'b1;
    end
  end

  assign resp_index = resp_entry[TableIndexW-1:0];

  lpt_risk_resp #(
      .Cfg   (Cfg),
      .resp_t(resp_t),
      .rec_t (rec_t)
  ) u_resp (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .resp_i          (resp_i),
      .vbus_i          (vbus_i),
      .vsb_i           (vsb_i),
      .open_i          (open_q & ~release_named),
      .entry_contract_i(entry_contract_q),
      .entry_sell_i    (entry_sell_q),
      .entry_qty_i     (entry_qty_q),
      .entry_counter_i (entry_counter_q),
      .resp_rec_o      (resp_rec_o),
      .entry_o         (resp_entry),
      .remaining_o     (resp_remaining),
      .fill_o          (resp_fill),
      .close_o         (resp_close),
      .applied_o       (resp_applied),
      .dropped_o       (resp_dropped),
      .ignored_o       (resp_ignored),
      .total_valid_o   (total_valid_q),
      .total_fill_o    (total_fill_q),
      .total_overfill_o(total_overfill_q),
      .total_contract_o(total_contract_q),
      .total_sell_o    (total_sell_q),
      .total_open_o    (total_open_q),
      .total_size_o    (total_size_q),
      .lost_o          (resp_lost),
      .level_o         (resp_level)
  );

  // order table
  logic [NumEntries-1:0] alloc_mask;
  logic [NumEntries-1:0] open_clear;
  logic [NumEntries-1:0] in_tx_clear;

  always_comb begin
    alloc_mask  = '0;
    open_clear  = '0;
    in_tx_clear = '0;
    if (pass) begin
      alloc_mask[alloc_index] = 1'b1;
    end
    if (tx_release_q && tx_in_table) begin
      open_clear[tx_index]  = 1'b1;
      in_tx_clear[tx_index] = 1'b1;
    end
    if (host_named) begin
      open_clear[host_index] = 1'b1;
    end
    if (resp_close) begin
      open_clear[resp_index] = 1'b1;
    end
    if (sent_q && sent_in_table) begin
      in_tx_clear[sent_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      in_tx_q <= '0;
      entry_contract_q <= '0;
      entry_sell_q <= '0;
      entry_qty_q <= '0;
      entry_counter_q <= '0;
      order_count_q <= '0;
    end else begin
      open_q  <= (open_q & ~open_clear) | alloc_mask;
      in_tx_q <= (in_tx_q & ~in_tx_clear) | alloc_mask;
      if (pass) begin
        entry_contract_q[alloc_index] <= contract;
        entry_sell_q[alloc_index] <= sell;
        entry_qty_q[alloc_index] <= req_q.qty;
        entry_counter_q[alloc_index] <= order_count_q;
        order_count_q <= order_count_q + 1'b1;
      end
      if (resp_fill) begin
        entry_qty_q[resp_index] <= resp_remaining;
      end
    end
  end

  // open quantity, with the order's share selected last because pass is late
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_removed;

  always_comb begin
    for (int c = 0; c < MaxContracts; c++) begin
      for (int s = 0; s < 2; s++) begin
        logic [OpenW-1:0] removed;
        removed = '0;
        if (tx_release && (entry_contract_q[tx_index] == ContractW'(c))
            && (entry_sell_q[tx_index] == 1'(s))) begin
          removed += OpenW'(entry_qty_q[tx_index]);
        end
        if (host_release_ok && (entry_contract_q[host_index] == ContractW'(c))
            && (entry_sell_q[host_index] == 1'(s))) begin
          removed += OpenW'(entry_qty_q[host_index]);
        end
        if (total_valid_q && (total_contract_q == ContractW'(c)) && (total_sell_q == 1'(s))) begin
          removed += OpenW'(total_open_q);
        end
        open_removed[c][s] = removed;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_total_q <= '0;
    end else begin
      for (int c = 0; c < MaxContracts; c++) begin
        for (int s = 0; s < 2; s++) begin
          logic [OpenW-1:0] with_order;
          logic [OpenW-1:0] without_order;
          with_order = open_total_q[c][s] + OpenW'(req_q.qty) - open_removed[c][s];
          without_order = open_total_q[c][s] - open_removed[c][s];
          if (c >= NumContracts) begin
            open_total_q[c][s] <= '0;
          end else if (pass && (contract == ContractW'(c)) && (sell == 1'(s))) begin
            open_total_q[c][s] <= with_order;
          end else begin
            open_total_q[c][s] <= without_order;
          end
        end
      end
    end
  end

  // position, a fill at the edge of a host write lands on the written value,
  // and the slots above the build's contracts are held at zero. Both sums are
  // formed ahead of the write select, which comes late from the register bus.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else begin
      for (int c = 0; c < MaxContracts; c++) begin
        logic [PosW-1:0] delta;
        logic [PosW-1:0] kept;
        logic [PosW-1:0] written;
        delta = '0;
        if (total_fill_q && (total_contract_q == ContractW'(c))) begin
          delta = total_sell_q ? -PosW'(total_size_q) : PosW'(total_size_q);
        end
        kept = position_q[c] + delta;
        written = position_value + delta;
        if (c >= NumContracts) begin
          position_q[c] <= '0;
        end else if (position_write[c]) begin
          position_q[c] <= written;
        end else begin
          position_q[c] <= kept;
        end
      end
    end
  end

  // token bucket
  logic refill;
  logic [TokenW:0] tokens_sum;
  logic [TokenW-1:0] tokens_next;

  assign refill = (interval_q != '0) && (refill_count_q == interval_q - 1'b1);
  assign tokens_sum = (TokenW + 1)'(tokens_q) - (TokenW + 1)'(pass) + (TokenW + 1)'(refill);
  assign tokens_next = (tokens_sum > (TokenW + 1)'(depth_q)) ? depth_q : tokens_sum[TokenW-1:0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_count_q <= '0;
      tokens_q <= '0;
    end else begin
      if (interval_write || refill || (interval_q == '0)) begin
        refill_count_q <= '0;
      end else begin
        refill_count_q <= refill_count_q + 1'b1;
      end
      if (tokens_write) begin
        tokens_q <= (tokens_value > depth_q) ? depth_q : tokens_value;
      end else begin
        tokens_q <= tokens_next;
      end
    end
  end

  // halts and events
  lpt_risk_events u_events (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .session_halt_i    (session_halt_i),
      .resp_lost_i       (resp_lost),
      .resp_frame_id_i   (resp_i.frame_id),
      .resp_kind_i       (resp_i.kind),
      .queue_full_clear_i(queue_full_clear),
      .refuse_i          (refuse),
      .sell_i            (sell),
      .contract_i        (contract),
      .failed_i          (failed),
      .refuse_code_i     (refuse_code),
      .kill_set_i        (kill_set),
      .mismatch_i        (mismatch),
      .release_data_i    (host_release_data_q),
      .session_halt_o    (session_halt),
      .queue_full_o      (queue_full),
      .event_o           (event_o),
      .alert_o           (alert_o),
      .kill_o            (kill_o)
  );

  assign halt_o = halt_any;

  // registers and counters
  logic [NumCounts-1:0] count_events;

  assign count_events = {
    mismatch,
    resp_ignored,
    resp_dropped,
    resp_applied,
    resp_lost,
    stray_tx,
    stray_host,
    host_release_ok,
    tx_release,
    refuse,
    pass
  };

  lpt_risk_regs #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_regs (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .reg_req_i          (reg_req_i),
      .reg_rsp_o          (reg_rsp_o),
      .free_i             (free),
      .order_count_i      (order_count_q),
      .tokens_i           (tokens_q),
      .position_i         (position_q),
      .open_i             (open_total_q),
      .session_halt_i     (session_halt),
      .queue_full_i       (queue_full),
      .resp_level_i       (resp_level),
      .refusal_i          ({failed, refuse_code}),
      .refuse_i           (refuse),
      .count_i            (count_events),
      .kill_o             (kill_q),
      .halt_o             (halt_q),
      .max_size_o         (max_size_q),
      .collar_o           (collar_q),
      .interval_o         (interval_q),
      .depth_o            (depth_q),
      .limit_o            (limit_q),
      .kill_set_o         (kill_set),
      .tokens_write_o     (tokens_write),
      .tokens_value_o     (tokens_value),
      .interval_write_o   (interval_write),
      .release_o          (host_release),
      .release_id_o       (host_release_id),
      .position_write_o   (position_write),
      .position_value_o   (position_value),
      .queue_full_clear_o (queue_full_clear)
  );

  // the stored entry gives the released quantity, and the transmitter's
  // report is needed only for its entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{release_i.contract, release_i.side, release_i.qty, req_q.valid, sent_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // assertions
  initial begin
    assert ((NumEntries >= 2) && (NumEntries <= MaxOrderEntries) && (NumEntries == (1 << TableIndexW)))
    else $fatal(1, "order table size not a power of two from 2 to 64");
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_ni) pass |-> free[alloc_index])
  else $error("order took a busy entry");
  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pass |-> ((free & ((NumEntries'(1) << alloc_index) - 1'b1)) == '0))
  else $error("order did not take the lowest free entry");
  a_limit_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) pass |-> excess <= 0 && !overfill_here)
  else $error("order breaks the position limit");
  a_token_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) pass |-> tokens_q != '0)
  else $error("order passed without a token");
  a_tokens_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) tokens_write |=> tokens_q <= depth_q)
  else $error("token write above the depth");
  a_kill_refuses :
  assert property (@(posedge clk) disable iff (!rst_ni) kill_q |-> !pass)
  else $error("order passed with the kill switch set");
  a_halt_refuses :
  assert property (@(posedge clk) disable iff (!rst_ni) halt_any |-> !pass)
  else $error("order passed during a halt");
  a_room :
  assert property (@(posedge clk) disable iff (!rst_ni) pass |-> order_room_i && report_room_i)
  else $error("order passed without room downstream");
  a_alloc_not_cleared :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pass |-> !open_clear[alloc_index] || !open_q[alloc_index])
  else $error("entry allocated and released in one cycle");
  a_fill_open_entry :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (resp_fill || resp_close) |-> open_q[resp_index] && !alloc_mask[resp_index])
  else $error("response applied to an entry that is not open");
  a_mismatch_no_change :
  assert property (@(posedge clk) disable iff (!rst_ni)
    mismatch && !(tx_release_q && (tx_release_entry_q == host_release_entry_q))
    && !(resp_close && (resp_entry == host_release_entry_q))
    |-> !host_in_table || !open_clear[host_index])
  else $error("release of an older order ID changed the entry");
  a_release_matches :
  assert property (@(posedge clk) disable iff (!rst_ni)
    host_release_ok |-> entry_counter_q[host_index] == $past(
      host_release_counter
  ))
  else $error("host release of an entry whose order counter differs");
  a_remaining_kept :
  assert property (@(posedge clk) disable iff (!rst_ni)
    resp_fill |-> resp_remaining <= entry_qty_q[resp_index])
  else $error("fill raised the remaining quantity");

endmodule
