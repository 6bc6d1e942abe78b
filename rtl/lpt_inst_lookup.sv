module lpt_inst_lookup
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned Lane = 0,
    parameter type trig_t = lpt_pkg::trig_t,
    parameter type slot_t = lpt_pkg::slot_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic   clk,
    input  logic   rst_ni,
    // the record's port, size and side play no part in a lookup
    // verilator lint_off UNUSEDSIGNAL
    input  trig_t  trig_i,
    // verilator lint_on UNUSEDSIGNAL
    output slot_t  slot_o,
    output logic   init_done_o,
    output event_t event_o,
    input  req_t   reg_req_i,
    output rsp_t   reg_rsp_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumWays = 4;
  localparam int unsigned NumBuckets = 1024;
  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned NumCandidates = NumBanks * NumWays;
  localparam int unsigned CandidateW = $clog2(NumCandidates);
  localparam int unsigned CountW = 32;

  // hash constants of each bank
  localparam int unsigned RotBank0 = 11;
  localparam int unsigned ShiftBank0 = 16;
  localparam int unsigned RotBank1 = 19;
  localparam int unsigned ShiftBank1 = 13;

  // register offsets
  localparam logic [13:0] OffStatus = 14'h000;
  localparam logic [13:0] OffSeed0 = 14'h004;
  localparam logic [13:0] OffSeed1 = 14'h008;
  localparam logic [13:0] OffLookups = 14'h010;
  localparam logic [13:0] OffMisses = 14'h014;
  localparam logic [13:0] OffTableErrors = 14'h018;
  localparam logic [13:0] OffBucketWrite = 14'h020;
  localparam logic [13:0] OffBucketRead = 14'h024;
  localparam logic [13:0] OffWayBase = 14'h040;
  localparam logic [13:0] OffWayLast = 14'h05C;

  typedef struct packed {
    logic valid;
    logic [InstIdW-1:0] id;
    logic [SlotW-1:0] slot;
  } entry_t;

  typedef entry_t [NumWays-1:0] bucket_t;

  localparam int unsigned BucketBits = $bits(bucket_t);

  typedef struct packed {
    logic [InstIdW-1:0] id;
    logic signed [PriceW-1:0] price;
    logic [FrameIdW-1:0] frame_id;
    logic [ChanW-1:0] channel;
    tod_t stamp;
    logic fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
  } rec_data_t;

  function automatic logic [BucketW-1:0] bucket_hash(input logic [31:0] id, input logic [31:0] seed,
                                                     input int unsigned rot,
                                                     input int unsigned shift);
    logic [31:0] keyed;
    logic [31:0] mixed;
    logic [31:0] spread;
    keyed  = id ^ seed;
    mixed  = keyed + ((keyed << rot) | (keyed >> (32 - rot)));
    spread = mixed ^ (mixed >> shift);
    return spread[9:0] ^ spread[19:10] ^ spread[29:20] ^ {8'b0, spread[31:30]};
  endfunction

  function automatic logic [31:0] apply_strobe(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      result[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                   : old_value[8*byte_index+:8];
    end
    return result;
  endfunction

  // initialization
  logic init_done_q;
  logic [BucketW-1:0] clear_addr_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      clear_addr_q <= '0;
    end else if (!init_done_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == BucketW'(NumBuckets - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // stage 0: hash
  logic look;
  logic [31:0] seed_q[NumBanks];
  logic [NumBanks-1:0][BucketW-1:0] bucket_index;

  assign look = trig_i.valid && (trig_i.kind == KindCash) && init_done_q;
  assign bucket_index[0] = bucket_hash(trig_i.inst_id, seed_q[0], RotBank0, ShiftBank0);
  assign bucket_index[1] = bucket_hash(trig_i.inst_id, seed_q[1], RotBank1, ShiftBank1);

  logic s1_valid_q;
  logic [NumBanks-1:0][BucketW-1:0] s1_bucket_q;
  rec_data_t s1_rec_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= look;
    end
  end

  always_ff @(posedge clk) begin
    s1_bucket_q <= bucket_index;
    s1_rec_q.id <= trig_i.inst_id;
    s1_rec_q.price <= trig_i.price;
    s1_rec_q.frame_id <= trig_i.frame_id;
    s1_rec_q.channel <= trig_i.channel;
    s1_rec_q.stamp <= trig_i.stamp;
    s1_rec_q.fill <= trig_i.fill;
    s1_rec_q.seq <= trig_i.seq;
    s1_rec_q.load_count <= trig_i.load_count;
  end

  // stage 1: bank read, host access and clearing
  logic host_go_q;
  logic host_write_q;
  logic host_read_done_q;
  logic host_bank;
  logic host_bank_q;
  logic [BucketW-1:0] host_bucket;
  bucket_t staging;
  bucket_t [NumBanks-1:0] bank_rdata;

  assign host_bank   = reg_req_i.wdata[16];
  assign host_bucket = reg_req_i.wdata[BucketW-1:0];

  always_ff @(posedge clk) begin
    if (host_go_q) begin
      host_bank_q <= host_bank;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic ram_req;
    logic ram_we;
    logic [BucketW-1:0] ram_addr;
    logic [BucketBits-1:0] ram_wdata;
    logic [BucketBits-1:0] ram_rdata;
    logic host_hit;

    assign host_hit = host_go_q && (host_bank == 1'(bank));

    always_comb begin
      ram_req = 1'b0;
      ram_we = 1'b0;
      ram_addr = s1_bucket_q[bank];
      ram_wdata = '0;
      if (!init_done_q) begin
        ram_req  = 1'b1;
        ram_we   = 1'b1;
        ram_addr = clear_addr_q;
      end else if (host_hit) begin
        ram_req = 1'b1;
        ram_we = host_write_q;
        ram_addr = host_bucket;
        ram_wdata = staging;
      end else if (s1_valid_q) begin
        ram_req = 1'b1;
      end
    end

    lpt_ram_1rw #(
        .Depth(NumBuckets),
        .Width(BucketBits)
    ) u_bank (
        .clk    (clk),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    assign bank_rdata[bank] = ram_rdata;
  end

  logic s2_valid_q;
  rec_data_t s2_rec_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_rec_q <= s1_rec_q;
  end

  // stage 2: compare all eight ways
  logic [NumCandidates-1:0] match;
  logic [NumCandidates-1:0][SlotW-1:0] candidate_slot;
  logic [CandidateW-1:0] match_way;
  logic any_match;
  logic multi_match;
  logic [SlotW-1:0] match_slot;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        match[bank*NumWays+way] = bank_rdata[bank][way].valid &&
            (bank_rdata[bank][way].id == s2_rec_q.id);
        candidate_slot[bank*NumWays+way] = bank_rdata[bank][way].slot;
      end
    end
  end

  always_comb begin
    match_way = '0;
    for (int candidate = NumCandidates - 1; candidate >= 0; candidate--) begin
      if (match[candidate]) begin
        match_way = CandidateW'(candidate);
      end
    end
  end

  assign any_match   = |match;
  assign multi_match = (match & (match - 1'b1)) != '0;
  assign match_slot  = any_match ? candidate_slot[match_way] : '0;

  logic slot_valid_q;
  logic event_valid_q;
  slot_t slot_data_q;
  logic [47:0] event_data_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      slot_valid_q  <= s2_valid_q;
      event_valid_q <= s2_valid_q && multi_match;
    end
  end

  always_ff @(posedge clk) begin
    slot_data_q.valid <= 1'b0;
    slot_data_q.hit <= any_match;
    slot_data_q.slot <= match_slot;
    slot_data_q.price <= s2_rec_q.price;
    slot_data_q.frame_id <= s2_rec_q.frame_id;
    slot_data_q.channel <= s2_rec_q.channel;
    slot_data_q.stamp <= s2_rec_q.stamp;
    slot_data_q.fill <= s2_rec_q.fill;
    slot_data_q.seq <= s2_rec_q.seq;
    slot_data_q.load_count <= s2_rec_q.load_count;
    event_data_q <= {4'b0, match_slot, s2_rec_q.id};
  end

  always_comb begin
    slot_o = slot_data_q;
    slot_o.valid = slot_valid_q;
    event_o.valid = event_valid_q;
    event_o.code = EvTableError;
    event_o.source = 8'(EvSrcLookup + Lane);
    event_o.data = event_data_q;
  end

  // counters
  logic [CountW-1:0] lookups_q;
  logic [CountW-1:0] misses_q;
  logic [CountW-1:0] table_errors_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
      misses_q <= '0;
      table_errors_q <= '0;
    end else if (s2_valid_q) begin
      lookups_q <= lookups_q + 1'b1;
      misses_q <= misses_q + CountW'(!any_match);
      table_errors_q <= table_errors_q + CountW'(multi_match);
    end
  end

  // register access
  logic [13:0] offset;
  logic new_request;
  logic offset_way;
  logic offset_plain;
  logic offset_command;
  logic [1:0] way_select;
  logic way_slot_word;
  logic command_ready;
  logic [31:0] read_value;
  rsp_t rsp_q;

  assign offset = reg_req_i.addr;
  assign new_request = reg_req_i.valid && !rsp_q.ack;
  assign offset_way = (offset >= OffWayBase) && (offset <= OffWayLast);
  assign way_select = offset[4:3];
  assign way_slot_word = offset[2];
  assign offset_command = (offset == OffBucketWrite) || (offset == OffBucketRead);
  assign offset_plain = (offset[1:0] == 2'b00) && (offset_way || (offset == OffStatus) ||
      (offset == OffSeed0) || (offset == OffSeed1) || (offset == OffLookups) ||
      (offset == OffMisses) || (offset == OffTableErrors));
  assign command_ready = init_done_q && !look;

  always_comb begin
    read_value = '0;
    if (offset_way) begin
      if (way_slot_word) begin
        read_value = {staging[way_select].valid, 19'b0, staging[way_select].slot};
      end else begin
        read_value = staging[way_select].id;
      end
    end else begin
      case (offset)
        OffStatus: read_value = {31'b0, init_done_q};
        OffSeed0: read_value = seed_q[0];
        OffSeed1: read_value = seed_q[1];
        OffLookups: read_value = lookups_q;
        OffMisses: read_value = misses_q;
        OffTableErrors: read_value = table_errors_q;
        default: read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      host_go_q <= 1'b0;
      host_write_q <= 1'b0;
      host_read_done_q <= 1'b0;
    end else begin
      rsp_q.ack <= 1'b0;
      rsp_q.err <= 1'b0;
      rsp_q.rdata <= '0;
      host_go_q <= 1'b0;
      host_read_done_q <= host_go_q && !host_write_q;
      if (new_request) begin
        if (offset_command && (offset[1:0] == 2'b00)) begin
          if (!reg_req_i.write) begin
            rsp_q.ack <= 1'b1;
          end else if (command_ready) begin
            rsp_q.ack <= 1'b1;
            host_go_q <= 1'b1;
            host_write_q <= (offset == OffBucketWrite);
          end
        end else if (offset_plain) begin
          rsp_q.ack   <= 1'b1;
          rsp_q.rdata <= reg_req_i.write ? '0 : read_value;
        end else begin
          rsp_q.ack <= 1'b1;
          rsp_q.err <= 1'b1;
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // plain writes land at the end of the acknowledge cycle
  logic plain_write;

  assign plain_write = rsp_q.ack && !rsp_q.err && reg_req_i.valid && reg_req_i.write &&
      offset_plain;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q[0] <= '0;
      seed_q[1] <= '0;
      staging   <= '0;
    end else if (host_read_done_q) begin
      staging <= bank_rdata[host_bank_q];
    end else if (plain_write) begin
      if (offset == OffSeed0) begin
        seed_q[0] <= apply_strobe(seed_q[0], reg_req_i.wdata, reg_req_i.wstrb);
      end
      if (offset == OffSeed1) begin
        seed_q[1] <= apply_strobe(seed_q[1], reg_req_i.wdata, reg_req_i.wstrb);
      end
      if (offset_way && way_slot_word) begin
        if (reg_req_i.wstrb[0]) begin
          staging[way_select].slot[7:0] <= reg_req_i.wdata[7:0];
        end
        if (reg_req_i.wstrb[1]) begin
          staging[way_select].slot[SlotW-1:8] <= reg_req_i.wdata[SlotW-1:8];
        end
        if (reg_req_i.wstrb[3]) begin
          staging[way_select].valid <= reg_req_i.wdata[31];
        end
      end
      if (offset_way && !way_slot_word) begin
        staging[way_select].id <=
            apply_strobe(staging[way_select].id, reg_req_i.wdata, reg_req_i.wstrb);
      end
    end
  end

  // assertions
  initial begin
    assert (Cfg.NumSlots <= (1 << SlotW))
    else $fatal(1, "slot field too narrow for NumSlots");
    assert (Lane < NumCashPorts)
    else $fatal(1, "lookup lane out of range");
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_ni) look |-> ##3 slot_o.valid)
  else $error("lookup result missing three cycles after its record");
  a_no_spurious_result :
  assert property (@(posedge clk) disable iff (!rst_ni) slot_o.valid |-> $past(look, 3))
  else $error("lookup result without a record");
  a_fill_carried :
  assert property (@(posedge clk) disable iff (!rst_ni) slot_o.valid |-> slot_o.fill == $past(
      trig_i.fill, 3
  ))
  else $error("lookup result lost the record's fill flag");
  a_seq_carried :
  assert property (@(posedge clk) disable iff (!rst_ni) slot_o.valid |-> slot_o.seq == $past(
      trig_i.seq, 3
  ))
  else $error("lookup result lost the record's sequence number");
  a_load_count_carried :
  assert property (@(posedge clk) disable iff (!rst_ni) slot_o.valid |-> slot_o.load_count == $past(
      trig_i.load_count, 3
  ))
  else $error("lookup result lost the record's load count");
  a_host_slot_free :
  assert property (@(posedge clk) disable iff (!rst_ni) host_go_q |-> !s1_valid_q && init_done_q)
  else $error("host bucket access met a lookup");
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |=> !rsp_q.ack)
  else $error("register request acknowledged twice");
  a_ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("init done fell");
  a_event_with_hit :
  assert property (@(posedge clk) disable iff (!rst_ni)
    event_o.valid |-> slot_o.valid && slot_o.hit)
  else $error("table error without a hit");

endmodule
