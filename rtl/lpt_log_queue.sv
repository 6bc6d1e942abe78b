module lpt_log_queue #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned Width  = 64,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] head_o,
    output logic              head_ready_o,
    output logic              drop_o,
    output logic [LevelW-1:0] level_o
);

  localparam int unsigned PtrW = $clog2(Depth);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_next;
  logic head_q;
  logic write;
  logic read;

  // the head is read once and held in the memory's output until it leaves
  assign write = push_i && (level_q != LevelW'(Depth));
  assign read = (level_q != '0) && !head_q;
  assign level_next = level_q + LevelW'(write) - LevelW'(pop_i);

  lpt_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(head_o),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
      head_q   <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(write);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop_i);
      level_q  <= level_next;
      if (read) begin
        head_q <= 1'b1;
      end else if (pop_i) begin
        head_q <= 1'b0;
      end
    end
  end

  assign head_ready_o = head_q;
  assign drop_o = push_i && !write;
  assign level_o = level_q;

  a_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) level_q <= LevelW'(Depth))
  else $error("record queue level beyond depth");
  a_pop_loaded :
  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> head_q && (level_q != '0))
  else $error("record popped before it was read");
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_ni) PtrW'(wr_ptr_q - rd_ptr_q) == PtrW'(level_q))
  else $error("record queue pointers disagree with the level");

  initial begin
    assert (Depth == (1 << PtrW))
    else $fatal(1, "record queue depth must be a power of two");
  end

endmodule
