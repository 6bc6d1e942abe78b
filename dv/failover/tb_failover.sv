`timescale 1ns / 1ps

module tb;
  import lpt_pkg::*;

  localparam logic [13:0] RegControl = 14'h000;
  localparam logic [13:0] RegStatus = 14'h004;
  localparam logic [13:0] RegCommand = 14'h008;
  localparam logic [13:0] RegFailovers0 = 14'h010;
  localparam logic [13:0] RegFailovers1 = 14'h014;
  localparam logic [13:0] RegDown0 = 14'h018;
  localparam logic [13:0] RegDown1 = 14'h01C;
  localparam logic [13:0] RegSwitches = 14'h020;
  localparam logic [13:0] RegRefused = 14'h024;
  localparam logic [13:0] RegDropped = 14'h028;

  localparam int OpStandby = 1;
  localparam int OpSwitch = 2;
  localparam int OpHaltClear = 3;

  localparam int ReasonNotStandby = 1;
  localparam int ReasonNotDown = 2;
  localparam int ReasonLinkDown = 3;
  localparam int ReasonNoActive = 4;
  localparam int ReasonFailure = 5;

  localparam int Down = 0;
  localparam int Standby = 1;
  localparam int Active = 2;

  localparam int WatchdogCycles = 200000;

  logic clk;
  logic rst_ni;
  sess_fail_t [NumSessions-1:0] fail;
  logic link_up;
  fo_state_t fo;
  event_t event_out;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  lpt_failover #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) dut (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .fail_i   (fail),
      .link_up_i(link_up),
      .fo_o     (fo),
      .event_o  (event_out),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp)
  );

  initial begin
    clk = 0;
    forever #1.28 clk = ~clk;
  end

  // cycle x starts at its rising edge, inputs change 0.3 ns and outputs are read 1 ns after it
  int cyc;
  int errors;
  int test_errors;
  string test_name;
  fo_state_t fo_seen[int];
  event_t events_seen[int];
  bit in_reset_seen[int];

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cyc);
      $finish;
    end
  end

  always @(posedge clk) begin
    #1.0;
    fo_seen[cyc] = fo;
    events_seen[cyc] = event_out;
    in_reset_seen[cyc] = !rst_ni;
  end

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      test_errors++;
      $error("[%0d] %s: %s", cyc, test_name, message);
    end
  endfunction

  task automatic next_cycle(int count = 1);
    repeat (count) @(posedge clk);
    #0.3;
  endtask

  // drive a failure of one session in cycle at, for one cycle
  task automatic fail_at(int session, int cause, int at);
    fork
      begin
        while (cyc < at) next_cycle();
        fail[session].valid = 1'b1;
        fail[session].cause = fail_cause_e'(cause);
        next_cycle();
        fail[session] = '0;
      end
    join_none
  endtask

  // a register access first presented in the current cycle r, acknowledged in r + 1
  task automatic reg_access(bit write, logic [13:0] addr, logic [31:0] wdata, logic [3:0] wstrb,
                            output logic [31:0] rdata, output bit err, output int ack_cycle);
    int first = cyc;
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: wstrb};
    forever begin
      @(posedge clk);
      #1.0;
      if (reg_rsp.ack) break;
      if (cyc > first + 20) begin
        check(0, $sformatf("access to %03x never acknowledged", addr));
        break;
      end
    end
    ack_cycle = cyc;
    check(ack_cycle == first + 1, $sformatf("access to %03x acknowledged in %0d, first seen %0d",
                                            addr, ack_cycle, first));
    rdata = reg_rsp.rdata;
    err = reg_rsp.err;
    @(posedge clk);
    #0.3;
    reg_req = '0;
  endtask

  task automatic reg_write(logic [13:0] addr, logic [31:0] wdata, output int ack_cycle);
    logic [31:0] rdata;
    bit err;
    reg_access(1, addr, wdata, 4'hF, rdata, err, ack_cycle);
    check(!err, $sformatf("write to %03x answered err", addr));
  endtask

  task automatic reg_read(logic [13:0] addr, output logic [31:0] rdata);
    bit err;
    int ack_cycle;
    reg_access(0, addr, 0, 0, rdata, err, ack_cycle);
    check(!err, $sformatf("read of %03x answered err", addr));
  endtask

  task automatic expect_reg(logic [13:0] addr, logic [31:0] expected);
    logic [31:0] value;
    reg_read(addr, value);
    check(value === expected, $sformatf("register %03x reads %08x, expected %08x", addr, value,
                                        expected));
  endtask

  // the command's effect cycle m is the cycle after its acknowledge
  task automatic command(int op, int session, output int effect);
    int ack_cycle;
    reg_write(RegCommand, {27'd0, 1'(session), 2'd0, 2'(op)}, ack_cycle);
    effect = ack_cycle + 1;
  endtask

  task automatic enable_failover(bit on);
    int ack_cycle;
    reg_write(RegControl, {31'd0, on}, ack_cycle);
  endtask

  function automatic logic [31:0] status_word(int state0, int state1, bit active, bit halt,
                                              int cause0, int cause1, bit link);
    return {15'd0, link, 1'b0, 3'(cause1), 1'b0, 3'(cause0), 2'd0, halt, active, 2'(state1),
            2'(state0)};
  endfunction

  function automatic logic [47:0] down_data(int session, int cause, int state);
    return 48'({2'(state), 1'b0, 3'(cause), 3'd0, 1'(session)});
  endfunction

  function automatic logic [47:0] pair_data(int from, int to);
    return 48'({1'(to), 3'd0, 1'(from)});
  endfunction

  function automatic logic [47:0] refused_data(int op, int session, int state, int reason);
    return 48'({4'(reason), 2'd0, 2'(state), 3'd0, 1'(session), 2'd0, 2'(op)});
  endfunction

  // an event expected in exactly cycle at
  function automatic void expect_event(int at, logic [7:0] code, logic [47:0] data);
    event_t seen;
    if (!events_seen.exists(at)) begin
      check(0, $sformatf("no sample of event_o in cycle %0d", at));
      return;
    end
    seen = events_seen[at];
    check(seen.valid === 1'b1 && seen.code === code && seen.source === 8'(EvSrcFailover) &&
          seen.data === data,
          $sformatf("event in %0d: valid %b code %02x source %0d data %012x, expected %02x %012x",
                    at, seen.valid, seen.code, seen.source, seen.data, code, data));
  endfunction

  function automatic void expect_no_event(int first, int last);
    for (int x = first; x <= last; x++)
      if (events_seen.exists(x))
        check(events_seen[x].valid !== 1'b1, $sformatf("unexpected event %02x data %012x in %0d",
                                                       events_seen[x].code, events_seen[x].data, x));
  endfunction

  function automatic fo_state_t fo_value(bit enable, bit active, bit halt, logic [1:0] fail_bits,
                                         logic [1:0] down_bits);
    fo_state_t value;
    value.enable = enable;
    value.active = active;
    value.halt = halt;
    value.fail = fail_bits;
    value.down = down_bits;
    return value;
  endfunction

  function automatic void expect_fo(int at, fo_state_t expected);
    check(fo_seen.exists(at) && fo_seen[at] === expected,
          $sformatf("fo_o in %0d is %b, expected %b", at, fo_seen[at], expected));
  endfunction

  task automatic do_reset();
    fail = '0;
    reg_req = '0;
    rst_ni = 1'b0;
    next_cycle(3);
    rst_ni = 1'b1;
    next_cycle(2);
  endtask

  task automatic settle(int cycles = 12);
    next_cycle(cycles);
  endtask

  // session 1 active and session 0 standby, failover enabled, link up
  task automatic make_one_active();
    int effect;
    command(OpStandby, 1, effect);
    command(OpSwitch, 1, effect);
    settle();
  endtask

  `include "tests_failover.svh"

  initial begin
    int passed;
    int failed;
    string only;
    passed = 0;
    failed = 0;
    rst_ni = 1'b1;
    fail = '0;
    link_up = 1'b1;
    reg_req = '0;
    cyc = 0;
    #0.5 rst_ni = 1'b0;
    if (!$value$plusargs("test=%s", only)) only = "";
    foreach (TestNames[i]) begin
      if (only != "" && only != TestNames[i]) continue;
      test_name = TestNames[i];
      test_errors = 0;
      link_up = 1'b1;
      do_reset();
      run_test(TestNames[i]);
      settle();
      if (test_errors == 0) begin
        passed++;
        $display("TEST %s PASSED", test_name);
      end else begin
        failed++;
        $display("TEST %s FAILED (%0d errors)", test_name, test_errors);
      end
    end
    $display("failover: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("failover testbench failed");
    $finish;
  end

endmodule
