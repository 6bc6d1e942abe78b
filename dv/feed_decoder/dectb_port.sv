module dectb_port
  import lpt_pkg::*;
  import dectb_pkg::*;
#(
  parameter int unsigned Port = 0
) (
  input  logic   clk,
  input  logic   rst_ni,
  input  pbeat_t pbeat_i,
  input  vbus_t  vbus_i,
  input  vsb_t   vsb_i,
  input  logic   link_up_i,
  input  logic   loaded_i,
  output logic   calibrated_o,
  output int     latency_o,
  output int     errors_o
);

  localparam int MaxReports = 40;
  localparam int Slot = (Port == 0) ? 0 : 1;

  trig_t trig;
  resp_t resp;
  vflag_t bad;
  vflag_t lost;
  logic [3:0] lost_cause;
  logic [7:0] inhibit;
  logic [7:0] fault_pulse;
  event_t event_out;
  reg_req_t req;
  reg_rsp_t rsp;

  lpt_feed_decoder #(
    .Port   (Port),
    .pbeat_t(pbeat_t),
    .trig_t (trig_t),
    .resp_t (resp_t),
    .req_t  (reg_req_t),
    .rsp_t  (reg_rsp_t)
  ) u_dut (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .pbeat_i      (pbeat_i),
    .segment_i    ('0),
    .drop_i       ('0),
    .vbus_i       (vbus_i),
    .vsb_i        (vsb_i),
    .link_up_i    (link_up_i),
    .trig_o       (trig),
    .resp_o       (resp),
    .bad_o        (bad),
    .inhibit_o    (inhibit),
    .fault_pulse_o(fault_pulse),
    .event_o      (event_out),
    .lost_o       (lost),
    .lost_cause_o (lost_cause),
    .reg_req_i    (req),
    .reg_rsp_o    (rsp)
  );

  int cycle = -1;
  int errors = 0;
  stim_op_t queue[$];
  int op_next = 0;
  int op_issue = 0;
  bit op_open = 0;
  bit drop_valid = 0;
  int last_ack = -10;
  bit calibrated = 0;
  bit merged = 0;
  int latency = 0;
  int record_next = 0;
  int event_next = 0;
  int inhibit_next = 0;
  int pulse_next = 0;
  int access_next = 2;
  int resp_next = 0;
  int flag_next = 0;
  int lost_next = 0;
  logic [7:0] inhibit_expected = '0;
  int optional_seen = 0;

  assign calibrated_o = calibrated;
  assign latency_o = latency;
  assign errors_o = errors;

  function automatic void report(string text);
    errors++;
    if (errors <= MaxReports) $display("ERROR port %0d cycle %0d: %s", Port, cycle, text);
  endfunction

  initial begin
    req = '0;
    queue.push_back('{sched: ResetEnd, write: 1'b0, addr: CalibAddr, wdata: '0});
    queue.push_back('{sched: Calibration, write: 1'b0, addr: CalibAddr, wdata: '0});
  end

  // register requests
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (loaded_i && !merged) begin
      foreach (ops[k]) queue.push_back(ops[k]);
      merged = 1;
    end
    if (drop_valid) begin
      req.valid <= 1'b0;
      drop_valid = 0;
    end else if (!op_open && op_next < queue.size() && cycle >= queue[op_next].sched
                 && cycle >= last_ack + 2) begin
      req.valid <= 1'b1;
      req.write <= queue[op_next].write;
      req.addr <= queue[op_next].addr;
      req.wdata <= queue[op_next].wdata;
      req.wstrb <= 4'hF;
      op_open = 1;
      op_issue = cycle;
    end
  end

  // checks
  always @(negedge clk) begin
    if (cycle >= 0) begin
      check_access();
      check_record();
      check_event();
      check_masks();
      check_response();
      check_flag();
      check_lost();
    end
  end

  task automatic check_access();
    exp_access_t want;
    if (rsp.ack !== 1'b0 && rsp.ack !== 1'b1) report("reg_rsp_o.ack unknown");
    if (rsp.ack === 1'b1 && !op_open) report("acknowledge without an open request");
    if (rsp.ack === 1'b1 && op_open) begin
      if (op_next < 2) begin
        if (rsp.err !== 1'b0 || rsp.rdata !== '0)
          report($sformatf("read %0d after reset err %b rdata %h, want 0 0", op_next, rsp.err,
                           rsp.rdata));
        if (op_next == 0 && cycle - op_issue > MaxLatency + PostResetSlack)
          report($sformatf("first read after reset took %0d cycles", cycle - op_issue));
        if (op_next == 1) begin
          latency = cycle - op_issue;
          if (latency > MaxLatency) report($sformatf("calibration read took %0d cycles", latency));
          calibrated = 1;
        end
      end else if (access_next >= accesses[Slot].size()) begin
        report("acknowledge beyond the expected accesses");
      end else begin
        want = accesses[Slot][access_next];
        if (want.index != op_next) report($sformatf("access list out of step at %0d", op_next));
        if (cycle < want.cyc || cycle > want.cyc + want.slack)
          report($sformatf("access %0d (%s %h) acknowledged in cycle %0d, want %0d", op_next,
                           queue[op_next].write ? "write" : "read", queue[op_next].addr, cycle,
                           want.cyc));
        if (rsp.err !== want.err)
          report($sformatf("access %0d (%s %h) err %b, want %b", op_next,
                           queue[op_next].write ? "write" : "read", queue[op_next].addr, rsp.err,
                           want.err));
        if (want.check == 1 && rsp.rdata !== want.rdata)
          report($sformatf("access %0d read %h returned %h, want %h", op_next,
                           queue[op_next].addr, rsp.rdata, want.rdata));
        if (want.check == 2 && rsp.rdata !== want.rdata + optional_seen)
          report($sformatf("access %0d read %h returned %h, want %h", op_next,
                           queue[op_next].addr, rsp.rdata, want.rdata + optional_seen));
        access_next++;
      end
      op_open = 0;
      op_next++;
      drop_valid = 1;
      last_ack = cycle;
    end
    if (op_open && cycle - op_issue > Watchdog) begin
      report($sformatf("access %0d (%h) not acknowledged after %0d cycles", op_next,
                       queue[op_next].addr, Watchdog));
      $error("watchdog");
      $finish;
    end
  endtask

  task automatic check_record();
    exp_record_t want;
    trig_t expected;
    if (trig.valid !== 1'b0 && trig.valid !== 1'b1) report("trig_o.valid unknown");
    if (loaded_i && record_next < records[Slot].size() && records[Slot][record_next].cyc == cycle) begin
      want = records[Slot][record_next];
      record_next++;
      if (trig.valid === 1'b1) begin
        expected = '{valid: 1'b1, kind: want.kind, port: PortW'(Port), channel: want.channel,
                     frame_id: want.frame_id, stamp: want.stamp, inst_id: want.inst_id,
                     price: want.price, size: want.size, side: want.side, fill: want.fill,
                     seq: want.seq, load_count: want.load_count};
        if (trig !== expected)
          report($sformatf("record %p, want %p", trig, expected));
        if (want.optional) optional_seen++;
      end else if (!want.optional) begin
        report($sformatf("record missing, want kind %0d channel %0d id %h price %h", want.kind,
                         want.channel, want.inst_id, want.price));
      end
    end else if (trig.valid === 1'b1) begin
      report($sformatf("unexpected record %p", trig));
    end
  endtask

  task automatic check_event();
    exp_event_t want;
    if (event_out.valid !== 1'b0 && event_out.valid !== 1'b1) report("event_o.valid unknown");
    if (loaded_i && event_next < events[Slot].size() && events[Slot][event_next].cyc == cycle) begin
      want = events[Slot][event_next];
      event_next++;
      if (event_out.valid !== 1'b1 || event_out.code !== want.code ||
          event_out.source !== 8'(EvSrcDecoder + Port) || event_out.data !== want.data)
        report($sformatf("event valid %b code %h source %0d data %h, want code %h data %h",
                         event_out.valid, event_out.code, event_out.source, event_out.data,
                         want.code, want.data));
    end else if (event_out.valid === 1'b1) begin
      report($sformatf("unexpected event code %h data %h", event_out.code, event_out.data));
    end
  endtask

  task automatic check_response();
    if (resp.valid !== 1'b0 && resp.valid !== 1'b1) report("resp_o.valid unknown");
    if (loaded_i && resp_next < responses[Slot].size() && responses[Slot][resp_next].cyc == cycle)
        begin
      if (resp !== responses[Slot][resp_next].resp)
        report($sformatf("response %p, want %p", resp, responses[Slot][resp_next].resp));
      resp_next++;
    end else if (resp !== '0) begin
      report($sformatf("unexpected response %p", resp));
    end
  endtask

  task automatic check_flag();
    if (bad.valid !== 1'b0 && bad.valid !== 1'b1) report("bad_o.valid unknown");
    if (loaded_i && flag_next < flags[Slot].size() && flags[Slot][flag_next].cyc == cycle) begin
      if (bad.valid !== 1'b1 || bad.frame_id !== flags[Slot][flag_next].frame_id)
        report($sformatf("bad_o valid %b frame %0d, want frame %0d", bad.valid, bad.frame_id,
                         flags[Slot][flag_next].frame_id));
      flag_next++;
    end else if (bad.valid === 1'b1) begin
      report($sformatf("unexpected bad_o for frame %0d", bad.frame_id));
    end
  endtask

  task automatic check_lost();
    if (lost.valid !== 1'b0 && lost.valid !== 1'b1) report("lost_o.valid unknown");
    if (loaded_i && lost_next < losts[Slot].size() && losts[Slot][lost_next].cyc == cycle) begin
      if (lost.valid !== 1'b1 || lost.frame_id !== losts[Slot][lost_next].frame_id ||
          lost_cause !== losts[Slot][lost_next].cause)
        report($sformatf("lost_o valid %b frame %0d cause %0d, want frame %0d cause %0d",
                         lost.valid, lost.frame_id, lost_cause, losts[Slot][lost_next].frame_id,
                         losts[Slot][lost_next].cause));
      lost_next++;
    end else if (lost.valid === 1'b1) begin
      report($sformatf("unexpected lost_o for frame %0d", lost.frame_id));
    end
  endtask

  task automatic check_masks();
    logic [7:0] pulse_expected;
    while (loaded_i && inhibit_next < inhibits[Slot].size() && inhibits[Slot][inhibit_next].cyc <= cycle) begin
      inhibit_expected = inhibits[Slot][inhibit_next].value;
      inhibit_next++;
    end
    if (inhibit !== inhibit_expected)
      report($sformatf("inhibit_o %h, want %h", inhibit, inhibit_expected));
    pulse_expected = '0;
    if (loaded_i && pulse_next < pulses[Slot].size() && pulses[Slot][pulse_next].cyc == cycle) begin
      pulse_expected = pulses[Slot][pulse_next].value;
      pulse_next++;
    end
    if (fault_pulse !== pulse_expected)
      report($sformatf("fault_pulse_o %h, want %h", fault_pulse, pulse_expected));
  endtask

  function automatic int leftover();
    if (optional_records[Slot] != 0)
      $display("port %0d: %0d of %0d records of dropped messages were sent", Port, optional_seen,
               optional_records[Slot]);
    if (record_next != records[Slot].size())
      report($sformatf("%0d expected records not reached", records[Slot].size() - record_next));
    if (event_next != events[Slot].size())
      report($sformatf("%0d expected events not reached", events[Slot].size() - event_next));
    if (resp_next != responses[Slot].size())
      report($sformatf("%0d expected responses not reached", responses[Slot].size() - resp_next));
    if (flag_next != flags[Slot].size())
      report($sformatf("%0d expected flags not reached", flags[Slot].size() - flag_next));
    if (lost_next != losts[Slot].size())
      report($sformatf("%0d expected losses not reached", losts[Slot].size() - lost_next));
    if (access_next != accesses[Slot].size() || op_next != queue.size())
      report($sformatf("%0d register accesses not acknowledged", queue.size() - op_next));
    return errors;
  endfunction

endmodule
