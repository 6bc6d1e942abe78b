module lpt_risk_gate_props
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumEntries = Cfg.NumOrderEntries,
    localparam int unsigned CounterW = OrderIdW - EntryW,
    localparam int unsigned PosW = 48,
    localparam int unsigned OpenW = 40,
    localparam int unsigned WriteSelW = 18,
    localparam int unsigned LevelW = 9,
    localparam int unsigned EarlyW = $clog2(Cfg.NumRespEntries + 2),
    localparam int unsigned HostStages = 3
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  release_t   [NumSessions-1:0] release_i,
    input  order_rpt_t [NumSessions-1:0] sent_i,
    input  fo_state_t                    fo_i,
    input  logic       [NumSessions-1:0] resp_valid_i,
    input  logic       [NumSessions-1:0] order_room_i,
    input  logic                         report_room_i,
    input  order_t                       order_o,
    input  resp_rec_t  [NumSessions-1:0] resp_rec_o,
    input  reg_req_t                     reg_req_i,
    input  reg_rsp_t                     reg_rsp_o,
    output logic       kill_clear_o,
    output logic       halt_clear_o,
    output logic       room_o,
    output logic       qty_nonzero_o,
    output logic       size_kept_o,
    output logic       collar_kept_o,
    output logic       limit_kept_o,
    output logic       entry_free_o,
    output logic       record_in_table_o,
    output logic       order_id_counted_o,
    output logic       routed_o,
    output logic       records_legal_o,

    // state of the unit, compared with the model
    input  logic [MaxContracts-1:0][1:0][OpenW-1:0] unit_open_total_i,
    input  logic [MaxContracts-1:0][ PosW-1:0]      unit_position_i,
    input  logic                                    unit_kill_i,
    input  logic                                    unit_halt_i,
    input  logic [MaxContracts-1:0][SizeW-1:0]      unit_limit_i,
    input  logic [SizeW-1:0]                        unit_max_size_i,
    input  logic [PriceW-1:0]                       unit_collar_i,
    input  logic [31:0]                             unit_staging_i,
    input  logic [31:0]                             unit_release_lo_i,
    input  logic [WriteSelW-1:0]                    unit_write_sel_i,
    input  logic [31:0]                             unit_write_data_i,
    input  logic [ContractW-1:0]                    unit_write_contract_i,
    input  logic [MaxContracts-1:0]                 unit_position_select_i,
    input  logic [NumEntries-1:0]                   unit_open_i,
    input  logic [NumEntries-1:0]                   unit_session_i,
    input  logic [NumEntries-1:0]                   unit_orphan_i,
    input  logic [NumEntries-1:0]                   unit_orphan_early_i,
    input  logic [NumEntries-1:0]                   unit_in_tx_i,
    input  logic [NumEntries-1:0][SizeW-1:0]        unit_qty_i,
    input  logic [NumEntries-1:0][ContractW-1:0]    unit_contract_i,
    input  logic [NumEntries-1:0]                   unit_sell_i,
    input  logic [NumEntries-1:0][CounterW-1:0]     unit_counter_i,
    input  logic [CounterW-1:0]                     unit_order_count_i,
    input  logic                                    unit_port_release_i,
    input  logic [EntryW-1:0]                       unit_port_entry_i,
    input  logic                                    unit_sent_i,
    input  logic [EntryW-1:0]                       unit_sent_entry_i,
    input  logic                                    unit_host_release_i,
    input  logic [EntryW-1:0]                       unit_host_entry_i,
    input  logic                                    unit_host_match_i,
    input  logic                                    unit_port1_release_i,
    input  logic [EntryW-1:0]                       unit_port1_entry_i,
    input  logic                                    unit_sent1_i,
    input  logic [EntryW-1:0]                       unit_sent1_entry_i,
    input  logic                                    unit_total_valid_i,
    input  logic                                    unit_total_fill_i,
    input  logic                                    unit_total_overfill_i,
    input  logic [ContractW-1:0]                    unit_total_contract_i,
    input  logic                                    unit_total_sell_i,
    input  logic [SizeW-1:0]                        unit_total_open_i,
    input  logic [SizeW-1:0]                        unit_total_size_i,
    input  logic                                    unit_total1_valid_i,
    input  logic                                    unit_total1_fill_i,
    input  logic                                    unit_total1_overfill_i,
    input  logic [ContractW-1:0]                    unit_total1_contract_i,
    input  logic                                    unit_total1_sell_i,
    input  logic [SizeW-1:0]                        unit_total1_open_i,
    input  logic [SizeW-1:0]                        unit_total1_size_i,
    input  logic [NumSessions-1:0]                  unit_lost_i,
    input  logic [NumSessions-1:0][LevelW-1:0]      unit_level_i,
    input  logic [NumSessions-1:0]                  unit_in_flight_i,
    input  logic [NumSessions-1:0]                  unit_head_valid_i,
    input  logic [NumSessions-1:0]                  unit_host_slot_i,
    input  logic [NumSessions-1:0]                  unit_host_read_i,
    input  logic [NumSessions-1:0]                  unit_host_head_i,
    input  logic [NumSessions-1:0][EarlyW-1:0]      unit_early_count_i,
    input  logic [EntryW-1:0]                       unit_host_id_entry_i,
    output logic                                    same_totals_o,
    output logic                                    same_registers_o,
    output logic                                    same_flags_o,
    output logic                                    same_sessions_o,
    output logic                                    same_pending_o,
    output logic                                    same_counters_o,
    output logic                                    same_response_o,
    output logic                                    same_write_o,
    output logic                                    same_position_select_o,
    output logic                                    same_early_o,
    output logic [NumEntries-1:0]                   same_entry_o,
    output logic                                    unused_clear_o
);

  localparam int unsigned TableIndexW = (NumEntries > 1) ? $clog2(NumEntries) : 1;
  localparam int unsigned SumW = 52;
  localparam int unsigned CollarW = PriceW + 4;

  localparam logic [13:0] OffControl = 14'h000;
  localparam logic [13:0] OffMaxSize = 14'h004;
  localparam logic [13:0] OffCollar = 14'h008;
  localparam logic [13:0] OffReleaseLo = 14'h020;
  localparam logic [13:0] OffReleaseHi = 14'h02C;
  localparam logic [13:0] OffHostIdLo = 14'h080;
  localparam logic [13:0] OffHostIdHi = 14'h084;
  localparam logic [13:0] OffHostQty = 14'h088;
  localparam logic [13:0] OffHostPrice = 14'h08C;
  localparam logic [13:0] OffHostFill = 14'h090;
  localparam logic [13:0] OffHostClose = 14'h094;
  localparam logic [13:0] OffContracts = 14'h100;
  localparam logic [4:0] OffLimit = 5'h00;
  localparam logic [4:0] OffPosLo = 5'h04;
  localparam logic [4:0] OffPosHi = 5'h08;

  // host writes land at the end of their acknowledge cycle
  logic host_write;
  logic [13:0] offset;
  logic [ContractW-1:0] write_contract;
  logic contract_block;

  assign host_write = reg_rsp_o.ack && !reg_rsp_o.err && reg_req_i.valid && reg_req_i.write;
  assign offset = reg_req_i.addr;
  assign write_contract = offset[7:5];
  assign contract_block = (offset[13:8] == OffContracts[13:8]) &&
      (32'(write_contract) < Cfg.NumContracts);

  logic kill_q;
  logic halt_q;
  logic [SizeW-1:0] max_size_q;
  logic [PriceW-1:0] collar_q;
  logic [31:0] pos_staged_q;
  logic [31:0] release_lo_q;
  logic [MaxContracts-1:0][SizeW-1:0] limit_q;
  logic [MaxContracts-1:0][PosW-1:0] position_q;
  logic [MaxContracts-1:0][PosW-1:0] position_written;

  always_comb begin
    position_written = position_q;
    if (host_write && contract_block && (offset[4:0] == OffPosHi)) begin
      position_written[write_contract] = {reg_req_i.wdata[PosW-33:0], pos_staged_q};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
      halt_q <= 1'b0;
      max_size_q <= '0;
      collar_q <= '0;
      pos_staged_q <= '0;
      release_lo_q <= '0;
      limit_q <= '0;
    end else if (host_write) begin
      if (offset == OffControl) begin
        kill_q <= reg_req_i.wdata[0];
        halt_q <= reg_req_i.wdata[1];
      end
      if (offset == OffMaxSize) begin
        max_size_q <= reg_req_i.wdata;
      end
      if (offset == OffCollar) begin
        collar_q <= reg_req_i.wdata;
      end
      if (contract_block && (offset[4:0] == OffLimit)) begin
        limit_q[write_contract] <= reg_req_i.wdata;
      end
      if (contract_block && (offset[4:0] == OffPosLo)) begin
        pos_staged_q <= reg_req_i.wdata;
      end
      if (offset == OffReleaseLo) begin
        release_lo_q <= reg_req_i.wdata;
      end
    end
  end

  // order table as seen at the ports
  // an order on order_o took its entry at the edge before, and a response
  // record shows a change of its entry at the edge before, so the table of the
  // current cycle adds both on top of the registered copy
  logic [NumEntries-1:0] open_q;
  logic [NumEntries-1:0] in_tx_q;
  logic [NumEntries-1:0][SizeW-1:0] entry_qty_q;
  logic [NumEntries-1:0][ContractW-1:0] entry_contract_q;
  logic [NumEntries-1:0] entry_sell_q;
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_total_q;
  logic [NumEntries-1:0][CounterW-1:0] entry_counter_q;
  logic [NumEntries-1:0] entry_session_q;
  logic [NumEntries-1:0] orphan_q;
  logic [NumEntries-1:0] orphan_early_q;

  logic [NumEntries-1:0] open;
  logic [NumEntries-1:0] in_tx;
  logic [NumEntries-1:0][SizeW-1:0] entry_qty;
  logic [NumEntries-1:0][ContractW-1:0] entry_contract;
  logic [NumEntries-1:0] entry_sell;
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_now;
  logic [NumEntries-1:0][CounterW-1:0] entry_counter;
  logic [NumEntries-1:0] entry_session;
  logic [NumEntries-1:0] orphan;
  logic [NumEntries-1:0] orphan_early;
  logic order_sell;

  // an entry named from outside can lie past a table of fewer than 64
  // entries, so each one is checked before its index is used
  function automatic logic in_table(logic [EntryW-1:0] entry);
    return 32'(entry) < NumEntries;
  endfunction

  logic order_in_table;
  logic [TableIndexW-1:0] order_index;

  assign order_in_table = in_table(order_o.entry);
  assign order_index = order_o.entry[TableIndexW-1:0];

  // the responses of the two records, judged in the cycle before. A record
  // of a tagged response changes nothing.
  logic [NumSessions-1:0][EntryW-1:0] rec_entry;
  logic [NumSessions-1:0] rec_in_table;
  logic [NumSessions-1:0][TableIndexW-1:0] rec_index;
  logic [NumSessions-1:0] rec_venue;
  logic [NumSessions-1:0] rec_host;
  logic [NumSessions-1:0] rec_applied;
  logic [NumSessions-1:0] rec_fill;
  logic [NumSessions-1:0] rec_close;
  logic [NumSessions-1:0][SizeW-1:0] rec_remaining;
  logic [NumSessions-1:0][SizeW-1:0] rec_moved;
  logic [NumSessions-1:0][SizeW-1:0] rec_excess;
  logic [NumSessions-1:0][ContractW-1:0] rec_contract;
  logic [NumSessions-1:0] rec_sell;

  assign order_sell = (order_o.req.side == SideSell);

  for (genvar k = 0; k < NumSessions; k++) begin : gen_record
    assign rec_entry[k] = resp_rec_o[k].order_id[EntryW-1:0];
    assign rec_in_table[k] = in_table(rec_entry[k]);
    assign rec_index[k] = rec_entry[k][TableIndexW-1:0];
    assign rec_venue[k] = resp_rec_o[k].valid && rec_in_table[k] && !resp_rec_o[k].not_applied
                       && ((resp_rec_o[k].outcome == RespApplied)
                       || (resp_rec_o[k].outcome == RespOverfill));
    assign rec_host[k] = resp_rec_o[k].valid && rec_in_table[k]
                      && ((resp_rec_o[k].outcome == RespHostFill)
                      || (resp_rec_o[k].outcome == RespHostClose));
    assign rec_applied[k] = rec_venue[k] || rec_host[k];
    assign rec_fill[k] = rec_applied[k] && (resp_rec_o[k].kind == KindFill);
    assign rec_close[k] = rec_applied[k] && ((resp_rec_o[k].kind == KindDone)
                       || (resp_rec_o[k].kind == KindCancel) || (resp_rec_o[k].kind == KindReject));
    assign rec_remaining[k] = entry_qty_q[rec_index[k]];
    assign rec_moved[k] = (resp_rec_o[k].size > rec_remaining[k]) ? rec_remaining[k]
                       : resp_rec_o[k].size;
    assign rec_excess[k] = resp_rec_o[k].size - rec_moved[k];
    assign rec_contract[k] = entry_contract_q[rec_index[k]];
    assign rec_sell[k] = entry_sell_q[rec_index[k]];
  end

  always_comb begin
    open = open_q;
    in_tx = in_tx_q;
    entry_qty = entry_qty_q;
    entry_contract = entry_contract_q;
    entry_sell = entry_sell_q;
    entry_counter = entry_counter_q;
    entry_session = entry_session_q;
    orphan = orphan_q;
    orphan_early = orphan_early_q;
    open_now = open_total_q;
    if (order_o.req.valid && order_in_table) begin
      entry_counter[order_index] = order_o.order_id[OrderIdW-1:EntryW];
      entry_session[order_index] = order_o.session;
      orphan[order_index] = 1'b0;
      orphan_early[order_index] = 1'b0;
      open[order_index] = 1'b1;
      in_tx[order_index] = 1'b1;
      entry_qty[order_index] = order_o.req.qty;
      entry_contract[order_index] = order_o.req.contract;
      entry_sell[order_index] = order_sell;
      open_now[order_o.req.contract][order_sell] =
          open_total_q[order_o.req.contract][order_sell] + OpenW'(order_o.req.qty);
    end
    for (int k = 0; k < NumSessions; k++) begin
      if (rec_fill[k]) begin
        entry_qty[rec_index[k]] = rec_remaining[k] - rec_moved[k];
      end
      if (rec_close[k]) begin
        open[rec_index[k]] = 1'b0;
      end
    end
  end

  // orders passed since reset, which number the order IDs
  logic [CounterW-1:0] order_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      order_count_q <= '0;
    end else if (order_o.req.valid) begin
      order_count_q <= order_count_q + 1'b1;
    end
  end

  // releases and order reports, applied one cycle after they are named
  logic port_release_q;
  logic [EntryW-1:0] port_entry_q;
  logic sent_q;
  logic [EntryW-1:0] sent_entry_q;
  logic port1_release_q;
  logic [EntryW-1:0] port1_entry_q;
  logic sent1_q;
  logic [EntryW-1:0] sent1_entry_q;
  logic host_release_q;
  logic [EntryW-1:0] host_entry_q;
  logic [CounterW-1:0] host_counter_q;
  logic host_match;
  logic host_named;
  logic [TableIndexW-1:0] port_index;
  logic [TableIndexW-1:0] sent_index;
  logic [TableIndexW-1:0] port1_index;
  logic [TableIndexW-1:0] sent1_index;
  logic [TableIndexW-1:0] host_index;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      port_release_q <= 1'b0;
      port_entry_q <= '0;
      sent_q <= 1'b0;
      sent_entry_q <= '0;
      port1_release_q <= 1'b0;
      port1_entry_q <= '0;
      sent1_q <= 1'b0;
      sent1_entry_q <= '0;
      host_release_q <= 1'b0;
      host_entry_q <= '0;
      host_counter_q <= '0;
    end else begin
      port_release_q <= release_i[0].valid;
      port_entry_q <= release_i[0].entry;
      sent_q <= sent_i[0].order.req.valid;
      sent_entry_q <= sent_i[0].order.entry;
      port1_release_q <= release_i[1].valid;
      port1_entry_q <= release_i[1].entry;
      sent1_q <= sent_i[1].order.req.valid;
      sent1_entry_q <= sent_i[1].order.entry;
      host_release_q <= host_write && (offset == OffReleaseHi);
      host_entry_q <= release_lo_q[EntryW-1:0];
      host_counter_q <= CounterW'({reg_req_i.wdata, release_lo_q} >> EntryW);
    end
  end

  assign port_index = port_entry_q[TableIndexW-1:0];
  assign sent_index = sent_entry_q[TableIndexW-1:0];
  assign port1_index = port1_entry_q[TableIndexW-1:0];
  assign sent1_index = sent1_entry_q[TableIndexW-1:0];
  assign host_index = host_entry_q[TableIndexW-1:0];

  // a host release names a client order ID and acts only on the newest order
  // of its entry, an order that took the entry at the edge before included.
  // An entry past the table never matches, and a port release or report of one
  // changes nothing.
  assign host_match = in_table(host_entry_q) && (entry_counter[host_index] == host_counter_q);
  assign host_named = host_release_q && host_match;

  // a release of one entry from several sources is applied once
  logic port_frees;
  logic port1_frees;
  logic host_frees;

  assign port_frees = port_release_q && in_table(port_entry_q) && open[port_index];
  assign port1_frees = port1_release_q && in_table(port1_entry_q) && open[port1_index]
                    && !(port_release_q && (port_entry_q == port1_entry_q));
  assign host_frees = host_named && open[host_index]
                   && !(port_release_q && (port_entry_q == host_entry_q))
                   && !(port1_release_q && (port1_entry_q == host_entry_q));

  // host fill and close, which take a slot of the queue of the entry's
  // session and give its record four cycles after the acknowledge
  logic [EntryW-1:0] host_id_entry_q;
  logic host_command;
  logic host_queue;
  logic [NumSessions-1:0][HostStages:0] host_stage_q;

  assign host_command = host_write && ((offset == OffHostFill) || (offset == OffHostClose));
  assign host_queue = in_table(host_id_entry_q) && entry_session[host_id_entry_q[TableIndexW-1:0]];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_id_entry_q <= '0;
      host_stage_q <= '0;
    end else begin
      if (host_write && (offset == OffHostIdLo)) begin
        host_id_entry_q <= reg_req_i.wdata[EntryW-1:0];
      end
      for (int k = 0; k < NumSessions; k++) begin
        host_stage_q[k] <= {host_stage_q[k][HostStages-1:0], host_command && (host_queue == 1'(k))};
      end
    end
  end

  // Early responses, counted from the ports. A venue response captured
  // before the down cycle d of its session whose record comes after d + 1
  // was judged after d. The count is loaded one cycle after d, when the
  // record of the response judged in d is seen, and each venue record while
  // it is nonzero is early. Losses are taken from the queue, whose capture
  // rule is proved with the queue itself.
  localparam int unsigned FlightW = $clog2(Cfg.NumRespEntries + 4) + 1;

  logic [NumSessions-1:0] rec_any_venue;
  logic [NumSessions-1:0] rec_early;
  logic [NumSessions-1:0] captured;
  logic [NumSessions-1:0] captured_q;
  logic [NumSessions-1:0] fail_q;
  logic [NumSessions-1:0][FlightW-1:0] flight_q;
  logic [NumSessions-1:0][FlightW-1:0] early_q;
  logic [NumSessions-1:0][FlightW-1:0] early_next;

  for (genvar k = 0; k < NumSessions; k++) begin : gen_early
    assign rec_any_venue[k] = resp_rec_o[k].valid && !host_stage_q[k][HostStages];
    assign rec_early[k] = rec_any_venue[k] && (early_q[k] != '0);
    assign captured[k] = resp_valid_i[k] && !unit_lost_i[k];

    always_comb begin
      early_next[k] = early_q[k];
      if (fail_q[k]) begin
        early_next[k] = flight_q[k] - FlightW'(captured_q[k]) - FlightW'(rec_any_venue[k]);
      end else if (rec_early[k]) begin
        early_next[k] = early_q[k] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= '0;
      fail_q <= '0;
      flight_q <= '0;
      early_q <= '0;
    end else begin
      captured_q <= captured;
      fail_q <= fo_i.fail;
      for (int k = 0; k < NumSessions; k++) begin
        flight_q[k] <= flight_q[k] + FlightW'(captured[k]) - FlightW'(rec_any_venue[k]);
      end
      early_q <= early_next;
    end
  end

  // every open entry of a failing session becomes an orphan, and only the
  // new orphans of the latest down cycle carry the early mark
  logic [NumEntries-1:0] orphan_mark;
  logic [NumEntries-1:0] orphan_early_next;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      orphan_mark[e] = open[e] && fo_i.fail[entry_session[e]];
      orphan_early_next[e] = fo_i.fail[entry_session[e]] ? (open[e] && !orphan[e]) : orphan_early[e];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      in_tx_q <= '0;
      entry_qty_q <= '0;
      entry_counter_q <= '0;
      entry_contract_q <= '0;
      entry_sell_q <= '0;
      entry_session_q <= '0;
      orphan_q <= '0;
      orphan_early_q <= '0;
      open_total_q <= '0;
    end else begin
      logic [MaxContracts-1:0][1:0][OpenW-1:0] open_next;
      logic [NumEntries-1:0] open_after;
      logic [NumEntries-1:0] in_tx_after;
      open_after = open;
      in_tx_after = in_tx;
      for (int c = 0; c < MaxContracts; c++) begin
        for (int side = 0; side < 2; side++) begin
          logic [OpenW-1:0] removed;
          removed = '0;
          if (port_frees && (entry_contract[port_index] == ContractW'(c))
              && (entry_sell[port_index] == 1'(side))) begin
            removed += OpenW'(entry_qty[port_index]);
          end
          if (port1_frees && (entry_contract[port1_index] == ContractW'(c))
              && (entry_sell[port1_index] == 1'(side))) begin
            removed += OpenW'(entry_qty[port1_index]);
          end
          if (host_frees && (entry_contract[host_index] == ContractW'(c))
              && (entry_sell[host_index] == 1'(side))) begin
            removed += OpenW'(entry_qty[host_index]);
          end
          for (int k = 0; k < NumSessions; k++) begin
            if ((rec_fill[k] || rec_close[k]) && (rec_contract[k] == ContractW'(c))
                && (rec_sell[k] == 1'(side))) begin
              removed += OpenW'(rec_fill[k] ? rec_moved[k] : rec_remaining[k]);
            end
          end
          open_next[c][side] = open_now[c][side] - removed;
        end
      end
      if (port_release_q && in_table(port_entry_q)) begin
        open_after[port_index]  = 1'b0;
        in_tx_after[port_index] = 1'b0;
      end
      if (port1_release_q && in_table(port1_entry_q)) begin
        open_after[port1_index]  = 1'b0;
        in_tx_after[port1_index] = 1'b0;
      end
      if (host_named) begin
        open_after[host_index] = 1'b0;
      end
      if (sent_q && in_table(sent_entry_q)) begin
        in_tx_after[sent_index] = 1'b0;
      end
      if (sent1_q && in_table(sent1_entry_q)) begin
        in_tx_after[sent1_index] = 1'b0;
      end
      open_q <= open_after;
      in_tx_q <= in_tx_after;
      entry_qty_q <= entry_qty;
      entry_counter_q <= entry_counter;
      entry_contract_q <= entry_contract;
      entry_sell_q <= entry_sell;
      entry_session_q <= entry_session;
      orphan_q <= orphan | orphan_mark;
      orphan_early_q <= orphan_early_next;
      open_total_q <= open_next;
    end
  end

  // a fill reaches the position at the edge that ends its record's cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else begin
      for (int c = 0; c < MaxContracts; c++) begin
        logic [PosW-1:0] delta;
        delta = '0;
        for (int k = 0; k < NumSessions; k++) begin
          if (rec_fill[k] && (rec_contract[k] == ContractW'(c))) begin
            delta += rec_sell[k] ? -PosW'(resp_rec_o[k].size) : PosW'(resp_rec_o[k].size);
          end
        end
        position_q[c] <= position_written[c] + delta;
      end
    end
  end

  // exposure added at the edge that ends this cycle by an overfill
  logic [MaxContracts-1:0][1:0][SizeW-1:0] overfill_now;

  always_comb begin
    overfill_now = '0;
    for (int k = 0; k < NumSessions; k++) begin
      if (rec_fill[k]) begin
        overfill_now[rec_contract[k]][rec_sell[k]] += rec_excess[k];
      end
    end
  end

  // state of the check cycle q + 1 and the request cycle q, seen in q + 2
  logic kill_d1;
  logic halt_d1;
  logic room_d1;
  logic active_d1;
  logic [NumEntries-1:0] orphan_d1;
  logic [NumEntries-1:0] orphan_early_d1;
  logic [NumEntries-1:0] session_d1;
  logic [NumEntries-1:0] busy_d1;
  logic [MaxContracts-1:0][1:0][SizeW-1:0] overfill_d1;
  logic [MaxContracts-1:0][1:0][OpenW-1:0] open_d1;
  logic [MaxContracts-1:0][SizeW-1:0] limit_d1;
  logic [MaxContracts-1:0][PosW-1:0] position_d1;
  logic [SizeW-1:0] max_size_d1;
  logic [SizeW-1:0] max_size_d2;
  logic [PriceW-1:0] collar_d1;
  logic [PriceW-1:0] collar_d2;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_d1 <= 1'b0;
      halt_d1 <= 1'b0;
      room_d1 <= 1'b0;
      active_d1 <= 1'b0;
      orphan_d1 <= '0;
      orphan_early_d1 <= '0;
      session_d1 <= '0;
      busy_d1 <= '0;
      overfill_d1 <= '0;
      open_d1 <= '0;
      limit_d1 <= '0;
      position_d1 <= '0;
      max_size_d1 <= '0;
      max_size_d2 <= '0;
      collar_d1 <= '0;
      collar_d2 <= '0;
    end else begin
      kill_d1 <= kill_q;
      halt_d1 <= halt_q || fo_i.halt;
      room_d1 <= order_room_i[fo_i.active] && report_room_i;
      active_d1 <= fo_i.active;
      orphan_d1 <= orphan;
      orphan_early_d1 <= orphan_early;
      session_d1 <= entry_session;
      busy_d1 <= open | in_tx;
      overfill_d1 <= overfill_now;
      open_d1 <= open_now;
      limit_d1 <= limit_q;
      position_d1 <= position_q;
      max_size_d1 <= max_size_q;
      max_size_d2 <= max_size_d1;
      collar_d1 <= collar_q;
      collar_d2 <= collar_d1;
    end
  end

  // the checks of the order now on order_o
  logic [ContractW-1:0] contract;
  logic signed [SumW-1:0] position;
  logic signed [SumW-1:0] exposure;
  logic signed [SumW-1:0] limit;
  logic signed [CollarW-1:0] distance;
  logic signed [CollarW-1:0] collar_span;

  assign contract = order_o.req.contract;
  assign position = SumW'($signed(position_d1[contract]));
  assign exposure = (order_sell ? -position : position)
                  + $signed(SumW'(open_d1[contract][order_sell]))
                  + $signed(SumW'(order_o.req.qty))
                  + $signed(SumW'(overfill_d1[contract][order_sell]));
  assign limit = $signed(SumW'(limit_d1[contract]));
  assign distance = (CollarW'(order_o.req.price) <<< 1)
                  - (CollarW'(order_o.req.book.bid_px) + CollarW'(order_o.req.book.ask_px));
  assign collar_span = $signed(CollarW'(collar_d2)) <<< 1;

  assign kill_clear_o = !kill_d1;
  assign halt_clear_o = !halt_d1;
  assign room_o = room_d1;
  assign qty_nonzero_o = (order_o.req.qty != '0);
  assign size_kept_o = (order_o.req.qty <= max_size_d2);
  assign collar_kept_o = (distance <= collar_span) && (-distance <= collar_span);
  assign limit_kept_o = (exposure <= limit);
  assign entry_free_o = order_in_table && !busy_d1[order_index];
  assign order_id_counted_o = !order_o.req.valid || (order_o.order_id == {order_count_q, order_o.entry});
  assign routed_o = !order_o.req.valid || (order_o.session == active_d1);

  // a record that changed state names an entry of its own session, a host
  // command only an orphan, a venue response an orphan only when the
  // response is early and the entry became an orphan at its session's latest
  // down cycle, and the two records of a cycle name different entries
  always_comb begin
    record_in_table_o = 1'b1;
    records_legal_o = 1'b1;
    for (int k = 0; k < NumSessions; k++) begin
      if (resp_rec_o[k].valid && !rec_in_table[k] && !resp_rec_o[k].not_applied
          && ((resp_rec_o[k].outcome == RespApplied) || (resp_rec_o[k].outcome == RespOverfill)
          || (resp_rec_o[k].outcome == RespHostFill) || (resp_rec_o[k].outcome == RespHostClose))) begin
        record_in_table_o = 1'b0;
      end
      if (rec_applied[k] && ((session_d1[rec_index[k]] != 1'(k))
          || (rec_host[k] && !orphan_d1[rec_index[k]])
          || (rec_venue[k] && orphan_d1[rec_index[k]]
          && !(rec_early[k] && orphan_early_d1[rec_index[k]])))) begin
        records_legal_o = 1'b0;
      end
    end
    if (rec_applied[0] && rec_applied[1] && (rec_index[0] == rec_index[1])) begin
      records_legal_o = 1'b0;
    end
  end

  // the unit's state equals the model's, which makes the limit inductive
  localparam int unsigned SelHostIdLo = 17;
  localparam int unsigned SelHostIdHi = 16;
  localparam int unsigned SelHostQty = 15;
  localparam int unsigned SelHostPrice = 14;
  localparam int unsigned SelHostFill = 13;
  localparam int unsigned SelHostClose = 12;
  localparam int unsigned SelControl = 11;
  localparam int unsigned SelReleaseLo = 5;
  localparam int unsigned SelReleaseHi = 4;
  localparam int unsigned SelLimit = 2;
  localparam int unsigned SelPosLo = 1;
  localparam int unsigned SelPosHi = 0;

  logic contract_write;

  assign contract_write = host_write && contract_block;

  assign same_totals_o = (unit_open_total_i == open_now) && (unit_position_i == position_q);
  assign same_registers_o = (unit_kill_i == kill_q) && (unit_halt_i == halt_q)
                         && (unit_limit_i == limit_q) && (unit_staging_i == pos_staged_q)
                         && (unit_release_lo_i == release_lo_q) && (unit_max_size_i == max_size_q)
                         && (unit_collar_i == collar_q);
  assign same_flags_o = (unit_open_i == open) && (unit_in_tx_i == in_tx);
  assign same_sessions_o = (unit_session_i == entry_session)
                        && ((unit_open_i & unit_orphan_i) == (open & orphan))
                        && ((unit_open_i & unit_orphan_early_i) == (open & orphan_early));
  assign same_pending_o = (unit_port_release_i == port_release_q)
                       && (!unit_port_release_i || (unit_port_entry_i == port_entry_q))
                       && (unit_sent_i == sent_q)
                       && (!unit_sent_i || (unit_sent_entry_i == sent_entry_q))
                       && (unit_port1_release_i == port1_release_q)
                       && (!unit_port1_release_i || (unit_port1_entry_i == port1_entry_q))
                       && (unit_sent1_i == sent1_q)
                       && (!unit_sent1_i || (unit_sent1_entry_i == sent1_entry_q))
                       && (unit_host_release_i == host_release_q)
                       && (!unit_host_release_i || ((unit_host_entry_i == host_entry_q)
                       && (unit_host_match_i == host_match)));
  // the unit counts an order one cycle before it leaves
  assign same_counters_o = (unit_counter_i == entry_counter)
                        && (unit_order_count_i == order_count_q + CounterW'(order_o.req.valid));
  assign same_response_o = (unit_total_valid_i == (rec_fill[0] || rec_close[0]))
                        && (unit_total_fill_i == rec_fill[0])
                        && (unit_total_overfill_i == (rec_fill[0] && (resp_rec_o[0].size > rec_remaining[0])))
                        && (!unit_total_valid_i || ((unit_total_contract_i == rec_contract[0])
                        && (unit_total_sell_i == rec_sell[0]) && (unit_total_size_i == resp_rec_o[0].size)
                        && (unit_total_open_i == (rec_fill[0] ? rec_moved[0] : rec_remaining[0]))))
                        && (unit_total1_valid_i == (rec_fill[1] || rec_close[1]))
                        && (unit_total1_fill_i == rec_fill[1])
                        && (unit_total1_overfill_i == (rec_fill[1] && (resp_rec_o[1].size > rec_remaining[1])))
                        && (!unit_total1_valid_i || ((unit_total1_contract_i == rec_contract[1])
                        && (unit_total1_sell_i == rec_sell[1]) && (unit_total1_size_i == resp_rec_o[1].size)
                        && (unit_total1_open_i == (rec_fill[1] ? rec_moved[1] : rec_remaining[1]))));

  // a write is decoded in the request's first cycle and acts in its
  // acknowledge cycle, so the decoded write must still match the held request
  assign same_write_o = ((unit_write_sel_i == '0) || (host_write && (unit_write_data_i == reg_req_i.wdata)))
                     && (unit_write_sel_i[SelHostIdLo] == (host_write && (offset == OffHostIdLo)))
                     && (unit_write_sel_i[SelHostIdHi] == (host_write && (offset == OffHostIdHi)))
                     && (unit_write_sel_i[SelHostQty] == (host_write && (offset == OffHostQty)))
                     && (unit_write_sel_i[SelHostPrice] == (host_write && (offset == OffHostPrice)))
                     && (unit_write_sel_i[SelHostFill] == (host_write && (offset == OffHostFill)))
                     && (unit_write_sel_i[SelHostClose] == (host_write && (offset == OffHostClose)))
                     && (unit_write_sel_i[SelControl] == (host_write && (offset == OffControl)))
                     && (unit_write_sel_i[SelReleaseLo] == (host_write && (offset == OffReleaseLo)))
                     && (unit_write_sel_i[SelReleaseHi] == (host_write && (offset == OffReleaseHi)))
                     && ((unit_write_sel_i[SelLimit:SelPosHi] == '0)
                     || ((offset[13:8] == OffContracts[13:8]) && (unit_write_contract_i == write_contract)))
                     && (unit_write_sel_i[SelLimit] == (contract_write && (offset[4:0] == OffLimit)))
                     && (unit_write_sel_i[SelPosLo] == (contract_write && (offset[4:0] == OffPosLo)))
                     && (unit_write_sel_i[SelPosHi] == (contract_write && (offset[4:0] == OffPosHi)));
  assign same_position_select_o = (unit_position_select_i == (unit_write_sel_i[SelPosHi]
                               ? (MaxContracts'(1) << unit_write_contract_i) : '0));

  // the responses on their way and the early count, the unit's count taken
  // one cycle ahead of the records. The queue's own bound on its level is
  // repeated here, so that the count cannot wrap in the induction.
  always_comb begin
    same_early_o = (unit_host_id_entry_i == host_id_entry_q);
    for (int k = 0; k < NumSessions; k++) begin
      if ((32'(unit_level_i[k]) > Cfg.NumRespEntries)
          || ({unit_host_head_i[k], unit_host_read_i[k], unit_host_slot_i[k]}
          != host_stage_q[k][HostStages-1:0])
          || (flight_q[k] != FlightW'(unit_level_i[k]) + FlightW'(unit_in_flight_i[k])
          + FlightW'(unit_head_valid_i[k]) + FlightW'(rec_any_venue[k]))
          || (early_next[k] != FlightW'(unit_early_count_i[k]))) begin
        same_early_o = 1'b0;
      end
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_same_entry
    assign same_entry_o[e] = !unit_open_i[e] || ((unit_qty_i[e] == entry_qty[e])
                          && (unit_contract_i[e] == entry_contract[e])
                          && (unit_sell_i[e] == entry_sell[e])
                          && (32'(unit_contract_i[e]) < Cfg.NumContracts));
  end

  always_comb begin
    unused_clear_o = 1'b1;
    for (int c = Cfg.NumContracts; c < MaxContracts; c++) begin
      if ((limit_q[c] != '0) || (open_now[c] != '0) || (position_q[c] != '0)) begin
        unused_clear_o = 1'b0;
      end
    end
  end

  // every index into the model's table is an entry number cut to the
  // table's width, which lies in the table only for a power of two
  initial begin
    assert ((NumEntries >= 2) && (NumEntries == (1 << TableIndexW)))
    else $fatal(1, "order table size not a power of two");
  end

  p_same_totals :
  assert property (@(posedge clk) disable iff (!rst_ni) same_totals_o)
  else $error("open quantities or positions differ from the model");

  p_same_registers :
  assert property (@(posedge clk) disable iff (!rst_ni) same_registers_o)
  else $error("risk registers differ from the model");

  p_same_flags :
  assert property (@(posedge clk) disable iff (!rst_ni) same_flags_o)
  else $error("order table flags differ from the model");

  p_same_sessions :
  assert property (@(posedge clk) disable iff (!rst_ni) same_sessions_o)
  else $error("session of an entry, or orphan flag of an open entry, differs from the model");

  p_routed :
  assert property (@(posedge clk) disable iff (!rst_ni) routed_o)
  else $error("order sent to a session that was not active in its check cycle");

  p_records_legal :
  assert property (@(posedge clk) disable iff (!rst_ni) records_legal_o)
  else $error("response changed an orphan or another session's entry");

  p_same_early :
  assert property (@(posedge clk) disable iff (!rst_ni) same_early_o)
  else $error("responses on their way or the early count differ from the model");

  p_same_pending :
  assert property (@(posedge clk) disable iff (!rst_ni) same_pending_o)
  else $error("pending releases differ from the model");

  p_same_counters :
  assert property (@(posedge clk) disable iff (!rst_ni) same_counters_o)
  else $error("entry counters differ from the model");

  p_same_response :
  assert property (@(posedge clk) disable iff (!rst_ni) same_response_o)
  else $error("response on its way to the totals differs from its record");

  p_same_write :
  assert property (@(posedge clk) disable iff (!rst_ni) same_write_o)
  else $error("decoded register write differs from the held request");

  p_same_position_select :
  assert property (@(posedge clk) disable iff (!rst_ni) same_position_select_o)
  else $error("position write select differs from the decoded write");

  p_same_entry :
  assert property (@(posedge clk) disable iff (!rst_ni) &same_entry_o)
  else $error("open order table entry differs from the model");

  p_unused_clear :
  assert property (@(posedge clk) disable iff (!rst_ni) unused_clear_o)
  else $error("state of a contract past the build is not zero");

  p_kill_clear :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> kill_clear_o)
  else $error("order passed with the kill switch set");

  p_halt_clear :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> halt_clear_o)
  else $error("order passed during a halt");

  p_room :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> room_o)
  else $error("order passed without room downstream");

  p_qty_nonzero :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> qty_nonzero_o)
  else $error("order passed with zero quantity");

  p_size_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> size_kept_o)
  else $error("order passed above the maximum size");

  p_collar_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> collar_kept_o)
  else $error("order passed outside the price collar");

  p_limit_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> limit_kept_o)
  else $error("order passed beyond the position limit");

  p_entry_free :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> entry_free_o)
  else $error("order took a busy order table entry");

  p_order_id_counted :
  assert property (@(posedge clk) disable iff (!rst_ni) order_o.req.valid |-> order_id_counted_o)
  else $error("order ID does not number the orders since reset");

  p_record_in_table :
  assert property (@(posedge clk) disable iff (!rst_ni) record_in_table_o)
  else $error("response applied to an entry past the order table");

endmodule
