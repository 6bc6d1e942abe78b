module lpt_index_est
  import lpt_pkg::*;
  import lpt_est_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type slot_t = lpt_pkg::slot_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  slot_t       [NumCashPorts-1:0] slot_i,
    output acc_cs_t     [  MaxIndices-1:0] index_o,
    output logic        [  MaxIndices-1:0] index_upd_o,
    output trig_frame_t [NumCashPorts-1:0] lane_trig_o,
    output logic                           init_done_o,
    input  req_t                           reg_req_i,
    output rsp_t                           reg_rsp_o
);

  localparam int unsigned NumPriceRows = Cfg.NumIndices * Cfg.NumConstituents;
  localparam int unsigned NumClearRows = (NumPriceRows > Cfg.NumSlots) ? NumPriceRows
                                                                       : Cfg.NumSlots;

  // table clearing after reset
  logic init_done_q;
  logic [ClearAddrW-1:0] clear_addr_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      clear_addr_q <= '0;
    end else if (!init_done_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (32'(clear_addr_q) == NumClearRows - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // lanes
  op_t [NumCashPorts-1:0] op;
  logic [NumCashPorts-1:0] op_accept;
  logic [NumCashPorts-1:0] busy;
  lane_prod_t [NumCashPorts-1:0] prod;
  logic [NumCashPorts-1:0] readback_valid;
  readback_t [NumCashPorts-1:0] readback;
  logic [NumCashPorts-1:0][TagW-1:0] epoch;
  logic [NumCashPorts-1:0] skip;
  logic [NumCashPorts-1:0] weight_miss;
  logic [NumCashPorts-1:0] fill_applied;
  logic [NumCashPorts-1:0] fill_refused;
  logic [NumCashPorts-1:0] update;
  logic [NumCashPorts-1:0] fill_update_q;
  logic [NumCashPorts-1:0] fill_update_late_q;

  for (genvar lane = 0; lane < NumCashPorts; lane++) begin : gen_lane
    lpt_est_lane #(
        .Cfg       (Cfg),
        .slot_t    (slot_t),
        .op_t      (op_t),
        .prod_t    (lane_prod_t),
        .readback_t(readback_t)
    ) u_lane (
        .clk             (clk),
        .rst_ni          (rst_ni),
        .clear_i         (!init_done_q),
        .clear_addr_i    (clear_addr_q),
        .slot_i          (slot_i[lane]),
        .op_i            (op[lane]),
        .op_accept_o     (op_accept[lane]),
        .busy_o          (busy[lane]),
        .prod_o          (prod[lane]),
        .readback_valid_o(readback_valid[lane]),
        .readback_o      (readback[lane]),
        .epoch_o         (epoch[lane]),
        .skip_o          (skip[lane]),
        .weight_miss_o   (weight_miss[lane]),
        .fill_applied_o  (fill_applied[lane]),
        .fill_refused_o  (fill_refused[lane])
    );

    // applied fills are counted in the cycle a live update would show
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_update_q[lane] <= 1'b0;
        fill_update_late_q[lane] <= 1'b0;
      end else begin
        fill_update_q[lane] <= prod[lane].fill_update;
        fill_update_late_q[lane] <= fill_update_q[lane];
      end
    end

    assign update[lane] = lane_trig_o[lane].valid || fill_update_late_q[lane];
  end

  // accumulators
  logic swap;
  logic [MaxIndices-1:0] swap_mask;
  logic snap;
  logic [IndexW-1:0] snap_index;
  logic [MaxIndices-1:0] active;
  logic result_valid;
  logic [NumBanks-1:0][AccW-1:0] result;

  lpt_est_acc #(
      .Cfg   (Cfg),
      .prod_t(lane_prod_t)
  ) u_acc (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .prod_i        (prod),
      .swap_i        (swap),
      .swap_mask_i   (swap_mask),
      .snap_i        (snap),
      .snap_index_i  (snap_index),
      .index_o       (index_o),
      .index_upd_o   (index_upd_o),
      .lane_trig_o   (lane_trig_o),
      .active_o      (active),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // host operations and registers
  lpt_est_host #(
      .Cfg       (Cfg),
      .op_t      (op_t),
      .readback_t(readback_t),
      .req_t     (req_t),
      .rsp_t     (rsp_t)
  ) u_host (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .op_o            (op),
      .op_accept_i     (op_accept),
      .busy_i          (busy),
      .readback_valid_i(readback_valid),
      .readback_i      (readback),
      .epoch_i         (epoch),
      .skip_i          (skip),
      .weight_miss_i   (weight_miss),
      .fill_applied_i  (fill_applied),
      .fill_refused_i  (fill_refused),
      .update_i        (update),
      .active_i        (active),
      .swap_o          (swap),
      .swap_mask_o     (swap_mask),
      .snap_o          (snap),
      .snap_index_o    (snap_index),
      .result_valid_i  (result_valid),
      .result_i        (result)
  );

  // assertions
  initial begin
    assert (NumClearRows <= (1 << ClearAddrW))
    else $fatal(1, "clear counter too narrow");
  end

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("init done fell");
  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (index_upd_o != '0) |-> lane_trig_o[0].valid || lane_trig_o[1].valid)
  else $error("index update without a lane trigger");
  a_no_feed_in_clear :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !init_done_q |-> !(slot_i[0].valid && slot_i[0].hit) && !(slot_i[1].valid && slot_i[1].hit))
  else $error("feed update before the tables were cleared");

endmodule
