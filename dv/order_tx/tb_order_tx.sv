`timescale 1ns / 1ps

module tb;
  import lpt_pkg::*;
  import order_tx_ref_pkg::*;

`ifndef TXTB_CONTRACTS
  `define TXTB_CONTRACTS 8
`endif

  localparam cfg_t Cfg = '{
    NumIndices: 4,
    NumConstituents: 512,
    NumSlots: 4096,
    NumOrderEntries: 64,
    NumContracts: `TXTB_CONTRACTS,
    NumRespEntries: 256,
    NumRespGroups: 32
  };
  localparam int NumContractsBuilt = `TXTB_CONTRACTS;
  localparam int QueueDepth = 4;
  localparam int MaxErrorsShown = 30;

  // registers
  localparam logic [13:0] RegStatus = 14'h000;
  localparam logic [13:0] RegTemplateLen = 14'h004;
  localparam logic [13:0] RegMaxFrameLen = 14'h008;
  localparam logic [13:0] RegTcpPayloadLen = 14'h00C;
  localparam logic [13:0] RegIpId = 14'h010;
  localparam logic [13:0] RegSendPtr = 14'h014;
  localparam logic [13:0] RegRecvPtr = 14'h018;
  localparam logic [13:0] RegIpCsumBase = 14'h01C;
  localparam logic [13:0] RegTcpCsumBase = 14'h020;
  localparam logic [13:0] RegHostSend = 14'h024;
  localparam logic [13:0] RegHostCtrl = 14'h028;
  localparam logic [13:0] RegHostLen = 14'h02C;
  localparam logic [13:0] RegHostStatus = 14'h030;
  localparam logic [13:0] RegHostPayloadLen = 14'h034;
  localparam logic [13:0] RegHostIpCsumBase = 14'h038;
  localparam logic [13:0] RegHostTcpCsumBase = 14'h03C;
  localparam logic [13:0] RegHostField0 = 14'h0A0;
  localparam logic [13:0] RegHostSent = 14'h0D4;
  localparam logic [13:0] RegFailPurged = 14'h0D8;
  localparam logic [13:0] RegFailPoisoned = 14'h0DC;
  localparam logic [13:0] RegHostBuf0 = 14'h200;
  localparam int HostWaitBound = 32;
  localparam int RequestAhead = 2;
  localparam logic [13:0] RegField0 = 14'h040;
  localparam logic [13:0] RegInstrument0 = 14'h080;
  localparam logic [13:0] RegOrdersSent = 14'h0C0;
  localparam logic [13:0] RegOrdersPoisoned = 14'h0C4;
  localparam logic [13:0] RegOrdersPurged = 14'h0C8;
  localparam logic [13:0] RegPadBeats = 14'h0CC;
  localparam logic [13:0] RegVerdictMissing = 14'h0D0;
  localparam logic [13:0] RegTemplate0 = 14'h100;

  localparam logic [63:0] IdlePayload = 64'h0000_0000_0000_001E;
  localparam logic [63:0] StartPayload = 64'hD555_5555_5555_5578;
  localparam logic [7:0] TerminateType[8] = '{8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1,
                                               8'hFF};
  localparam logic [1:0] SyncData = 2'b10;
  localparam logic [1:0] SyncControl = 2'b01;

  logic clk;
  logic rst_ni;
  order_t order_in;
  logic order_req_valid;
  logic kill;
  fo_state_t fo_state;
  vbus_t [NumPorts-1:0] vbus;
  vsb_t [NumPorts-1:0] vsb;
  tod_t tod;
  logic [31:0] rcv_ptr;
  logic [65:0] tx_block;
  logic order_room;
  release_t release_out;
  order_rpt_t report;
  event_t event_out;
  host_rpt_t host_rpt;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  lpt_order_tx #(
    .Cfg    (Cfg),
    .order_t(order_t),
    .rpt_t  (order_rpt_t),
    .host_t (host_rpt_t),
    .req_t  (reg_req_t),
    .rsp_t  (reg_rsp_t)
  ) dut (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .order_i          (order_in),
    .order_req_valid_i(order_req_valid),
    .kill_i           (kill),
    .fail_i           (fo_state.fail[0]),
    .down_i           (fo_state.down[0]),
    .vbus_i           (vbus),
    .vsb_i            (vsb),
    .tod_i            (tod),
    .rcv_ptr_i        (rcv_ptr),
    .tx_block_o       (tx_block),
    .order_room_o     (order_room),
    .release_o        (release_out),
    .report_o         (report),
    .event_o          (event_out),
    .host_rpt_o       (host_rpt),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp)
  );

  initial begin
    clk = 0;
    forever #1.28 clk = ~clk;
  end

  // the MAC's scoreboard, driven by the broadcasts the tests schedule
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vsb <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (vbus[p].start) begin
          vsb[p].pending[vbus[p].start_id] <= 1'b1;
          vsb[p].bad[vbus[p].start_id] <= 1'b0;
        end
        if (vbus[p].done) begin
          vsb[p].pending[vbus[p].done_id] <= 1'b0;
          vsb[p].bad[vbus[p].done_id] <= !vbus[p].good;
        end
      end
    end
  end

  // time of day, a distinct value every cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tod <= '{sec: 48'h0000_1234_0000, ns: 32'd999_999_000};
    end else if (tod.ns >= 32'd999_999_997) begin
      tod <= '{sec: tod.sec + 1, ns: tod.ns + 3 - 32'd1_000_000_000};
    end else begin
      tod <= '{sec: tod.sec, ns: tod.ns + 3};
    end
  end

  Rng rng;
  string test_name = "none";
  int errors = 0;
  int test_errors = 0;
  int cyc = 0;
  int dump_file;
  int frames_seen = 0;

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (errors <= MaxErrorsShown) $error("[%0d] %s: %s", cyc, test_name, message);
    else if (errors == MaxErrorsShown + 1) $error("further errors not shown");
  endfunction

  // reference model

  class OrderRec;
    order_t ord;
    int o;
    int d = -1;
    int s = -1;
    int e = -1;
    int g = 0;
    int leave = -1;
    bit marked = 0;
    int mark_cycle = -1;
    bit pending[NumPorts];
    bit bad[NumPorts];
    int resolved_at = -1;
    int length;
    int beat_of_end;
    int pad_max;
    int pads = 0;
    int pad_beats = 0;
    bit decided = 0;
    bit inverted = 0;
    bit fail_mark = 0;
    bit fail_poison = 0;
    bit orphaned = 0;
    int c = -1;
    bit missing = 0;
    int consistent = 0;
    bit host = 0;
    bit patched = 0;
    bit invert = 0;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [15:0] ip_id;
    tod_t stamp;
    byte_queue_t frame;
  endclass

  typedef struct {
    bit pending;
    bit write;
    logic [13:0] addr;
    logic [31:0] wdata;
    logic [3:0] wstrb;
    int first;
    logic [31:0] rdata;
    bit err;
  } reg_txn_t;

  OrderRec orders[$];
  OrderRec hosts[$];
  OrderRec queue[$];
  OrderRec current;
  bit frame_since_reset;

  // register state
  logic [7:0] m_template_len;
  logic [10:0] m_max_frame_len;
  logic [15:0] m_tcp_payload_len;
  logic [15:0] m_ip_id;
  logic [31:0] m_send_ptr;
  logic [15:0] m_ip_base;
  logic [15:0] m_tcp_base;
  logic [8:0] m_field[NumFields];
  logic [31:0] m_instrument[MaxContracts];
  logic [31:0] m_template[32];
  logic [31:0] m_orders_sent;
  logic [31:0] m_orders_poisoned;
  logic [31:0] m_orders_purged;
  logic [31:0] m_pad_beats;
  logic [31:0] m_verdict_missing;
  logic [31:0] m_fail_purged;
  logic [31:0] m_fail_poisoned;
  bit m_consistent;
  logic [31:0] m_host_buf[64];
  logic [8:0] m_host_len;
  bit m_host_patch;
  bit m_host_invert;
  logic [15:0] m_host_payload_len;
  logic [15:0] m_host_ip_base;
  logic [15:0] m_host_tcp_base;
  logic [8:0] m_host_field[HostFields];
  bit m_host_pending;
  bit m_host_busy;
  logic [31:0] m_host_sent;
  int m_host_consistent;
  int m_host_send_ack;
  bit m_request_prev;
  int host_wait_max;

  reg_txn_t m_reg;

  // cover points, each must be reached by a full run
  typedef enum int {
    CoverCaptureBroadcast,
    CoverScoreboardGood,
    CoverScoreboardBad,
    CoverReuseBad,
    CoverStartAndDone,
    CoverPadZeroResolved,
    CoverPadMaxGood,
    CoverPadMaxMissing,
    CoverPadMaxZero,
    CoverBadDuringPad,
    CoverGapStart,
    CoverPurgeBlocked,
    CoverKillArrival,
    CoverStartAfterPurge,
    CoverSendPtrWrite,
    CoverQueueFull,
    CoverHostRefused,
    CoverHostHeld,
    CoverHostWaitBound,
    CoverHostKill,
    CoverHostGapStart,
    CoverHostRequestHeld,
    CoverFailPoison,
    CoverFailOrphan,
    CoverFailWithKill,
    CoverFailPurgeBlocked,
    CoverFailPurge,
    CoverLane0
  } cover_e;
  localparam int NumCovers = CoverLane0 + 8;
  int covers[NumCovers];
  string cover_names[NumCovers] = '{"capture_broadcast", "scoreboard_good", "scoreboard_bad",
                                    "reuse_bad", "start_and_done", "pad_zero_resolved",
                                    "pad_max_good", "pad_max_missing", "pad_max_zero",
                                    "bad_during_pad", "gap_start", "purge_blocked",
                                    "kill_arrival", "start_after_purge", "send_ptr_write",
                                    "queue_full", "host_refused", "host_held",
                                    "host_wait_bound", "host_kill", "host_gap_start",
                                    "host_request_held", "fail_poison", "fail_orphan",
                                    "fail_with_kill", "fail_purge_blocked", "fail_purge", "lane0", "lane1", "lane2", "lane3", "lane4",
                                    "lane5", "lane6", "lane7"};
  int last_purge = -10;
  order_rpt_t seen_reports[longint unsigned];
  release_t exp_release[int];
  order_rpt_t exp_report[int];
  event_t exp_event[int];
  host_rpt_t exp_host[int];

  // monitor state
  logic [57:0] descrambler;
  bit rst_seen;
  bit after_reset_first;
  bit room_prev;
  bit mon_in_frame;
  byte_queue_t mon_frame;
  int mon_start;
  reg_rsp_t last_rsp;

  function automatic void model_reset();
    orders.delete();
    queue.delete();
    current = null;
    frame_since_reset = 0;
    m_template_len = 8'd60;
    m_max_frame_len = 11'd1518;
    m_tcp_payload_len = 0;
    m_ip_id = 0;
    m_send_ptr = 0;
    m_ip_base = 0;
    m_tcp_base = 0;
    foreach (m_field[i]) m_field[i] = 0;
    foreach (m_instrument[i]) m_instrument[i] = 0;
    foreach (m_template[i]) m_template[i] = 0;
    m_orders_sent = 0;
    m_orders_poisoned = 0;
    m_orders_purged = 0;
    m_pad_beats = 0;
    m_verdict_missing = 0;
    m_fail_purged = 0;
    m_fail_poisoned = 0;
    m_consistent = 0;
    foreach (m_host_buf[i]) m_host_buf[i] = 0;
    m_host_len = 60;
    m_host_patch = 0;
    m_host_invert = 0;
    m_host_payload_len = 0;
    m_host_ip_base = 0;
    m_host_tcp_base = 0;
    foreach (m_host_field[i]) m_host_field[i] = 0;
    m_host_pending = 0;
    m_host_busy = 0;
    m_host_sent = 0;
    m_host_consistent = 2;
    m_host_send_ack = -1;
    m_request_prev = 0;
    hosts.delete();
    m_reg.pending = 0;
    exp_host.delete();
    exp_release.delete();
    exp_report.delete();
    exp_event.delete();
    room_prev = 0;
    mon_in_frame = 0;
  endfunction

  function automatic logic [31:0] reg_value(logic [13:0] addr, output bit err);
    logic [13:0] word = {addr[13:2], 2'b00};
    err = 0;
    if (word >= RegTemplate0 && word < RegTemplate0 + 14'h080) return m_template[(word-RegTemplate0)>>2];
    if (word >= RegField0 && word < RegField0 + 4 * NumFields) return {23'd0, m_field[(word-RegField0)>>2]};
    if (word >= RegInstrument0 && word < RegInstrument0 + 4 * NumContractsBuilt)
      return m_instrument[(word-RegInstrument0)>>2];
    if (word >= RegHostBuf0 && word < RegHostBuf0 + 14'h100) return m_host_buf[(word-RegHostBuf0)>>2];
    if (word >= RegHostField0 && word < RegHostField0 + 4 * HostFields)
      return {23'd0, m_host_field[(word-RegHostField0)>>2]};
    case (word)
      RegStatus: return {23'd0, status_busy(), 5'd0, 3'(queue.size())};
      RegTemplateLen: return {24'd0, m_template_len};
      RegMaxFrameLen: return {21'd0, m_max_frame_len};
      RegTcpPayloadLen: return {16'd0, m_tcp_payload_len};
      RegIpId: return {16'd0, m_ip_id};
      RegSendPtr: return m_send_ptr;
      RegRecvPtr: return rcv_ptr;
      RegHostSend: return 0;
      RegHostCtrl: return {30'd0, m_host_invert, m_host_patch};
      RegHostLen: return {23'd0, m_host_len};
      RegHostStatus: return {30'd0, m_host_busy, m_host_pending};
      RegHostPayloadLen: return {16'd0, m_host_payload_len};
      RegHostIpCsumBase: return {16'd0, m_host_ip_base};
      RegHostTcpCsumBase: return {16'd0, m_host_tcp_base};
      RegHostSent: return m_host_sent;
      RegIpCsumBase: return {16'd0, m_ip_base};
      RegTcpCsumBase: return {16'd0, m_tcp_base};
      RegOrdersSent: return m_orders_sent;
      RegOrdersPoisoned: return m_orders_poisoned;
      RegOrdersPurged: return m_orders_purged;
      RegPadBeats: return m_pad_beats;
      RegVerdictMissing: return m_verdict_missing;
      RegFailPurged: return m_fail_purged;
      RegFailPoisoned: return m_fail_poisoned;
      default: begin
        err = 1;
        return 0;
      end
    endcase
  endfunction

  function automatic bit host_register(logic [13:0] addr);
    logic [13:0] word = {addr[13:2], 2'b00};
    if (word >= RegHostBuf0 && word < RegHostBuf0 + 14'h100) return 1;
    if (word >= RegHostField0 && word < RegHostField0 + 4 * HostFields) return 1;
    return word inside {RegHostSend, RegHostCtrl, RegHostLen, RegHostPayloadLen, RegHostIpCsumBase,
                        RegHostTcpCsumBase};
  endfunction

  function automatic bit status_busy();
    if (current == null) return 0;
    if (!current.decided) return 1;
    return cyc < current.e + current.g;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] wstrb,
                                        logic [31:0] mask);
    logic [31:0] strobe_mask;
    for (int i = 0; i < 4; i++) strobe_mask[8*i+:8] = {8{wstrb[i]}};
    return ((old & ~strobe_mask) | (wdata & strobe_mask)) & mask;
  endfunction

  function automatic void reg_apply_write(logic [13:0] addr, logic [31:0] wdata, logic [3:0] wstrb);
    logic [13:0] word = {addr[13:2], 2'b00};
    logic [31:0] value;
    if (word >= RegTemplate0 && word < RegTemplate0 + 14'h080) begin
      m_template[(word-RegTemplate0)>>2] = merge(m_template[(word-RegTemplate0)>>2], wdata, wstrb,
                                                 32'hFFFF_FFFF);
    end else if (word >= RegField0 && word < RegField0 + 4 * NumFields) begin
      m_field[(word-RegField0)>>2] = merge(m_field[(word-RegField0)>>2], wdata, wstrb, 32'h17F);
    end else if (word >= RegInstrument0 && word < RegInstrument0 + 4 * NumContractsBuilt) begin
      m_instrument[(word-RegInstrument0)>>2] = merge(m_instrument[(word-RegInstrument0)>>2],
                                                     wdata, wstrb, 32'hFFFF_FFFF);
    end else if (word >= RegHostBuf0 && word < RegHostBuf0 + 14'h100) begin
      m_host_buf[(word-RegHostBuf0)>>2] = merge(m_host_buf[(word-RegHostBuf0)>>2], wdata, wstrb,
                                                32'hFFFF_FFFF);
    end else if (word >= RegHostField0 && word < RegHostField0 + 4 * HostFields) begin
      m_host_field[(word-RegHostField0)>>2] = merge(m_host_field[(word-RegHostField0)>>2], wdata,
                                                    wstrb, 32'h1FF);
    end else begin
      case (word)
        RegTemplateLen: begin
          value = merge(m_template_len, wdata, wstrb, 32'hFF);
          m_template_len = value < 60 ? 8'd60 : value > 128 ? 8'd128 : value[7:0];
        end
        RegMaxFrameLen: m_max_frame_len = merge(m_max_frame_len, wdata, wstrb, 32'h7FF);
        RegTcpPayloadLen: m_tcp_payload_len = merge(m_tcp_payload_len, wdata, wstrb, 32'hFFFF);
        RegIpId: m_ip_id = merge(m_ip_id, wdata, wstrb, 32'hFFFF);
        RegSendPtr: m_send_ptr = merge(m_send_ptr, wdata, wstrb, 32'hFFFF_FFFF);
        RegHostSend: begin
          if (wstrb[0] && wdata[0]) begin
            m_host_pending = 1;
            m_host_busy = 1;
            m_host_send_ack = cyc;
          end
        end
        RegHostCtrl: begin
          if (wstrb[0]) {m_host_invert, m_host_patch} = wdata[1:0];
        end
        RegHostLen: begin
          value = merge(m_host_len, wdata, wstrb, 32'h1FF);
          m_host_len = value < 60 ? 9'd60 : value > 256 ? 9'd256 : value[8:0];
        end
        RegHostPayloadLen: m_host_payload_len = merge(m_host_payload_len, wdata, wstrb, 32'hFFFF);
        RegHostIpCsumBase: m_host_ip_base = merge(m_host_ip_base, wdata, wstrb, 32'hFFFF);
        RegHostTcpCsumBase: m_host_tcp_base = merge(m_host_tcp_base, wdata, wstrb, 32'hFFFF);
        RegIpCsumBase: m_ip_base = merge(m_ip_base, wdata, wstrb, 32'hFFFF);
        RegTcpCsumBase: m_tcp_base = merge(m_tcp_base, wdata, wstrb, 32'hFFFF);
        default: ;
      endcase
    end
  endfunction

  function automatic void field_bytes(int field, OrderRec rec, output byte unsigned value[8]);
    logic [63:0] number;
    foreach (value[i]) value[i] = 0;
    case (field)
      FieldOrderId: number = rec.ord.order_id;
      FieldInstrument: number = m_instrument[rec.ord.req.contract];
      FieldSide: number = rec.ord.req.side == SideSell ? 1 : 0;
      FieldPrice: number = 64'(unsigned'(rec.ord.req.price));
      FieldQty: number = rec.ord.req.qty;
      default: number = 0;
    endcase
    if (field <= FieldQty) begin
      for (int i = 0; i < 8; i++) value[i] = number[8*i+:8];
    end else begin
      case (field)
        FieldIpId: number = {rec.ip_id, 48'd0};
        FieldTcpSeq: number = {rec.seq, 32'd0};
        FieldTcpAck: number = {rec.ack, 32'd0};
        default: number = 0;
      endcase
      for (int i = 0; i < 8; i++) value[i] = number[63-8*i-:8];
    end
  endfunction

  function automatic longint unsigned field_sum(int field, OrderRec rec);
    byte unsigned value[8];
    longint unsigned sum = 0;
    int offset = m_field[field][6:0];
    if (!m_field[field][8]) return 0;
    field_bytes(field, rec, value);
    for (int i = 0; i < FieldLength[field]; i++)
      sum += ((offset + i) % 2 == 0) ? 256 * value[i] : value[i];
    return sum;
  endfunction

  // template with every field patched, taken in the start cycle
  function automatic void build_frame(OrderRec rec);
    byte unsigned value[8];
    logic [15:0] ip_csum;
    logic [15:0] tcp_csum;
    longint unsigned ip_sum = m_ip_base;
    longint unsigned tcp_sum = m_tcp_base;
    int length = m_template_len;

    rec.length = length;
    rec.beat_of_end = length / 8;
    rec.pad_max = (m_max_frame_len >= length + 4) ? (m_max_frame_len - length - 4) / 8 : 0;
    rec.frame.delete();
    for (int i = 0; i < length; i++) rec.frame.push_back(m_template[i/4][8*(i%4)+:8]);

    ip_sum += field_sum(FieldIpId, rec);
    foreach (FieldLength[field])
      if (field <= FieldTcpAck && field != FieldIpId) tcp_sum += field_sum(field, rec);
    ip_csum = ~fold16(ip_sum);
    tcp_csum = ~fold16(tcp_sum);

    // lowest-numbered field last, so it wins an overlap
    for (int field = NumFields - 1; field >= 0; field--) begin
      int offset = m_field[field][6:0];
      if (!m_field[field][8]) continue;
      if (field == FieldIpCsum) value = '{ip_csum[15:8], ip_csum[7:0], 0, 0, 0, 0, 0, 0};
      else if (field == FieldTcpCsum) value = '{tcp_csum[15:8], tcp_csum[7:0], 0, 0, 0, 0, 0, 0};
      else field_bytes(field, rec, value);
      for (int i = 0; i < FieldLength[field]; i++)
        if (offset + i < length) rec.frame[offset+i] = value[i];
    end

    // a real packet gets its checksums by full recomputation, which must match the sum rule
    if (m_consistent) begin
      logic [15:0] ip_full = ipv4_checksum(rec.frame);
      logic [15:0] tcp_full = tcp_checksum(rec.frame);
      if (ip_full != ip_csum || tcp_full != tcp_csum)
        fail($sformatf("reference: recomputed checksums %04x %04x, sum rule %04x %04x", ip_full,
                       tcp_full, ip_csum, tcp_csum));
      rec.frame[m_field[FieldIpCsum][6:0]] = ip_full[15:8];
      rec.frame[m_field[FieldIpCsum][6:0]+1] = ip_full[7:0];
      rec.frame[m_field[FieldTcpCsum][6:0]] = tcp_full[15:8];
      rec.frame[m_field[FieldTcpCsum][6:0]+1] = tcp_full[7:0];
    end
  endfunction

  function automatic void host_field_bytes(int field, OrderRec rec, logic [15:0] ip_csum,
                                          logic [15:0] tcp_csum, output byte unsigned value[4]);
    logic [31:0] number;
    case (field)
      HostFieldIpId: number = {rec.ip_id, 16'd0};
      HostFieldTcpSeq: number = rec.seq;
      HostFieldTcpAck: number = rec.ack;
      HostFieldIpCsum: number = {ip_csum, 16'd0};
      default: number = {tcp_csum, 16'd0};
    endcase
    for (int i = 0; i < 4; i++) value[i] = number[31-8*i-:8];
  endfunction

  function automatic longint unsigned host_field_sum(int field, OrderRec rec);
    byte unsigned value[4];
    longint unsigned sum = 0;
    int offset = m_host_field[field][7:0];
    if (!m_host_field[field][8]) return 0;
    host_field_bytes(field, rec, 0, 0, value);
    for (int i = 0; i < HostFieldLength[field]; i++)
      sum += ((offset + i) % 2 == 0) ? 256 * value[i] : value[i];
    return sum;
  endfunction

  // host buffer bytes, patched when asked, taken in the start cycle
  function automatic void build_host_frame(OrderRec rec);
    byte unsigned value[4];
    logic [15:0] ip_csum;
    logic [15:0] tcp_csum;
    int length = m_host_len;

    rec.length = length;
    rec.beat_of_end = length / 8;
    rec.pad_max = 0;
    rec.frame.delete();
    for (int i = 0; i < length; i++) rec.frame.push_back(m_host_buf[i/4][8*(i%4)+:8]);
    if (!rec.patched) return;

    ip_csum = ~fold16(m_host_ip_base + host_field_sum(HostFieldIpId, rec));
    tcp_csum = ~fold16(m_host_tcp_base + host_field_sum(HostFieldTcpSeq, rec) +
                       host_field_sum(HostFieldTcpAck, rec));
    for (int field = HostFields - 1; field >= 0; field--) begin
      int offset = m_host_field[field][7:0];
      if (!m_host_field[field][8]) continue;
      host_field_bytes(field, rec, ip_csum, tcp_csum, value);
      for (int i = 0; i < HostFieldLength[field]; i++)
        if (offset + i < length && offset + i >= 8) rec.frame[offset+i] = value[i];
    end

    if (m_host_consistent == 1) begin
      logic [15:0] ip_full = ipv4_checksum(rec.frame);
      logic [15:0] tcp_full = tcp_checksum(rec.frame);
      if (ip_full != ip_csum || tcp_full != tcp_csum)
        fail($sformatf("reference: host frame checksums %04x %04x, sum rule %04x %04x", ip_full,
                       tcp_full, ip_csum, tcp_csum));
    end
  endfunction

  function automatic bit any_pending(OrderRec rec);
    for (int p = 0; p < NumPorts; p++) if (rec.ord.req.trig[p].valid && rec.pending[p]) return 1;
    return 0;
  endfunction

  function automatic bit any_bad(OrderRec rec);
    for (int p = 0; p < NumPorts; p++) if (rec.ord.req.trig[p].valid && rec.bad[p]) return 1;
    return 0;
  endfunction

  function automatic void decide(OrderRec rec, int x);
    logic [31:0] crc;
    int expected_pad;
    rec.decided = 1;
    rec.pad_beats = rec.pads;
    rec.missing = any_pending(rec);
    rec.inverted = rec.missing || any_bad(rec) || rec.invert || rec.fail_poison;

    // the pad formula of the specification must agree with the decisions taken cycle by cycle
    if (rec.missing) expected_pad = rec.pad_max;
    else if (rec.resolved_at < 0) expected_pad = 0;
    else expected_pad = rec.resolved_at + 2 - rec.s - rec.beat_of_end;
    if (expected_pad < 0) expected_pad = 0;
    if (expected_pad > rec.pad_max) expected_pad = rec.pad_max;
    if (expected_pad != rec.pad_beats)
      fail($sformatf("reference: pad %0d by decision, %0d by formula", rec.pad_beats, expected_pad));

    if (rec.pad_beats == 0 && rec.resolved_at >= rec.o && !rec.missing) covers[CoverPadZeroResolved]++;
    if (rec.pad_beats == rec.pad_max && rec.pad_max > 0 && !rec.missing) covers[CoverPadMaxGood]++;
    if (rec.missing && rec.pad_max > 0) covers[CoverPadMaxMissing]++;
    if (rec.missing && rec.pad_max == 0) covers[CoverPadMaxZero]++;
    covers[CoverLane0+(rec.length+4)%8]++;

    for (int i = 0; i < 8 * rec.pad_beats; i++) rec.frame.push_back(0);
    crc = crc32(rec.frame, rec.frame.size());
    if (rec.inverted) crc = ~crc;
    for (int i = 0; i < 4; i++) rec.frame.push_back(crc[8*i+:8]);
    rec.e = rec.s + 1 + rec.frame.size() / 8;
    rec.g = (rec.frame.size() % 8 <= 3) ? 1 : 2;

    // the first fcs byte is encoded in the cycle after the decision, which the specification
    // gives from the frame length
    rec.c = x + 1;
    if (rec.c != ((rec.frame.size() % 8 >= 4) ? rec.e - 1 : rec.e - 2))
      fail($sformatf("reference: fcs encoded in %0d by decision, e %0d, length %0d", rec.c, rec.e,
                     rec.frame.size()));

    if (rec.host) begin
      exp_host[rec.e] = '{
          valid: 1'b1,
          tx_stamp: rec.stamp,
          length: 9'(rec.length),
          patched: rec.patched,
          tcp_seq: rec.patched ? rec.seq : 32'd0,
          tcp_ack: rec.patched ? rec.ack : 32'd0,
          fcs_inverted: rec.invert
      };
      return;
    end
    expect_frame_end(rec);
  endfunction

  function automatic void expect_frame_end(OrderRec rec);
    resolve_e resolve;
    resolve = rec.fail_poison ? ResolvePoisoned : (rec.orphaned ? ResolveOrphaned : ResolveNone);
    exp_report[rec.e] = '{
        order: rec.ord,
        tx_stamp: rec.stamp,
        tcp_seq: rec.seq,
        pad_beats: 8'(rec.pad_beats),
        fcs_inverted: rec.inverted,
        resolve: resolve
    };
    if (rec.inverted) begin
      exp_release[rec.e] = '{
          valid: 1'b1,
          entry: rec.ord.entry,
          contract: rec.ord.req.contract,
          side: rec.ord.req.side,
          qty: rec.ord.req.qty,
          session: 1'b0,
          resolve: rec.fail_poison ? ResolvePoisoned : ResolveNone
      };
      exp_event[rec.e] = '{
          valid: 1'b1,
          code: EvOrderPoisoned,
          source: 8'(EvSrcOrderTx),
          data: {16'd0, 8'(rec.pad_beats), 6'd0, rec.fail_poison, rec.missing, 5'd0,
                 rec.ord.req.contract, 2'd0, rec.ord.entry}
      };
    end
  endfunction

  // a session failure in cycle x meets an order frame that started in x or earlier
  function automatic void failure_hit(OrderRec rec, int x);
    if (!rec.decided || x <= rec.c) begin
      covers[CoverFailPoison]++;
      if (rec.decided && !rec.fail_poison) begin
        if (!rec.inverted)
          for (int i = rec.frame.size() - 4; i < rec.frame.size(); i++) rec.frame[i] = ~rec.frame[i];
        rec.inverted = 1;
      end
      rec.fail_poison = 1;
      if (rec.decided) expect_frame_end(rec);
    end else if (x <= rec.e && !rec.inverted) begin
      covers[CoverFailOrphan]++;
      rec.orphaned = 1;
      expect_frame_end(rec);
    end
  endfunction

  function automatic void apply_broadcast(OrderRec rec, int x);
    for (int p = 0; p < NumPorts; p++) begin
      if (!rec.ord.req.trig[p].valid || !rec.pending[p]) continue;
      if (vbus[p].done && vbus[p].done_id == rec.ord.req.trig[p].frame_id) begin
        rec.pending[p] = 0;
        rec.bad[p] = !vbus[p].good;
        rec.resolved_at = x;
        if (x == rec.o) covers[CoverCaptureBroadcast]++;
        if (vbus[p].start && vbus[p].start_id == rec.ord.req.trig[p].frame_id)
          covers[CoverStartAndDone]++;
        if (!vbus[p].good && rec.d >= 0 && x >= rec.d + rec.beat_of_end) covers[CoverBadDuringPad]++;
      end else if (vbus[p].start && vbus[p].start_id == rec.ord.req.trig[p].frame_id) begin
        rec.pending[p] = 0;
        rec.bad[p] = 1;
        rec.resolved_at = x;
        covers[CoverReuseBad]++;
      end
    end
  endfunction

  function automatic bit port_free(int x);
    if (!frame_since_reset) return 1;
    if (!current.decided) return 0;
    return x >= current.e + current.g;
  endfunction

  function automatic logic [65:0] expected_block(int x);
    logic [63:0] payload = 0;
    int beat;
    int count;
    if (current == null || x < current.s) return {IdlePayload, SyncControl};
    if (x == current.s) return {StartPayload, SyncControl};
    if (!current.decided && (x - current.s - 1) * 8 + 7 >= current.length + 8 * current.pads) begin
      fail("reference: block needed before the pad decision");
      return {IdlePayload, SyncControl};
    end
    if (current.e >= 0 && x > current.e) return {IdlePayload, SyncControl};
    beat = x - current.s - 1;
    if (x == current.e) begin
      count = current.frame.size() % 8;
      payload[7:0] = TerminateType[count];
      for (int i = 0; i < count; i++) payload[8*(i+1)+:8] = current.frame[8*beat+i];
      return {payload, SyncControl};
    end
    for (int i = 0; i < 8; i++) begin
      int index = 8 * beat + i;
      payload[8*i+:8] = index < current.frame.size() ? current.frame[index] : 8'h00;
    end
    return {payload, SyncData};
  endfunction

  function automatic logic [63:0] descramble(logic [63:0] scrambled);
    logic [63:0] plain;
    for (int i = 0; i < 64; i++) begin
      plain[i] = scrambled[i] ^ descrambler[38] ^ descrambler[57];
      descrambler = {descrambler[56:0], scrambled[i]};
    end
    return plain;
  endfunction

  function automatic string block_text(logic [65:0] block);
    return $sformatf("%b:%016x", block[1:0], block[65:2]);
  endfunction

  // monitor side: frames as decoded from the wire
  function automatic void monitor_block(int x, logic [65:0] block);
    logic [7:0] block_type = block[9:2];
    if (block[1:0] == SyncData) begin
      if (mon_in_frame) for (int i = 0; i < 8; i++) mon_frame.push_back(block[2+8*i+:8]);
      return;
    end
    if (block_type == 8'h78) begin
      mon_in_frame = 1;
      mon_start = x;
      mon_frame.delete();
      return;
    end
    for (int count = 0; count < 8; count++) begin
      if (block_type == TerminateType[count] && mon_in_frame) begin
        string text = "";
        for (int i = 0; i < count; i++) mon_frame.push_back(block[10+8*i+:8]);
        foreach (mon_frame[i]) text = {text, $sformatf("%02x", mon_frame[i])};
        frames_seen++;
        $fdisplay(dump_file, "F %0d %0d %0d %0d %s", mon_start, x,
                  current != null ? current.consistent : 0, current != null && current.inverted,
                  text);
        mon_in_frame = 0;
      end
    end
  endfunction

  function automatic void check_outputs(int x);
    logic [65:0] block;
    logic [65:0] expected;
    release_t release_expected = '0;
    order_rpt_t report_expected = '0;
    event_t event_expected = '0;
    host_rpt_t host_expected = '0;

    // wire
    block = {descramble(tx_block[65:2]), tx_block[1:0]};
    expected = expected_block(x);
    if (block !== expected)
      fail($sformatf("tx block %s, expected %s", block_text(block), block_text(expected)));
    monitor_block(x, block);

    // order room
    if (order_room !== (queue.size() + (order_in.req.valid ? 1 : 0) <= QueueDepth - 1))
      fail($sformatf("order_room_o %b with %0d queued", order_room, queue.size()));

    // frame end outputs
    if (exp_release.exists(x)) begin
      release_expected = exp_release[x];
      exp_release.delete(x);
    end
    if (release_out.valid !== release_expected.valid ||
        (release_expected.valid && release_out !== release_expected))
      fail($sformatf("release_o %p, expected %p", release_out, release_expected));
    if (report.order.req.valid === 1'b1) seen_reports[report.order.order_id] = report;
    if (exp_report.exists(x)) begin
      report_expected = exp_report[x];
      exp_report.delete(x);
    end
    if (report.order.req.valid !== report_expected.order.req.valid ||
        (report_expected.order.req.valid && report !== report_expected))
      fail($sformatf({"report_o id %x seq %x pad %0d inv %b stamp %x resolve %0d, expected id %x ",
                      "seq %x pad %0d inv %b stamp %x resolve %0d"},
                     report.order.order_id, report.tcp_seq, report.pad_beats, report.fcs_inverted,
                     report.tx_stamp, report.resolve, report_expected.order.order_id,
                     report_expected.tcp_seq, report_expected.pad_beats,
                     report_expected.fcs_inverted, report_expected.tx_stamp,
                     report_expected.resolve));
    if (exp_host.exists(x)) begin
      host_expected = exp_host[x];
      exp_host.delete(x);
    end
    if (host_rpt.valid !== host_expected.valid ||
        (host_expected.valid && host_rpt !== host_expected))
      fail($sformatf("host_rpt_o %p, expected %p", host_rpt, host_expected));
    if (exp_event.exists(x)) begin
      event_expected = exp_event[x];
      exp_event.delete(x);
    end
    if (event_out.valid !== event_expected.valid ||
        (event_expected.valid && event_out !== event_expected))
      fail($sformatf("event_o %p, expected %p", event_out, event_expected));

    // register bus
    if (m_reg.pending && x == m_reg.first + 1) begin
      if (reg_rsp.ack !== 1'b1) begin
        fail($sformatf("no ack for the access to %03x of cycle %0d", m_reg.addr, m_reg.first));
      end else begin
        if (reg_rsp.err !== m_reg.err)
          fail($sformatf("err %b at %03x, expected %b", reg_rsp.err, m_reg.addr, m_reg.err));
        if (!m_reg.write && !m_reg.err && reg_rsp.rdata !== m_reg.rdata)
          fail($sformatf("read %03x gave %08x, expected %08x", m_reg.addr, reg_rsp.rdata,
                         m_reg.rdata));
      end
    end else if (reg_rsp.ack !== 1'b0) begin
      fail("ack without a request");
    end
  endfunction

  function automatic void model_step(int x);
    OrderRec arriving = null;
    bit write_now = 0;

    // register request first seen in this cycle reads the values of this cycle
    if (reg_req.valid && !m_reg.pending) begin
      m_reg.pending = 1;
      m_reg.first = x;
      m_reg.write = reg_req.write;
      m_reg.addr = reg_req.addr;
      m_reg.wdata = reg_req.wdata;
      m_reg.wstrb = reg_req.wstrb;
      m_reg.rdata = reg_value(reg_req.addr, m_reg.err);
      if (reg_req.write && host_register(reg_req.addr) && m_host_busy) begin
        m_reg.err = 1;
        covers[CoverHostRefused]++;
      end
    end else if (m_reg.pending && x > m_reg.first && reg_req.valid &&
                 (reg_req.write != m_reg.write || reg_req.addr != m_reg.addr)) begin
      fail("register request changed before its ack");
    end

    // a failure can still change the report of this cycle
    if (fail_now(x) && current != null && !current.host && x > current.d) failure_hit(current, x);

    check_outputs(x);
    room_prev = order_room;

    if (current != null && x == current.s) current.stamp = tod;

    // pad decision of the frame in flight
    if (current != null && !current.decided && x == current.d + current.beat_of_end + current.pads) begin
      if (!any_pending(current) || current.pads == current.pad_max) decide(current, x);
      else current.pads++;
    end

    // frame end counters at the edge that ends e - 1
    if (current != null && current.decided && current.host && x == current.e - 1) begin
      if (current.patched && !current.inverted) m_send_ptr += m_host_payload_len;
      m_host_sent++;
      m_host_busy = 0;
    end else if (current != null && current.decided && x == current.e - 1) begin
      if (!current.inverted) m_send_ptr += m_tcp_payload_len;
      m_orders_sent++;
      if (current.inverted) m_orders_poisoned++;
      if (current.fail_poison) m_fail_poisoned++;
      m_pad_beats += current.pad_beats;
      if (current.missing) m_verdict_missing++;
    end

    // kill marks the queue and the arriving order
    if (kill && (m_host_pending || (current != null && current.host && !(current.decided &&
                                                                         x >= current.e))))
      covers[CoverHostKill]++;
    if (kill) begin
      foreach (queue[i]) begin
        if (!queue[i].marked) begin
          queue[i].marked = 1;
          queue[i].mark_cycle = x;
          queue[i].fail_mark = fail_now(x) || down_now(x);
          if (queue[i].fail_mark) covers[CoverFailWithKill]++;
        end
      end
    end

    // queue head leaves by purge or starts
    if (queue.size() > 0) begin
      OrderRec head = queue[0];
      if (head.marked && head.mark_cycle < x && head.fail_mark) begin
        if (current != null && current.decided && !current.host && x == current.e - 1)
          covers[CoverFailPurgeBlocked]++;
        else begin
          head.leave = x;
          last_purge = x;
          exp_release[x+1] = '{
              valid: 1'b1,
              entry: head.ord.entry,
              contract: head.ord.req.contract,
              side: head.ord.req.side,
              qty: head.ord.req.qty,
              session: 1'b0,
              resolve: ResolvePurged
          };
          exp_report[x+1] = '{
              order: head.ord,
              tx_stamp: '0,
              tcp_seq: '0,
              pad_beats: '0,
              fcs_inverted: 1'b0,
              resolve: ResolvePurged
          };
          m_fail_purged++;
          covers[CoverFailPurge]++;
          void'(queue.pop_front());
        end
      end else if (head.marked && head.mark_cycle < x) begin
        if (current != null && current.decided && !current.host && current.inverted &&
            x == current.e - 1)
          covers[CoverPurgeBlocked]++;
        else begin
          head.leave = x;
          last_purge = x;
          exp_release[x+1] = '{
              valid: 1'b1,
              entry: head.ord.entry,
              contract: head.ord.req.contract,
              side: head.ord.req.side,
              qty: head.ord.req.qty,
              session: 1'b0,
              resolve: ResolveNone
          };
          m_orders_purged++;
          void'(queue.pop_front());
        end
      end else if (!head.marked && !kill && !down_now(x) && port_free(x)) begin
        if (frame_since_reset && x == current.e + current.g) covers[CoverGapStart]++;
        if (x == last_purge + 1) covers[CoverStartAfterPurge]++;
        head.d = x;
        head.s = x + 1;
        head.seq = m_send_ptr;
        head.ack = rcv_ptr;
        head.ip_id = m_ip_id;
        build_frame(head);
        head.consistent = m_consistent;
        current = head;
        frame_since_reset = 1;
        m_ip_id++;
        void'(queue.pop_front());
        if (fail_now(x)) failure_hit(current, x);
      end
      if (m_host_pending) covers[CoverHostHeld]++;
    end else if (m_host_pending && !order_in.req.valid && port_free(x) &&
                 (order_req_valid || m_request_prev)) begin
      covers[CoverHostRequestHeld]++;
    end else if (m_host_pending && !order_in.req.valid && port_free(x)) begin
      OrderRec host = new();
      if (frame_since_reset && x == current.e + current.g) covers[CoverHostGapStart]++;
      host.host = 1;
      host.o = x;
      host.d = x;
      host.s = x + 1;
      host.seq = m_send_ptr;
      host.ack = rcv_ptr;
      host.ip_id = m_ip_id;
      host.patched = m_host_patch;
      host.invert = m_host_invert;
      host.consistent = m_host_consistent;
      build_host_frame(host);
      current = host;
      frame_since_reset = 1;
      if (host.patched) m_ip_id++;
      m_host_pending = 0;
      hosts.push_back(host);
    end

    // a failure or a down session marks what is left in the queue
    if (fail_now(x) || down_now(x)) begin
      foreach (queue[i]) begin
        if (!queue[i].marked) begin
          queue[i].marked = 1;
          queue[i].mark_cycle = x;
          queue[i].fail_mark = 1;
        end
      end
    end

    // arriving order captures its triggers from the scoreboard
    if (order_in.req.valid) begin
      if (kill) covers[CoverKillArrival]++;
      if (queue.size() == QueueDepth - 1) covers[CoverQueueFull]++;
      arriving = new();
      arriving.ord = order_in;
      arriving.o = x;
      arriving.marked = kill || fail_now(x) || down_now(x);
      arriving.mark_cycle = arriving.marked ? x : -1;
      arriving.fail_mark = fail_now(x) || down_now(x);
      for (int p = 0; p < NumPorts; p++) begin
        arriving.pending[p] = vsb[p].pending[order_in.req.trig[p].frame_id];
        arriving.bad[p] = !arriving.pending[p] && vsb[p].bad[order_in.req.trig[p].frame_id];
        if (order_in.req.trig[p].valid && !arriving.pending[p])
          covers[arriving.bad[p] ? CoverScoreboardBad : CoverScoreboardGood]++;
      end
      orders.push_back(arriving);
    end

    // broadcasts of this cycle
    foreach (queue[i]) apply_broadcast(queue[i], x);
    if (current != null && !current.decided) apply_broadcast(current, x);
    if (arriving != null) begin
      apply_broadcast(arriving, x);
      if (queue.size() >= QueueDepth) fail("order arrived at a full queue");
      else queue.push_back(arriving);
    end

    m_request_prev = order_req_valid;

    // register write at the edge that ends its ack cycle
    if (m_reg.pending && x == m_reg.first + 1) begin
      if (m_reg.write && m_reg.addr[13:2] == RegSendPtr[13:2] && current != null &&
          current.decided && !current.inverted && x == current.e - 1)
        covers[CoverSendPtrWrite]++;
      if (m_reg.write && !m_reg.err) reg_apply_write(m_reg.addr, m_reg.wdata, m_reg.wstrb);
      m_reg.pending = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      model_reset();
      rst_seen = 1;
      if (tx_block !== {IdlePayload, SyncControl})
        fail($sformatf("tx block %s in reset", block_text(tx_block)));
      if (order_room !== 1'b0 || release_out.valid !== 1'b0 || report.order.req.valid !== 1'b0 ||
          event_out.valid !== 1'b0 || reg_rsp.ack !== 1'b0)
        fail("an output valid in reset");
    end else if (rst_seen) begin
      // first cycle after reset
      rst_seen = 0;
      descrambler = '1;
      if (tx_block !== {IdlePayload, SyncControl})
        fail($sformatf("tx block %s in the first cycle after reset", block_text(tx_block)));
      if (order_room !== 1'b0 || release_out.valid !== 1'b0 || report.order.req.valid !== 1'b0 ||
          event_out.valid !== 1'b0)
        fail("an output valid in the first cycle after reset");
      if (reg_req.valid) begin
        m_reg.pending = 1;
        m_reg.first = cyc;
        m_reg.write = reg_req.write;
        m_reg.addr = reg_req.addr;
        m_reg.wdata = reg_req.wdata;
        m_reg.wstrb = reg_req.wstrb;
        m_reg.rdata = reg_value(reg_req.addr, m_reg.err);
      end
      if (order_in.req.valid) fail("testbench: order in the first cycle after reset");
      room_prev = 0;
      m_request_prev = order_req_valid;
    end else begin
      model_step(cyc);
    end
    last_rsp = reg_rsp;
    cyc = cyc + 1;
  end

  // stimulus

  typedef struct {
    order_t ord;
    int earliest;
  } pending_order_t;

  pending_order_t order_fifo[$];
  order_t staged[int];
  bit sched_request[int];
  int driven_cycle = -1;
  vbus_t sched_vbus[NumPorts][int];
  bit sched_kill[int];
  bit sched_fail[int];
  int down_from = -1;
  int down_until = -1;
  int sent_cycle[longint unsigned];
  logic [3:0] next_frame_id[NumPorts];
  longint unsigned order_counter;

  // reset falls after time zero, so the asynchronous reset sees an edge from any start state
  initial begin
    rst_ni = 1;
    order_in = '0;
    order_req_valid = 0;
    kill = 0;
    fo_state = '0;
    rcv_ptr = 32'h0BAD_CAFE;
    vbus = '0;
    reg_req = '0;
    #0.5 rst_ni = 0;
  end

  // risk gate: a request two cycles ahead of its order, made only when room in the next cycle is
  // certain, so refused requests come from the schedule alone
  function automatic bit room_ahead(int x);
    return queue.size() + order_in.req.valid + staged.exists(x + 1) <= QueueDepth - 1;
  endfunction

  function automatic void issue_request(int x);
    if (order_req_valid || !rst_ni || rst_seen) return;
    if (sched_request.exists(x)) begin
      sched_request.delete(x);
      order_req_valid = 1;
    end else if (order_fifo.size() > 0 && order_fifo[0].earliest <= x + RequestAhead &&
                 room_ahead(x)) begin
      staged[x+RequestAhead] = order_fifo[0].ord;
      void'(order_fifo.pop_front());
      order_req_valid = 1;
    end
  endfunction

  // stimulus of each cycle is applied at its falling edge
  always @(negedge clk) begin
    order_t next_order;
    next_order = '0;
    if (staged.exists(cyc)) begin
      next_order = staged[cyc];
      staged.delete(cyc);
      if (!room_prev) fail("testbench: order sent without room");
      sent_cycle[next_order.order_id] = cyc;
    end
    order_in = next_order;
    order_req_valid = 0;
    issue_request(cyc);
    driven_cycle = cyc;
    kill = sched_kill.exists(cyc);
    if (kill) sched_kill.delete(cyc);
    fo_state = '0;
    fo_state.fail[0] = sched_fail.exists(cyc);
    if (fo_state.fail[0]) sched_fail.delete(cyc);
    fo_state.down[0] = (cyc >= down_from) && (cyc < down_until);
    for (int p = 0; p < NumPorts; p++) begin
      if (sched_vbus[p].exists(cyc)) begin
        vbus[p] = sched_vbus[p][cyc];
        sched_vbus[p].delete(cyc);
      end else begin
        vbus[p] = '0;
      end
    end
  end

  task automatic next_cycle();
    @(negedge clk);
    #0.1;
  endtask

  task automatic wait_until(int target);
    while (cyc < target) next_cycle();
  endtask

  task automatic wait_cycles(int count);
    wait_until(cyc + count);
  endtask

  function automatic void schedule_check(int at);
    if (at <= cyc) fail($sformatf("testbench: stimulus scheduled for cycle %0d at cycle %0d", at, cyc));
  endfunction

  function automatic void frame_start(int port, logic [3:0] id, int at);
    vbus_t item;
    schedule_check(at);
    item = sched_vbus[port].exists(at) ? sched_vbus[port][at] : '0;
    if (item.start) fail($sformatf("testbench: two starts on port %0d in cycle %0d", port, at));
    item.start = 1;
    item.start_id = id;
    sched_vbus[port][at] = item;
  endfunction

  function automatic void frame_done(int port, logic [3:0] id, bit good, int at);
    vbus_t item;
    schedule_check(at);
    item = sched_vbus[port].exists(at) ? sched_vbus[port][at] : '0;
    if (item.done) fail($sformatf("testbench: two verdicts on port %0d in cycle %0d", port, at));
    item.done = 1;
    item.done_id = id;
    item.good = good;
    sched_vbus[port][at] = item;
  endfunction

  // a new frame on a port, pending from the cycle after at
  function automatic logic [3:0] open_frame(int port, int at);
    logic [3:0] id = next_frame_id[port];
    next_frame_id[port]++;
    frame_start(port, id, at);
    return id;
  endfunction

  function automatic bit fail_now(int x);
    return fo_state.fail[0] === 1'b1;
  endfunction

  function automatic bit down_now(int x);
    return fo_state.down[0] === 1'b1;
  endfunction

  // the session fails in cycle at and stays down for the given number of cycles after it
  function automatic void schedule_failure(int at, int down_cycles);
    schedule_check(at);
    sched_fail[at] = 1;
    down_from = at + 1;
    down_until = at + 1 + down_cycles;
  endfunction

  function automatic void schedule_kill(int at);
    schedule_check(at);
    sched_kill[at] = 1;
  endfunction

  function automatic order_t random_order();
    order_t ord;
    ord = '0;
    ord.req.valid = 1;
    ord.req.contract = rng.range(0, NumContractsBuilt - 1);
    ord.req.side = side_e'(rng.range(0, 1));
    ord.req.price = rng.next32();
    ord.req.qty = rng.chance(30) ? rng.next32() : rng.range(1, 1000);
    ord.req.trig_port = rng.range(0, 2);
    ord.req.index = rng.range(0, 7);
    ord.req.index_term = {rng.next32(), rng.next32()};
    ord.req.basis = rng.next64();
    ord.req.fair = rng.next64();
    ord.req.book = {rng.next64(), rng.next64()};
    ord.entry = rng.range(0, 63);
    order_counter++;
    ord.order_id = {58'(order_counter), ord.entry};
    for (int p = 0; p < NumPorts; p++) ord.req.trig[p].stamp = {rng.next32(), rng.next64()};
    return ord;
  endfunction

  function automatic void set_trigger(ref order_t ord, input int port, input logic [3:0] id);
    ord.req.trig[port].valid = 1;
    ord.req.trig[port].frame_id = id;
  endfunction

  // an order due two cycles ahead is requested at once when this cycle's stimulus is out
  function automatic void send_order(order_t ord, int at);
    pending_order_t item;
    schedule_check(at);
    item.ord = ord;
    item.earliest = at;
    order_fifo.push_back(item);
    if (driven_cycle == cyc) issue_request(cyc);
  endfunction

  // a request that the risk gate refuses, so no order follows it
  function automatic void schedule_request(int at);
    schedule_check(at);
    sched_request[at] = 1;
  endfunction

  function automatic OrderRec find_order(longint unsigned order_id);
    foreach (orders[i]) if (orders[i].ord.order_id == order_id) return orders[i];
    return null;
  endfunction

  task automatic wait_started(order_t ord, output OrderRec rec);
    int limit = cyc + 5000;
    rec = null;
    while (cyc < limit) begin
      rec = find_order(ord.order_id);
      if (rec != null && (rec.d >= 0 || rec.leave >= 0)) return;
      next_cycle();
    end
    fail($sformatf("order %x never left the queue", ord.order_id));
  endtask

  // outcome read from the design's own report, for tests that name their expectation
  function automatic void expect_outcome(order_t ord, int pad_beats, bit inverted);
    if (!seen_reports.exists(ord.order_id)) begin
      fail($sformatf("no report for order %x", ord.order_id));
    end else if (seen_reports[ord.order_id].pad_beats != pad_beats ||
                 seen_reports[ord.order_id].fcs_inverted != inverted) begin
      fail($sformatf("order %x reported %0d pad beats, inverted %b, expected %0d and %b",
                     ord.order_id, seen_reports[ord.order_id].pad_beats,
                     seen_reports[ord.order_id].fcs_inverted, pad_beats, inverted));
    end
  endfunction

  task automatic wait_quiet();
    int limit = cyc + 20000;
    while (cyc < limit) begin
      if (order_fifo.size() == 0 && staged.size() == 0 && sched_request.size() == 0 &&
          !order_req_valid && !order_in.req.valid && !kill && queue.size() == 0 &&
          !m_reg.pending &&
          sched_vbus[0].size() == 0 && sched_vbus[1].size() == 0 && sched_vbus[2].size() == 0 &&
          sched_kill.size() == 0 && sched_fail.size() == 0 && cyc >= down_until &&
          (current == null || (current.decided && cyc > current.e + current.g + 1)) &&
          !m_host_busy && exp_host.size() == 0 &&
          exp_release.size() == 0 && exp_report.size() == 0)
        return;
      next_cycle();
    end
    fail("testbench: the port never went quiet");
  endtask

  // register access, started at the current falling edge
  task automatic reg_access(bit write, logic [13:0] addr, logic [31:0] wdata, logic [3:0] wstrb,
                            output logic [31:0] rdata, output bit err);
    int first = cyc;
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: wstrb};
    forever begin
      next_cycle();
      if (last_rsp.ack) break;
      if (cyc > first + 50) begin
        fail($sformatf("register access to %03x never acknowledged", addr));
        break;
      end
    end
    rdata = last_rsp.rdata;
    err = last_rsp.err;
    reg_req = '0;
  endtask

  task automatic reg_write(logic [13:0] addr, logic [31:0] wdata, logic [3:0] wstrb = 4'hF);
    logic [31:0] rdata;
    bit err;
    reg_access(1, addr, wdata, wstrb, rdata, err);
  endtask

  task automatic reg_read(logic [13:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(0, addr, 0, 0, rdata, err);
  endtask

  task automatic load_layout(Layout layout, logic [10:0] max_frame_len = 11'd1518);
    for (int i = 0; i < 32; i++)
      reg_write(RegTemplate0 + 4 * i, {layout.bytes[4*i+3], layout.bytes[4*i+2],
                                       layout.bytes[4*i+1], layout.bytes[4*i]});
    reg_write(RegTemplateLen, layout.length);
    reg_write(RegMaxFrameLen, max_frame_len);
    reg_write(RegTcpPayloadLen, layout.tcp_payload);
    reg_write(RegIpCsumBase, layout.ip_base);
    reg_write(RegTcpCsumBase, layout.tcp_base);
    for (int field = 0; field < NumFields; field++)
      reg_write(RegField0 + 4 * field, {23'd0, layout.enable[field], 1'b0, layout.offset[field]});
    m_consistent = layout.consistent;
  endtask

  task automatic load_instruments();
    for (int c = 0; c < NumContractsBuilt; c++) reg_write(RegInstrument0 + 4 * c, rng.next32());
  endtask

  Layout plain_layout;

  task automatic standard_layout(int vlans = 0, int align = -1);
    plain_layout = new();
    if (!plain_layout.build(rng, vlans, 0, 0, align, 0)) fail("testbench: layout does not fit");
    load_layout(plain_layout);
  endtask

  task automatic do_reset(int cycles = 3);
    next_cycle();
    rst_ni = 0;
    order_fifo.delete();
    staged.delete();
    sched_request.delete();
    order_req_valid = 0;
    foreach (sched_vbus[p]) sched_vbus[p].delete();
    sched_kill.delete();
    sched_fail.delete();
    down_from = -1;
    down_until = -1;
    reg_req = '0;
    foreach (next_frame_id[p]) next_frame_id[p] = 0;
    wait_cycles(cycles);
    rst_ni = 1;
  endtask

  `include "tests_order_tx.svh"

  initial begin
    longint unsigned seed;
    string only;
    int passed;
    int failed;
    string pcap_file;

    seed = 1;
    only = "";
    passed = 0;
    failed = 0;
    pcap_file = "order_tx_frames.txt";

    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("test=%s", only)) begin
    end
    if ($value$plusargs("frames=%s", pcap_file)) begin
    end
    rng = new(seed);
    dump_file = $fopen(pcap_file, "w");
    $display("seed %0d", seed);

    for (int i = 0; i < TestNames.size(); i++) begin
      if (only != "" && only != TestNames[i]) continue;
      test_name = TestNames[i];
      test_errors = 0;
      do_reset();
      wait_cycles(3);
      run_test(i);
      wait_quiet();
      wait_cycles(4);
      if (test_errors == 0) begin
        passed++;
        $display("TEST %s PASSED", test_name);
      end else begin
        failed++;
        $display("TEST %s FAILED (%0d errors)", test_name, test_errors);
      end
    end

    $fclose(dump_file);
    foreach (covers[i]) begin
      $display("cover %s %0d", cover_names[i], covers[i]);
      if (only == "" && covers[i] == 0) begin
        $error("cover point %s never reached", cover_names[i]);
        failed++;
      end
    end
    $display("%0d cycles, %0d frames", cyc, frames_seen);
    $display("order_tx: %0d passed, %0d failed", passed, failed);
    if (passed + failed == 0) $error("no test matched");
    $finish;
  end

endmodule
