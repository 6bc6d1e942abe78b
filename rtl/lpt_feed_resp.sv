module lpt_feed_resp
  import lpt_pkg::*;
#(
    parameter type pbeat_t = lpt_pkg::pbeat_t,
    parameter type seg_hdr_t = lpt_pkg::seg_hdr_t,
    parameter type resp_t = lpt_pkg::resp_t,
    localparam int unsigned IdxW = $clog2(NumTemplates),
    localparam int unsigned NumLanes = 8,
    localparam int unsigned NumFields = 6,
    localparam int unsigned OffW = 16,
    localparam int unsigned LenW = 16
) (
    input logic     clk,
    input logic     rst_ni,
    input pbeat_t   pbeat_i,
    input seg_hdr_t segment_i,
    input vflag_t   drop_i,

    // type lookup of every lane of the input beat
    input logic [NumLanes-1:0]           lane_hit_i,
    input logic [NumLanes-1:0][IdxW-1:0] lane_tmpl_i,
    input logic [NumLanes-1:0][OffW-1:0] lane_extent_i,

    // template of the type byte one cycle after the lookup
    output logic      [     IdxW-1:0]           tmpl_index_o,
    input  msg_kind_e                           tmpl_kind_i,
    input  logic      [NumFields-1:0]           tmpl_enable_i,
    input  logic      [NumFields-1:0][OffW-1:0] tmpl_start_i,

    // verdicts of the port
    input vbus_t vbus_i,
    input vsb_t  vsb_i,

    // host
    input  logic       reset_i,
    output logic [3:0] state_o,

    output resp_t                 resp_o,
    output logic                  malformed_o,
    output logic   [   ChanW-1:0] malformed_channel_o,
    output logic   [FrameIdW-1:0] malformed_frame_o,
    output logic   [         3:0] malformed_cause_o,
    output vflag_t                lost_o,
    output logic   [         3:0] lost_cause_o
);

  // response fields and their template fields
  localparam int unsigned NumResp = 4;
  localparam int unsigned RespOrder = 0;
  localparam int unsigned RespPrice = 1;
  localparam int unsigned RespSize = 2;
  localparam int unsigned RespLeaves = 3;
  localparam int unsigned FieldPrice = 1;
  localparam int unsigned FieldSize = 2;
  localparam int unsigned FieldOrderId = 4;
  localparam int unsigned FieldLeaves = 5;
  localparam int unsigned LaneW = 4;
  localparam int unsigned TrimW = 14;
  localparam int unsigned CaptureDelay = 4;
  localparam logic [3:0] CauseShort = 4'd5;
  localparam logic [3:0] CauseExtent = 4'd6;
  localparam logic [3:0] CauseStopped = 4'd7;
  localparam logic [LenW-1:0] MinLen = LenW'(8);

  function automatic int unsigned field_width(int unsigned field);
    return (field == RespOrder) ? 8 : 4;
  endfunction

  function automatic logic response_kind(msg_kind_e kind);
    return kind inside {KindAccepted, KindFill, KindDone, KindCancel, KindReject};
  endfunction

  // position in the current message
  typedef struct packed {
    logic [LenW-1:0] index;
    logic [LenW-1:0] len;
    logic [7:0] low;
    logic stop;
  } frame_t;

  // fields of the current message gathered so far
  typedef struct packed {
    logic valid;
    msg_kind_e kind;
    logic [NumResp-1:0] enable;
    logic [NumResp-1:0][OffW-1:0] start;
    logic [NumResp-1:0][7:0][7:0] bytes;
  } ctx_t;

  typedef struct packed {
    frame_t frame;
    ctx_t   ctx;
  } stream_t;

  // one input beat on its way to the capture stage
  typedef struct packed {
    logic valid;
    logic [63:0] data;
    logic [LaneW-1:0] lo;
    logic [LaneW-1:0] hi;
    logic [LenW-1:0] base;
    logic a_ends;
    logic [LaneW-1:0] a_end;
    logic a_bad;
    logic b_start;
    logic [LaneW-1:0] b_lane;
    logic type_a;
    logic type_b;
    logic hit;
    logic [IdxW-1:0] tmpl;
    logic [FrameIdW-1:0] frame;
    tod_t stamp;
  } token_t;

  typedef struct packed {
    token_t token;
    logic resp;
    msg_kind_e kind;
    logic [NumResp-1:0] enable;
    logic [NumResp-1:0][OffW-1:0] start;
  } read_t;

  // segment
  logic tcp;
  logic first;
  logic end_beat;
  logic seg_open_q;
  logic [FrameIdW-1:0] seg_frame_q;
  logic [ChanW-1:0] seg_channel_q;
  tod_t seg_stamp_q;
  logic [FrameIdW-1:0] seg_frame;
  logic [ChanW-1:0] seg_channel;
  tod_t seg_stamp;
  logic [CaptureDelay-1:0] end_valid_q;
  logic [CaptureDelay-1:0][FrameIdW-1:0] end_frame_q;

  // bytes of a trimmed segment below the pointer
  logic trim_first;
  logic [3:0] first_sum;
  logic first_here;
  logic [16:0] first_pos;
  logic trim_wait_q;
  logic [TrimW-1:0] trim_left_q;
  logic [2:0] trim_lane_q;
  logic take;
  logic take_first;
  logic [2:0] take_lane;

  // segment dropped by a pointer write
  logic drop_open;
  logic cut_q;
  logic [CaptureDelay-1:0] end_cut_q;
  logic capture_cut;
  logic held_cut;

  // segment open across a bad verdict
  logic arm_q;
  logic guard;
  logic capture_stop;

  // framing of this beat
  logic live;
  logic [NumLanes-1:0][7:0] lane;
  logic [LaneW-1:0] lo;
  logic [LaneW-1:0] hi;
  logic [LaneW-1:0] count;
  frame_t frame_q;
  frame_t frame_d;
  logic [LenW-1:0] a_len;
  logic a_len_valid;
  logic a_len_new;
  logic a_short;
  logic [LenW-1:0] a_left;
  logic a_ends;
  logic [LaneW-1:0] a_end;
  logic a_type;
  logic [LaneW-1:0] a_type_lane;
  logic b_start;
  logic [LaneW-1:0] b_lane;
  logic b_len_valid;
  logic [LenW-1:0] b_len;
  logic b_short;
  logic b_type;
  logic [LaneW-1:0] type_lane;
  logic [LenW-1:0] type_len;
  logic extent_short;
  logic a_bad;
  logic b_bad;
  logic found;
  logic [3:0] found_cause;
  token_t token_d;
  token_t token_q;
  read_t read_q;
  token_t token;

  // capture stage
  ctx_t ctx_q;
  ctx_t ctx_a;
  ctx_t ctx_b;
  ctx_t ctx_d;
  resp_t resp_d;
  resp_t resp_q;

  // verdicts and the copies of the stream state
  stream_t live_state;
  stream_t committed_q;
  stream_t committed_d;
  stream_t held_q;
  logic held_valid_q;
  logic [FrameIdW-1:0] held_frame_q;
  logic stopped_q;
  logic capture;
  logic [FrameIdW-1:0] capture_frame;
  logic capture_resolved;
  logic capture_bad;
  logic held_done_hit;
  logic held_start_hit;
  logic held_resolved;
  logic held_bad;
  logic held_good;
  logic restore;

  logic unused;

  logic found_q;
  logic [3:0] found_cause_q;
  logic [ChanW-1:0] found_channel_q;
  logic [FrameIdW-1:0] found_frame_q;
  logic stop;
  logic stop_q;
  logic [FrameIdW-1:0] stop_frame_q;

  for (genvar index = 0; index < NumLanes; index++) begin : gen_lane
    assign lane[index] = pbeat_i.data[8*index+:8];
  end

  // gathers the enabled fields from the lanes lo to hi, lane l holding message byte base + l
  function automatic ctx_t gather(ctx_t ctx, logic [63:0] data, logic [LaneW-1:0] first_lane,
                                  logic [LaneW-1:0] last_lane, logic [LenW-1:0] base);
    ctx_t result;
    logic [LenW-1:0] position;
    result = ctx;
    for (int field = 0; field < NumResp; field++) begin
      for (int index = 0; index < NumLanes; index++) begin
        position = base + LenW'(index) - ctx.start[field];
        if (ctx.enable[field] && LaneW'(index) >= first_lane && LaneW'(index) <= last_lane &&
            position < LenW'(field_width(
                field
            ))) begin
          result.bytes[field][position[2:0]] = data[8*index+:8];
        end
      end
    end
    return result;
  endfunction

  // the lane past the beat never selects, the capture stage needs no template index,
  // segments belong to no feed line, and of the segment header only the trim is used
  assign unused = pbeat_i.sof ^ pbeat_i.line ^ type_lane[LaneW-1] ^ token.hit ^ (|token.tmpl)
                ^ (|{segment_i.in_order, segment_i.halted, segment_i.frame_id, segment_i.stamp,
                     segment_i.seq, segment_i.ack, segment_i.flags, segment_i.length});

  // segment bounds
  assign tcp = pbeat_i.valid && pbeat_i.pay && pbeat_i.kind == PayTcp;
  assign first = tcp && pbeat_i.pay_first;
  assign end_beat = (seg_open_q || first) && ((tcp && pbeat_i.pay_last) || (pbeat_i.valid && pbeat_i.eof));
  assign seg_frame = first ? pbeat_i.frame_id : seg_frame_q;
  assign seg_channel = first ? pbeat_i.channel : seg_channel_q;
  assign seg_stamp = first ? pbeat_i.stamp : seg_stamp_q;
  assign live = take && !guard && !cut_q && !drop_open && !frame_q.stop && !stopped_q && !restore && !reset_i;

  // the stream of a trimmed segment starts with payload byte skip, in this beat or a later one
  assign trim_first = first && segment_i.valid && segment_i.trimmed;
  assign first_sum = {1'b0, segment_i.skip[2:0]} + {1'b0, pbeat_i.pay_start};
  assign first_here = !trim_first || (segment_i.skip[15:3] == '0 && !first_sum[3]);
  assign first_pos = {1'b0, segment_i.skip} + 17'(pbeat_i.pay_start);
  assign take_first = first ? first_here : tcp && trim_wait_q && trim_left_q == '0;
  assign take = first ? first_here : tcp && (!trim_wait_q || trim_left_q == '0);
  always_comb begin
    if (!first) begin
      take_lane = trim_lane_q;
    end else if (trim_first) begin
      take_lane = first_sum[2:0];
    end else begin
      take_lane = pbeat_i.pay_start;
    end
  end

  // a segment dropped by the session passes nothing more and is captured as bad
  assign drop_open = drop_i.valid && (seg_open_q || first) && drop_i.frame_id == seg_frame;

  // The rest of a segment open across a bad verdict, or starting right after it, does not follow
  // the committed state, so the stream stops rather than decode it from there.
  assign guard = (restore && (seg_open_q || first) && !end_beat) || (arm_q && first);

  // message boundaries, at most one message ends and one starts in a beat
  always_comb begin
    lo = take_first ? LaneW'(take_lane) : '0;
    hi = pbeat_i.pay_last ? LaneW'(pbeat_i.pay_end) : LaneW'(7);
    count = hi - lo + LaneW'(1);

    a_len_valid = 1'b1;
    if (frame_q.index == '0) begin
      a_len = {lane[3'(lo+LaneW'(1))], lane[lo[2:0]]};
      a_len_valid = lo < hi;
    end else if (frame_q.index == LenW'(1)) begin
      a_len = {lane[lo[2:0]], frame_q.low};
    end else begin
      a_len = frame_q.len;
    end
    a_len_new = a_len_valid && frame_q.index < LenW'(2);
    a_short = a_len_new && a_len < MinLen;
    a_left = a_len - frame_q.index;
    a_ends = a_len_valid && !a_short && a_left <= LenW'(count);
    a_end = lo + a_left[LaneW-1:0] - LaneW'(1);
    a_type_lane = lo + LaneW'(2) - LaneW'(frame_q.index[1:0]);
    a_type = !a_short && frame_q.index <= LenW'(2) && a_type_lane <= hi;

    b_start = a_ends && a_end < hi;
    b_lane = a_end + LaneW'(1);
    b_len_valid = b_start && b_lane + LaneW'(1) <= hi;
    b_len = {lane[3'(b_lane+LaneW'(1))], lane[b_lane[2:0]]};
    b_short = b_len_valid && b_len < MinLen;
    b_type = b_start && !b_short && b_lane + LaneW'(2) <= hi;

    type_lane = a_type ? a_type_lane : b_lane + LaneW'(2);
    type_len = a_type ? a_len : b_len;
    extent_short = (a_type || b_type) && lane_hit_i[type_lane[2:0]] &&
        type_len < lane_extent_i[type_lane[2:0]];
    a_bad = a_short || (a_type && extent_short);
    b_bad = b_short || (b_type && extent_short);
    found = live && (a_bad || b_bad);
    found_cause = (a_short || (!a_bad && b_short)) ? CauseShort : CauseExtent;

    frame_d = frame_q;
    if (live) begin
      if (found) begin
        frame_d.stop = 1'b1;
      end else if (b_start) begin
        frame_d.index = LenW'(hi - b_lane) + LenW'(1);
        if (b_len_valid) begin
          frame_d.len = b_len;
        end else begin
          frame_d.low = lane[b_lane[2:0]];
        end
      end else if (a_ends) begin
        frame_d.index = '0;
      end else begin
        frame_d.index = frame_q.index + LenW'(count);
        if (a_len_new) begin
          frame_d.len = a_len;
        end
        if (!a_len_valid) begin
          frame_d.low = lane[lo[2:0]];
        end
      end
    end

    token_d = '0;
    token_d.valid = live;
    token_d.data = pbeat_i.data;
    token_d.lo = lo;
    token_d.hi = hi;
    token_d.base = frame_q.index - LenW'(lo);
    token_d.a_ends = a_ends || a_short;
    token_d.a_end = a_end;
    token_d.a_bad = a_bad;
    token_d.b_start = b_start && !a_bad;
    token_d.b_lane = b_lane;
    token_d.type_a = a_type;
    token_d.type_b = b_type && !a_bad;
    token_d.hit = lane_hit_i[type_lane[2:0]];
    token_d.tmpl = lane_tmpl_i[type_lane[2:0]];
    token_d.frame = seg_frame;
    token_d.stamp = seg_stamp;
  end

  // template read of the type byte
  assign tmpl_index_o = token_q.tmpl;

  // capture: finish the message that ends here, then start the next
  assign token = read_q.token;

  always_comb begin
    ctx_a = ctx_q;
    if (token.type_a) begin
      ctx_a = '0;
      ctx_a.valid = read_q.resp;
      ctx_a.kind = read_q.kind;
      ctx_a.enable = read_q.enable;
      ctx_a.start = read_q.start;
    end
    ctx_a  = gather(ctx_a, token.data, token.lo, token.a_ends ? token.a_end : token.hi, token.base);

    resp_d = '0;
    if (token.valid && token.a_ends && !token.a_bad && ctx_a.valid) begin
      resp_d.valid = 1'b1;
      resp_d.kind = ctx_a.kind;
      resp_d.frame_id = token.frame;
      resp_d.stamp = token.stamp;
      resp_d.order_id = ctx_a.bytes[RespOrder];
      resp_d.price = ctx_a.bytes[RespPrice][3:0];
      resp_d.size = ctx_a.bytes[RespSize][3:0];
      resp_d.leaves = ctx_a.bytes[RespLeaves][3:0];
    end

    ctx_b = '0;
    if (token.type_b) begin
      ctx_b.valid  = read_q.resp;
      ctx_b.kind   = read_q.kind;
      ctx_b.enable = read_q.enable;
      ctx_b.start  = read_q.start;
    end
    ctx_b = gather(ctx_b, token.data, token.b_lane, token.hi, LenW'(0) - LenW'(token.b_lane));

    if (!token.valid) begin
      ctx_d = ctx_q;
    end else if (token.b_start) begin
      ctx_d = ctx_b;
    end else if (token.a_ends) begin
      ctx_d = '0;
    end else begin
      ctx_d = ctx_a;
    end
  end

  // verdict of a segment at its capture, then of the held one on the broadcast
  always_comb begin
    capture = end_valid_q[CaptureDelay-1];
    capture_frame = end_frame_q[CaptureDelay-1];
    capture_cut = end_cut_q[CaptureDelay-1] || (drop_i.valid && drop_i.frame_id == capture_frame);
    capture_resolved = 1'b1;
    capture_bad = vsb_i.bad[capture_frame];
    if (capture_cut) begin
      capture_bad = 1'b1;
    end else if (vsb_i.pending[capture_frame]) begin
      if (vbus_i.done && vbus_i.done_id == capture_frame) begin
        capture_bad = !vbus_i.good;
      end else if (vbus_i.start && vbus_i.start_id == capture_frame) begin
        capture_bad = 1'b1;
      end else begin
        capture_resolved = 1'b0;
        capture_bad = 1'b0;
      end
    end

    held_done_hit = vbus_i.done && vbus_i.done_id == held_frame_q;
    held_start_hit = vbus_i.start && vbus_i.start_id == held_frame_q;
    held_cut = drop_i.valid && drop_i.frame_id == held_frame_q;
    held_resolved = held_valid_q && (held_done_hit || held_start_hit || held_cut);
    held_bad = held_resolved && !(held_done_hit && vbus_i.good && !held_cut);
    held_good = held_resolved && held_done_hit && vbus_i.good && !held_cut;

    live_state.frame = frame_q;
    live_state.ctx = ctx_q;
    committed_d = committed_q;
    if (held_good) begin
      committed_d = held_q;
    end
    if (capture && capture_resolved && !capture_bad) begin
      committed_d = live_state;
    end
    restore = held_bad || (capture && capture_resolved && capture_bad);
    capture_stop = capture && held_valid_q && !held_resolved;
    stop = (capture_stop || guard) && !stopped_q && !reset_i;
  end

  // segment state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_open_q <= 1'b0;
      seg_frame_q <= '0;
      seg_channel_q <= '0;
      seg_stamp_q <= '0;
      end_valid_q <= '0;
      end_frame_q <= '0;
    end else begin
      if (end_beat) begin
        seg_open_q <= 1'b0;
      end else if (first) begin
        seg_open_q <= 1'b1;
      end
      if (first) begin
        seg_frame_q   <= pbeat_i.frame_id;
        seg_channel_q <= pbeat_i.channel;
        seg_stamp_q   <= pbeat_i.stamp;
      end
      end_valid_q <= {end_valid_q[CaptureDelay-2:0], end_beat && !reset_i};
      end_frame_q <= {end_frame_q[CaptureDelay-2:0], seg_frame};
      if (reset_i) begin
        end_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_wait_q <= 1'b0;
      trim_left_q <= '0;
      trim_lane_q <= '0;
      arm_q <= 1'b0;
      cut_q <= 1'b0;
      end_cut_q <= '0;
    end else begin
      if (end_beat) begin
        cut_q <= 1'b0;
      end else if (drop_open) begin
        cut_q <= 1'b1;
      end
      for (int stage = 0; stage < CaptureDelay - 1; stage++) begin
        end_cut_q[stage+1] <= end_cut_q[stage]
            || (drop_i.valid && end_valid_q[stage] && drop_i.frame_id == end_frame_q[stage]);
      end
      end_cut_q[0] <= end_beat && (cut_q || drop_open);
      if (first) begin
        trim_wait_q <= !first_here;
        trim_left_q <= first_pos[16:3] - 1'b1;
        trim_lane_q <= first_pos[2:0];
      end else if (tcp && trim_wait_q) begin
        if (trim_left_q == '0) begin
          trim_wait_q <= 1'b0;
        end else begin
          trim_left_q <= trim_left_q - 1'b1;
        end
      end
      if (end_beat) begin
        trim_wait_q <= 1'b0;
      end
      arm_q <= restore && !reset_i;
    end
  end

  // stream state, a restore or a host reset wins over the beats in flight
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      ctx_q <= '0;
      token_q <= '0;
      read_q <= '0;
      resp_q <= '0;
      committed_q <= '0;
      held_q <= '0;
      held_valid_q <= 1'b0;
      held_frame_q <= '0;
      stopped_q <= 1'b0;
      found_q <= 1'b0;
      found_cause_q <= '0;
      found_channel_q <= '0;
      found_frame_q <= '0;
      stop_q <= 1'b0;
      stop_frame_q <= '0;
    end else begin
      frame_q <= frame_d;
      ctx_q <= ctx_d;
      token_q <= token_d;
      read_q.token <= token_q;
      read_q.resp <= token_q.hit && response_kind(tmpl_kind_i);
      read_q.kind <= tmpl_kind_i;
      read_q.enable <= {
        tmpl_enable_i[FieldLeaves],
        tmpl_enable_i[FieldSize],
        tmpl_enable_i[FieldPrice],
        tmpl_enable_i[FieldOrderId]
      };
      read_q.start <= {
        tmpl_start_i[FieldLeaves],
        tmpl_start_i[FieldSize],
        tmpl_start_i[FieldPrice],
        tmpl_start_i[FieldOrderId]
      };
      resp_q <= resp_d;
      committed_q <= committed_d;

      if (capture && !capture_resolved) begin
        held_valid_q <= 1'b1;
        held_frame_q <= capture_frame;
        held_q <= live_state;
      end else if (held_resolved) begin
        held_valid_q <= 1'b0;
      end
      if (stop) begin
        stopped_q <= 1'b1;
      end
      stop_q <= stop;
      stop_frame_q <= capture_stop ? capture_frame : seg_frame;

      found_q <= found;
      found_cause_q <= found_cause;
      found_channel_q <= seg_channel;
      found_frame_q <= seg_frame;

      if (restore) begin
        frame_q <= committed_d.frame;
        ctx_q <= committed_d.ctx;
        token_q.valid <= 1'b0;
        read_q.token.valid <= 1'b0;
        resp_q <= '0;
      end

      if (reset_i) begin
        frame_q <= '0;
        ctx_q <= '0;
        token_q.valid <= 1'b0;
        read_q.token.valid <= 1'b0;
        resp_q <= '0;
        committed_q <= '0;
        held_valid_q <= 1'b0;
        stopped_q <= 1'b0;
      end
    end
  end

  assign resp_o = resp_q;
  assign malformed_o = found_q;
  assign malformed_cause_o = found_cause_q;
  assign malformed_channel_o = found_channel_q;
  assign malformed_frame_o = found_frame_q;

  // responses lost for good
  assign lost_o.valid = found_q || stop_q;
  assign lost_o.frame_id = found_q ? found_frame_q : stop_frame_q;
  assign lost_cause_o = found_q ? found_cause_q : CauseStopped;
  assign state_o = {stopped_q, frame_q.stop, held_valid_q, frame_q.index != '0};

  a_one_type :
  assert property (@(posedge clk) disable iff (!rst_ni) !(a_type && b_type))
  else $error("two message types in one beat");
  a_segments_apart :
  assert property (@(posedge clk) disable iff (!rst_ni) end_beat |-> ##1 !tcp ##1 !tcp ##1 !tcp)
  else $error("segment payload within three cycles of the one before");
  a_one_loss :
  assert property (@(posedge clk) disable iff (!rst_ni) !(found_q && stop_q))
  else $error("malformed finding and stream stop in one cycle");
  a_capture_settled :
  assert property (@(posedge clk) disable iff (!rst_ni)
    capture |-> !token_q.valid && !read_q.token.valid)
  else $error("segment captured with beats in flight");
  a_no_good_after_bad :
  assert property (@(posedge clk) disable iff (!rst_ni)
    !(held_bad && capture && capture_resolved && !capture_bad))
  else $error("good segment captured behind a bad one");
  a_trim_before_end :
  assert property (@(posedge clk) disable iff (!rst_ni) tcp && pbeat_i.pay_last |-> take)
  else $error("trimmed segment ends before its first byte past the pointer");
  a_take_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_ni)
    take_first && pbeat_i.pay_last |-> take_lane <= pbeat_i.pay_end)
  else $error("first byte past the pointer beyond the payload");
  c_trim_later_beat :
  cover property (@(posedge clk) disable iff (!rst_ni) take_first && !first);
  c_stop_behind_bad :
  cover property (@(posedge clk) disable iff (!rst_ni) guard && !stopped_q);
  c_split_response :
  cover property (@(posedge clk) disable iff (!rst_ni) capture && frame_q.index != '0);
  c_restore :
  cover property (@(posedge clk) disable iff (!rst_ni) restore && frame_q != committed_d.frame);

endmodule
