module lpt_two_port_props
  import lpt_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    localparam int unsigned CountW = $clog2(QueueDepth + 1)
) (
    input logic clk,
    input logic rst_ni,
    input logic track_i,

    input order_t                       order_i,
    input logic       [NumSessions-1:0] fail_i,
    input logic       [NumSessions-1:0] down_i,
    input order_rpt_t [NumSessions-1:0] report_i,
    input release_t   [NumSessions-1:0] release_i,

    // state of each transmitter
    input logic   [NumSessions-1:0]             push_i,
    input logic   [NumSessions-1:0]             pop_i,
    input logic   [NumSessions-1:0]             go_i,
    input order_t [NumSessions-1:0]             head_i,
    input logic   [NumSessions-1:0][CountW-1:0] queue_count_i,
    input order_t [NumSessions-1:0]             cur_order_i,
    input logic   [NumSessions-1:0]             frame_open_i,
    input logic   [NumSessions-1:0]             fcs_encoded_i,
    input logic   [NumSessions-1:0]             fcs_invert_i,

    output logic                   capture_o,
    output logic                   tracking_o,
    output logic                   done_o,
    output logic                   done_entry_o,
    output logic [     EntryW-1:0] tracked_entry_o,
    output logic [NumSessions-1:0] outcome_o,
    output logic [NumSessions-1:0] flight_o,
    output logic [NumSessions-1:0] fail_hit_o,
    output logic                   own_port_ok_o,
    output logic                   one_outcome_ok_o,
    output logic                   held_ok_o,
    output logic                   flight_ok_o,
    output logic                   end_placed_ok_o,
    output logic                   started_kept_ok_o,
    output logic                   no_start_down_ok_o,
    output logic                   fail_fcs_ok_o,
    output logic                   fail_report_ok_o
);

  // one order at a time is followed, from order_i to its report or release,
  // and known by its entry, which the risk gate gives no other order while
  // it is in a transmitter
  logic tracking_q;
  logic session_q;
  logic [OrderIdW-1:0] id_q;
  logic [EntryW-1:0] entry_q;
  logic capture;
  logic [NumSessions-1:0] report_hit;
  logic [NumSessions-1:0] release_hit;
  logic [NumSessions-1:0] purge_hit;
  logic [NumSessions-1:0] outcome;
  logic [NumSessions-1:0] start_hit;

  assign capture = order_i.req.valid && track_i && !tracking_q;

  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      report_hit[session] = tracking_q && report_i[session].order.req.valid &&
          (report_i[session].order.entry == entry_q);
      release_hit[session] = tracking_q && release_i[session].valid &&
          (release_i[session].entry == entry_q);
      purge_hit[session] = (release_hit[session] && !report_hit[session]) ||
          (report_hit[session] && (report_i[session].resolve == ResolvePurged));
      outcome[session] = report_hit[session] || release_hit[session];
      start_hit[session] = tracking_q && go_i[session] && (head_i[session].entry == entry_q);
    end
  end

  // an order that has ended is watched for a second outcome by its entry
  // until the entry is taken again, and after that by its order ID
  logic done_q;
  logic done_entry_q;
  logic [OrderIdW-1:0] done_id_q;
  logic [EntryW-1:0] done_entry_id_q;
  logic [NumSessions-1:0] again;

  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      if (done_entry_q) begin
        again[session] = (report_i[session].order.req.valid &&
                          (report_i[session].order.entry == done_entry_id_q)) ||
            (release_i[session].valid && (release_i[session].entry == done_entry_id_q));
      end else begin
        again[session] = done_q && report_i[session].order.req.valid &&
            (report_i[session].order.order_id == done_id_q);
      end
    end
  end

  // frame of the followed order, from its start to its report, and the
  // failures of its own session from the start through the first fcs block
  logic [NumSessions-1:0] flight_q;
  logic [NumSessions-1:0] fcs_left_q;
  logic [NumSessions-1:0] hit_q;
  logic [NumSessions-1:0] window;
  logic [NumSessions-1:0] fcs_now;

  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      window[session]  = start_hit[session] || (flight_q[session] && !fcs_left_q[session]);
      fcs_now[session] = flight_q[session] && !fcs_left_q[session] && fcs_encoded_i[session];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      session_q <= 1'b0;
      id_q <= '0;
      entry_q <= '0;
      done_q <= 1'b0;
      done_entry_q <= 1'b0;
      done_id_q <= '0;
      done_entry_id_q <= '0;
      flight_q <= '0;
      fcs_left_q <= '0;
      hit_q <= '0;
    end else begin
      if (capture) begin
        tracking_q <= 1'b1;
        session_q <= order_i.session;
        id_q <= order_i.order_id;
        entry_q <= order_i.entry;
        flight_q <= '0;
        fcs_left_q <= '0;
        hit_q <= '0;
      end else if (|outcome) begin
        tracking_q <= 1'b0;
        done_q <= 1'b1;
        done_entry_q <= 1'b1;
        done_id_q <= id_q;
        done_entry_id_q <= entry_q;
      end
      if (order_i.req.valid && (order_i.entry == done_entry_id_q) && !(tracking_q && |outcome)) begin
        done_entry_q <= 1'b0;
      end
      if (!capture) begin
        for (int session = 0; session < NumSessions; session++) begin
          if (start_hit[session]) begin
            flight_q[session] <= 1'b1;
          end else if (report_hit[session]) begin
            flight_q[session] <= 1'b0;
          end
          if (fcs_now[session]) begin
            fcs_left_q[session] <= 1'b1;
          end
          if (window[session] && fail_i[session]) begin
            hit_q[session] <= 1'b1;
          end
        end
      end
    end
  end

  // place of the followed order in its queue, counted as the orders ahead of it
  logic [NumSessions-1:0] queued_q;
  logic [NumSessions-1:0][CountW-1:0] ahead_q;
  logic [NumSessions-1:0] leaving;
  logic [NumSessions-1:0] head_hit;

  always_comb begin
    for (int session = 0; session < NumSessions; session++) begin
      leaving[session] = queued_q[session] && pop_i[session] && (ahead_q[session] == '0);
      head_hit[session] = (tracking_q || done_q) && pop_i[session] &&
          (head_i[session].entry == entry_q);
    end
  end

  // a purged order is released in the cycle after it leaves its queue
  logic [NumSessions-1:0] purged_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      ahead_q  <= '0;
      purged_q <= '0;
    end else begin
      purged_q <= leaving & ~go_i;
      for (int session = 0; session < NumSessions; session++) begin
        if (capture) begin
          queued_q[session] <= push_i[session];
          ahead_q[session]  <= queue_count_i[session] - CountW'(pop_i[session]);
        end else if (leaving[session]) begin
          queued_q[session] <= 1'b0;
        end else if (pop_i[session]) begin
          ahead_q[session] <= ahead_q[session] - 1'b1;
        end
      end
    end
  end

  // each check reads true when it holds
  logic own_port_ok;
  logic one_outcome_ok;
  logic held_ok;
  logic flight_ok;
  logic end_placed_ok;
  logic started_kept_ok;
  logic no_start_down_ok;
  logic fail_fcs_ok;
  logic fail_report_ok;

  always_comb begin
    own_port_ok = 1'b1;
    held_ok = 1'b1;
    flight_ok = 1'b1;
    end_placed_ok = 1'b1;
    started_kept_ok = 1'b1;
    no_start_down_ok = 1'b1;
    fail_fcs_ok = 1'b1;
    fail_report_ok = 1'b1;
    for (int session = 0; session < NumSessions; session++) begin
      if (capture && (push_i[session] != (1'(session) == order_i.session))) begin
        own_port_ok = 1'b0;
      end
      if (capture && push_i[session] && (queue_count_i[session] == CountW'(QueueDepth))) begin
        held_ok = 1'b0;
      end
      if (tracking_q && (1'(session) != session_q) &&
          (outcome[session] || head_hit[session] || queued_q[session] || flight_q[session])) begin
        own_port_ok = 1'b0;
      end
      if ((leaving[session] != head_hit[session]) || (queued_q[session] && flight_q[session])) begin
        held_ok = 1'b0;
      end
      if (done_q && !tracking_q && (queued_q[session] || flight_q[session] || purged_q[session])) begin
        held_ok = 1'b0;
      end
      if ((tracking_q || done_q) && frame_open_i[session] &&
          (cur_order_i[session].entry == entry_q) && !(tracking_q && flight_q[session])) begin
        flight_ok = 1'b0;
      end
      if ((outcome[session] && queued_q[session]) || (purge_hit[session] != purged_q[session]) ||
          (report_hit[session] && !purge_hit[session] && !flight_q[session])) begin
        end_placed_ok = 1'b0;
      end
      if (purge_hit[session] && flight_q[session]) begin
        started_kept_ok = 1'b0;
      end
      if (go_i[session] && down_i[session]) begin
        no_start_down_ok = 1'b0;
      end
      if (fcs_now[session] && (hit_q[session] || fail_i[session]) && !fcs_invert_i[session]) begin
        fail_fcs_ok = 1'b0;
      end
      if (report_hit[session] && flight_q[session] &&
          (hit_q[session] != (report_i[session].resolve == ResolvePoisoned))) begin
        fail_report_ok = 1'b0;
      end
      if (report_hit[session] && hit_q[session] && !report_i[session].fcs_inverted) begin
        fail_report_ok = 1'b0;
      end
    end
    if (tracking_q && !(|outcome) && !queued_q[session_q] && !flight_q[session_q]) begin
      held_ok = 1'b0;
    end
    one_outcome_ok = !(&outcome) && !(|again) && (done_q || !done_entry_q) &&
        (!done_q || tracking_q || (done_entry_id_q == entry_q));
  end

  assign capture_o = capture;
  assign tracking_o = tracking_q;
  assign done_o = done_q;
  assign done_entry_o = done_entry_q;
  assign tracked_entry_o = entry_q;
  assign outcome_o = outcome;
  assign flight_o = flight_q;
  assign fail_hit_o = hit_q;
  assign own_port_ok_o = own_port_ok;
  assign one_outcome_ok_o = one_outcome_ok;
  assign held_ok_o = held_ok;
  assign flight_ok_o = flight_ok;
  assign end_placed_ok_o = end_placed_ok;
  assign started_kept_ok_o = started_kept_ok;
  assign no_start_down_ok_o = no_start_down_ok;
  assign fail_fcs_ok_o = fail_fcs_ok;
  assign fail_report_ok_o = fail_report_ok;

  p_own_port :
  assert property (@(posedge clk) disable iff (!rst_ni) own_port_ok)
  else $error("order held or ended on the port of the other session");
  p_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_ni) one_outcome_ok)
  else $error("order ended twice or on both ports");
  p_held :
  assert property (@(posedge clk) disable iff (!rst_ni) held_ok)
  else $error("order lost or copied before its report or release");
  p_flight :
  assert property (@(posedge clk) disable iff (!rst_ni) flight_ok)
  else $error("order frame in progress for an order that is not in flight");
  p_end_placed :
  assert property (@(posedge clk) disable iff (!rst_ni) end_placed_ok)
  else $error("order report or release away from the order's place");
  p_started_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) started_kept_ok)
  else $error("started order purged");
  p_no_start_down :
  assert property (@(posedge clk) disable iff (!rst_ni) no_start_down_ok)
  else $error("order started on the port of a down session");
  p_fail_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni) fail_fcs_ok)
  else $error("good fcs encoded after a failure of the order's session");
  p_fail_report :
  assert property (@(posedge clk) disable iff (!rst_ni) fail_report_ok)
  else $error("report of an order started before its session failed is not poisoned");

endmodule
