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
    input  logic                         clk,
    input  logic                         rst_ni,
    input  order_req_t                   order_req_i,
    input  resp_t                        resp_i,
    input  vbus_t                        vbus_i,
    input  vsb_t                         vsb_i,
    input  resp_t                        resp1_i,
    input  vbus_t                        vbus1_i,
    input  vsb_t                         vsb1_i,
    input  release_t   [NumSessions-1:0] release_i,
    input  rpt_t       [NumSessions-1:0] sent_i,
    input  logic                         session_halt_i,
    input  fo_state_t                    fo_i,
    input  logic       [NumSessions-1:0] order_room_i,
    input  logic                         report_room_i,
    output order_t                       order_o,
    output rec_t       [NumSessions-1:0] resp_rec_o,
    output logic                         halt_o,
    output logic                         kill_o,
    output event_t                       event_o,
    output event_t                       alert_o,
    input  req_t                         reg_req_i,
    output rsp_t                         reg_rsp_o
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
  localparam int unsigned NumCounts = 21;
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
  logic [NumEntries-1:0] entry_session_q;
  logic [NumEntries-1:0] orphan_q;
  logic [NumEntries-1:0] orphan_early_q;
  logic [NumEntries-1:0] orphan_counted_q;
  logic [MaxContracts-1:0][PosW-1:0] position_q;
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_total_q;
  logic [CounterW-1:0] order_count_q;

  // halts
  logic session_halt;
  logic queue_full;
  logic halt_any;

  assign free = ~open_q & ~in_tx_q;
  assign halt_any = halt_q || session_halt || queue_full || fo_i.halt;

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

  // responses reaching the totals in this cycle, from registers of the
  // response units
  logic total_valid_q;
  logic total_fill_q;
  logic total_overfill_q;
  logic [ContractW-1:0] total_contract_q;
  logic total_sell_q;
  logic [SizeW-1:0] total_open_q;
  logic [SizeW-1:0] total_size_q;
  logic total1_valid_q;
  logic total1_fill_q;
  logic total1_overfill_q;
  logic [ContractW-1:0] total1_contract_q;
  logic total1_sell_q;
  logic [SizeW-1:0] total1_open_q;
  logic [SizeW-1:0] total1_size_q;

  // stage 1: checks on the state
  logic [ContractW-1:0] contract;
  logic sell;
  logic active;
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
  assign active = fo_i.active;
  assign sell = (req_q.side == SideSell);
  assign position = position_q[contract];
  assign open_side = open_total_q[contract][sell];
  assign excess = (sell ? -ExcessW'(position) : ExcessW'(position))
                + ExcessW'(open_side)
                + ExcessW'(req_q.qty)
                - ExcessW'(limit_q[contract]);

  // an overfill raises its side's exposure at the edge that ends this cycle
  assign overfill_here = (total_valid_q && total_overfill_q && (total_contract_q == contract)
                      && (total_sell_q == sell))
                      || (total1_valid_q && total1_overfill_q && (total1_contract_q == contract)
                      && (total1_sell_q == sell));

  always_comb begin
    failed = '0;
    failed[ChkKill] = kill_q;
    failed[ChkHalt] = halt_any;
    failed[ChkOrderRoom] = !order_room_i[active];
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
    order_q.session <= active;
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
  logic tx_release1_q;
  logic [EntryW-1:0] tx_release_entry1_q;
  logic sent1_q;
  logic [EntryW-1:0] sent_entry1_q;
  logic host_release_q;
  logic [EntryW-1:0] host_release_entry_q;
  logic host_match_q;
  logic [EventDataW-1:0] host_release_data_q;
  logic tx_open_q;
  logic tx1_open_q;
  logic host_open_q;
  logic tx_same_q;
  logic host_on_tx_q;
  logic host_match;
  logic host_named;
  logic mismatch;
  logic tx_release;
  logic tx_release1;
  logic tx_same;
  logic host_on_tx;
  logic host_release_ok;
  logic stray_tx;
  logic stray_tx1;
  logic stray_host;

  // an entry named from outside can lie past a table of fewer than 64
  // entries, so each such entry is checked before its index is used
  logic host_release_in_table;
  logic tx_in_table;
  logic sent_in_table;
  logic tx1_in_table;
  logic sent1_in_table;
  logic host_in_table;
  logic [TableIndexW-1:0] host_release_index;
  logic [TableIndexW-1:0] tx_index;
  logic [TableIndexW-1:0] sent_index;
  logic [TableIndexW-1:0] tx1_index;
  logic [TableIndexW-1:0] sent1_index;
  logic [TableIndexW-1:0] host_index;
  logic tx_open;
  logic tx1_open;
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
      tx_release1_q <= 1'b0;
      tx_release_entry1_q <= '0;
      sent1_q <= 1'b0;
      sent_entry1_q <= '0;
      host_release_q <= 1'b0;
      host_release_entry_q <= '0;
      host_match_q <= 1'b0;
      host_release_data_q <= '0;
    end else begin
      tx_release_q <= release_i[0].valid;
      tx_release_entry_q <= release_i[0].entry;
      sent_q <= sent_i[0].order.req.valid;
      sent_entry_q <= sent_i[0].order.entry;
      tx_release1_q <= release_i[1].valid;
      tx_release_entry1_q <= release_i[1].entry;
      sent1_q <= sent_i[1].order.req.valid;
      sent_entry1_q <= sent_i[1].order.entry;
      host_release_q <= host_release;
      host_release_entry_q <= host_release_entry;
      host_match_q <= host_match;
      host_release_data_q <= host_release_id[EventDataW-1:0];
    end
  end

  assign tx_in_table = (32'(tx_release_entry_q) < NumEntries);
  assign sent_in_table = (32'(sent_entry_q) < NumEntries);
  assign tx1_in_table = (32'(tx_release_entry1_q) < NumEntries);
  assign sent1_in_table = (32'(sent_entry1_q) < NumEntries);
  assign host_in_table = (32'(host_release_entry_q) < NumEntries);
  assign tx_index = tx_release_entry_q[TableIndexW-1:0];
  assign sent_index = sent_entry_q[TableIndexW-1:0];
  assign tx1_index = tx_release_entry1_q[TableIndexW-1:0];
  assign sent1_index = sent_entry1_q[TableIndexW-1:0];
  assign host_index = host_release_entry_q[TableIndexW-1:0];
  assign tx_open = tx_open_q;
  assign tx1_open = tx1_open_q;
  assign host_open = host_open_q;

  // one entry named by several releases is released once
  assign tx_same = tx_same_q;
  assign host_on_tx = host_on_tx_q;

  assign host_named = host_release_q && host_match_q;
  assign mismatch = host_release_q && !host_match_q;
  assign tx_release = tx_release_q && tx_open;
  assign stray_tx = tx_release_q && !tx_open;
  assign tx_release1 = tx_release1_q && tx1_open && !tx_same;
  assign stray_tx1 = tx_release1_q && !tx1_open && !tx_same;
  assign host_release_ok = host_named && host_open && !host_on_tx;
  assign stray_host = host_named && !host_open && !host_on_tx;

  // responses
  logic [NumEntries-1:0] release_named;
  logic [NumEntries-1:0] open_after_release;
  logic [EntryW-1:0] resp_entry;
  logic [TableIndexW-1:0] resp_index;
  logic [SizeW-1:0] resp_remaining;
  logic resp_fill;
  logic resp_close;
  logic resp_applied;
  logic resp_dropped;
  logic resp_ignored;
  logic resp_not_applied;
  logic resp_host_resolved;
  logic resp_host_unknown;
  logic resp_lost;
  logic [EntryW-1:0] resp1_entry;
  logic [TableIndexW-1:0] resp1_index;
  logic [SizeW-1:0] resp1_remaining;
  logic resp1_fill;
  logic resp1_close;
  logic resp1_applied;
  logic resp1_dropped;
  logic resp1_ignored;
  logic resp1_not_applied;
  logic resp1_host_resolved;
  logic resp1_host_unknown;
  logic resp1_lost;
  logic lost_any;
  logic [NumSessions-1:0][LevelW-1:0] resp_level;

  always_comb begin
    release_named = '0;
    if (tx_release_q && tx_in_table) begin
      release_named[tx_index] = 1'b1;
    end
    if (tx_release1_q && tx1_in_table) begin
      release_named[tx1_index] = 1'b1;
    end
    if (host_named) begin
      release_named[host_index] = 1'b1;
    end
  end

  assign open_after_release = open_q & ~release_named;
  assign resp_index = resp_entry[TableIndexW-1:0];
  assign resp1_index = resp1_entry[TableIndexW-1:0];

  // host fill or close, sent to the queue of the entry's session
  logic host_command;
  logic host_close;
  logic [OrderIdW-1:0] host_id;
  logic [SizeW-1:0] host_qty;
  logic [PriceW-1:0] host_price;
  logic [EntryW-1:0] host_entry;
  logic host_queue;

  assign host_entry = host_id[EntryW-1:0];
  assign host_queue = (32'(host_entry) < NumEntries)
                   && entry_session_q[host_entry[TableIndexW-1:0]];

  lpt_risk_resp #(
      .Cfg    (Cfg),
      .resp_t (resp_t),
      .rec_t  (rec_t),
      .Session(0)
  ) u_resp (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .resp_i          (resp_i),
      .tag_i           (fo_i.fail[0] || fo_i.down[0]),
      .fail_i          (fo_i.fail[0]),
      .vbus_i          (vbus_i),
      .vsb_i           (vsb_i),
      .host_valid_i    (host_command && !host_queue),
      .host_close_i    (host_close),
      .host_id_i       (host_id),
      .host_qty_i      (host_qty),
      .host_price_i    (host_price),
      .open_i          (open_after_release),
      .orphan_i        (orphan_q),
      .orphan_early_i  (orphan_early_q),
      .entry_session_i (entry_session_q),
      .entry_contract_i(entry_contract_q),
      .entry_sell_i    (entry_sell_q),
      .entry_qty_i     (entry_qty_q),
      .entry_counter_i (entry_counter_q),
      .resp_rec_o      (resp_rec_o[0]),
      .entry_o         (resp_entry),
      .remaining_o     (resp_remaining),
      .fill_o          (resp_fill),
      .close_o         (resp_close),
      .applied_o       (resp_applied),
      .dropped_o       (resp_dropped),
      .ignored_o       (resp_ignored),
      .not_applied_o   (resp_not_applied),
      .host_resolved_o (resp_host_resolved),
      .host_unknown_o  (resp_host_unknown),
      .total_valid_o   (total_valid_q),
      .total_fill_o    (total_fill_q),
      .total_overfill_o(total_overfill_q),
      .total_contract_o(total_contract_q),
      .total_sell_o    (total_sell_q),
      .total_open_o    (total_open_q),
      .total_size_o    (total_size_q),
      .lost_o          (resp_lost),
      .level_o         (resp_level[0])
  );

  lpt_risk_resp #(
      .Cfg    (Cfg),
      .resp_t (resp_t),
      .rec_t  (rec_t),
      .Session(1)
  ) u_resp1 (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .resp_i          (resp1_i),
      .tag_i           (fo_i.fail[1] || fo_i.down[1]),
      .fail_i          (fo_i.fail[1]),
      .vbus_i          (vbus1_i),
      .vsb_i           (vsb1_i),
      .host_valid_i    (host_command && host_queue),
      .host_close_i    (host_close),
      .host_id_i       (host_id),
      .host_qty_i      (host_qty),
      .host_price_i    (host_price),
      .open_i          (open_after_release),
      .orphan_i        (orphan_q),
      .orphan_early_i  (orphan_early_q),
      .entry_session_i (entry_session_q),
      .entry_contract_i(entry_contract_q),
      .entry_sell_i    (entry_sell_q),
      .entry_qty_i     (entry_qty_q),
      .entry_counter_i (entry_counter_q),
      .resp_rec_o      (resp_rec_o[1]),
      .entry_o         (resp1_entry),
      .remaining_o     (resp1_remaining),
      .fill_o          (resp1_fill),
      .close_o         (resp1_close),
      .applied_o       (resp1_applied),
      .dropped_o       (resp1_dropped),
      .ignored_o       (resp1_ignored),
      .not_applied_o   (resp1_not_applied),
      .host_resolved_o (resp1_host_resolved),
      .host_unknown_o  (resp1_host_unknown),
      .total_valid_o   (total1_valid_q),
      .total_fill_o    (total1_fill_q),
      .total_overfill_o(total1_overfill_q),
      .total_contract_o(total1_contract_q),
      .total_sell_o    (total1_sell_q),
      .total_open_o    (total1_open_q),
      .total_size_o    (total1_size_q),
      .lost_o          (resp1_lost),
      .level_o         (resp_level[1])
  );

  assign lost_any = resp_lost || resp1_lost;

  // The contract of each response is decoded again from the table in cycle u,
  // so that the totals of u + 1 gate its quantities straight from registers.
  logic [MaxContracts-1:0] total_hit_q;
  logic [MaxContracts-1:0] total1_hit_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < MaxContracts; c++) begin
      total_hit_q[c]  <= (entry_contract_q[resp_index] == ContractW'(c));
      total1_hit_q[c] <= (entry_contract_q[resp1_index] == ContractW'(c));
    end
  end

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
    if (tx_release1_q && tx1_in_table) begin
      open_clear[tx1_index]  = 1'b1;
      in_tx_clear[tx1_index] = 1'b1;
    end
    if (host_named) begin
      open_clear[host_index] = 1'b1;
    end
    if (resp_close) begin
      open_clear[resp_index] = 1'b1;
    end
    if (resp1_close) begin
      open_clear[resp1_index] = 1'b1;
    end
    if (sent_q && sent_in_table) begin
      in_tx_clear[sent_index] = 1'b1;
    end
    if (sent1_q && sent1_in_table) begin
      in_tx_clear[sent1_index] = 1'b1;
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
      entry_session_q <= '0;
      order_count_q <= '0;
    end else begin
      open_q  <= (open_q & ~open_clear) | alloc_mask;
      in_tx_q <= (in_tx_q & ~in_tx_clear) | alloc_mask;
      if (pass) begin
        entry_contract_q[alloc_index] <= contract;
        entry_sell_q[alloc_index] <= sell;
        entry_qty_q[alloc_index] <= req_q.qty;
        entry_counter_q[alloc_index] <= order_count_q;
        entry_session_q[alloc_index] <= active;
        order_count_q <= order_count_q + 1'b1;
      end
      if (resp_fill) begin
        entry_qty_q[resp_index] <= resp_remaining;
      end
      if (resp1_fill) begin
        entry_qty_q[resp1_index] <= resp1_remaining;
      end
    end
  end

  // orphans: every open entry of a failing session is flagged, and an entry
  // still in the transmitter is freed later by its release unless its frame
  // had already left good
  logic [NumEntries-1:0] orphan_mark;
  logic [NumEntries-1:0] orphan_early;
  logic [NumEntries-1:0] orphan_live;
  logic [NumEntries-1:0] orphan_new;
  logic [NumSessions-1:0][NumEntries-1:0] orphan_count;

  // an entry that is already an orphan at a new down cycle loses its early
  // mark, so that no response captured after its session was reopened can
  // act on it
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      orphan_mark[e] = open_q[e] && fo_i.fail[entry_session_q[e]];
      orphan_early[e] = fo_i.fail[entry_session_q[e]] ? (open_q[e] && !orphan_q[e])
                      : orphan_early_q[e];
      orphan_live[e] = open_q[e] && orphan_q[e] && !in_tx_q[e];
      orphan_new[e] = orphan_live[e] && !orphan_counted_q[e];
    end
  end

  // one bit per new orphan, counted by the registers
  assign orphan_count[0] = orphan_new & ~entry_session_q;
  assign orphan_count[1] = orphan_new & entry_session_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= '0;
      orphan_early_q <= '0;
      orphan_counted_q <= '0;
    end else begin
      orphan_q <= (orphan_q | orphan_mark) & ~alloc_mask;
      orphan_early_q <= orphan_early & ~alloc_mask;
      orphan_counted_q <= (orphan_counted_q | orphan_live) & ~alloc_mask;
    end
  end

  // Each release looks up its entry in the cycle in which it is named, as the
  // entry will stand after that cycle's edge, so that the cycle that applies
  // it adds registered quantities under registered flags only. Three releases
  // and two responses on one total did not meet the clock with the lookup in
  // the same cycle.
  localparam int unsigned NumReleases = 3;
  localparam int unsigned HitW = 2 * MaxContracts;

  typedef struct packed {
    logic [ContractW-1:0] contract;
    logic sell;
    logic [SizeW-1:0] qty;
  } held_t;

  logic [NumReleases-1:0][EntryW-1:0] named_entry;
  held_t [NumReleases-1:0] held_next;
  held_t [NumReleases-1:0] held_q;
  logic [NumReleases-1:0][MaxContracts-1:0][1:0] held_hit_next;
  logic [NumReleases-1:0][MaxContracts-1:0][1:0] held_hit_q;

  assign named_entry = {host_release_entry, release_i[1].entry, release_i[0].entry};

  always_comb begin
    for (int k = 0; k < NumReleases; k++) begin
      logic [TableIndexW-1:0] index;
      index = named_entry[k][TableIndexW-1:0];
      held_next[k].contract = entry_contract_q[index];
      held_next[k].sell = entry_sell_q[index];
      held_next[k].qty = entry_qty_q[index];
      if (resp_fill && (resp_index == index)) begin
        held_next[k].qty = resp_remaining;
      end
      if (resp1_fill && (resp1_index == index)) begin
        held_next[k].qty = resp1_remaining;
      end
      if (pass && (alloc_index == index)) begin
        held_next[k].contract = contract;
        held_next[k].sell = sell;
        held_next[k].qty = req_q.qty;
      end
    end
  end

  // contract and side of each release, decoded for the totals
  always_comb begin
    for (int k = 0; k < NumReleases; k++) begin
      logic [TableIndexW-1:0] index;
      index = named_entry[k][TableIndexW-1:0];
      for (int c = 0; c < MaxContracts; c++) begin
        for (int s = 0; s < 2; s++) begin
          if (pass && (alloc_index == index)) begin
            held_hit_next[k][c][s] = (contract == ContractW'(c)) && (sell == 1'(s));
          end else begin
            held_hit_next[k][c][s] = (entry_contract_q[index] == ContractW'(c))
                                  && (entry_sell_q[index] == 1'(s));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    held_q <= held_next;
    held_hit_q <= held_hit_next;
  end

  // The open flag of each named entry is taken from the next state of the
  // table, with the late clears and the allocation applied after the lookup.
  logic [NumReleases-1:0] named_open;

  always_comb begin
    for (int k = 0; k < NumReleases; k++) begin
      logic [TableIndexW-1:0] index;
      logic cleared;
      index = named_entry[k][TableIndexW-1:0];
      cleared = (tx_release_q && tx_in_table && (tx_index == index))
             || (tx_release1_q && tx1_in_table && (tx1_index == index))
             || (host_named && (host_index == index))
             || (resp_close && (resp_index == index))
             || (resp1_close && (resp1_index == index));
      named_open[k] = (32'(named_entry[k]) < NumEntries)
                   && ((open_q[index] && !cleared) || (pass && (alloc_index == index)));
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_open_q <= 1'b0;
      tx1_open_q <= 1'b0;
      host_open_q <= 1'b0;
      tx_same_q <= 1'b0;
      host_on_tx_q <= 1'b0;
    end else begin
      tx_open_q <= named_open[0];
      tx1_open_q <= named_open[1];
      host_open_q <= named_open[2];
      tx_same_q <= release_i[0].valid && (release_i[0].entry == release_i[1].entry);
      host_on_tx_q <= (release_i[0].valid && (release_i[0].entry == host_release_entry))
                   || (release_i[1].valid && (release_i[1].entry == host_release_entry));
    end
  end

  // open quantity, with the order's share selected last because pass is late
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_removed;

  always_comb begin
    for (int c = 0; c < MaxContracts; c++) begin
      for (int s = 0; s < 2; s++) begin
        logic [OpenW-1:0] removed;
        removed = '0;
        if (tx_release && held_hit_q[0][c][s]) begin
          removed += OpenW'(held_q[0].qty);
        end
        if (tx_release1 && held_hit_q[1][c][s]) begin
          removed += OpenW'(held_q[1].qty);
        end
        if (host_release_ok && held_hit_q[2][c][s]) begin
          removed += OpenW'(held_q[2].qty);
        end
        if (total_valid_q && total_hit_q[c] && (total_sell_q == 1'(s))) begin
          removed += OpenW'(total_open_q);
        end
        if (total1_valid_q && total1_hit_q[c] && (total1_sell_q == 1'(s))) begin
          removed += OpenW'(total1_open_q);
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
        if (total_fill_q && total_hit_q[c]) begin
          delta = total_sell_q ? -PosW'(total_size_q) : PosW'(total_size_q);
        end
        if (total1_fill_q && total1_hit_q[c]) begin
          delta += total1_sell_q ? -PosW'(total1_size_q) : PosW'(total1_size_q);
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
      .resp_lost_i       (lost_any),
      .resp_frame_id_i   (resp_lost ? resp_i.frame_id : resp1_i.frame_id),
      .resp_kind_i       (resp_lost ? resp_i.kind : resp1_i.kind),
      .resp_queue_i      (!resp_lost),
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
    resp_host_unknown || resp1_host_unknown,
    resp_host_resolved || resp1_host_resolved,
    resp1_not_applied,
    resp_not_applied,
    resp1_ignored,
    resp1_dropped,
    resp1_applied,
    resp1_lost,
    stray_tx1,
    tx_release1,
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
      .clk               (clk),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .free_i            (free),
      .order_count_i     (order_count_q),
      .tokens_i          (tokens_q),
      .position_i        (position_q),
      .open_i            (open_total_q),
      .session_halt_i    (session_halt),
      .queue_full_i      (queue_full),
      .failover_halt_i   (fo_i.halt),
      .resp_level_i      (resp_level),
      .refusal_i         ({failed, refuse_code}),
      .refuse_i          (refuse),
      .count_i           (count_events),
      .orphan_count_i    (orphan_count),
      .kill_o            (kill_q),
      .halt_o            (halt_q),
      .max_size_o        (max_size_q),
      .collar_o          (collar_q),
      .interval_o        (interval_q),
      .depth_o           (depth_q),
      .limit_o           (limit_q),
      .kill_set_o        (kill_set),
      .tokens_write_o    (tokens_write),
      .tokens_value_o    (tokens_value),
      .interval_write_o  (interval_write),
      .release_o         (host_release),
      .release_id_o      (host_release_id),
      .position_write_o  (position_write),
      .position_value_o  (position_value),
      .queue_full_clear_o(queue_full_clear),
      .host_command_o    (host_command),
      .host_close_o      (host_close),
      .host_id_o         (host_id),
      .host_qty_o        (host_qty),
      .host_price_o      (host_price)
  );

  // the stored entry gives the released quantity, and the transmitter's
  // report is needed only for its entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
    release_i[0].contract,
    release_i[0].side,
    release_i[0].qty,
    release_i[0].session,
    release_i[0].resolve,
    release_i[1].contract,
    release_i[1].side,
    release_i[1].qty,
    release_i[1].session,
    release_i[1].resolve,
    req_q.valid,
    sent_i,
    fo_i.enable
  };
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
  assert property (@(posedge clk) disable iff (!rst_ni)
    pass |-> order_room_i[active] && report_room_i)
  else $error("order passed without room downstream");
  a_alloc_not_cleared :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pass |-> !open_clear[alloc_index] || !open_q[alloc_index])
  else $error("entry allocated and released in one cycle");
  a_fill_open_entry :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (resp_fill || resp_close) |-> open_q[resp_index] && !alloc_mask[resp_index])
  else $error("response applied to an entry that is not open");
  a_fill_open_entry1 :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (resp1_fill || resp1_close) |-> open_q[resp1_index] && !alloc_mask[resp1_index])
  else $error("response of port 3 applied to an entry that is not open");
  a_applies_apart :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (resp_fill || resp_close) && (resp1_fill || resp1_close) |-> resp_entry != resp1_entry)
  else $error("both response queues changed one entry");
  a_applied_session :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (resp_fill || resp_close) |-> !entry_session_q[resp_index])
  else $error("response of port 2 applied to an entry of session 1");
  a_applied_session1 :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (resp1_fill || resp1_close) |-> entry_session_q[resp1_index])
  else $error("response of port 3 applied to an entry of session 0");
  a_order_session :
  assert property (@(posedge clk) disable iff (!rst_ni) pass |=> order_o.session == $past(
      fo_i.active
  ))
  else $error("order routed to a session other than the active one");
  a_orphan_flagged_open :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (orphan_mark != '0) |-> ((orphan_mark & ~open_q) == '0))
  else $error("orphan flag set on an entry that is not open");
  a_early_orphan :
  assert property (@(posedge clk) disable iff (!rst_ni) (orphan_early_q & ~orphan_q) == '0)
  else $error("early mark on an entry that is no orphan");
  a_mismatch_no_change :
  assert property (@(posedge clk) disable iff (!rst_ni)
    mismatch && !host_on_tx
    && !(resp_close && (resp_entry == host_release_entry_q))
    && !(resp1_close && (resp1_entry == host_release_entry_q))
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
  a_remaining_kept1 :
  assert property (@(posedge clk) disable iff (!rst_ni)
    resp1_fill |-> resp1_remaining <= entry_qty_q[resp1_index])
  else $error("fill of port 3 raised the remaining quantity");
  a_held_entry :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (tx_release -> (held_q[0] == {entry_contract_q[tx_index], entry_sell_q[tx_index],
                                  entry_qty_q[tx_index]}))
    && (host_release_ok -> (held_q[2] == {entry_contract_q[host_index], entry_sell_q[host_index],
                                         entry_qty_q[host_index]})))
  else $error("release quantity looked up ahead differs from the order table");
  a_release_open :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (tx_release_q -> (tx_open == (tx_in_table && open_q[tx_index])))
    && (tx_release1_q -> (tx1_open == (tx1_in_table && open_q[tx1_index])))
    && (host_release_q -> (host_open == (host_in_table && open_q[host_index]))))
  else $error("open flag looked up ahead differs from the order table");
  a_release_same :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (tx_release1_q -> (tx_same == (tx_release_q && (tx_release_entry_q == tx_release_entry1_q))))
    && (host_release_q -> (host_on_tx
    == ((tx_release_q && (tx_release_entry_q == host_release_entry_q))
    || (tx_release1_q && (tx_release_entry1_q == host_release_entry_q))))))
  else $error("releases of one entry compared ahead differ");
  a_held_hit :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (tx_release -> (held_hit_q[0] == (HitW'(1) << {held_q[0].contract, held_q[0].sell})))
    && (tx_release1 -> (held_hit_q[1] == (HitW'(1) << {held_q[1].contract, held_q[1].sell})))
    && (host_release_ok -> (held_hit_q[2] == (HitW'(1) << {held_q[2].contract, held_q[2].sell}))))
  else $error("contract and side of a release decoded ahead differ from its held entry");
  a_total_hit :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (total_valid_q -> (total_hit_q == (MaxContracts'(1) << total_contract_q)))
    && (total1_valid_q -> (total1_hit_q == (MaxContracts'(1) << total1_contract_q))))
  else $error("contract of a response decoded ahead differs from its total");
  a_one_host_outcome :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !((resp_host_resolved || resp_host_unknown) && (resp1_host_resolved || resp1_host_unknown)))
  else $error("host commands judged in both queues in one cycle");

endmodule
