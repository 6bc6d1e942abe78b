module lpt_kalman_obs
  import lpt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       capture_i,
    input  logic                       take_i,
    input  logic signed [    FixW-1:0] value_i,
    input  tod_t                       stamp_i,
    input  logic        [FrameIdW-1:0] frame_id_i,
    input  frame_set_t                 wait_set_i,
    input  vbus_t       [NumPorts-1:0] vbus_i,
    input  vsb_t        [NumPorts-1:0] vsb_i,
    output logic                       pending_o,
    output logic                       ready_o,
    output logic signed [    FixW-1:0] ready_value_o,
    output tod_t                       ready_stamp_o,
    output logic        [FrameIdW-1:0] ready_frame_id_o,
    output logic        [         1:0] discarded_o,
    output logic                       replaced_o,
    output logic        [         1:0] became_ready_o
);

  typedef struct packed {
    logic signed [FixW-1:0] value;
    tod_t stamp;
    logic [FrameIdW-1:0] frame_id;
  } entry_t;

  logic pending_q;
  frame_set_t wait_q;
  entry_t entry_q;
  logic ready_q;
  entry_t ready_entry_q;

  // effect of this cycle's broadcasts on a wait set
  function automatic logic hits_bad(frame_set_t wait_set, vbus_t [NumPorts-1:0] vbus);
    logic bad;
    bad = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (vbus[p].done && !vbus[p].good && wait_set[p][vbus[p].done_id]) begin
        bad = 1'b1;
      end
      if (vbus[p].start && wait_set[p][vbus[p].start_id]) begin
        bad = 1'b1;
      end
    end
    return bad;
  endfunction

  function automatic frame_set_t clear_good(frame_set_t wait_set, vbus_t [NumPorts-1:0] vbus);
    frame_set_t remaining;
    remaining = wait_set;
    for (int p = 0; p < NumPorts; p++) begin
      if (vbus[p].done && vbus[p].good) begin
        remaining[p][vbus[p].done_id] = 1'b0;
      end
    end
    return remaining;
  endfunction

  // held observation
  logic old_discard;
  logic old_ready;
  logic old_waiting;
  frame_set_t old_wait;

  assign old_discard = pending_q && hits_bad(wait_q, vbus_i);
  assign old_wait = clear_good(wait_q, vbus_i);
  assign old_ready = pending_q && !old_discard && (old_wait == '0);
  assign old_waiting = pending_q && !old_discard && !old_ready;

  // new observation, waiting on the frames open in its decision cycle
  frame_set_t new_wait_in;
  frame_set_t resolved_bad;
  frame_set_t new_wait;
  logic own_bad;
  logic set_bad;
  logic new_discard;
  logic new_ready;
  entry_t new_entry;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      new_wait_in[p]  = wait_set_i[p] & vsb_i[p].pending;
      resolved_bad[p] = wait_set_i[p] & ~vsb_i[p].pending & vsb_i[p].bad;
    end
  end

  assign own_bad = vsb_i[FutPort].bad[frame_id_i] && !vsb_i[FutPort].pending[frame_id_i];
  assign set_bad = (resolved_bad != '0);
  assign new_discard = capture_i && (own_bad || set_bad || hits_bad(new_wait_in, vbus_i));
  assign new_wait = clear_good(new_wait_in, vbus_i);
  assign new_ready = capture_i && !new_discard && (new_wait == '0);
  assign new_entry = '{value: value_i, stamp: stamp_i, frame_id: frame_id_i};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      wait_q <= '0;
      ready_q <= 1'b0;
      entry_q <= '0;
      ready_entry_q <= '0;
    end else begin
      if (capture_i) begin
        pending_q <= !new_discard && !new_ready;
        wait_q <= (new_discard || new_ready) ? '0 : new_wait;
        entry_q <= new_entry;
      end else begin
        pending_q <= old_waiting;
        wait_q <= old_waiting ? old_wait : '0;
      end

      if (new_ready) begin
        ready_q <= 1'b1;
        ready_entry_q <= new_entry;
      end else if (old_ready) begin
        ready_q <= 1'b1;
        ready_entry_q <= entry_q;
      end else if (take_i) begin
        ready_q <= 1'b0;
      end
    end
  end

  assign pending_o = pending_q;
  assign ready_o = ready_q;
  assign ready_value_o = ready_entry_q.value;
  assign ready_stamp_o = ready_entry_q.stamp;
  assign ready_frame_id_o = ready_entry_q.frame_id;
  assign discarded_o = 2'(old_discard) + 2'(new_discard);
  assign replaced_o = capture_i && old_waiting;
  assign became_ready_o = 2'(old_ready) + 2'(new_ready);

  // assertions
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_ni) take_i |-> ready_q)
  else $error("empty ready slot taken");
  a_pending_waits :
  assert property (@(posedge clk) disable iff (!rst_ni) pending_q |-> (wait_q != '0))
  else $error("pending observation with an empty wait set");
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) !pending_q |-> (wait_q == '0))
  else $error("wait set left behind");

endmodule
