module lpt_fut_book
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type trig_t = lpt_pkg::trig_t,
    parameter type req_t = lpt_pkg::reg_req_t,
    parameter type rsp_t = lpt_pkg::reg_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  trig_t                          trig_i,
    input  logic        [MaxContracts-1:0] clear_i,
    output book_t       [MaxContracts-1:0] book_o,
    output logic        [MaxContracts-1:0] book_upd_o,
    output trig_frame_t                    fut_trig_o,
    input  req_t                           reg_req_i,
    output rsp_t                           reg_rsp_o
);

  localparam int unsigned NumContracts = Cfg.NumContracts;
  localparam int unsigned Latency = OffDecision - OffRecord;
  localparam int unsigned Stages = Latency - 1;
  localparam int unsigned CountW = 32;

  localparam logic [MaxContracts-1:0] BuiltMask = MaxContracts'((1 << NumContracts) - 1);

  localparam logic [1:0] SideBid = 2'd0;
  localparam logic [1:0] SideAsk = 2'd1;
  localparam int unsigned NumSides = 2;
  localparam int unsigned HalfSeqW = SeqW / 2;

  typedef struct packed {
    logic [ContractW-1:0] contract;
    logic ask;
    logic signed [PriceW-1:0] price;
    logic [SizeW-1:0] size;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
  } rec_t;

  // number lies after stored when the top bit of (stored - number) is set, and that bit
  // is taken from the halves of the borrow compare one stage later
  typedef struct packed {
    logic top_differs;
    logic high_less;
    logic high_equal;
    logic low_less;
  } seq_cmp_t;

  function automatic seq_cmp_t seq_compare(logic [SeqW-1:0] number, logic [SeqW-1:0] stored);
    seq_cmp_t result;
    result.top_differs = number[SeqW-1] != stored[SeqW-1];
    result.high_less   = stored[SeqW-2:HalfSeqW] < number[SeqW-2:HalfSeqW];
    result.high_equal  = stored[SeqW-2:HalfSeqW] == number[SeqW-2:HalfSeqW];
    result.low_less    = stored[HalfSeqW-1:0] < number[HalfSeqW-1:0];
    return result;
  endfunction

  function automatic logic seq_later(seq_cmp_t halves);
    return halves.top_differs ^ (halves.high_less || (halves.high_equal && halves.low_less));
  endfunction

  // contract table
  logic [MaxContracts-1:0] table_valid_q;
  logic [MaxContracts-1:0][InstIdW-1:0] table_id_q;

  // delay line, stage 0 holds records of cycle r + 1
  logic [Stages-1:0] rec_valid_q;
  rec_t [Stages-1:0] rec_q;
  logic [Stages-1:0][MaxContracts-1:0] clear_q;

  book_t [MaxContracts-1:0] book_q;
  logic [MaxContracts-1:0] book_upd_q;
  trig_frame_t fut_trig_q;

  logic [CountW-1:0] updates_q;
  logic [CountW-1:0] misses_q;
  logic [CountW-1:0] bad_side_q;
  logic [CountW-1:0] clears_q;
  logic [CountW-1:0] clear_drops_q;
  logic [CountW-1:0] fills_applied_q;
  logic [CountW-1:0] fills_refused_q;

  // number and load count of the record that last wrote each side
  logic [MaxContracts-1:0][NumSides-1:0][SeqW-1:0] side_seq_q;
  logic [MaxContracts-1:0][NumSides-1:0][LoadCountW-1:0] side_load_q;
  logic [MaxContracts-1:0][NumSides-1:0] side_known_q;

  // register bus
  rsp_t rsp_q;
  logic reg_answer;
  logic reg_write;
  logic reg_hit;
  logic [31:0] reg_rdata;
  logic reg_in_contract;
  logic [ContractW-1:0] reg_contract;
  logic [2:0] reg_word;
  logic [2:0][31:0] shadow_q;
  logic shadow_load;
  logic [MaxContracts-1:0] host_clear;

  // contract match in cycle r
  logic is_futures;
  logic [MaxContracts-1:0] match;
  logic match_any;
  logic [ContractW-1:0] match_contract;
  logic side_ok;
  rec_t rec_in;

  assign is_futures = trig_i.valid && (trig_i.kind == KindFutures);

  always_comb begin
    match = '0;
    for (int c = 0; c < NumContracts; c++) begin
      match[c] = table_valid_q[c] && (table_id_q[c] == trig_i.inst_id);
    end
  end

  always_comb begin
    match_any = 1'b0;
    match_contract = '0;
    for (int c = NumContracts - 1; c >= 0; c--) begin
      if (match[c]) begin
        match_any = 1'b1;
        match_contract = ContractW'(c);
      end
    end
  end

  assign side_ok = (trig_i.side == 8'(SideBid)) || (trig_i.side == 8'(SideAsk));

  always_comb begin
    rec_in = '0;
    rec_in.contract = match_contract;
    rec_in.ask = trig_i.side[0];
    rec_in.price = trig_i.price;
    rec_in.size = trig_i.size;
    rec_in.frame_id = trig_i.frame_id;
    rec_in.stamp = trig_i.stamp;
    rec_in.fill = trig_i.fill;
    rec_in.seq = trig_i.seq;
    rec_in.load_count = trig_i.load_count;
  end

  // delay line
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      clear_q <= '0;
    end else begin
      rec_valid_q[0] <= is_futures && match_any && side_ok;
      clear_q[0] <= clear_i;
      for (int s = 1; s < Stages; s++) begin
        rec_valid_q[s] <= rec_valid_q[s-1];
        clear_q[s] <= clear_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    rec_q[0] <= rec_in;
    for (int s = 1; s < Stages; s++) begin
      rec_q[s] <= rec_q[s-1];
    end
  end

  // fill number compare in r + 9, against the side as stored and against the record ahead
  logic [ContractW-1:0] next_contract;
  logic next_ask;
  logic [SeqW-1:0] next_seq;
  rec_t rec_last;
  logic [MaxContracts-1:0] write_now;
  logic next_same_side;
  logic ahead_wrote_q;
  seq_cmp_t stored_cmp_q;
  seq_cmp_t ahead_cmp_q;

  assign next_contract = rec_q[Stages-2].contract;
  assign next_ask = rec_q[Stages-2].ask;
  assign next_seq = rec_q[Stages-2].seq;
  assign rec_last = rec_q[Stages-1];
  assign next_same_side = rec_valid_q[Stages-1] && (rec_last.contract == next_contract)
                       && (rec_last.ask == next_ask);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_wrote_q <= 1'b0;
    end else begin
      ahead_wrote_q <= next_same_side && write_now[rec_last.contract];
    end
  end

  always_ff @(posedge clk) begin
    stored_cmp_q <= seq_compare(next_seq, side_seq_q[next_contract][next_ask]);
    ahead_cmp_q  <= seq_compare(next_seq, rec_last.seq);
  end

  // book update at the edge ending r + 10
  logic [MaxContracts-1:0] clear_now;
  logic fill_newer;
  logic fill_refused;
  logic last_known;
  logic [LoadCountW-1:0] last_load;
  seq_cmp_t last_cmp;

  assign clear_now = clear_q[Stages-1] | host_clear;
  assign last_known = side_known_q[rec_last.contract][rec_last.ask];
  assign last_load = side_load_q[rec_last.contract][rec_last.ask];

  // the side may have been written by the record ahead at the last edge, so that
  // record's number stands in for the stored one
  assign last_cmp = ahead_wrote_q ? ahead_cmp_q : stored_cmp_q;
  assign fill_newer = !last_known || (last_load != rec_last.load_count) || seq_later(last_cmp);
  assign fill_refused = rec_valid_q[Stages-1] && rec_last.fill && !fill_newer
                     && !clear_now[rec_last.contract];

  always_comb begin
    write_now = '0;
    if (rec_valid_q[Stages-1] && (!rec_last.fill || fill_newer)) begin
      write_now[rec_last.contract] = 1'b1;
    end
    write_now &= ~clear_now;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      book_q <= '0;
      book_upd_q <= '0;
      fut_trig_q <= '0;
    end else begin
      for (int c = 0; c < NumContracts; c++) begin
        if (clear_now[c]) begin
          book_q[c] <= '0;
        end else if (write_now[c]) begin
          if (rec_last.ask) begin
            book_q[c].ask_px <= (rec_last.size == '0) ? '0 : rec_last.price;
            book_q[c].ask_sz <= rec_last.size;
          end else begin
            book_q[c].bid_px <= (rec_last.size == '0) ? '0 : rec_last.price;
            book_q[c].bid_sz <= rec_last.size;
          end
        end
      end
      book_upd_q <= rec_last.fill ? '0 : write_now;
      fut_trig_q.valid <= (|write_now) && !rec_last.fill;
      fut_trig_q.frame_id <= ((|write_now) && !rec_last.fill) ? rec_last.frame_id : '0;
      fut_trig_q.stamp <= ((|write_now) && !rec_last.fill) ? rec_last.stamp : '0;
    end
  end

  // side numbers, forgotten when the book is emptied by a clear
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      side_known_q <= '0;
    end else begin
      for (int c = 0; c < NumContracts; c++) begin
        if (clear_now[c]) begin
          side_known_q[c] <= '0;
        end else if (write_now[c]) begin
          side_known_q[c][rec_last.ask] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      side_seq_q  <= '0;
      side_load_q <= '0;
    end else begin
      for (int c = 0; c < NumContracts; c++) begin
        if (write_now[c]) begin
          side_seq_q[c][rec_last.ask]  <= rec_last.seq;
          side_load_q[c][rec_last.ask] <= rec_last.load_count;
        end
      end
    end
  end

  assign book_o = book_q;
  assign book_upd_o = book_upd_q;
  assign fut_trig_o = fut_trig_q;

  // counters, one cycle behind their events
  logic [6:0] count_event_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_event_q <= '0;
    end else begin
      count_event_q[0] <= |write_now;
      count_event_q[1] <= is_futures && !match_any;
      count_event_q[2] <= is_futures && match_any && !side_ok;
      count_event_q[3] <= |clear_now[NumContracts-1:0];
      count_event_q[4] <= rec_valid_q[Stages-1] && clear_now[rec_last.contract];
      count_event_q[5] <= (|write_now) && rec_last.fill;
      count_event_q[6] <= fill_refused;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_q <= '0;
      misses_q <= '0;
      bad_side_q <= '0;
      clears_q <= '0;
      clear_drops_q <= '0;
      fills_applied_q <= '0;
      fills_refused_q <= '0;
    end else begin
      updates_q <= updates_q + CountW'(count_event_q[0]);
      misses_q <= misses_q + CountW'(count_event_q[1]);
      bad_side_q <= bad_side_q + CountW'(count_event_q[2]);
      clears_q <= clears_q + CountW'(count_event_q[3]);
      clear_drops_q <= clear_drops_q + CountW'(count_event_q[4]);
      fills_applied_q <= fills_applied_q + CountW'(count_event_q[5]);
      fills_refused_q <= fills_refused_q + CountW'(count_event_q[6]);
    end
  end

  // register access
  assign reg_answer = reg_req_i.valid && !rsp_q.ack;
  assign reg_write = reg_req_i.valid && rsp_q.ack && reg_req_i.write && !rsp_q.err;
  assign reg_in_contract = (reg_req_i.addr[13:8] == 6'h01)
                        && (32'(reg_req_i.addr[7:5]) < NumContracts);
  assign reg_contract = reg_req_i.addr[7:5];
  assign reg_word = reg_req_i.addr[4:2];

  always_comb begin
    reg_hit = 1'b0;
    reg_rdata = '0;
    shadow_load = 1'b0;
    if (reg_req_i.addr[13:8] == 6'h00) begin
      reg_hit = 1'b1;
      unique case (reg_req_i.addr[7:0])
        8'h00:   reg_rdata = updates_q;
        8'h04:   reg_rdata = misses_q;
        8'h08:   reg_rdata = bad_side_q;
        8'h0C:   reg_rdata = clears_q;
        8'h10:   reg_rdata = clear_drops_q;
        8'h14:   reg_rdata = fills_applied_q;
        8'h18:   reg_rdata = fills_refused_q;
        default: reg_hit = 1'b0;
      endcase
    end else if (reg_in_contract && (reg_req_i.addr[1:0] == 2'b00)) begin
      reg_hit = 1'b1;
      unique case (reg_word)
        3'd0: reg_rdata = table_id_q[reg_contract];
        3'd1: reg_rdata = 32'(table_valid_q[reg_contract]);
        3'd2: begin
          reg_rdata   = book_q[reg_contract].bid_px;
          shadow_load = !reg_req_i.write;
        end
        3'd3: reg_rdata = shadow_q[0];
        3'd4: reg_rdata = shadow_q[1];
        3'd5: reg_rdata = shadow_q[2];
        3'd6: reg_rdata = '0;
        default: reg_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      shadow_q <= '0;
    end else begin
      rsp_q.ack   <= reg_answer;
      rsp_q.err   <= reg_answer && !reg_hit;
      rsp_q.rdata <= (reg_answer && reg_hit && !reg_req_i.write) ? reg_rdata : '0;
      if (reg_answer && shadow_load) begin
        shadow_q[0] <= book_q[reg_contract].bid_sz;
        shadow_q[1] <= book_q[reg_contract].ask_px;
        shadow_q[2] <= book_q[reg_contract].ask_sz;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // table writes and host clears in the acknowledge cycle
  always_comb begin
    host_clear = '0;
    if (reg_write && reg_in_contract && (reg_word == 3'd6) && reg_req_i.wdata[0]) begin
      host_clear[reg_contract] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= '0;
      table_id_q <= '0;
    end else if (reg_write && reg_in_contract) begin
      if (reg_word == 3'd0) begin
        table_id_q[reg_contract] <= reg_req_i.wdata;
      end
      if (reg_word == 3'd1) begin
        table_valid_q[reg_contract] <= reg_req_i.wdata[0];
      end
    end
  end

  // the book takes no port or channel, and every write is a whole word
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{trig_i.port, trig_i.channel, reg_req_i.wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // assertions
  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(book_upd_o))
  else $error("more than one book update in a cycle");
  a_trig_with_update :
  assert property (@(posedge clk) disable iff (!rst_ni) fut_trig_o.valid == (|book_upd_o))
  else $error("futures trigger frame without a book update");
  a_built_contracts :
  assert property (@(posedge clk) disable iff (!rst_ni) (book_upd_o & ~BuiltMask) == '0)
  else $error("update of a contract that is not built");
  for (genvar c = 0; c < MaxContracts; c++) begin : gen_refused_keeps
    a_refused_fill_keeps_side :
    assert property (@(posedge clk) disable iff (!rst_ni)
      fill_refused && rec_last.contract == ContractW'(c)
      |=> $stable(
        book_q[c]
    ) && $stable(
        side_seq_q[c]
    ) && $stable(
        side_load_q[c]
    ) && $stable(
        side_known_q[c]
    ))
    else $error("refused fill changed its book");
  end

  a_fill_no_trigger :
  assert property (@(posedge clk) disable iff (!rst_ni)
    rec_valid_q[Stages-1] && rec_last.fill |=> !fut_trig_o.valid && book_upd_o == '0)
  else $error("fill record raised a book update");
  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
    rec_valid_q[Stages-1] && rec_last.fill |-> !(fill_refused && (|write_now)))
  else $error("fill both applied and refused");
  a_single_ack :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |=> !rsp_q.ack)
  else $error("register request acknowledged twice");
  a_ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_ni) rsp_q.ack |-> reg_req_i.valid)
  else $error("acknowledge without a request");

endmodule
