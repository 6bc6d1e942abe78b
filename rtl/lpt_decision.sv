module lpt_decision
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type obs_t = lpt_pkg::obs_t,
    parameter type order_req_t = lpt_pkg::order_req_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_ni,
    input  acc_cs_t     [  MaxIndices-1:0]           index_i,
    input  logic        [  MaxIndices-1:0]           index_upd_i,
    input  trig_frame_t [NumCashPorts-1:0]           lane_trig_i,
    input  book_t       [MaxContracts-1:0]           book_i,
    input  logic        [MaxContracts-1:0]           book_upd_i,
    input  trig_frame_t                              fut_trig_i,
    input  logic        [MaxContracts-1:0][FixW-1:0] basis_i,
    input  logic        [  MaxIndices-1:0]           index_block_i,
    input  logic        [MaxContracts-1:0]           fut_block_i,
    input  logic                                     halt_i,
    input  vsb_t        [    NumPorts-1:0]           vsb_i,
    output obs_t                                     obs_o,
    output order_req_t                               order_req_o,
    input  req_t                                     reg_req_i,
    output rsp_t                                     reg_rsp_o
);

  localparam int unsigned NumIndices = Cfg.NumIndices;
  localparam int unsigned NumContracts = Cfg.NumContracts;
  localparam int unsigned Depth = LatDecision - 1;
  localparam int unsigned NumSegments = 4;
  localparam int unsigned SegmentW = AccW / NumSegments;
  localparam int unsigned TermW = 56;
  localparam int unsigned MidW = PriceW + 1;
  localparam int unsigned CountW = 4;

  // configuration
  logic [MaxContracts-1:0] enable;
  logic [MaxContracts-1:0][IndexW-1:0] index_sel;
  logic [MaxContracts-1:0][5:0] shift;
  logic [MaxContracts-1:0][RatioW-1:0] ratio;
  logic [MaxContracts-1:0][FixW-1:0] buy_thr;
  logic [MaxContracts-1:0][FixW-1:0] sell_thr;
  logic [MaxContracts-1:0][FixW-1:0] hyst;
  logic [MaxContracts-1:0][PriceW-1:0] aggr;
  logic [MaxContracts-1:0][SizeW-1:0] clip;
  logic [MaxContracts-1:0][31:0] cooldown;
  logic [MaxContracts-1:0] arm;

  // fire state
  logic [MaxContracts-1:0] armed_buy_q;
  logic [MaxContracts-1:0] armed_sell_q;
  logic [MaxContracts-1:0][31:0] cool_q;
  logic [MaxContracts-1:0] cool_busy_q;
  logic [MaxContracts-1:0] cool_low_zero_q;
  logic fire;
  logic obs_valid;
  logic [CountW-1:0] suppressed_count;
  logic [CountW-1:0] lost_count;

  lpt_decision_regs #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .enable_o       (enable),
      .index_sel_o    (index_sel),
      .shift_o        (shift),
      .ratio_o        (ratio),
      .buy_thr_o      (buy_thr),
      .sell_thr_o     (sell_thr),
      .hyst_o         (hyst),
      .aggr_o         (aggr),
      .clip_o         (clip),
      .cooldown_o     (cooldown),
      .arm_o          (arm),
      .armed_buy_i    (armed_buy_q),
      .armed_sell_i   (armed_sell_q),
      .cooldown_left_i(cool_q),
      .fire_i         (fire),
      .obs_i          (obs_valid),
      .suppressed_i   (suppressed_count),
      .arb_lost_i     (lost_count)
  );

  // index resolve, segment sums in d and segment carries in d + 1
  logic [MaxIndices-1:0][NumSegments-1:0][SegmentW-1:0] segment_sum_q;
  logic [MaxIndices-1:0][NumSegments-1:0] segment_carry_q;
  logic [MaxIndices-1:0][NumSegments-1:0] segment_ones_q;
  logic [MaxContracts-1:0][AccW-1:0] index_value_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < MaxIndices; i++) begin
      for (int j = 0; j < NumSegments; j++) begin
        logic [SegmentW-1:0] sum_part;
        logic [SegmentW-1:0] carry_part;
        logic [  SegmentW:0] partial;
        // sliced as a vector, because the formatter reads .sum as the array method
        sum_part = index_i[i][AccW+j*SegmentW+:SegmentW];
        carry_part = index_i[i][j*SegmentW+:SegmentW];
        partial = {1'b0, sum_part} + {1'b0, carry_part};
        if (i >= NumIndices) begin
          partial = '0;
        end
        segment_sum_q[i][j]   <= partial[SegmentW-1:0];
        segment_carry_q[i][j] <= partial[SegmentW];
        segment_ones_q[i][j]  <= &partial[SegmentW-1:0];
      end
    end
  end

  // resolved index, selected per contract with the index select of d
  logic [  MaxIndices-1:0][  AccW-1:0] index_value;
  logic [MaxContracts-1:0][IndexW-1:0] index_sel_q;

  always_comb begin
    for (int i = 0; i < MaxIndices; i++) begin
      logic carry;
      carry = 1'b0;
      for (int j = 0; j < NumSegments; j++) begin
        index_value[i][j*SegmentW+:SegmentW] = segment_sum_q[i][j] + SegmentW'(carry);
        carry = segment_carry_q[i][j] || (segment_ones_q[i][j] && carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    index_sel_q <= index_sel;
    for (int c = 0; c < MaxContracts; c++) begin
      index_value_q[c] <= index_value[index_sel_q[c]];
    end
  end

  // evaluation and blocks in d
  logic any_lane_trig;
  logic fut_record;
  logic [MaxContracts-1:0] eval;
  logic [MaxContracts-1:0] block;
  logic [MaxContracts-1:0] obs_ok;

  assign any_lane_trig = lane_trig_i[0].valid || lane_trig_i[1].valid;
  assign fut_record = fut_trig_i.valid;

  always_comb begin
    eval   = '0;
    block  = '1;
    obs_ok = '0;
    for (int c = 0; c < NumContracts; c++) begin
      logic index_built;
      logic one_sided;
      logic crossed;
      logic index_blocked;
      index_built = 32'(index_sel[c]) < NumIndices;
      one_sided = (book_i[c].bid_sz == '0) || (book_i[c].ask_sz == '0);
      crossed = $signed(book_i[c].bid_px) >= $signed(book_i[c].ask_px);
      index_blocked = index_block_i[index_sel[c]];
      eval[c] = (index_upd_i[index_sel[c]] && any_lane_trig) || (book_upd_i[c] && fut_record);
      block[c] = !enable[c] || !index_built || index_blocked || fut_block_i[c] || halt_i
              || one_sided || crossed;
      obs_ok[c] = book_upd_i[c] && fut_record && !one_sided && !crossed && index_built
               && !index_blocked && !fut_block_i[c];
    end
  end

  // trigger frames of d
  trig_frame_t [Depth:1][NumPorts-1:0] trig_q;
  logic [Depth:1][PortW-1:0] trig_port_q;
  trig_frame_t [NumPorts-1:0] trig_in;
  logic [PortW-1:0] trig_port_in;

  assign trig_in = {fut_trig_i, lane_trig_i[1], lane_trig_i[0]};
  assign trig_port_in = lane_trig_i[0].valid ? PortW'(0) : lane_trig_i[1].valid ? PortW'(1) :
                        PortW'(FutPort);

  always_ff @(posedge clk) begin
    trig_q <= {trig_q[Depth-1:1], trig_in};
    trig_port_q <= {trig_port_q[Depth-1:1], trig_port_in};
  end

  // frames open in d, which the observation waits for
  frame_set_t open_in;
  frame_set_t [Depth-1:1] open_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      open_in[p] = vsb_i[p].pending;
    end
  end

  always_ff @(posedge clk) begin
    open_q <= {open_q[Depth-2:1], open_in};
  end

  // contract lanes
  logic [MaxContracts-1:0] lane_obs_ok;
  logic [MaxContracts-1:0][MidW-1:0] lane_mid;
  logic [MaxContracts-1:0][TermW-1:0] lane_term;
  logic [MaxContracts-1:0] lane_eval;
  logic [MaxContracts-1:0] lane_block;
  logic [MaxContracts-1:0] lane_buy_fire;
  logic [MaxContracts-1:0] lane_buy_rearm;
  logic [MaxContracts-1:0] lane_sell_fire;
  logic [MaxContracts-1:0] lane_sell_rearm;
  logic [MaxContracts-1:0][IndexW-1:0] lane_index;
  book_t [MaxContracts-1:0] lane_book;
  logic [MaxContracts-1:0][FixW-1:0] lane_basis;
  logic [MaxContracts-1:0][IndexTermW-1:0] lane_index_term;
  logic [MaxContracts-1:0][FixW-1:0] lane_fair;
  logic [MaxContracts-1:0][PriceW-1:0] lane_buy_price;
  logic [MaxContracts-1:0][PriceW-1:0] lane_sell_price;
  logic [MaxContracts-1:0][SizeW-1:0] lane_buy_qty;
  logic [MaxContracts-1:0][SizeW-1:0] lane_sell_qty;

  for (genvar c = 0; c < MaxContracts; c++) begin : gen_lane
    if (c < NumContracts) begin : gen_built
      lpt_decision_lane #(
          .Cfg(Cfg)
      ) u_lane (
          .clk          (clk),
          .rst_ni       (rst_ni),
          .eval_i       (eval[c]),
          .block_i      (block[c]),
          .obs_ok_i     (obs_ok[c]),
          .index_sel_i  (index_sel[c]),
          .book_i       (book_i[c]),
          .basis_i      (basis_i[c]),
          .index_value_i(index_value_q[c]),
          .buy_thr_i    (buy_thr[c]),
          .sell_thr_i   (sell_thr[c]),
          .shift_i      (shift[c]),
          .hyst_i       (hyst[c]),
          .ratio_i      (ratio[c]),
          .aggr_i       (aggr[c]),
          .clip_i       (clip[c]),
          .obs_ok_o     (lane_obs_ok[c]),
          .mid_o        (lane_mid[c]),
          .term_o       (lane_term[c]),
          .eval_o       (lane_eval[c]),
          .block_o      (lane_block[c]),
          .buy_fire_o   (lane_buy_fire[c]),
          .buy_rearm_o  (lane_buy_rearm[c]),
          .sell_fire_o  (lane_sell_fire[c]),
          .sell_rearm_o (lane_sell_rearm[c]),
          .index_sel_o  (lane_index[c]),
          .book_o       (lane_book[c]),
          .basis_o      (lane_basis[c]),
          .index_term_o (lane_index_term[c]),
          .fair_o       (lane_fair[c]),
          .buy_price_o  (lane_buy_price[c]),
          .sell_price_o (lane_sell_price[c]),
          .buy_qty_o    (lane_buy_qty[c]),
          .sell_qty_o   (lane_sell_qty[c])
      );
    end else begin : gen_absent
      assign lane_obs_ok[c] = 1'b0;
      assign lane_mid[c] = '0;
      assign lane_term[c] = '0;
      assign lane_eval[c] = 1'b0;
      assign lane_block[c] = 1'b1;
      assign lane_buy_fire[c] = 1'b0;
      assign lane_buy_rearm[c] = 1'b0;
      assign lane_sell_fire[c] = 1'b0;
      assign lane_sell_rearm[c] = 1'b0;
      assign lane_index[c] = '0;
      assign lane_book[c] = '0;
      assign lane_basis[c] = '0;
      assign lane_index_term[c] = '0;
      assign lane_fair[c] = '0;
      assign lane_buy_price[c] = '0;
      assign lane_sell_price[c] = '0;
      assign lane_buy_qty[c] = '0;
      assign lane_sell_qty[c] = '0;
    end
  end

  // observation in d + 5, out in d + 6
  logic signed [MidW-1:0] obs_mid;
  logic signed [TermW-1:0] obs_term;
  logic [ContractW-1:0] obs_contract;
  logic obs_valid_q;
  obs_t obs_q;

  always_comb begin
    obs_mid = '0;
    obs_term = '0;
    obs_contract = '0;
    for (int c = NumContracts - 1; c >= 0; c--) begin
      if (lane_obs_ok[c]) begin
        obs_mid = lane_mid[c];
        obs_term = lane_term[c];
        obs_contract = ContractW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_valid_q <= 1'b0;
    end else begin
      obs_valid_q <= |lane_obs_ok;
    end
  end

  always_ff @(posedge clk) begin
    obs_q.valid <= 1'b0;
    obs_q.contract <= obs_contract;
    obs_q.value <= (FixW'(obs_mid) <<< 15) - FixW'(obs_term);
    obs_q.stamp <= trig_q[Depth-1][FutPort].stamp;
    obs_q.frame_id <= trig_q[Depth-1][FutPort].frame_id;
    obs_q.wait_set <= open_q[Depth-1];
  end

  always_comb begin
    obs_o = obs_q;
    obs_o.valid = obs_valid_q;
  end

  assign obs_valid = obs_valid_q;

  // fire arbitration in d + 6
  logic [MaxContracts-1:0] cool_zero;
  logic [MaxContracts-1:0] qual_buy;
  logic [MaxContracts-1:0] qual_sell;
  logic [MaxContracts-1:0] qual;
  logic [MaxContracts-1:0] suppressed;
  logic [MaxContracts-1:0] win;
  logic [ContractW-1:0] win_contract;
  logic win_sell;

  always_comb begin
    for (int c = 0; c < MaxContracts; c++) begin
      logic ready;
      cool_zero[c] = !cool_busy_q[c];
      ready = lane_eval[c] && !lane_block[c] && cool_zero[c];
      qual_buy[c] = ready && armed_buy_q[c] && lane_buy_fire[c];
      qual_sell[c] = ready && armed_sell_q[c] && lane_sell_fire[c];
      suppressed[c] = lane_eval[c] && (lane_block[c] || !cool_zero[c])
                   && ((armed_buy_q[c] && lane_buy_fire[c])
                   || (armed_sell_q[c] && lane_sell_fire[c]));
    end
  end

  assign qual = qual_buy | qual_sell;
  assign win  = qual & (~qual + 1'b1);
  assign fire = |qual;

  always_comb begin
    win_contract = '0;
    for (int c = 0; c < MaxContracts; c++) begin
      if (win[c]) begin
        win_contract = ContractW'(c);
      end
    end
  end

  assign win_sell = !qual_buy[win_contract];

  always_comb begin
    suppressed_count = '0;
    lost_count = '0;
    for (int c = 0; c < MaxContracts; c++) begin
      suppressed_count += CountW'(suppressed[c]);
      lost_count += CountW'(qual[c] && !win[c]);
    end
  end

  // flags and cooldown
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_buy_q <= '1;
      armed_sell_q <= '1;
      cool_q <= '0;
      cool_busy_q <= '0;
      cool_low_zero_q <= '1;
    end else begin
      for (int c = 0; c < MaxContracts; c++) begin
        if (arm[c]) begin
          armed_buy_q[c] <= 1'b1;
        end else if (win[c] && !win_sell) begin
          armed_buy_q[c] <= 1'b0;
        end else if (lane_eval[c] && lane_buy_rearm[c]) begin
          armed_buy_q[c] <= 1'b1;
        end

        if (arm[c]) begin
          armed_sell_q[c] <= 1'b1;
        end else if (win[c] && win_sell) begin
          armed_sell_q[c] <= 1'b0;
        end else if (lane_eval[c] && lane_sell_rearm[c]) begin
          armed_sell_q[c] <= 1'b1;
        end

        // the counter decrements as two 16-bit halves with a registered borrow,
        // and the reload is selected last because win is late
        if (win[c]) begin
          cool_q[c] <= cooldown[c];
          cool_low_zero_q[c] <= (cooldown[c][15:0] == '0);
          cool_busy_q[c] <= (cooldown[c] != '0);
        end else if (cool_busy_q[c]) begin
          cool_q[c][15:0] <= cool_q[c][15:0] - 1'b1;
          cool_low_zero_q[c] <= (cool_q[c][15:0] == 16'd1);
          if (cool_low_zero_q[c]) begin
            cool_q[c][31:16] <= cool_q[c][31:16] - 1'b1;
          end
          cool_busy_q[c] <= !((cool_q[c][31:16] == '0) && (cool_q[c][15:0] == 16'd1));
        end
      end
    end
  end

  // order request in d + 7
  logic order_valid_q;
  order_req_t order_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= fire;
    end
  end

  always_ff @(posedge clk) begin
    order_q.valid <= 1'b0;
    order_q.contract <= win_contract;
    order_q.side <= win_sell ? SideSell : SideBuy;
    order_q.price <= win_sell ? lane_sell_price[win_contract] : lane_buy_price[win_contract];
    order_q.qty <= win_sell ? lane_sell_qty[win_contract] : lane_buy_qty[win_contract];
    order_q.trig <= trig_q[Depth];
    order_q.trig_port <= trig_port_q[Depth];
    order_q.index <= lane_index[win_contract];
    order_q.index_term <= lane_index_term[win_contract];
    order_q.basis <= lane_basis[win_contract];
    order_q.fair <= lane_fair[win_contract];
    order_q.book <= lane_book[win_contract];
  end

  always_comb begin
    order_req_o = order_q;
    order_req_o.valid = order_valid_q;
  end

  // the bad bits are read by the filter at capture
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bad;
  assign unused_bad = ^vsb_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // assertions
  a_one_book_update :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(book_upd_i))
  else $error("more than one book update in a decision cycle");
  a_book_update_frame :
  assert property (@(posedge clk) disable iff (!rst_ni) (|book_upd_i) |-> fut_trig_i.valid)
  else $error("book update without its trigger frame");
  a_index_update_frame :
  assert property (@(posedge clk) disable iff (!rst_ni) (|index_upd_i) |-> any_lane_trig)
  else $error("index update without a trigger frame");
  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(win))
  else $error("more than one contract fires");
  a_fire_armed :
  assert property (@(posedge clk) disable iff (!rst_ni)
    fire |-> (win_sell ? armed_sell_q[win_contract] : armed_buy_q[win_contract]))
  else $error("fire on a side that is not armed");
  logic [MaxContracts-1:0] cool_nonzero;
  logic [MaxContracts-1:0] cool_low_zero;

  always_comb begin
    for (int c = 0; c < MaxContracts; c++) begin
      cool_nonzero[c]  = (cool_q[c] != '0);
      cool_low_zero[c] = (cool_q[c][15:0] == '0);
    end
  end

  a_cool_flag :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (cool_busy_q == cool_nonzero) && (cool_low_zero_q == cool_low_zero))
  else $error("cooldown flag out of step");
  a_fire_cooled :
  assert property (@(posedge clk) disable iff (!rst_ni) fire |-> cool_q[win_contract] == '0)
  else $error("fire during cooldown");
  a_fire_clears :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (fire && !arm[win_contract] && !win_sell) |=> !armed_buy_q[$past(
      win_contract
  )])
  else $error("buy flag still armed after a fire");
  a_order_has_trigger :
  assert property (@(posedge clk) disable iff (!rst_ni)
    order_req_o.valid |-> order_req_o.trig[order_req_o.trig_port].valid)
  else $error("order request without a trigger frame");

endmodule
