module lpt_resp_queue
  import lpt_pkg::*;
#(
    parameter type resp_t = lpt_pkg::resp_t,
    parameter int unsigned Depth = 256,
    parameter int unsigned NumFrameGroups = 32,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  resp_t              resp_i,
    input  logic               tag_i,
    input  vbus_t              vbus_i,
    input  vsb_t               vsb_i,
    input  logic               hold_i,
    output resp_t              head_o,
    output logic               head_bad_o,
    output logic               head_tag_o,
    output logic               in_flight_o,
    output logic               lost_o,
    output logic  [LevelW-1:0] level_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned GroupPtrW = $clog2(NumFrameGroups);
  localparam int unsigned GroupCountW = $clog2(NumFrameGroups + 1);

  typedef struct packed {
    logic tag;
    msg_kind_e kind;
    logic [FrameIdW-1:0] frame_id;
    logic [OrderIdW-1:0] order_id;
    logic signed [PriceW-1:0] price;
    logic [SizeW-1:0] size;
    logic [SizeW-1:0] leaves;
  } stored_t;

  localparam int unsigned StoredW = $bits(stored_t);

  // frame groups, oldest at the read pointer
  logic [NumFrameGroups-1:0][FrameIdW-1:0] group_id_q;
  logic [NumFrameGroups-1:0] group_pending_q;
  logic [NumFrameGroups-1:0] group_bad_q;
  logic [NumFrameGroups-1:0][LevelW-1:0] group_size_q;
  logic [GroupPtrW-1:0] group_wr_ptr_q;
  logic [GroupPtrW-1:0] group_rd_ptr_q;
  logic [GroupCountW-1:0] group_count_q;
  logic newest_closed_q;

  // response memory
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] level_q;

  // capture
  logic capture;
  logic [FrameIdW-1:0] frame_id;
  logic [GroupPtrW-1:0] newest;
  logic start_hit;
  logic join_newest;
  logic open_group;
  logic queue_full;
  logic groups_full;
  logic lost;
  logic accept;
  logic scoreboard_pending;
  logic scoreboard_bad;
  logic new_pending;
  logic new_bad;

  assign capture = resp_i.valid;
  assign frame_id = resp_i.frame_id;
  assign newest = group_wr_ptr_q - 1'b1;
  assign start_hit = vbus_i.start && (vbus_i.start_id == frame_id);
  assign join_newest = (group_count_q != '0) && (group_id_q[newest] == frame_id)
                    && !newest_closed_q && !start_hit;
  assign queue_full = (level_q == LevelW'(Depth));
  assign groups_full = (group_count_q == GroupCountW'(NumFrameGroups));
  assign lost = capture && (queue_full || (!join_newest && groups_full));
  assign accept = capture && !lost;
  assign open_group = accept && !join_newest;

  // a new group starts from the scoreboard and takes this cycle's broadcast
  assign scoreboard_pending = vsb_i.pending[frame_id];
  assign scoreboard_bad = vsb_i.bad[frame_id];

  always_comb begin
    new_pending = scoreboard_pending;
    new_bad = scoreboard_bad;
    if (scoreboard_pending) begin
      if (vbus_i.done && (vbus_i.done_id == frame_id)) begin
        new_pending = 1'b0;
        new_bad = !vbus_i.good;
      end else if (start_hit) begin
        new_pending = 1'b0;
        new_bad = 1'b1;
      end
    end
  end

  // release of the oldest response once its group is resolved
  logic pop;
  logic [GroupPtrW-1:0] head_group;
  logic head_group_drained;

  assign head_group = group_rd_ptr_q;
  assign pop = (level_q != '0) && !group_pending_q[head_group] && !hold_i;
  assign head_group_drained = pop && (group_size_q[head_group] == LevelW'(1))
                           && !(accept && join_newest && (newest == head_group));

  // groups
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      group_id_q <= '0;
      group_pending_q <= '0;
      group_bad_q <= '0;
      group_size_q <= '0;
      group_wr_ptr_q <= '0;
      group_rd_ptr_q <= '0;
      group_count_q <= '0;
      newest_closed_q <= 1'b0;
    end else begin
      for (int g = 0; g < NumFrameGroups; g++) begin
        logic [LevelW-1:0] size;
        size = group_size_q[g];
        if (group_pending_q[g]) begin
          if (vbus_i.done && (vbus_i.done_id == group_id_q[g])) begin
            group_pending_q[g] <= 1'b0;
            group_bad_q[g] <= !vbus_i.good;
          end else if (vbus_i.start && (vbus_i.start_id == group_id_q[g])) begin
            group_pending_q[g] <= 1'b0;
            group_bad_q[g] <= 1'b1;
          end
        end
        if (accept && join_newest && (newest == GroupPtrW'(g))) begin
          size = size + 1'b1;
        end
        if (pop && (head_group == GroupPtrW'(g))) begin
          size = size - 1'b1;
        end
        group_size_q[g] <= size;
        if (open_group && (group_wr_ptr_q == GroupPtrW'(g))) begin
          group_id_q[g] <= frame_id;
          group_pending_q[g] <= new_pending;
          group_bad_q[g] <= new_bad;
          group_size_q[g] <= LevelW'(1);
        end
      end

      group_wr_ptr_q <= group_wr_ptr_q + GroupPtrW'(open_group);
      group_rd_ptr_q <= group_rd_ptr_q + GroupPtrW'(head_group_drained);
      group_count_q  <= group_count_q + GroupCountW'(open_group) - GroupCountW'(head_group_drained);

      if (open_group) begin
        newest_closed_q <= 1'b0;
      end else if (vbus_i.start && (vbus_i.start_id == group_id_q[newest])) begin
        newest_closed_q <= 1'b1;
      end
    end
  end

  // memory
  stored_t write_data;
  logic [StoredW-1:0] read_data;

  assign write_data = '{
          tag: tag_i,
          kind: resp_i.kind,
          frame_id: resp_i.frame_id,
          order_id: resp_i.order_id,
          price: resp_i.price,
          size: resp_i.size,
          leaves: resp_i.leaves
      };

  lpt_ram_1r1w #(
      .Depth(Depth),
      .Width(StoredW)
  ) u_ram (
      .clk    (clk),
      .re_i   (pop),
      .raddr_i(rd_ptr_q),
      .rdata_o(read_data),
      .we_i   (accept),
      .waddr_i(wr_ptr_q),
      .wdata_i(write_data)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(accept);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      level_q  <= level_q + LevelW'(accept) - LevelW'(pop);
    end
  end

  // read data in r + 1, output register in r + 2
  logic read_valid_q;
  logic read_bad_q;
  logic head_valid_q;
  logic head_bad_q;
  stored_t head_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_bad_q   <= 1'b0;
      head_valid_q <= 1'b0;
      head_bad_q   <= 1'b0;
    end else begin
      read_valid_q <= pop;
      read_bad_q   <= group_bad_q[head_group];
      head_valid_q <= read_valid_q;
      head_bad_q   <= read_bad_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      head_q <= stored_t'(read_data);
    end
  end

  always_comb begin
    head_o = '0;
    head_o.valid = head_valid_q;
    head_o.kind = head_q.kind;
    head_o.frame_id = head_q.frame_id;
    head_o.order_id = head_q.order_id;
    head_o.price = head_q.price;
    head_o.size = head_q.size;
    head_o.leaves = head_q.leaves;
  end

  assign head_bad_o = head_bad_q;
  assign head_tag_o = head_q.tag;
  assign in_flight_o = read_valid_q;
  assign lost_o = lost;
  assign level_o = level_q;

  // the stamp of a response is not kept
  // verilator lint_off UNUSEDSIGNAL
  tod_t unused_stamp;
  assign unused_stamp = resp_i.stamp;
  // verilator lint_on UNUSEDSIGNAL

  a_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) level_q <= LevelW'(Depth))
  else $error("response queue level beyond depth");
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_ni) PtrW'(wr_ptr_q - rd_ptr_q) == PtrW'(level_q))
  else $error("response queue pointers disagree with the level");
  a_groups_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni)
    group_count_q <= GroupCountW'(NumFrameGroups))
  else $error("more frame groups than slots");
  a_groups_need_responses :
  assert property (@(posedge clk) disable iff (!rst_ni) (group_count_q == '0) == (level_q == '0))
  else $error("frame groups disagree with the queue level");
  a_head_group_nonempty :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (group_count_q != '0) |-> (group_size_q[head_group] != '0))
  else $error("oldest frame group holds no response");
  a_pop_resolved :
  assert property (@(posedge clk) disable iff (!rst_ni) pop |-> !group_pending_q[head_group])
  else $error("response released before its verdict");
  a_hold_no_pop :
  assert property (@(posedge clk) disable iff (!rst_ni) hold_i |-> !pop)
  else $error("response left the queue in a host slot");
  a_no_capture_when_lost :
  assert property (@(posedge clk) disable iff (!rst_ni) lost |-> !accept)
  else $error("lost response written");

  initial begin
    assert (Depth == (1 << PtrW))
    else $fatal(1, "response queue depth must be a power of two");
    assert (NumFrameGroups == (1 << GroupPtrW))
    else $fatal(1, "group count must be a power of two");
  end

endmodule
