module lpt_est_fresh #(
    parameter  int unsigned NumRows = 2048,
    localparam int unsigned RowW    = (NumRows > 1) ? $clog2(NumRows) : 1
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  logic [RowW-1:0] read_row_i,
    output logic            fresh_o,
    input  logic            write_i,
    input  logic [RowW-1:0] write_row_i,
    input  logic            write_value_i,
    input  logic            clear_i
);

  // one flag per price row, cleared together, so they cannot live in a RAM
  logic [NumRows-1:0] flag_q;
  logic fresh_q;
  logic read_value;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else if (clear_i) begin
      flag_q <= '0;
    end else if (write_i) begin
      flag_q[write_row_i] <= write_value_i;
    end
  end

  // the row read for the next stage sees this cycle's change
  always_comb begin
    read_value = (32'(read_row_i) < NumRows) ? flag_q[read_row_i] : 1'b0;
    if (clear_i) begin
      read_value = 1'b0;
    end else if (write_i && (write_row_i == read_row_i)) begin
      read_value = write_value_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= read_value;
    end
  end

  assign fresh_o = fresh_q;

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> (32'(write_row_i) < NumRows))
  else $error("fresh flag write above the last price row");
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_ni) !(clear_i && write_i))
  else $error("fresh flag write in the cycle of a clear");
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_ni) clear_i |=> (flag_q == '0) && !fresh_o)
  else $error("fresh flags left set after a clear");

endmodule
