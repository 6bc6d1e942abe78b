module lpt_order_tx
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned Session = 0,
    parameter type order_t = lpt_pkg::order_t,
    parameter type rpt_t = lpt_pkg::order_rpt_t,
    parameter type host_t = lpt_pkg::host_rpt_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input logic clk,
    input logic rst_ni,

    input order_t                order_i,
    input logic                  order_req_valid_i,
    input logic                  kill_i,
    input logic                  fail_i = 1'b0,
    input logic                  down_i = 1'b0,
    input vbus_t  [NumPorts-1:0] vbus_i,
    input vsb_t   [NumPorts-1:0] vsb_i,
    input tod_t                  tod_i,
    input logic   [        31:0] rcv_ptr_i,

    output logic     [65:0] tx_block_o,
    output logic            order_room_o,
    output release_t        release_o,
    output rpt_t            report_o,
    output event_t          event_o,
    output host_t           host_rpt_o,

    input  req_t reg_req_i,
    output rsp_t reg_rsp_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueSlotW = $clog2(QueueDepth);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned NumFields = 10;
  localparam int unsigned SumFields = 8;
  localparam int unsigned TemplateWords = 16;
  localparam int unsigned HostWords = 32;
  localparam int unsigned HostFields = 5;
  localparam int unsigned PadW = 8;
  localparam int unsigned AheadW = LatRisk - 1;
  localparam int unsigned EventSource = (Session == 0) ? EvSrcOrderTx : EvSrcOrderTx1;

  // configuration and session
  logic [TemplateWords-1:0][63:0] template_words;
  logic [7:0] template_len;
  logic [10:0] max_frame_len;
  logic [15:0] ip_base;
  logic [15:0] tcp_base;
  logic [NumFields-1:0][6:0] field_offset;
  logic [NumFields-1:0] field_enable;
  logic [SumFields-1:0] field_odd;
  logic [MaxContracts-1:0][InstIdW-1:0] instrument;
  logic [15:0] ip_id;
  logic [31:0] send_ptr;

  // host frame
  logic [HostWords-1:0][63:0] host_words;
  logic [8:0] host_len;
  logic host_patch;
  logic host_invert;
  logic [15:0] host_ip_base;
  logic [15:0] host_tcp_base;
  logic [HostFields-1:0][7:0] host_offset;
  logic [HostFields-1:0] host_enable;
  logic [HostFields-1:0] host_patched;
  logic host_pending;
  logic host_go;
  logic start;
  logic [AheadW-1:0] request_q;
  logic request_ahead;

  // queue
  order_t head;
  logic queue_full;
  logic queue_empty;
  logic [CountW-1:0] queue_count;
  logic push;
  logic pop;
  logic go;
  logic purge;
  logic purge_kill;
  logic purge_fail;
  logic ready_q;

  // session failure
  logic fail;
  logic down;
  logic fcs_sent_q;
  logic poison_q;
  logic fail_window;
  logic poison_now;
  logic fcs_inverted;
  resolve_e resolve_q;
  logic purge_report_q;
  order_t purge_order_q;

  // verdict state of each queue slot and of the order in flight
  logic [QueueSlotW-1:0] write_slot_q;
  logic [QueueSlotW-1:0] read_slot_q;
  logic [QueueDepth-1:0][NumPorts-1:0] slot_need_q;
  logic [QueueDepth-1:0][NumPorts-1:0] slot_bad_q;
  logic [QueueDepth-1:0][NumPorts-1:0][FrameIdW-1:0] slot_id_q;
  logic [QueueDepth-1:0] slot_kill_q;
  logic [QueueDepth-1:0] slot_fail_q;
  logic [QueueDepth-1:0][NumPorts-1:0] slot_need;
  logic [QueueDepth-1:0][NumPorts-1:0] slot_bad;
  logic [NumPorts-1:0] capture_need;
  logic [NumPorts-1:0] capture_bad;
  logic [NumPorts-1:0] flight_need_q;
  logic [NumPorts-1:0] flight_bad_q;
  logic [NumPorts-1:0][FrameIdW-1:0] flight_id_q;
  logic [NumPorts-1:0] flight_need;
  logic [NumPorts-1:0] flight_bad;

  // order in flight
  order_t cur_order_q;
  logic [InstIdW-1:0] cur_instrument_q;
  logic [15:0] cur_ip_id_q;
  logic [31:0] cur_seq_q;
  logic [31:0] cur_ack_q;
  tod_t cur_stamp_q;
  logic started_q;
  logic cur_host_q;
  logic cur_patch_q;
  logic cur_invert_q;
  logic [8:0] cur_len_q;

  // builder inputs
  logic [OrderIdW-1:0] src_order_id;
  logic [InstIdW-1:0] src_instrument;
  logic [7:0] src_side;
  logic [PriceW-1:0] src_price;
  logic [SizeW-1:0] src_qty;
  logic [15:0] src_ip_id;
  logic [31:0] src_seq;
  logic [31:0] src_ack;
  logic [7:0] cur_side;
  logic [15:0] ip_csum;
  logic [15:0] tcp_csum;
  logic [SumFields-1:0] sum_odd;
  logic [SumFields-1:0] sum_enable;
  logic [15:0] sum_ip_base;
  logic [15:0] sum_tcp_base;
  logic flight_resolved;
  logic flight_bad_any;

  // builder and encoder
  logic frame_ready;
  logic frame_busy;
  logic beat_valid;
  logic beat_fcs;
  logic beat_term;
  logic [2:0] fcs_lane;
  logic [63:0] beat_data;
  logic [PadW-1:0] pad_beats;
  logic inverted;
  logic missing;
  logic frame_end;
  logic order_end;
  logic host_end;
  logic poison_end;

  // outputs
  logic report_valid_q;
  logic host_valid_q;
  release_t release_q;
  event_t event_q;

  // verdict follow-up of one holder
  function automatic logic [1:0] follow(logic need, logic bad, logic [FrameIdW-1:0] frame_id,
                                        vbus_t vbus);
    if (need && vbus.done && (vbus.done_id == frame_id)) begin
      return {1'b0, !vbus.good};
    end
    if (need && vbus.start && (vbus.start_id == frame_id)) begin
      return 2'b01;
    end
    return {need, bad};
  endfunction

  lpt_tx_regs #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_regs (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .reg_req_i            (reg_req_i),
      .reg_rsp_o            (reg_rsp_o),
      .template_o           (template_words),
      .template_len_o       (template_len),
      .max_frame_len_o      (max_frame_len),
      .ip_base_o            (ip_base),
      .tcp_base_o           (tcp_base),
      .field_offset_o       (field_offset),
      .field_enable_o       (field_enable),
      .instrument_o         (instrument),
      .host_words_o         (host_words),
      .host_len_o           (host_len),
      .host_patch_o         (host_patch),
      .host_invert_o        (host_invert),
      .host_ip_base_o       (host_ip_base),
      .host_tcp_base_o      (host_tcp_base),
      .host_offset_o        (host_offset),
      .host_enable_o        (host_enable),
      .host_pending_o       (host_pending),
      .host_start_i         (host_go),
      .host_end_i           (host_end),
      .ip_id_o              (ip_id),
      .send_ptr_o           (send_ptr),
      .rcv_ptr_i            (rcv_ptr_i),
      .ip_id_step_i         (go || (host_go && host_patch)),
      .send_advance_i       (frame_end && !inverted && !poison_now && (!cur_host_q || cur_patch_q)),
      .send_host_i          (cur_host_q),
      .count_sent_i         (order_end),
      .count_poisoned_i     (poison_end),
      .count_purged_i       (purge_kill),
      .count_fail_purged_i  (purge_fail),
      .count_fail_poisoned_i(poison_end && poison_now),
      .count_missing_i      (order_end && missing),
      .pad_beats_i          (pad_beats),
      .queue_count_i        (queue_count),
      .busy_i               (frame_busy)
  );

  // order queue, shared with the other session's transmitter
  assign push = order_i.req.valid && (order_i.session == 1'(Session));
  assign fail = fail_i;
  assign down = down_i;

  lpt_fifo #(
      .Depth (QueueDepth),
      .data_t(order_t)
  ) u_queue (
      .clk    (clk),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (order_i),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign frame_end = beat_valid && beat_term;
  assign order_end = frame_end && !cur_host_q;
  assign host_end = frame_end && cur_host_q;
  assign poison_end = order_end && (inverted || poison_now);
  assign go = frame_ready && !queue_empty && !slot_kill_q[read_slot_q] && !slot_fail_q[read_slot_q] &&
      !kill_i && !down;

  // a failure purge gives a report as well, so it waits for any order's frame end
  assign purge_kill = !queue_empty && slot_kill_q[read_slot_q] && !poison_end;
  assign purge_fail = !queue_empty && slot_fail_q[read_slot_q] && !order_end;
  assign purge = purge_kill || purge_fail;
  assign pop = go || purge;

  // a host frame takes the port only with no order queued, arriving or in the risk gate
  assign request_ahead = order_req_valid_i || (|request_q);
  assign host_go = frame_ready && host_pending && queue_empty && !push && !request_ahead;
  assign host_patched = host_patch ? host_enable : '0;
  assign start = go || host_go;

  // the risk gate samples room one cycle before its order arrives
  assign order_room_o = ready_q && ((queue_count + CountW'(push)) <= CountW'(QueueDepth - 1));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      request_q <= '0;
    end else begin
      ready_q   <= 1'b1;
      request_q <= AheadW'({request_q, order_req_valid_i});
    end
  end

  // verdicts
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic [FrameIdW-1:0] frame_id;
      frame_id = order_i.req.trig[port].frame_id;
      {capture_need[port], capture_bad[port]} = follow(
        order_i.req.trig[port].valid && vsb_i[port].pending[frame_id],
        order_i.req.trig[port].valid && !vsb_i[port].pending[frame_id] && vsb_i[port].bad[frame_id],
        frame_id,
        vbus_i[port]
      );
      for (int slot = 0; slot < QueueDepth; slot++) begin
        {slot_need[slot][port], slot_bad[slot][port]} = follow(
            slot_need_q[slot][port], slot_bad_q[slot][port], slot_id_q[slot][port], vbus_i[port]);
      end
      {flight_need[port], flight_bad[port]} =
          follow(flight_need_q[port], flight_bad_q[port], flight_id_q[port], vbus_i[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q <= '0;
      slot_need_q <= '0;
      slot_bad_q <= '0;
      slot_id_q <= '0;
      slot_kill_q <= '0;
      slot_fail_q <= '0;
      flight_need_q <= '0;
      flight_bad_q <= '0;
      flight_id_q <= '0;
    end else begin
      slot_need_q <= slot_need;
      slot_bad_q  <= slot_bad;
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (!slot_kill_q[slot] && !slot_fail_q[slot]) begin
          slot_kill_q[slot] <= kill_i && !(fail || down);
          slot_fail_q[slot] <= fail || down;
        end
      end

      if (push) begin
        write_slot_q <= write_slot_q + QueueSlotW'(1);
        slot_need_q[write_slot_q] <= capture_need;
        slot_bad_q[write_slot_q] <= capture_bad;
        slot_kill_q[write_slot_q] <= kill_i && !(fail || down);
        slot_fail_q[write_slot_q] <= fail || down;
        for (int port = 0; port < NumPorts; port++) begin
          slot_id_q[write_slot_q][port] <= order_i.req.trig[port].frame_id;
        end
      end

      if (pop) begin
        read_slot_q <= read_slot_q + QueueSlotW'(1);
      end

      if (go) begin
        flight_need_q <= slot_need[read_slot_q];
        flight_bad_q  <= slot_bad[read_slot_q];
        flight_id_q   <= slot_id_q[read_slot_q];
      end else if (host_go) begin
        flight_need_q <= '0;
        flight_bad_q  <= '0;
      end else begin
        flight_need_q <= flight_need;
        flight_bad_q  <= flight_bad;
      end
    end
  end

  // order in flight
  always_ff @(posedge clk) begin
    if (go) begin
      cur_order_q <= head;
      cur_instrument_q <= instrument[head.req.contract];
    end
    if (start) begin
      cur_ip_id_q <= ip_id;
      cur_seq_q <= send_ptr;
      cur_ack_q <= rcv_ptr_i;
      cur_len_q <= host_len;
      cur_patch_q <= host_patch;
      cur_invert_q <= host_invert;
    end
    if (started_q) begin
      cur_stamp_q <= tod_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      cur_host_q <= 1'b0;
    end else begin
      started_q <= start;
      if (start) begin
        cur_host_q <= host_go;
      end
    end
  end

  // a failure poisons the order in flight until its first fcs byte is encoded
  assign fail_window  = !cur_host_q && !fcs_sent_q;
  assign poison_now   = poison_q || (fail && fail_window);
  assign fcs_inverted = inverted || poison_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_sent_q <= 1'b1;
      poison_q   <= 1'b0;
      resolve_q  <= ResolveNone;
    end else begin
      if (start) begin
        fcs_sent_q <= 1'b0;
        poison_q   <= go && fail;
      end else begin
        if (beat_valid && beat_fcs) begin
          fcs_sent_q <= 1'b1;
        end
        if (fail && fail_window) begin
          poison_q <= 1'b1;
        end
      end
      if (order_end) begin
        if (poison_now) begin
          resolve_q <= ResolvePoisoned;
        end else if (!inverted && fail && fcs_sent_q) begin
          resolve_q <= ResolveOrphaned;
        end else begin
          resolve_q <= ResolveNone;
        end
      end
    end
  end

  // field values, straight from the queue head for the first beat
  assign cur_side = {7'd0, cur_order_q.req.side == SideSell};

  always_comb begin
    if (go) begin
      src_order_id = head.order_id;
      src_instrument = instrument[head.req.contract];
      src_side = {7'd0, head.req.side == SideSell};
      src_price = head.req.price;
      src_qty = head.req.qty;
      src_ip_id = ip_id;
      src_seq = send_ptr;
      src_ack = rcv_ptr_i;
    end else begin
      src_order_id = cur_order_q.order_id;
      src_instrument = cur_instrument_q;
      src_side = cur_side;
      src_price = cur_order_q.req.price;
      src_qty = cur_order_q.req.qty;
      src_ip_id = cur_ip_id_q;
      src_seq = cur_seq_q;
      src_ack = cur_ack_q;
    end
  end

  for (genvar field = 0; field < SumFields; field++) begin : gen_odd
    assign field_odd[field] = field_offset[field][0];
  end

  // a host frame sums its identification, sequence and acknowledgment fields only
  always_comb begin
    sum_odd = field_odd;
    sum_enable = field_enable[SumFields-1:0];
    sum_ip_base = ip_base;
    sum_tcp_base = tcp_base;
    if (cur_host_q) begin
      sum_enable = '0;
      for (int field = 0; field < 3; field++) begin
        sum_odd[SumFields-3+field] = host_offset[field][0];
        sum_enable[SumFields-3+field] = host_patched[field];
      end
      sum_ip_base  = host_ip_base;
      sum_tcp_base = host_tcp_base;
    end
  end

  assign flight_resolved = cur_host_q || !(|flight_need_q);
  assign flight_bad_any  = cur_host_q ? cur_invert_q : |flight_bad_q;

  lpt_tx_csum u_csum (
      .clk           (clk),
      .order_id_i    (cur_order_q.order_id),
      .instrument_i  (cur_instrument_q),
      .side_i        (cur_side),
      .price_i       (cur_order_q.req.price),
      .qty_i         (cur_order_q.req.qty),
      .ip_id_i       (cur_ip_id_q),
      .seq_i         (cur_seq_q),
      .ack_i         (cur_ack_q),
      .field_odd_i   (sum_odd),
      .field_enable_i(sum_enable),
      .ip_base_i     (sum_ip_base),
      .tcp_base_i    (sum_tcp_base),
      .ip_csum_o     (ip_csum),
      .tcp_csum_o    (tcp_csum)
  );

  lpt_tx_frame u_frame (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .template_i     (template_words),
      .template_len_i (template_len),
      .max_frame_len_i(max_frame_len),
      .field_offset_i (field_offset),
      .field_enable_i (field_enable),
      .host_words_i   (host_words),
      .host_len_i     (host_len),
      .host_offset_i  (host_offset),
      .host_enable_i  (host_patched),
      .order_id_i     (src_order_id),
      .instrument_i   (src_instrument),
      .side_i         (src_side),
      .price_i        (src_price),
      .qty_i          (src_qty),
      .ip_id_i        (src_ip_id),
      .seq_i          (src_seq),
      .ack_i          (src_ack),
      .ip_csum_i      (ip_csum),
      .tcp_csum_i     (tcp_csum),
      .start_i        (start),
      .start_host_i   (host_go),
      .resolved_i     (flight_resolved),
      .bad_i          (flight_bad_any),
      .ready_o        (frame_ready),
      .busy_o         (frame_busy),
      .beat_valid_o   (beat_valid),
      .beat_fcs_o     (beat_fcs),
      .beat_term_o    (beat_term),
      .fcs_lane_o     (fcs_lane),
      .beat_data_o    (beat_data),
      .pad_beats_o    (pad_beats),
      .inverted_o     (inverted),
      .missing_o      (missing)
  );

  lpt_tx_pcs u_pcs (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .beat_valid_i(beat_valid),
      .beat_fcs_i  (beat_fcs),
      .beat_term_i (beat_term),
      .fcs_lane_i  (fcs_lane),
      .beat_data_i (beat_data),
      .invert_i    (inverted || poison_now),
      .tx_block_o  (tx_block_o)
  );

  // release and event in the cycle of the terminate block
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      host_valid_q <= 1'b0;
      release_q <= '0;
      event_q <= '0;
      purge_report_q <= 1'b0;
    end else begin
      report_valid_q <= order_end;
      host_valid_q <= host_end;
      purge_report_q <= purge_fail;

      release_q <= '0;
      if (poison_end) begin
        release_q.valid <= 1'b1;
        release_q.entry <= cur_order_q.entry;
        release_q.contract <= cur_order_q.req.contract;
        release_q.side <= cur_order_q.req.side;
        release_q.qty <= cur_order_q.req.qty;
        release_q.session <= 1'(Session);
        release_q.resolve <= poison_now ? ResolvePoisoned : ResolveNone;
      end else if (purge) begin
        release_q.valid <= 1'b1;
        release_q.entry <= head.entry;
        release_q.contract <= head.req.contract;
        release_q.side <= head.req.side;
        release_q.qty <= head.req.qty;
        release_q.session <= 1'(Session);
        release_q.resolve <= purge_fail ? ResolvePurged : ResolveNone;
      end

      event_q <= '0;
      if (poison_end) begin
        event_q.valid <= 1'b1;
        event_q.code <= EvOrderPoisoned;
        event_q.source <= 8'(EventSource);
        event_q.data[EntryW-1:0] <= cur_order_q.entry;
        event_q.data[8+:ContractW] <= cur_order_q.req.contract;
        event_q.data[16] <= missing;
        event_q.data[17] <= poison_now;
        event_q.data[24+:PadW] <= pad_beats;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (purge_fail) begin
      purge_order_q <= head;
    end
  end

  // the order in flight and its outcome stay in place until the next start, at least a cycle
  // after the terminate block, so the report needs no copy of them
  always_comb begin
    report_o = '0;
    if (purge_report_q) begin
      report_o.order = purge_order_q;
      report_o.order.req.valid = 1'b1;
      report_o.resolve = ResolvePurged;
    end else begin
      report_o.order = cur_order_q;
      report_o.order.req.valid = report_valid_q;
      report_o.tx_stamp = cur_stamp_q;
      report_o.tcp_seq = cur_seq_q;
      report_o.pad_beats = pad_beats;
      report_o.fcs_inverted = fcs_inverted;
      report_o.resolve = resolve_q;
      // a failure in the report cycle itself still orphans a good frame
      if (report_valid_q && (resolve_q == ResolveNone) && !fcs_inverted && fail) begin
        report_o.resolve = ResolveOrphaned;
      end
    end
  end

  always_comb begin
    host_rpt_o = '0;
    host_rpt_o.valid = host_valid_q;
    host_rpt_o.tx_stamp = cur_stamp_q;
    host_rpt_o.length = cur_len_q;
    host_rpt_o.patched = cur_patch_q;
    host_rpt_o.tcp_seq = cur_patch_q ? cur_seq_q : '0;
    host_rpt_o.tcp_ack = cur_patch_q ? cur_ack_q : '0;
    host_rpt_o.fcs_inverted = cur_invert_q;
  end

  assign release_o = release_q;
  assign event_o   = event_q;

  a_room_respected :
  assert property (@(posedge clk) disable iff (!rst_ni) push |-> !queue_full)
  else $error("order arrived with the queue full");
  a_slots_match_queue :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (write_slot_q - read_slot_q) == queue_count[QueueSlotW-1:0])
  else $error("verdict slots out of step with the order queue");
  a_killed_never_start :
  assert property (@(posedge clk) disable iff (!rst_ni)
    go |-> !slot_kill_q[read_slot_q] && !slot_fail_q[read_slot_q] && !kill_i)
  else $error("a purged order started");
  a_one_mark :
  assert property (@(posedge clk) disable iff (!rst_ni) !(|(slot_kill_q & slot_fail_q)))
  else $error("an order marked by both kill and failure");
  a_no_start_down :
  assert property (@(posedge clk) disable iff (!rst_ni) down |-> !go)
  else $error("an order started on a down port");
  a_fail_poisons_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_valid && beat_fcs && !cur_host_q && (poison_q || fail) |-> poison_now)
  else $error("a failure before the fcs left it good");
  a_reports_apart :
  assert property (@(posedge clk) disable iff (!rst_ni) !(purge_report_q && report_valid_q))
  else $error("purge report met a frame report");
  a_poisoned_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_valid && beat_fcs && (|flight_bad_q) |-> inverted)
  else $error("a bad trigger frame gave an order a good fcs");
  a_report_good_only_clean :
  assert property (@(posedge clk) disable iff (!rst_ni)
    frame_end && !inverted |-> !(|flight_bad_q) && !(|flight_need_q))
  else $error("order reported good with a bad or missing verdict");
  a_report_source_held :
  assert property (@(posedge clk) disable iff (!rst_ni) frame_end |-> !start)
  else $error("order replaced before its report");
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_ni) !(go && host_go))
  else $error("order and host frame started together");
  a_host_after_orders :
  assert property (@(posedge clk) disable iff (!rst_ni)
    host_go |-> queue_empty && !push && !order_req_valid_i && !(|request_q))
  else $error("host frame started with an order queued, arriving or requested");
  a_order_requested :
  assert property (@(posedge clk) disable iff (!rst_ni) push |-> $past(order_req_valid_i, LatRisk))
  else $error("order arrived without its request from the decision unit");
  a_host_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni)
    frame_end && cur_host_q |-> inverted == cur_invert_q && !missing && pad_beats == '0)
  else $error("host frame fcs or pad not as asked");
  a_release_with_poison :
  assert property (@(posedge clk) disable iff (!rst_ni)
    report_valid_q && fcs_inverted |-> release_q.valid && (release_q.entry == cur_order_q.entry))
  else $error("poisoned report without its release");
  a_tx_sync_header :
  assert property (@(posedge clk) disable iff (!rst_ni) started_q |-> tx_block_o[1:0] == 2'b01)
  else $error("start block without a control sync header");

endmodule
