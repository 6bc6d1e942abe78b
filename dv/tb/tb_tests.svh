// reset alone, with the pins checked by the always blocks of tb
task automatic test_reset_only();
  logic [31:0] value;
  start_engine();
  reg_expect("global", "ID", 32'h4C54_3254);
  reg_expect("global", "STATUS", 32'h1, 0, 32'h1);
  repeat (200) @(posedge clk);
  for (int p = 0; p < NumCashPorts; p++)
    if (tx_decoder[p].remote_fault_blocks == 0 || tx_decoder[p].idle_blocks != 0)
      fail($sformatf("port %0d sent %0d remote fault and %0d idle blocks without lock", p,
                     tx_decoder[p].remote_fault_blocks, tx_decoder[p].idle_blocks));
  if (tx_decoder[FutPort].frames_seen != 0) fail("order port sent a frame after reset");
  if (tx_decoder[OrderPort1].frames_seen != 0) fail("port 3 sent a frame after reset");
  // port 3's SerDes sends idle from reset on, so its PCS may log its lock
  collect_records();
  if (reports_seen != 0 || side_records_seen.size() != 0) fail("report stream active after reset with no traffic");
  foreach (events_seen[i])
    if (events_seen[i].source != EvSrcPcs3)
      fail($sformatf("event %h of source %0d after reset with no traffic", events_seen[i].code, events_seen[i].source));
endtask

// an access on every channel from the first cycle after reset is released
task automatic test_first_access();
  int write_id;
  int read_id;
  int unit_id;
  int unit_write_id;
  logic [31:0] data;
  logic [1:0] resp;
  longint rise;
  longint expected_accept;

  for (int p = 0; p < NumPorts; p++) serdes_start(p);
  assert_reset(4);
  rise = reset_rise_cycle;
  write_id = u_axil.post_write(20'h00014, 32'h1234_5678);
  read_id = u_axil.post_read(20'h00000);
  unit_id = u_axil.post_read(reg_addr("time", "ACTIVE_INCR_NS"));
  unit_write_id = u_axil.post_write(reg_addr("mac", "MAX_FRAME_LENGTH", 1), 32'd1500);

  // the synchronizer releases the logic on the second edge, the ready outputs rise one cycle later
  expected_accept = rise + 3;
  u_axil.wait_write(write_id, resp);
  if (resp !== 2'b00) fail($sformatf("first write answered %b", resp));
  if (u_axil.write_accept_cycle[write_id] != expected_accept)
    fail($sformatf("first write accepted in cycle %0d, expected %0d (reset released in cycle %0d)",
                   u_axil.write_accept_cycle[write_id], expected_accept, rise));
  if (u_axil.write_done_cycle[write_id] != expected_accept + 2)
    fail($sformatf("first write answered in cycle %0d, expected %0d", u_axil.write_done_cycle[write_id],
                   expected_accept + 2));
  u_axil.wait_read(read_id, data, resp);
  if (resp !== 2'b00 || data !== 32'h4C54_3254) fail($sformatf("first read %h answered %b", data, resp));
  if (u_axil.read_accept_cycle[read_id] != expected_accept)
    fail($sformatf("first read accepted in cycle %0d, expected %0d", u_axil.read_accept_cycle[read_id],
                   expected_accept));

  wait_ready();
  u_axil.wait_read(unit_id, data, resp);
  if (resp !== 2'b00 || data !== 32'h2) fail($sformatf("unit read after reset %h answered %b", data, resp));
  u_axil.wait_write(unit_write_id, resp);
  if (resp !== 2'b00) fail($sformatf("unit write after reset answered %b", resp));
  reg_expect("mac", "MAX_FRAME_LENGTH", 32'd1500, 1);
  reg_expect("global", "SCRATCH", 32'h1234_5678);

  // blocks from the first cycle: every port locks
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  for (int p = 0; p < NumPorts; p++) reg_expect("pcs", "LOCK_COUNT", 1, p);
endtask

// every register of every inst_no against its reset value
// the time shadow follows the read of TOD_FRAC, fault counts run while a link is down
function automatic bit reg_volatile(input reg_entry_t r);
  if (r.unit == "time" && r.name inside {"TOD_FRAC", "TOD_NS", "TOD_SEC_LO", "TOD_SEC_HI"}) return 1;
  if (r.unit == "decoder" && r.name.len() > 11 && r.name.substr(0, 10) == "FAULT_COUNT") return 1;
  return 0;
endfunction

// value read after ready with no link on any port
function automatic logic [31:0] build_value(input reg_entry_t r);
  if (r.unit == "global" && r.name == "STATUS") return 32'h1;
  if (r.unit inside {"lookup", "estimator"} && r.name == "STATUS") return r.reset | 32'h1;
  if (r.unit == "decoder" && r.name inside {"FAULT", "BLOCKED"}) return 32'hFFFF;
  if (r.name == "BUILD0") return {16'h0, 8'(Cfg.NumContracts), 8'(Cfg.NumIndices)};
  if (r.name == "BUILD1") return {16'(Cfg.NumSlots), 16'(Cfg.NumConstituents)};
  return r.reset;
endfunction

task automatic test_reg_reset();
  int checked = 0;
  start_engine();
  foreach (reg_table[i]) begin
    reg_entry_t r = reg_table[i];
    for (int inst = 0; inst < r.instances; inst++) begin
      logic [31:0] value;
      logic [1:0] resp;
      logic [31:0] readable;
      u_axil.read({r.region, 2'(inst), r.offset}, value, resp);
      if (r.contract >= int'(Cfg.NumContracts)) begin
        if (resp !== 2'b10) fail($sformatf("%s.%s of a missing contract answered %b", r.unit, r.name, resp));
        continue;
      end
      if (resp !== 2'b00) begin
        fail($sformatf("%s.%s[%0d] read answered %b", r.unit, r.name, inst, resp));
        continue;
      end
      readable = r.ro | r.rw | r.w1c;
      if (reg_volatile(r)) continue;
      if (value !== (build_value(r) & readable))
        fail($sformatf("%s.%s[%0d] resets to %h, expected %h", r.unit, r.name, inst, value, build_value(r) & readable));
      checked++;
    end
  end
  reg_expect("global", "STATUS", 1, 0, 1);
  note($sformatf("%0d register reset values checked", checked));
endtask

// the partner of a low word written low first, or -1
function automatic int reg_partner(input reg_entry_t r);
  string key;
  int n = r.name.len();
  if (n < 4 || r.name.substr(n - 3, n - 1) != "_LO") return -1;
  key = {r.unit, ".", r.name.substr(0, n - 4), "_HI"};
  return reg_index.exists(key) ? reg_index[key] : -1;
endfunction

function automatic bit reg_is_high(input reg_entry_t r);
  int n = r.name.len();
  string key;
  if (n < 4 || r.name.substr(n - 3, n - 1) != "_HI") return 0;
  key = {r.unit, ".", r.name.substr(0, n - 4), "_LO"};
  return reg_index.exists(key) && reg_table[reg_index[key]].rw != 0;
endfunction

function automatic logic [31:0] pattern_for(input reg_entry_t r, input int k);
  logic [31:0] base = (k == 0) ? 32'hA5A5_A5A5 : 32'h5A5A_5A5A;
  if (r.unit == "time" && (r.name == "SET_NS" || r.name == "INCR_NS")) return (k == 0) ? 32'd123_456_789 : 32'd987_654_321;
  if (r.unit == "time" && r.name == "OFFSET_NS") return (k == 0) ? -32'sd999_999_999 : 32'd999_999_999;
  if (r.unit == "order_tx" && r.name == "TEMPLATE_LEN") return (k == 0) ? 32'd100 : 32'd67;
  if (r.unit == "order_tx" && r.name == "HOST_LEN") return (k == 0) ? 32'd200 : 32'd75;
  return base;
endfunction

// read-back of a written value where the unit section limits or extends it
function automatic logic [31:0] rw_readback(input reg_entry_t r, input logic [31:0] written);
  int n = r.name.len();
  // tokens are limited to BUCKET_DEPTH, which is zero here
  if (r.unit == "risk" && r.name == "TOKENS") return 0;
  // the position reads sign-extended from 48 bits
  if (r.unit == "risk" && n > 7 && r.name.substr(n - 7, n - 1) == "_POS_HI") return {{16{written[15]}}, written[15:0]};
  return written;
endfunction

// read-write fields keep what was written, read-only fields ignore writes; word pairs go low word first
task automatic test_reg_access();
  int checked = 0;
  start_engine();
  foreach (reg_table[i]) begin
    reg_entry_t r = reg_table[i];
    int partner;
    if (r.rw == 0 || reg_is_high(r) || r.contract >= int'(Cfg.NumContracts)) continue;
    partner = reg_partner(r);
    for (int inst = 0; inst < r.instances; inst++) begin
      logic [19:0] addr = {r.region, 2'(inst), r.offset};
      logic [19:0] high_addr;
      reg_entry_t h;
      if (partner >= 0) begin
        h = reg_table[partner];
        high_addr = {h.region, 2'(inst), h.offset};
      end
      for (int k = 0; k < 2; k++) begin
        logic [31:0] value;
        logic [31:0] pattern = pattern_for(r, k);
        logic [31:0] high_pattern = ~pattern;
        logic [1:0] resp;
        u_axil.write(addr, pattern, resp);
        if (resp !== 2'b00) fail($sformatf("%s.%s[%0d] write %h answered %b", r.unit, r.name, inst, pattern, resp));
        if (partner >= 0) begin
          u_axil.write(high_addr, high_pattern, resp);
          if (resp !== 2'b00) fail($sformatf("%s.%s[%0d] write answered %b", h.unit, h.name, inst, resp));
        end
        u_axil.read(addr, value, resp);
        if ((value & r.rw) !== (rw_readback(r, pattern) & r.rw))
          fail($sformatf("%s.%s[%0d] reads %h after %h (rw mask %h)", r.unit, r.name, inst, value, pattern, r.rw));
        if (((value ^ r.reset) & r.ro) != 0)
          fail($sformatf("%s.%s[%0d] read-only bits changed to %h", r.unit, r.name, inst, value));
        if (partner >= 0) begin
          u_axil.read(high_addr, value, resp);
          if ((value & h.rw) !== (rw_readback(h, high_pattern) & h.rw))
            fail($sformatf("%s.%s[%0d] reads %h after %h (rw mask %h)", h.unit, h.name, inst, value, high_pattern, h.rw));
        end
      end
      begin
        logic [1:0] resp;
        u_axil.write(addr, build_value(r), resp);
        if (partner >= 0) u_axil.write(high_addr, build_value(h), resp);
      end
      checked++;
    end
  end
  note($sformatf("%0d read-write registers and pairs checked", checked));
  reg_expect("global", "SCRATCH", 0);
endtask

// decode and slave errors, with rdata zero
task automatic expect_access(input logic [19:0] addr, input logic [1:0] expected, input bit write,
                             input logic [3:0] strb = 4'hF);
  logic [31:0] data;
  logic [1:0] resp;
  if (write) begin
    u_axil.write_strb(addr, 32'hDEAD_BEEF, strb, resp);
  end else begin
    u_axil.read(addr, data, resp);
    if (expected != 2'b00 && data !== 0) fail($sformatf("error read of %h returned data %h", addr, data));
  end
  if (resp !== expected) fail($sformatf("%s of %h (strobe %h) answered %b, expected %b", write ? "write" : "read",
                                         addr, strb, resp, expected));
endtask

task automatic test_bad_address();
  start_engine();
  for (int w = 0; w < 2; w++) begin
    expect_access(20'hEC000, 2'b11, w);
    expect_access(20'hF0010, 2'b11, w);
    expect_access(20'h04000, 2'b11, w);
    expect_access(20'h14000, 2'b11, w);
    expect_access(20'hC8000, 2'b11, w);
    expect_access(20'h6C004, 2'b11, w);
    expect_access(20'h68004, 2'b11, w);
    expect_access(20'h74000, 2'b11, w);
    expect_access(20'hD4000, 2'b11, w);
    expect_access(20'h00015, 2'b10, w);
    expect_access(20'h00016, 2'b10, w);
    expect_access(20'h20002, 2'b10, w);
    expect_access(20'h00100, 2'b10, w);
    expect_access(20'h0001C, 2'b10, w);
    expect_access(20'h10040, 2'b10, w);
    expect_access(20'h2000C, 2'b10, w);
    expect_access(20'h4100C, 2'b10, w);
    expect_access(20'h33FFC, 2'b10, w);
    expect_access(20'hD0100, 2'b10, w);
  end
  expect_access(20'h00014, 2'b10, 1, 4'h3);
  expect_access(20'h00014, 2'b10, 1, 4'h0);
  expect_access(20'h10010, 2'b10, 1, 4'h1);
  expect_access(20'h10010, 2'b10, 1, 4'hF);
  begin
    logic [1:0] resp;
    // a rejected time value changes nothing
    u_axil.write(reg_addr("time", "SET_NS"), 32'd1_000_000_000, resp);
    if (resp !== 2'b10) fail($sformatf("SET_NS of 10^9 answered %b", resp));
    reg_expect("time", "SET_NS", 0);
    u_axil.write(reg_addr("time", "OFFSET_NS"), -32'sd1_000_000_000, resp);
    if (resp !== 2'b10) fail($sformatf("OFFSET_NS of -10^9 answered %b", resp));
  end
  reg_expect("global", "SCRATCH", 0);
  reg_expect("global", "ID", 32'h4C54_3254);
endtask

// back-to-back accesses, both channels in one cycle, random response backpressure
task automatic test_back_to_back();
  int ids[$];
  int read_ids[$];
  logic [31:0] values[$];
  logic [31:0] data;
  logic [1:0] resp;
  lpt_tb_rng rng = new(seed + 99);
  start_engine();

  for (int i = 0; i < 32; i++) begin
    values.push_back(rng.word32());
    ids.push_back(u_axil.post_write(20'h00014, values[i]));
  end
  foreach (ids[i]) begin
    u_axil.wait_write(ids[i], resp);
    if (resp !== 2'b00) fail($sformatf("burst write %0d answered %b", i, resp));
    if (i > 0 && u_axil.write_done_cycle[ids[i]] - u_axil.write_done_cycle[ids[i-1]] > 3)
      fail($sformatf("burst write %0d took %0d cycles after the one before", i,
                     u_axil.write_done_cycle[ids[i]] - u_axil.write_done_cycle[ids[i-1]]));
  end
  reg_expect("global", "SCRATCH", values[31]);

  // a write and a read offered in one cycle: the write starts first
  for (int i = 0; i < 16; i++) begin
    int write_id;
    int read_id;
    logic [31:0] value = rng.word32();
    @(posedge clk);
    write_id = u_axil.post_write(20'h00014, value);
    read_id = u_axil.post_read(20'h00014);
    u_axil.wait_read(read_id, data, resp);
    u_axil.wait_write(write_id, resp);
    if (data !== value) fail($sformatf("read beside a write returned %h, expected %h", data, value));
    if (u_axil.read_done_cycle[read_id] <= u_axil.write_done_cycle[write_id])
      fail("read answered before the write offered in the same cycle");
  end

  // unit accesses with random response backpressure and gaps
  u_axil.bready_permille = 500;
  u_axil.rready_permille = 400;
  u_axil.aw_gap_permille = 200;
  u_axil.w_gap_permille = 300;
  ids.delete();
  values.delete();
  for (int i = 0; i < 24; i++) begin
    values.push_back(rng.word32() & 32'h0000_FFFF);
    ids.push_back(u_axil.post_write(reg_addr("mac", "MAX_FRAME_LENGTH", i % 3), values[i]));
    read_ids.push_back(u_axil.post_read(reg_addr("mac", "MAX_FRAME_LENGTH", i % 3)));
  end
  foreach (ids[i]) begin
    u_axil.wait_write(ids[i], resp);
    if (resp !== 2'b00) fail($sformatf("unit write %0d answered %b", i, resp));
    u_axil.wait_read(read_ids[i], data, resp);
    if (resp !== 2'b00) fail($sformatf("unit read %0d answered %b", i, resp));
  end
  u_axil.bready_permille = 1000;
  u_axil.rready_permille = 1000;
  u_axil.aw_gap_permille = 0;
  u_axil.w_gap_permille = 0;
  for (int p = 0; p < 3; p++) reg_expect("mac", "MAX_FRAME_LENGTH", values[21 + p], p);
endtask

// time of day: reference kept by the testbench
localparam logic [63:0] TimeWrap = 64'd1_000_000_000 << 32;

typedef struct {
  logic [47:0] sec;
  logic [63:0] t;
} tod_ref_t;

function automatic tod_ref_t tod_advance(input tod_ref_t value, input logic [63:0] increment, input longint steps);
  logic [127:0] sum;
  sum = 128'(value.t) + 128'(increment) * 128'(steps);
  value.sec += 48'(sum / 128'(TimeWrap));
  value.t = 64'(sum % 128'(TimeWrap));
  return value;
endfunction

// reads the time of day and returns the cycle whose time was read
task automatic read_tod(output tod_ref_t value, output longint read_cycle);
  int id;
  logic [31:0] data;
  logic [1:0] resp;
  logic [31:0] frac;
  id = u_axil.post_read(reg_addr("time", "TOD_FRAC"));
  u_axil.wait_read(id, frac, resp);
  // request valid in cycle r, acknowledged in r + 1, response valid from r + 2
  read_cycle = u_axil.read_done_cycle[id] - 2;
  reg_read("time", "TOD_NS", data);
  value.t = {data, frac};
  reg_read("time", "TOD_SEC_LO", data);
  value.sec[31:0] = data;
  reg_read("time", "TOD_SEC_HI", data);
  value.sec[47:32] = data[15:0];
endtask

// writes a command and returns its acknowledge cycle
task automatic time_command(input logic [31:0] command, output longint ack_cycle);
  int id;
  logic [1:0] resp;
  id = u_axil.post_write(reg_addr("time", "COMMAND"), command);
  u_axil.wait_write(id, resp);
  if (resp !== 2'b00) fail($sformatf("time command %h answered %b", command, resp));
  ack_cycle = u_axil.write_done_cycle[id] - 1;
endtask

function automatic void tod_compare(input string what, input tod_ref_t seen, input tod_ref_t expected);
  if (seen.sec !== expected.sec || seen.t !== expected.t)
    fail($sformatf("%s: time %0d s %0d ns frac %h, expected %0d s %0d ns frac %h", what, seen.sec, seen.t[63:32],
                   seen.t[31:0], expected.sec, expected.t[63:32], expected.t[31:0]));
endfunction

task automatic test_time();
  tod_ref_t seen;
  tod_ref_t expected;
  tod_ref_t base;
  longint ack;
  longint read_cycle;
  logic [63:0] increment = {32'd2, 32'h8F5C_28F6};
  start_engine();
  u_axil.bready_permille = 1000;
  u_axil.rready_permille = 1000;

  // set_time just below a second, then read across the carry
  reg_write("time", "SET_NS", 32'd999_999_990);
  reg_write("time", "SET_SEC_LO", 32'hFFFF_FFFE);
  reg_write("time", "SET_SEC_HI", 32'h0000_1234);
  time_command(32'h1, ack);
  base.sec = 48'h1234_FFFF_FFFE;
  base.t = {32'd999_999_990, 32'h0};
  for (int k = 0; k < 3; k++) begin
    read_tod(seen, read_cycle);
    expected = tod_advance(base, increment, read_cycle - (ack + 2));
    tod_compare("set_time", seen, expected);
  end

  // new increment, taken from the step into cycle a + 3
  reg_write("time", "INCR_NS", 32'd3);
  reg_write("time", "INCR_FRAC", 32'h8000_0001);
  read_tod(seen, read_cycle);
  time_command(32'h4, ack);
  expected = tod_advance(seen, increment, ack + 2 - read_cycle);
  base = expected;
  increment = {32'd3, 32'h8000_0001};
  reg_expect("time", "ACTIVE_INCR_NS", 32'd3);
  reg_expect("time", "ACTIVE_INCR_FRAC", 32'h8000_0001);
  read_tod(seen, read_cycle);
  tod_compare("load_incr", seen, tod_advance(base, increment, read_cycle - (ack + 2)));

  // negative offset with a borrow and positive seconds
  reg_write("time", "OFFSET_NS", -32'sd999_999_999);
  reg_write("time", "OFFSET_SEC", 32'd5);
  read_tod(seen, read_cycle);
  time_command(32'h2, ack);
  begin
    tod_ref_t at_ack;
    logic signed [127:0] t;
    at_ack = tod_advance(seen, increment, ack + 1 - read_cycle);
    t = $signed({64'h0, at_ack.t}) + $signed({64'h0, increment}) - $signed(128'(64'd999_999_999 << 32));
    expected.sec = at_ack.sec + 5;
    while (t < 0) begin
      t += $signed({64'h0, TimeWrap});
      expected.sec -= 1;
    end
    while (t >= $signed({64'h0, TimeWrap})) begin
      t -= $signed({64'h0, TimeWrap});
      expected.sec += 1;
    end
    expected.t = 64'(t);
    base = expected;
  end
  read_tod(seen, read_cycle);
  tod_compare("apply_offset borrow", seen, tod_advance(base, increment, read_cycle - (ack + 2)));

  // positive offset with a carry and negative seconds
  reg_write("time", "OFFSET_NS", 32'd999_999_999);
  reg_write("time", "OFFSET_SEC", -32'sd3);
  read_tod(seen, read_cycle);
  time_command(32'h2, ack);
  begin
    tod_ref_t at_ack;
    logic [127:0] t;
    at_ack = tod_advance(seen, increment, ack + 1 - read_cycle);
    t = 128'(at_ack.t) + 128'(increment) + 128'(64'd999_999_999 << 32);
    expected.sec = at_ack.sec - 3 + 48'(t / 128'(TimeWrap));
    expected.t = 64'(t % 128'(TimeWrap));
    base = expected;
  end
  read_tod(seen, read_cycle);
  tod_compare("apply_offset carry", seen, tod_advance(base, increment, read_cycle - (ack + 2)));

  // set and offset together: the offset is ignored, load_incr still applies
  reg_write("time", "SET_NS", 32'd5);
  reg_write("time", "SET_SEC_LO", 32'd77);
  reg_write("time", "SET_SEC_HI", 32'd0);
  reg_write("time", "INCR_NS", 32'd2);
  reg_write("time", "INCR_FRAC", 32'h8F5C_28F6);
  time_command(32'h7, ack);
  base.sec = 77;
  base.t = {32'd5, 32'h0};
  increment = {32'd2, 32'h8F5C_28F6};
  read_tod(seen, read_cycle);
  tod_compare("set_time with offset and load_incr", seen, tod_advance(base, increment, read_cycle - (ack + 2)));
endtask

// block lock from a random bit offset, slips, loss and relock, remote fault
task automatic test_pcs_lock();
  logic [31:0] slips;
  start_engine();
  for (int p = 0; p < NumPorts; p++) serdes_start(p);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  repeat (100) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) begin
    reg_expect("pcs", "LOCK_COUNT", 1, p);
    reg_expect("pcs", "LOCK_LOSS_COUNT", 0, p);
    reg_read("pcs", "SLIP_COUNT", slips, p);
    if (slips != slips_seen[p]) fail($sformatf("port %0d counts %0d slips, %0d seen on rx_slip_o", p, slips, slips_seen[p]));
    if (serdes[p].slips_seen != slips_seen[p]) fail("serdes missed a slip");
    reg_expect("pcs", "BAD_SH_COUNT", 0, p);
  end
  for (int p = 0; p < NumCashPorts; p++) begin
    longint unsigned idles = tx_decoder[p].idle_blocks;
    repeat (50) @(posedge clk);
    if (tx_decoder[p].idle_blocks - idles != 50) fail($sformatf("port %0d not sending idle with lock", p));
  end

  // lose alignment on every port and find it again
  for (int p = 0; p < NumPorts; p++) serdes[p].misalign(23 + p);
  repeat (30) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  repeat (100) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) begin
    reg_expect("pcs", "LOCK_COUNT", 2, p);
    reg_expect("pcs", "LOCK_LOSS_COUNT", 1, p);
    reg_read("pcs", "SLIP_COUNT", slips, p);
    if (slips != slips_seen[p]) fail($sformatf("port %0d counts %0d slips, %0d seen", p, slips, slips_seen[p]));
  end
  for (int p = 0; p < NumPorts; p++) begin
    if (count_events(EvLinkUp, p) != 2) fail($sformatf("port %0d: %0d link-up events", p, count_events(EvLinkUp, p)));
    if (count_events(EvLinkDown, p) != 1) fail($sformatf("port %0d: %0d link-down events", p, count_events(EvLinkDown, p)));
  end
  for (int p = 0; p < NumCashPorts; p++)
    if (tx_decoder[p].remote_fault_blocks < 64) fail($sformatf("port %0d sent no remote fault while unlocked", p));

  // counters clear
  reg_write("pcs", "COUNTER_CLEAR", 1, 1);
  reg_expect("pcs", "LOCK_COUNT", 0, 1);
  reg_expect("pcs", "SLIP_COUNT", 0, 1);
endtask

// lock gained at an exact cycle, and its event stamped with the time of that cycle
task automatic test_stamps();
  tod_ref_t seen;
  tod_ref_t expected;
  longint read_cycle;
  longint first_block;
  logic [63:0] increment = {32'd2, 32'h8F5C_28F6};
  start_engine();
  read_tod(seen, read_cycle);
  serdes_start(0, 0);
  @(negedge clk);
  first_block = cycle;
  wait_lock(0);
  repeat (50) @(posedge clk);
  collect_records();
  if (events_seen.size() == 0) begin
    fail("no link-up event");
  end else begin
    event_rec_t e = events_seen[0];
    // 64 good headers from the first block, status two cycles after the 64th
    longint lock_cycle = first_block + 63 + 2;
    expected = tod_advance(seen, increment, lock_cycle - read_cycle);
    if (e.code != EvLinkUp || e.source != 0) fail($sformatf("first event %h from %0d", e.code, e.source));
    if (e.data != 48'h1) fail($sformatf("link-up data %h", e.data));
    if (e.ns != expected.t[63:32] || e.sec != expected.sec)
      fail($sformatf("link-up stamped %0d s %0d ns, lock in cycle %0d is %0d s %0d ns", e.sec, e.ns, lock_cycle,
                     expected.sec, expected.t[63:32]));
  end
endtask

// hi-ber with a short window, lock kept
task automatic test_hi_ber();
  logic [31:0] value;
  start_engine();
  reg_write("pcs", "HI_BER_TIMER", 32'd4000, 0);
  serdes_start(0);
  wait_lock(0);
  // one bad header in eight blocks stays under the lock-loss rate
  for (int i = 0; i < 110; i++) begin
    serdes[0].inject_bad_sh(1);
    repeat (8) @(posedge clk);
  end
  reg_read("pcs", "STATUS", value, 0);
  if (value[1:0] != 2'b11) fail($sformatf("status %b after 110 bad headers in a short window", value[1:0]));
  reg_expect("pcs", "HI_BER_COUNT", 1, 0);
  reg_expect("pcs", "LOCK_LOSS_COUNT", 0, 0);
  if (count_events(EvHiBer, 0) != 1) fail("no hi-ber event");
  repeat (9000) @(posedge clk);
  reg_read("pcs", "STATUS", value, 0);
  if (value[1:0] != 2'b01) fail($sformatf("status %b two clean windows later", value[1:0]));
  reg_read("pcs", "BAD_SH_COUNT", value, 0);
  if (value != 110) fail($sformatf("BAD_SH_COUNT %0d after 110 bad headers", value));
endtask

// frames cut by loss of lock, error blocks and a start without terminate
task automatic test_lock_loss_mid_frame();
  lpt_tb_rng rng = new(seed + 5);
  start_engine();
  serdes_start(0);
  wait_lock(0);
  begin
    lpt_tb_frame f = new();
    for (int i = 0; i < 1000; i++) f.data.push_back(rng.below(256));
    f.append_fcs();
    f.bad_sh_at = 400;
    f.bad_sh_blocks = 40;
    serdes[0].push(f);
  end
  wait_serdes_idle(0);
  wait_lock(0);
  begin
    lpt_tb_frame f = new();
    for (int i = 0; i < 200; i++) f.data.push_back(rng.below(256));
    f.append_fcs();
    f.error_block_at = 100;
    serdes[0].push(f);
    f = new();
    for (int i = 0; i < 300; i++) f.data.push_back(rng.below(256));
    f.append_fcs();
    f.cut_at = 160;
    serdes[0].push(f);
    f = new();
    for (int i = 0; i < 100; i++) f.data.push_back(rng.below(256));
    f.append_fcs();
    serdes[0].push(f);
  end
  wait_serdes_idle(0);
  repeat (50) @(posedge clk);
  reg_expect("mac", "BAD_LINK", 1, 0);
  // error blocks before the lock drops, and the idles after a cut, are code errors too
  reg_expect("mac", "BAD_CODE", 3, 0);
  reg_expect("mac", "BAD_NO_TERMINATE", 1, 0);
  reg_expect("mac", "BAD_FRAMES", 3, 0);
  reg_expect("mac", "GOOD_FRAMES", 1, 0);
  reg_expect("pcs", "LOCK_LOSS_COUNT", 1, 0);
endtask

// crc at every frame length, runts and oversize
task automatic test_crc_lengths();
  lpt_tb_rng rng = new(seed + 6);
  int good = 0;
  int bad_crc = 0;
  int runt = 0;
  int oversize = 0;
  start_engine();
  for (int p = 0; p < NumPorts; p++) serdes_start(p);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  for (int length = 60; length <= 1524; length++) begin
    int p = length % NumPorts;
    lpt_tb_frame f = new();
    for (int i = 0; i < length - 4; i++) f.data.push_back(rng.below(256));
    f.append_fcs();
    if (length < 64) begin
      runt++;
    end else if (length > 1522) begin
      oversize++;
    end else if (length % 5 == 0) begin
      f.corrupt_fcs();
      bad_crc++;
    end else begin
      good++;
    end
    serdes[p].ipg = 5 + length % 8;
    serdes[p].push(f);
  end
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (50) @(posedge clk);
  begin
    logic [31:0] total_good = 0;
    logic [31:0] total_crc = 0;
    logic [31:0] total_runt = 0;
    logic [31:0] total_oversize = 0;
    logic [31:0] value;
    for (int p = 0; p < NumPorts; p++) begin
      reg_read("mac", "GOOD_FRAMES", value, p);
      total_good += value;
      reg_read("mac", "BAD_CRC", value, p);
      total_crc += value;
      reg_read("mac", "BAD_RUNT", value, p);
      total_runt += value;
      reg_read("mac", "BAD_OVERSIZE", value, p);
      total_oversize += value;
    end
    if (total_good != good) fail($sformatf("%0d good frames counted, %0d sent", total_good, good));
    if (total_crc != bad_crc) fail($sformatf("%0d crc errors counted, %0d sent", total_crc, bad_crc));
    if (total_runt != runt) fail($sformatf("%0d runts counted, %0d sent", total_runt, runt));
    if (total_oversize != oversize) fail($sformatf("%0d oversize counted, %0d sent", total_oversize, oversize));
  end
endtask

// case file frames through mac, parser and decoder, checked by counters
task automatic run_case(input string path, input int bubble_permille = 0);
  start_engine();
  load_case(path);
  for (int p = 0; p < NumPorts; p++) serdes_start(p);
  for (int p = 0; p < NumPorts; p++) serdes[p].bubble_permille = bubble_permille;
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  foreach (case_frames[i]) serdes[case_frames[i].port].push(case_frames[i]);
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (100) @(posedge clk);
  check_case_expectations();
endtask

// seq_no gaps fill the event queue while the stream is stopped
task automatic test_event_queue_full();
  logic [31:0] value;
  lpt_tb_frame f;
  start_engine();
  // port 3's link-up leaves before the stream is stopped, so that the queue holds the events of port 0 alone
  wait_lock(OrderPort1);
  repeat (100) @(posedge clk);
  collect_records();
  events_seen.delete();
  reg_write("event_log", "CONTROL", 0);
  load_template(0, 0, 8'h43, 0, -1, -1, -1, -1);
  reg_write("parser", "GROUP0_ADDR_LO", 32'h5e11_0000, 0);
  reg_write("parser", "GROUP0_ADDR_HI", 32'h0100, 0);
  reg_write("parser", "GROUP0_MATCH", {1'b1, 15'h0, 16'd30001}, 0);
  serdes_start(0);
  wait_lock(0);
  repeat (30) @(posedge clk);
  // the link-up event is queued first, then one gap per packet
  for (int i = 0; i < 20; i++) begin
    f = make_udp_frame(0, 0, 64'd1000 * (i + 1), 1);
    serdes[0].push(f);
  end
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);
  reg_expect("event_log", "EVENT_LEVEL", 16);
  reg_expect("event_log", "EVENT_DROPS", 5);
  reg_read("event_log", "IRQ_STATUS", value);
  if (value[2] !== 1'b1 || value[0] !== 1'b1) fail($sformatf("IRQ_STATUS %h with a full event queue", value));
  reg_write("event_log", "IRQ_ENABLE", 32'h4);
  repeat (3) @(posedge clk);
  if (irq !== 1'b1) fail("irq_o low with event_overflow enabled");
  u_axis.ready_permille = 300;
  reg_write("event_log", "CONTROL", 1);
  repeat (400) @(posedge clk);
  collect_records();
  if (events_seen.size() != 16) fail($sformatf("%0d events delivered from a full queue", events_seen.size()));
  if (events_seen.size() > 0 && events_seen[0].code != EvLinkUp) fail("first event is not the link-up");
  for (int i = 1; i < events_seen.size(); i++) begin
    if (events_seen[i].code != EvSeqGap) fail($sformatf("event %0d has code %h", i, events_seen[i].code));
    else if (events_seen[i].data[47:8] != 40'(64'd1000 * i))
      fail($sformatf("gap event %0d carries seq_no %0d", i, events_seen[i].data[47:8]));
  end
  reg_write("event_log", "IRQ_STATUS", 32'h4);
  reg_write("event_log", "IRQ_ENABLE", 32'h0);
  repeat (3) @(posedge clk);
  if (irq !== 1'b0) fail("irq_o still high after the overflow was cleared");
endtask

// a minimal feed frame: ipv4, udp to group 0 of the port, one cash message per count
function automatic lpt_tb_frame make_udp_frame(input int port, input int channel, input longint seq_no,
                                               input int messages);
  lpt_tb_frame f = new();
  byte unsigned payload[$];
  logic [15:0] checksum;
  logic [31:0] sum;
  int total;
  for (int i = 0; i < 8; i++) payload.push_back(8'(seq_no >> (8 * i)));
  payload.push_back(8'(messages));
  payload.push_back(8'(messages >> 8));
  for (int m = 0; m < messages; m++) begin
    byte unsigned body[16] = '{16, 0, 8'h43, 0, 0, 0, 0, 0, 7, 0, 0, 0, 8'h10, 8'h27, 0, 0};
    foreach (body[i]) payload.push_back(body[i]);
  end
  // ethernet
  f.data = '{8'h01, 8'h00, 8'h5e, 8'h11, 8'h00, 8'h00, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h08, 8'h00};
  // ipv4
  total = 20 + 8 + payload.size();
  f.data.push_back(8'h45);
  f.data.push_back(0);
  f.data.push_back(8'(total >> 8));
  f.data.push_back(8'(total));
  for (int i = 0; i < 4; i++) f.data.push_back(0);
  f.data.push_back(8);
  f.data.push_back(17);
  f.data.push_back(0);
  f.data.push_back(0);
  f.data.push_back(10);
  f.data.push_back(0);
  f.data.push_back(8'(port));
  f.data.push_back(1);
  f.data.push_back(239);
  f.data.push_back(1);
  f.data.push_back(8'(port));
  f.data.push_back(8'(channel));
  sum = 0;
  for (int i = 14; i < 34; i += 2) sum += {f.data[i], f.data[i+1]};
  sum = sum[15:0] + sum[31:16];
  sum = sum[15:0] + sum[31:16];
  checksum = ~sum[15:0];
  f.data[24] = checksum[15:8];
  f.data[25] = checksum[7:0];
  // udp
  f.data.push_back(8'h9c);
  f.data.push_back(8'h40);
  f.data.push_back(8'h75);
  f.data.push_back(8'h31);
  f.data.push_back(8'((8 + payload.size()) >> 8));
  f.data.push_back(8'(8 + payload.size()));
  f.data.push_back(0);
  f.data.push_back(0);
  foreach (payload[i]) f.data.push_back(payload[i]);
  while (f.data.size() < 60) f.data.push_back(0);
  f.price_end.push_back(42 + 10 + 15);
  f.append_fcs();
  return f;
endfunction

// reset asserted while frames, accesses and records are in flight
task automatic test_reset_mid_traffic();
  lpt_tb_rng rng = new(seed + 8);
  int ids[$];
  logic [31:0] data;
  logic [1:0] resp;
  model_compare = 1;
  start_engine();
  for (int p = 0; p < NumPorts; p++) serdes_start(p);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  for (int p = 0; p < NumPorts; p++)
    for (int i = 0; i < 6; i++) serdes[p].push(make_udp_frame(p, 0, i, 1 + rng.below(20)));
  u_axis.ready_permille = 200;
  repeat (150 + rng.below(100)) @(posedge clk);
  for (int i = 0; i < 8; i++) ids.push_back(u_axil.post_write(20'h00014, 32'h100 + i));
  repeat (3) @(posedge clk);
  assert_reset(3);
  collect_records();
  u_axis.flush();
  record_cursor = 0;
  events_seen.delete();
  foreach (ids[i]) begin
    u_axil.wait_write(ids[i], resp);
  end
  wait_ready();
  reg_expect("global", "SCRATCH", 0);
  for (int p = 0; p < NumPorts; p++) begin
    reg_expect("mac", "GOOD_FRAMES", 0, p);
  end
  // traffic resumes after the reset with no partial frame
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  for (int p = 0; p < NumPorts; p++) serdes[p].push(make_udp_frame(p, 0, 0, 2));
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (50) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) reg_expect("mac", "GOOD_FRAMES", 1, p);
  u_axil.read(20'h00000, data, resp);
  if (data !== 32'h4C54_3254) fail("id read after reset in traffic");
  collect_records();
endtask

`include "tb_orders.svh"
`include "tb_feed.svh"
`include "tb_trading.svh"
`include "tb_session.svh"
`include "tb_session_regs.svh"
`include "tb_session_events.svh"
`include "tb_session_reach.svh"
`include "tb_session_trim.svh"
`include "tb_session_stream.svh"
`include "tb_session_capture.svh"
`include "tb_session_held.svh"
`include "tb_session_rules.svh"
`include "tb_host.svh"
`include "tb_risk.svh"
`include "tb_review_tr.svh"
`include "tb_kalman.svh"
`include "tb_decision.svh"
`include "tb_cut_through.svh"
`include "tb_pcs_mac.svh"
`include "tb_reset.svh"
`include "tb_estimator.svh"
`include "tb_stream.svh"
`include "tb_ablines.svh"
`include "tb_ablines_tests.svh"
`include "tb_ablines_more.svh"
`include "tb_ablines_coincide.svh"
`include "tb_ablines_wrap.svh"
`include "tb_ablines_wrap_order.svh"
`include "tb_failover.svh"
`include "tb_failover_tests.svh"
`include "tb_failover_more.svh"

task automatic run_test(input string name);
  case (name)
    "reset_only": test_reset_only();
    "first_access": test_first_access();
    "reg_reset": test_reg_reset();
    "reg_access": test_reg_access();
    "bad_address": test_bad_address();
    "back_to_back": test_back_to_back();
    "time": test_time();
    "stamps": test_stamps();
    "pcs_lock": test_pcs_lock();
    "hi_ber": test_hi_ber();
    "lock_loss_mid_frame": test_lock_loss_mid_frame();
    "crc_lengths": test_crc_lengths();
    "parser_layouts": run_case(case_dir("parser_layouts.txt"));
    "feed_align": run_case(case_dir("feed_align.txt"));
    "feed_align_bubbles": run_case(case_dir("feed_align.txt"), 100);
    "event_queue_full": test_event_queue_full();
    "reset_mid_traffic": test_reset_mid_traffic();
    "orders_directed": test_orders_directed();
    "orders_random": test_orders_random();
    "orders_same_cycle": test_orders_same_cycle();
    "orders_poison": test_orders_poison();
    "orders_gap": test_orders_gap();
    "orders_swap": test_orders_swap();
    "orders_dense": test_orders_dense();
    "throughput": test_throughput();
    "review_sr1_observation": test_review_sr1_observation();
    "review_sr4_book_clear": test_review_sr4_book_clear();
    "review_sr2_clear_count": test_review_sr2_clear_count();
    "review_sr5_link_loss": test_review_sr5_link_loss();
    "review_dr5_one_sided": test_review_dr5_one_sided();
    "review_dr11_allocation": test_review_dr11_allocation();
    "review_dr2_other_frame": test_review_dr2_other_frame();
    "session_fill_limit": test_session_fill_limit();
    "session_partial_fills": test_session_partial_fills();
    "session_done_cancel_reject": test_session_done_cancel_reject();
    "session_unknown_stale": test_session_unknown_stale();
    "session_segments": test_session_segments();
    "session_registers": test_session_registers();
    "session_rst_fin": test_session_rst_fin();
    "session_bad_frames": test_session_bad_frames();
    "session_full_queue": test_session_full_queue();
    "session_split": test_session_split();
    "session_same_cycle": test_session_same_cycle();
    "orders_session_ack": test_orders_session_ack();
    "review_dr6_response_queue": test_review_dr6_response_queue();
    "review_tr1_segment_ahead": test_review_tr1_segment_ahead();
    "review_tr6_segment_responses": test_review_tr6_segment_responses();
    "session_open": test_session_open();
    "session_malformed": test_session_malformed();
    "review_rr5_malformed_loop": test_review_rr5_malformed_loop();
    "session_split_bad": test_session_split_bad();
    "session_reset_mid": test_session_reset_mid();
    "session_random": test_session_random();
    "session_trim_random": test_session_trim_random();
    "session_release_race": test_session_release_race();
    "review_cr8_stopped_responses": test_review_cr8_stopped_responses();
    "session_halt_request": test_session_halt_request();
    "session_full_request": test_session_full_request();
    "session_kill_judgment": test_session_kill_judgment();
    "session_lost_unfollowed": test_session_lost_unfollowed();
    "session_port_counters": test_session_port_counters();
    "session_full_mismatch": test_session_full_mismatch();
    "session_lost_group": test_session_lost_group();
    "session_trim_one_byte": test_session_trim_one_byte();
    "session_trim_message": test_session_trim_message();
    "session_trim_lanes": test_session_trim_lanes();
    "session_trim_fin": test_session_trim_fin();
    "session_trim_bad_fcs": test_session_trim_bad_fcs();
    "session_trim_behind_bad": test_session_trim_behind_bad();
    "session_held_verdict": test_session_held_verdict();
    "session_held_verdict_edge": test_session_held_verdict_edge();
    "session_malformed_event": test_session_malformed_event();
    "session_pointer_write": test_session_pointer_write();
    "session_trim_ack": test_session_trim_ack();
    "session_held_window": test_session_held_window();
    "session_held_findings": test_session_held_findings();
    "session_held_reuse": test_session_held_reuse();
    "session_held_reuse_window": test_session_held_reuse_window();
    "session_drop_capture": test_session_drop_capture();
    "session_reset_in_segment": test_session_reset_in_segment();
    "session_reset_finding": test_session_reset_finding();
    "session_held_packet": test_session_held_packet();
    "session_write_strobes": test_session_write_strobes();
    "session_template_bubble": test_session_template_bubble();
    "orders_host_sweep": test_orders_host_sweep();
    "orders_host_random": test_orders_host_random();
    "orders_host_cases": test_orders_host_cases();
    "orders_host_kill": test_orders_host_kill();
    "orders_host_reset": test_orders_host_reset();
    "review_cr1_link_loss_count": test_review_cr1_link_loss_count();
    "review_cr2_kill_bound": test_review_cr2_kill_bound();
    "review_cr3_cut_message": test_review_cr3_cut_message();
    "review_cr4_write_bound": test_review_cr4_write_bound();
    "review_cr5_release_reused_entry": test_review_cr5_release_reused_entry();
    "review_cr6_epoch_wrap": test_review_cr6_epoch_wrap();
    "review_cr7_weight_write_bound": test_review_cr7_weight_write_bound();
    "review_cr9_stream_backpressure": test_review_cr9_stream_backpressure();
    "kalman_cold_start": test_kalman_cold_start();
    "kalman_step": test_kalman_step();
    "kalman_quiet_interval": test_kalman_quiet_interval();
    "kalman_same_stamp": test_kalman_same_stamp();
    "kalman_max_innovation": test_kalman_max_innovation();
    "kalman_bad_verdict": test_kalman_bad_verdict();
    "kalman_coalesce": test_kalman_coalesce();
    "kalman_all_contracts": test_kalman_all_contracts();
    "kalman_freeze_init": test_kalman_freeze_init();
    "kalman_reset_mid_update": test_kalman_reset_mid_update();
    "kalman_snapshot_order": test_kalman_snapshot_order();
    "kalman_random": test_kalman_random();
    "kalman_dense": test_kalman_dense();
    "kalman_dense_slow_stream": test_kalman_dense(KalSlowStreamPermille);
    "kalman_host_timing": test_kalman_host_timing();
    "review_dr7_guard_bits": test_review_dr7_guard_bits();
    "review_fr1_ready_slot": test_review_fr1_ready_slot();
    "review_fr2_coalesced_interval": test_review_fr2_coalesced_interval();
    "review_fr3_init_read": test_review_fr3_init_read();
    "review_fr4_bad_cash": test_review_fr4_bad_cash();
    "review_rr1_observation_window": test_review_rr1_observation_window();
    "review_rr2_id_reuse": test_review_rr2_id_reuse();
    "review_rr3_snapshot_cycle": test_review_rr3_snapshot_cycle();
    "review_rr4_host_start": test_review_rr4_host_start();
    "review_rr6_reset_idle": test_review_rr6_reset_idle();
    "reset_model_compare": test_reset_model_compare();
    "ab_fill_basic": test_ab_fill_basic();
    "review_ab1_seq_load": test_review_ab1_seq_load();
    "review_ab2_refused_forward": test_review_ab2_refused_forward();
    "review_ab3_host_price": test_review_ab3_host_price();
    "review_ab3_load_lower": test_review_ab3_load_lower();
    "review_ab4_filter": test_review_ab4_filter();
    "review_ab5_skipped_bad": test_review_ab5_skipped_bad();
    "ab_both_lost": test_ab_both_lost();
    "ab_deadline": test_ab_deadline();
    "ab_second_gap": test_ab_second_gap();
    "ab_gap_too_long": test_ab_gap_too_long();
    "ab_fill_mixed": test_ab_fill_mixed();
    "ab_fill_multi": test_ab_fill_multi();
    "ab_bad_open": test_ab_bad_open();
    "ab_bad_fill": test_ab_bad_fill();
    "ab_window_write": test_ab_window_write();
    "ab_reset_mid_fill": test_ab_reset_mid_fill();
    "ab_futures": test_ab_futures();
    "ab_fill_swap": test_ab_fill_swap();
    "ab_fill_live_same_cycle": test_ab_fill_live_same_cycle();
    "ab_random": test_ab_random();
    "ab_range_faults": test_ab_range_faults();
    "ab_malformed_opener": test_ab_malformed_opener();
    "ab_deadline_meets_gap": test_ab_deadline_meets_gap();
    "ab_held_close_in_fill": test_ab_held_close_in_fill();
    "ab_clear_before_compare": test_ab_clear_before_compare();
    "ab_held_fault_at_compare": test_ab_held_fault_at_compare();
    "seq_wrap_in_order": test_seq_wrap_in_order();
    "seq_wrap_fill": test_seq_wrap_fill();
    "seq_wrap_gap": test_seq_wrap_gap();
    "seq_wrap_copy": test_seq_wrap_copy();
    "seq_wrap_range": test_seq_wrap_range();
    "seq_wrap_fill_newer": test_seq_wrap_fill_newer();
    default: begin
      bit known;
      run_trading_test(name, known);
      if (!known) run_failover_test(name, known);
      if (!known) fail($sformatf("unknown test %s", name));
    end
  endcase
endtask

function automatic string case_dir(input string file);
  string dir = "dv/tests/cases";
  void'($value$plusargs("cases=%s", dir));
  return {dir, "/", file};
endfunction
