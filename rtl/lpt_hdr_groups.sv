module lpt_hdr_groups
  import lpt_pkg::*;
#(
    localparam int unsigned GroupW = $clog2(NumGroups),
    localparam int unsigned AddrW = 48,
    localparam int unsigned UdpPortW = 16
) (
    input  logic                 clk,
    input  logic                 rst_ni,
    input  logic                 write_i,
    input  logic  [  GroupW-1:0] index_i,
    input  logic  [         1:0] word_i,
    input  logic  [        31:0] wdata_i,
    input  logic  [         3:0] wstrb_i,
    output logic  [        31:0] rdata_o,
    input  logic  [   AddrW-1:0] dest_addr_i,
    input  logic  [UdpPortW-1:0] dest_port_i,
    output logic                 hit_o,
    output logic  [   ChanW-1:0] channel_o,
    output line_e                line_o
);

  localparam logic [1:0] WordAddrLow = 2'd0;
  localparam logic [1:0] WordAddrHigh = 2'd1;
  localparam logic [1:0] WordMatch = 2'd2;

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] wdata,
                                               logic [3:0] wstrb);
    logic [31:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = wstrb[byte_index] ? wdata[8*byte_index+:8] : old[8*byte_index+:8];
    end
    return merged;
  endfunction

  logic [NumGroups-1:0] valid_q;
  logic [NumGroups-1:0][AddrW-1:0] addr_q;
  logic [NumGroups-1:0][UdpPortW-1:0] port_q;
  logic [NumGroups-1:0][ChanW-1:0] channel_q;
  line_e [NumGroups-1:0] line_q;
  logic [NumGroups-1:0] hit;
  logic [31:0] match_word;
  logic [31:0] read_word;
  logic [31:0] merged;

  // host access
  assign match_word = {
    valid_q[index_i], 10'd0, line_q[index_i], channel_q[index_i], port_q[index_i]
  };

  always_comb begin
    case (word_i)
      WordAddrLow: read_word = addr_q[index_i][31:0];
      WordAddrHigh: read_word = {16'd0, addr_q[index_i][47:32]};
      WordMatch: read_word = match_word;
      default: read_word = '0;
    endcase
  end

  assign rdata_o = read_word;
  assign merged  = strobe_merge(read_word, wdata_i, wstrb_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      addr_q <= '0;
      port_q <= '0;
      channel_q <= '0;
      line_q <= {NumGroups{LineA}};
    end else if (write_i) begin
      case (word_i)
        WordAddrLow: addr_q[index_i][31:0] <= merged;
        WordAddrHigh: addr_q[index_i][47:32] <= merged[15:0];
        WordMatch: begin
          valid_q[index_i] <= merged[31];
          line_q[index_i] <= line_e'(merged[20]);
          channel_q[index_i] <= merged[19:16];
          port_q[index_i] <= merged[15:0];
        end
        default: ;
      endcase
    end
  end

  // match against every entry
  always_comb begin
    for (int entry = 0; entry < NumGroups; entry++) begin
      hit[entry] = valid_q[entry] && (addr_q[entry] == dest_addr_i)
                && (port_q[entry] == dest_port_i);
    end
  end

  // lowest hit by a tree of pairwise picks
  always_comb begin
    logic [2*NumGroups-1:0] tree_hit;
    logic [2*NumGroups-1:0][ChanW-1:0] tree_channel;
    line_e [2*NumGroups-1:0] tree_line;
    tree_hit = '0;
    tree_channel = '0;
    tree_line = {(2 * NumGroups) {LineA}};
    for (int entry = 0; entry < NumGroups; entry++) begin
      tree_hit[NumGroups+entry] = hit[entry];
      tree_channel[NumGroups+entry] = channel_q[entry];
      tree_line[NumGroups+entry] = line_q[entry];
    end
    for (int node = NumGroups - 1; node >= 1; node--) begin
      tree_hit[node] = tree_hit[2*node] || tree_hit[2*node+1];
      tree_channel[node] = tree_hit[2*node] ? tree_channel[2*node] : tree_channel[2*node+1];
      tree_line[node] = tree_hit[2*node] ? tree_line[2*node] : tree_line[2*node+1];
    end
    hit_o = tree_hit[1];
    channel_o = tree_channel[1];
    line_o = tree_line[1];
  end

  a_known_word :
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> word_i != 2'd3)
  else $error("write to the unmapped word of a group entry");

  a_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) hit_o |-> |valid_q)
  else $error("group hit with no valid entry");

endmodule
