module lpt_resp_decoder_regs
  import lpt_pkg::*;
#(
    parameter type req_t = lpt_pkg::reg_req_t
) (
    input logic clk,
    input logic rst_ni,
    input req_t reg_req_i,
    input logic ack_i,

    // words of this block, answered by the template registers
    output logic        hit_o,
    output logic [31:0] rdata_o,

    // response stream
    output logic       resp_reset_o,
    input  logic [3:0] resp_state_i,
    input  logic       count_malformed_i,
    input  logic       count_response_i
);

  localparam int unsigned WordW = 12;
  localparam int unsigned CountW = 32;

  // the feed decoder's offsets, as word addresses
  localparam logic [WordW-1:0] WordMalformed = WordW'('h210 >> 2);
  localparam logic [WordW-1:0] WordResponses = WordW'('h220 >> 2);
  localparam logic [WordW-1:0] WordRespReset = WordW'('h240 >> 2);
  localparam logic [WordW-1:0] WordRespState = WordW'('h244 >> 2);

  logic [CountW-1:0] malformed_count_q;
  logic [CountW-1:0] response_count_q;
  logic [ WordW-1:0] word;

  assign word = reg_req_i.addr[13:2];

  always_comb begin
    hit_o   = reg_req_i.addr[1:0] == 2'b00;
    rdata_o = '0;
    case (word)
      WordMalformed: rdata_o = malformed_count_q;
      WordResponses: rdata_o = response_count_q;
      WordRespReset: rdata_o = '0;
      WordRespState: rdata_o = 32'(resp_state_i);
      default: hit_o = 1'b0;
    endcase
  end

  assign resp_reset_o = ack_i && reg_req_i.write && hit_o && word == WordRespReset;

  // counters, wrapping
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      malformed_count_q <= '0;
      response_count_q  <= '0;
    end else begin
      malformed_count_q <= malformed_count_q + CountW'(count_malformed_i);
      response_count_q  <= response_count_q + CountW'(count_response_i);
    end
  end

  // the request's valid, data and strobes are the template registers' part
  logic unused_request;
  assign unused_request = reg_req_i.valid ^ (^reg_req_i.wdata) ^ (^reg_req_i.wstrb);

endmodule
