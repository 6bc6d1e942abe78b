module lpt_feed_extract
  import lpt_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter type trig_t = lpt_pkg::trig_t,
    localparam int unsigned IdxW = $clog2(NumTemplates),
    localparam int unsigned NumKeys = 4,
    localparam int unsigned CountW = 16,
    localparam int unsigned LenW = 16,
    localparam int unsigned OffW = 16
) (
    input logic clk,
    input logic rst_ni,

    // beat and framing results from the framer
    input logic                       beat_valid_i,
    input logic                       beat_pay_i,
    input logic                       beat_first_i,
    input logic                       beat_pay_last_i,
    input logic                       beat_eof_i,
    input logic        [        63:0] beat_data_i,
    input logic        [   ChanW-1:0] beat_channel_i,
    input line_e                      beat_line_i,
    input logic        [FrameIdW-1:0] beat_frame_i,
    input tod_t                       beat_stamp_i,
    input logic                       start_i,
    input logic        [  CountW-1:0] start_index_i,
    input logic                       short_i,
    input logic        [  CountW-1:0] short_index_i,
    input logic                       type_i,
    input logic        [  CountW-1:0] type_index_i,
    input logic signed [         3:0] type_rel_i,
    input logic        [    LenW-1:0] type_len_i,
    input logic                       type_hit_i,
    input logic        [    IdxW-1:0] type_tmpl_i,
    input logic                       end_i,
    input logic                       cut_i,
    input logic        [  CountW-1:0] cut_index_i,
    input logic        [  CountW-1:0] framed_i,
    input logic                       header_ok_i,
    input logic        [  CountW-1:0] count_i,
    input logic        [    SeqW-1:0] seq_i,

    // load count of every channel
    input logic [NumChannels-1:0][LoadCountW-1:0] load_count_i,

    // template of the message whose type is in this beat
    output logic      [   IdxW-1:0]           tmpl_index_o,
    input  msg_kind_e                         tmpl_kind_i,
    input  logic      [NumKeys-1:0]           tmpl_enable_i,
    input  logic      [NumKeys-1:0][OffW-1:0] tmpl_end_i,
    input  logic      [   OffW-1:0]           tmpl_extent_i,

    // messages below the skip count are skipped, those from fill_first up to fill_end are fills
    input logic              skip_valid_i,
    input logic [CountW-1:0] skip_i,
    input logic [CountW-1:0] fill_first_i,
    input logic [CountW-1:0] fill_end_i,

    // fill range and expected number of the packet's channel
    input logic            fill_open_i,
    input logic [SeqW-1:0] fill_low_i,
    input logic [SeqW-1:0] fill_high_i,
    input logic [SeqW-1:0] expected_i,

    output trig_t trig_o,

    // packet results
    output logic                busy_o,
    output logic [   ChanW-1:0] channel_o,
    output logic [FrameIdW-1:0] frame_o,
    output logic                malformed_o,
    output logic [  CountW-1:0] malformed_index_o,
    output logic [         3:0] malformed_cause_o,
    output logic                packet_end_o,
    output logic [  CountW-1:0] packet_done_o,
    output logic                packet_header_o,
    output logic                delivered_o,

    // counter pulses
    output logic       count_message_o,
    output logic       count_duplicate_o,
    output logic       count_miss_o,
    output logic       count_record_o,
    output logic [1:0] count_fill_o
);

  localparam int unsigned KeyId = 0;
  localparam int unsigned KeyPrice = 1;
  localparam int unsigned KeySize = 2;
  localparam int unsigned KeySide = 3;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned PosW = 17;
  localparam int unsigned NumCauses = 5;
  localparam int unsigned CountDelay = 2;

  typedef struct packed {
    logic valid;
    logic [CountW-1:0] index;
    msg_kind_e kind;
    logic [NumKeys-1:0] enable;
    logic [NumKeys-1:0] done;
    logic last;
    logic [NumKeys-1:0][PosW-1:0] left;
    logic [NumKeys-1:0][31:0] value;
  } context_t;

  // packet state
  logic open_q;
  logic drop_q;
  logic [CountW-1:0] drop_index_q;
  logic [ChanW-1:0] channel_q;
  line_e line_q;
  logic delivered_q;
  logic [FrameIdW-1:0] frame_q;
  tod_t stamp_q;
  logic in_packet;
  logic check;
  logic step;

  logic [63:0] prev_q;
  logic [127:0] window;

  context_t [NumContexts-1:0] ctx_q;
  context_t [NumContexts-1:0] ctx_u;
  context_t [NumContexts-1:0] ctx_d;
  logic [NumContexts-1:0] trigger;
  logic [NumContexts-1:0] kill;
  logic [NumContexts-1:0] emit;
  logic [NumContexts-1:0] live;
  logic [NumContexts-1:0] fill;
  logic [NumContexts-1:0] free;
  logic alloc;
  logic alloc_slot;
  logic type_kill;
  context_t fresh;

  // malformed findings of this beat
  logic [NumCauses-1:0] cause_valid;
  logic [NumCauses-1:0][CountW-1:0] cause_index;
  logic found;
  logic [CountW-1:0] found_index;
  logic [3:0] found_cause;

  trig_t trig_d;
  trig_t trig_q;
  logic [NumContexts-1:0][SeqW-1:0] msg_seq;

  logic [CountDelay-1:0] count_valid_q;
  logic [CountDelay-1:0] count_hit_q;
  logic [CountDelay-1:0][CountW-1:0] count_index_q;

  function automatic logic [31:0] take_word(logic [127:0] bytes, logic [2:0] lane);
    return bytes[8*(4'(lane)+4'd5)+:32];
  endfunction

  assign in_packet = open_q || beat_first_i;
  assign check = in_packet && !(drop_q && !beat_first_i);
  assign step = beat_pay_i && in_packet;
  assign window = {beat_data_i, prev_q};

  // malformed findings, the smallest index wins and then the lowest cause
  always_comb begin
    cause_valid[0] = short_i;
    cause_index[0] = short_index_i;
    cause_valid[1] = type_i && type_hit_i && type_len_i >= LenW'(8) && type_len_i < tmpl_extent_i;
    cause_index[1] = type_index_i;
    cause_valid[2] = end_i && cut_i;
    cause_index[2] = cut_index_i;
    cause_valid[3] = start_i && start_index_i >= count_i;
    cause_index[3] = start_index_i;
    cause_valid[4] = end_i && !cut_i && framed_i < count_i;
    cause_index[4] = framed_i;
    if (!check) begin
      cause_valid = '0;
    end

    found = 1'b0;
    found_index = '0;
    found_cause = '0;
    for (int cause = 0; cause < NumCauses; cause++) begin
      if (cause_valid[cause] && (!found || cause_index[cause] < found_index)) begin
        found = 1'b1;
        found_index = cause_index[cause];
        found_cause = (cause == 4) ? 4'd4 : 4'(cause + 1);
      end
    end

    type_kill = 1'b0;
    for (int cause = 0; cause < NumCauses; cause++) begin
      type_kill |= cause_valid[cause] && type_index_i >= cause_index[cause];
    end
  end

  // field contexts
  always_comb begin
    ctx_u = ctx_q;
    for (int slot = 0; slot < NumContexts; slot++) begin
      trigger[slot] = ctx_q[slot].valid && ctx_q[slot].done[KeyPrice] && (beat_valid_i || ctx_q[slot].last);
      kill[slot] = 1'b0;
      for (int cause = 0; cause < NumCauses; cause++) begin
        kill[slot] |= cause_valid[cause] && ctx_q[slot].index >= cause_index[cause];
      end
      if (!ctx_q[slot].valid) begin
        kill[slot] = 1'b0;
      end
      live[slot] = ctx_q[slot].index >= skip_i;
      fill[slot] = ctx_q[slot].index >= fill_first_i && ctx_q[slot].index < fill_end_i;
      emit[slot] = trigger[slot] && !kill[slot] && skip_valid_i &&
          (live[slot] || (fill[slot] && fill_open_i));
      free[slot] = !ctx_q[slot].valid || trigger[slot] || kill[slot];

      if (ctx_q[slot].valid && step) begin
        for (int key = 0; key < NumKeys; key++) begin
          if (ctx_q[slot].enable[key] && !ctx_q[slot].done[key]) begin
            if (ctx_q[slot].left[key] < PosW'(8)) begin
              ctx_u[slot].done[key]  = 1'b1;
              ctx_u[slot].value[key] = take_word(window, ctx_q[slot].left[key][2:0]);
              if (key == KeyPrice) begin
                ctx_u[slot].last = beat_pay_last_i || beat_eof_i;
              end
            end else begin
              ctx_u[slot].left[key] = ctx_q[slot].left[key] - PosW'(8);
            end
          end
        end
      end
    end

    ctx_d = ctx_u;
    for (int slot = 0; slot < NumContexts; slot++) begin
      if (free[slot]) begin
        ctx_d[slot].valid = 1'b0;
      end
    end

    // new context from the template, fields in this beat are taken at once
    fresh = '0;
    fresh.valid = 1'b1;
    fresh.index = type_index_i;
    fresh.kind = tmpl_kind_i;
    fresh.enable = tmpl_enable_i;
    for (int key = 0; key < NumKeys; key++) begin
      logic signed [PosW:0] rel;
      rel = (PosW + 1)'(type_rel_i) + $signed({2'b00, tmpl_end_i[key]});
      if (rel < (PosW + 1)'(8)) begin
        fresh.done[key]  = tmpl_enable_i[key];
        fresh.value[key] = take_word(window, rel[2:0]);
      end else begin
        fresh.left[key] = PosW'(rel - (PosW + 1)'(8));
      end
    end

    alloc = type_i && type_hit_i && check && !type_kill &&
        (tmpl_kind_i == KindCash || tmpl_kind_i == KindFutures);
    alloc_slot = !free[0];
    if (alloc) begin
      ctx_d[alloc_slot] = fresh;
    end
  end

  // record
  always_comb begin
    for (int slot = 0; slot < NumContexts; slot++) begin
      msg_seq[slot] = seq_i + SeqW'(ctx_q[slot].index);
    end

    trig_d = '0;
    for (int slot = 0; slot < NumContexts; slot++) begin
      if (emit[slot]) begin
        trig_d.valid = 1'b1;
        trig_d.kind = ctx_q[slot].kind;
        trig_d.port = PortW'(Port);
        trig_d.channel = channel_q;
        trig_d.frame_id = frame_q;
        trig_d.stamp = stamp_q;
        trig_d.inst_id = ctx_q[slot].enable[KeyId] ? ctx_u[slot].value[KeyId] : '0;
        trig_d.price = ctx_q[slot].enable[KeyPrice] ? ctx_u[slot].value[KeyPrice] : '0;
        trig_d.size = ctx_q[slot].enable[KeySize] ? ctx_u[slot].value[KeySize] : '0;
        trig_d.side = ctx_q[slot].enable[KeySide] ? ctx_u[slot].value[KeySide][31:24] : '0;
        trig_d.fill = !live[slot];
        trig_d.seq = msg_seq[slot];
        trig_d.load_count = load_count_i[channel_q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      trig_q <= '0;
      open_q <= 1'b0;
      drop_q <= 1'b0;
      drop_index_q <= '0;
      channel_q <= '0;
      line_q <= LineA;
      delivered_q <= 1'b0;
      frame_q <= '0;
      stamp_q <= '0;
      prev_q <= '0;
      count_valid_q <= '0;
      count_hit_q <= '0;
      count_index_q <= '0;
    end else begin
      ctx_q  <= ctx_d;
      trig_q <= trig_d;

      if (beat_first_i) begin
        channel_q <= beat_channel_i;
        line_q <= beat_line_i;
        frame_q <= beat_frame_i;
        stamp_q <= beat_stamp_i;
        drop_q <= 1'b0;
      end
      if (end_i && in_packet) begin
        open_q <= 1'b0;
      end else if (beat_first_i) begin
        open_q <= 1'b1;
      end
      if (trig_d.valid) begin
        delivered_q <= 1'b1;
      end else if (beat_first_i) begin
        delivered_q <= 1'b0;
      end
      if (found) begin
        drop_q <= 1'b1;
        drop_index_q <= found_index;
      end
      if (step) begin
        prev_q <= beat_data_i;
      end

      count_valid_q <= {count_valid_q[CountDelay-2:0], type_i && check && !type_kill};
      count_hit_q   <= {count_hit_q[CountDelay-2:0], type_hit_i};
      count_index_q <= {count_index_q[CountDelay-2:0], type_index_i};
    end
  end

  assign trig_o = trig_q;
  assign tmpl_index_o = type_tmpl_i;

  assign busy_o = in_packet || end_i || (|count_valid_q) || ctx_q[0].valid || ctx_q[1].valid;
  assign channel_o = in_packet && beat_first_i ? beat_channel_i : channel_q;
  assign frame_o = in_packet && beat_first_i ? beat_frame_i : frame_q;
  assign malformed_o = found;
  assign malformed_index_o = found_index;
  assign malformed_cause_o = found_cause;
  assign packet_end_o = end_i && in_packet;
  assign packet_header_o = header_ok_i;
  always_comb begin
    if (drop_q && !beat_first_i) begin
      packet_done_o = drop_index_q;
    end else if (found) begin
      packet_done_o = found_index;
    end else begin
      packet_done_o = count_i;
    end
  end

  // counters, once the skip count is known
  assign count_duplicate_o = count_valid_q[CountDelay-1] && count_index_q[CountDelay-1] < skip_i &&
      !(count_index_q[CountDelay-1] >= fill_first_i && count_index_q[CountDelay-1] < fill_end_i);
  assign count_message_o = count_valid_q[CountDelay-1] && !count_duplicate_o && count_hit_q[CountDelay-1];
  assign count_miss_o = count_valid_q[CountDelay-1] && !count_duplicate_o && !count_hit_q[CountDelay-1];
  assign count_record_o = trig_q.valid;
  assign count_fill_o = {
    trig_q.valid && trig_q.fill && line_q == LineB, trig_q.valid && trig_q.fill && line_q == LineA
  };
  assign delivered_o = delivered_q;

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_ni) !(emit[0] && emit[1]))
  else $error("two records in one cycle");
  a_context_free :
  assert property (@(posedge clk) disable iff (!rst_ni) alloc |-> free[0] || free[1])
  else $error("no free field context");
  a_keys_complete :
  assert property (@(posedge clk) disable iff (!rst_ni)
    emit[0] |-> (ctx_u[0].done | ~ctx_q[0].enable) == '1)
  else $error("record before its key fields");
  a_keys_complete_1 :
  assert property (@(posedge clk) disable iff (!rst_ni)
    emit[1] |-> (ctx_u[1].done | ~ctx_q[1].enable) == '1)
  else $error("record before its key fields");
  a_skip_known :
  assert property (@(posedge clk) disable iff (!rst_ni) trigger[0] && !kill[0] |-> skip_valid_i)
  else $error("record before the sequence decision");
  a_skip_known_1 :
  assert property (@(posedge clk) disable iff (!rst_ni) trigger[1] && !kill[1] |-> skip_valid_i)
  else $error("record before the sequence decision");
  // the packet's own copy of the expected number, as the tracker takes it at the first beat,
  // because a restore before the capture can move the channel's copy above the packet
  logic [SeqW-1:0] packet_expected_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_expected_q <= '0;
    end else if (beat_first_i) begin
      packet_expected_q <= expected_i;
    end
  end

  // live records of a packet at or before the expected number lie at or after it, and fill
  // records inside the open range. A gap's records can pass 2^63 after the expected
  // number, where they lie before it again, so a gap is not checked
  for (genvar slot = 0; slot < NumContexts; slot++) begin : gen_checks
    a_fill_inside :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !emit[slot] || live[slot] ||
        (fill_open_i && msg_seq[slot] - fill_low_i <= fill_high_i - fill_low_i))
    else $error("fill record outside the open range");
    a_live_above :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !emit[slot] || !live[slot] || seq_after(seq_i, packet_expected_q) ||
        !seq_after(packet_expected_q, msg_seq[slot]))
    else $error("live record before the expected number");
  end
  a_count_after_skip :
  assert property (@(posedge clk) disable iff (!rst_ni)
    count_valid_q[CountDelay-1] |-> skip_valid_i)
  else $error("message counted before the sequence decision");

endmodule
