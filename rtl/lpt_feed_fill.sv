module lpt_feed_fill
  import lpt_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    // range opened by a packet at its sequence compare
    input logic                    open_i,
    input logic  [      ChanW-1:0] open_channel_i,
    input logic  [       SeqW-1:0] open_low_i,
    input logic  [       SeqW-1:0] open_high_i,
    input line_e                   open_line_i,
    input logic  [FillWindowW-1:0] window_i,

    // lowest unfilled number after a fill packet, at its capture
    input logic             update_i,
    input logic [ChanW-1:0] update_channel_i,
    input logic [ SeqW-1:0] update_low_i,
    input logic             update_passes_i,

    // fault events of this cycle, each of them closes the channel's range
    input logic [NumChannels-1:0] hit_i,

    output logic [NumChannels-1:0]                  open_o,
    output logic [NumChannels-1:0]                  open_next_o,
    output logic [NumChannels-1:0][       SeqW-1:0] low_o,
    output logic [NumChannels-1:0][       SeqW-1:0] high_o,
    output logic [NumChannels-1:0]                  line_o,
    output logic [NumChannels-1:0][FillWindowW-1:0] deadline_o,
    output logic [NumChannels-1:0][   FillLenW-1:0] length_o,
    output logic [NumChannels-1:0]                  expire_o,
    output logic                                    opened_o,
    output logic                                    filled_o
);

  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0] open_d;
  logic [NumChannels-1:0][SeqW-1:0] low_q;
  logic [NumChannels-1:0][SeqW-1:0] high_q;
  logic [NumChannels-1:0] line_q;
  logic [NumChannels-1:0][FillWindowW-1:0] deadline_q;
  logic [NumChannels-1:0] expire;
  logic [NumChannels-1:0] filled;
  logic [NumChannels-1:0] opened;
  logic [NumChannels-1:0] update;

  // a range filled at the edge of its last cycle closes without a fault
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      update[channel] = update_i && update_channel_i == ChanW'(channel) && open_q[channel];
      expire[channel] = open_q[channel] && deadline_q[channel] == FillWindowW'(1) &&
          !(update[channel] && update_passes_i);
      filled[channel] = update[channel] && update_passes_i && !hit_i[channel];
      opened[channel] = open_i && open_channel_i == ChanW'(channel) && !hit_i[channel];
      open_d[channel] = opened[channel] || (open_q[channel] && !hit_i[channel] && !filled[channel]);
      length_o[channel] = open_q[channel] ?
          high_q[channel][FillLenW-1:0] - low_q[channel][FillLenW-1:0] + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      low_q <= '0;
      high_q <= '0;
      line_q <= '0;
      deadline_q <= '0;
    end else begin
      open_q <= open_d;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (opened[channel]) begin
          low_q[channel] <= open_low_i;
          high_q[channel] <= open_high_i;
          line_q[channel] <= open_line_i;
          deadline_q[channel] <= window_i;
        end else begin
          if (update[channel] && !hit_i[channel]) begin
            low_q[channel] <= update_low_i;
          end
          if (open_d[channel]) begin
            deadline_q[channel] <= deadline_q[channel] - 1'b1;
          end else begin
            deadline_q[channel] <= '0;
          end
        end
      end
    end
  end

  assign open_o = open_q;
  assign open_next_o = open_d;
  assign low_o = low_q;
  assign high_o = high_q;
  assign line_o = line_q;
  assign deadline_o = deadline_q;
  assign expire_o = expire;
  assign opened_o = |opened;
  assign filled_o = |filled;

  a_open_window :
  assert property (@(posedge clk) disable iff (!rst_ni) open_i |-> window_i != '0)
  else $error("range opened with a zero window");
  a_open_closed :
  assert property (@(posedge clk) disable iff (!rst_ni) open_i |-> !open_q[open_channel_i])
  else $error("range opened over an open range");
  a_one_filled :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(filled))
  else $error("two ranges filled in one cycle");

  for (genvar channel = 0; channel < NumChannels; channel++) begin : gen_checks
    a_range_order :
    assert property (@(posedge clk) disable iff (!rst_ni)
      open_q[channel] |-> low_q[channel] <= high_q[channel])
    else $error("open range above its own end");
    a_deadline_live :
    assert property (@(posedge clk) disable iff (!rst_ni)
      open_q[channel] |-> deadline_q[channel] != '0)
    else $error("open range past its deadline");
    a_low_rises :
    assert property (@(posedge clk) disable iff (!rst_ni)
      open_q[channel] |=> !open_q[channel] || low_q[channel] >= $past(
        low_q[channel]
    ))
    else $error("lowest unfilled number fell");
    a_high_fixed :
    assert property (@(posedge clk) disable iff (!rst_ni)
      open_q[channel] |=> !open_q[channel] || high_q[channel] == $past(
        high_q[channel]
    ))
    else $error("open range changed its end");
  end

endmodule
