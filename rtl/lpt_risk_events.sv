module lpt_risk_events
  import lpt_pkg::*;
#(
    localparam int unsigned NumChecks  = 10,
    localparam int unsigned EventDataW = 48
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       session_halt_i,
    input  logic                       resp_lost_i,
    input  logic      [  FrameIdW-1:0] resp_frame_id_i,
    input  msg_kind_e                  resp_kind_i,
    input  logic                       resp_queue_i,
    input  logic                       queue_full_clear_i,
    input  logic                       refuse_i,
    input  logic                       sell_i,
    input  logic      [ ContractW-1:0] contract_i,
    input  logic      [ NumChecks-1:0] failed_i,
    input  logic      [           7:0] refuse_code_i,
    input  logic                       kill_set_i,
    input  logic                       mismatch_i,
    input  logic      [EventDataW-1:0] release_data_i,
    output logic                       session_halt_o,
    output logic                       queue_full_o,
    output event_t                     event_o,
    output event_t                     alert_o,
    output logic                       kill_o
);

  // halts
  logic session_halt_q;
  logic queue_full_q;
  logic queue_full_rise_q;
  logic [FrameIdW-1:0] lost_frame_id_q;
  msg_kind_e lost_kind_q;
  logic lost_queue_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      session_halt_q <= 1'b0;
      queue_full_q <= 1'b0;
      queue_full_rise_q <= 1'b0;
      lost_frame_id_q <= '0;
      lost_kind_q <= KindIgnore;
      lost_queue_q <= 1'b0;
    end else begin
      session_halt_q <= session_halt_i;
      queue_full_q <= resp_lost_i || (queue_full_q && !queue_full_clear_i);
      queue_full_rise_q <= resp_lost_i && !queue_full_q;
      if (resp_lost_i && !queue_full_q) begin
        lost_frame_id_q <= resp_frame_id_i;
        lost_kind_q <= resp_kind_i;
        lost_queue_q <= resp_queue_i;
      end
    end
  end

  assign session_halt_o = session_halt_q;
  assign queue_full_o   = queue_full_q;

  // refusal events in q + 2
  event_t event_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (refuse_i) begin
        event_q.valid  <= 1'b1;
        event_q.code   <= EvRiskRefuse;
        event_q.source <= 8'(EvSrcRisk);
        event_q.data   <= {26'h0, sell_i, contract_i, failed_i, refuse_code_i};
      end
    end
  end

  assign event_o = event_q;

  // kill and mismatch events at fixed offsets, a queue-full event behind
  // either waits one cycle
  logic   kill_pulse_q;
  logic   full_event_wait_q;
  logic   full_event;
  event_t alert_q;

  assign full_event = queue_full_rise_q || full_event_wait_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_pulse_q <= 1'b0;
      full_event_wait_q <= 1'b0;
      alert_q <= '0;
    end else begin
      kill_pulse_q <= kill_set_i;
      full_event_wait_q <= full_event && (kill_pulse_q || mismatch_i);
      alert_q <= '0;
      if (kill_pulse_q) begin
        alert_q.valid  <= 1'b1;
        alert_q.code   <= EvKill;
        alert_q.source <= 8'(EvSrcRisk);
      end else if (mismatch_i) begin
        alert_q.valid  <= 1'b1;
        alert_q.code   <= EvReleaseMismatch;
        alert_q.source <= 8'(EvSrcRisk);
        alert_q.data   <= release_data_i;
      end else if (full_event) begin
        alert_q.valid  <= 1'b1;
        alert_q.code   <= EvRespQueueFull;
        alert_q.source <= 8'(EvSrcRisk);
        alert_q.data   <= {31'h0, lost_queue_q, 5'h0, lost_kind_q, 4'h0, lost_frame_id_q};
      end
    end
  end

  assign alert_o = alert_q;
  assign kill_o  = kill_pulse_q;

  // assertions
  a_kill_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) kill_o |=> !kill_o)
  else $error("kill pulse longer than a cycle");
  a_kill_event :
  assert property (@(posedge clk) disable iff (!rst_ni)
    kill_o |=> alert_o.valid && (alert_o.code == EvKill))
  else $error("kill event not in the cycle after the pulse");
  a_mismatch_event :
  assert property (@(posedge clk) disable iff (!rst_ni)
    mismatch_i |=> alert_o.valid && (alert_o.code == EvReleaseMismatch))
  else $error("mismatch event not in the cycle after the release was judged");
  a_no_host_event_clash :
  assert property (@(posedge clk) disable iff (!rst_ni) !(kill_pulse_q && mismatch_i))
  else $error("kill and release mismatch events in one cycle");

endmodule
