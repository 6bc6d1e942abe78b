module lpt_event_queue
  import lpt_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    localparam int unsigned LevelW = $clog2(Depth + 1),
    localparam int unsigned RankW  = $clog2(NumEventSources + 1),
    localparam int unsigned InputW = $clog2(NumEventSources)
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  event_t [NumEventSources-1:0] event_i,
    input  tod_t                         tod_i,
    input  logic                         pop_i,
    output logic   [         InputW-1:0] head_input_o,
    output logic   [                7:0] head_code_o,
    output logic   [                7:0] head_source_o,
    output logic   [               47:0] head_data_o,
    output tod_t                         head_stamp_o,
    output logic   [         LevelW-1:0] level_o,
    output logic   [          RankW-1:0] dropped_o
);

  localparam int unsigned EventPtrW = $clog2(Depth);
  localparam int unsigned EventCountW = LevelW;

  typedef struct packed {
    logic [InputW-1:0] input_num;
    logic [7:0] code;
    logic [7:0] source;
    logic [47:0] data;
    tod_t stamp;
  } entry_t;

  // registered event inputs
  event_t [NumEventSources-1:0] event_q;
  tod_t event_stamp_q;

  // event queue, several writes per cycle
  entry_t event_mem_q[Depth];
  logic [EventPtrW-1:0] event_wr_ptr_q;
  logic [EventPtrW-1:0] event_rd_ptr_q;
  logic [EventCountW-1:0] event_count_q;

  logic [NumEventSources-1:0][RankW-1:0] rank;
  logic [NumEventSources-1:0] accept;
  logic [RankW-1:0] num_valid;
  logic [RankW-1:0] num_accepted;
  logic [RankW-1:0] num_dropped;
  logic [EventCountW-1:0] event_free;

  logic event_pop;
  entry_t event_head;

  assign event_pop = pop_i;

  // input stage
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      event_stamp_q <= '0;
    end else begin
      event_q <= event_i;
      event_stamp_q <= tod_i;
    end
  end

  // rank of each event among the valid ones of its cycle
  always_comb begin
    num_valid = '0;
    for (int source = 0; source < NumEventSources; source++) begin
      rank[source] = num_valid;
      num_valid = num_valid + RankW'(event_q[source].valid);
    end
  end

  assign event_free = EventCountW'(Depth) - event_count_q;

  always_comb begin
    num_accepted = '0;
    for (int source = 0; source < NumEventSources; source++) begin
      accept[source] = event_q[source].valid && (EventCountW'(rank[source]) < event_free);
      num_accepted   = num_accepted + RankW'(accept[source]);
    end
    num_dropped = num_valid - num_accepted;
  end

  // each slot takes the accepted event whose rank lands on it
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Depth; slot++) begin
      for (int source = 0; source < NumEventSources; source++) begin
        if (accept[source] && (EventPtrW'(event_wr_ptr_q + EventPtrW'(rank[source])) ==
                               EventPtrW'(slot))) begin
          event_mem_q[slot].input_num <= InputW'(source);
          event_mem_q[slot].code <= event_q[source].code;
          event_mem_q[slot].source <= event_q[source].source;
          event_mem_q[slot].data <= event_q[source].data;
          event_mem_q[slot].stamp <= event_stamp_q;
        end
      end
    end
  end

  assign event_head = event_mem_q[event_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_wr_ptr_q <= '0;
      event_rd_ptr_q <= '0;
      event_count_q  <= '0;
    end else begin
      event_wr_ptr_q <= event_wr_ptr_q + EventPtrW'(num_accepted);
      event_rd_ptr_q <= event_rd_ptr_q + EventPtrW'(event_pop);
      event_count_q  <= event_count_q + EventCountW'(num_accepted) - EventCountW'(event_pop);
    end
  end

  assign head_input_o = event_head.input_num;
  assign head_code_o = event_head.code;
  assign head_source_o = event_head.source;
  assign head_data_o = event_head.data;
  assign head_stamp_o = event_head.stamp;
  assign level_o = event_count_q;
  assign dropped_o = num_dropped;

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_ni) event_count_q <= EventCountW'(Depth))
  else $error("event queue level beyond depth");
  a_event_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_ni) event_pop |-> (event_count_q != '0))
  else $error("event popped from an empty queue");
  a_event_pointers :
  assert property (@(posedge clk) disable iff (!rst_ni)
    EventPtrW'(event_wr_ptr_q - event_rd_ptr_q) == EventPtrW'(event_count_q))
  else $error("event queue pointers disagree with the level");

  initial begin
    assert (Depth == (1 << EventPtrW))
    else $fatal(1, "event queue depth must be a power of two");
  end

endmodule
