module lpt_tcp_session
  import lpt_pkg::*;
#(
    parameter int unsigned Session = 0,
    parameter type sess_cfg_t = lpt_pkg::sess_cfg_t,
    parameter type seg_hdr_t = lpt_pkg::seg_hdr_t,
    parameter type seg_rpt_t = lpt_pkg::seg_rpt_t,
    parameter type fail_t = lpt_pkg::sess_fail_t,
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  seg_hdr_t         segment_i,
    input  vbus_t            vbus_i,
    input  vflag_t           lost_i,
    input  logic      [ 3:0] lost_cause_i,
    input  logic             link_up_i,
    output sess_cfg_t        session_o,
    output logic      [31:0] rcv_ptr_o,
    output logic             halt_o,
    output fail_t            fail_o,
    output vflag_t           drop_o,
    output seg_rpt_t         seg_rpt_o,
    output event_t           event_o,
    input  req_t             reg_req_i,
    output rsp_t             reg_rsp_o
);

  localparam int unsigned PtrW = 32;
  localparam int unsigned CountW = 32;
  localparam int unsigned NumKinds = 8;
  localparam int unsigned FlagFin = 0;
  localparam int unsigned FlagSyn = 1;
  localparam int unsigned FlagRst = 2;
  localparam bit HasLink = Session != 0;
  localparam logic [7:0] EventSource = 8'((Session == 0) ? EvSrcSession : EvSrcSession1);
  localparam logic [3:0] CauseTimeout = 4'd8;
  localparam logic [3:0] CauseLink = 4'd9;

  localparam logic [13:0] AddrClear = 14'h000;
  localparam logic [13:0] AddrControl = 14'h004;
  localparam logic [13:0] AddrStatus = 14'h008;
  localparam logic [13:0] AddrLocalIp = 14'h00C;
  localparam logic [13:0] AddrRemoteIp = 14'h010;
  localparam logic [13:0] AddrPorts = 14'h014;
  localparam logic [13:0] AddrRcvPtr = 14'h018;
  localparam logic [13:0] AddrSpecPtr = 14'h01C;
  localparam logic [13:0] AddrCountBase = 14'h020;
  localparam logic [13:0] AddrTimeout = 14'h040;

  function automatic logic [CountW-1:0] count_up(logic [CountW-1:0] count, logic enable);
    return (enable && !(&count)) ? count + 1'b1 : count;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] wdata,
                                               logic [3:0] wstrb);
    logic [31:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = wstrb[byte_index] ? wdata[8*byte_index+:8] : old[8*byte_index+:8];
    end
    return merged;
  endfunction

  // session state
  logic [PtrW-1:0] spec_q;
  logic [PtrW-1:0] commit_q;
  logic halt_q;
  logic enable_q;
  logic [31:0] local_ip_q;
  logic [31:0] remote_ip_q;
  logic [15:0] local_port_q;
  logic [15:0] remote_port_q;

  // classification against the speculative pointer
  logic [PtrW-1:0] distance;
  logic [PtrW-1:0] seg_end;
  logic [PtrW-1:0] end_distance;
  logic reset_flag;
  logic fin_flag;
  seg_kind_e kind;
  logic admitted;

  assign seg_end = segment_i.seq + PtrW'(segment_i.length) + PtrW'(fin_flag);
  assign distance = segment_i.seq - spec_q;
  assign end_distance = seg_end - spec_q;
  assign reset_flag = segment_i.flags[FlagRst] || segment_i.flags[FlagSyn];
  assign fin_flag = segment_i.flags[FlagFin];

  always_comb begin
    if (segment_i.halted) begin
      kind = SegDropped;
    end else if (reset_flag) begin
      kind = SegReset;
    end else if (segment_i.in_order) begin
      kind = fin_flag ? SegFin : SegInOrder;
    end else if (distance != '0 && !distance[PtrW-1]) begin
      kind = SegOutOfOrder;
    end else if (end_distance == '0 || end_distance[PtrW-1]) begin
      kind = SegDuplicate;
    end else begin
      kind = SegTrimmed;
    end
  end

  assign admitted = segment_i.valid && (kind inside {SegInOrder, SegFin, SegTrimmed});

  // segment followed to its verdict
  logic pointer_write;
  logic pending_q;
  seg_kind_e pend_kind_q;
  logic [FrameIdW-1:0] pend_id_q;
  tod_t pend_stamp_q;
  logic [PtrW-1:0] pend_seq_q;
  logic [PtrW-1:0] pend_ack_q;
  logic [7:0] pend_flags_q;
  logic [15:0] pend_length_q;
  logic done_hit;
  logic start_hit;
  logic verdict;
  logic verdict_good;
  logic pend_admitted;
  logic kind_halt;
  logic halt_set;

  // responses the decoder dropped for good
  logic lost_q;
  logic [3:0] lost_cause_q;
  logic lost_followed;
  logic lost_now;
  logic lost_verdict;
  logic [3:0] verdict_cause;

  // receive timer and link of port 3
  logic expire;
  logic link_loss;

  // a start with the followed ID means the ID was reused, so the segment's own done was lost
  assign done_hit = vbus_i.done && (vbus_i.done_id == pend_id_q);
  assign start_hit = vbus_i.start && (vbus_i.start_id == pend_id_q);
  assign verdict = pending_q && (done_hit || start_hit) && !pointer_write;
  assign verdict_good = done_hit && vbus_i.good;
  assign pend_admitted = pend_kind_q inside {SegInOrder, SegFin, SegTrimmed};
  assign kind_halt = verdict && verdict_good
                  && ((pend_kind_q inside {SegFin, SegReset, SegOutOfOrder})
                      || (pend_kind_q == SegTrimmed && pend_flags_q[FlagFin]));

  // a loss in the followed segment halts at its verdict, any other loss at once
  assign lost_followed = lost_i.valid && pending_q && pend_admitted
                      && (lost_i.frame_id == pend_id_q) && !pointer_write;
  assign lost_now = lost_i.valid && !lost_followed;
  assign lost_verdict = verdict && (lost_q || lost_followed);
  assign verdict_cause = lost_q ? lost_cause_q : lost_cause_i;
  assign halt_set = kind_halt || lost_verdict || lost_now || expire || link_loss;

  // register bus
  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic mapped;
  logic request;
  logic write;
  logic counter_clear;
  logic halt_clear;
  logic [31:0] pointer_value;
  logic [13:0] addr;
  logic [NumKinds-1:0][CountW-1:0] count_q;

  assign addr = {reg_req_i.addr[13:2], 2'b00};
  assign request = reg_req_i.valid && !ack_q;
  assign write = ack_q && reg_req_i.valid && reg_req_i.write;
  assign counter_clear = write && (addr == AddrClear) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
  assign halt_clear = write && (addr == AddrControl) && reg_req_i.wstrb[0] && reg_req_i.wdata[1];
  assign pointer_write = write && (addr == AddrRcvPtr) && (halt_q || !enable_q);
  assign pointer_value = strobe_merge(commit_q, reg_req_i.wdata, reg_req_i.wstrb);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
      commit_q <= '0;
      pending_q <= 1'b0;
      pend_kind_q <= SegInOrder;
    end else begin
      if (segment_i.valid) begin
        pending_q   <= 1'b1;
        pend_kind_q <= kind;
      end else if (verdict) begin
        pending_q <= 1'b0;
      end
      if (admitted) begin
        spec_q <= seg_end;
      end
      if (verdict && pend_admitted) begin
        if (verdict_good) begin
          commit_q <= spec_q;
        end else begin
          spec_q <= commit_q;
        end
      end

      // the host pointer wins and drops the followed segment
      if (pointer_write) begin
        spec_q <= pointer_value;
        commit_q <= pointer_value;
        pending_q <= 1'b0;
      end
    end
  end

  // lost mark of the followed segment
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
      lost_cause_q <= '0;
    end else if (segment_i.valid || verdict || pointer_write) begin
      lost_q <= 1'b0;
    end else if (lost_followed && !lost_q) begin
      lost_q <= 1'b1;
      lost_cause_q <= lost_cause_i;
    end
  end

  always_ff @(posedge clk) begin
    if (segment_i.valid) begin
      pend_id_q <= segment_i.frame_id;
      pend_stamp_q <= segment_i.stamp;
      pend_seq_q <= segment_i.seq;
      pend_ack_q <= segment_i.ack;
      pend_flags_q <= segment_i.flags;
      pend_length_q <= segment_i.length;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else if (halt_set) begin
      halt_q <= 1'b1;
    end else if (halt_clear) begin
      halt_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      local_ip_q <= '0;
      remote_ip_q <= '0;
      local_port_q <= '0;
      remote_port_q <= '0;
    end else if (write) begin
      case (addr)
        AddrControl: begin
          if (reg_req_i.wstrb[0]) begin
            enable_q <= reg_req_i.wdata[0];
          end
        end
        AddrLocalIp: local_ip_q <= strobe_merge(local_ip_q, reg_req_i.wdata, reg_req_i.wstrb);
        AddrRemoteIp: remote_ip_q <= strobe_merge(remote_ip_q, reg_req_i.wdata, reg_req_i.wstrb);
        AddrPorts: begin
          {remote_port_q, local_port_q} <=
              strobe_merge({remote_port_q, local_port_q}, reg_req_i.wdata, reg_req_i.wstrb);
        end
        default: ;
      endcase
    end
  end

  // receive timer, restarted by good segments, the host and the halt, off at zero
  logic [31:0] timeout_q;
  logic [31:0] timeout_written;
  logic [31:0] timeout_next;
  logic [31:0] left_q;
  logic timeout_write;
  logic enable_write;
  logic restart;

  assign timeout_write = write && (addr == AddrTimeout);
  assign enable_write = write && (addr == AddrControl) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
  assign timeout_written = strobe_merge(timeout_q, reg_req_i.wdata, reg_req_i.wstrb);
  assign timeout_next = timeout_write ? timeout_written : timeout_q;
  assign restart = !enable_q || halt_q || (verdict && verdict_good)
                || timeout_write || enable_write;
  assign expire = !restart && (left_q == 32'd1);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= '0;
      left_q <= '0;
    end else begin
      timeout_q <= timeout_next;
      if (restart) begin
        left_q <= timeout_next;
      end else if (left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
    end
  end

  // one loss per outage, and enabling with the link down counts as one
  logic link_armed_q;

  assign link_loss = HasLink && enable_q && !link_up_i && link_armed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      link_armed_q <= 1'b1;
    end else begin
      link_armed_q <= !(enable_q && !link_up_i);
    end
  end

  // failure at the edge that first sets the halt, the lowest cause winning
  fail_cause_e fail_cause;
  logic failing;
  fail_t fail_q;

  assign failing = halt_set && !halt_q && enable_q;

  always_comb begin
    if (kind_halt) begin
      case (pend_kind_q)
        SegReset: fail_cause = FailReset;
        SegOutOfOrder: fail_cause = FailGap;
        default: fail_cause = FailClose;
      endcase
    end else if (lost_verdict || lost_now) begin
      fail_cause = FailLost;
    end else if (expire) begin
      fail_cause = FailTimeout;
    end else if (link_loss) begin
      fail_cause = FailLink;
    end else begin
      fail_cause = FailNone;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
    end else begin
      fail_q.valid <= failing;
      fail_q.cause <= failing ? fail_cause : FailNone;
    end
  end

  assign fail_o = fail_q;

  assign session_o.enable = enable_q;
  assign session_o.halted = halt_q;
  assign session_o.expected = spec_q;
  assign session_o.local_ip = local_ip_q;
  assign session_o.remote_ip = remote_ip_q;
  assign session_o.local_port = local_port_q;
  assign session_o.remote_port = remote_port_q;
  assign rcv_ptr_o = commit_q;
  assign halt_o = halt_q;

  // records and events
  seg_rpt_t rpt_q;
  event_t   event_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_q   <= '0;
      event_q <= '0;
    end else begin
      rpt_q   <= '0;
      event_q <= '0;
      if (segment_i.valid) begin
        rpt_q.valid <= 1'b1;
        rpt_q.kind <= kind;
        rpt_q.frame_id <= segment_i.frame_id;
        rpt_q.stamp <= segment_i.stamp;
        rpt_q.seq <= segment_i.seq;
        rpt_q.ack <= segment_i.ack;
        rpt_q.flags <= segment_i.flags;
        rpt_q.length <= segment_i.length;
      end else if (verdict && pend_admitted) begin
        rpt_q.valid <= 1'b1;
        rpt_q.kind <= verdict_good ? SegCommitted : SegDropped;
        rpt_q.frame_id <= pend_id_q;
        rpt_q.stamp <= pend_stamp_q;
        rpt_q.seq <= pend_seq_q;
        rpt_q.ack <= pend_ack_q;
        rpt_q.flags <= pend_flags_q;
        rpt_q.length <= pend_length_q;
      end
      if (segment_i.valid && kind inside {SegOutOfOrder, SegDuplicate}) begin
        event_q.valid  <= 1'b1;
        event_q.code   <= EvSegment;
        event_q.source <= EventSource;
        event_q.data   <= {5'd0, kind, 4'd0, segment_i.frame_id, segment_i.seq};
      end else if (kind_halt || lost_verdict) begin
        event_q.valid <= 1'b1;
        event_q.code <= EvSessionHalt;
        event_q.source <= EventSource;
        event_q.data <= {
          5'd0, pend_kind_q, lost_verdict ? verdict_cause : 4'd0, pend_id_q, pend_seq_q
        };
      end else if (lost_now) begin
        event_q.valid  <= 1'b1;
        event_q.code   <= EvSessionHalt;
        event_q.source <= EventSource;
        event_q.data   <= {5'd0, SegDropped, lost_cause_i, lost_i.frame_id, commit_q};
      end else if (expire) begin
        event_q.valid  <= 1'b1;
        event_q.code   <= EvSessionHalt;
        event_q.source <= EventSource;
        event_q.data   <= {5'd0, SegDropped, CauseTimeout, 4'd0, commit_q};
      end else if (link_loss) begin
        event_q.valid  <= 1'b1;
        event_q.code   <= EvSessionHalt;
        event_q.source <= EventSource;
        event_q.data   <= {5'd0, SegDropped, CauseLink, 4'd0, commit_q};
      end
    end
  end

  assign seg_rpt_o = rpt_q;
  assign event_o   = event_q;

  // an admitted segment dropped by a pointer write, for the response stream
  vflag_t drop_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q.valid <= pointer_write && (admitted || (pending_q && pend_admitted));
      drop_q.frame_id <= segment_i.valid ? segment_i.frame_id : pend_id_q;
    end
  end

  assign drop_o = drop_q;

  // register reads
  always_comb begin
    mapped  = 1'b1;
    rdata_d = '0;
    case (addr)
      AddrClear: rdata_d = '0;
      AddrControl: rdata_d = {31'd0, enable_q};
      AddrStatus: rdata_d = {30'd0, pending_q, halt_q};
      AddrLocalIp: rdata_d = local_ip_q;
      AddrRemoteIp: rdata_d = remote_ip_q;
      AddrPorts: rdata_d = {remote_port_q, local_port_q};
      AddrRcvPtr: rdata_d = commit_q;
      AddrSpecPtr: rdata_d = spec_q;
      AddrTimeout: rdata_d = timeout_q;
      default: begin
        mapped = 1'b0;
        for (int count = 0; count < NumKinds; count++) begin
          if (addr == AddrCountBase + 14'(4 * count)) begin
            mapped  = 1'b1;
            rdata_d = count_q[count];
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= request;
      if (request) begin
        err_q   <= !mapped;
        rdata_q <= reg_req_i.write ? '0 : rdata_d;
      end
    end
  end

  assign reg_rsp_o.ack   = ack_q;
  assign reg_rsp_o.err   = err_q;
  assign reg_rsp_o.rdata = rdata_q;

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (counter_clear) begin
      count_q <= '0;
    end else begin
      for (int count = 0; count < NumKinds; count++) begin
        count_q[count] <= count_up(count_q[count], rpt_q.valid && rpt_q.kind == seg_kind_e'(count));
      end
    end
  end

  // the decoder alone uses the skip
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{segment_i.skip};
  /* verilator lint_on UNUSEDSIGNAL */

  // assertions
  a_one_segment :
  assert property (@(posedge clk) disable iff (!rst_ni) segment_i.valid |-> !pending_q)
  else $error("session segment while another awaits its verdict");

  a_verdict_after_header :
  assert property (@(posedge clk) disable iff (!rst_ni) segment_i.valid |-> !verdict)
  else $error("segment header and verdict in one cycle");

  a_spec_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !pending_q || !pend_admitted |-> spec_q == commit_q)
  else $error("speculative pointer ahead without an admitted segment");

  a_trim_agrees :
  assert property (@(posedge clk) disable iff (!rst_ni)
    segment_i.valid && !segment_i.halted && !reset_flag |->
      segment_i.trimmed == (kind == SegTrimmed))
  else $error("parser and session disagree on a trimmed segment");

  a_halted_admits_nothing :
  assert property (@(posedge clk) disable iff (!rst_ni) segment_i.halted |-> !admitted)
  else $error("segment admitted while halted");

  a_timer_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) left_q <= timeout_q)
  else $error("receive timer above its timeout");

  a_timer_enabled :
  assert property (@(posedge clk) disable iff (!rst_ni) expire |-> enable_q && timeout_q != '0)
  else $error("receive timer expired while off or disabled");

  a_timer_halted :
  assert property (@(posedge clk) disable iff (!rst_ni) halt_q |=> left_q == timeout_q)
  else $error("receive timer running while halted");

  a_fail_halts :
  assert property (@(posedge clk) disable iff (!rst_ni)
    fail_o.valid |-> halt_o && fail_o.cause != FailNone)
  else $error("session failure without its halt");

  a_fail_once :
  assert property (@(posedge clk) disable iff (!rst_ni) fail_o.valid |=> !fail_o.valid)
  else $error("session failure reported twice");

  a_fail_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_ni) failing |=> fail_o.valid)
  else $error("halt of an enabled session without a failure");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register ack longer than one cycle");

  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("register ack without a request");

  // session 0 has no link of its own
  if (!HasLink) begin : gen_no_link
    logic unused_link;
    assign unused_link = link_up_i;

    a_no_link_failure :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !(fail_o.valid && fail_o.cause == FailLink))
    else $error("link failure of a session without a link");
  end

endmodule
