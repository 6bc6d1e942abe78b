module lpt_event_log
  import lpt_pkg::*;
#(
    parameter type rpt_t = order_rpt_t,
    parameter type host_t = host_rpt_t,
    parameter type rec_t = resp_rec_t,
    parameter type seg_t = seg_rpt_t,
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t,
    parameter int unsigned EventDepth = 16,
    parameter int unsigned ReportDepth = 32,
    parameter int unsigned ReportMargin = 8,
    parameter int unsigned HostDepth = 8,
    parameter int unsigned RespDepth = 32,
    parameter int unsigned SegDepth = 16
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  event_t [NumEventSources-1:0] event_i,
    input  rpt_t   [    NumSessions-1:0] report_i,
    output logic                         report_room_o,
    input  host_t  [    NumSessions-1:0] host_rpt_i,
    input  rec_t   [    NumSessions-1:0] resp_rec_i,
    input  seg_t   [    NumSessions-1:0] seg_rpt_i,
    input  tod_t                         tod_i,
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    output logic   [               63:0] m_axis_tdata,
    output logic   [                7:0] m_axis_tkeep,
    output logic                         m_axis_tlast,
    output logic                         irq_o,
    input  req_t                         reg_req_i,
    output rsp_t                         reg_rsp_o
);

  localparam int unsigned EventCountW = $clog2(EventDepth + 1);
  localparam int unsigned RankW = $clog2(NumEventSources + 1);
  localparam int unsigned InputW = $clog2(NumEventSources);
  localparam int unsigned ReportCountW = $clog2(ReportDepth + 1);
  localparam int unsigned HostCountW = $clog2(HostDepth + 1);
  localparam int unsigned RespCountW = $clog2(RespDepth + 1);
  localparam int unsigned SegCountW = $clog2(SegDepth + 1);
  localparam int unsigned ReportW = $bits(rpt_t);
  localparam int unsigned HostW = $bits(host_t);
  localparam int unsigned RespW = $bits(rec_t);
  localparam int unsigned SegW = $bits(seg_t);
  localparam int unsigned BeatW = 4;
  localparam int unsigned EventBeats = 3;
  localparam int unsigned ReportBeats = 14;
  localparam int unsigned RecordBeats = 3;
  localparam int unsigned DropW = 32;
  localparam int unsigned NumKinds = 4;
  localparam int unsigned NumIrqBits = 8;

  localparam logic [7:0] TypeEvent = 8'h01;
  localparam logic [7:0] TypeReport = 8'h02;
  localparam logic [7:0] TypeResp = 8'h03;
  localparam logic [7:0] TypeSeg = 8'h04;
  localparam logic [7:0] TypeHost = 8'h05;

  // register offsets
  localparam logic [13:0] AddrControl = 14'h000;
  localparam logic [13:0] AddrIrqStatus = 14'h004;
  localparam logic [13:0] AddrIrqEnable = 14'h008;
  localparam logic [13:0] AddrEventLevel = 14'h00C;
  localparam logic [13:0] AddrReportLevel = 14'h010;
  localparam logic [13:0] AddrEventDrops = 14'h014;
  localparam logic [13:0] AddrReportDrops = 14'h018;
  localparam logic [13:0] AddrConfig = 14'h01C;
  localparam logic [13:0] AddrHostLevel = 14'h020;
  localparam logic [13:0] AddrRespLevel = 14'h024;
  localparam logic [13:0] AddrSegLevel = 14'h028;
  localparam logic [13:0] AddrHostDrops = 14'h02C;
  localparam logic [13:0] AddrRespDrops = 14'h030;
  localparam logic [13:0] AddrSegDrops = 14'h034;
  localparam logic [13:0] AddrConfigRecords = 14'h038;
  localparam logic [13:0] AddrReport1Level = 14'h03C;
  localparam logic [13:0] AddrHost1Level = 14'h040;
  localparam logic [13:0] AddrResp1Level = 14'h044;
  localparam logic [13:0] AddrSeg1Level = 14'h048;

  // register fields
  localparam int unsigned CtrlStreamEnable = 0;
  localparam int unsigned CtrlClearDrops = 8;
  localparam int unsigned IrqEventPending = 0;
  localparam int unsigned IrqReportPending = 1;
  localparam int unsigned IrqEventOverflow = 2;
  localparam int unsigned IrqReportOverflow = 3;
  localparam int unsigned IrqHostOverflow = 4;
  localparam int unsigned IrqRespOverflow = 5;
  localparam int unsigned IrqSegOverflow = 6;
  localparam int unsigned IrqRecordPending = 7;

  typedef struct packed {
    logic [InputW-1:0] input_num;
    logic [7:0] code;
    logic [7:0] source;
    logic [47:0] data;
    tod_t stamp;
  } entry_t;

  typedef enum logic [2:0] {
    RecNone,
    RecReport,
    RecHost,
    RecResp,
    RecSeg,
    RecEvent
  } record_e;

  function automatic logic [63:0] event_beat(entry_t entry, logic [BeatW-1:0] beat);
    logic [63:0] data;
    data = '0;
    case (beat)
      0: begin
        data[7:0]   = TypeEvent;
        data[12:8]  = entry.input_num;
        data[23:16] = entry.code;
        data[31:24] = entry.source;
        data[63:32] = entry.stamp.ns;
      end
      1: data[47:0] = entry.stamp.sec;
      default: data[47:0] = entry.data;
    endcase
    return data;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [63:0] report_beat(rpt_t report, logic session, logic [BeatW-1:0] beat);
    logic [63:0] data;
    data = '0;
    case (beat)
      0: begin
        data[7:0] = TypeReport;
        data[10:8] = report.order.req.contract;
        data[11] = report.order.req.side;
        data[14:12] = report.order.req.index;
        data[15] = report.fcs_inverted;
        data[21:16] = report.order.entry;
        data[23:22] = report.order.req.trig_port;
        data[31:24] = report.pad_beats;
        data[63:32] = report.tcp_seq;
      end
      1: data = report.order.order_id;
      2: data = {report.order.req.qty, report.order.req.price};
      3: data = {report.order.req.trig[0].stamp.ns, report.tx_stamp.ns};
      4: data = {report.order.req.trig[2].stamp.ns, report.order.req.trig[1].stamp.ns};
      5: begin
        data[47:0]  = report.tx_stamp.sec;
        data[49:48] = report.resolve;
        data[50]    = session;
      end
      6:
      data[52:0] = {
        report.order.req.trig[0].valid,
        report.order.req.trig[0].frame_id,
        report.order.req.trig[0].stamp.sec
      };
      7:
      data[52:0] = {
        report.order.req.trig[1].valid,
        report.order.req.trig[1].frame_id,
        report.order.req.trig[1].stamp.sec
      };
      8:
      data[52:0] = {
        report.order.req.trig[2].valid,
        report.order.req.trig[2].frame_id,
        report.order.req.trig[2].stamp.sec
      };
      9: data = 64'(report.order.req.index_term);
      10: data = report.order.req.basis;
      11: data = report.order.req.fair;
      12: data = {report.order.req.book.bid_sz, report.order.req.book.bid_px};
      default: data = {report.order.req.book.ask_sz, report.order.req.book.ask_px};
    endcase
    return data;
  endfunction

  // the valid bit of a stored record is always set and is not sent
  function automatic logic [63:0] host_beat(host_t report, logic session, logic [BeatW-1:0] beat);
    logic [63:0] data;
    data = '0;
    case (beat)
      0: begin
        data[7:0]   = TypeHost;
        data[8]     = report.patched;
        data[9]     = report.fcs_inverted;
        data[10]    = session;
        data[24:16] = report.length;
        data[63:32] = report.tx_stamp.ns;
      end
      1: data = {report.tcp_ack, report.tcp_seq};
      default: data[47:0] = report.tx_stamp.sec;
    endcase
    return data;
  endfunction

  function automatic logic [63:0] resp_beat(rec_t record, logic session, logic [BeatW-1:0] beat);
    logic [63:0] data;
    data = '0;
    case (beat)
      0: begin
        data[7:0]   = TypeResp;
        data[10:8]  = record.kind;
        data[15:12] = record.frame_id;
        data[19:16] = record.outcome;
        data[20]    = session;
        data[21]    = record.not_applied;
        data[63:32] = record.leaves;
      end
      1: data = record.order_id;
      default: data = {record.size, record.price};
    endcase
    return data;
  endfunction

  function automatic logic [63:0] seg_beat(seg_t record, logic session, logic [BeatW-1:0] beat);
    logic [63:0] data;
    data = '0;
    case (beat)
      0: begin
        data[7:0]   = TypeSeg;
        data[10:8]  = record.kind;
        data[11]    = session;
        data[15:12] = record.frame_id;
        data[23:16] = record.flags;
        data[63:32] = record.stamp.ns;
      end
      1: data = {record.ack, record.seq};
      default: data = {record.length, record.stamp.sec};
    endcase
    return data;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [DropW-1:0] saturate_add(logic [DropW-1:0] count,
                                                    logic [DropW-1:0] amount);
    logic [DropW:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[DropW] ? '1 : sum[DropW-1:0];
  endfunction

  // record queues, one of each kind per session
  logic [NumSessions-1:0][ReportCountW-1:0] report_count_q;
  logic [NumSessions-1:0] report_head_q;
  logic [NumSessions-1:0] report_room_q;
  logic [NumSessions-1:0] report_drop;
  logic [NumSessions-1:0] report_pop;
  logic [NumSessions-1:0][ReportW-1:0] report_rdata;

  logic [NumSessions-1:0][HostCountW-1:0] host_count_q;
  logic [NumSessions-1:0] host_head_q;
  logic [NumSessions-1:0] host_drop;
  logic [NumSessions-1:0] host_pop;
  logic [NumSessions-1:0][HostW-1:0] host_rdata;

  logic [NumSessions-1:0][RespCountW-1:0] resp_count_q;
  logic [NumSessions-1:0] resp_head_q;
  logic [NumSessions-1:0] resp_drop;
  logic [NumSessions-1:0] resp_pop;
  logic [NumSessions-1:0][RespW-1:0] resp_rdata;

  logic [NumSessions-1:0][SegCountW-1:0] seg_count_q;
  logic [NumSessions-1:0] seg_head_q;
  logic [NumSessions-1:0] seg_drop;
  logic [NumSessions-1:0] seg_pop;
  logic [NumSessions-1:0][SegW-1:0] seg_rdata;

  // queue state by record kind, for the stream
  logic [NumKinds-1:0][NumSessions-1:0] kind_waiting;
  logic [NumKinds-1:0][NumSessions-1:0] kind_head;
  logic [NumKinds-1:0] prefer_q;

  // stream
  record_e record_q;
  logic record_session_q;
  logic [BeatW-1:0] beat_q;
  logic tvalid_q;
  logic tlast_q;
  logic [63:0] tdata_q;
  logic can_load;
  logic emit;
  record_e emit_record;
  logic emit_session;
  logic [BeatW-1:0] emit_beat;
  logic emit_last;
  logic [63:0] emit_data;
  rpt_t report_head;

  // registers
  logic stream_enable_q;
  logic [NumIrqBits-1:0] irq_enable_q;
  logic event_overflow_q;
  logic report_overflow_q;
  logic host_overflow_q;
  logic resp_overflow_q;
  logic seg_overflow_q;
  logic [DropW-1:0] event_drops_q;
  logic [DropW-1:0] report_drops_q;
  logic [DropW-1:0] host_drops_q;
  logic [DropW-1:0] resp_drops_q;
  logic [DropW-1:0] seg_drops_q;
  logic irq_q;
  logic [NumIrqBits-1:0] irq_status;

  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic access;
  logic write_en;
  logic read_hit;
  logic [31:0] read_value;
  logic clear_drops;
  logic [NumIrqBits-1:0] irq_clear;

  // event queue, several writes per cycle
  logic [EventCountW-1:0] event_count_q;
  logic [RankW-1:0] num_dropped;
  entry_t event_head;
  logic event_pop;

  lpt_event_queue #(
      .Depth(EventDepth)
  ) u_event_queue (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .event_i      (event_i),
      .tod_i        (tod_i),
      .pop_i        (event_pop),
      .head_input_o (event_head.input_num),
      .head_code_o  (event_head.code),
      .head_source_o(event_head.source),
      .head_data_o  (event_head.data),
      .head_stamp_o (event_head.stamp),
      .level_o      (event_count_q),
      .dropped_o    (num_dropped)
  );

  // record queues
  for (genvar session = 0; session < NumSessions; session++) begin : gen_records
    logic [ReportCountW-1:0] report_count_next;

    lpt_log_queue #(
        .Depth(ReportDepth),
        .Width(ReportW)
    ) u_report_queue (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .push_i      (report_i[session].order.req.valid),
        .data_i      (report_i[session]),
        .pop_i       (report_pop[session]),
        .head_o      (report_rdata[session]),
        .head_ready_o(report_head_q[session]),
        .drop_o      (report_drop[session]),
        .level_o     (report_count_q[session])
    );

    assign report_count_next = report_count_q[session]
                             + ReportCountW'(report_i[session].order.req.valid && !report_drop[session])
                             - ReportCountW'(report_pop[session]);

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        report_room_q[session] <= 1'b0;
      end else begin
        report_room_q[session] <= (report_count_next <= ReportCountW'(ReportDepth - ReportMargin));
      end
    end

    lpt_log_queue #(
        .Depth(HostDepth),
        .Width(HostW)
    ) u_host_queue (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .push_i      (host_rpt_i[session].valid),
        .data_i      (host_rpt_i[session]),
        .pop_i       (host_pop[session]),
        .head_o      (host_rdata[session]),
        .head_ready_o(host_head_q[session]),
        .drop_o      (host_drop[session]),
        .level_o     (host_count_q[session])
    );

    lpt_log_queue #(
        .Depth(RespDepth),
        .Width(RespW)
    ) u_resp_queue (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .push_i      (resp_rec_i[session].valid),
        .data_i      (resp_rec_i[session]),
        .pop_i       (resp_pop[session]),
        .head_o      (resp_rdata[session]),
        .head_ready_o(resp_head_q[session]),
        .drop_o      (resp_drop[session]),
        .level_o     (resp_count_q[session])
    );

    lpt_log_queue #(
        .Depth(SegDepth),
        .Width(SegW)
    ) u_seg_queue (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .push_i      (seg_rpt_i[session].valid),
        .data_i      (seg_rpt_i[session]),
        .pop_i       (seg_pop[session]),
        .head_o      (seg_rdata[session]),
        .head_ready_o(seg_head_q[session]),
        .drop_o      (seg_drop[session]),
        .level_o     (seg_count_q[session])
    );

    assign kind_waiting[0][session] = (report_count_q[session] != '0);
    assign kind_waiting[1][session] = (host_count_q[session] != '0);
    assign kind_waiting[2][session] = (resp_count_q[session] != '0);
    assign kind_waiting[3][session] = (seg_count_q[session] != '0);
    assign kind_head[0][session] = report_head_q[session];
    assign kind_head[1][session] = host_head_q[session];
    assign kind_head[2][session] = resp_head_q[session];
    assign kind_head[3][session] = seg_head_q[session];
  end

  assign report_room_o = &report_room_q;

  // record framing, the kinds in a fixed order between records and the two
  // queues of a kind taken in turn
  assign can_load = !tvalid_q || m_axis_tready;

  always_comb begin
    emit = 1'b0;
    emit_record = record_q;
    emit_session = record_session_q;
    emit_beat = beat_q;
    if (can_load) begin
      if (record_q != RecNone) begin
        emit = 1'b1;
      end else if (stream_enable_q) begin
        emit_beat = '0;
        for (int kind = NumKinds - 1; kind >= 0; kind--) begin
          if (kind_waiting[kind] != '0) begin
            emit_record  = record_e'(3'(RecReport) + 3'(kind));
            emit_session = kind_waiting[kind][prefer_q[kind]] ? prefer_q[kind] : !prefer_q[kind];
            emit         = kind_head[kind][emit_session];
          end
        end
        if ((kind_waiting == '0) && (event_count_q != '0)) begin
          emit = 1'b1;
          emit_record = RecEvent;
          emit_session = 1'b0;
        end
      end
    end
    report_head = rpt_t'(report_rdata[emit_session]);
    emit_last   = (emit_beat == BeatW'(RecordBeats - 1));
    unique case (emit_record)
      RecReport: begin
        emit_last = (emit_beat == BeatW'(ReportBeats - 1));
        emit_data = report_beat(report_head, emit_session, emit_beat);
      end
      RecHost: emit_data = host_beat(host_t'(host_rdata[emit_session]), emit_session, emit_beat);
      RecResp: emit_data = resp_beat(rec_t'(resp_rdata[emit_session]), emit_session, emit_beat);
      RecSeg:  emit_data = seg_beat(seg_t'(seg_rdata[emit_session]), emit_session, emit_beat);
      default: begin
        emit_last = (emit_beat == BeatW'(EventBeats - 1));
        emit_data = event_beat(event_head, emit_beat);
      end
    endcase
  end

  always_comb begin
    report_pop = '0;
    host_pop = '0;
    resp_pop = '0;
    seg_pop = '0;
    report_pop[emit_session] = emit && emit_last && (emit_record == RecReport);
    host_pop[emit_session] = emit && emit_last && (emit_record == RecHost);
    resp_pop[emit_session] = emit && emit_last && (emit_record == RecResp);
    seg_pop[emit_session] = emit && emit_last && (emit_record == RecSeg);
  end
  assign event_pop = emit && emit_last && (emit_record == RecEvent);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= RecNone;
      record_session_q <= 1'b0;
      beat_q <= '0;
      tvalid_q <= 1'b0;
      tlast_q <= 1'b0;
      tdata_q <= '0;
      prefer_q <= '0;
    end else begin
      if (emit) begin
        record_q <= emit_last ? RecNone : emit_record;
        record_session_q <= emit_session;
        beat_q <= emit_last ? '0 : emit_beat + 1'b1;
      end
      if (emit && emit_last && (emit_record != RecEvent)) begin
        prefer_q[2'(emit_record-RecReport)] <= !emit_session;
      end
      if (can_load) begin
        tvalid_q <= emit;
        if (emit) begin
          tdata_q <= emit_data;
          tlast_q <= emit_last;
        end
      end
    end
  end

  assign m_axis_tvalid = tvalid_q;
  assign m_axis_tdata = tdata_q;
  assign m_axis_tlast = tlast_q;
  assign m_axis_tkeep = 8'hFF;

  // interrupt
  assign irq_status[IrqEventPending] = (event_count_q != '0);
  assign irq_status[IrqReportPending] = (kind_waiting[0] != '0);
  assign irq_status[IrqEventOverflow] = event_overflow_q;
  assign irq_status[IrqReportOverflow] = report_overflow_q;
  assign irq_status[IrqHostOverflow] = host_overflow_q;
  assign irq_status[IrqRespOverflow] = resp_overflow_q;
  assign irq_status[IrqSegOverflow] = seg_overflow_q;
  assign irq_status[IrqRecordPending] = (kind_waiting[3:1] != '0);

  // register bus, answered one cycle after the request
  assign access = reg_req_i.valid && !ack_q;

  always_comb begin
    read_hit   = 1'b1;
    read_value = '0;
    case (reg_req_i.addr)
      AddrControl: read_value[CtrlStreamEnable] = stream_enable_q;
      AddrIrqStatus: read_value[NumIrqBits-1:0] = irq_status;
      AddrIrqEnable: read_value[NumIrqBits-1:0] = irq_enable_q;
      AddrEventLevel: read_value = 32'(event_count_q);
      AddrReportLevel: read_value = 32'(report_count_q[0]);
      AddrEventDrops: read_value = event_drops_q;
      AddrReportDrops: read_value = report_drops_q;
      AddrConfig: begin
        read_value[7:0]   = 8'(EventDepth);
        read_value[15:8]  = 8'(ReportDepth);
        read_value[23:16] = 8'(ReportMargin);
      end
      AddrHostLevel: read_value = 32'(host_count_q[0]);
      AddrRespLevel: read_value = 32'(resp_count_q[0]);
      AddrSegLevel: read_value = 32'(seg_count_q[0]);
      AddrHostDrops: read_value = host_drops_q;
      AddrRespDrops: read_value = resp_drops_q;
      AddrSegDrops: read_value = seg_drops_q;
      AddrConfigRecords: begin
        read_value[7:0]   = 8'(HostDepth);
        read_value[15:8]  = 8'(RespDepth);
        read_value[23:16] = 8'(SegDepth);
      end
      AddrReport1Level: read_value = 32'(report_count_q[1]);
      AddrHost1Level: read_value = 32'(host_count_q[1]);
      AddrResp1Level: read_value = 32'(resp_count_q[1]);
      AddrSeg1Level: read_value = 32'(seg_count_q[1]);
      default: read_hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        err_q   <= !read_hit || (reg_req_i.write && (reg_req_i.wstrb != 4'hF));
        rdata_q <= reg_req_i.write ? '0 : read_value;
      end
    end
  end

  assign reg_rsp_o.ack = ack_q;
  assign reg_rsp_o.err = err_q;
  assign reg_rsp_o.rdata = rdata_q;

  assign write_en = ack_q && reg_req_i.valid && reg_req_i.write && !err_q;
  assign clear_drops = write_en && (reg_req_i.addr == AddrControl) &&
      reg_req_i.wdata[CtrlClearDrops];
  assign irq_clear = (write_en && (reg_req_i.addr == AddrIrqStatus)) ?
      reg_req_i.wdata[NumIrqBits-1:0] : '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_enable_q <= 1'b1;
      irq_enable_q <= '0;
      event_overflow_q <= 1'b0;
      report_overflow_q <= 1'b0;
      host_overflow_q <= 1'b0;
      resp_overflow_q <= 1'b0;
      seg_overflow_q <= 1'b0;
      event_drops_q <= '0;
      report_drops_q <= '0;
      host_drops_q <= '0;
      resp_drops_q <= '0;
      seg_drops_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write_en && (reg_req_i.addr == AddrControl)) begin
        stream_enable_q <= reg_req_i.wdata[CtrlStreamEnable];
      end
      if (write_en && (reg_req_i.addr == AddrIrqEnable)) begin
        irq_enable_q <= reg_req_i.wdata[NumIrqBits-1:0];
      end

      // a drop in the clear cycle keeps its flag
      if (num_dropped != '0) begin
        event_overflow_q <= 1'b1;
      end else if (irq_clear[IrqEventOverflow]) begin
        event_overflow_q <= 1'b0;
      end
      if (report_drop != '0) begin
        report_overflow_q <= 1'b1;
      end else if (irq_clear[IrqReportOverflow]) begin
        report_overflow_q <= 1'b0;
      end

      if (host_drop != '0) begin
        host_overflow_q <= 1'b1;
      end else if (irq_clear[IrqHostOverflow]) begin
        host_overflow_q <= 1'b0;
      end
      if (resp_drop != '0) begin
        resp_overflow_q <= 1'b1;
      end else if (irq_clear[IrqRespOverflow]) begin
        resp_overflow_q <= 1'b0;
      end
      if (seg_drop != '0) begin
        seg_overflow_q <= 1'b1;
      end else if (irq_clear[IrqSegOverflow]) begin
        seg_overflow_q <= 1'b0;
      end

      event_drops_q <= saturate_add(clear_drops ? '0 : event_drops_q, DropW'(num_dropped));
      report_drops_q <= saturate_add(
          clear_drops ? '0 : report_drops_q, DropW'(report_drop[0]) + DropW'(report_drop[1])
      );
      host_drops_q <= saturate_add(
          clear_drops ? '0 : host_drops_q, DropW'(host_drop[0]) + DropW'(host_drop[1])
      );
      resp_drops_q <= saturate_add(
          clear_drops ? '0 : resp_drops_q, DropW'(resp_drop[0]) + DropW'(resp_drop[1])
      );
      seg_drops_q <= saturate_add(
          clear_drops ? '0 : seg_drops_q, DropW'(seg_drop[0]) + DropW'(seg_drop[1])
      );

      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // verilator lint_off UNUSEDSIGNAL
  // every stored report has the valid bit set, and the queue names the session
  logic unused_valid;
  assign unused_valid = ^{report_head.order.req.valid, report_head.order.session};
  // verilator lint_on UNUSEDSIGNAL

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_ni)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("stream beat changed before tready");
  for (genvar session = 0; session < NumSessions; session++) begin : gen_session_checks
    a_report_session :
    assert property (@(posedge clk) disable iff (!rst_ni)
      report_i[session].order.req.valid |-> report_i[session].order.session == 1'(session))
    else $error("order report on the input of the other session");
    a_resp_session :
    assert property (@(posedge clk) disable iff (!rst_ni)
      resp_rec_i[session].valid |-> resp_rec_i[session].session == 1'(session))
    else $error("response record on the input of the other session");
  end
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_ni) ack_q |-> reg_req_i.valid)
  else $error("ack without a request");

  initial begin
    assert (ReportMargin < ReportDepth)
    else $fatal(1, "report margin must be below the report depth");
  end

endmodule
