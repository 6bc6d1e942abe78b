module lpt_feed_regs
  import lpt_pkg::*;
#(
    parameter type req_t = lpt_pkg::reg_req_t,
    localparam int unsigned MaskW = 8,
    localparam int unsigned FaultCountW = 8
) (
    input logic clk,
    input logic rst_ni,
    input req_t reg_req_i,
    input logic ack_i,

    // words of this block, answered by the template registers
    output logic            hit_o,
    output logic [    31:0] rdata_o,
    output logic            defer_o,
    output logic [SeqW-1:0] seq_stage_o,

    // sequence numbers
    output logic [ChanW-1:0] seq_read_channel_o,
    input  logic [ SeqW-1:0] seq_committed_i,
    input  logic [ SeqW-1:0] seq_spec_i,

    // faults
    output logic                                    clear_o,
    output logic [      ChanW-1:0]                  clear_channel_o,
    output logic [FaultCountW-1:0]                  clear_count_o,
    output logic                                    mask_write_o,
    output logic [            1:0]                  mask_word_o,
    output logic [           31:0]                  mask_data_o,
    input  logic [NumChannels-1:0]                  fault_i,
    input  logic [NumChannels-1:0][FaultCountW-1:0] fault_count_i,
    input  logic [NumChannels-1:0][      MaskW-1:0] mask_i,
    input  logic [NumChannels-1:0][ LoadCountW-1:0] load_count_i,

    // fill ranges
    output logic [FillWindowW-1:0]                  window_o,
    input  logic [NumChannels-1:0]                  fill_open_i,
    input  logic [NumChannels-1:0]                  fill_line_i,
    input  logic [NumChannels-1:0][   FillLenW-1:0] fill_length_i,
    input  logic [NumChannels-1:0][       SeqW-1:0] fill_low_i,
    input  logic [NumChannels-1:0][FillWindowW-1:0] fill_deadline_i,

    // response stream
    output logic       resp_reset_o,
    input  logic [3:0] resp_state_i,

    // counter increments
    input logic       count_message_i,
    input logic       count_duplicate_i,
    input logic       count_miss_i,
    input logic       count_gap_i,
    input logic       count_malformed_i,
    input logic       count_record_i,
    input logic [1:0] count_bad_i,
    input logic [4:0] count_drop_i,
    input logic       count_response_i,

    // per line counter increments, index 0 for line A
    input logic [1:0]      count_delivered_i,
    input logic [1:0]      count_skipped_i,
    input logic [1:0]      count_opened_i,
    input logic [1:0]      count_fills_i,
    input logic [1:0][1:0] count_skipped_bad_i
);

  localparam int unsigned NumCounters = 9;
  localparam int unsigned NumLineCounters = 10;
  localparam int unsigned StepW = 5;
  localparam int unsigned WordW = 12;

  // word addresses
  localparam logic [WordW-1:0] WordSeqLow = WordW'('h080 >> 2);
  localparam logic [WordW-1:0] WordSeqHigh = WordW'('h084 >> 2);
  localparam logic [WordW-1:0] WordSeqCmd = WordW'('h088 >> 2);
  localparam logic [WordW-1:0] WordFault = WordW'('h0C0 >> 2);
  localparam logic [WordW-1:0] WordClear = WordW'('h0C4 >> 2);
  localparam logic [WordW-1:0] WordCountFirst = WordW'('h0D0 >> 2);
  localparam logic [WordW-1:0] WordCountLast = WordW'('h0DC >> 2);
  localparam logic [WordW-1:0] WordMaskFirst = WordW'('h0E0 >> 2);
  localparam logic [WordW-1:0] WordMaskLast = WordW'('h0EC >> 2);
  localparam logic [WordW-1:0] WordLoadFirst = WordW'('h0F0 >> 2);
  localparam logic [WordW-1:0] WordLoadLast = WordW'('h0FC >> 2);
  localparam logic [WordW-1:0] WordSeqFirst = WordW'('h100 >> 2);
  localparam logic [WordW-1:0] WordSeqLast = WordW'('h1FC >> 2);
  localparam logic [WordW-1:0] WordCounterFirst = WordW'('h200 >> 2);
  localparam logic [WordW-1:0] WordCounterLast = WordW'('h220 >> 2);
  localparam logic [WordW-1:0] WordRespReset = WordW'('h240 >> 2);
  localparam logic [WordW-1:0] WordRespState = WordW'('h244 >> 2);
  localparam logic [WordW-1:0] WordWindow = WordW'('h0A0 >> 2);
  localparam logic [WordW-1:0] WordSelect = WordW'('h0A4 >> 2);
  localparam logic [WordW-1:0] WordFillState = WordW'('h0A8 >> 2);
  localparam logic [WordW-1:0] WordFillLow = WordW'('h0AC >> 2);
  localparam logic [WordW-1:0] WordFillHigh = WordW'('h0B0 >> 2);
  localparam logic [WordW-1:0] WordDeadline = WordW'('h0B4 >> 2);
  localparam logic [WordW-1:0] WordFillOpen = WordW'('h0B8 >> 2);
  localparam logic [WordW-1:0] WordBlocked = WordW'('h0BC >> 2);
  localparam logic [WordW-1:0] WordLineFirst = WordW'('h260 >> 2);
  localparam logic [WordW-1:0] WordLineLast = WordW'('h284 >> 2);

  logic [SeqW-1:0] seq_stage_q;
  logic [31:0] shadow_q;
  logic [NumCounters-1:0][31:0] counter_q;
  logic [NumCounters-1:0][StepW-1:0] counter_step;
  logic [NumLineCounters-1:0][31:0] line_counter_q;
  logic [NumLineCounters-1:0][1:0] line_step;
  logic [FillWindowW-1:0] window_q;
  logic [ChanW-1:0] select_q;
  logic [31:0] fill_shadow_q;
  logic fill_shadow_load;

  logic [WordW-1:0] word;
  logic write;
  logic hit;
  logic command;
  logic [31:0] rdata;
  logic shadow_load;
  logic [31:0] shadow_d;

  assign word = reg_req_i.addr[13:2];
  assign write = reg_req_i.write;
  assign command = ack_i && write && hit;

  // decode and read data
  always_comb begin
    hit = 1'b1;
    rdata = '0;
    shadow_load = 1'b0;
    fill_shadow_load = 1'b0;
    shadow_d = shadow_q;
    seq_read_channel_o = word[5:2];

    if (reg_req_i.addr[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (word == WordSeqLow) begin
      rdata = seq_stage_q[31:0];
    end else if (word == WordSeqHigh) begin
      rdata = seq_stage_q[63:32];
    end else if (word == WordSeqCmd) begin
      rdata = '0;
    end else if (word == WordFault) begin
      rdata = 32'(fault_i);
    end else if (word == WordClear) begin
      rdata = '0;
    end else if (word >= WordCountFirst && word <= WordCountLast) begin
      rdata = fault_count_i[4*word[1:0]+:4];
    end else if (word >= WordMaskFirst && word <= WordMaskLast) begin
      rdata = mask_i[4*word[1:0]+:4];
    end else if (word >= WordLoadFirst && word <= WordLoadLast) begin
      rdata = load_count_i[4*word[1:0]+:4];
    end else if (word == WordWindow) begin
      rdata = 32'(window_q);
    end else if (word == WordSelect) begin
      rdata = 32'(select_q);
    end else if (word == WordFillState) begin
      rdata = {fill_length_i[select_q], 11'd0, fill_line_i[select_q], 3'd0, fill_open_i[select_q]};
    end else if (word == WordFillLow) begin
      rdata = fill_low_i[select_q][31:0];
      fill_shadow_load = !write;
    end else if (word == WordFillHigh) begin
      rdata = fill_shadow_q;
    end else if (word == WordDeadline) begin
      rdata = 32'(fill_deadline_i[select_q]);
    end else if (word == WordFillOpen) begin
      rdata = 32'(fill_open_i);
    end else if (word == WordBlocked) begin
      rdata = 32'(fill_open_i | fault_i);
    end else if (word >= WordLineFirst && word <= WordLineLast) begin
      for (int index = 0; index < NumLineCounters; index++) begin
        if (word == WordLineFirst + WordW'(index)) begin
          rdata = line_counter_q[index];
        end
      end
    end else if (word >= WordSeqFirst && word <= WordSeqLast) begin
      case (word[1:0])
        2'd0: begin
          rdata = seq_committed_i[31:0];
          shadow_d = seq_committed_i[63:32];
          shadow_load = !write;
        end
        2'd2: begin
          rdata = seq_spec_i[31:0];
          shadow_d = seq_spec_i[63:32];
          shadow_load = !write;
        end
        default: rdata = shadow_q;
      endcase
    end else if (word >= WordCounterFirst && word <= WordCounterLast) begin
      for (int index = 0; index < NumCounters; index++) begin
        if (word == WordCounterFirst + WordW'(index)) begin
          rdata = counter_q[index];
        end
      end
    end else if (word == WordRespReset) begin
      rdata = '0;
    end else if (word == WordRespState) begin
      rdata = 32'(resp_state_i);
    end else begin
      hit = 1'b0;
    end
  end

  assign hit_o = hit;
  assign rdata_o = rdata;
  assign defer_o = hit && write && word == WordSeqCmd;
  assign seq_stage_o = seq_stage_q;

  // commands
  assign resp_reset_o = command && word == WordRespReset;
  assign clear_o = command && word == WordClear;
  assign clear_channel_o = reg_req_i.wdata[ChanW-1:0];
  assign clear_count_o = reg_req_i.wdata[15:8];
  assign mask_write_o = command && word >= WordMaskFirst && word <= WordMaskLast;
  assign mask_word_o = word[1:0];
  assign mask_data_o = reg_req_i.wdata;

  // staging registers and counters
  always_comb begin
    counter_step[0] = StepW'(count_message_i);
    counter_step[1] = StepW'(count_duplicate_i);
    counter_step[2] = StepW'(count_miss_i);
    counter_step[3] = StepW'(count_gap_i);
    counter_step[4] = StepW'(count_malformed_i);
    counter_step[5] = StepW'(count_record_i);
    counter_step[6] = StepW'(count_bad_i);
    counter_step[7] = count_drop_i;
    counter_step[8] = StepW'(count_response_i);
    for (int line = 0; line < 2; line++) begin
      line_step[line]   = 2'(count_delivered_i[line]);
      line_step[2+line] = 2'(count_skipped_i[line]);
      line_step[4+line] = 2'(count_opened_i[line]);
      line_step[6+line] = 2'(count_fills_i[line]);
      line_step[8+line] = count_skipped_bad_i[line];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_stage_q <= '0;
      shadow_q <= '0;
      counter_q <= '0;
      line_counter_q <= '0;
      window_q <= '0;
      select_q <= '0;
      fill_shadow_q <= '0;
    end else begin
      if (ack_i && !write && shadow_load) begin
        shadow_q <= shadow_d;
      end
      if (ack_i && fill_shadow_load) begin
        fill_shadow_q <= fill_low_i[select_q][63:32];
      end
      if (command) begin
        if (word == WordSeqLow) begin
          seq_stage_q[31:0] <= reg_req_i.wdata;
        end
        if (word == WordSeqHigh) begin
          seq_stage_q[63:32] <= reg_req_i.wdata;
        end
        if (word == WordWindow) begin
          window_q <= reg_req_i.wdata[FillWindowW-1:0];
        end
        if (word == WordSelect) begin
          select_q <= reg_req_i.wdata[ChanW-1:0];
        end
      end
      for (int index = 0; index < NumCounters; index++) begin
        counter_q[index] <= counter_q[index] + 32'(counter_step[index]);
      end
      for (int index = 0; index < NumLineCounters; index++) begin
        line_counter_q[index] <= line_counter_q[index] + 32'(line_step[index]);
      end
    end
  end

  assign window_o = window_q;

  // the request's valid and strobes are the template registers' part
  logic unused_request;
  assign unused_request = reg_req_i.valid ^ (^reg_req_i.wstrb);

  a_defer_write :
  assert property (@(posedge clk) disable iff (!rst_ni) defer_o |-> hit_o && write)
  else $error("sequence command deferred on a read");

endmodule
