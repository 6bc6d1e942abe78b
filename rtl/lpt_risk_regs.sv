module lpt_risk_regs
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t,
    localparam int unsigned NumEntries = Cfg.NumOrderEntries,
    localparam int unsigned CounterW = OrderIdW - EntryW,
    localparam int unsigned PosW = 48,
    localparam int unsigned OpenW = 40,
    localparam int unsigned TokenW = 16,
    localparam int unsigned LevelW = 9,
    localparam int unsigned NumCounts = 21
) (
    input  logic                                               clk,
    input  logic                                               rst_ni,
    input  req_t                                               reg_req_i,
    output rsp_t                                               reg_rsp_o,
    // state read by the host
    input  logic [  NumEntries-1:0]                            free_i,
    input  logic [    CounterW-1:0]                            order_count_i,
    input  logic [      TokenW-1:0]                            tokens_i,
    input  logic [MaxContracts-1:0][      PosW-1:0]            position_i,
    input  logic [MaxContracts-1:0][           1:0][OpenW-1:0] open_i,
    input  logic                                               session_halt_i,
    input  logic                                               queue_full_i,
    input  logic                                               failover_halt_i,
    input  logic [ NumSessions-1:0][    LevelW-1:0]            resp_level_i,
    input  logic [            17:0]                            refusal_i,
    input  logic                                               refuse_i,
    input  logic [   NumCounts-1:0]                            count_i,
    input  logic [ NumSessions-1:0][NumEntries-1:0]            orphan_count_i,
    // host state
    output logic                                               kill_o,
    output logic                                               halt_o,
    output logic [       SizeW-1:0]                            max_size_o,
    output logic [      PriceW-1:0]                            collar_o,
    output logic [            31:0]                            interval_o,
    output logic [      TokenW-1:0]                            depth_o,
    output logic [MaxContracts-1:0][     SizeW-1:0]            limit_o,
    // commands in the acknowledge cycle
    output logic                                               kill_set_o,
    output logic                                               tokens_write_o,
    output logic [      TokenW-1:0]                            tokens_value_o,
    output logic                                               interval_write_o,
    output logic                                               release_o,
    output logic [    OrderIdW-1:0]                            release_id_o,
    output logic [MaxContracts-1:0]                            position_write_o,
    output logic [        PosW-1:0]                            position_value_o,
    output logic                                               queue_full_clear_o,
    output logic                                               host_command_o,
    output logic                                               host_close_o,
    output logic [    OrderIdW-1:0]                            host_id_o,
    output logic [       SizeW-1:0]                            host_qty_o,
    output logic [      PriceW-1:0]                            host_price_o
);

  // counter events, each counted one cycle after it happens
  localparam int unsigned CntPassed = 0;
  localparam int unsigned CntRefused = 1;
  localparam int unsigned CntReleased = 2;
  localparam int unsigned CntHostReleased = 3;
  localparam int unsigned CntStrayHost = 4;
  localparam int unsigned CntStrayPort = 5;
  localparam int unsigned CntRespLost = 6;
  localparam int unsigned CntRespApplied = 7;
  localparam int unsigned CntRespDropped = 8;
  localparam int unsigned CntRespIgnored = 9;
  localparam int unsigned CntMismatch = 10;
  localparam int unsigned CntReleased1 = 11;
  localparam int unsigned CntStrayPort1 = 12;
  localparam int unsigned CntRespLost1 = 13;
  localparam int unsigned CntRespApplied1 = 14;
  localparam int unsigned CntRespDropped1 = 15;
  localparam int unsigned CntRespIgnored1 = 16;
  localparam int unsigned CntNotApplied = 17;
  localparam int unsigned CntNotApplied1 = 18;
  localparam int unsigned CntHostResolved = 19;
  localparam int unsigned CntHostUnknown = 20;

  localparam int unsigned StatusQueueFull = 3;

  typedef enum logic [4:0] {
    WordControl = 5'd0,
    WordMaxSize = 5'd1,
    WordCollar = 5'd2,
    WordInterval = 5'd3,
    WordDepth = 5'd4,
    WordTokens = 5'd5,
    WordFreeLo = 5'd6,
    WordFreeHi = 5'd7,
    WordReleaseLo = 5'd8,
    WordCountLo = 5'd9,
    WordCountHi = 5'd10,
    WordReleaseHi = 5'd11,
    WordPassed = 5'd12,
    WordRefused = 5'd13,
    WordReleased = 5'd14,
    WordHostReleased = 5'd15,
    WordStray = 5'd16,
    WordLastRefuse = 5'd17,
    WordStatus = 5'd18,
    WordRespLevel = 5'd19,
    WordRespLost = 5'd20,
    WordRespApplied = 5'd21,
    WordRespDropped = 5'd22,
    WordRespIgnored = 5'd23,
    WordMismatch = 5'd24
  } global_word_e;

  typedef enum logic [4:0] {
    WordHostIdLo = 5'd0,
    WordHostIdHi = 5'd1,
    WordHostQty = 5'd2,
    WordHostPrice = 5'd3,
    WordHostFill = 5'd4,
    WordHostClose = 5'd5,
    WordOrphaned0 = 5'd6,
    WordOrphaned1 = 5'd7,
    WordNotApplied0 = 5'd8,
    WordNotApplied1 = 5'd9,
    WordHostResolved = 5'd10,
    WordHostUnknown = 5'd11
  } session_word_e;

  typedef enum logic [2:0] {
    WordLimit = 3'd0,
    WordPosLo = 3'd1,
    WordPosHi = 3'd2,
    WordOpenBuyLo = 3'd3,
    WordOpenBuyHi = 3'd4,
    WordOpenSellLo = 3'd5,
    WordOpenSellHi = 3'd6
  } contract_word_e;

  logic kill_q;
  logic halt_q;
  logic [SizeW-1:0] max_size_q;
  logic [PriceW-1:0] collar_q;
  logic [31:0] interval_q;
  logic [TokenW-1:0] depth_q;
  logic [MaxContracts-1:0][SizeW-1:0] limit_q;
  logic [31:0] pos_staging_q;

  // counters
  logic [NumCounts-1:0] count_q;
  logic [31:0] passed_count_q;
  logic [31:0] refused_count_q;
  logic [31:0] released_count_q;
  logic [31:0] host_released_count_q;
  logic [31:0] stray_count_q;
  logic [31:0] lost_count_q;
  logic [31:0] applied_count_q;
  logic [31:0] dropped_count_q;
  logic [31:0] ignored_count_q;
  logic [31:0] mismatch_count_q;
  logic [NumSessions-1:0][31:0] orphaned_count_q;
  logic [NumSessions-1:0][31:0] not_applied_count_q;
  logic [31:0] host_resolved_count_q;
  logic [31:0] host_unknown_count_q;
  logic [NumSessions-1:0][NumEntries-1:0] orphan_count_q;
  logic [17:0] last_refuse_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      passed_count_q <= '0;
      refused_count_q <= '0;
      released_count_q <= '0;
      host_released_count_q <= '0;
      stray_count_q <= '0;
      lost_count_q <= '0;
      applied_count_q <= '0;
      dropped_count_q <= '0;
      ignored_count_q <= '0;
      mismatch_count_q <= '0;
      orphaned_count_q <= '0;
      not_applied_count_q <= '0;
      host_resolved_count_q <= '0;
      host_unknown_count_q <= '0;
      orphan_count_q <= '0;
      last_refuse_q <= '0;
    end else begin
      count_q <= count_i;
      orphan_count_q <= orphan_count_i;
      passed_count_q <= passed_count_q + 32'(count_q[CntPassed]);
      refused_count_q <= refused_count_q + 32'(count_q[CntRefused]);
      released_count_q <= released_count_q + 32'(count_q[CntReleased]) + 32'(count_q[CntReleased1]);
      host_released_count_q <= host_released_count_q + 32'(count_q[CntHostReleased]);
      stray_count_q <= stray_count_q + 32'(count_q[CntStrayHost]) + 32'(count_q[CntStrayPort])
                     + 32'(count_q[CntStrayPort1]);
      lost_count_q <= lost_count_q + 32'(count_q[CntRespLost]) + 32'(count_q[CntRespLost1]);
      applied_count_q <= applied_count_q + 32'(count_q[CntRespApplied])
                       + 32'(count_q[CntRespApplied1]);
      dropped_count_q <= dropped_count_q + 32'(count_q[CntRespDropped])
                       + 32'(count_q[CntRespDropped1]);
      ignored_count_q <= ignored_count_q + 32'(count_q[CntRespIgnored])
                       + 32'(count_q[CntRespIgnored1]);
      mismatch_count_q <= mismatch_count_q + 32'(count_q[CntMismatch]);
      for (int s = 0; s < NumSessions; s++) begin
        orphaned_count_q[s] <= orphaned_count_q[s] + 32'($countones(orphan_count_q[s]));
      end
      not_applied_count_q[0] <= not_applied_count_q[0] + 32'(count_q[CntNotApplied]);
      not_applied_count_q[1] <= not_applied_count_q[1] + 32'(count_q[CntNotApplied1]);
      host_resolved_count_q  <= host_resolved_count_q + 32'(count_q[CntHostResolved]);
      host_unknown_count_q   <= host_unknown_count_q + 32'(count_q[CntHostUnknown]);
      if (refuse_i) begin
        last_refuse_q <= refusal_i;
      end
    end
  end

  // register access
  rsp_t rsp_q;
  logic reg_answer;
  logic reg_read;
  logic in_global;
  logic in_session;
  session_word_e session_word;
  logic in_contract;
  logic [ContractW-1:0] reg_contract;
  global_word_e global_word;
  contract_word_e contract_word;
  logic reg_hit;
  logic [31:0] reg_rdata;
  logic shadow_load;
  logic [31:0] shadow_value;
  logic [31:0] shadow_q;
  logic [MaxOrderEntries-1:0] free_word;

  // entries past a smaller table read as busy
  assign free_word = MaxOrderEntries'(free_i);
  assign reg_answer = reg_req_i.valid && !rsp_q.ack;
  assign reg_read = reg_answer && !reg_req_i.write;
  assign in_global = (reg_req_i.addr[13:8] == 6'h00) && (reg_req_i.addr[7] == 1'b0);
  assign global_word = global_word_e'(reg_req_i.addr[6:2]);
  assign in_session = (reg_req_i.addr[13:8] == 6'h00) && (reg_req_i.addr[7] == 1'b1);
  assign session_word = session_word_e'(reg_req_i.addr[6:2]);
  assign reg_contract = reg_req_i.addr[7:5];
  assign contract_word = contract_word_e'(reg_req_i.addr[4:2]);
  assign in_contract = (reg_req_i.addr[13:8] == 6'h01) && (32'(reg_contract) < Cfg.NumContracts);

  always_comb begin
    logic signed [63:0] position_wide;
    position_wide = 64'($signed(position_i[reg_contract]));
    reg_hit = 1'b0;
    reg_rdata = '0;
    shadow_load = 1'b0;
    shadow_value = '0;
    if (reg_req_i.addr[1:0] != 2'b00) begin
      reg_hit = 1'b0;
    end else if (in_global) begin
      reg_hit = 1'b1;
      unique case (global_word)
        WordControl: reg_rdata = {30'h0, halt_q, kill_q};
        WordMaxSize: reg_rdata = max_size_q;
        WordCollar: reg_rdata = collar_q;
        WordInterval: reg_rdata = interval_q;
        WordDepth: reg_rdata = 32'(depth_q);
        WordTokens: reg_rdata = 32'(tokens_i);
        WordFreeLo: begin
          reg_rdata = free_word[31:0];
          shadow_load = 1'b1;
          shadow_value = free_word[63:32];
        end
        WordFreeHi, WordCountHi: reg_rdata = shadow_q;
        WordReleaseLo, WordReleaseHi: reg_rdata = '0;
        WordCountLo: begin
          reg_rdata = order_count_i[31:0];
          shadow_load = 1'b1;
          shadow_value = 32'(order_count_i[CounterW-1:32]);
        end
        WordPassed: reg_rdata = passed_count_q;
        WordRefused: reg_rdata = refused_count_q;
        WordReleased: reg_rdata = released_count_q;
        WordHostReleased: reg_rdata = host_released_count_q;
        WordStray: reg_rdata = stray_count_q;
        WordLastRefuse: reg_rdata = 32'(last_refuse_q);
        WordStatus:
        reg_rdata = {27'h0, failover_halt_i, queue_full_i, session_halt_i, halt_q, kill_q};
        WordRespLevel: reg_rdata = {7'h0, resp_level_i[1], 7'h0, resp_level_i[0]};
        WordRespLost: reg_rdata = lost_count_q;
        WordRespApplied: reg_rdata = applied_count_q;
        WordRespDropped: reg_rdata = dropped_count_q;
        WordRespIgnored: reg_rdata = ignored_count_q;
        WordMismatch: reg_rdata = mismatch_count_q;
        default: reg_hit = 1'b0;
      endcase
    end else if (in_session) begin
      reg_hit = 1'b1;
      unique case (session_word)
        WordHostIdLo, WordHostIdHi, WordHostQty, WordHostPrice, WordHostFill, WordHostClose:
        reg_rdata = '0;
        WordOrphaned0: reg_rdata = orphaned_count_q[0];
        WordOrphaned1: reg_rdata = orphaned_count_q[1];
        WordNotApplied0: reg_rdata = not_applied_count_q[0];
        WordNotApplied1: reg_rdata = not_applied_count_q[1];
        WordHostResolved: reg_rdata = host_resolved_count_q;
        WordHostUnknown: reg_rdata = host_unknown_count_q;
        default: reg_hit = 1'b0;
      endcase
    end else if (in_contract) begin
      reg_hit = 1'b1;
      unique case (contract_word)
        WordLimit: reg_rdata = limit_q[reg_contract];
        WordPosLo: begin
          reg_rdata = position_wide[31:0];
          shadow_load = 1'b1;
          shadow_value = position_wide[63:32];
        end
        WordOpenBuyLo: begin
          reg_rdata = open_i[reg_contract][0][31:0];
          shadow_load = 1'b1;
          shadow_value = 32'(open_i[reg_contract][0][OpenW-1:32]);
        end
        WordOpenSellLo: begin
          reg_rdata = open_i[reg_contract][1][31:0];
          shadow_load = 1'b1;
          shadow_value = 32'(open_i[reg_contract][1][OpenW-1:32]);
        end
        WordPosHi, WordOpenBuyHi, WordOpenSellHi: reg_rdata = shadow_q;
        default: reg_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      shadow_q <= '0;
    end else begin
      rsp_q.ack   <= reg_answer;
      rsp_q.err   <= reg_answer && !reg_hit;
      rsp_q.rdata <= (reg_read && reg_hit) ? reg_rdata : '0;
      if (reg_read && reg_hit && shadow_load) begin
        shadow_q <= shadow_value;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // write decode in the request's first cycle, acted on in the acknowledge cycle
  // host command fields lead, so the older fields keep their bit positions
  typedef struct packed {
    logic host_id_lo;
    logic host_id_hi;
    logic host_qty;
    logic host_price;
    logic host_fill;
    logic host_close;
    logic control;
    logic max_size;
    logic collar;
    logic interval;
    logic depth;
    logic tokens;
    logic release_lo;
    logic release_hi;
    logic status;
    logic limit;
    logic pos_lo;
    logic pos_hi;
  } write_sel_t;

  logic decode_write;
  write_sel_t write_sel;
  write_sel_t write_sel_q;
  logic [ContractW-1:0] write_contract_q;
  logic [31:0] write_data_q;

  assign decode_write = reg_answer && reg_req_i.write && reg_hit;

  always_comb begin
    write_sel = '0;
    if (decode_write && in_global) begin
      write_sel.control = (global_word == WordControl);
      write_sel.max_size = (global_word == WordMaxSize);
      write_sel.collar = (global_word == WordCollar);
      write_sel.interval = (global_word == WordInterval);
      write_sel.depth = (global_word == WordDepth);
      write_sel.tokens = (global_word == WordTokens);
      write_sel.release_lo = (global_word == WordReleaseLo);
      write_sel.release_hi = (global_word == WordReleaseHi);
      write_sel.status = (global_word == WordStatus);
    end
    if (decode_write && in_session) begin
      write_sel.host_id_lo = (session_word == WordHostIdLo);
      write_sel.host_id_hi = (session_word == WordHostIdHi);
      write_sel.host_qty   = (session_word == WordHostQty);
      write_sel.host_price = (session_word == WordHostPrice);
      write_sel.host_fill  = (session_word == WordHostFill);
      write_sel.host_close = (session_word == WordHostClose);
    end
    if (decode_write && in_contract) begin
      write_sel.limit  = (contract_word == WordLimit);
      write_sel.pos_lo = (contract_word == WordPosLo);
      write_sel.pos_hi = (contract_word == WordPosHi);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sel_q <= '0;
    end else begin
      write_sel_q <= write_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_write) begin
      write_contract_q <= reg_contract;
      write_data_q <= reg_req_i.wdata;
    end
  end

  // position writes select their contract in the decode cycle, because the
  // contract compare after the register bus was the latest path of the engine
  logic [MaxContracts-1:0] position_select_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      position_select_q <= '0;
    end else begin
      for (int c = 0; c < MaxContracts; c++) begin
        position_select_q[c] <= write_sel.pos_hi && (reg_contract == ContractW'(c));
      end
    end
  end

  logic [31:0] release_lo_q;
  logic [OrderIdW-1:0] host_id_q;
  logic [SizeW-1:0] host_qty_q;
  logic [PriceW-1:0] host_price_q;

  assign host_command_o = write_sel_q.host_fill || write_sel_q.host_close;
  assign host_close_o = write_sel_q.host_close;
  assign host_id_o = host_id_q;
  assign host_qty_o = host_qty_q;
  assign host_price_o = host_price_q;

  assign release_o = write_sel_q.release_hi;
  assign release_id_o = {write_data_q, release_lo_q};
  assign tokens_write_o = write_sel_q.tokens;
  assign tokens_value_o = write_data_q[TokenW-1:0];
  assign interval_write_o = write_sel_q.interval;
  assign kill_set_o = write_sel_q.control && write_data_q[0] && !kill_q;
  assign queue_full_clear_o = write_sel_q.status && write_data_q[StatusQueueFull];
  assign position_write_o = position_select_q;
  assign position_value_o = {write_data_q[PosW-33:0], pos_staging_q};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
      halt_q <= 1'b0;
      max_size_q <= '0;
      collar_q <= '0;
      interval_q <= '0;
      depth_q <= '0;
      limit_q <= '0;
      pos_staging_q <= '0;
      release_lo_q <= '0;
      host_id_q <= '0;
      host_qty_q <= '0;
      host_price_q <= '0;
    end else begin
      if (write_sel_q.control) begin
        kill_q <= write_data_q[0];
        halt_q <= write_data_q[1];
      end
      if (write_sel_q.max_size) begin
        max_size_q <= write_data_q;
      end
      if (write_sel_q.collar) begin
        collar_q <= write_data_q;
      end
      if (write_sel_q.interval) begin
        interval_q <= write_data_q;
      end
      if (write_sel_q.depth) begin
        depth_q <= write_data_q[TokenW-1:0];
      end
      if (write_sel_q.release_lo) begin
        release_lo_q <= write_data_q;
      end
      if (write_sel_q.limit) begin
        limit_q[write_contract_q] <= write_data_q;
      end
      if (write_sel_q.pos_lo) begin
        pos_staging_q <= write_data_q;
      end
      if (write_sel_q.host_id_lo) begin
        host_id_q[31:0] <= write_data_q;
      end
      if (write_sel_q.host_id_hi) begin
        host_id_q[OrderIdW-1:32] <= write_data_q;
      end
      if (write_sel_q.host_qty) begin
        host_qty_q <= write_data_q;
      end
      if (write_sel_q.host_price) begin
        host_price_q <= write_data_q;
      end
    end
  end

  assign kill_o = kill_q;
  assign halt_o = halt_q;
  assign max_size_o = max_size_q;
  assign collar_o = collar_q;
  assign interval_o = interval_q;
  assign depth_o = depth_q;
  assign limit_o = limit_q;

  // the write strobes are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] unused_wstrb;
  assign unused_wstrb = reg_req_i.wstrb;
  // verilator lint_on UNUSEDSIGNAL

  a_single_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |=> !rsp_q.ack)
  else $error("register request acknowledged twice");
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");
  a_write_in_ack :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (write_sel_q != '0) |-> rsp_q.ack && !rsp_q.err && reg_req_i.write)
  else $error("write decode acted on outside its acknowledge cycle");
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(write_sel_q))
  else $error("write decoded to two registers");
  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (write_sel_q != '0) |-> (write_data_q == reg_req_i.wdata))
  else $error("write data changed before the acknowledge");
  a_position_select :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (position_select_q != '0) |-> write_sel_q.pos_hi && $onehot(
      position_select_q
  ) && position_select_q[write_contract_q])
  else $error("position write selects a contract other than the decoded one");

endmodule
