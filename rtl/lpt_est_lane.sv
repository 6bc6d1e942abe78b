module lpt_est_lane
  import lpt_pkg::*;
  import lpt_est_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type slot_t = lpt_pkg::slot_t,
    parameter type op_t = lpt_est_pkg::op_t,
    parameter type prod_t = lpt_est_pkg::lane_prod_t,
    parameter type readback_t = lpt_est_pkg::readback_t
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic      [ClearAddrW-1:0] clear_addr_i,
    // verilator lint_off UNUSEDSIGNAL
    // the lookup's channel is not needed past the lookup
    input  slot_t                      slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  op_t                        op_i,
    output logic                       op_accept_o,
    output logic                       busy_o,
    output prod_t                      prod_o,
    output logic                       readback_valid_o,
    output readback_t                  readback_o,
    output logic      [      TagW-1:0] epoch_o,
    output logic                       skip_o,
    output logic                       weight_miss_o,
    output logic                       fill_applied_o,
    output logic                       fill_refused_o
);

  localparam int unsigned NumIndices = Cfg.NumIndices;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned NumRows = Cfg.NumConstituents;
  localparam int unsigned NumPriceRows = Cfg.NumIndices * Cfg.NumConstituents;
  localparam int unsigned RowAddrW = $clog2(NumRows);
  localparam int unsigned PriceAddrW = $clog2(NumPriceRows);
  localparam int unsigned SlotAddrW = $clog2(NumSlots);
  localparam int unsigned RecordW = $bits(record_t);
  localparam int unsigned PriceWordW = LoadCountW + TagW + PriceW;
  localparam int unsigned WeightWordW = NumBanks * WeightW;

  typedef logic [NumBanks-1:0][WeightW-1:0] weight_word_t;

  typedef struct packed {
    logic [LoadCountW-1:0] load_count;
    logic [SeqW-1:0] seq;
    logic [TagW-1:0] tag;
    logic [PriceW-1:0] price;
  } price_word_t;

  // fields that travel with an operation
  typedef struct packed {
    op_kind_e kind;
    logic [31:0] value;
    logic bank;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
  } carry_t;

  function automatic logic reads_tables(input op_kind_e kind);
    return (kind == OpFeed) || (kind == OpPrice) || (kind == OpReload) || (kind == OpWeight) ||
        (kind == OpRead);
  endfunction

  // stage 0: entry and record access
  logic feed;
  logic weight_blocked;
  logic accept;
  logic s0_valid;
  carry_t s0_carry;

  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s1_host_q;
  logic s2_host_q;
  logic s3_host_q;
  logic s4_host_q;
  logic s5_host_q;
  logic s6_host_q;
  carry_t s1_carry_q;
  carry_t s2_carry_q;
  carry_t s3_carry_q;

  logic wbuf_valid_q;
  logic [IndexW-1:0] wbuf_index_q;
  logic [RowAddrW-1:0] wbuf_row_q;
  weight_word_t wbuf_data_q;

  assign feed = slot_i.valid && slot_i.hit && !clear_i;
  assign weight_blocked = wbuf_valid_q ||
      (s1_valid_q && (s1_carry_q.kind == OpWeight)) ||
      (s2_valid_q && (s2_carry_q.kind == OpWeight)) ||
      (s3_valid_q && (s3_carry_q.kind == OpWeight));
  assign accept = op_i.valid && !feed && !clear_i && !((op_i.kind == OpWeight) && weight_blocked);
  assign s0_valid = feed || accept;
  assign op_accept_o = accept;

  always_comb begin
    s0_carry.kind = feed ? OpFeed : op_i.kind;
    s0_carry.value = feed ? slot_i.price : op_i.value;
    s0_carry.bank = op_i.bank;
    s0_carry.frame_id = slot_i.frame_id;
    s0_carry.stamp = slot_i.stamp;
    s0_carry.fill = feed && slot_i.fill;
    s0_carry.seq = feed ? slot_i.seq : op_i.seq;
    s0_carry.load_count = feed ? slot_i.load_count : op_i.load_count;
  end

  logic record_req;
  logic record_we;
  logic [SlotAddrW-1:0] record_addr;
  logic [RecordW-1:0] record_wdata;
  record_t record_rdata;

  always_comb begin
    record_req = s0_valid;
    record_we = accept && (op_i.kind == OpRecord);
    record_addr = feed ? slot_i.slot[SlotAddrW-1:0] : op_i.slot[SlotAddrW-1:0];
    record_wdata = op_i.record;
    if (clear_i) begin
      record_req = (32'(clear_addr_i) < NumSlots);
      record_we = 1'b1;
      record_addr = clear_addr_i[SlotAddrW-1:0];
      record_wdata = '0;
    end
  end

  lpt_ram_1rw #(
      .Depth(NumSlots),
      .Width(RecordW)
  ) u_record (
      .clk    (clk),
      .req_i  (record_req),
      .we_i   (record_we),
      .addr_i (record_addr),
      .wdata_i(record_wdata),
      .rdata_o(record_rdata)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_host_q  <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s1_host_q  <= accept;
    end
  end

  logic [IndexW-1:0] s1_index_q;

  always_ff @(posedge clk) begin
    s1_carry_q <= s0_carry;
    s1_index_q <= op_i.index;
  end

  // stage 1: decode memberships
  logic s1_reads;
  logic [MaxMemberships-1:0] s1_member_valid;
  logic [MaxMemberships-1:0] s1_target;
  logic [MaxIndices-1:0] s1_read_enable;
  logic [MaxIndices-1:0][RowAddrW-1:0] s1_read_row;

  assign s1_reads = s1_valid_q && reads_tables(s1_carry_q.kind);

  always_comb begin
    s1_read_enable = '0;
    s1_read_row = '0;
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      s1_member_valid[member] = s1_reads && record_rdata.member[member].valid;
      s1_target[member] = s1_member_valid[member] &&
          (record_rdata.member[member].index == s1_index_q);
      for (int unsigned index = 0; index < MaxIndices; index++) begin
        if (s1_member_valid[member] && (record_rdata.member[member].index == IndexW'(index))) begin
          s1_read_enable[index] = 1'b1;
          s1_read_row[index] |= record_rdata.member[member].row[RowAddrW-1:0];
        end
      end
    end
  end

  logic s2_reads_q;
  record_t s2_record_q;
  logic [MaxMemberships-1:0] s2_target_q;
  // verilator lint_off UNUSEDSIGNAL
  // entries above NumIndices have no table
  logic [MaxIndices-1:0] s2_read_enable_q;
  logic [MaxIndices-1:0][RowAddrW-1:0] s2_read_row_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_host_q <= 1'b0;
      s2_reads_q <= 1'b0;
      s2_read_enable_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_host_q <= s1_host_q;
      s2_reads_q <= s1_reads;
      s2_read_enable_q <= s1_read_enable;
    end
  end

  always_ff @(posedge clk) begin
    s2_carry_q <= s1_carry_q;
    s2_record_q <= record_rdata;
    s2_target_q <= s1_target;
    s2_read_row_q <= s1_read_row;
  end

  // stage 2: price and weight reads, write buffer drain
  logic price_we;
  logic [PriceAddrW-1:0] price_waddr;
  price_word_t price_wdata;
  price_word_t price_rdata;
  logic [PriceAddrW-1:0] s2_price_row;

  assign s2_price_row = s2_record_q.price_row[PriceAddrW-1:0];

  logic price_ram_we;
  logic [PriceAddrW-1:0] price_ram_waddr;
  price_word_t price_ram_wdata;

  always_comb begin
    price_ram_we = price_we;
    price_ram_waddr = price_waddr;
    price_ram_wdata = price_wdata;
    if (clear_i) begin
      price_ram_we = (32'(clear_addr_i) < NumPriceRows);
      price_ram_waddr = clear_addr_i[PriceAddrW-1:0];
      price_ram_wdata = '{load_count: '0, seq: '0, tag: '1, price: '0};
    end
  end

  // the number is kept in an array of its own, so that the reduced build
  // keeps both arrays of a lane in flip-flops
  lpt_ram_1r1w #(
      .Depth(NumPriceRows),
      .Width(PriceWordW)
  ) u_price (
      .clk    (clk),
      .re_i   (s2_reads_q),
      .raddr_i(s2_price_row),
      .rdata_o({price_rdata.load_count, price_rdata.tag, price_rdata.price}),
      .we_i   (price_ram_we),
      .waddr_i(price_ram_waddr),
      .wdata_i({price_ram_wdata.load_count, price_ram_wdata.tag, price_ram_wdata.price})
  );

  lpt_ram_1r1w #(
      .Depth(NumPriceRows),
      .Width(SeqW)
  ) u_seq (
      .clk    (clk),
      .re_i   (s2_reads_q),
      .raddr_i(s2_price_row),
      .rdata_o(price_rdata.seq),
      .we_i   (price_ram_we),
      .waddr_i(price_ram_waddr),
      .wdata_i(price_ram_wdata.seq)
  );

  logic [MaxIndices-1:0] drain;
  weight_word_t [MaxIndices-1:0] weight_rdata;

  for (genvar index = 0; index < MaxIndices; index++) begin : gen_weight
    if (index < NumIndices) begin : gen_table
      logic ram_req;
      logic ram_we;
      logic [RowAddrW-1:0] ram_addr;
      logic [WeightWordW-1:0] ram_wdata;
      logic [WeightWordW-1:0] ram_rdata;

      assign drain[index] = wbuf_valid_q && (wbuf_index_q == IndexW'(index)) &&
          !s2_read_enable_q[index] && !clear_i;

      always_comb begin
        ram_req = s2_read_enable_q[index] || drain[index];
        ram_we = drain[index];
        ram_addr = drain[index] ? wbuf_row_q : s2_read_row_q[index];
        ram_wdata = wbuf_data_q;
        if (clear_i) begin
          ram_req = (32'(clear_addr_i) < NumRows);
          ram_we = 1'b1;
          ram_addr = clear_addr_i[RowAddrW-1:0];
          ram_wdata = '0;
        end
      end

      lpt_ram_1rw #(
          .Depth(NumRows),
          .Width(WeightWordW)
      ) u_weight (
          .clk    (clk),
          .req_i  (ram_req),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(ram_rdata)
      );

      assign weight_rdata[index] = ram_rdata;
    end else begin : gen_none
      assign drain[index] = 1'b0;
      assign weight_rdata[index] = '0;
    end
  end

  // stage 2: newer check against the word that stage 3 may forward
  logic s3_forward_newer_q;

  always_ff @(posedge clk) begin
    s3_forward_newer_q <= (s2_carry_q.load_count != s3_carry_q.load_count) ||
        seq_after(s2_carry_q.seq, s3_carry_q.seq);
  end

  logic s3_reads_q;
  record_t s3_record_q;
  logic [MaxMemberships-1:0] s3_target_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_host_q  <= 1'b0;
      s3_reads_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_host_q  <= s2_host_q;
      s3_reads_q <= s2_reads_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_carry_q  <= s2_carry_q;
    s3_record_q <= s2_record_q;
    s3_target_q <= s2_target_q;
  end

  // stage 3: newest price and weights
  logic s4_price_we_q;
  logic [PriceAddrW-1:0] s4_price_row_q;
  price_word_t s4_price_word_q;
  logic [PriceAddrW-1:0] s3_price_row;
  logic forward;
  price_word_t old_word;
  weight_word_t [MaxMemberships-1:0] member_weight;

  assign s3_price_row = s3_record_q.price_row[PriceAddrW-1:0];
  assign forward = s4_price_we_q && (s4_price_row_q == s3_price_row);
  assign old_word = forward ? s4_price_word_q : price_rdata;

  always_comb begin
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      member_weight[member] = weight_rdata[s3_record_q.member[member].index];
      if (wbuf_valid_q && (wbuf_index_q == s3_record_q.member[member].index) &&
          (wbuf_row_q == s3_record_q.member[member].row[RowAddrW-1:0])) begin
        member_weight[member] = wbuf_data_q;
      end
      if (!s3_record_q.member[member].valid) begin
        member_weight[member] = '0;
      end
    end
  end

  // stage 3: price update
  logic [TagW-1:0] epoch_q;
  logic price_kind;
  logic constituent;
  logic reload_skip;
  logic stored_newer;
  logic newer;
  logic fill_refused;
  logic price_apply;
  logic [TagW-1:0] new_tag;
  logic fresh;
  logic fresh_write;
  logic epoch_step;

  // the reload decision takes the row's fresh flag, and the tag only reads
  // back, so a wrapped epoch never skips a reload
  lpt_est_fresh #(
      .NumRows(NumPriceRows)
  ) u_fresh (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .read_row_i   (s2_price_row),
      .fresh_o      (fresh),
      .write_i      (fresh_write),
      .write_row_i  (s3_price_row),
      .write_value_i(s3_carry_q.kind == OpFeed),
      .clear_i      (epoch_step)
  );

  assign fresh_write = price_we && ((s3_carry_q.kind == OpFeed) || (s3_carry_q.kind == OpPrice));
  assign epoch_step = s3_valid_q && (s3_carry_q.kind == OpEpoch);

  assign price_kind = s3_reads_q && ((s3_carry_q.kind == OpFeed) ||
      (s3_carry_q.kind == OpPrice) || (s3_carry_q.kind == OpReload));
  assign constituent = s3_record_q.constituent;
  assign reload_skip = (s3_carry_q.kind == OpReload) && fresh;

  // the read word is compared without the forward mux in front, because the
  // compare sits on the path from the price RAM to its write enable
  assign stored_newer = (s3_carry_q.load_count != price_rdata.load_count) ||
      seq_after(s3_carry_q.seq, price_rdata.seq);
  assign newer = forward ? s3_forward_newer_q : stored_newer;
  assign fill_refused = s3_carry_q.fill && !newer;
  assign price_apply = price_kind && constituent && !reload_skip && !fill_refused;

  always_comb begin
    case (s3_carry_q.kind)
      OpFeed:  new_tag = epoch_q;
      OpPrice: new_tag = epoch_q - 1'b1;
      default: new_tag = old_word.tag;
    endcase
  end

  assign price_we = price_apply && !clear_i;
  assign price_waddr = s3_price_row;
  assign price_wdata = '{
          load_count: s3_carry_q.load_count,
          seq: s3_carry_q.seq,
          tag: new_tag,
          price: s3_carry_q.value
      };

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_price_we_q <= 1'b0;
    end else begin
      s4_price_we_q <= price_we;
    end
  end

  always_ff @(posedge clk) begin
    s4_price_row_q  <= price_waddr;
    s4_price_word_q <= price_wdata;
  end

  // stage 3: weight update
  logic weight_kind;
  logic weight_apply;
  weight_word_t target_weight;
  member_t target_member;
  logic [WeightW-1:0] target_old;
  weight_word_t merged_weight;

  assign weight_kind  = s3_reads_q && (s3_carry_q.kind == OpWeight);
  assign weight_apply = weight_kind && constituent && (s3_target_q != '0);

  always_comb begin
    target_weight = '0;
    target_member = '0;
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      if (s3_target_q[member]) begin
        target_weight |= member_weight[member];
        target_member |= s3_record_q.member[member];
      end
    end
    target_old = target_weight[s3_carry_q.bank];
    merged_weight = target_weight;
    merged_weight[s3_carry_q.bank] = s3_carry_q.value;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_valid_q <= 1'b0;
    end else if (weight_apply) begin
      wbuf_valid_q <= 1'b1;
    end else if (drain != '0) begin
      wbuf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (weight_apply) begin
      wbuf_index_q <= target_member.index;
      wbuf_row_q   <= target_member.row[RowAddrW-1:0];
      wbuf_data_q  <= merged_weight;
    end
  end

  // stage 3: epoch
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (epoch_step) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  assign epoch_o = epoch_q;
  assign skip_o = price_kind && constituent && reload_skip;
  assign weight_miss_o = weight_kind && !weight_apply;
  assign fill_applied_o = price_kind && s3_carry_q.fill && constituent && !fill_refused;
  assign fill_refused_o = price_kind && constituent && fill_refused;

  // stage 3: multiplier operands
  logic signed [DeltaW-1:0] delta;
  logic [MaxMemberships-1:0][NumBanks-1:0] enable;
  logic [MaxMemberships-1:0][NumBanks-1:0][WeightW-1:0] factor;
  logic [MaxIndices-1:0] touched;
  logic fill_update;

  always_comb begin
    if (weight_kind) begin
      delta = DeltaW'($signed(s3_carry_q.value)) - DeltaW'($signed(target_old));
    end else begin
      delta = DeltaW'($signed(s3_carry_q.value)) - DeltaW'($signed(old_word.price));
    end
    touched = '0;
    fill_update = 1'b0;
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        enable[member][bank] = price_apply && s3_record_q.member[member].valid;
        if (weight_kind) begin
          enable[member][bank] = weight_apply && s3_target_q[member] &&
              (s3_carry_q.bank == 1'(bank));
        end
        factor[member][bank] = weight_kind ? old_word.price : member_weight[member][bank];
      end
      if ((s3_carry_q.kind == OpFeed) && price_apply && s3_record_q.member[member].valid) begin
        if (s3_carry_q.fill) begin
          fill_update = 1'b1;
        end else begin
          touched[s3_record_q.member[member].index] = 1'b1;
        end
      end
    end
  end

  logic [MaxMemberships-1:0][NumBanks-1:0] s4_enable_q;
  logic [MaxMemberships-1:0][IndexW-1:0] s4_index_q;
  logic [MaxIndices-1:0] s4_touched_q;
  logic s4_fill_update_q;
  logic signed [DeltaW-1:0] s4_delta_q;
  logic [MaxMemberships-1:0][NumBanks-1:0][WeightW-1:0] s4_factor_q;
  logic [FrameIdW-1:0] s4_frame_id_q;
  tod_t s4_stamp_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_host_q <= 1'b0;
      s4_enable_q <= '0;
      s4_touched_q <= '0;
      s4_fill_update_q <= 1'b0;
    end else begin
      s4_host_q <= s3_host_q;
      s4_enable_q <= enable;
      s4_touched_q <= touched;
      s4_fill_update_q <= fill_update;
    end
  end

  always_ff @(posedge clk) begin
    s4_delta_q  <= delta;
    s4_factor_q <= factor;
    for (int unsigned member = 0; member < MaxMemberships; member++) begin
      s4_index_q[member] <= s3_record_q.member[member].index;
    end
    s4_frame_id_q <= s3_carry_q.frame_id;
    s4_stamp_q <= s3_carry_q.stamp;
  end

  // stage 3: slot read result
  logic readback_valid_q;
  readback_t readback_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_valid_q <= 1'b0;
    end else begin
      readback_valid_q <= s3_valid_q && (s3_carry_q.kind == OpRead);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && (s3_carry_q.kind == OpRead)) begin
      readback_q.record <= s3_record_q;
      readback_q.price <= old_word.price;
      readback_q.tag <= old_word.tag;
      readback_q.seq <= old_word.seq;
      readback_q.load_count <= old_word.load_count;
      readback_q.weight <= member_weight;
    end
  end

  assign readback_valid_o = readback_valid_q;
  assign readback_o = readback_q;

  // stages 4 and 5: products
  logic [MaxMemberships-1:0][NumBanks-1:0][ProdW-1:0] product;

  for (genvar member = 0; member < MaxMemberships; member++) begin : gen_member
    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      lpt_est_mul u_mul (
          .clk      (clk),
          .rst_ni   (rst_ni),
          .a_i      (s4_delta_q),
          .b_i      (s4_factor_q[member][bank]),
          .product_o(product[member][bank])
      );
    end
  end

  logic [MaxMemberships-1:0][NumBanks-1:0] s5_enable_q;
  logic [MaxMemberships-1:0][NumBanks-1:0] s6_enable_q;
  logic [MaxMemberships-1:0][IndexW-1:0] s5_index_q;
  logic [MaxMemberships-1:0][IndexW-1:0] s6_index_q;
  logic [MaxIndices-1:0] s5_touched_q;
  logic [MaxIndices-1:0] s6_touched_q;
  logic s5_fill_update_q;
  logic s6_fill_update_q;
  logic [FrameIdW-1:0] s5_frame_id_q;
  logic [FrameIdW-1:0] s6_frame_id_q;
  tod_t s5_stamp_q;
  tod_t s6_stamp_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_host_q <= 1'b0;
      s6_host_q <= 1'b0;
      s5_enable_q <= '0;
      s6_enable_q <= '0;
      s5_touched_q <= '0;
      s6_touched_q <= '0;
      s5_fill_update_q <= 1'b0;
      s6_fill_update_q <= 1'b0;
    end else begin
      s5_host_q <= s4_host_q;
      s6_host_q <= s5_host_q;
      s5_enable_q <= s4_enable_q;
      s6_enable_q <= s5_enable_q;
      s5_touched_q <= s4_touched_q;
      s6_touched_q <= s5_touched_q;
      s5_fill_update_q <= s4_fill_update_q;
      s6_fill_update_q <= s5_fill_update_q;
    end
  end

  always_ff @(posedge clk) begin
    s5_index_q <= s4_index_q;
    s6_index_q <= s5_index_q;
    s5_frame_id_q <= s4_frame_id_q;
    s6_frame_id_q <= s5_frame_id_q;
    s5_stamp_q <= s4_stamp_q;
    s6_stamp_q <= s5_stamp_q;
  end

  // stage 6: products to the accumulators
  always_comb begin
    prod_o.enable = s6_enable_q;
    prod_o.index = s6_index_q;
    prod_o.value = product;
    prod_o.touched = s6_touched_q;
    prod_o.trig.valid = s6_touched_q != '0;
    prod_o.trig.frame_id = s6_frame_id_q;
    prod_o.trig.stamp = s6_stamp_q;
    prod_o.fill_update = s6_fill_update_q;
    prod_o.host = s6_host_q;
  end

  assign busy_o = s1_host_q || s2_host_q || s3_host_q || s4_host_q || s5_host_q || s6_host_q;

  // assertions
  initial begin
    assert (NumPriceRows <= (1 << PriceRowW))
    else $fatal(1, "price row field too narrow");
    assert (NumRows <= (1 << MemberW))
    else $fatal(1, "member row field too narrow");
    assert (NumIndices <= MaxIndices)
    else $fatal(1, "too many indices");
  end

  a_feed_never_waits :
  assert property (@(posedge clk) disable iff (!rst_ni) feed |-> !accept)
  else $error("host operation entered beside a feed update");
  a_one_weight_write :
  assert property (@(posedge clk) disable iff (!rst_ni) weight_apply |-> !wbuf_valid_q)
  else $error("write buffer overwritten before it drained");
  a_drain_one_table :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(drain))
  else $error("write buffer drained into two tables");
  a_no_ops_in_clear :
  assert property (@(posedge clk) disable iff (!rst_ni)
    clear_i |-> !s0_valid && !s1_valid_q && !s2_valid_q && !s3_valid_q)
  else $error("operation during table clearing");
  a_distinct_indices :
  assert property (@(posedge clk) disable iff (!rst_ni) s3_reads_q |-> $onehot0(s3_target_q))
  else $error("record with two memberships in one index");
  a_touched_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) (touched >> NumIndices) == '0)
  else $error("update touched an index above NumIndices");
  a_refused_fill_keeps_row :
  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_refused && price_kind |-> !price_we && !fresh_write && (enable == '0))
  else $error("refused fill wrote its price row or an accumulator");
  a_refused_fill_no_product :
  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_refused && price_kind |=> (s4_enable_q == '0) && (s4_touched_q == '0) && !s4_fill_update_q)
  else $error("refused fill reached the multipliers");
  a_fill_never_triggers :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s3_valid_q && s3_carry_q.fill |-> (touched == '0))
  else $error("fill record raised an index update");
  a_fill_only_feed :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s3_valid_q && s3_carry_q.fill |-> s3_carry_q.kind == OpFeed)
  else $error("fill flag on a host operation");
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
    op_i.valid && !accept |=> op_i.valid && $stable(
      op_i
  ))
  else $error("host operation withdrawn before it entered");

endmodule
