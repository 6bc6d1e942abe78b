// order session 1 on port 3, the reverse of port 3's order template
localparam logic [31:0] Session1LocalIp = 32'h0A01_0102;
localparam logic [31:0] Session1RemoteIp = 32'h0A01_0103;
localparam logic [15:0] Session1LocalPort = 16'd50001;
localparam logic [15:0] Session1RemotePort = 16'd8081;
localparam logic [31:0] Session1RecvStart = 32'h3000_0000;
localparam logic [31:0] Session1SendStart = 32'h1800_0000;

// failover commands and refusal reasons
localparam int FoStandby = 1;
localparam int FoSwitch = 2;
localparam int FoHaltClear = 3;
localparam int RefuseFailure = 5;
localparam int RefuseNotStandby = 1;
localparam int RefuseNotDown = 2;

`ifdef TB_MODEL
import "DPI-C" function int lpt_model_session_state(input longint now, input int session);
import "DPI-C" function int lpt_model_active_session(input longint now);
import "DPI-C" function int lpt_model_failover_halt(input longint now);
import "DPI-C" function longint lpt_model_session_counter_of(input longint now, input int session, input int id);
import "DPI-C" function longint lpt_model_down_cycle(input int session, input int nth);
`endif

// frames of both sessions by tag, with the port each goes to
lpt_tb_frame fo_frames[string];
logic [31:0] fo_recv_end1;
int fo_rx1_fd;
byte unsigned fo_template1[TemplateLength];

// cover hooks, read by lpt_tb_cover
int fo_cover_cause;
int fo_cover_session;
bit fo_cover_down;
int fo_cover_resolve;
bit fo_cover_report;
int fo_cover_outcome;
bit fo_cover_not_applied;
bit fo_cover_response;
int fo_cover_refusal;
bit fo_cover_refused;

