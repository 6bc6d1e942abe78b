module tb;
  import lpt_pkg::*;

`ifndef ESTTB_INDICES
  `define ESTTB_INDICES 4
`endif
`ifndef ESTTB_CONSTITUENTS
  `define ESTTB_CONSTITUENTS 512
`endif

  localparam cfg_t Cfg = '{
    NumIndices: `ESTTB_INDICES,
    NumConstituents: `ESTTB_CONSTITUENTS,
    NumSlots: 4096,
    NumOrderEntries: 64,
    NumContracts: 8,
    NumRespEntries: 256,
    NumRespGroups: 32
  };
  localparam int NumIdx = Cfg.NumIndices;
  localparam int NumCon = Cfg.NumConstituents;
  localparam int NumRows = NumIdx * NumCon;
  localparam int ClearCycles = (NumRows > 4096) ? NumRows : 4096;
  localparam int LookupClearCycles = 1024;
  localparam int Ring = 1024;
  localparam int Lanes = 2;
  localparam int TgtEst = 2;

  // lookup registers
  localparam logic [13:0] LkStatus = 14'h000;
  localparam logic [13:0] LkSeed0 = 14'h004;
  localparam logic [13:0] LkSeed1 = 14'h008;
  localparam logic [13:0] LkLookups = 14'h010;
  localparam logic [13:0] LkMisses = 14'h014;
  localparam logic [13:0] LkTableErrors = 14'h018;
  localparam logic [13:0] LkBucketWrite = 14'h020;
  localparam logic [13:0] LkBucketRead = 14'h024;
  localparam logic [13:0] LkWayId = 14'h040;
  localparam logic [13:0] LkWaySlot = 14'h044;

  // estimator registers
  localparam logic [13:0] EsStatus = 14'h000;
  localparam logic [13:0] EsActive = 14'h004;
  localparam logic [13:0] EsEpoch0 = 14'h008;
  localparam logic [13:0] EsUpdates0 = 14'h010;
  localparam logic [13:0] EsHostOps = 14'h018;
  localparam logic [13:0] EsSkips0 = 14'h01C;
  localparam logic [13:0] EsFillsApplied0 = 14'h024;
  localparam logic [13:0] EsFillsRefused0 = 14'h02C;
  localparam logic [13:0] EsStgSlot = 14'h040;
  localparam logic [13:0] EsStgValue = 14'h044;
  localparam logic [13:0] EsStgRecord = 14'h048;
  localparam logic [13:0] EsStgMember0 = 14'h04C;
  localparam logic [13:0] EsStgSeqLow = 14'h05C;
  localparam logic [13:0] EsStgSeqHigh = 14'h060;
  localparam logic [13:0] EsStgLoadCount = 14'h064;
  localparam logic [13:0] EsCmdPrice = 14'h080;
  localparam logic [13:0] EsCmdWeight = 14'h084;
  localparam logic [13:0] EsCmdRecord = 14'h088;
  localparam logic [13:0] EsCmdRead = 14'h08C;
  localparam logic [13:0] EsCmdEpoch = 14'h090;
  localparam logic [13:0] EsCmdSwap = 14'h094;
  localparam logic [13:0] EsCmdAcc = 14'h098;
  localparam logic [13:0] EsRdRecord = 14'h0C0;
  localparam logic [13:0] EsRdMember0 = 14'h0C4;
  localparam logic [13:0] EsRdPrice = 14'h0D4;
  localparam logic [13:0] EsRdTag = 14'h0D8;
  localparam logic [13:0] EsRdWeight = 14'h0E0;
  localparam logic [13:0] EsAccA = 14'h100;
  localparam logic [13:0] EsAccB = 14'h10C;
  localparam logic [13:0] EsRdSeqLow = 14'h118;
  localparam logic [13:0] EsRdSeqHigh = 14'h11C;
  localparam logic [13:0] EsRdLoadCount = 14'h120;

  import "DPI-C" function int ref_hash(input int bank, input int id, input int seed);
  import "DPI-C" function void ref_lookup_reset(input int host_too);
  import "DPI-C" function void ref_set_host_seed(input int lane, input int bank, input int seed,
                                                 input int random_seed);
  import "DPI-C" function void ref_set_dut_seed(input int lane, input int bank, input int seed);
  import "DPI-C" function int ref_place(input int lane, input int id, input int slot);
  import "DPI-C" function void ref_host_way(input int lane, input int bank, input int bucket,
                                            input int way, input int valid, input int id,
                                            input int slot);
  import "DPI-C" function int ref_take_dirty(input int lane, output int bank, output int bucket);
  import "DPI-C" function void ref_host_get_way(input int lane, input int bank, input int bucket,
                                                input int way, output int valid, output int id,
                                                output int slot);
  import "DPI-C" function void ref_dut_set_way(input int lane, input int bank, input int bucket,
                                               input int way, input int valid, input int id,
                                               input int slot);
  import "DPI-C" function void ref_dut_get_way(input int lane, input int bank, input int bucket,
                                               input int way, output int valid, output int id,
                                               output int slot);
  import "DPI-C" function int ref_lookup(input int lane, input int id, output int slot);
  import "DPI-C" function void ref_est_reset(input int indices, input int constituents);
  import "DPI-C" function void ref_record(input int lane, input int slot, input int record_word,
                                          input int m0, input int m1, input int m2, input int m3);
  import "DPI-C" function int ref_feed(input int lane, input int slot, input int price,
                                       input int fill, input longint seq, input int load_count,
                                       output int outcome);
  import "DPI-C" function int ref_price(input int lane, input int slot, input int price,
                                        input int reload, input longint seq,
                                        input int load_count);
  import "DPI-C" function int ref_weight(input int lane, input int slot, input int index,
                                         input int bank, input int value);
  import "DPI-C" function void ref_epoch(input int lane);
  import "DPI-C" function int ref_get_epoch(input int lane);
  import "DPI-C" function int ref_read_mask(input int lane, input int slot);
  import "DPI-C" function int ref_read_word(input int lane, input int slot, input int which);
  import "DPI-C" function void ref_acc(input int index, input int bank, output longint low,
                                       output int high);
  import "DPI-C" function void ref_recomputed(input int index, input int bank, output longint low,
                                              output int high);
  import "DPI-C" function int ref_check();

  typedef enum int {
    OpFeed,
    OpPrice,
    OpReload,
    OpWeight,
    OpRecord,
    OpRead,
    OpEpoch
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    int slot;
    int value;
    int record_word;
    int member[4];
    int index;
    int bank;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    bit fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
    longint request;
  } op_t;

  typedef struct {
    int id;
    int slot;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  trig_t [Lanes-1:0] trig;
  slot_t [Lanes-1:0] slot;
  acc_cs_t [MaxIndices-1:0] index_acc;
  logic [MaxIndices-1:0] index_upd;
  trig_frame_t [Lanes-1:0] lane_trig;
  logic [2:0] init_done;
  event_t [Lanes-1:0] lookup_event;
  reg_req_t [2:0] reg_req;
  reg_rsp_t [2:0] reg_rsp;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // units under test, connected as in the top level
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lookup
    lpt_inst_lookup #(
      .Cfg   (Cfg),
      .Lane  (lane),
      .trig_t(trig_t),
      .slot_t(slot_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
    ) u_inst_lookup (
      .clk        (clk),
      .rst_ni     (rst_n),
      .trig_i     (trig[lane]),
      .slot_o     (slot[lane]),
      .init_done_o(init_done[lane]),
      .event_o    (lookup_event[lane]),
      .reg_req_i  (reg_req[lane]),
      .reg_rsp_o  (reg_rsp[lane])
    );
  end

  lpt_index_est #(
    .Cfg   (Cfg),
    .slot_t(slot_t),
    .req_t (reg_req_t),
    .rsp_t (reg_rsp_t)
  ) u_index_est (
    .clk        (clk),
    .rst_ni     (rst_n),
    .slot_i     (slot),
    .index_o    (index_acc),
    .index_upd_o(index_upd),
    .lane_trig_o(lane_trig),
    .init_done_o(init_done[2]),
    .reg_req_i  (reg_req[TgtEst]),
    .reg_rsp_o  (reg_rsp[TgtEst])
  );

  // error reporting
  int errors = 0;
  string test_name = "smoke";
  int seed = 1;

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= 40) begin
      $fatal(1, "too many errors");
    end
  endtask

  // expected state kept by the monitor
  slot_t exp_slot[Lanes][Ring];
  event_t exp_event[Lanes][Ring];
  bit feed_ring[Lanes][Ring];
  int reads_ring[Lanes][Ring];
  op_t lane_ops[Lanes][longint];
  int swap_at[longint];
  logic [AccW-1:0] snap[Ring][MaxIndices][2];
  logic [MaxIndices-1:0] shown_bank = '0;
  logic [MaxIndices-1:0] active_exp = '0;
  longint last_host_entry = -100;
  longint last_weight_entry[Lanes] = '{-100, -100};
  int last_weight_index[Lanes] = '{0, 0};
  bit last_weight_hit[Lanes] = '{0, 0};
  longint request_start[3] = '{0, 0, 0};
  bit request_open[3] = '{0, 0, 0};

  int exp_lookups[Lanes] = '{0, 0};
  int exp_misses[Lanes] = '{0, 0};
  int exp_table_errors[Lanes] = '{0, 0};
  int exp_updates[Lanes] = '{0, 0};
  int exp_skips[Lanes] = '{0, 0};
  int exp_fills_applied[Lanes] = '{0, 0};
  int exp_fills_refused[Lanes] = '{0, 0};
  int exp_host_ops = 0;
  bit exp_weight_miss[Lanes] = '{0, 0};
  int exp_read[19];
  bit exp_read_done = 0;
  logic [AccW-1:0] exp_acc_reg[2];
  bit exp_acc_done = 0;
  int pending_seed[Lanes][2];
  bit pending_seed_valid[Lanes][2];
  int feed_ops_seen = 0;
  int host_ops_seen = 0;
  int same_cycle_index = 0;
  int swap_with_update = 0;
  int swap_with_fill = 0;
  int same_cycle_fill = 0;
  int host_in_run = 0;
  logic [MaxIndices-1:0] lane_touched[Lanes];
  logic [MaxIndices-1:0] lane_fill_touched[Lanes];

  // staging shadows
  logic [31:0] lk_way_id[Lanes][4];
  logic [31:0] lk_way_slot[Lanes][4];
  logic [31:0] stg_slot;
  logic [31:0] stg_value;
  logic [31:0] stg_record;
  logic [31:0] stg_member[4];
  logic [31:0] stg_seq_low;
  logic [31:0] stg_seq_high;
  logic [31:0] stg_load_count;

  function automatic int ring(longint n);
    return int'(((n % Ring) + Ring) % Ring);
  endfunction

  function automatic logic [AccW-1:0] model_acc(int index, int bank);
    longint low;
    int high;
    ref_acc(index, bank, low, high);
    return {high[15:0], low};
  endfunction

  function automatic logic [AccW-1:0] model_recomputed(int index, int bank);
    longint low;
    int high;
    ref_recomputed(index, bank, low, high);
    return {high[15:0], low};
  endfunction

  function automatic logic [AccW-1:0] shown(int k);
    return index_acc[k].sum + index_acc[k].carry;
  endfunction

  task automatic clear_expectations();
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < Ring; i++) begin
        exp_slot[l][i] = '0;
        exp_event[l][i] = '0;
        feed_ring[l][i] = 0;
        reads_ring[l][i] = 0;
      end
      lane_ops[l].delete();
      exp_lookups[l] = 0;
      exp_misses[l] = 0;
      exp_table_errors[l] = 0;
      exp_updates[l] = 0;
      exp_skips[l] = 0;
      exp_fills_applied[l] = 0;
      exp_fills_refused[l] = 0;
      exp_weight_miss[l] = 0;
      last_weight_entry[l] = -100;
      last_weight_hit[l] = 0;
      for (int b = 0; b < 2; b++) pending_seed_valid[l][b] = 0;
      for (int w = 0; w < 4; w++) begin
        lk_way_id[l][w] = '0;
        lk_way_slot[l][w] = '0;
      end
    end
    for (int i = 0; i < Ring; i++) begin
      for (int k = 0; k < MaxIndices; k++) begin
        snap[i][k][0] = '0;
        snap[i][k][1] = '0;
      end
    end
    swap_at.delete();
    shown_bank = '0;
    active_exp = '0;
    last_host_entry = -100;
    exp_host_ops = 0;
    request_open = '{0, 0, 0};
    stg_slot = '0;
    stg_value = '0;
    stg_record = '0;
    stg_seq_low = '0;
    stg_seq_high = '0;
    stg_load_count = '0;
    for (int j = 0; j < 4; j++) stg_member[j] = '0;
    ref_est_reset(NumIdx, NumCon);
    ref_lookup_reset(0);
  endtask

  // register transactions seen at their acknowledge
  function automatic bit est_cmd_invalid(logic [13:0] addr, logic [31:0] wdata);
    bit invalid = 0;
    if (addr == EsCmdRecord) begin
      if (stg_record[12:0] >= NumRows) invalid = 1;
      for (int j = 0; j < 4; j++) begin
        if (stg_member[j][31]) begin
          if (stg_member[j][18:16] >= NumIdx || stg_member[j][9:0] >= NumCon) invalid = 1;
          for (int i = 0; i < j; i++) begin
            if (stg_member[i][31] && stg_member[i][18:16] == stg_member[j][18:16]) invalid = 1;
          end
        end
      end
    end
    if (addr == EsCmdWeight && wdata[6:4] >= NumIdx) invalid = 1;
    if (addr == EsCmdAcc && wdata[2:0] >= NumIdx) invalid = 1;
    return invalid;
  endfunction

  task automatic lane_entry_check(int lane, longint entry, longint request, string what);
    if (entry < request + 1) begin
      fail($sformatf("%s in lane %0d entered in %0d before its request %0d", what, lane, entry,
                     request));
    end
    if (feed_ring[lane][ring(entry)]) begin
      fail($sformatf("%s in lane %0d entered in %0d together with a feed update", what, lane,
                     entry));
    end
  endtask

  task automatic lookup_transaction(int lane, reg_req_t req, longint request);
    if (!req.write) return;
    case (req.addr)
      LkSeed0, LkSeed1: begin
        pending_seed[lane][req.addr == LkSeed1] = req.wdata;
        pending_seed_valid[lane][req.addr == LkSeed1] = 1;
      end
      LkBucketWrite: begin
        for (int w = 0; w < 4; w++) begin
          ref_dut_set_way(lane, int'(req.wdata[16]), int'(req.wdata[9:0]), w,
                          int'(lk_way_slot[lane][w][31]), lk_way_id[lane][w],
                          int'(lk_way_slot[lane][w][11:0]));
        end
        if (cycle < request + 1) fail("bucket write acknowledged in its request cycle");
        if (exp_slot[lane][ring(cycle + 2)].valid) begin
          fail($sformatf("lane %0d bucket write in %0d after a looked-up record", lane, cycle));
        end
        for (longint c = request + 1; c < cycle; c++) begin
          if (!exp_slot[lane][ring(c + 2)].valid) begin
            fail($sformatf("lane %0d bucket write waited past free cycle %0d", lane, c));
            break;
          end
        end
      end
      LkBucketRead: begin
        for (int w = 0; w < 4; w++) begin
          int valid;
          int id;
          int slot_number;
          ref_dut_get_way(lane, int'(req.wdata[16]), int'(req.wdata[9:0]), w, valid, id,
                          slot_number);
          lk_way_id[lane][w] = id;
          lk_way_slot[lane][w] = {valid[0], 19'h0, slot_number[11:0]};
        end
      end
      default: begin
        for (int w = 0; w < 4; w++) begin
          if (req.addr == LkWayId + 14'(8 * w)) lk_way_id[lane][w] = req.wdata;
          if (req.addr == LkWaySlot + 14'(8 * w)) begin
            lk_way_slot[lane][w] = req.wdata & 32'h8000_0fff;
          end
        end
      end
    endcase
  endtask

  // acknowledge bounds of the command bounds section, checked while bound_check is set
  bit bound_check = 0;
  int bound_worst[string];

  function automatic int command_bound(logic [13:0] addr);
    case (addr)
      EsCmdWeight: return 7;
      EsCmdRead: return 9;
      EsCmdSwap: return 4;
      EsCmdAcc: return 7;
      default: return 5;
    endcase
  endfunction

  task automatic est_transaction(reg_req_t req, reg_rsp_t rsp, longint request);
    op_t op;
    int lane;
    longint entry;
    if (!req.write) return;
    if (bound_check && req.addr >= EsCmdPrice && req.addr <= EsCmdAcc) begin
      string name = $sformatf("0x%03h", req.addr);
      int taken = int'(cycle - request);
      if (!bound_worst.exists(name) || taken > bound_worst[name]) bound_worst[name] = taken;
      if (taken > command_bound(req.addr)) begin
        fail($sformatf("command %s acknowledged %0d cycles after its request, bound %0d", name,
                       taken, command_bound(req.addr)));
      end
    end
    case (req.addr)
      EsStatus: begin
        if (req.wdata[8]) exp_weight_miss[0] = 0;
        if (req.wdata[9]) exp_weight_miss[1] = 0;
      end
      EsStgSlot: stg_slot = req.wdata & 32'h0000_0fff;
      EsStgValue: stg_value = req.wdata;
      EsStgRecord: stg_record = req.wdata & 32'h8000_1fff;
      EsStgSeqLow: stg_seq_low = req.wdata;
      EsStgSeqHigh: stg_seq_high = req.wdata;
      EsStgLoadCount: stg_load_count = req.wdata & 32'h0000_00ff;
      EsCmdPrice, EsCmdWeight, EsCmdRecord, EsCmdRead, EsCmdEpoch, EsCmdSwap, EsCmdAcc: begin
        bit invalid = est_cmd_invalid(req.addr, req.wdata);
        if (invalid != rsp.err) begin
          fail($sformatf("command 0x%03h data 0x%08h answered err=%0d, expected %0d", req.addr,
                         req.wdata, rsp.err, invalid));
        end
        if (invalid) begin
          if (cycle != request + 1) fail("refused command not answered one cycle after its request");
          return;
        end
        if (rsp.err) return;
        exp_host_ops++;
        host_ops_seen++;
        lane = int'(req.wdata[0]);
        op = '{kind: OpEpoch, slot: int'(stg_slot), value: stg_value, record_word: stg_record,
               member: '{stg_member[0], stg_member[1], stg_member[2], stg_member[3]},
               index: int'(req.wdata[6:4]), bank: int'(req.wdata[1]), frame_id: '0, stamp: '0,
               fill: 0, seq: {stg_seq_high, stg_seq_low}, load_count: stg_load_count[7:0],
               request: request};
        entry = cycle - 1;
        case (req.addr)
          EsCmdPrice: op.kind = req.wdata[1] ? OpReload : OpPrice;
          EsCmdWeight: op.kind = OpWeight;
          EsCmdRecord: op.kind = OpRecord;
          EsCmdRead: begin
            op.kind = OpRead;
            entry = cycle - 5;
          end
          default: op.kind = OpEpoch;
        endcase
        if (req.addr == EsCmdSwap || req.addr == EsCmdAcc) begin
          longint first;
          longint at = (req.addr == EsCmdSwap) ? cycle - 1 : cycle - 4;
          first = (request + 1 > last_host_entry + 7) ? request + 1 : last_host_entry + 7;
          if (at != first) begin
            fail($sformatf("command 0x%03h acted in %0d, expected %0d", req.addr, at, first));
          end
          if (req.addr == EsCmdSwap) begin
            logic [MaxIndices-1:0] mask = req.wdata[7:0] & ((1 << NumIdx) - 1);
            swap_at[at] = mask;
            active_exp ^= mask;
          end else begin
            exp_acc_reg[0] = snap[ring(at - 7)][req.wdata[2:0]][0];
            exp_acc_reg[1] = snap[ring(at - 7)][req.wdata[2:0]][1];
            exp_acc_done = 1;
          end
          return;
        end
        if (op.kind != OpWeight) begin
          lane_entry_check(lane, entry, request, $sformatf("command 0x%03h", req.addr));
          for (longint c = request + 1; c < entry && c > cycle - Ring + 16; c++) begin
            if (!feed_ring[lane][ring(c)]) begin
              fail($sformatf("command 0x%03h in lane %0d entered in %0d, lane free in %0d",
                             req.addr, lane, entry, c));
              break;
            end
          end
        end
        if (lane_ops[lane].exists(entry)) begin
          fail($sformatf("two operations enter lane %0d in cycle %0d", lane, entry));
        end
        if (op.kind == OpRead) exp_read_done = 0;
        lane_ops[lane][entry] = op;
        last_host_entry = entry;
      end
      default: begin
        for (int j = 0; j < 4; j++) begin
          if (req.addr == EsStgMember0 + 14'(4 * j)) stg_member[j] = req.wdata & 32'h8007_03ff;
        end
      end
    endcase
  endtask

  // weight write entry under the write buffer rule, checked once earlier entries are applied
  task automatic weight_entry_check(int lane, longint entry, longint request);
    longint drain_early;
    longint drain_late;
    longint first_early = -1;
    longint first_late = -1;
    longint previous = last_weight_entry[lane];
    lane_entry_check(lane, entry, request, "weight write");
    drain_early = previous + 3;
    drain_late = previous + 4;
    if (last_weight_hit[lane]) begin
      while (drain_early <= entry &&
             reads_ring[lane][ring(drain_early - 2)][last_weight_index[lane]]) begin
        drain_early++;
      end
      if (drain_late < drain_early) drain_late = drain_early;
      while (drain_late <= entry &&
             reads_ring[lane][ring(drain_late - 2)][last_weight_index[lane]]) begin
        drain_late++;
      end
    end else begin
      drain_early = previous;
      drain_late = previous;
    end
    for (longint c = request + 1; c <= entry && first_early < 0; c++) begin
      if (!feed_ring[lane][ring(c)] && c >= previous + 4 && c > drain_early) first_early = c;
    end
    for (longint c = request + 1; c <= entry && first_late < 0; c++) begin
      if (!feed_ring[lane][ring(c)] && c >= previous + 4 && c > drain_late) first_late = c;
    end
    if (first_early < 0) begin
      fail($sformatf("weight write in lane %0d entered in %0d before its buffer was free", lane,
                     entry));
    end else if (first_late >= 0 && entry > first_late) begin
      fail($sformatf("weight write in lane %0d entered in %0d, could enter in %0d", lane, entry,
                     first_late));
    end
  endtask

  // operations of one entry cycle, applied in lane order
  task automatic apply_entry(longint entry, output logic [MaxIndices-1:0] touched,
                             output trig_frame_t [Lanes-1:0] frames);
    touched = '0;
    frames = '0;
    lane_touched = '{'0, '0};
    lane_fill_touched = '{'0, '0};
    for (int l = 0; l < Lanes; l++) begin
      op_t op;
      int result;
      int differ;
      reads_ring[l][ring(entry)] = 0;
      if (!lane_ops[l].exists(entry)) continue;
      op = lane_ops[l][entry];
      lane_ops[l].delete(entry);
      if (op.kind != OpRecord && op.kind != OpEpoch) reads_ring[l][ring(entry)] = ref_read_mask(l, op.slot);
      if (op.kind != OpFeed && feed_ring[l][ring(entry - 1)] && feed_ring[l][ring(entry + 1)]) begin
        host_in_run++;
      end
      case (op.kind)
        OpFeed: begin
          int outcome;
          result = ref_feed(l, op.slot, op.value, int'(op.fill), longint'(op.seq),
                            int'(op.load_count), outcome);
          if (outcome == 1) exp_fills_applied[l]++;
          if (outcome == 2) exp_fills_refused[l]++;
          if (result != 0) exp_updates[l]++;
          if (op.fill) begin
            lane_fill_touched[l] = MaxIndices'(result);
          end else begin
            touched |= MaxIndices'(result);
            lane_touched[l] = MaxIndices'(result);
            if (result != 0) frames[l] = '{valid: 1'b1, frame_id: op.frame_id, stamp: op.stamp};
          end
        end
        OpPrice: void'(ref_price(l, op.slot, op.value, 0, longint'(op.seq), int'(op.load_count)));
        OpReload: begin
          if (ref_price(l, op.slot, op.value, 1, longint'(op.seq), int'(op.load_count)) != 0) begin
            exp_skips[l]++;
          end
        end
        OpWeight: begin
          weight_entry_check(l, entry, op.request);
          result = ref_weight(l, op.slot, op.index, op.bank, op.value);
          if (result != 0) exp_weight_miss[l] = 1;
          last_weight_entry[l] = entry;
          last_weight_index[l] = op.index;
          last_weight_hit[l] = (result == 0);
        end
        OpRecord: begin
          ref_record(l, op.slot, op.record_word, op.member[0], op.member[1], op.member[2],
                     op.member[3]);
        end
        OpRead: begin
          for (int w = 0; w < 19; w++) exp_read[w] = ref_read_word(l, op.slot, w);
          exp_read_done = 1;
        end
        default: ref_epoch(l);
      endcase
      differ = ref_check();
      if (differ != 0) begin
        for (int k = 0; k < MaxIndices; k++) begin
          for (int b = 0; b < 2; b++) begin
            if (differ[2*k+b]) begin
              fail($sformatf("reference: incremental acc %0d/%0d 0x%020h, recomputed 0x%020h", k,
                             b, model_acc(k, b), model_recomputed(k, b)));
            end
          end
        end
      end
    end
  endtask

  // monitor, in the middle of every cycle
  always @(negedge clk) begin
    if (!rst_n) clear_expectations();
    else monitor_cycle();
  end

  task automatic monitor_cycle();
    begin
      logic [MaxIndices-1:0] touched;
      trig_frame_t [Lanes-1:0] frames;

      // register bus
      for (int t = 0; t < 3; t++) begin
        if (reg_req[t].valid && !request_open[t]) begin
          request_open[t] = 1;
          request_start[t] = cycle;
        end
        if (reg_rsp[t].ack) begin
          if (!reg_req[t].valid) fail($sformatf("target %0d acknowledged without a request", t));
          else if (t == TgtEst) est_transaction(reg_req[t], reg_rsp[t], request_start[t]);
          else lookup_transaction(t, reg_req[t], request_start[t]);
          request_open[t] = 0;
        end
      end

      // lookup results and the records of this cycle
      for (int l = 0; l < Lanes; l++) begin
        slot_t expected = exp_slot[l][ring(cycle)];
        event_t expected_event = exp_event[l][ring(cycle)];
        if (slot[l].valid !== expected.valid ||
            (expected.valid && slot[l] !== expected)) begin
          fail($sformatf("lane %0d slot_o %p, expected %p", l, slot[l], expected));
        end
        if (lookup_event[l].valid !== expected_event.valid ||
            (expected_event.valid && lookup_event[l] !== expected_event)) begin
          fail($sformatf("lane %0d event_o %p, expected %p", l, lookup_event[l], expected_event));
        end
        expected = '0;
        expected_event = '0;
        if (trig[l].valid && trig[l].kind == KindCash && init_done[l]) begin
          int found_slot;
          int match_count = ref_lookup(l, trig[l].inst_id, found_slot);
          expected.valid = 1'b1;
          expected.hit = match_count > 0;
          expected.slot = SlotW'(found_slot);
          expected.price = trig[l].price;
          expected.frame_id = trig[l].frame_id;
          expected.channel = trig[l].channel;
          expected.stamp = trig[l].stamp;
          expected.fill = trig[l].fill;
          expected.seq = trig[l].seq;
          expected.load_count = trig[l].load_count;
          exp_lookups[l]++;
          if (match_count == 0) exp_misses[l]++;
          if (match_count > 1) begin
            exp_table_errors[l]++;
            expected_event = '{valid: 1'b1, code: EvTableError, source: 8'(EvSrcLookup + l),
                               data: {4'h0, SlotW'(found_slot), trig[l].inst_id}};
          end
        end
        exp_slot[l][ring(cycle + 3)] = expected;
        exp_event[l][ring(cycle + 3)] = expected_event;
        for (int b = 0; b < 2; b++) begin
          if (pending_seed_valid[l][b]) ref_set_dut_seed(l, b, pending_seed[l][b]);
          pending_seed_valid[l][b] = 0;
        end
      end

      // feed updates entering the lanes
      for (int l = 0; l < Lanes; l++) begin
        bit update = slot[l].valid === 1'b1 && slot[l].hit === 1'b1 && init_done[2] === 1'b1;
        feed_ring[l][ring(cycle)] = update;
        if (update) begin
          op_t op;
          op.kind = OpFeed;
          op.slot = int'(slot[l].slot);
          op.value = slot[l].price;
          op.frame_id = slot[l].frame_id;
          op.stamp = slot[l].stamp;
          op.fill = slot[l].fill;
          op.seq = slot[l].seq;
          op.load_count = slot[l].load_count;
          op.request = cycle;
          if (lane_ops[l].exists(cycle)) begin
            fail($sformatf("host operation and feed update both in lane %0d cycle %0d", l, cycle));
          end
          lane_ops[l][cycle] = op;
          feed_ops_seen++;
        end
      end

      // updates that reach index_o in this cycle
      apply_entry(cycle - 8, touched, frames);
      for (int k = 0; k < MaxIndices; k++) begin
        snap[ring(cycle - 8)][k][0] = (k < NumIdx) ? model_acc(k, 0) : '0;
        snap[ring(cycle - 8)][k][1] = (k < NumIdx) ? model_acc(k, 1) : '0;
      end
      if (swap_at.exists(cycle - 2)) begin
        shown_bank ^= MaxIndices'(swap_at[cycle-2]);
        if (touched & MaxIndices'(swap_at[cycle-2])) swap_with_update++;
        if ((lane_fill_touched[0] | lane_fill_touched[1]) & MaxIndices'(swap_at[cycle-2])) begin
          swap_with_fill++;
        end
        swap_at.delete(cycle - 2);
      end
      if ((lane_touched[0] & lane_touched[1]) != 0) same_cycle_index++;
      if (((lane_touched[0] & lane_fill_touched[1]) | (lane_fill_touched[0] & lane_touched[1])) != 0) begin
        same_cycle_fill++;
      end
      for (int k = 0; k < MaxIndices; k++) begin
        logic [AccW-1:0] expected = (k < NumIdx) ? model_acc(k, int'(shown_bank[k])) : '0;
        if ($isunknown(index_acc[k])) begin
          fail($sformatf("index_o[%0d] unknown", k));
        end else if (shown(k) !== expected) begin
          fail($sformatf("index_o[%0d] 0x%020h, expected bank %0d 0x%020h", k, shown(k),
                         shown_bank[k], expected));
        end
      end
      if (index_upd !== touched) begin
        fail($sformatf("index_upd_o 0x%02h, expected 0x%02h", index_upd, touched));
      end
      for (int l = 0; l < Lanes; l++) begin
        if (lane_trig[l].valid !== frames[l].valid ||
            (frames[l].valid && lane_trig[l] !== frames[l])) begin
          fail($sformatf("lane_trig_o[%0d] %p, expected %p", l, lane_trig[l], frames[l]));
        end
      end
    end
  endtask

  // fills that stage 3 decides against the word of the operation ahead
  int fills_forwarded[Lanes] = '{0, 0};

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (u_index_est.gen_lane[0].u_lane.forward && u_index_est.gen_lane[0].u_lane.price_kind &&
          u_index_est.gen_lane[0].u_lane.s3_carry_q.fill) begin
        fills_forwarded[0]++;
      end
      if (u_index_est.gen_lane[1].u_lane.forward && u_index_est.gen_lane[1].u_lane.price_kind &&
          u_index_est.gen_lane[1].u_lane.s3_carry_q.fill) begin
        fills_forwarded[1]++;
      end
    end
  end

  // drivers
  trig_t trig_queue[Lanes][$];
  bit traffic_on[Lanes] = '{0, 0};
  int traffic_rate[Lanes] = '{100, 100};
  int miss_rate = 0;
  int other_kind_rate = 0;
  entry_t pool[Lanes][$];
  entry_t hot[Lanes][$];
  int hot_rate = 0;
  int fill_rate = 0;
  logic [SeqW-1:0] live_seq[Lanes] = '{'0, '0};
  logic [LoadCountW-1:0] live_load_count[Lanes] = '{'0, '0};

  function automatic int random_price();
    case ($urandom_range(9))
      0: return 32'h8000_0000;
      1: return 32'h7fff_ffff;
      2: return 0;
      3, 4: return int'($urandom);
      default: return 100000 + $urandom_range(2000) - 1000;
    endcase
  endfunction

  function automatic int random_weight();
    case ($urandom_range(9))
      0: return 32'h8000_0000;
      1: return 32'h7fff_ffff;
      2: return -1;
      3, 4: return int'($urandom);
      default: return int'($urandom_range(32'h0004_0000)) - 32'h0002_0000;
    endcase
  endfunction

  function automatic trig_t make_record(int lane, int id, int price);
    trig_t record = '0;
    record.valid = 1'b1;
    record.kind = KindCash;
    record.port = PortW'(lane);
    record.channel = ChanW'($urandom);
    record.frame_id = FrameIdW'($urandom);
    record.stamp = {16'($urandom), $urandom, $urandom};
    record.inst_id = id;
    record.price = price;
    record.size = $urandom;
    record.side = 8'($urandom);
    return record;
  endfunction

  function automatic trig_t random_record(int lane);
    entry_t entry;
    if (other_kind_rate > 0 && $urandom_range(99) < other_kind_rate) begin
      trig_t record = make_record(lane, int'($urandom), random_price());
      record.kind = msg_kind_e'($urandom_range(5));
      if ($urandom_range(3) == 0) record.valid = 1'b0;
      return record;
    end
    if (miss_rate > 0 && $urandom_range(99) < miss_rate) begin
      return make_record(lane, int'($urandom), random_price());
    end
    if (hot[lane].size() > 0 && $urandom_range(99) < hot_rate) begin
      entry = hot[lane][$urandom_range(hot[lane].size() - 1)];
    end else if (pool[lane].size() > 0) begin
      entry = pool[lane][$urandom_range(pool[lane].size() - 1)];
    end else begin
      return '0;
    end
    if (fill_rate == 0) return make_record(lane, entry.id, random_price());
    return sequenced_record(lane, entry.id, $urandom_range(99) < fill_rate);
  endfunction

  function automatic trig_t sequenced_record(int lane, int id, bit fill);
    trig_t record = make_record(lane, id, random_price());
    live_seq[lane] += SeqW'($urandom_range(1, 3));
    if ($urandom_range(199) == 0) live_load_count[lane]++;
    record.seq = live_seq[lane];
    record.load_count = live_load_count[lane];
    if (fill) begin
      record.fill = 1'b1;
      record.seq = live_seq[lane] - SeqW'($urandom_range(40)) + SeqW'($urandom_range(8));
      if ($urandom_range(9) == 0) record.load_count = live_load_count[lane] - 1'b1;
    end
    return record;
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (trig_queue[l].size() > 0) begin
        trig[l] <= trig_queue[l].pop_front();
      end else if (traffic_on[l] && $urandom_range(99) < traffic_rate[l]) begin
        trig[l] <= random_record(l);
      end else begin
        trig[l] <= '0;
      end
    end
  end

  // register bus master, one request per target at a time
  task automatic reg_access(input int target, input bit write, input logic [13:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit err, input bit at_edge = 0);
    longint start;
    if (!at_edge) @(posedge clk);

    // a request at the releasing edge is the caller's own choice
    if (!rst_n && !at_edge) begin
      rdata = '0;
      err = 1'b1;
      return;
    end
    reg_req[target] <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hf};
    start = cycle;
    rdata = '0;
    err = 1'b1;
    forever begin
      @(negedge clk);
      if (!rst_n) break;
      if (reg_rsp[target].ack === 1'b1) begin
        rdata = reg_rsp[target].rdata;
        err = reg_rsp[target].err;
        break;
      end
      if (cycle - start > 200000) $fatal(1, "register request 0x%03h not answered", addr);
    end
    @(posedge clk);
    reg_req[target] <= '0;
  endtask

  task automatic reg_write(int target, logic [13:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit err;
    reg_access(target, 1'b1, addr, wdata, rdata, err);
    if (err && rst_n) fail($sformatf("write 0x%03h of target %0d refused", addr, target));
  endtask

  task automatic reg_read(int target, logic [13:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(target, 1'b0, addr, '0, rdata, err);
    if (err && rst_n) fail($sformatf("read 0x%03h of target %0d refused", addr, target));
  endtask

  task automatic reg_expect(int target, logic [13:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    reg_read(target, addr, rdata);
    if (rdata !== expected) begin
      fail($sformatf("%s read 0x%08h, expected 0x%08h", what, rdata, expected));
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet();
    while (trig_queue[0].size() > 0 || trig_queue[1].size() > 0) @(posedge clk);
    wait_cycles(16);
  endtask

  // host software view of the tables
  int host_seed[Lanes][2];
  bit slot_used[Lanes][4096];
  bit id_used[int];
  int next_price_row[Lanes] = '{0, 0};
  int next_member_row[Lanes][MaxIndices];
  int host_record[Lanes][4096];
  int host_member[Lanes][4096][4];
  entry_t constituents[Lanes][$];

  task automatic host_reset_view();
    for (int l = 0; l < Lanes; l++) begin
      for (int s = 0; s < 4096; s++) begin
        slot_used[l][s] = 0;
        host_record[l][s] = 0;
        for (int j = 0; j < 4; j++) host_member[l][s][j] = 0;
      end
      for (int k = 0; k < MaxIndices; k++) next_member_row[l][k] = 0;
      next_price_row[l] = 0;
      pool[l].delete();
      hot[l].delete();
      constituents[l].delete();
    end
    id_used.delete();
    ref_lookup_reset(1);
  endtask

  function automatic int new_id();
    int id;
    do id = int'($urandom); while (id_used.exists(id));
    id_used[id] = 1;
    return id;
  endfunction

  function automatic int new_slot(int lane);
    int s;
    do s = int'($urandom_range(4095)); while (slot_used[lane][s]);
    slot_used[lane][s] = 1;
    return s;
  endfunction

  task automatic write_seeds(int lane, int seed0, int seed1);
    host_seed[lane][0] = seed0;
    host_seed[lane][1] = seed1;
    ref_set_host_seed(lane, 0, seed0, seed + lane);
    ref_set_host_seed(lane, 1, seed1, seed + lane);
    reg_write(lane, LkSeed0, seed0);
    reg_write(lane, LkSeed1, seed1);
  endtask

  // every bucket that placement changed, staging only the ways that differ
  task automatic flush_buckets(int lane);
    int bank;
    int bucket;
    while (ref_take_dirty(lane, bank, bucket)) begin
      for (int w = 0; w < 4; w++) begin
        int valid;
        int id;
        int slot_number;
        logic [31:0] slot_word;
        ref_host_get_way(lane, bank, bucket, w, valid, id, slot_number);
        slot_word = {valid[0], 19'h0, slot_number[11:0]};
        if (lk_way_id[lane][w] !== id) reg_write(lane, LkWayId + 14'(8 * w), id);
        if (lk_way_slot[lane][w] !== slot_word) reg_write(lane, LkWaySlot + 14'(8 * w), slot_word);
      end
      reg_write(lane, LkBucketWrite, {15'h0, bank[0], 6'h0, bucket[9:0]});
    end
  endtask

  task automatic place(int lane, int id, int slot_number);
    if (!ref_place(lane, id, slot_number)) begin
      fail($sformatf("placement of id 0x%08h in lane %0d failed", id, lane));
    end
  endtask

  task automatic est_stage(logic [13:0] addr, logic [31:0] value, logic [31:0] shadow);
    if (shadow !== value) reg_write(TgtEst, addr, value);
  endtask

  task automatic est_record(int lane, int slot_number, int record_word, int members[4]);
    est_stage(EsStgSlot, slot_number, stg_slot);
    est_stage(EsStgRecord, record_word, stg_record);
    for (int j = 0; j < 4; j++) est_stage(EsStgMember0 + 14'(4 * j), members[j], stg_member[j]);
    reg_write(TgtEst, EsCmdRecord, lane);
    host_record[lane][slot_number] = record_word;
    for (int j = 0; j < 4; j++) host_member[lane][slot_number][j] = members[j];
  endtask

  task automatic est_weight(int lane, int slot_number, int index, int bank, int value);
    est_stage(EsStgSlot, slot_number, stg_slot);
    est_stage(EsStgValue, value, stg_value);
    reg_write(TgtEst, EsCmdWeight, {25'h0, index[2:0], 2'b0, bank[0], lane[0]});
  endtask

  task automatic est_price(int lane, int slot_number, int price, bit reload);
    est_stage(EsStgSlot, slot_number, stg_slot);
    est_stage(EsStgValue, price, stg_value);
    reg_write(TgtEst, EsCmdPrice, {30'h0, reload, lane[0]});
  endtask

  task automatic est_stage_seq(logic [SeqW-1:0] seq, logic [LoadCountW-1:0] load_count);
    est_stage(EsStgSeqLow, seq[31:0], stg_seq_low);
    est_stage(EsStgSeqHigh, seq[63:32], stg_seq_high);
    est_stage(EsStgLoadCount, 32'(load_count), stg_load_count);
  endtask

  // a constituent of random memberships, placed and loaded in the safe order
  task automatic add_constituent(int lane, int memberships, bit load);
    entry_t entry;
    int members[4] = '{0, 0, 0, 0};
    int count = 0;
    int record_word;
    if (next_price_row[lane] >= NumRows) return;
    entry.id = new_id();
    entry.slot = new_slot(lane);
    for (int tries = 0; tries < 16 && count < memberships; tries++) begin
      int k = int'($urandom_range(NumIdx - 1));
      bit taken = 0;
      for (int j = 0; j < count; j++) taken |= (members[j][18:16] == k);
      if (taken || next_member_row[lane][k] >= NumCon) continue;
      members[count] = {1'b1, 12'h0, 3'(k), 6'h0, 10'(next_member_row[lane][k])};
      next_member_row[lane][k]++;
      count++;
    end
    record_word = {1'b1, 18'h0, 13'(next_price_row[lane])};
    next_price_row[lane]++;
    place(lane, entry.id, entry.slot);
    pool[lane].push_back(entry);
    constituents[lane].push_back(entry);
    if (!load) begin
      host_record[lane][entry.slot] = record_word;
      for (int j = 0; j < 4; j++) host_member[lane][entry.slot][j] = members[j];
      return;
    end
    est_record(lane, entry.slot, record_word, members);
    for (int j = 0; j < 4; j++) begin
      if (members[j][31]) begin
        est_weight(lane, entry.slot, int'(members[j][18:16]), 0, random_weight());
        est_weight(lane, entry.slot, int'(members[j][18:16]), 1, random_weight());
      end
    end
    est_price(lane, entry.slot, random_price(), 0);
  endtask

  task automatic wait_ready();
    longint start = cycle;
    while (init_done !== 3'b111) begin
      @(posedge clk);
      if (cycle - start > ClearCycles + 4000) $fatal(1, "init_done never rose");
    end
  endtask

  task automatic build(int per_lane, int others);
    for (int l = 0; l < Lanes; l++) begin
      write_seeds(l, int'($urandom), int'($urandom));
      for (int i = 0; i < per_lane; i++) add_constituent(l, int'($urandom_range(1, 4)), 0);
      for (int i = 0; i < others; i++) begin
        entry_t entry;
        entry.id = new_id();
        entry.slot = new_slot(l);
        place(l, entry.id, entry.slot);
        pool[l].push_back(entry);
      end
      flush_buckets(l);
    end
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < constituents[l].size(); i++) begin
        int s = constituents[l][i].slot;
        int members[4] = host_member[l][s];
        est_record(l, s, host_record[l][s], members);
        for (int j = 0; j < 4; j++) begin
          if (members[j][31]) begin
            est_weight(l, s, int'(members[j][18:16]), 0, random_weight());
            est_weight(l, s, int'(members[j][18:16]), 1, random_weight());
          end
        end
        est_price(l, s, random_price(), 0);
      end
    end
  endtask

  task automatic start_reset();
    rst_n = 1'b0;
    for (int l = 0; l < Lanes; l++) trig_queue[l].delete();
    traffic_on = '{0, 0};
    reg_req = '0;
    trig = '0;
  endtask

  // the reset synchronizer releases on a clock edge
  task automatic release_reset();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  `include "tests_index_est.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    reg_req = '0;
    trig = '0;
    repeat (3) @(posedge clk);
    #2 start_reset();
    repeat (3) @(posedge clk);
    release_reset();
    run_test(test_name);
    wait_cycles(20);
    $display("feed updates %0d, host operations %0d, host operations between updates %0d",
             feed_ops_seen, host_ops_seen, host_in_run);
    $display("swaps over an update %0d, cycles with both lanes on one index %0d",
             swap_with_update, same_cycle_index);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  // cycle watchdog
  longint watchdog_limit = 2000000;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test %s ran past %0d cycles", test_name,
                                       watchdog_limit);
  end

endmodule
