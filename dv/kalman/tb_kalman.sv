`timescale 1ns / 1ps

module tb;
  import lpt_pkg::*;

  localparam int NumContracts = 8;
  localparam int UpdateCycles = 48;
  localparam int NumWords = 15;
  localparam int WatchdogCycles = 2_000_000;

  localparam logic [13:0] RegCmd = 14'h000;
  localparam logic [13:0] RegFreeze = 14'h004;
  localparam logic [13:0] RegUpdates = 14'h024;
  localparam logic [13:0] RegCancelled = 14'h028;
  localparam logic [13:0] RegStage = 14'h040;
  localparam logic [13:0] RegCapture = 14'h080;
  localparam logic [13:0] RegContract = 14'h200;
  localparam logic [13:0] OffBasisLo = 14'h00;
  localparam logic [13:0] OffBasisHi = 14'h04;
  localparam logic [13:0] OffObsStatus = 14'h08;
  localparam logic [13:0] OffQLevel = 14'h28;
  localparam logic [13:0] OffQDrift = 14'h2C;
  localparam logic [13:0] OffRObs = 14'h30;
  localparam logic [13:0] OffInterval = 14'h34;
  localparam logic [13:0] OffInnovationLo = 14'h38;
  localparam logic [13:0] OffInnovationHi = 14'h3C;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  obs_t obs = '0;
  vbus_t [NumPorts-1:0] vbus = '0;
  vsb_t [NumPorts-1:0] vsb = '0;
  logic [MaxContracts-1:0][FixW-1:0] basis;
  reg_req_t req = '0;
  reg_rsp_t rsp;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  longint ack_cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  lpt_kalman #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .obs_i    (obs),
      .vbus_i   (vbus),
      .vsb_i    (vsb),
      .basis_o  (basis),
      .reg_req_i(req),
      .reg_rsp_o(rsp)
  );

  task automatic next_cycle();
    @(posedge clk);
    #0.1;
  endtask

  task automatic wait_until(longint target);
    while (cycle < target) next_cycle();
  endtask

  task automatic reg_access(input logic write, input logic [13:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hF};
    do next_cycle(); while (!rsp.ack);
    ack_cycle = cycle;
    rdata = rsp.rdata;
    if (rsp.err) begin
      $error("register access to %h refused", addr);
      errors++;
    end
    next_cycle();
    req = '0;
  endtask

  task automatic reg_write(input logic [13:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [13:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  function automatic logic [13:0] contract_reg(int c, logic [13:0] offset);
    return RegContract + 14'(c * 'h40) + offset;
  endfunction

  task automatic check(string what, int c, logic [127:0] seen, logic [127:0] expected);
    checks++;
    if (seen !== expected) begin
      $error("contract %0d %s: expected %h, seen %h", c, what, expected, seen);
      errors++;
    end
  endtask

  // expected values of one update or initialization
  typedef struct {
    logic [63:0] basis;
    logic [31:0] interval;
    logic [63:0] innovation;
    logic [31:0] words[NumWords];
  } expect_t;

  function automatic expect_t read_expect(int fd);
    expect_t e;
    string   verb;
    void'($fscanf(fd, "%s", verb));
    if (verb != "expect") $fatal(1, "vector file: expect line missing");
    void'($fscanf(fd, "%h %h %h", e.basis, e.interval, e.innovation));
    for (int w = 0; w < NumWords; w++) void'($fscanf(fd, "%h", e.words[w]));
    return e;
  endfunction

  task automatic check_state(int c, expect_t e, bit after_update);
    logic [31:0] low;
    logic [31:0] high;
    reg_write(RegCmd, {22'h0, 2'd2, 5'h0, 3'(c)});
    for (int w = 0; w < NumWords; w++) begin
      reg_read(RegCapture + 14'(4 * w), low);
      check($sformatf("capture word %0d", w), c, 128'(low), 128'(e.words[w]));
    end
    reg_read(contract_reg(c, OffBasisLo), low);
    reg_read(contract_reg(c, OffBasisHi), high);
    check("BASIS", c, 128'({high, low}), 128'(e.basis));
    check("basis_o", c, 128'(basis[c]), 128'(e.basis));
    if (after_update) begin
      reg_read(contract_reg(c, OffInterval), low);
      check("INTERVAL", c, 128'(low), 128'(e.interval));
      reg_read(contract_reg(c, OffInnovationLo), low);
      reg_read(contract_reg(c, OffInnovationHi), high);
      check("INNOVATION", c, 128'({high, low}), 128'(e.innovation));
    end
  endtask

  task automatic drive_obs(int c, logic [63:0] value, logic [47:0] sec, logic [31:0] ns);
    obs = '{
        valid: 1'b1,
        contract: 3'(c),
        value: value,
        stamp: '{sec: sec, ns: ns},
        frame_id: '0,
        wait_set: '0
    };
    next_cycle();
    obs = '0;
  endtask

  // the snapshot changes exactly at the end of the update
  task automatic check_publication(int c, longint start, logic [63:0] old_basis,
                                   logic [63:0] new_basis);
    wait_until(start + UpdateCycles - 1);
    check("snapshot before the write", c, 128'(basis[c]), 128'(old_basis));
    next_cycle();
    check("snapshot after the write", c, 128'(basis[c]), 128'(new_basis));
  endtask

  task automatic stage(int fd, int c, output expect_t e);
    logic [31:0] word;
    for (int w = 0; w < NumWords; w++) begin
      void'($fscanf(fd, "%h", word));
      reg_write(RegStage + 14'(4 * w), word);
    end
    e = read_expect(fd);
  endtask

  initial begin
    int fd;
    string vectors;
    string verb;
    int c;
    int count;
    int updates;
    int cancelled;
    logic [63:0] value;
    logic [47:0] sec;
    logic [31:0] ns;
    logic [31:0] word;
    logic [31:0] params[3];
    logic [63:0] shown[NumContracts];
    expect_t e;
    expect_t burst_expect[NumContracts];
    expect_t last[NumContracts];
    int frozen;
    bit froze;
    int observations;
    int burst_contract[NumContracts];
    int order[$];
    longint x;
    longint start;

    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors file");
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vectors);
    updates = 0;
    cancelled = 0;
    observations = 0;
    froze = 0;
    for (int k = 0; k < NumContracts; k++) shown[k] = '0;

    repeat (3) next_cycle();
    rst_ni = 1'b1;
    repeat (2) next_cycle();

    forever begin
      void'($fscanf(fd, "%s", verb));
      if (verb == "end") break;
      void'($fscanf(fd, "%d", c));
      if (verb == "param") begin
        for (int k = 0; k < 3; k++) void'($fscanf(fd, "%h", params[k]));
        reg_write(contract_reg(c, OffQLevel), params[0]);
        reg_write(contract_reg(c, OffQDrift), params[1]);
        reg_write(contract_reg(c, OffRObs), params[2]);
      end else if (verb == "init") begin
        stage(fd, c, e);
        reg_write(RegCmd, {22'h0, 2'd1, 5'h0, 3'(c)});
        check_state(c, e, 1'b0);
        shown[c] = e.basis;
        last[c]  = e;
      end else if (verb == "obs") begin
        void'($fscanf(fd, "%h %h %h", value, sec, ns));
        e = read_expect(fd);
        x = cycle;
        drive_obs(c, value, sec, ns);
        observations++;
        if (observations % 5 == 2) begin
          // a freeze during the update lets it complete
          wait_until(x + 6);
          reg_write(RegFreeze, 32'(1) << c);
          froze = 1;
        end
        if (observations % 4 == 0) begin
          // a capture during the update returns the state before it, also when read after the write
          wait_until(x + 12);
          reg_write(RegCmd, {22'h0, 2'd2, 5'h0, 3'(c)});
          for (int w = 0; w < NumWords; w++) begin
            reg_read(RegCapture + 14'(4 * w), word);
            check($sformatf("capture during the update, word %0d", w), c, 128'(word),
                  128'(last[c].words[w]));
          end
        end
        check_publication(c, x + 1, shown[c], e.basis);
        if (froze) begin
          reg_write(RegFreeze, '0);
          froze = 0;
        end
        shown[c] = e.basis;
        last[c]  = e;
        updates++;
        check_state(c, e, 1'b1);
      end else if (verb == "burst") begin
        count = c;
        order.delete();
        x = cycle;
        for (int k = 0; k < count; k++) begin
          void'($fscanf(fd, "%s %d %h %h %h", verb, burst_contract[k], value, sec, ns));
          burst_expect[burst_contract[k]] = read_expect(fd);
          drive_obs(burst_contract[k], value, sec, ns);
        end
        // round-robin from the contract after the first one started
        order.push_back(burst_contract[0]);
        for (int offset = 1; offset < NumContracts; offset++) begin
          for (int k = 1; k < count; k++) begin
            if (burst_contract[k] == (burst_contract[0] + offset) % NumContracts) begin
              order.push_back(burst_contract[k]);
            end
          end
        end
        // the last one is frozen after it became ready, and waits in its ready slot
        frozen = order[order.size()-1];
        reg_write(RegFreeze, 32'(1) << frozen);
        for (int k = 0; k < order.size() - 1; k++) begin
          start = x + 1 + longint'(k) * UpdateCycles;
          check_publication(order[k], start, shown[order[k]], burst_expect[order[k]].basis);
          shown[order[k]] = burst_expect[order[k]].basis;
          updates++;
        end
        wait_until(x + 1 + longint'(order.size()) * UpdateCycles);
        check("snapshot while frozen", frozen, 128'(basis[frozen]), 128'(shown[frozen]));
        reg_read(contract_reg(frozen, OffObsStatus), word);
        check("ready slot while frozen", frozen, 128'(word[1]), 128'(1));
        reg_write(RegFreeze, '0);
        check_publication(frozen, ack_cycle + 1, shown[frozen], burst_expect[frozen].basis);
        shown[frozen] = burst_expect[frozen].basis;
        reg_read(contract_reg(frozen, OffObsStatus), word);
        check("ready slot after the update", frozen, 128'(word[1]), 128'(0));
        updates++;
        foreach (order[k]) begin
          last[order[k]] = burst_expect[order[k]];
          check_state(order[k], burst_expect[order[k]], 1'b1);
        end
      end else if (verb == "obs_cancel") begin
        void'($fscanf(fd, "%h %h %h", value, sec, ns));
        void'($fscanf(fd, "%s %d", verb, c));
        stage(fd, c, e);
        x = cycle;
        drive_obs(c, value, sec, ns);
        wait_until(x + 20);
        reg_write(RegCmd, {22'h0, 2'd1, 5'h0, 3'(c)});
        cancelled++;
        wait_until(x + 1 + UpdateCycles + 2);
        check("snapshot after a cancelled update", c, 128'(basis[c]), 128'(e.basis));
        shown[c] = e.basis;
        last[c]  = e;
        check_state(c, e, 1'b0);
      end else begin
        $fatal(1, "vector file: unknown line %s", verb);
      end
    end

    reg_read(RegUpdates, word);
    check("UPDATES", 0, 128'(word), 128'(updates));
    reg_read(RegCancelled, word);
    check("CANCELLED", 0, 128'(word), 128'(cancelled));

    // reset in mid-update, then an access in the first cycle after it
    x = cycle;
    drive_obs(1, 64'h0000_0000_0012_3456, 48'd1_700_000_500, 32'd5);
    wait_until(x + 25);
    rst_ni = 1'b0;
    next_cycle();
    next_cycle();
    rst_ni = 1'b1;
    reg_read(RegUpdates, word);
    check("UPDATES after reset", 0, 128'(word), 128'(0));
    for (int k = 0; k < NumContracts; k++) begin
      check("snapshot after reset", k, 128'(basis[k]), 128'(0));
    end
    wait_until(x + 2 * UpdateCycles);
    for (int k = 0; k < NumContracts; k++) begin
      check("snapshot after the abandoned update", k, 128'(basis[k]), 128'(0));
    end
    e.basis = '0;
    e.interval = '0;
    e.innovation = 64'h0000_0012_3456_0000;
    for (int w = 0; w < NumWords; w++) e.words[w] = '0;
    x = cycle;
    drive_obs(1, 64'h0000_0000_0012_3456, 48'd1_700_000_600, 32'd5);
    check_publication(1, x + 1, '0, '0);
    check_state(1, e, 1'b1);
    reg_read(RegUpdates, word);
    check("UPDATES after the reset", 0, 128'(word), 128'(1));

    if (errors == 0 && checks > 0) begin
      $display("TEST kalman PASSED (%0d checks, %0d updates)", checks, updates);
    end else begin
      $error("TEST kalman FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
