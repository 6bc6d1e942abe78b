module lpt_risk_gate_formal
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = ReducedCfg,
    parameter bit BoundEntries = 1'b0,
    parameter bit TableCovers = 1'b0,
    parameter bit FreeSessions = 1'b0
) (
    input logic                         clk,
    input logic                         rst_ni,
    input order_req_t                   order_req_i,
    input resp_t                        resp_i,
    input vbus_t                        vbus_i,
    input vsb_t                         vsb_i,
    input resp_t                        resp1_i,
    input vbus_t                        vbus1_i,
    input vsb_t                         vsb1_i,
    input release_t   [NumSessions-1:0] release_i,
    input order_rpt_t [NumSessions-1:0] sent_i,
    input logic                         session_halt_i,
    input fo_state_t                    fo_i,
    input logic       [NumSessions-1:0] order_room_i,
    input logic                         report_room_i,
    input reg_req_t                     reg_req_i
);

  order_t order_o;
  resp_rec_t [NumSessions-1:0] resp_rec_o;
  event_t alert_o;
  logic halt_o;
  logic kill_o;
  event_t event_o;
  reg_rsp_t reg_rsp_o;

  // built with the same Cfg as this wrapper by the proof script
  lpt_risk_gate u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .order_req_i  (order_req_i),
      .resp_i       (resp_i),
      .vbus_i       (vbus_i),
      .vsb_i        (vsb_i),
      .resp1_i      (resp1_i),
      .vbus1_i      (vbus1_i),
      .vsb1_i       (vsb1_i),
      .release_i    (release_i),
      .sent_i       (sent_i),
      .session_halt_i(session_halt_i),
      .fo_i         (fo_i),
      .order_room_i (order_room_i),
      .report_room_i(report_room_i),
      .order_o      (order_o),
      .resp_rec_o   (resp_rec_o),
      .halt_o       (halt_o),
      .kill_o       (kill_o),
      .event_o      (event_o),
      .alert_o      (alert_o),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o)
  );

  // The checker's inputs of the unit's state are driven by the proof script
  // after flattening, because a hierarchical name cannot cross the two reads.
  localparam int unsigned NumEntries = Cfg.NumOrderEntries;
  localparam int unsigned TableIndexW = $clog2(NumEntries);
  localparam int unsigned NumContracts = Cfg.NumContracts;
  localparam int unsigned PosW = 48;
  localparam int unsigned OpenW = 40;
  localparam int unsigned WriteSelW = 18;

  logic [NumEntries-1:0] unit_open;
  logic [NumEntries-1:0] unit_orphan;
  logic unit_host_release_ok;
  logic unit_port_release;

  logic kill_clear;
  logic halt_clear;
  logic room;
  logic qty_nonzero;
  logic size_kept;
  logic collar_kept;
  logic limit_kept;
  logic entry_free;
  logic record_in_table;
  logic order_id_counted;
  logic routed;
  logic records_legal;
  logic same_sessions;
  logic same_totals;
  logic same_registers;
  logic same_flags;
  logic same_pending;
  logic same_counters;
  logic same_response;
  logic same_write;
  logic same_position_select;
  logic same_early;
  logic [NumEntries-1:0] same_entry;
  logic unused_clear;

  lpt_risk_gate_props u_props (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .release_i             (release_i),
      .sent_i                (sent_i),
      .fo_i                  (fo_i),
      .resp_valid_i          ({resp1_i.valid, resp_i.valid}),
      .order_room_i          (order_room_i),
      .report_room_i         (report_room_i),
      .order_o               (order_o),
      .resp_rec_o            (resp_rec_o),
      .reg_req_i             (reg_req_i),
      .reg_rsp_o             (reg_rsp_o),
      .kill_clear_o          (kill_clear),
      .halt_clear_o          (halt_clear),
      .room_o                (room),
      .qty_nonzero_o         (qty_nonzero),
      .size_kept_o           (size_kept),
      .collar_kept_o         (collar_kept),
      .limit_kept_o          (limit_kept),
      .entry_free_o          (entry_free),
      .record_in_table_o     (record_in_table),
      .order_id_counted_o    (order_id_counted),
      .routed_o              (routed),
      .records_legal_o       (records_legal),
      .unit_open_total_i     (),
      .unit_position_i       (),
      .unit_kill_i           (),
      .unit_halt_i           (),
      .unit_limit_i          (),
      .unit_max_size_i       (),
      .unit_collar_i         (),
      .unit_staging_i        (),
      .unit_release_lo_i     (),
      .unit_write_sel_i      (),
      .unit_write_data_i     (),
      .unit_write_contract_i (),
      .unit_position_select_i(),
      .unit_open_i           (),
      .unit_session_i        (),
      .unit_orphan_i         (),
      .unit_orphan_early_i   (),
      .unit_in_tx_i          (),
      .unit_qty_i            (),
      .unit_contract_i       (),
      .unit_sell_i           (),
      .unit_counter_i        (),
      .unit_order_count_i    (),
      .unit_port_release_i   (),
      .unit_port_entry_i     (),
      .unit_sent_i           (),
      .unit_sent_entry_i     (),
      .unit_host_release_i   (),
      .unit_host_entry_i     (),
      .unit_host_match_i     (),
      .unit_port1_release_i  (),
      .unit_port1_entry_i    (),
      .unit_sent1_i          (),
      .unit_sent1_entry_i    (),
      .unit_total_valid_i    (),
      .unit_total_fill_i     (),
      .unit_total_overfill_i (),
      .unit_total_contract_i (),
      .unit_total_sell_i     (),
      .unit_total_open_i     (),
      .unit_total_size_i     (),
      .unit_total1_valid_i   (),
      .unit_total1_fill_i    (),
      .unit_total1_overfill_i(),
      .unit_total1_contract_i(),
      .unit_total1_sell_i    (),
      .unit_total1_open_i    (),
      .unit_total1_size_i    (),
      .unit_lost_i           (),
      .unit_level_i          (),
      .unit_in_flight_i      (),
      .unit_head_valid_i     (),
      .unit_host_slot_i      (),
      .unit_host_read_i      (),
      .unit_host_head_i      (),
      .unit_early_count_i    (),
      .unit_host_id_entry_i  (),
      .same_totals_o         (same_totals),
      .same_registers_o      (same_registers),
      .same_flags_o          (same_flags),
      .same_sessions_o       (same_sessions),
      .same_pending_o        (same_pending),
      .same_counters_o       (same_counters),
      .same_response_o       (same_response),
      .same_write_o          (same_write),
      .same_position_select_o(same_position_select),
      .same_early_o          (same_early),
      .same_entry_o          (same_entry),
      .unused_clear_o        (unused_clear)
  );

  // start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // quantities are held below 256 so that the order tables of the unit and
  // of the checker stay within the solver's reach at this depth
  localparam int unsigned QtyW = 8;

  always_comb begin
    assume (order_req_i.qty < SizeW'(1 << QtyW));
    assume (resp_i.size < SizeW'(1 << QtyW));
    assume (resp1_i.size < SizeW'(1 << QtyW));
  end

  // the release tasks run with session 1 unused and failover idle
  always_comb begin
    if (!FreeSessions) begin
      assume (fo_i == '0);
      assume (!resp1_i.valid);
      assume (!release_i[1].valid);
      assume (!sent_i[1].order.req.valid);
    end
  end

  // register bus: a request holds until its acknowledge. The next request may
  // follow in the cycle after it, which the unit accepts although the host
  // interface always leaves a gap, so that the first order passes four cycles
  // earlier in the bound
  reg_req_t request_q;
  logic acked_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      acked_q <= 1'b0;
    end else begin
      request_q <= reg_req_i;
      acked_q <= reg_rsp_o.ack;
    end
  end

  always_comb begin
    if (rst_ni && request_q.valid && !acked_q) begin
      assume (reg_req_i == request_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_kill_clear : assert (!order_o.req.valid || kill_clear);
      a_halt_clear : assert (!order_o.req.valid || halt_clear);
      a_room : assert (!order_o.req.valid || room);
      a_qty_nonzero : assert (!order_o.req.valid || qty_nonzero);
      a_size_kept : assert (!order_o.req.valid || size_kept);
      a_collar_kept : assert (!order_o.req.valid || collar_kept);
      a_limit_kept : assert (!order_o.req.valid || limit_kept);
      a_entry_free : assert (!order_o.req.valid || entry_free);
      a_order_id_counted : assert (!order_o.req.valid || order_id_counted);
      a_routed : assert (routed);
      a_records_legal : assert (records_legal);
      a_record_in_table : assert (record_in_table);
    end
  end

  // the unit's state equals the checker's, which makes the limit inductive
  always_comb begin
    if (rst_ni) begin
      a_same_totals : assert (same_totals);
      a_same_registers : assert (same_registers);
      a_same_flags : assert (same_flags);
      a_same_sessions : assert (same_sessions);
      a_same_pending : assert (same_pending);
      a_same_counters : assert (same_counters);
      a_same_response : assert (same_response);
      a_same_write : assert (same_write);
      a_same_position_select : assert (same_position_select);
      a_same_early : assert (same_early);
      a_unused_contract : assert (unused_clear);
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    always_comb begin
      if (rst_ni) begin
        a_same_entry : assert (same_entry[e]);
      end
    end
  end

  // Within the bound of the tasks on the 64-entry table at most four orders
  // pass, which take entries 0 to 3, so responses, reports and releases are
  // held to those entries there. The induction sets no bound.
  localparam int unsigned EntryLimit = (NumEntries < 4) ? NumEntries : 4;
  resp_t unit_head;
  resp_t unit_head1;

  always_comb begin
    if (BoundEntries) begin
      assume (unit_head.size < SizeW'(1 << QtyW));
      assume (unit_head1.size < SizeW'(1 << QtyW));
      if (NumEntries > EntryLimit) begin
        assume (32'(unit_head.order_id[EntryW-1:0]) < EntryLimit);
        assume (32'(unit_head1.order_id[EntryW-1:0]) < EntryLimit);
      end
      for (int k = 0; k < NumSessions; k++) begin
        assume (32'(release_i[k].entry) < EntryLimit);
        assume (32'(sent_i[k].order.entry) < EntryLimit);
      end
      assume (!(reg_req_i.valid && reg_req_i.write && (reg_req_i.addr == 14'h080))
              || (32'(reg_req_i.wdata[EntryW-1:0]) < EntryLimit));
      assume (!(reg_req_i.valid && reg_req_i.write && (reg_req_i.addr == 14'h020))
              || (32'(reg_req_i.wdata[EntryW-1:0]) < EntryLimit));
    end
  end

  // reach: an order passes after a fill reached the totals
  logic fill_seen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_q <= 1'b0;
    end else if (resp_rec_o[0].valid && (resp_rec_o[0].kind == KindFill)
                 && ((resp_rec_o[0].outcome == RespApplied) || (resp_rec_o[0].outcome == RespOverfill))) begin
      fill_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_order_after_fill : cover (order_o.req.valid && fill_seen_q);
    end
  end

  // reach on a small table: every entry open and the next order refused by
  // the table alone, then one order filled and closed and its entry taken by
  // a new order, each kind of close, a host release, and a kill with an order
  // open followed by a purge
  localparam int unsigned FailedLsb = 8;
  localparam int unsigned ChkTable = 9;

  logic table_refusal;
  logic rec_applied;
  logic rec_closes;
  logic all_open_q;
  logic full_seen_q;
  logic filled_q;
  logic closed_q;
  logic [OrderIdW-1:0] tracked_id_q;
  logic kill_seen_q;

  assign table_refusal = event_o.valid && (event_o.code == EvRiskRefuse)
                      && (event_o.data[FailedLsb+:10] == 10'(1 << ChkTable));
  assign rec_applied = resp_rec_o[0].valid
                    && ((resp_rec_o[0].outcome == RespApplied) || (resp_rec_o[0].outcome == RespOverfill));
  assign rec_closes = rec_applied && ((resp_rec_o[0].kind == KindDone)
                   || (resp_rec_o[0].kind == KindCancel) || (resp_rec_o[0].kind == KindReject));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      all_open_q <= 1'b0;
      full_seen_q <= 1'b0;
      filled_q <= 1'b0;
      closed_q <= 1'b0;
      tracked_id_q <= '0;
      kill_seen_q <= 1'b0;
    end else begin
      all_open_q <= (unit_open == '1);
      if (kill_o && (unit_open != '0)) begin
        kill_seen_q <= 1'b1;
      end
      if (table_refusal && all_open_q) begin
        full_seen_q <= 1'b1;
      end
      if (!filled_q && rec_applied && (resp_rec_o[0].kind == KindFill)) begin
        filled_q <= 1'b1;
        tracked_id_q <= resp_rec_o[0].order_id;
      end
      if (filled_q && rec_closes && (resp_rec_o[0].order_id == tracked_id_q)) begin
        closed_q <= 1'b1;
      end
    end
  end

  // reach with both sessions: a venue response refused for an orphan, an
  // orphan resolved by a host fill, fills from both queues in one cycle, an
  // order passing on session 1 after a response was refused for an orphan,
  // and a fill captured before the down cycle applied to an orphan
  logic [NumSessions-1:0] rec_fill_applied;
  logic [NumSessions-1:0] rec_early_fill;
  logic [NumEntries-1:0] unit_orphan_q;
  logic [NumSessions-1:0] rec_orphan;
  logic [NumSessions-1:0] rec_host_fill;
  logic orphan_seen_q;

  for (genvar k = 0; k < NumSessions; k++) begin : gen_record_kinds
    assign rec_fill_applied[k] = resp_rec_o[k].valid && !resp_rec_o[k].not_applied
                              && (resp_rec_o[k].kind == KindFill)
                              && (resp_rec_o[k].outcome == RespApplied);
    assign rec_orphan[k] = resp_rec_o[k].valid && (resp_rec_o[k].outcome == RespOrphan);
    assign rec_host_fill[k] = resp_rec_o[k].valid && (resp_rec_o[k].outcome == RespHostFill);
    assign rec_early_fill[k] = rec_fill_applied[k]
                            && unit_orphan_q[resp_rec_o[k].order_id[TableIndexW-1:0]];
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_seen_q <= 1'b0;
      unit_orphan_q <= '0;
    end else begin
      unit_orphan_q <= unit_orphan;
      if (rec_orphan != '0) begin
        orphan_seen_q <= 1'b1;
      end
    end
  end

  if (FreeSessions) begin : gen_session_covers
    always_comb begin
      if (rst_ni) begin
        c_orphan_response : cover (rec_orphan != '0);
        c_host_fill : cover (rec_host_fill != '0);
        c_two_fills : cover (rec_fill_applied == '1);
        c_order_after_orphan : cover (order_o.req.valid && order_o.session && orphan_seen_q);
        c_early_fill : cover (rec_early_fill != '0);
      end
    end
  end

  if (TableCovers) begin : gen_table_covers
    always_comb begin
      if (rst_ni) begin
        c_table_full : cover (table_refusal && all_open_q);
        c_order_filled : cover (rec_applied && (resp_rec_o[0].kind == KindFill));
        c_order_closed : cover (filled_q && rec_closes && (resp_rec_o[0].order_id == tracked_id_q));
        c_entry_reused :
        cover (order_o.req.valid && closed_q && full_seen_q
               && (order_o.entry == tracked_id_q[EntryW-1:0]));
        c_done_applied : cover (rec_applied && (resp_rec_o[0].kind == KindDone));
        c_cancel_applied : cover (rec_applied && (resp_rec_o[0].kind == KindCancel));
        c_reject_applied : cover (rec_applied && (resp_rec_o[0].kind == KindReject));
        c_host_release : cover (unit_host_release_ok);
        c_kill_open : cover (kill_o && (unit_open != '0));
        c_purge_after_kill : cover (kill_seen_q && unit_port_release);
      end
    end
  end

endmodule
