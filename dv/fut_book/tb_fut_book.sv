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
  int errors;
  bit model_on;
  bit host_clear_pending;
  int host_clear_contract;

  function automatic bit fill_newer(int contract, bit ask, trig_t rec);
    if (!model_known[contract][ask]) return 1'b1;
    if (model_load[contract][ask] != rec.load_count) return 1'b1;
    return rec.seq > model_seq[contract][ask];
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

  // stimulus
  function automatic logic [SeqW-1:0] pick_seq();
    logic [31:0] high;
    logic [31:0] low;
    high = 32'($urandom_range(0, 2));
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

    // the run must reach every rule it checks
    if (fills_applied == 0 || fills_refused == 0 || forwarded_fills == 0 || clear_drops == 0) begin
      errors++;
      $display("ERROR run too short to apply, refuse, forward and drop fill records");
    end

    if (errors == 0) $display("TEST fut_book PASSED");
    else $error("TEST fut_book FAILED with %0d errors", errors);
    $finish;
  end

endmodule
