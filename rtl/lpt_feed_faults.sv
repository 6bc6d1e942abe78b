module lpt_feed_faults
  import lpt_pkg::*;
#(
    parameter int unsigned Port = 0,
    localparam int unsigned CountW = 16,
    localparam int unsigned MaskW = 8,
    localparam int unsigned FaultCountW = 8
) (
    input logic clk,
    input logic rst_ni,
    input logic link_up_i,

    // fault events
    input logic                gap_i,
    input logic [   ChanW-1:0] gap_channel_i,
    input logic [FrameIdW-1:0] gap_frame_i,
    input logic [        39:0] gap_seq_i,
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
    output logic               gap_count_o,
    output logic               malformed_count_o,
    output logic   [      1:0] bad_count_o,
    output logic   [      1:0] drop_count_o
);

  localparam int unsigned NumSources = 4;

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
  logic [2:0] sources;
  logic [1:0] drop_d;
  logic [1:0] drop_q;
  logic link_q;
  logic outage;
  logic malformed;
  logic [ChanW-1:0] malformed_channel;
  logic [FrameIdW-1:0] malformed_frame;
  logic [CountW-1:0] malformed_index;
  logic [3:0] malformed_cause;
  vflag_t bad_q;

  // an outage is one event at its first cycle, and the link counts as up in reset
  assign outage = !link_up_i && link_q;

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
      hit[channel] = outage ||
          (gap_i && gap_channel_i == ChanW'(channel)) ||
          (malformed_i && malformed_channel_i == ChanW'(channel)) ||
          (held_bad_i && held_channel_i == ChanW'(channel)) ||
          (capture_bad_i && capture_channel_i == ChanW'(channel));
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

    inhibit_d = '0;
    pulse_d   = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (fault_d[channel]) begin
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

  // events, highest source first
  always_comb begin
    source_valid = {capture_bad_i, held_bad_i, malformed, gap_i};
    source_code[0] = EvSeqGap;
    source_data[0] = {gap_seq_i, gap_frame_i, gap_channel_i};
    source_code[1] = EvMalformed;
    source_data[1] = {20'd0, malformed_cause, malformed_index, malformed_frame, malformed_channel};
    source_code[2] = EvBadVerdict;
    source_data[2] = {40'd0, held_frame_i, held_channel_i};
    source_code[3] = EvBadVerdict;
    source_data[3] = {40'd0, capture_frame_i, capture_channel_i};

    event_d = '0;
    drop_d = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (source_valid[source]) begin
        event_d.valid  = 1'b1;
        event_d.code   = source_code[source];
        event_d.source = 8'(EvSrcDecoder + Port);
        event_d.data   = source_data[source];
      end
    end
    sources = '0;
    for (int source = 0; source < NumSources; source++) begin
      sources = sources + 3'(source_valid[source]);
    end
    if (sources != '0) begin
      drop_d = 2'(sources - 3'd1);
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
  assign fault_count_o = fault_count_q;
  assign mask_o = mask_q;
  assign inhibit_o = inhibit_q;
  assign fault_pulse_o = pulse_q;
  assign event_o = event_q;
  assign bad_o = bad_q;
  assign gap_count_o = gap_i;
  assign malformed_count_o = malformed;
  assign bad_count_o = 2'(held_bad_i) + 2'(capture_bad_i);
  assign drop_count_o = drop_q;

  a_inhibit_matches :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (inhibit_q & ~inhibit_d) != '0 |-> clear_i || mask_write_i)
  else $error("inhibit dropped without a clear or a mask write");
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

endmodule
