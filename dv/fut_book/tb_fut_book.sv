module tb;
  import lpt_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int NumContracts = Cfg.NumContracts;
  localparam int Stages = OffDecision - OffRecord - 1;
  localparam int UsedContracts = 4;
  localparam logic [31:0] BaseId = 32'd100;

  localparam logic [13:0] RegUpdates = 14'h000;
  localparam logic [13:0] RegMisses = 14'h004;
  localparam logic [13:0] RegBadSide = 14'h008;
  localparam logic [13:0] RegClearDrops = 14'h010;
  localparam logic [13:0] RegFillsApplied = 14'h014;
  localparam logic [13:0] RegFillsRefused = 14'h018;

  logic clk;
  logic rst_n;
  trig_t trig;
  logic [MaxContracts-1:0] clear;
  book_t [MaxContracts-1:0] book;
  logic [MaxContracts-1:0] book_upd;
  trig_frame_t fut_trig;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  lpt_fut_book #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_ni    (rst_n),
      .trig_i    (trig),
      .clear_i   (clear),
      .book_o    (book),
      .book_upd_o(book_upd),
      .fut_trig_o(fut_trig),
      .reg_req_i (reg_req),
      .reg_rsp_o (reg_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reference book
  typedef struct {
    bit valid;
    int contract;
    bit ask;
    trig_t rec;
  } pipe_t;

  pipe_t pipe[Stages];
  logic [MaxContracts-1:0] clear_pipe[Stages];
  book_t [MaxContracts-1:0] model_book;
  bit model_known[MaxContracts][2];
  logic [SeqW-1:0] model_seq[MaxContracts][2];
  logic [LoadCountW-1:0] model_load[MaxContracts][2];
  logic [MaxContracts-1:0] expect_upd;
  trig_frame_t expect_trig;
  int updates;
  int misses;
  int bad_sides;
  int clear_drops;
  int fills_applied;
  int fills_refused;
  int forwarded_fills;
  int wrapped_fills;
  int errors;
  bit model_on;
  bit host_clear_pending;
  int host_clear_contract;

  // numbers run modulo 2^64, and a fill is newer when it lies 1 to 2^63 after the side
  localparam logic [SeqW-1:0] Half = {1'b1, {(SeqW - 1) {1'b0}}};

  function automatic bit fill_newer(int contract, bit ask, trig_t rec);
    logic [SeqW-1:0] ahead;
    if (!model_known[contract][ask]) return 1'b1;
    if (model_load[contract][ask] != rec.load_count) return 1'b1;
    ahead = rec.seq - model_seq[contract][ask];
    return (ahead != '0) && (ahead <= Half);
  endfunction

  int last_contract;
  bit last_ask;
  bit last_wrote;

  always @(posedge clk) begin
    if (model_on) begin
      pipe_t head;
      logic [MaxContracts-1:0] clear_now;
      bit write;
      int contract;

      head = pipe[Stages-1];
      clear_now = clear_pipe[Stages-1];
      if (host_clear_pending && reg_rsp.ack) begin
        clear_now[host_clear_contract] = 1'b1;
      end

      expect_upd = '0;
      expect_trig = '0;
      write = 1'b0;
      contract = head.contract;
      if (head.valid) begin
        if (clear_now[contract]) begin
          clear_drops++;
        end else if (!head.rec.fill || fill_newer(contract, head.ask, head.rec)) begin
          write = 1'b1;
        end else begin
          fills_refused++;
        end
        if (head.rec.fill && last_wrote && last_contract == contract && last_ask == head.ask) begin
          forwarded_fills++;
        end
        if (head.rec.fill && !clear_now[contract] && model_known[contract][head.ask] &&
            model_load[contract][head.ask] == head.rec.load_count &&
            fill_newer(contract, head.ask, head.rec) != (head.rec.seq > model_seq[contract][head.ask])) begin
          wrapped_fills++;
        end
      end

      for (int c = 0; c < NumContracts; c++) begin
        if (clear_now[c]) begin
          model_book[c] = '0;
          model_known[c][0] = 1'b0;
          model_known[c][1] = 1'b0;
        end
      end

      if (write) begin
        updates++;
        if (head.rec.fill) begin
          fills_applied++;
        end else begin
          expect_upd[contract] = 1'b1;
          expect_trig.valid = 1'b1;
          expect_trig.frame_id = head.rec.frame_id;
          expect_trig.stamp = head.rec.stamp;
        end
        if (head.ask) begin
          model_book[contract].ask_px = (head.rec.size == '0) ? '0 : head.rec.price;
          model_book[contract].ask_sz = head.rec.size;
        end else begin
          model_book[contract].bid_px = (head.rec.size == '0) ? '0 : head.rec.price;
          model_book[contract].bid_sz = head.rec.size;
        end
        model_known[contract][head.ask] = 1'b1;
        model_seq[contract][head.ask] = head.rec.seq;
        model_load[contract][head.ask] = head.rec.load_count;
      end
      last_wrote = write;
      last_contract = contract;
      last_ask = head.ask;

      for (int s = Stages - 1; s > 0; s--) begin
        pipe[s] = pipe[s-1];
        clear_pipe[s] = clear_pipe[s-1];
      end
      pipe[0] = '{default: 0};
      clear_pipe[0] = clear;
      if (trig.valid && trig.kind == KindFutures) begin
        if (trig.inst_id >= BaseId && trig.inst_id < BaseId + UsedContracts) begin
          if (trig.side <= 8'd1) begin
            pipe[0].valid = 1'b1;
            pipe[0].contract = int'(trig.inst_id - BaseId);
            pipe[0].ask = trig.side[0];
            pipe[0].rec = trig;
          end else begin
            bad_sides++;
          end
        end else begin
          misses++;
        end
      end
    end
  end

  // outputs against the reference after every edge
  always @(negedge clk) begin
    if (model_on) begin
      if (book !== model_book) begin
        errors++;
        if (errors < 10) $display("ERROR %0t book %h expected %h", $time, book, model_book);
      end
      if (book_upd !== expect_upd || fut_trig !== expect_trig) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR %0t update %b trigger %p expected %b %p", $time, book_upd, fut_trig,
                   expect_upd, expect_trig);
        end
      end
    end
  end

  // register bus
  task automatic reg_access(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.wstrb = 4'hF;
    do @(negedge clk); while (!reg_rsp.ack);
    rdata = reg_rsp.rdata;
    if (reg_rsp.err) begin
      errors++;
      $display("ERROR register access %h answered with err", addr);
    end
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic check_count(input string name, input logic [13:0] addr, input int expected);
    logic [31:0] value;
    reg_access(1'b0, addr, '0, value);
    $display("%s %0d (expected %0d)", name, value, expected);
    if (value != 32'(expected)) begin
      errors++;
      $display("ERROR %s %0d expected %0d", name, value, expected);
    end
  endtask

  // fills that the book decides against the record ahead
  int ahead_fills;

  always @(negedge clk) begin
    if (rst_n && u_dut.rec_valid_q[Stages-1] && u_dut.rec_last.fill && u_dut.ahead_wrote_q) begin
      ahead_fills++;
    end
  end

  // directed fills across 2^64 - 1 and 2^63 apart, each on a side emptied by a host clear
  localparam logic [SeqW-1:0] Top = '1;

  int case_price = 3000;

  task automatic send(int contract, bit ask, bit fill, logic [SeqW-1:0] seq,
                      logic [PriceW-1:0] price);
    trig = '0;
    trig.valid = 1'b1;
    trig.kind = KindFutures;
    trig.port = PortW'(FutPort);
    trig.inst_id = BaseId + 32'(contract);
    trig.side = 8'(ask);
    trig.price = price;
    trig.size = SizeW'(1 + fill);
    trig.fill = fill;
    trig.seq = seq;
    trig.load_count = '0;
    @(negedge clk);
    trig = '0;
  endtask

  task automatic host_clear(int contract);
    logic [31:0] unused;
    host_clear_contract = contract;
    host_clear_pending = 1'b1;
    reg_access(1'b1, 14'h118 + 14'(contract * 32), 32'd1, unused);
    host_clear_pending = 1'b0;
  endtask

  task automatic wrap_case(string what, int contract, bit ask, logic [SeqW-1:0] side_seq,
                           logic [SeqW-1:0] fill_seq, bit next_cycle, bit applied);
    logic [31:0] applied_before;
    logic [31:0] refused_before;
    logic [31:0] applied_after;
    logic [31:0] refused_after;
    logic [PriceW-1:0] side_price = PriceW'(case_price);
    logic [PriceW-1:0] fill_price = PriceW'(case_price + 7);
    logic [PriceW-1:0] expected;
    logic [PriceW-1:0] seen;
    int ahead_before;
    case_price += 20;
    host_clear(contract);
    reg_access(1'b0, RegFillsApplied, '0, applied_before);
    reg_access(1'b0, RegFillsRefused, '0, refused_before);

    // the fill follows the live record in the next cycle, or once the side is written
    send(contract, ask, 1'b0, side_seq, side_price);
    if (!next_cycle) repeat (Stages + 2) @(negedge clk);
    ahead_before = ahead_fills;
    send(contract, ask, 1'b1, fill_seq, fill_price);
    repeat (Stages + 4) @(negedge clk);

    expected = applied ? fill_price : side_price;
    seen = ask ? book[contract].ask_px : book[contract].bid_px;
    reg_access(1'b0, RegFillsApplied, '0, applied_after);
    reg_access(1'b0, RegFillsRefused, '0, refused_after);
    if (seen !== expected || applied_after != applied_before + 32'(applied) ||
        refused_after != refused_before + 32'(!applied)) begin
      errors++;
      $display("ERROR %s: price %0d applied +%0d refused +%0d, expected price %0d applied +%0d refused +%0d",
               what, seen, applied_after - applied_before, refused_after - refused_before, expected,
               applied, !applied);
    end
    if ((ahead_fills != ahead_before) != next_cycle) begin
      errors++;
      $display("ERROR %s: fill %s against the record ahead", what, next_cycle ? "not decided" : "decided");
    end
  endtask

  task automatic wrap_cases();
    wrap_case("fill 1 after a side at 2^64 - 4", 0, 1'b0, Top - 3, 1, 1'b0, 1'b1);
    wrap_case("fill 2^64 - 6 after a side at 1", 1, 1'b1, 1, Top - 5, 1'b0, 1'b0);
    wrap_case("fill 0 after a side at 2^64 - 1", 2, 1'b0, Top, 0, 1'b0, 1'b1);
    wrap_case("fill 2^63 + 1 after a side at 1", 3, 1'b1, 1, Half + 1, 1'b0, 1'b1);
    wrap_case("fill 1 after a side at 2^63 + 1", 0, 1'b1, Half + 1, 1, 1'b0, 1'b1);
    wrap_case("fill 2^63 + 2 after a side at 1", 1, 1'b0, 1, Half + 2, 1'b0, 1'b0);
    wrap_case("fill 1 after a record ahead at 2^64 - 4", 2, 1'b1, Top - 3, 1, 1'b1, 1'b1);
    wrap_case("fill 2^64 - 6 after a record ahead at 1", 3, 1'b0, 1, Top - 5, 1'b1, 1'b0);
    wrap_case("fill 1 after a record ahead at 2^63 + 1", 0, 1'b0, Half + 1, 1, 1'b1, 1'b1);
    wrap_case("fill 2^63 + 2 after a record ahead at 1", 1, 1'b1, 1, Half + 2, 1'b1, 1'b0);
  endtask

  // stimulus
  function automatic logic [SeqW-1:0] pick_seq();
    logic [31:0] high;
    logic [31:0] low;
    case ($urandom_range(0, 5))
      0: high = 32'h7FFF_FFFF;
      1: high = 32'h8000_0000;
      2: high = 32'hFFFF_FFFF;
      default: high = 32'($urandom_range(0, 2));
    endcase
    case ($urandom_range(0, 3))
      0: low = 32'hFFFF_FFFF;
      1: low = 32'hFFFF_FFFE;
      default: low = 32'($urandom_range(0, 5));
    endcase
    return {high, low};
  endfunction

  int seed;
  int cycles;
  logic [31:0] ignored;
  int directed[5];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n = 1'b0;
    trig = '0;
    clear = '0;
    reg_req = '0;
    model_on = 1'b0;
    host_clear_pending = 1'b0;
    errors = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < UsedContracts; c++) begin
      reg_access(1'b1, 14'h100 + 14'(c * 32), BaseId + 32'(c), ignored);
      reg_access(1'b1, 14'h104 + 14'(c * 32), 32'd1, ignored);
    end
    repeat (Stages + 2) @(negedge clk);

    model_book = '0;
    foreach (model_known[c, s]) model_known[c][s] = 1'b0;
    foreach (pipe[s]) pipe[s] = '{default: 0};
    foreach (clear_pipe[s]) clear_pipe[s] = '0;
    expect_upd = '0;
    expect_trig = '0;
    last_wrote = 1'b0;
    model_on = 1'b1;

    wrap_cases();
    directed = '{fills_applied, fills_refused, forwarded_fills, clear_drops, wrapped_fills};

    fork
      begin
        for (int n = 0; n < cycles; n++) begin
          @(negedge clk);
          trig = '0;
          clear = '0;
          if ($urandom_range(0, 9) < 8) begin
            trig.valid = 1'b1;
            trig.kind = ($urandom_range(0, 19) == 0) ? KindCash : KindFutures;
            trig.port = PortW'(FutPort);
            trig.frame_id = FrameIdW'($urandom);
            trig.stamp.ns = $urandom;
            trig.stamp.sec = 48'($urandom);
            trig.inst_id = ($urandom_range(0, 29) == 0) ? 32'd999 :
                BaseId + 32'($urandom_range(0, UsedContracts - 1));
            trig.side = ($urandom_range(0, 29) == 0) ? 8'd5 : 8'($urandom_range(0, 1));
            trig.price = PriceW'($urandom_range(0, 2000)) - PriceW'(1000);
            trig.size = SizeW'($urandom_range(0, 3));
            trig.fill = $urandom_range(0, 1);
            trig.seq = pick_seq();
            trig.load_count = LoadCountW'($urandom_range(0, 7) == 0);
          end
          if ($urandom_range(0, 199) == 0) begin
            clear[$urandom_range(0, UsedContracts - 1)] = 1'b1;
          end
        end
        @(negedge clk);
        trig  = '0;
        clear = '0;
      end
      begin
        while (1) begin
          repeat ($urandom_range(100, 400)) @(negedge clk);
          host_clear_contract = $urandom_range(0, UsedContracts - 1);
          host_clear_pending = 1'b1;
          reg_access(1'b1, 14'h118 + 14'(host_clear_contract * 32), 32'd1, ignored);
          host_clear_pending = 1'b0;
        end
      end
    join_any
    disable fork;
    reg_req = '0;
    host_clear_pending = 1'b0;
    repeat (Stages + 4) @(negedge clk);

    check_count("UPDATES", RegUpdates, updates);
    check_count("MISSES", RegMisses, misses);
    check_count("BAD_SIDE", RegBadSide, bad_sides);
    check_count("CLEAR_DROPS", RegClearDrops, clear_drops);
    check_count("FILLS_APPLIED", RegFillsApplied, fills_applied);
    check_count("FILLS_REFUSED", RegFillsRefused, fills_refused);
    $display("fill records on a side written by the record before: %0d", forwarded_fills);
    $display("fill records decided otherwise than by the integer order: %0d", wrapped_fills);

    // the random run must reach every rule it checks
    if (fills_applied == directed[0] || fills_refused == directed[1] || forwarded_fills == directed[2] ||
        clear_drops == directed[3] || wrapped_fills == directed[4]) begin
      errors++;
      $display("ERROR run too short to apply, refuse, forward, wrap and drop fill records");
    end

    if (errors == 0) $display("TEST fut_book PASSED");
    else $error("TEST fut_book FAILED with %0d errors", errors);
    $finish;
  end

endmodule
