module tb_session_fail;
  import lpt_pkg::*;

  localparam logic [13:0] RegControl = 14'h004;
  localparam logic [13:0] RegStatus = 14'h008;
  localparam logic [13:0] RegRcvPtr = 14'h018;
  localparam logic [13:0] RegTimeout = 14'h040;
  localparam logic [31:0] ControlEnable = 32'h1;
  localparam logic [7:0] FlagFin = 8'h01;
  localparam logic [7:0] FlagRst = 8'h04;
  localparam logic [3:0] CauseTimeout = 4'd8;
  localparam logic [3:0] CauseLink = 4'd9;

  logic clk;
  logic rst_n;
  seg_hdr_t segment;
  vbus_t vbus;
  vflag_t lost;
  logic [3:0] lost_cause;
  logic link_up;
  reg_req_t [1:0] reg_req;
  reg_rsp_t [1:0] reg_rsp;
  sess_cfg_t [1:0] session;
  logic [1:0][31:0] rcv_ptr;
  logic [1:0] halt;
  sess_fail_t [1:0] fail;
  vflag_t [1:0] drop;
  seg_rpt_t [1:0] seg_rpt;
  event_t [1:0] event_rec;

  // both sessions see the same inputs, so session 0 shows what the link does not change
  for (genvar index = 0; index < 2; index++) begin : gen_session
    lpt_tcp_session #(
        .Session(index)
    ) u_dut (
        .clk         (clk),
        .rst_ni      (rst_n),
        .segment_i   (segment),
        .vbus_i      (vbus),
        .lost_i      (lost),
        .lost_cause_i(lost_cause),
        .link_up_i   (link_up),
        .session_o   (session[index]),
        .rcv_ptr_o   (rcv_ptr[index]),
        .halt_o      (halt[index]),
        .fail_o      (fail[index]),
        .drop_o      (drop[index]),
        .seg_rpt_o   (seg_rpt[index]),
        .event_o     (event_rec[index]),
        .reg_req_i   (reg_req[index]),
        .reg_rsp_o   (reg_rsp[index])
    );
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  int checks;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // expected failure of each session: its cycle and cause, -1 for none
  int fail_cycle[2];
  fail_cause_e fail_expect[2];
  int halt_cycle[2];
  int failures_seen[2];
  int halt_events[2];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < 2; index++) begin
        check(fail[index].valid == (cycle == fail_cycle[index]), $sformatf(
              "session %0d fail_o valid %0b, expected in cycle %0d",
              index,
              fail[index].valid,
              fail_cycle[index]
              ));
        if (fail[index].valid) begin
          failures_seen[index]++;
          check(fail[index].cause == fail_expect[index], $sformatf(
                "session %0d cause %0d, expected %0d", index, fail[index].cause, fail_expect[index]
                ));
        end else begin
          check(fail[index].cause == FailNone, "cause FailNone without valid");
        end
        if (halt_cycle[index] >= 0) begin
          check(halt[index] == (cycle >= halt_cycle[index]), $sformatf(
                "session %0d halt_o %0b, expected from cycle %0d",
                index,
                halt[index],
                halt_cycle[index]
                ));
        end
        if (event_rec[index].valid && event_rec[index].code == EvSessionHalt) begin
          halt_events[index]++;
          check(event_rec[index].source == 8'(index == 0 ? EvSrcSession : EvSrcSession1),
                "event source of the session");
        end
      end
    end
  end

  // register bus of both sessions together, acknowledged in the cycle after the request;
  // returns the acknowledge cycle
  task automatic reg_write(input bit [1:0] which, input logic [13:0] addr, input logic [31:0] wdata,
                           output int ack_cycle);
    @(negedge clk);
    for (int index = 0; index < 2; index++) begin
      if (which[index])
        reg_req[index] = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: wdata, wstrb: 4'hF};
    end
    @(negedge clk);
    check(reg_rsp[0].ack || !which[0], "session 0 acknowledge");
    check(reg_rsp[1].ack || !which[1], "session 1 acknowledge");
    ack_cycle = cycle;
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic reg_read(input int index, input logic [13:0] addr, output logic [31:0] rdata,
                          output bit err);
    @(negedge clk);
    reg_req[index] = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0, wstrb: 4'h0};
    @(negedge clk);
    check(reg_rsp[index].ack, "read acknowledge");
    rdata = reg_rsp[index].rdata;
    err   = reg_rsp[index].err;
    @(negedge clk);
    reg_req = '0;
  endtask

  // a segment header in cycle h, and its verdict in v = h + 6; returns v
  logic [FrameIdW-1:0] frame_id;
  logic [31:0] seq;

  task automatic send_segment(input logic [7:0] flags, input bit in_order, input bit good,
                              input fail_cause_e cause, output int verdict_cycle);
    frame_id = frame_id + 1'b1;
    @(negedge clk);
    segment = '0;
    segment.valid = 1'b1;
    segment.in_order = in_order;
    segment.halted = session[0].halted;
    segment.frame_id = frame_id;
    segment.seq = in_order ? session[0].expected : session[0].expected + 32'd1000;
    segment.flags = flags;
    segment.length = 16'd0;
    @(negedge clk);
    segment = '0;
    repeat (4) @(negedge clk);
    vbus.done = 1'b1;
    vbus.done_id = frame_id;
    vbus.good = good;
    verdict_cycle = cycle;
    if (cause != FailNone) begin
      for (int index = 0; index < 2; index++) begin
        fail_cycle[index]  = cycle + 1;
        fail_expect[index] = cause;
        halt_cycle[index]  = cycle + 1;
      end
    end
    @(negedge clk);
    vbus = '0;
  endtask

  task automatic expect_none(int index);
    fail_cycle[index] = -1;
  endtask

  task automatic clear_halt(input bit [1:0] which, input bit enable);
    int ack;
    for (int index = 0; index < 2; index++) begin
      if (which[index]) halt_cycle[index] = -1;
    end
    reg_write(which, RegControl, {30'd0, 1'b1, enable}, ack);
    @(negedge clk);
    for (int index = 0; index < 2; index++) begin
      if (which[index]) check(!halt[index], "halt cleared by the host");
    end
  endtask

  initial begin
    int ack;
    int verdict;
    int timeout;
    int seed;
    int loss;
    logic [31:0] rdata;
    bit err;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    frame_id = '0;
    segment = '0;
    vbus = '0;
    lost = '0;
    lost_cause = '0;
    link_up = 1'b1;
    reg_req = '0;
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index]  = -1;
      halt_cycle[index]  = -1;
      fail_expect[index] = FailNone;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // TIMEOUT reads back, and the timer does not run while the session is disabled
    reg_read(0, RegTimeout, rdata, err);
    check(!err && rdata == 0, "TIMEOUT reads 0 after reset");
    reg_write(2'b11, RegTimeout, 32'd20, ack);
    reg_read(1, RegTimeout, rdata, err);
    check(!err && rdata == 32'd20, "TIMEOUT reads back");
    halt_cycle[0] = 1 << 30;
    halt_cycle[1] = 1 << 30;
    repeat (60) @(negedge clk);

    // enabling restarts the timer: halt and failure in r + T + 1
    timeout = $urandom_range(5, 40);
    reg_write(2'b11, RegTimeout, 32'(timeout), ack);
    reg_write(2'b11, RegControl, ControlEnable, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index]  = ack + timeout + 1;
      fail_expect[index] = FailTimeout;
      halt_cycle[index]  = ack + timeout + 1;
    end
    repeat (timeout + 10) @(negedge clk);
    check(failures_seen[0] == 1 && failures_seen[1] == 1, "one timeout failure each");
    check(halt_events[0] == 1 && halt_events[1] == 1, "one halt event each");

    // a good segment restarts the timer, a bad one does not
    clear_halt(2'b11, 1'b1);
    reg_write(2'b11, RegTimeout, 32'd30, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = -1;
      halt_cycle[index] = 1 << 30;
    end
    send_segment(8'h10, 1'b1, 1'b1, FailNone, verdict);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = verdict + 30 + 1;
      halt_cycle[index] = verdict + 30 + 1;
    end
    repeat (10) @(negedge clk);
    send_segment(8'h10, 1'b1, 1'b0, FailNone, ack);
    repeat (30) @(negedge clk);
    check(failures_seen[0] == 2, "restart by the good segment only");

    // a write of TIMEOUT restarts with its own value, and 0 turns the timer off
    clear_halt(2'b11, 1'b1);
    reg_write(2'b11, RegTimeout, 32'd12, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = ack + 12 + 1;
      halt_cycle[index] = ack + 12 + 1;
    end
    repeat (8) @(negedge clk);
    reg_write(2'b11, RegTimeout, 32'd0, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = -1;
      halt_cycle[index] = 1 << 30;
    end
    repeat (100) @(negedge clk);

    // the timer is held while halted, so a good segment in the halt starts no second expiry
    reg_write(2'b11, RegTimeout, 32'd6, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = ack + 7;
      halt_cycle[index] = ack + 7;
    end
    repeat (10) @(negedge clk);
    for (int index = 0; index < 2; index++) fail_cycle[index] = -1;
    send_segment(8'h10, 1'b1, 1'b1, FailNone, verdict);
    repeat (40) @(negedge clk);
    check(halt_events[0] == 3 && halt_events[1] == 3, "no expiry while halted");

    // after a clear the timer expires T cycles after the clear's acknowledge
    for (int index = 0; index < 2; index++) halt_cycle[index] = -1;
    reg_write(2'b11, RegControl, 32'h3, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = ack + 7;
      halt_cycle[index] = ack + 7;
    end
    repeat (40) @(negedge clk);
    check(halt_events[0] == 4 && halt_events[1] == 4, "one expiry after the clear");
    for (int index = 0; index < 2; index++) fail_cycle[index] = -1;

    // release causes keep their halt cycle v + 1 and name their cause
    reg_write(2'b11, RegTimeout, 32'd0, ack);
    reg_write(2'b11, RegRcvPtr, 32'h1000, ack);
    clear_halt(2'b11, 1'b1);
    for (int code = 1; code <= 3; code++) begin
      fail_cause_e cause;
      cause = fail_cause_e'(code);
      if (cause == FailReset) send_segment(FlagRst, 1'b1, 1'b1, cause, verdict);
      else if (cause == FailClose) send_segment(FlagFin, 1'b1, 1'b1, cause, verdict);
      else send_segment(8'h10, 1'b0, 1'b1, cause, verdict);
      repeat (4) @(negedge clk);
      check(failures_seen[0] == 4 + code, "release cause failed at v + 1");
      reg_write(2'b11, RegRcvPtr, 32'h1000, ack);
      clear_halt(2'b11, 1'b1);
      for (int index = 0; index < 2; index++) fail_cycle[index] = -1;
    end

    // a lost response without a segment fails in p + 1, and never while disabled
    @(negedge clk);
    lost.valid = 1'b1;
    lost.frame_id = 4'd9;
    lost_cause = 4'd7;
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index]  = cycle + 1;
      fail_expect[index] = FailLost;
      halt_cycle[index]  = cycle + 1;
    end
    @(negedge clk);
    lost = '0;
    repeat (4) @(negedge clk);
    clear_halt(2'b11, 1'b0);
    @(negedge clk);
    lost.valid = 1'b1;
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = -1;
      halt_cycle[index] = cycle + 1;
    end
    @(negedge clk);
    lost = '0;
    repeat (4) @(negedge clk);
    clear_halt(2'b11, 1'b0);

    // session 1 fails on the link in n + 1, once per outage; session 0 ignores the link
    reg_write(2'b11, RegControl, ControlEnable, ack);
    for (int index = 0; index < 2; index++) halt_cycle[index] = 1 << 30;
    repeat (5) @(negedge clk);
    link_up = 1'b0;
    loss = cycle;
    fail_cycle[1] = loss + 1;
    fail_expect[1] = FailLink;
    halt_cycle[1] = loss + 1;
    repeat (10) @(negedge clk);
    clear_halt(2'b10, 1'b1);
    halt_cycle[1] = 1 << 30;
    repeat (10) @(negedge clk);
    link_up = 1'b1;
    repeat (3) @(negedge clk);
    link_up = 1'b0;
    fail_cycle[1] = cycle + 1;
    halt_cycle[1] = cycle + 1;
    repeat (5) @(negedge clk);

    // enabling while the link is down is a loss in the first enabled cycle
    clear_halt(2'b10, 1'b0);
    reg_write(2'b10, RegControl, ControlEnable, ack);
    fail_cycle[1] = ack + 2;
    halt_cycle[1] = ack + 2;
    repeat (5) @(negedge clk);

    // a timeout and a link loss at one edge report the timeout
    link_up = 1'b1;
    reg_write(2'b10, RegRcvPtr, 32'h1000, ack);
    clear_halt(2'b10, 1'b1);
    reg_write(2'b10, RegTimeout, 32'd10, ack);
    fail_cycle[1]  = ack + 11;
    fail_expect[1] = FailTimeout;
    halt_cycle[1]  = ack + 11;
    while (cycle < ack + 10) @(negedge clk);
    link_up = 1'b0;
    repeat (5) @(negedge clk);
    link_up = 1'b1;

    // reset while the timer runs: no failure after it, and the first access is answered
    clear_halt(2'b11, 1'b1);
    reg_write(2'b11, RegTimeout, 32'd40, ack);
    for (int index = 0; index < 2; index++) begin
      fail_cycle[index] = -1;
      halt_cycle[index] = 1 << 30;
    end
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    reg_req[0] = '{valid: 1'b1, write: 1'b0, addr: RegTimeout, wdata: '0, wstrb: 4'h0};
    @(negedge clk);
    check(reg_rsp[0].ack && !reg_rsp[0].err && reg_rsp[0].rdata == '0,
          "first access after reset answered, TIMEOUT back at 0");
    @(negedge clk);
    reg_req = '0;
    reg_read(0, RegControl, rdata, err);
    check(rdata == '0, "reset disables the session");
    repeat (60) @(negedge clk);

    check(failures_seen[0] == 8, $sformatf("session 0 failures %0d", failures_seen[0]));
    check(failures_seen[1] == 12, $sformatf("session 1 failures %0d", failures_seen[1]));
    $display("session_fail: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST session_fail PASSED");
    else $display("TEST session_fail FAILED");
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $error("watchdog: test did not end");
    $finish;
  end

endmodule
