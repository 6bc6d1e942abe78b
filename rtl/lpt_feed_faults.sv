module lpt_feed_faults
  import lpt_pkg::*;
#(
    parameter int unsigned Port = 0,
    localparam int unsigned CountW = 16,
    localparam int unsigned MaskW = 8,
    localparam int unsigned FaultCountW = 8,
    localparam int unsigned DropW = 5
) (
    input logic clk,
    input logic rst_ni,
    input logic link_up_i,

    // sequence compare
    input logic                compare_fault_i,
    input logic                compare_event_i,
    input logic [         7:0] compare_code_i,
    input logic [        39:0] compare_data_i,
    input logic [   ChanW-1:0] compare_channel_i,
    input logic [FrameIdW-1:0] compare_frame_i,

    // fault events
    input logic                malformed_i,
    input logic [   ChanW-1:0] malformed_channel_i,
    input logic [FrameIdW-1:0] malformed_frame_i,
    input logic [  CountW-1:0] malformed_index_i,
    input logic [         3:0] malformed_cause_i,
    input logic                resp_malformed_i,
    input logic [   ChanW-1:0] resp_channel_i,
    input logic [FrameIdW-1:0] resp_frame_i,
    input logic [         3:0] resp_cause_i,
    input logic                held_bad_i,
    input logic [   ChanW-1:0] held_channel_i,
    input logic [FrameIdW-1:0] held_frame_i,
    input logic                capture_bad_i,
    input logic [   ChanW-1:0] capture_channel_i,
    input logic [FrameIdW-1:0] capture_frame_i,
    input logic                load_i,
    input logic [   ChanW-1:0] load_channel_i,

    // range opened by a packet at its sequence compare, on the compare's channel
    input logic                    open_i,
    input logic  [       SeqW-1:0] open_low_i,
    input logic  [       SeqW-1:0] open_high_i,
    input line_e                   open_line_i,
    input logic  [FillWindowW-1:0] window_i,

    // lowest unfilled number after a fill packet, at its capture
    input logic                 update_i,
    input logic  [   ChanW-1:0] update_channel_i,
    input logic  [    SeqW-1:0] update_low_i,
    input logic                 update_passes_i,
    input line_e                update_line_i,
    input logic  [FrameIdW-1:0] update_frame_i,

    // fill state
    output logic [NumChannels-1:0]                  fill_open_o,
    output logic [NumChannels-1:0][       SeqW-1:0] fill_low_o,
    output logic [NumChannels-1:0][       SeqW-1:0] fill_high_o,
    output logic [NumChannels-1:0]                  fill_line_o,
    output logic [NumChannels-1:0][FillWindowW-1:0] fill_deadline_o,
    output logic [NumChannels-1:0][   FillLenW-1:0] fill_length_o,
    output logic                                    opened_o,

    // host
    input  logic                                    clear_i,
    input  logic [      ChanW-1:0]                  clear_channel_i,
    input  logic [FaultCountW-1:0]                  clear_count_i,
    input  logic                                    mask_write_i,
    input  logic [            1:0]                  mask_word_i,
    input  logic [           31:0]                  mask_data_i,
    output logic [NumChannels-1:0]                  fault_o,
    output logic [NumChannels-1:0][FaultCountW-1:0] fault_count_o,
    output logic [NumChannels-1:0][      MaskW-1:0] mask_o,

    output logic   [MaskW-1:0] inhibit_o,
    output logic   [MaskW-1:0] fault_pulse_o,
    output event_t             event_o,
    output vflag_t             bad_o,
    output logic               malformed_count_o,
    output logic   [      1:0] bad_count_o,
    output logic   [DropW-1:0] drop_count_o
);

  localparam int unsigned NumSources = 7;
  localparam int unsigned SourceW = $clog2(NumSources + 1);

  // range fault causes in the event data
  localparam logic [3:0] CauseDeadline = 4'd1;
  localparam logic [3:0] CauseLoad = 4'd5;
  localparam logic [3:0] CauseVerdict = 4'd6;
  localparam logic [3:0] CauseMalformed = 4'd7;

  logic [NumChannels-1:0] fault_q;
  logic [NumChannels-1:0] fault_d;
  logic [NumChannels-1:0] hit;
  logic [NumChannels-1:0][FaultCountW-1:0] fault_count_q;
  logic [NumChannels-1:0][MaskW-1:0] mask_q;
  logic [NumChannels-1:0][MaskW-1:0] mask_d;
  logic [MaskW-1:0] inhibit_q;
  logic [MaskW-1:0] inhibit_d;
  logic [MaskW-1:0] pulse_q;
  logic [MaskW-1:0] pulse_d;

  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0][7:0] source_code;
  logic [NumSources-1:0][47:0] source_data;
  event_t event_q;
  event_t event_d;
  logic [SourceW-1:0] sources;
  logic [DropW-1:0] expiries;
  logic [DropW-1:0] drop_d;
  logic [DropW-1:0] drop_q;
  logic link_q;
  logic outage;
  logic malformed;
  logic [ChanW-1:0] malformed_channel;
  logic [FrameIdW-1:0] malformed_frame;
  logic [CountW-1:0] malformed_index;
  logic [3:0] malformed_cause;
  logic [ChanW-1:0] expire_channel;
  logic load_close;
  vflag_t bad_q;

  // fill ranges
  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0] open_d;
  logic [NumChannels-1:0][SeqW-1:0] low_q;
  logic [NumChannels-1:0][SeqW-1:0] high_q;
  logic [NumChannels-1:0] line_q;
  logic [NumChannels-1:0][FillWindowW-1:0] deadline_q;
  logic [NumChannels-1:0][FillLenW-1:0] range_length;
  logic [NumChannels-1:0] expire;
  logic [NumChannels-1:0] filled;
  logic [NumChannels-1:0] opened;
  logic [NumChannels-1:0] update;
  logic filled_any;

  function automatic logic [39:0] range_fault(logic [3:0] cause, logic line,
                                              logic [FillLenW-1:0] unfilled);
    return {16'd0, unfilled, 3'd0, line, cause};
  endfunction

  // an outage is one event at its first cycle, and the link counts as up in reset
  assign outage = !link_up_i && link_q;
  assign load_close = load_i && open_q[load_channel_i];

  // packet and response stream findings never meet, the packet's wins if they do
  always_comb begin
    malformed = malformed_i || resp_malformed_i;
    malformed_channel = malformed_i ? malformed_channel_i : resp_channel_i;
    malformed_frame = malformed_i ? malformed_frame_i : resp_frame_i;
    malformed_index = malformed_i ? malformed_index_i : '0;
    malformed_cause = malformed_i ? malformed_cause_i : resp_cause_i;
  end

  // fault events per channel
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      hit[channel] = outage || expire[channel] ||
          (compare_fault_i && compare_channel_i == ChanW'(channel)) ||
          (malformed_i && malformed_channel_i == ChanW'(channel)) ||
          (held_bad_i && held_channel_i == ChanW'(channel)) ||
          (capture_bad_i && capture_channel_i == ChanW'(channel)) ||
          (load_close && load_channel_i == ChanW'(channel));
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      fault_d[channel] = hit[channel] || fault_q[channel];
      if (clear_i && clear_channel_i == ChanW'(channel) && !hit[channel] && link_up_i &&
          clear_count_i == fault_count_q[channel]) begin
        fault_d[channel] = 1'b0;
      end
    end

    mask_d = mask_q;
    if (mask_write_i) begin
      for (int index = 0; index < 4; index++) begin
        mask_d[4*mask_word_i+index] = mask_data_i[8*index+:8];
      end
    end

    // an open range blocks its channel like a fault, without a pulse
    inhibit_d = '0;
    pulse_d   = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (fault_d[channel] || open_d[channel]) begin
        inhibit_d |= mask_d[channel];
      end
      if (hit[channel]) begin
        pulse_d |= mask_d[channel];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      fault_count_q <= '0;
      mask_q <= '0;
      inhibit_q <= '0;
      pulse_q <= '0;
      link_q <= 1'b1;
    end else begin
      link_q <= link_up_i;
      fault_q <= fault_d;
      mask_q <= mask_d;
      inhibit_q <= inhibit_d;
      pulse_q <= pulse_d;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (hit[channel]) begin
          fault_count_q[channel] <= fault_count_q[channel] + 1'b1;
        end
      end
    end
  end

  // a range filled at the edge of its last cycle closes without a fault
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      update[channel] = update_i && update_channel_i == ChanW'(channel) && open_q[channel];
      expire[channel] = open_q[channel] && deadline_q[channel] == FillWindowW'(1) &&
          !(update[channel] && update_passes_i);
      range_length[channel] = open_q[channel] ?
          high_q[channel][FillLenW-1:0] - low_q[channel][FillLenW-1:0] + 1'b1 : '0;
    end
  end

  // every fault event closes the channel's range and keeps one from opening
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      filled[channel] = update[channel] && update_passes_i && !hit[channel];
      opened[channel] = open_i && compare_channel_i == ChanW'(channel) && !hit[channel];
      open_d[channel] = opened[channel] || (open_q[channel] && !hit[channel] && !filled[channel]);
    end
    filled_any = |filled;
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
          if (update[channel] && !hit[channel]) begin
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

  // lowest expiring channel
  always_comb begin
    expire_channel = '0;
    expiries = '0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (expire[channel]) begin
        expire_channel = ChanW'(channel);
      end
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      expiries = expiries + DropW'(expire[channel]);
    end
  end

  // events, highest source first, and a fault on an open range reports the range
  always_comb begin
    source_valid = {
      load_close,
      expire != '0,
      filled_any,
      capture_bad_i,
      held_bad_i,
      malformed,
      compare_event_i && !(open_i && hit[compare_channel_i])
    };
    source_code[0] = compare_code_i;
    source_data[0] = {compare_data_i, compare_frame_i, compare_channel_i};
    source_code[1] = EvMalformed;
    source_data[1] = {20'd0, malformed_cause, malformed_index, malformed_frame, malformed_channel};
    if (malformed_i && open_q[malformed_channel_i]) begin
      source_code[1] = EvRangeFault;
      source_data[1] = {
        range_fault(CauseMalformed, line_q[malformed_channel_i], range_length[malformed_channel_i]),
        malformed_frame,
        malformed_channel
      };
    end
    source_code[2] = EvBadVerdict;
    source_data[2] = {40'd0, held_frame_i, held_channel_i};
    if (open_q[held_channel_i]) begin
      source_code[2] = EvRangeFault;
      source_data[2] = {
        range_fault(CauseVerdict, line_q[held_channel_i], range_length[held_channel_i]),
        held_frame_i,
        held_channel_i
      };
    end
    source_code[3] = EvBadVerdict;
    source_data[3] = {40'd0, capture_frame_i, capture_channel_i};
    if (open_q[capture_channel_i]) begin
      source_code[3] = EvRangeFault;
      source_data[3] = {
        range_fault(CauseVerdict, line_q[capture_channel_i], range_length[capture_channel_i]),
        capture_frame_i,
        capture_channel_i
      };
    end
    source_code[4] = EvRangeFilled;
    source_data[4] = {39'd0, update_line_i, update_frame_i, update_channel_i};
    source_code[5] = EvRangeFault;
    source_data[5] = {
      range_fault(CauseDeadline, line_q[expire_channel], range_length[expire_channel]),
      4'd0,
      expire_channel
    };
    source_code[6] = EvRangeFault;
    source_data[6] = {
      range_fault(CauseLoad, line_q[load_channel_i], range_length[load_channel_i]),
      4'd0,
      load_channel_i
    };

    event_d = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (source_valid[source]) begin
        event_d.valid  = 1'b1;
        event_d.code   = source_code[source];
        event_d.source = 8'(EvSrcDecoder + Port);
        event_d.data   = source_data[source];
      end
    end

    // every expiry past the first is a dropped event of its own
    sources = '0;
    for (int source = 0; source < NumSources; source++) begin
      sources = sources + SourceW'(source_valid[source]);
    end
    drop_d = '0;
    if (sources != '0) begin
      drop_d = DropW'(sources) - 1'b1;
    end
    if (expiries > DropW'(1)) begin
      drop_d = drop_d + expiries - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      drop_q  <= '0;
      bad_q   <= '0;
    end else begin
      event_q <= event_d;
      drop_q <= drop_d;
      bad_q.valid <= malformed;
      bad_q.frame_id <= malformed_frame;
    end
  end

  assign fault_o = fault_q;
  assign fill_open_o = open_q;
  assign fill_low_o = low_q;
  assign fill_high_o = high_q;
  assign fill_line_o = line_q;
  assign fill_deadline_o = deadline_q;
  assign fill_length_o = range_length;
  assign opened_o = |opened;
  assign fault_count_o = fault_count_q;
  assign mask_o = mask_q;
  assign inhibit_o = inhibit_q;
  assign fault_pulse_o = pulse_q;
  assign event_o = event_q;
  assign bad_o = bad_q;
  assign malformed_count_o = malformed;
  assign bad_count_o = 2'(held_bad_i) + 2'(capture_bad_i);
  assign drop_count_o = drop_q;

  a_inhibit_matches :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (inhibit_q & ~inhibit_d) != '0 |-> clear_i || mask_write_i || filled_any)
  else $error("inhibit dropped without a clear, a mask write or a filled range");
  a_one_finding :
  assert property (@(posedge clk) disable iff (!rst_ni) !(malformed_i && resp_malformed_i))
  else $error("packet and response findings in one cycle");
  a_clear_link_down :
  assert property (@(posedge clk) disable iff (!rst_ni) !link_up_i |=> ($past(
      fault_q
  ) & ~fault_q) == '0)
  else $error("fault cleared while the link is down");
  a_pulse_sets_fault :
  assert property (@(posedge clk) disable iff (!rst_ni) (pulse_q & ~inhibit_q) == '0)
  else $error("fault pulse outside the inhibit");
  a_open_without_fault :
  assert property (@(posedge clk) disable iff (!rst_ni) (fault_q & open_q) == '0)
  else $error("open range on a faulted channel");

  a_open_window :
  assert property (@(posedge clk) disable iff (!rst_ni) open_i |-> window_i != '0)
  else $error("range opened with a zero window");
  a_open_closed :
  assert property (@(posedge clk) disable iff (!rst_ni) open_i |-> !open_q[compare_channel_i])
  else $error("range opened over an open range");
  a_one_filled :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(filled))
  else $error("two ranges filled in one cycle");

  // each check is one expression, as the proofs take them
  for (genvar channel = 0; channel < NumChannels; channel++) begin : gen_checks
    a_range_order :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !open_q[channel] || !seq_after(low_q[channel], high_q[channel]))
    else $error("open range past its own end");
    a_deadline_live :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !open_q[channel] || deadline_q[channel] != '0)
    else $error("open range past its deadline");
    a_low_rises :
    assert property (@(posedge clk) disable iff (!rst_ni) !$past(
        open_q[channel]
    ) || !open_q[channel] || low_q[channel] == $past(
        low_q[channel]
    ) || seq_after(
        low_q[channel], $past(low_q[channel])
    ))
    else $error("lowest unfilled number moved back");
    a_high_fixed :
    assert property (@(posedge clk) disable iff (!rst_ni) !$past(
        open_q[channel]
    ) || !open_q[channel] || high_q[channel] == $past(
        high_q[channel]
    ))
    else $error("open range changed its end");
  end

endmodule
