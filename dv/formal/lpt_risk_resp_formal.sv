module lpt_risk_resp_formal
  import lpt_pkg::*;
#(
    localparam int unsigned NumEntries = DefaultCfg.NumOrderEntries,
    localparam int unsigned TableIndexW = $clog2(NumEntries)
) (
    input logic                                           clk,
    input logic                                           rst_ni,
    input resp_t                                          resp_i,
    input logic                                           tag_i,
    input logic                                           fail_i,
    input vbus_t                                          vbus_i,
    input vsb_t                                           vsb_i,
    input logic                                           host_valid_i,
    input logic                                           host_close_i,
    input logic  [      OrderIdW-1:0]                     host_id_i,
    input logic  [         SizeW-1:0]                     host_qty_i,
    input logic  [        PriceW-1:0]                     host_price_i,
    input logic  [    NumEntries-1:0]                     open_i,
    input logic  [    NumEntries-1:0]                     orphan_i,
    input logic  [    NumEntries-1:0]                     orphan_early_i,
    input logic  [    NumEntries-1:0]                     entry_session_i,
    input logic  [    NumEntries-1:0][     ContractW-1:0] entry_contract_i,
    input logic  [    NumEntries-1:0]                     entry_sell_i,
    input logic  [    NumEntries-1:0][         SizeW-1:0] entry_qty_i,
    input logic  [    NumEntries-1:0][OrderIdW-EntryW-1:0] entry_counter_i
);

  resp_rec_t resp_rec_o;
  logic [EntryW-1:0] entry_o;
  logic [SizeW-1:0] remaining_o;
  logic fill_o;
  logic close_o;
  logic applied_o;
  logic dropped_o;
  logic ignored_o;
  logic not_applied_o;
  logic host_resolved_o;
  logic host_unknown_o;
  logic total_valid_o;
  logic total_fill_o;
  logic total_overfill_o;
  logic [ContractW-1:0] total_contract_o;
  logic total_sell_o;
  logic [SizeW-1:0] total_open_o;
  logic [SizeW-1:0] total_size_o;
  logic lost_o;
  logic [8:0] level_o;

  lpt_risk_resp u_dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .resp_i          (resp_i),
      .tag_i           (tag_i),
      .fail_i          (fail_i),
      .vbus_i          (vbus_i),
      .vsb_i           (vsb_i),
      .host_valid_i    (host_valid_i),
      .host_close_i    (host_close_i),
      .host_id_i       (host_id_i),
      .host_qty_i      (host_qty_i),
      .host_price_i    (host_price_i),
      .open_i          (open_i),
      .orphan_i        (orphan_i),
      .orphan_early_i  (orphan_early_i),
      .entry_session_i (entry_session_i),
      .entry_contract_i(entry_contract_i),
      .entry_sell_i    (entry_sell_i),
      .entry_qty_i     (entry_qty_i),
      .entry_counter_i (entry_counter_i),
      .resp_rec_o      (resp_rec_o),
      .entry_o         (entry_o),
      .remaining_o     (remaining_o),
      .fill_o          (fill_o),
      .close_o         (close_o),
      .applied_o       (applied_o),
      .dropped_o       (dropped_o),
      .ignored_o       (ignored_o),
      .not_applied_o   (not_applied_o),
      .host_resolved_o (host_resolved_o),
      .host_unknown_o  (host_unknown_o),
      .total_valid_o   (total_valid_o),
      .total_fill_o    (total_fill_o),
      .total_overfill_o(total_overfill_o),
      .total_contract_o(total_contract_o),
      .total_sell_o    (total_sell_o),
      .total_open_o    (total_open_o),
      .total_size_o    (total_size_o),
      .lost_o          (lost_o),
      .level_o         (level_o)
  );

  // the queue's head, the host slot and the early count drive the checker's
  // open ports, connected by the proof script after the queue is cut out
  logic applied_good;
  logic record_good;
  logic tagged_kept;
  logic orphan_kept;
  logic [TableIndexW-1:0] head_index;

  assign head_index = entry_o[TableIndexW-1:0];

  lpt_risk_resp_props u_props (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .resp_head     (),
      .resp_head_bad (),
      .resp_head_tag (),
      .head_host     (),
      .head_orphan   (orphan_i[head_index]),
      .head_early    (),
      .head_early_mark(orphan_early_i[head_index]),
      .head_own      (!entry_session_i[head_index]),
      .applied_o     (applied_o),
      .fill_o        (fill_o),
      .close_o       (close_o),
      .resp_rec_o    (resp_rec_o),
      .applied_good_o(applied_good),
      .record_good_o (record_good),
      .tagged_kept_o (tagged_kept),
      .orphan_kept_o (orphan_kept)
  );

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // host writes are acknowledged two cycles apart at the least
  logic host_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      host_valid_q <= 1'b0;
    end else begin
      host_valid_q <= host_valid_i;
    end
  end

  always_comb begin
    assume (!(host_valid_i && host_valid_q));
  end

  always_comb begin
    if (rst_ni) begin
      a_applied_good : assert (applied_good);
      a_record_good : assert (record_good);
      a_tagged_kept : assert (tagged_kept);
      a_orphan_kept : assert (orphan_kept);
    end
  end

endmodule
