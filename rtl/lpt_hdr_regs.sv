module lpt_hdr_regs
  import lpt_pkg::*;
  import lpt_hdr_pkg::*;
#(
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t,
    parameter bit HasGroups = 1'b1,
    localparam int unsigned GroupW = $clog2(NumGroups)
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  req_t                reg_req_i,
    output rsp_t                reg_rsp_o,
    input  logic                frame_i,
    input  logic                classify_i,
    input  class_e              class_i,
    output logic                group_write_o,
    output logic   [GroupW-1:0] group_index_o,
    output logic   [       1:0] group_word_o,
    input  logic   [      31:0] group_rdata_i
);

  localparam int unsigned CountW = 32;
  localparam logic [13:0] AddrClear = 14'h000;
  localparam logic [13:0] AddrCountBase = 14'h010;
  localparam logic [3:0] AddrGroupRegion = 4'h4;

  function automatic logic [CountW-1:0] count_up(logic [CountW-1:0] count, logic enable);
    return (enable && !(&count)) ? count + 1'b1 : count;
  endfunction

  // register bus
  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic mapped;
  logic request;
  logic write;
  logic counter_clear;
  logic group_access;
  logic [13:0] addr;
  logic [CountW-1:0] frame_count_q;
  logic [NumClasses-1:0][CountW-1:0] class_count_q;

  assign addr = {reg_req_i.addr[13:2], 2'b00};
  assign request = reg_req_i.valid && !ack_q;
  assign write = ack_q && reg_req_i.valid && reg_req_i.write;
  assign counter_clear = write && (addr == AddrClear) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
  assign group_access = HasGroups && (addr[13:10] == AddrGroupRegion) && (addr[3:2] != 2'd3);
  assign group_index_o = addr[9:4];
  assign group_word_o = addr[3:2];

  always_comb begin
    mapped  = 1'b0;
    rdata_d = '0;
    if (addr == AddrClear) begin
      mapped = 1'b1;
    end else if (addr == AddrCountBase) begin
      mapped  = 1'b1;
      rdata_d = frame_count_q;
    end else if (group_access) begin
      mapped  = 1'b1;
      rdata_d = group_rdata_i;
    end else begin
      for (int count = 0; count < NumClasses; count++) begin
        if (addr == AddrCountBase + 14'(4 + 4 * count)) begin
          mapped  = 1'b1;
          rdata_d = class_count_q[count];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= request;
      if (request) begin
        err_q   <= !mapped;
        rdata_q <= reg_req_i.write ? '0 : rdata_d;
      end
    end
  end

  assign reg_rsp_o.ack   = ack_q;
  assign reg_rsp_o.err   = err_q;
  assign reg_rsp_o.rdata = rdata_q;

  assign group_write_o   = write && group_access;

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= '0;
      class_count_q <= '0;
    end else if (counter_clear) begin
      frame_count_q <= '0;
      class_count_q <= '0;
    end else begin
      frame_count_q <= count_up(frame_count_q, frame_i);
      for (int count = 0; count < NumClasses; count++) begin
        class_count_q[count] <=
            count_up(class_count_q[count], classify_i && class_i == class_e'(count));
      end
    end
  end

  // assertions
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register ack longer than one cycle");

  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("register ack without a request");

  if (!HasGroups) begin : gen_no_group_checks
    a_no_group_write :
    assert property (@(posedge clk) disable iff (!rst_ni) !group_write_o)
    else $error("group write on a parser without a group table");
  end

endmodule
