module lpt_rx_mac
  import lpt_pkg::*;
#(
    // every port runs the same logic, the parameter keeps the unit ports uniform
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned Port = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter type beat_t = lpt_pkg::beat_t,
    parameter type flag_t = lpt_pkg::vflag_t,
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t
) (
    input  logic        clk,
    input  logic        rst_ni,
    input  xgmii_t      xgmii_i,
    input  pcs_status_t status_i,
    input  tod_t        stamp_i,
    input  flag_t       parser_flag_i,
    input  flag_t       decoder_flag_i,
    output beat_t       beat_o,
    output vbus_t       vbus_o,
    output vsb_t        vsb_o,
    input  req_t        reg_req_i,
    output rsp_t        reg_rsp_o
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned LengthW = 16;
  localparam int unsigned MinFrameLength = 64;
  localparam logic [LengthW-1:0] MaxFrameReset = 16'd1522;
  localparam logic [7:0] CharStart = 8'hFB;
  localparam logic [7:0] CharTerm = 8'hFD;
  localparam logic [55:0] Preamble = 56'hD5_5555_5555_5555;

  // no header layout puts a payload byte in the first 40 bytes, so a frame
  // that ends there can have no holder and leaves its id to the next frame
  localparam int unsigned ClaimLength = 40;

  localparam int unsigned CountW = 32;
  localparam int unsigned NumCauses = 9;
  localparam int unsigned CauseCrc = 0;
  localparam int unsigned CauseCode = 1;
  localparam int unsigned CausePreamble = 2;
  localparam int unsigned CauseRunt = 3;
  localparam int unsigned CauseOversize = 4;
  localparam int unsigned CauseLink = 5;
  localparam int unsigned CauseNoTerm = 6;
  localparam int unsigned CauseParserFlag = 7;
  localparam int unsigned CauseDecoderFlag = 8;
  localparam int unsigned DelayStages = VerdictDelay - 1;

  localparam logic [13:0] AddrClear = 14'h000;
  localparam logic [13:0] AddrMaxLength = 14'h004;
  localparam logic [13:0] AddrScoreboard = 14'h008;
  localparam logic [13:0] AddrNextId = 14'h00C;
  localparam logic [13:0] AddrGood = 14'h010;
  localparam logic [13:0] AddrBad = 14'h014;
  localparam logic [13:0] AddrCauseBase = 14'h018;

  function automatic logic [CountW-1:0] count_up(logic [CountW-1:0] count, logic enable);
    return (enable && !(&count)) ? count + 1'b1 : count;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] wdata,
                                               logic [3:0] wstrb);
    logic [31:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = wstrb[byte_index] ? wdata[8*byte_index+:8] : old[8*byte_index+:8];
    end
    return merged;
  endfunction

  // word classification
  logic link_up;
  logic word;
  logic is_start;
  logic is_term;
  logic preamble_ok;
  logic [3:0] term_lane;
  logic [3:0] word_bytes;
  logic [LengthW:0] length_next;
  logic [7:0] keep;
  logic [63:0] keep_bits;

  logic in_frame_q;
  logic first_q;
  logic [LengthW-1:0] length_q;
  logic [LengthW-1:0] max_length_q;

  assign link_up = status_i.block_lock && !status_i.hi_ber;
  assign word = link_up && xgmii_i.valid;
  assign is_start = word && xgmii_i.ctrl[0] && (xgmii_i.data[7:0] == CharStart);
  assign preamble_ok = (xgmii_i.ctrl[7:1] == '0) && (xgmii_i.data[63:8] == Preamble);

  always_comb begin
    term_lane = 4'd8;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (xgmii_i.ctrl[lane]) begin
        term_lane = 4'(lane);
      end
    end
  end

  assign is_term = word && (term_lane < 4'd8) && (xgmii_i.data[8*term_lane[2:0]+:8] == CharTerm);
  assign word_bytes = is_term ? term_lane : 4'd8;
  assign length_next = {1'b0, length_q} + (LengthW + 1)'(word_bytes);
  assign keep = is_term ? 8'((9'd1 << term_lane) - 1'b1) : 8'hFF;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      keep_bits[8*lane+:8] = {8{keep[lane]}};
    end
  end

  // frame state
  logic frame_word;
  logic oversize;
  logic close_early;
  logic close_term;
  logic start_next;
  logic claim;
  logic [NumCauses-1:0] early_causes;
  logic [FrameIdW-1:0] frame_id_q;
  logic [FrameIdW-1:0] next_id_q;
  tod_t stamp_q;
  logic [31:0] crc_q;
  logic code_error_q;
  logic preamble_error_q;

  assign frame_word = in_frame_q && word && !is_start;
  assign oversize = frame_word && (length_next > {1'b0, max_length_q});
  assign close_early = in_frame_q && (!link_up || is_start || oversize);
  assign close_term = frame_word && is_term && !oversize;
  assign start_next = (close_early || frame_word) && first_q;
  assign claim = frame_word && !oversize && (length_q <= LengthW'(ClaimLength))
      && (length_next > (LengthW + 1)'(ClaimLength));

  always_comb begin
    early_causes = '0;
    early_causes[CauseCode] = code_error_q;
    early_causes[CausePreamble] = preamble_error_q;
    if (!link_up) begin
      early_causes[CauseLink] = 1'b1;
    end else if (is_start) begin
      early_causes[CauseNoTerm] = 1'b1;
    end else begin
      early_causes[CauseOversize] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      first_q <= 1'b0;
      frame_id_q <= '0;
      length_q <= '0;
      code_error_q <= 1'b0;
      preamble_error_q <= 1'b0;
      crc_q <= lpt_crc_pkg::CrcInit;
    end else if (is_start) begin
      in_frame_q <= 1'b1;
      first_q <= 1'b1;
      frame_id_q <= next_id_q;
      length_q <= '0;
      code_error_q <= 1'b0;
      preamble_error_q <= !preamble_ok;
      crc_q <= lpt_crc_pkg::CrcInit;
    end else if (close_early || close_term) begin
      in_frame_q <= 1'b0;
      first_q <= 1'b0;
    end else if (frame_word) begin
      first_q <= 1'b0;
      length_q <= length_next[LengthW-1:0];
      code_error_q <= code_error_q || (xgmii_i.ctrl != '0);
      crc_q <= lpt_crc_pkg::crc32_lanes(crc_q, xgmii_i.data, 4'd8);
    end
  end

  // frame id claim
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_id_q <= '0;
    end else if (claim) begin
      next_id_q <= next_id_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (is_start) begin
      stamp_q <= stamp_i;
    end
  end

  // beat output
  logic beat_valid_q;
  logic beat_sof_q;
  logic beat_eof_q;
  logic [7:0] beat_keep_q;
  logic [63:0] beat_data_q;
  logic [FrameIdW-1:0] beat_id_q;
  tod_t beat_stamp_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_sof_q   <= 1'b0;
      beat_eof_q   <= 1'b0;
      beat_keep_q  <= '0;
    end else begin
      beat_valid_q <= close_early || frame_word;
      beat_sof_q   <= start_next;
      beat_eof_q   <= close_early || close_term;
      beat_keep_q  <= close_early ? 8'h00 : keep;
    end
  end

  always_ff @(posedge clk) begin
    beat_data_q <= close_early ? 64'd0 : (xgmii_i.data & keep_bits);
    beat_id_q <= frame_id_q;
    beat_stamp_q <= stamp_q;
  end

  assign beat_o.valid = beat_valid_q;
  assign beat_o.sof = beat_sof_q;
  assign beat_o.eof = beat_eof_q;
  assign beat_o.keep = beat_keep_q;
  assign beat_o.data = beat_data_q;
  assign beat_o.frame_id = beat_id_q;
  assign beat_o.stamp = beat_stamp_q;

  // terminate verdict, one cycle after the eof beat
  logic tail_valid_q;
  logic [63:0] tail_data_q;
  logic [2:0] tail_lane_q;
  logic [31:0] tail_crc_q;
  logic tail_runt_q;
  logic tail_code_q;
  logic tail_preamble_q;
  logic tail_unclaimed_q;
  logic [FrameIdW-1:0] tail_id_q;
  logic [Lanes-1:0] residue_match;
  logic tail_crc_ok;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
    end else begin
      tail_valid_q <= close_term;
    end
  end

  always_ff @(posedge clk) begin
    if (close_term) begin
      tail_data_q <= xgmii_i.data;
      tail_lane_q <= term_lane[2:0];
      tail_crc_q <= crc_q;
      tail_runt_q <= length_next < (LengthW + 1)'(MinFrameLength);
      tail_code_q <= code_error_q;
      tail_preamble_q <= preamble_error_q;
      tail_unclaimed_q <= length_next <= (LengthW + 1)'(ClaimLength);
      tail_id_q <= frame_id_q;
    end
  end

  // one crc per tail length keeps each a plain xor tree
  for (genvar count = 0; count < Lanes; count++) begin : gen_residue
    assign residue_match[count] = lpt_crc_pkg::crc32_lanes(
        tail_crc_q, tail_data_q, 4'(count)
    ) == lpt_crc_pkg::CrcResidue;
  end

  assign tail_crc_ok = residue_match[tail_lane_q];

  // own verdict
  logic start_q;
  logic [FrameIdW-1:0] start_id_q;
  logic own_done_q;
  logic [FrameIdW-1:0] own_id_q;
  logic own_good_q;
  logic own_unclaimed_q;
  logic [NumCauses-1:0] own_causes_q;
  logic [NumCauses-1:0] tail_causes;

  always_comb begin
    tail_causes = '0;
    tail_causes[CauseCrc] = !tail_crc_ok;
    tail_causes[CauseCode] = tail_code_q;
    tail_causes[CausePreamble] = tail_preamble_q;
    tail_causes[CauseRunt] = tail_runt_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      start_id_q <= '0;
      own_done_q <= 1'b0;
      own_id_q <= '0;
      own_good_q <= 1'b0;
      own_unclaimed_q <= 1'b0;
      own_causes_q <= '0;
    end else begin
      start_q <= start_next;
      start_id_q <= start_next ? frame_id_q : '0;
      if (close_early) begin
        own_done_q <= 1'b1;
        own_id_q <= frame_id_q;
        own_good_q <= 1'b0;
        own_unclaimed_q <= length_q <= LengthW'(ClaimLength);
        own_causes_q <= early_causes;
      end else if (tail_valid_q) begin
        own_done_q <= 1'b1;
        own_id_q <= tail_id_q;
        own_good_q <= (tail_causes == '0);
        own_unclaimed_q <= tail_unclaimed_q;
        own_causes_q <= tail_causes;
      end else begin
        own_done_q <= 1'b0;
        own_id_q <= '0;
        own_good_q <= 1'b0;
        own_unclaimed_q <= 1'b0;
        own_causes_q <= '0;
      end
    end
  end

  // delay line, so that late flags can still join
  typedef struct packed {
    logic done;
    logic [FrameIdW-1:0] id;
    logic good;
    logic unclaimed;
    logic silent;
    logic [NumCauses-1:0] causes;
  } verdict_t;

  verdict_t [DelayStages-1:0] delay_q;
  verdict_t own_verdict;
  verdict_t last_verdict;
  logic last_silent;
  logic start_reuse;
  logic start_reuse_next;

  // a later frame that started with the same id owns the scoreboard entry
  function automatic logic superseded(logic unclaimed, logic [FrameIdW-1:0] id, logic start,
                                      logic [FrameIdW-1:0] start_id);
    return unclaimed && start && (start_id == id);
  endfunction

  assign own_verdict = '{
          done: own_done_q,
          id: own_id_q,
          good: own_good_q,
          unclaimed: own_unclaimed_q,
          silent: 1'b0,
          causes: own_causes_q
      };
  assign last_verdict = delay_q[DelayStages-1];
  assign last_silent = last_verdict.silent || start_reuse || start_reuse_next;
  assign start_reuse = superseded(last_verdict.unclaimed, last_verdict.id, start_q, start_id_q);
  assign start_reuse_next = superseded(
      last_verdict.unclaimed, last_verdict.id, start_next, frame_id_q
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else begin
      delay_q[0] <= own_verdict;
      for (int stage = 1; stage < DelayStages; stage++) begin
        delay_q[stage] <= delay_q[stage-1];
        if (superseded(delay_q[stage-1].unclaimed, delay_q[stage-1].id, start_q, start_id_q)) begin
          delay_q[stage].silent <= 1'b1;
        end
      end
    end
  end

  // flags since each frame's start
  logic [NumFrameIds-1:0] parser_flagged_q;
  logic [NumFrameIds-1:0] decoder_flagged_q;
  logic parser_hit;
  logic decoder_hit;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      parser_flagged_q  <= '0;
      decoder_flagged_q <= '0;
    end else begin
      for (int id = 0; id < NumFrameIds; id++) begin
        if (start_q && start_id_q == FrameIdW'(id)) begin
          parser_flagged_q[id]  <= 1'b0;
          decoder_flagged_q[id] <= 1'b0;
        end else begin
          if (parser_flag_i.valid && parser_flag_i.frame_id == FrameIdW'(id)) begin
            parser_flagged_q[id] <= 1'b1;
          end
          if (decoder_flag_i.valid && decoder_flag_i.frame_id == FrameIdW'(id)) begin
            decoder_flagged_q[id] <= 1'b1;
          end
        end
      end
    end
  end

  assign parser_hit = parser_flagged_q[last_verdict.id]
                   || (parser_flag_i.valid && parser_flag_i.frame_id == last_verdict.id);
  assign decoder_hit = decoder_flagged_q[last_verdict.id]
                    || (decoder_flag_i.valid && decoder_flag_i.frame_id == last_verdict.id);

  // verdict broadcast
  logic last_good;
  logic done_q;
  logic [FrameIdW-1:0] done_id_q;
  logic good_q;
  logic tally_q;
  logic tally_good_q;
  logic [NumCauses-1:0] causes_q;

  assign last_good = last_verdict.good && !parser_hit && !decoder_hit;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      done_id_q <= '0;
      good_q <= 1'b0;
    end else if (last_verdict.done && !last_silent) begin
      done_q <= 1'b1;
      done_id_q <= last_verdict.id;
      good_q <= last_good;
    end else begin
      done_q <= 1'b0;
      done_id_q <= '0;
      good_q <= 1'b0;
    end
  end

  // silent verdicts still count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_q <= 1'b0;
      tally_good_q <= 1'b0;
      causes_q <= '0;
    end else if (last_verdict.done) begin
      tally_q <= 1'b1;
      tally_good_q <= last_good;
      causes_q <= last_verdict.causes;
      causes_q[CauseParserFlag] <= parser_hit;
      causes_q[CauseDecoderFlag] <= decoder_hit;
    end else begin
      tally_q <= 1'b0;
      tally_good_q <= 1'b0;
      causes_q <= '0;
    end
  end

  assign vbus_o.start = start_q;
  assign vbus_o.start_id = start_id_q;
  assign vbus_o.done = done_q;
  assign vbus_o.done_id = done_id_q;
  assign vbus_o.good = good_q;

  // scoreboard
  logic [NumFrameIds-1:0] pending_q;
  logic [NumFrameIds-1:0] bad_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      bad_q <= '0;
    end else begin
      for (int id = 0; id < NumFrameIds; id++) begin
        if (done_q && done_id_q == FrameIdW'(id)) begin
          pending_q[id] <= 1'b0;
          bad_q[id] <= !good_q;
        end else if (start_q && start_id_q == FrameIdW'(id)) begin
          pending_q[id] <= 1'b1;
          bad_q[id] <= 1'b0;
        end
      end
    end
  end

  assign vsb_o.pending = pending_q;
  assign vsb_o.bad = bad_q;

  // register bus
  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic mapped;
  logic request;
  logic write;
  logic counter_clear;
  logic [13:0] addr;
  logic [CountW-1:0] good_count_q;
  logic [CountW-1:0] bad_count_q;
  logic [NumCauses-1:0][CountW-1:0] cause_count_q;

  assign addr = {reg_req_i.addr[13:2], 2'b00};
  assign request = reg_req_i.valid && !ack_q;
  assign write = ack_q && reg_req_i.valid && reg_req_i.write;
  assign counter_clear = write && (addr == AddrClear) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];

  always_comb begin
    mapped  = 1'b1;
    rdata_d = '0;
    case (addr)
      AddrClear: rdata_d = '0;
      AddrMaxLength: rdata_d = {16'd0, max_length_q};
      AddrScoreboard: rdata_d = {bad_q, pending_q};
      AddrNextId: rdata_d = {28'd0, next_id_q};
      AddrGood: rdata_d = good_count_q;
      AddrBad: rdata_d = bad_count_q;
      default: begin
        mapped = 1'b0;
        for (int cause = 0; cause < NumCauses; cause++) begin
          if (addr == AddrCauseBase + 14'(4 * cause)) begin
            mapped  = 1'b1;
            rdata_d = cause_count_q[cause];
          end
        end
      end
    endcase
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

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      max_length_q <= MaxFrameReset;
    end else if (write && addr == AddrMaxLength) begin
      max_length_q <=
          LengthW'(strobe_merge({16'd0, max_length_q}, reg_req_i.wdata, reg_req_i.wstrb));
    end
  end

  // counters
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      good_count_q  <= '0;
      bad_count_q   <= '0;
      cause_count_q <= '0;
    end else if (counter_clear) begin
      good_count_q  <= '0;
      bad_count_q   <= '0;
      cause_count_q <= '0;
    end else begin
      good_count_q <= count_up(good_count_q, tally_q && tally_good_q);
      bad_count_q  <= count_up(bad_count_q, tally_q && !tally_good_q);
      for (int cause = 0; cause < NumCauses; cause++) begin
        cause_count_q[cause] <= count_up(cause_count_q[cause], tally_q && causes_q[cause]);
      end
    end
  end

  // assertions
  a_one_verdict_source :
  assert property (@(posedge clk) disable iff (!rst_ni) !(close_early && tail_valid_q))
  else $error("early close and terminate verdict in one cycle");

  a_flag_in_frame :
  assert property (@(posedge clk) disable iff (!rst_ni)
    parser_flag_i.valid |-> !(start_q && start_id_q == parser_flag_i.frame_id))
  else $error("parser flag in the start cycle of its frame ID");

  a_good_has_no_cause :
  assert property (@(posedge clk) disable iff (!rst_ni) tally_q && tally_good_q |-> causes_q == '0)
  else $error("good verdict with a cause");

  a_claim_own_id :
  assert property (@(posedge clk) disable iff (!rst_ni) claim |-> next_id_q == frame_id_q)
  else $error("frame claimed an id twice");

  a_unclaimed_bad :
  assert property (@(posedge clk) disable iff (!rst_ni) own_done_q && own_unclaimed_q |-> !own_good_q)
  else $error("good verdict for a frame that left its id");

  a_silent_counted :
  assert property (@(posedge clk) disable iff (!rst_ni) vbus_o.done |-> tally_q)
  else $error("broadcast verdict not counted");

  a_done_with_start :
  assert property (@(posedge clk) disable iff (!rst_ni)
    vbus_o.done && vbus_o.start |-> vbus_o.start_id != vbus_o.done_id)
  else $error("verdict in the start cycle of its id");

  a_sof_starts :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_o.valid && beat_o.sof |-> vbus_o.start && vbus_o.start_id == beat_o.frame_id)
  else $error("sof beat without start broadcast");

  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_ni)
    vbus_o.start && !vbus_o.done |=> vsb_o.pending[$past(
      vbus_o.start_id
  )])
  else $error("started frame not pending");

  a_done_resolves :
  assert property (@(posedge clk) disable iff (!rst_ni) vbus_o.done |=> !vsb_o.pending[$past(
      vbus_o.done_id
  )])
  else $error("verdict left its frame pending");

  a_eof_keep_zero :
  assert property (@(posedge clk) disable iff (!rst_ni)
    beat_o.valid && !beat_o.eof |-> beat_o.keep == 8'hFF)
  else $error("partial beat before eof");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |=> !reg_rsp_o.ack)
  else $error("register ack longer than one cycle");

  a_ack_request :
  assert property (@(posedge clk) disable iff (!rst_ni) reg_rsp_o.ack |-> reg_req_i.valid)
  else $error("register ack without a request");

  for (genvar depth = 1; depth <= DelayStages; depth++) begin : gen_done_after_start
    a_done_after_start :
    assert property (@(posedge clk) disable iff (!rst_ni) vbus_o.done && $past(
        vbus_o.start, depth
    ) |-> $past(
        vbus_o.start_id, depth
    ) != vbus_o.done_id)
    else $error("verdict names an id that a newer frame has started");
  end

endmodule
