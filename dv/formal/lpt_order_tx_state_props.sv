module lpt_order_tx_state_props
  import lpt_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned SlotW = $clog2(QueueDepth),
    localparam int unsigned CountW = $clog2(QueueDepth + 1)
) (
    input logic clk,
    input logic rst_ni,

    // transmitter ports
    input order_t     order_i,
    input logic       order_room_o,
    input release_t   release_o,
    input order_rpt_t report_o,

    // followed order, from lpt_order_tx_props
    input logic                              capture_i,
    input logic                              tracking_i,
    input logic [OrderIdW-1:0]               tracked_id_i,
    input logic [  EntryW-1:0]               tracked_entry_i,
    input logic [NumPorts-1:0]               tracked_pending_i,
    input logic [NumPorts-1:0]               tracked_bad_i,
    input logic [NumPorts-1:0][FrameIdW-1:0] tracked_frame_i,

    // transmitter state
    input order_t [QueueDepth-1:0]                             queue_orders,
    input logic   [     SlotW-1:0]                             queue_read_q,
    input logic   [     SlotW-1:0]                             queue_write_q,
    input logic   [    CountW-1:0]                             queue_count,
    input logic   [     SlotW-1:0]                             read_slot_q,
    input logic   [     SlotW-1:0]                             write_slot_q,
    input logic   [QueueDepth-1:0][NumPorts-1:0]               slot_need_q,
    input logic   [QueueDepth-1:0][NumPorts-1:0]               slot_bad_q,
    input logic   [QueueDepth-1:0][NumPorts-1:0][FrameIdW-1:0] slot_id_q,
    input logic                                                go,
    input logic                                                purge,
    input logic   [  NumPorts-1:0]                             flight_need_q,
    input logic   [  NumPorts-1:0]                             flight_bad_q,
    input logic   [  NumPorts-1:0][FrameIdW-1:0]               flight_id_q,
    input logic                                                cur_host_q,
    input logic                                                frame_ready,
    input logic                                                frame_active_q,
    input logic                                                frame_last_q,
    input logic                                                beat_valid,
    input logic                                                beat_term,
    input logic                                                beat_fcs,
    input logic   [          57:0]                             pcs_state_q,
    input logic   [          31:0]                             pcs_crc_q,

    // line side of lpt_order_tx_props
    input logic [65:0] tx_block_o,
    input logic        line_fresh_i,
    input logic        line_open_next_i,
    input logic [31:0] line_crc_i,
    input logic [31:0] line_crc_next_i,

    output logic [MaxOrderEntries-1:0] busy_entries_o,
    output logic                       queue_aligned_o,
    output logic                       frame_sequence_o,
    output logic                       entries_distinct_o,
    output logic                       tracked_placed_o,
    output logic                       queued_verdict_o,
    output logic                       flight_verdict_o,
    output logic                       undecided_quiet_o,
    output logic                       decided_poisoned_o,
    output logic                       line_aligned_o
);

  localparam int unsigned Holders = QueueDepth + 2;
  localparam int unsigned FlightHolder = QueueDepth;
  localparam int unsigned ReleaseHolder = QueueDepth + 1;

  logic report_valid;
  logic purge_report;
  logic frame_end;
  logic purge_release;
  logic flight_live;
  logic undecided;
  logic [QueueDepth-1:0] slot_live;

  // a failure purge reports an order from the queue, not the one in flight
  assign report_valid = report_o.order.req.valid && (report_o.resolve != ResolvePurged);
  assign purge_report = report_o.order.req.valid && (report_o.resolve == ResolvePurged);
  assign frame_end = beat_valid && beat_term;
  assign purge_release = release_o.valid && !(report_valid && report_o.fcs_inverted);
  assign flight_live = !cur_host_q && (frame_active_q || beat_valid || report_valid);
  assign undecided = frame_active_q && !frame_last_q;

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      slot_live[slot] = CountW'(SlotW'(slot - read_slot_q)) < queue_count;
    end
  end

  // entries of the orders in the transmitter, from arrival to report or release
  logic [MaxOrderEntries-1:0] busy_q;
  logic [MaxOrderEntries-1:0] busy_next;
  logic room_q;

  always_comb begin
    busy_next = busy_q;
    if (report_valid) begin
      busy_next[report_o.order.entry] = 1'b0;
    end
    if (release_o.valid) begin
      busy_next[release_o.entry] = 1'b0;
    end
    if (order_i.req.valid) begin
      busy_next[order_i.entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      room_q <= 1'b0;
    end else begin
      busy_q <= busy_next;
      room_q <= order_room_o;
    end
  end

  assign busy_entries_o = busy_q;

  // where the followed order is
  logic in_queue_q;
  logic in_flight_q;
  logic released_q;
  logic [SlotW-1:0] slot_q;
  logic leave;

  assign leave = in_queue_q && (go || purge) && (read_slot_q == slot_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_queue_q <= 1'b0;
      in_flight_q <= 1'b0;
      released_q <= 1'b0;
      slot_q <= '0;
    end else if (capture_i) begin
      in_queue_q <= 1'b1;
      in_flight_q <= 1'b0;
      released_q <= 1'b0;
      slot_q <= write_slot_q;
    end else begin
      released_q <= leave && !go;
      if (leave) begin
        in_queue_q  <= 1'b0;
        in_flight_q <= go;
      end else if (in_flight_q && report_valid) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // queue pointers and room
  assign queue_aligned_o = (queue_count <= CountW'(QueueDepth)) &&
      (queue_read_q == read_slot_q) && (queue_write_q == write_slot_q) &&
      (SlotW'(write_slot_q - read_slot_q) == queue_count[SlotW-1:0]) &&
      (!room_q || (queue_count < CountW'(QueueDepth)));

  // the fcs decision is made while active, and no frame starts at a frame end
  assign frame_sequence_o = (!frame_last_q || frame_active_q) &&
      (!frame_end || (!frame_active_q && !frame_ready));

  // every order held is busy, carries its entry in its id and has an entry of its own
  logic [Holders-1:0] holder_valid;
  logic [Holders-1:0][EntryW-1:0] holder_entry;
  logic [Holders-1:0] holder_id_ok;

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      holder_valid[slot] = slot_live[slot];
      holder_entry[slot] = queue_orders[slot].entry;
      holder_id_ok[slot] = queue_orders[slot].order_id[EntryW-1:0] == queue_orders[slot].entry;
    end
    holder_valid[FlightHolder]  = flight_live && !purge_report;
    holder_entry[FlightHolder]  = report_o.order.entry;
    holder_id_ok[FlightHolder]  = report_o.order.order_id[EntryW-1:0] == report_o.order.entry;
    holder_valid[ReleaseHolder] = purge_release;
    holder_entry[ReleaseHolder] = release_o.entry;
    holder_id_ok[ReleaseHolder] = 1'b1;
  end

  always_comb begin
    entries_distinct_o = 1'b1;
    for (int first = 0; first < Holders; first++) begin
      if (holder_valid[first] && !(busy_q[holder_entry[first]] && holder_id_ok[first])) begin
        entries_distinct_o = 1'b0;
      end
      for (int second = first + 1; second < Holders; second++) begin
        if (holder_valid[first] && holder_valid[second] &&
            (holder_entry[first] == holder_entry[second])) begin
          entries_distinct_o = 1'b0;
        end
      end
    end
  end

  // the followed order is in exactly one place, and only while followed
  always_comb begin
    tracked_placed_o = 1'b1;
    if (!tracking_i) begin
      tracked_placed_o = !in_queue_q && !in_flight_q && !released_q;
    end else begin
      if ((32'(in_queue_q) + 32'(in_flight_q) + 32'(released_q)) != 32'd1) begin
        tracked_placed_o = 1'b0;
      end
      if (tracked_id_i[EntryW-1:0] != tracked_entry_i) begin
        tracked_placed_o = 1'b0;
      end
      if (in_queue_q && !(slot_live[slot_q] &&
          (queue_orders[slot_q].order_id == tracked_id_i) &&
          (queue_orders[slot_q].entry == tracked_entry_i))) begin
        tracked_placed_o = 1'b0;
      end
      if (in_flight_q && !purge_report && !(!cur_host_q && (report_o.order.order_id == tracked_id_i) &&
          (report_o.order.entry == tracked_entry_i) &&
          (frame_active_q || frame_end || report_valid))) begin
        tracked_placed_o = 1'b0;
      end
      if (released_q && !(purge_release && (release_o.entry == tracked_entry_i))) begin
        tracked_placed_o = 1'b0;
      end
    end
  end

  // the transmitter's verdict state of the followed order equals the checker's
  always_comb begin
    queued_verdict_o = 1'b1;
    flight_verdict_o = 1'b1;
    for (int port = 0; port < NumPorts; port++) begin
      if (in_queue_q && ((slot_need_q[slot_q][port] != tracked_pending_i[port]) ||
          (slot_bad_q[slot_q][port] != tracked_bad_i[port]) ||
          (tracked_pending_i[port] && (slot_id_q[slot_q][port] != tracked_frame_i[port])))) begin
        queued_verdict_o = 1'b0;
      end
      if (in_flight_q && ((flight_need_q[port] != tracked_pending_i[port]) ||
          (flight_bad_q[port] != tracked_bad_i[port]) ||
          (tracked_pending_i[port] && (flight_id_q[port] != tracked_frame_i[port])))) begin
        flight_verdict_o = 1'b0;
      end
    end
  end

  // before the fcs decision nothing ends, after it a good fcs means clean verdicts
  assign undecided_quiet_o = !(in_flight_q && undecided) || (!frame_end && !report_valid);
  assign decided_poisoned_o = !(in_flight_q && !undecided) || purge_report || report_o.fcs_inverted ||
      (!(|tracked_pending_i) && !(|tracked_bad_i));

  // the line checker descrambles with the encoder's state and keeps its crc
  logic fcs_block_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_block_q <= 1'b0;
    end else begin
      fcs_block_q <= beat_valid && beat_fcs;
    end
  end

  assign line_aligned_o = (line_fresh_i || (tx_block_o[65:8] == pcs_state_q)) &&
      (line_open_next_i == beat_valid) &&
      (!fcs_block_q || (line_crc_i == pcs_crc_q)) &&
      (!line_open_next_i || fcs_block_q || (line_crc_next_i == pcs_crc_q));

  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_ni)
    order_i.req.valid |-> !busy_q[order_i.entry])
  else $error("order took the entry of an order still in the transmitter");

  a_queue_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) queue_aligned_o)
  else $error("order queue pointers or count out of step");

  a_frame_sequence :
  assert property (@(posedge clk) disable iff (!rst_ni) frame_sequence_o)
  else $error("frame sequencer state out of order");

  a_entries_distinct :
  assert property (@(posedge clk) disable iff (!rst_ni) entries_distinct_o)
  else $error("two orders in the transmitter share an entry");

  a_tracked_placed :
  assert property (@(posedge clk) disable iff (!rst_ni) tracked_placed_o)
  else $error("followed order not where expected");

  a_queued_verdict :
  assert property (@(posedge clk) disable iff (!rst_ni) queued_verdict_o)
  else $error("queued verdict state differs from the checker");

  a_flight_verdict :
  assert property (@(posedge clk) disable iff (!rst_ni) flight_verdict_o)
  else $error("verdict state of the order in flight differs from the checker");

  a_undecided_quiet :
  assert property (@(posedge clk) disable iff (!rst_ni) undecided_quiet_o)
  else $error("frame ended before its fcs decision");

  a_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) line_aligned_o)
  else $error("line checker out of step with the encoder");

  a_decided_poisoned :
  assert property (@(posedge clk) disable iff (!rst_ni) decided_poisoned_o)
  else $error("fcs decided good with a bad or missing verdict");

endmodule