// response template of the port 3 decoder
task automatic fo_template3(input int index, input int msg_type, input int kind, input int id_off,
                            input int price_off, input int size_off, input int leaves_off);
  logic [31:0] status;
  logic [1:0] resp;
  reg_write("resp_decoder", "TMPL_KIND", kind, OrderPort1);
  reg_write("resp_decoder", "TMPL_ID", 0, OrderPort1);
  reg_write("resp_decoder", "TMPL_PRICE", (price_off >= 0) ? {1'b1, 15'h0, 16'(price_off)} : 0, OrderPort1);
  reg_write("resp_decoder", "TMPL_SIZE", (size_off >= 0) ? {1'b1, 15'h0, 16'(size_off)} : 0, OrderPort1);
  reg_write("resp_decoder", "TMPL_SIDE", 0, OrderPort1);
  reg_write("resp_decoder", "TMPL_ORDER_ID", {1'b1, 15'h0, 16'(id_off)}, OrderPort1);
  reg_write("resp_decoder", "TMPL_LEAVES", (leaves_off >= 0) ? {1'b1, 15'h0, 16'(leaves_off)} : 0, OrderPort1);
  u_axil.write(reg_addr("resp_decoder", "TMPL_CMD", OrderPort1), 32'(index), resp);
  if (resp !== 2'b00) fail($sformatf("port 3 response template %0d refused with %b", index, resp));
  reg_read("resp_decoder", "TMPL_STATUS", status, OrderPort1);
  if (status[2:0] != 0) fail($sformatf("port 3 response template %0d load code %0d", index, status[2:0]));
  reg_write("resp_decoder", $sformatf("TYPE_%0d", index), {23'h0, 1'b1, 8'(msg_type)}, OrderPort1);
endtask

// case files of dv/tests/gen_session.py with frames of both sessions
task automatic fo_load(input string file);
  int fd;
  int code;
  string word;
  string line;
  string path = case_dir(file);
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open case file %s", path));
    return;
  end
  while (!$feof(fd)) begin
    code = $fscanf(fd, "%s", word);
    if (code != 1) break;
    if (word.substr(0, 0) == "#") begin
      code = $fgets(line, fd);
    end else if (word == "response" || word == "response_port3") begin
      int index, msg_type, kind, id_off, price_off, size_off, leaves_off;
      code = $fscanf(fd, "%d %d %d %d %d %d %d", index, msg_type, kind, id_off, price_off, size_off, leaves_off);
      if (word == "response") session_template(index, msg_type, kind, id_off, price_off, size_off, leaves_off);
      else fo_template3(index, msg_type, kind, id_off, price_off, size_off, leaves_off);
    end else if (word == "frame") begin
      lpt_tb_frame f = new();
      int port, length, count;
      string tag;
      code = $fscanf(fd, "%d %d %s", port, length, tag);
      if (port != FutPort && port != OrderPort1) fail($sformatf("case file %s: frame %s on port %0d", path, tag, port));
      f.port = port;
      f.tag = tag;
      for (int i = 0; i < length; i++) begin
        logic [7:0] value;
        code = $fscanf(fd, "%h", value);
        f.data.push_back(value);
      end
      code = $fscanf(fd, "%s %d", word, count);
      code = $fscanf(fd, "%s", word);
      if (word != "end") fail($sformatf("case file %s: frame %s not closed", path, tag));
      fo_frames[tag] = f;
    end else if (word == "expect_recv") begin
      code = $fscanf(fd, "%d", session_recv_end);
    end else if (word == "expect_recv1") begin
      code = $fscanf(fd, "%d", fo_recv_end1);
    end else begin
      fail($sformatf("case file %s: unknown directive %s", path, word));
      break;
    end
  end
  $fclose(fd);
  note($sformatf("%s: %0d session frames", path, fo_frames.num()));
endtask

// session 1's venue segments, captured beside port 3's order capture for the acknowledgment check
function automatic void fo_rx1_open();
  string path;
  if (!$value$plusargs("pcap=%s", path)) return;
  path = {pcap_port3_path(path), ".rx"};
  fo_rx1_fd = $fopen(path, "wb");
  if (fo_rx1_fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  pcap_word(fo_rx1_fd, 32'hA1B2_3C4D);
  pcap_half(fo_rx1_fd, 16'd2);
  pcap_half(fo_rx1_fd, 16'd4);
  pcap_word(fo_rx1_fd, 0);
  pcap_word(fo_rx1_fd, 0);
  pcap_word(fo_rx1_fd, 65535);
  pcap_word(fo_rx1_fd, 1);
endfunction

function automatic void fo_rx_record(input lpt_tb_frame f);
  longint unsigned ns;
  if (f.port == FutPort) begin
    session_rx_record(f);
    return;
  end
  if (fo_rx1_fd == 0) return;
  ns = longint'(real'(f.end_cycle()) * ClockPeriodNs);
  pcap_word(fo_rx1_fd, 32'(ns / 1_000_000_000));
  pcap_word(fo_rx1_fd, 32'(ns % 1_000_000_000));
  pcap_word(fo_rx1_fd, f.data.size());
  pcap_word(fo_rx1_fd, f.data.size());
  foreach (f.data[i]) $fwrite(fo_rx1_fd, "%c", f.data[i]);
endfunction

function automatic lpt_tb_frame fo_frame(input string tag);
  lpt_tb_frame f;
  if (!fo_frames.exists(tag)) begin
    fail($sformatf("no session frame %s", tag));
    return null;
  end
  f = new();
  f.port = fo_frames[tag].port;
  f.tag = tag;
  f.data = fo_frames[tag].data;
  return f;
endfunction

task automatic fo_send(input string tag, input int settle = 120);
  lpt_tb_frame f = fo_frame(tag);
  if (f == null) return;
  serdes[f.port].push(f);
  wait_serdes_idle(f.port);
  fo_rx_record(f);
  repeat (settle) @(posedge clk);
endtask

// frames of both ports pushed together, so that both lanes run at once
task automatic fo_send_both(input string tags[$], input int settle = 200);
  lpt_tb_frame sent[$];
  foreach (tags[i]) begin
    lpt_tb_frame f = fo_frame(tags[i]);
    if (f == null) return;
    serdes[f.port].push(f);
    sent.push_back(f);
  end
  wait_serdes_idle(FutPort);
  wait_serdes_idle(OrderPort1);
  foreach (sent[i]) fo_rx_record(sent[i]);
  repeat (settle) @(posedge clk);
endtask

// order template of port 3: port 2's with session 1's addresses and ports
function automatic void fo_build_template1();
  foreach (fo_template1[i]) fo_template1[i] = order_template[i];
  fo_template1[5] = 8'h03;
  fo_template1[11] = 8'h03;
  fo_template1[28] = 8'h01;
  fo_template1[32] = 8'h01;
  {fo_template1[34], fo_template1[35]} = Session1LocalPort;
  {fo_template1[36], fo_template1[37]} = Session1RemotePort;
endfunction

task automatic fo_tx1_setup();
  byte unsigned t[];
  logic [15:0] ip_base;
  logic [15:0] tcp_base;
  fo_build_template1();
  for (int i = 0; i < 32; i++) begin
    logic [31:0] word = 0;
    for (int b = 0; b < 4; b++) if (4 * i + b < TemplateLength) word[8*b+:8] = fo_template1[4*i+b];
    reg_write("order_tx", $sformatf("TEMPLATE_%0d", i), word, 1);
  end
  t = new[TemplateLength];
  foreach (t[i]) t[i] = fo_template1[i];
  ip_base = csum_bytes(t, 14, 33);
  tcp_base = csum_bytes(t, 26, 33);
  tcp_base = csum_add(tcp_base, 16'd6);
  tcp_base = csum_add(tcp_base, 16'(20 + TcpPayloadLength));
  tcp_base = csum_bytes(t, 34, TemplateLength - 1, tcp_base);
  reg_write("order_tx", "TEMPLATE_LEN", TemplateLength, 1);
  reg_write("order_tx", "TCP_PAYLOAD_LEN", TcpPayloadLength, 1);
  reg_write("order_tx", "IP_ID", 16'h0200, 1);
  reg_write("order_tx", "SEND_PTR", Session1SendStart, 1);
  reg_write("order_tx", "IP_CSUM_BASE", ip_base, 1);
  reg_write("order_tx", "TCP_CSUM_BASE", tcp_base, 1);
  reg_write("order_tx", "FIELD_ORDER_ID", 32'h100 | OffOrderId, 1);
  reg_write("order_tx", "FIELD_INSTRUMENT", 32'h100 | OffInstrument, 1);
  reg_write("order_tx", "FIELD_SIDE", 32'h100 | OffSide, 1);
  reg_write("order_tx", "FIELD_PRICE", 32'h100 | OffPrice, 1);
  reg_write("order_tx", "FIELD_QTY", 32'h100 | OffQty, 1);
  reg_write("order_tx", "FIELD_IP_ID", 32'h100 | OffIpId, 1);
  reg_write("order_tx", "FIELD_TCP_SEQ", 32'h100 | OffSeq, 1);
  reg_write("order_tx", "FIELD_TCP_ACK", 32'h100 | OffAck, 1);
  reg_write("order_tx", "FIELD_IP_CSUM", 32'h100 | OffIpCsum, 1);
  reg_write("order_tx", "FIELD_TCP_CSUM", 32'h100 | OffTcpCsum, 1);
  reg_write("order_tx", "INSTRUMENT_0", 32'h0000_BEEF, 1);
endtask

task automatic fo_session1_configure();
  reg_write("session", "LOCAL_IP", Session1LocalIp, 1);
  reg_write("session", "REMOTE_IP", Session1RemoteIp, 1);
  reg_write("session", "PORTS", {Session1RemotePort, Session1LocalPort}, 1);
  reg_write("session", "RCV_PTR", Session1RecvStart, 1);
  reg_write("session", "CONTROL", 1, 1);
  reg_expect("session", "RCV_PTR", Session1RecvStart, 1);
endtask

// failover unit
function automatic logic [31:0] fo_command_word(input int op, input int session);
  return {27'h0, 1'(session), 2'b00, 2'(op)};
endfunction

task automatic fo_command(input int op, input int session);
  reg_write("failover", "COMMAND", fo_command_word(op, session), 2);
endtask

// a command with its AXI4-Lite handshake in exactly cycle at_cycle
task automatic fo_command_at(input int op, input int session, input longint at_cycle);
  int id;
  logic [1:0] resp;
  while (cycle < at_cycle - 1) @(posedge clk);
  id = u_axil.post_write(reg_addr("failover", "COMMAND", 2), fo_command_word(op, session));
  u_axil.wait_write(id, resp);
  if (u_axil.write_accept_cycle[id] != at_cycle)
    fail($sformatf("COMMAND handshake in cycle %0d, wanted %0d", u_axil.write_accept_cycle[id], at_cycle));
  if (resp !== 2'b00) fail($sformatf("COMMAND answered %b", resp));
endtask

// any register write of a session or unit with its handshake in exactly cycle at_cycle
task automatic fo_write_at(input string unit, input string name, input logic [31:0] value, input int inst_no,
                           input longint at_cycle);
  int id;
  logic [1:0] resp;
  while (cycle < at_cycle - 1) @(posedge clk);
  id = u_axil.post_write(reg_addr(unit, name, inst_no), value);
  u_axil.wait_write(id, resp);
  if (u_axil.write_accept_cycle[id] != at_cycle)
    fail($sformatf("%s.%s handshake in cycle %0d, wanted %0d", unit, name, u_axil.write_accept_cycle[id], at_cycle));
  if (resp !== 2'b00) fail($sformatf("%s.%s[%0d] answered %b", unit, name, inst_no, resp));
endtask

typedef struct {
  int state[2];
  int active;
  bit halt;
  int cause[2];
  bit link_up;
} fo_status_t;

task automatic fo_read_status(output fo_status_t s);
  logic [31:0] value;
  reg_read("failover", "STATUS", value, 2);
  s.state[0] = int'(value[1:0]);
  s.state[1] = int'(value[3:2]);
  s.active = int'(value[4]);
  s.halt = value[5];
  s.cause[0] = int'(value[10:8]);
  s.cause[1] = int'(value[14:12]);
  s.link_up = value[16];
`ifdef TB_MODEL
  if (model_on) begin
    longint now = cycle - 2;
    for (int k = 0; k < 2; k++)
      if (s.state[k] != lpt_model_session_state(now, k))
        fail($sformatf("failover STATUS: session %0d state %0d, model %0d", k, s.state[k],
                       lpt_model_session_state(now, k)));
    if (s.active != lpt_model_active_session(now))
      fail($sformatf("failover STATUS: active %0d, model %0d", s.active, lpt_model_active_session(now)));
    if (int'(s.halt) != lpt_model_failover_halt(now))
      fail($sformatf("failover STATUS: halt %0d, model %0d", s.halt, lpt_model_failover_halt(now)));
  end
`endif
endtask

task automatic fo_expect_state(input int state0, input int state1, input int active, input bit halt,
                               input string what);
  fo_status_t s;
  fo_read_status(s);
  if (s.state[0] != state0 || s.state[1] != state1 || s.active != active || s.halt != halt)
    fail($sformatf("%s: sessions %0d/%0d active %0d halt %0d, expected %0d/%0d active %0d halt %0d", what,
                   s.state[0], s.state[1], s.active, s.halt, state0, state1, active, halt));
endtask

task automatic fo_expect_cause(input int session, input int cause, input string what);
  fo_status_t s;
  fo_read_status(s);
  if (s.cause[session] != cause)
    fail($sformatf("%s: session %0d cause %0d, expected %0d", what, session, s.cause[session], cause));
endtask

// trading set-up with both sessions open, session 1 standby
task automatic fo_start(input string file, input bit enable = 1, input int limit = 1_000_000,
                        input bit standby = 1);
  session_contract = 0;
  review_start();
  stream_ready_draw();
  port3_used = 1;
  wait_lock(OrderPort1);
  session_rx_open();
  fo_rx1_open();
  session_configure();
  fo_session1_configure();
  fo_tx1_setup();
  if (file != "") fo_load(file);
  reg_write("risk", session_reg("LIMIT"), limit);
  if (standby) fo_command(FoStandby, 1);
  if (enable) reg_write("failover", "CONTROL", 1, 2);
  repeat (10) @(posedge clk);
  fo_expect_state(SessActive, standby ? SessStandby : SessDown, 0, 0, "set-up");
endtask

// frames on each order port
function automatic int fo_frames_on(input int port);
  return tx_decoder[port].frames.size();
endfunction

function automatic lpt_tb_tx_frame fo_last_frame(input int port);
  return tx_decoder[port].frames[tx_decoder[port].frames.size() - 1];
endfunction

// one buy or sell, expected on port (2 or 3), or on neither with port -1
task automatic fo_fire(input bit sell, input int port, output logic [63:0] id, input string what,
                       input fcs_e fcs = FcsGood);
  int base[2];
  base[0] = fo_frames_on(FutPort);
  base[1] = fo_frames_on(OrderPort1);
  if (sell) send_feed(0, '{cash(CashIdA, 460), filler(40), cash(CashIdA, 500)});
  else send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
  wait_serdes_idle(0);
  repeat (80) @(posedge clk);
  id = '1;
  for (int k = 0; k < 2; k++) begin
    int p = k ? OrderPort1 : FutPort;
    int expected = (p == port) ? 1 : 0;
    if (fo_frames_on(p) - base[k] != expected)
      fail($sformatf("%s: %0d orders on port %0d, expected %0d", what, fo_frames_on(p) - base[k], p, expected));
    else if (expected == 1) begin
      lpt_tb_tx_frame f = fo_last_frame(p);
      id = frame_order_id(f);
      if (frame_price(f) != (sell ? SessionSellPrice : SessionBuyPrice))
        fail($sformatf("%s: price %0d on port %0d", what, frame_price(f), p));
      if (f.fcs != fcs) fail($sformatf("%s: fcs %s on port %0d, expected %s", what, f.fcs.name(), p, fcs.name()));
    end
  end
endtask

// the newest order report, with the resolve and session fields of beat 5
function automatic bit fo_last_report(output lpt_tb_axis_record r);
  collect_records();
  for (int i = u_axis.records.size() - 1; i >= 0; i--)
    if (u_axis.records[i].beats[0][7:0] == 8'h02 && u_axis.records[i].beats.size() == 14) begin
      r = u_axis.records[i];
      return 1;
    end
  return 0;
endfunction

function automatic int report_resolve(input lpt_tb_axis_record r);
  return int'(r.beats[5][49:48]);
endfunction

function automatic int report_session(input lpt_tb_axis_record r);
  return int'(r.beats[5][50]);
endfunction

task automatic fo_expect_last_report(input logic [63:0] id, input int resolve, input int session, input string what);
  lpt_tb_axis_record r;
  if (!fo_last_report(r)) begin
    fail($sformatf("%s: no order report", what));
    return;
  end
  if (id != '1 && r.beats[1] != id) fail($sformatf("%s: last report of order %h, expected %h", what, r.beats[1], id));
  if (report_resolve(r) != resolve || report_session(r) != session)
    fail($sformatf("%s: report resolve %0d session %0d, expected %0d and %0d", what, report_resolve(r),
                   report_session(r), resolve, session));
endtask

// events of the failover unit since a mark
function automatic int fo_events_since(input int mark, input logic [7:0] code, input int source = EvSrcFailover);
  int n = 0;
  collect_records();
  for (int i = mark; i < events_seen.size(); i++)
    if (events_seen[i].code == code && events_seen[i].source == source) n++;
  return n;
endfunction

function automatic int fo_event_mark();
  collect_records();
  return events_seen.size();
endfunction

task automatic fo_expect_events(input int mark, input logic [7:0] code, input int count, input string what);
  int n = fo_events_since(mark, code);
  if (n != count) fail($sformatf("%s: %0d events %h, expected %0d", what, n, code, count));
endtask

// position and open quantities of the contract, against the test and the model
task automatic fo_expect_position(input longint position, input longint open_buy, input longint open_sell,
                                  input string what);
  expect_position(position, open_buy, open_sell, what);
`ifdef TB_MODEL
  if (model_on) begin
    longint now = cycle - 2;
    longint model_position = lpt_model_risk_total(now, session_contract, 0);
    longint model_buy = lpt_model_risk_total(now, session_contract, 1);
    longint model_sell = lpt_model_risk_total(now, session_contract, 2);
    if (model_position != position || model_buy != open_buy || model_sell != open_sell)
      fail($sformatf("%s: model position %0d open buy %0d sell %0d, test %0d, %0d and %0d", what, model_position,
                     model_buy, model_sell, position, open_buy, open_sell));
  end
`endif
endtask

// failover counters of both sessions against the model
string fo_counter_regs[5][2] = '{
  '{"failover", "FAILOVERS_"}, '{"order_tx", "FAIL_PURGED"}, '{"order_tx", "FAIL_POISONED"},
  '{"risk", "ORPHANED_"}, '{"risk", "NOT_APPLIED_"}
};

task automatic fo_read_counter(input int which, input int session, output logic [31:0] value);
  string unit = fo_counter_regs[which][0];
  string name = fo_counter_regs[which][1];
  if (unit == "order_tx") reg_read(unit, name, value, session);
  else reg_read(unit, $sformatf("%s%0d", name, session), value, (unit == "failover") ? 2 : 0);
endtask

task automatic fo_expect_counter(input int which, input int session, input int expected, input string what);
  logic [31:0] value;
  fo_read_counter(which, session, value);
  if (value != expected)
    fail($sformatf("%s: %s%0d reads %0d, expected %0d", what, fo_counter_regs[which][1], session, value, expected));
endtask

task automatic fo_model_counters(input string what);
`ifdef TB_MODEL
  logic [31:0] value;
  if (!model_on) return;
  for (int s = 0; s < 2; s++)
    for (int which = 0; which < 5; which++) begin
      longint expected;
      fo_read_counter(which, s, value);
      expected = lpt_model_session_counter_of(cycle - 2, s, 40 + which);
      if (longint'(value) != expected)
        fail($sformatf("%s: %s of session %0d reads %0d, model %0d", what, fo_counter_regs[which][1], s, value,
                       expected));
    end
`endif
endtask

// reopen a session that went down by a failure and make it standby again
task automatic fo_reopen(input int session, input logic [31:0] pointer);
  reg_write("session", "TIMEOUT", 0, session);
  reg_write("session", "RCV_PTR", pointer, session);
  reg_write("session", "CONTROL", 3, session);
  fo_command(FoStandby, session);
  repeat (10) @(posedge clk);
endtask

task automatic fo_finish(input string what);
  repeat (300) @(posedge clk);
  collect_records();
  fo_model_counters(what);
  if (session_rx_fd != 0) $fclose(session_rx_fd);
  if (fo_rx1_fd != 0) $fclose(fo_rx1_fd);
  note($sformatf("%s: %0d orders on port 2, %0d on port 3", what, fo_frames_on(FutPort), fo_frames_on(OrderPort1)));
endtask

// cover hooks from the report stream, one record a cycle on the falling edge so that lpt_tb_cover samples
// stable values. A record takes at least three beats, so the cursor never falls behind.
int fo_cover_cursor;

function automatic void fo_cover_record(input lpt_tb_axis_record r);
  if (r.beats[0][7:0] == 8'h01 && r.beats.size() == 3 && r.beats[0][31:24] == EvSrcFailover) begin
    if (r.beats[0][23:16] == EvSessionDown) begin
      fo_cover_session = int'(r.beats[2][0]);
      fo_cover_cause = int'(r.beats[2][6:4]);
      fo_cover_down = 1;
    end else if (r.beats[0][23:16] == EvSwitchRefused) begin
      fo_cover_refusal = int'(r.beats[2][15:12]);
      fo_cover_refused = 1;
    end
  end else if (r.beats[0][7:0] == 8'h02 && r.beats.size() == 14) begin
    fo_cover_resolve = report_resolve(r);
    fo_cover_session = report_session(r);
    fo_cover_report = 1;
  end else if (r.beats[0][7:0] == 8'h03 && r.beats.size() == 3) begin
    fo_cover_outcome = int'(r.beats[0][19:16]);
    fo_cover_not_applied = r.beats[0][21];
    fo_cover_session = int'(r.beats[0][20]);
    fo_cover_response = 1;
  end
endfunction

always @(negedge clk) begin
  fo_cover_down = 0;
  fo_cover_report = 0;
  fo_cover_response = 0;
  fo_cover_refused = 0;
  if (fo_cover_cursor > u_axis.records.size()) fo_cover_cursor = 0;
  if (fo_cover_cursor < u_axis.records.size()) fo_cover_record(u_axis.records[fo_cover_cursor++]);
end
