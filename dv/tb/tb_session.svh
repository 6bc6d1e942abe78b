// order session frames from dv/tests/gen_session.py, by tag
lpt_tb_frame session_frames[string];
string session_steps[$];
logic [31:0] session_recv_start = 32'h2000_0000;
logic [31:0] session_recv_end;
int session_rx_fd;

localparam int SessionBuyPrice = 1011;
localparam int SessionSellPrice = 999;

task automatic session_load(input string file);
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
    end else if (word == "response") begin
      int index, msg_type, kind, id_off, price_off, size_off, leaves_off;
      code = $fscanf(fd, "%d %d %d %d %d %d %d", index, msg_type, kind, id_off, price_off, size_off, leaves_off);
      session_template(index, msg_type, kind, id_off, price_off, size_off, leaves_off);
    end else if (word == "frame") begin
      lpt_tb_frame f = new();
      int port, length, count;
      string tag;
      code = $fscanf(fd, "%d %d %s", port, length, tag);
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
      session_frames[tag] = f;
    end else if (word == "step") begin
      code = $fgets(line, fd);
      session_steps.push_back(line);
    end else if (word == "expect_recv") begin
      code = $fscanf(fd, "%d", session_recv_end);
    end else begin
      fail($sformatf("case file %s: unknown directive %s", path, word));
      break;
    end
  end
  $fclose(fd);
  note($sformatf("%s: %0d session frames", path, session_frames.num()));
endtask

// response template of port 2
task automatic session_template(input int index, input int msg_type, input int kind, input int id_off,
                                input int price_off, input int size_off, input int leaves_off);
  logic [31:0] status;
  logic [1:0] resp;
  reg_write("decoder", "TMPL_KIND", kind, FutPort);
  reg_write("decoder", "TMPL_ID", 0, FutPort);
  reg_write("decoder", "TMPL_PRICE", (price_off >= 0) ? {1'b1, 15'h0, 16'(price_off)} : 0, FutPort);
  reg_write("decoder", "TMPL_SIZE", (size_off >= 0) ? {1'b1, 15'h0, 16'(size_off)} : 0, FutPort);
  reg_write("decoder", "TMPL_SIDE", 0, FutPort);
  reg_write("decoder", "TMPL_ORDER_ID", {1'b1, 15'h0, 16'(id_off)}, FutPort);
  if (reg_index.exists("decoder.TMPL_LEAVES"))
    reg_write("decoder", "TMPL_LEAVES", (leaves_off >= 0) ? {1'b1, 15'h0, 16'(leaves_off)} : 0, FutPort);
  u_axil.write(reg_addr("decoder", "TMPL_CMD", FutPort), 32'(index), resp);
  if (resp !== 2'b00) fail($sformatf("response template %0d refused with %b", index, resp));
  reg_read("decoder", "TMPL_STATUS", status, FutPort);
  if (status[2:0] != 0) fail($sformatf("response template %0d load code %0d", index, status[2:0]));
  reg_write("decoder", $sformatf("TYPE_%0d", index), {23'h0, 1'b1, 8'(msg_type)}, FutPort);
endtask

// capture of the session frames sent to port 2, stamped at their last block
function automatic void session_rx_open();
  string path;
  if (!$value$plusargs("pcap=%s", path)) return;
  session_rx_fd = $fopen({path, ".rx"}, "wb");
  if (session_rx_fd == 0) begin
    fail($sformatf("cannot open %s.rx", path));
    return;
  end
  session_rx_word(32'hA1B2_3C4D);
  $fwrite(session_rx_fd, "%c%c%c%c", 8'd2, 8'd0, 8'd4, 8'd0);
  session_rx_word(0);
  session_rx_word(0);
  session_rx_word(65535);
  session_rx_word(1);
endfunction

function automatic void session_rx_word(input logic [31:0] value);
  $fwrite(session_rx_fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
endfunction

function automatic void session_rx_record(input lpt_tb_frame f);
  longint unsigned ns;
  if (session_rx_fd == 0) return;
  ns = longint'(real'(f.end_cycle()) * ClockPeriodNs);
  session_rx_word(32'(ns / 1_000_000_000));
  session_rx_word(32'(ns % 1_000_000_000));
  session_rx_word(f.data.size());
  session_rx_word(f.data.size());
  foreach (f.data[i]) $fwrite(session_rx_fd, "%c", f.data[i]);
endfunction

function automatic lpt_tb_frame session_frame(input string tag);
  lpt_tb_frame f;
  if (!session_frames.exists(tag)) begin
    fail($sformatf("no session frame %s", tag));
    return null;
  end
  // a frame can be sent more than once, so each send gets its own copy
  f = new();
  f.port = FutPort;
  f.tag = tag;
  f.data = session_frames[tag].data;
  return f;
endfunction

// one session frame, sent and settled
task automatic session_send(input string tag, input int settle = 120);
  lpt_tb_frame f = session_frame(tag);
  if (f == null) return;
  serdes[FutPort].push(f);
  wait_serdes_idle(FutPort);
  session_rx_record(f);
  repeat (settle) @(posedge clk);
endtask

// contract of the futures instrument, from the seed, so that seeds above 1 trade on the other contracts
int session_contract = 0;

function automatic string session_reg(input string name);
  return $sformatf("C%0d_%s", session_contract, name);
endfunction

// the set-up of contract 0 moved to the session's contract, and the opening book sent again
task automatic session_use_contract();
  if (session_contract == 0) return;
  reg_write("decision", "C0_ENABLE", 0);
  reg_write("book", "C0_VALID", 0);
  reg_write("book", session_reg("INST_ID"), FutId);
  reg_write("book", session_reg("VALID"), 1);
  reg_write("decision", session_reg("INDEX"), {18'h0, 6'd0, 5'h0, 3'(TradeIndex)});
  reg_write("decision", session_reg("RATIO"), 32'h0100_0000);
  reg_write("decision", session_reg("COOLDOWN"), 0);
  reg_write64("decision", session_reg("BUY_THR"), 64'(BuyThreshold) << 16);
  reg_write64("decision", session_reg("SELL_THR"), 64'(SellThreshold) << 16);
  reg_write64("decision", session_reg("HYST"), 64'(Hysteresis) << 16);
  reg_write("decision", session_reg("AGGR"), Aggression);
  reg_write("decision", session_reg("CLIP"), Clip);
  reg_write("order_tx", $sformatf("INSTRUMENT_%0d", session_contract), 32'h0000_BEEF);
  reg_write("decision", session_reg("ENABLE"), 1);
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
endtask

// tready of the record stream in the session and filter tests, one rate a seed
localparam int StreamReadyLow = 300;
localparam int StreamReadyHigh = 900;

function automatic void stream_ready_draw();
  lpt_tb_rng rng = new(seed * 131 + 17);
  u_axis.ready_permille = rng.range(StreamReadyLow, StreamReadyHigh);
  note($sformatf("stream tready %0d permille", u_axis.ready_permille));
endfunction

task automatic session_start(input string file, input int limit = 1_000_000);
  session_contract = int'((seed - 1) % Cfg.NumContracts);
  review_start();
  stream_ready_draw();
  session_use_contract();
  session_rx_open();
  session_configure();
  session_load(file);
  reg_write("risk", session_reg("LIMIT"), limit);
  note($sformatf("session on contract %0d", session_contract));
endtask

// the order session's four-tuple and receive pointer, loaded while it is disabled
localparam logic [31:0] SessionLocalIp = 32'h0A01_0002;
localparam logic [31:0] SessionRemoteIp = 32'h0A01_0003;
localparam logic [15:0] SessionLocalPort = 16'd50000;
localparam logic [15:0] SessionRemotePort = 16'd8080;

task automatic session_configure();
  reg_write("session", "LOCAL_IP", SessionLocalIp);
  reg_write("session", "REMOTE_IP", SessionRemoteIp);
  reg_write("session", "PORTS", {SessionRemotePort, SessionLocalPort});
  reg_write("session", "RCV_PTR", session_recv_start);
  reg_write("session", "CONTROL", 1);
  reg_expect("session", "RCV_PTR", session_recv_start);
  reg_expect("session", "SPEC_PTR", session_recv_start);
endtask

task automatic session_clear_halt();
  reg_write("session", "CONTROL", 3);
  reg_expect("session", "STATUS", 0, 0, 32'h1);
endtask

task automatic expect_halt(input bit halted, input string what);
  logic [31:0] value;
  reg_read("session", "STATUS", value);
  if (value[0] !== halted) fail($sformatf("%s: session halted %b, expected %b", what, value[0], halted));
  reg_read("risk", "STATUS", value);
  if (value[2] !== halted) fail($sformatf("%s: risk session_halt %b, expected %b", what, value[2], halted));
endtask

task automatic expect_recv(input logic [31:0] expected, input string what);
  logic [31:0] value;
  reg_read("session", "RCV_PTR", value);
  if (value !== expected) fail($sformatf("%s: RCV_PTR %h, expected %h", what, value, expected));
  reg_read("order_tx", "RECV_PTR", value);
  if (value !== expected) fail($sformatf("%s: order_tx RECV_PTR %h, expected %h", what, value, expected));
endtask

function automatic logic [31:0] frame_seq(input string tag);
  lpt_tb_frame f = session_frames[tag];
  return {f.data[38], f.data[39], f.data[40], f.data[41]};
endfunction

// tcp payload bytes of a session frame with a 20-byte ipv4 header
function automatic int frame_payload(input string tag);
  lpt_tb_frame f = session_frames[tag];
  int total = {f.data[16], f.data[17]};
  return total - 20 - 4 * f.data[46][7:4];
endfunction

// one buy of Clip at SessionBuyPrice, or a sell at SessionSellPrice, and its order ID
task automatic session_fire(input bit sell, output logic [63:0] id, input string what, input bit expect_pass = 1);
  int base = orders_seen();
  if (sell) send_feed(0, '{cash(CashIdA, 460), filler(40), cash(CashIdA, 500)});
  else send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
  wait_serdes_idle(0);
  repeat (60) @(posedge clk);
  id = '1;
  if (!expect_pass) begin
    expect_no_order(base, what);
    return;
  end
  expect_one_order(base, sell, sell ? SessionSellPrice : SessionBuyPrice, what);
  if (orders_seen() == base + 1) id = frame_order_id(last_order());
endtask

task automatic session_expect_id(input logic [63:0] id, input int counter, input int entry, input string what);
  if (id !== {58'(counter), 6'(entry)})
    fail($sformatf("%s: order ID %h, expected counter %0d entry %0d", what, id, counter, entry));
endtask

task automatic expect_position(input longint position, input longint open_buy, input longint open_sell,
                               input string what);
  logic [31:0] low;
  logic [31:0] high;
  longint seen_position;
  longint seen_buy;
  longint seen_sell;
  reg_read("risk", session_reg("POS_LO"), low);
  reg_read("risk", session_reg("POS_HI"), high);
  seen_position = {high, low};
  reg_read("risk", session_reg("OPEN_BUY_LO"), low);
  reg_read("risk", session_reg("OPEN_BUY_HI"), high);
  seen_buy = {high, low};
  reg_read("risk", session_reg("OPEN_SELL_LO"), low);
  reg_read("risk", session_reg("OPEN_SELL_HI"), high);
  seen_sell = {high, low};
  if (seen_position != position || seen_buy != open_buy || seen_sell != open_sell)
    fail($sformatf("%s: position %0d open buy %0d sell %0d, expected %0d, %0d and %0d", what, seen_position,
                   seen_buy, seen_sell, position, open_buy, open_sell));
endtask

task automatic expect_refusal(input int code, input string what);
  logic [31:0] value;
  reg_read("risk", "LAST_REFUSE", value);
  if (value[7:0] != code) fail($sformatf("%s: refusal code %0d, expected %0d", what, value[7:0], code));
endtask

function automatic logic [31:0] order_ack(input lpt_tb_tx_frame f);
  logic [31:0] ack = '0;
  for (int b = 0; b < 4; b++) if (f.data.size() > OffAck + b) ack[31-8*b-:8] = f.data[OffAck + b];
  return ack;
endfunction

`ifdef TB_MODEL
import "DPI-C" function longint lpt_model_session_counter(input longint now, input int id);
import "DPI-C" function int lpt_model_resp_state(input longint now);
import "DPI-C" function void lpt_model_drop_done(input int port, input int id);
`endif

// counters of the session, the response queue, the decoder and the parser of port 2, by the model's counter id
string session_counters[16][3] = '{
  '{"session", "SEG_IN_ORDER", "0"}, '{"session", "SEG_OUT_OF_ORDER", "0"}, '{"session", "SEG_DUPLICATE", "0"},
  '{"session", "SEG_TRIMMED", "0"}, '{"session", "SEG_RESET", "0"}, '{"session", "SEG_FIN", "0"},
  '{"session", "SEG_DROPPED", "0"}, '{"session", "SEG_COMMITTED", "0"}, '{"risk", "RESP_APPLIED", "0"},
  '{"risk", "RESP_DROPPED", "0"}, '{"risk", "RESP_IGNORED", "0"}, '{"risk", "RESP_LOST", "0"},
  '{"decoder", "CNT_RESPONSES", "2"}, '{"risk", "RESP_LEVEL", "0"}, '{"parser", "DROP_TCP", "2"},
  '{"parser", "DROP_TCP_HEADER", "2"}
};

// the other parser and decoder counters of port 2, from model counter id 17 on
string session_port_counters[19][2] = '{
  '{"parser", "FRAMES"}, '{"parser", "ACCEPTED"}, '{"parser", "DROP_ETHERTYPE"}, '{"parser", "DROP_IP_HEADER"},
  '{"parser", "DROP_LENGTH"}, '{"parser", "DROP_FRAGMENT"}, '{"parser", "DROP_PROTOCOL"}, '{"parser", "DROP_CHECKSUM"},
  '{"parser", "DROP_UDP_LENGTH"}, '{"parser", "DROP_GROUP"}, '{"parser", "SHORT"}, '{"decoder", "CNT_MESSAGES"},
  '{"decoder", "CNT_DUPLICATES"}, '{"decoder", "CNT_TYPE_MISSES"}, '{"decoder", "CNT_GAPS"},
  '{"decoder", "CNT_MALFORMED"}, '{"decoder", "CNT_RECORDS"}, '{"decoder", "CNT_BAD_VERDICTS"},
  '{"decoder", "CNT_EVENT_DROPS"}
};

// counters read while port 2 is quiet, against the model
task automatic session_model_counters(input string what);
`ifdef TB_MODEL
  logic [31:0] value;
  longint expected;
  string seen = "";
  if (!model_on) return;
  foreach (session_counters[i]) begin
    reg_read(session_counters[i][0], session_counters[i][1], value, session_counters[i][2].atoi());
    expected = lpt_model_session_counter(cycle - 2, i);
    if (longint'(value) != expected)
      fail($sformatf("%s: %s.%s reads %0d, model %0d", what, session_counters[i][0], session_counters[i][1], value,
                     expected));
    seen = {seen, $sformatf(" %0d", value)};
  end
  seen = {seen, " |"};
  foreach (session_port_counters[i]) begin
    reg_read(session_port_counters[i][0], session_port_counters[i][1], value, FutPort);
    expected = lpt_model_session_counter(cycle - 2, 17 + i);
    if (longint'(value) != expected)
      fail($sformatf("%s: %s.%s of port 2 reads %0d, model %0d", what, session_port_counters[i][0],
                     session_port_counters[i][1], value, expected));
    seen = {seen, $sformatf(" %0d", value)};
  end
  note($sformatf("%s: counters against the model:%s", what, seen));
`endif
endtask

// RESP_STATE of port 2 against the model, in any cycle
task automatic session_model_resp_state(input string what, output logic [31:0] value);
  reg_read("decoder", "RESP_STATE", value, FutPort);
`ifdef TB_MODEL
  if (model_on) begin
    logic [31:0] expected = 32'(lpt_model_resp_state(cycle - 2));
    if (value !== expected) fail($sformatf("%s: RESP_STATE %b, model %b", what, value[3:0], expected[3:0]));
  end
`endif
endtask

task automatic session_finish(input string what);
  logic [31:0] state;
  int drops;
  repeat (200) @(posedge clk);
  collect_records();
  stream_expect_drops(what, drops);
  session_model_counters(what);
  session_model_resp_state(what, state);
  if (session_rx_fd != 0) $fclose(session_rx_fd);
  note($sformatf("%s checks done", what));
endtask

// fill, then a buy refused at the limit
task automatic test_session_fill_limit();
  logic [63:0] id;
  session_start("session_fill_limit.txt", 2 * Clip);
  session_fire(0, id, "first buy");
  session_expect_id(id, 0, 0, "first buy");
  expect_position(0, Clip, 0, "first buy open");
  session_send("accept0");
  expect_position(0, Clip, 0, "accepted");
  session_send("fill0");
  expect_position(Clip, 0, 0, "filled");
  expect_free('1, "filled and done");

  session_fire(0, id, "second buy at the limit");
  session_expect_id(id, 1, 0, "second buy");
  expect_position(Clip, Clip, 0, "second buy open");
  session_fire(0, id, "third buy over the limit", 0);
  expect_refusal(8, "third buy");

  // filled to the limit, a sell still passes
  session_send("fill1");
  expect_position(2 * Clip, 0, 0, "second filled");
  session_fire(0, id, "buy at a full position", 0);
  expect_refusal(8, "buy at a full position");
  session_fire(1, id, "sell from a full position");
  session_expect_id(id, 2, 0, "sell");
  expect_position(2 * Clip, 0, Clip, "sell open");

  // a sell fill takes from the position, and the done releases the rest
  session_send("fill_sell");
  expect_position(2 * Clip - 3, 0, 0, "sell filled in part and done");
  session_fire(0, id, "buy over the limit from a long 7", 0);
  expect_refusal(8, "buy over the limit from a long 7");
  session_finish("fill and limit");
endtask

task automatic test_session_partial_fills();
  logic [63:0] id;
  session_start("session_partial_fills.txt");
  session_fire(0, id, "buy");
  session_send("part1");
  expect_position(2, 3, 0, "first partial fill");
  expect_free(~64'h1, "entry held after a partial fill");
  session_send("part2");
  expect_position(3, 2, 0, "second partial fill");
  session_send("part3");
  expect_position(5, 0, 0, "last fill and done");
  expect_free('1, "entry free after done");

  // two orders filled in one segment
  session_fire(0, id, "buy on entry 0");
  session_expect_id(id, 1, 0, "buy on entry 0");
  session_fire(0, id, "buy on entry 1");
  session_expect_id(id, 2, 1, "buy on entry 1");
  session_send("both");
  expect_position(5 + 8, 2, 0, "fills of two orders in one segment");
  expect_free(~64'h3, "both entries held");
  session_finish("partial fills");
endtask

task automatic test_session_done_cancel_reject();
  logic [63:0] id;
  session_start("session_done_cancel_reject.txt");
  for (int k = 0; k < 3; k++) begin
    session_fire(0, id, "buy");
    session_expect_id(id, k, k, "buy");
  end
  expect_position(0, 3 * Clip, 0, "three open");
  session_send("close");
  expect_position(2, 0, 0, "done, cancel and reject");
  expect_free('1, "every entry released");
  session_finish("done, cancel and reject");
endtask

task automatic test_session_unknown_stale();
  logic [63:0] id;
  session_start("session_unknown_stale.txt");
  session_fire(0, id, "buy");
  session_send("done0");
  expect_position(0, 0, 0, "done");
  session_fire(0, id, "buy reusing entry 0");
  session_expect_id(id, 1, 0, "reused entry");
  session_send("stale");
  expect_position(0, Clip, 0, "stale fill ignored");
  session_send("unknown");
  expect_position(0, Clip, 0, "unknown fill ignored");
  session_send("good");
  expect_position(2, 3, 0, "fill of the current order");
  session_send("stale_done");
  expect_position(2, 3, 0, "stale done ignored");
  expect_free(~64'h1, "entry 0 still held");
  session_finish("unknown and stale IDs");
endtask

task automatic test_session_segments();
  logic [63:0] id;
  logic [31:0] pointer;
  session_start("session_segments.txt");
  for (int k = 0; k < 3; k++) session_fire(0, id, "buy");
  session_send("s1");
  expect_position(1, 14, 0, "first segment");
  pointer = frame_seq("s1") + frame_payload("s1");
  expect_recv(pointer, "first segment");

  // a gap halts the session with the pointer kept
  session_send("s3_early");
  expect_position(1, 14, 0, "out-of-order segment");
  expect_recv(pointer, "out-of-order segment");
  expect_halt(1, "out-of-order segment");
  session_fire(1, id, "sell while halted", 0);
  session_clear_halt();
  expect_halt(0, "halt cleared");

  session_send("s2");
  expect_position(2, 13, 0, "second segment");
  session_send("s3");
  expect_position(3, 12, 0, "third segment in order");

  // duplicates change nothing, and an overlap is applied from the pointer without a halt
  session_send("s2_dup");
  session_send("s1_dup");
  expect_position(3, 12, 0, "duplicates");
  session_send("overlap");
  expect_position(4, 11, 0, "overlap trimmed to its new part");
  expect_halt(0, "duplicates and overlap");
  session_send("overlap_retry");
  expect_position(4, 11, 0, "new part resent from the old pointer");

  session_send("far_behind");
  expect_halt(0, "far behind");
  session_send("far_ahead");
  expect_halt(1, "far ahead");
  session_clear_halt();
  session_send("after");
  expect_position(5, 10, 0, "segment after the clear");
  expect_recv(session_recv_end, "last segment");
  reg_expect("session", "SEG_DUPLICATE", 4);
  reg_expect("session", "SEG_TRIMMED", 1);
  reg_expect("session", "SEG_OUT_OF_ORDER", 2);
  session_finish("segments");
endtask

task automatic test_session_rst_fin();
  logic [63:0] id;
  logic [31:0] pointer;
  session_start("session_rst_fin.txt");
  session_fire(0, id, "buy");
  session_send("fill0");
  expect_position(2, 3, 0, "fill before the reset");
  pointer = frame_seq("fill0") + frame_payload("fill0");

  // a reset halts, and a segment while halted is dropped
  session_send("rst");
  expect_halt(1, "reset");
  session_fire(1, id, "sell after the reset", 0);
  session_send("fill_after_rst");
  expect_position(2, 3, 0, "segment while halted");
  expect_recv(pointer, "segment while halted");
  session_clear_halt();
  session_send("fill_after_rst");
  expect_position(3, 2, 0, "segment after the clear");
  pointer += frame_payload("fill_after_rst");

  // a syn is a reset too
  session_send("syn");
  expect_halt(1, "syn");
  session_clear_halt();

  // a fin in order is applied, takes one sequence number and halts
  session_send("fin");
  expect_position(4, 1, 0, "fin with a fill");
  expect_recv(pointer + frame_payload("fin") + 1, "fin");
  expect_halt(1, "fin");
  session_fire(0, id, "buy after the fin", 0);
  session_clear_halt();
  session_fire(1, id, "sell after the clear");
  reg_expect("session", "SEG_RESET", 2);
  reg_expect("session", "SEG_FIN", 1);
  session_finish("reset and fin");
endtask

task automatic test_session_bad_frames();
  logic [63:0] id;
  session_start("session_bad_frames.txt");
  session_fire(0, id, "buy");
  session_send("bad_fcs");
  expect_position(0, Clip, 0, "fill in a frame with a bad fcs");
  session_send("good_fcs");
  expect_position(2, 3, 0, "its good copy");
  session_send("bad_tcp");
  expect_position(2, 3, 0, "fill with a bad tcp checksum");
  session_send("good_tcp");
  expect_position(3, 2, 0, "its good copy");
  session_send("options");
  expect_position(4, 1, 0, "segment with options");

  // a wrong port, a data offset of 4 and a disabled session are no session segments
  begin
    logic [31:0] drop_tcp;
    logic [31:0] drop_header;
    reg_read("parser", "DROP_TCP", drop_tcp, FutPort);
    reg_read("parser", "DROP_TCP_HEADER", drop_header, FutPort);
    session_send("wrong_port");
    session_send("short_header");
    reg_write("session", "CONTROL", 0);
    session_send("while_disabled");
    reg_write("session", "CONTROL", 1);
    expect_position(4, 1, 0, "frames outside the session");
    reg_expect("parser", "DROP_TCP", drop_tcp + 2, FutPort);
    reg_expect("parser", "DROP_TCP_HEADER", drop_header + 1, FutPort);
  end
  session_send("last");
  expect_position(5, 0, 0, "segment after the session is enabled again");
  expect_recv(session_recv_end, "bad frames");
  session_finish("bad frames");
endtask

task automatic test_review_dr6_response_queue();
  logic [63:0] id;
  lpt_tb_frame full;
  lpt_tb_frame rest;
  session_start("session_dr6.txt");
  for (int k = 0; k < 64; k++) begin
    session_fire(0, id, "DR-6 order");
    session_expect_id(id, k, k, "DR-6 order");
  end
  expect_position(0, 64 * Clip, 0, "DR-6 64 open orders");

  // the rest follows the full segment before its verdict
  full = session_frame("dr6_full");
  rest = session_frame("dr6_rest");
  serdes[FutPort].push(full);
  serdes[FutPort].push(rest);
  wait_serdes_idle(FutPort);
  session_rx_record(full);
  session_rx_record(rest);
  if (rest.start_cycle() > full.end_cycle() + 8)
    fail($sformatf("DR-6: second segment started %0d cycles after the first ended", rest.start_cycle() - full.end_cycle()));
  repeat (600) @(posedge clk);
  expect_position(64 * Clip, 0, 0, "DR-6 every fill applied");
  expect_free('1, "DR-6 every entry released");
  reg_expect("risk", "STATUS", 0, 0, 32'hF);
  reg_expect("risk", "RESP_LOST", 0);
  reg_expect("risk", "RESP_APPLIED", 128);
  reg_expect("risk", "RESP_LEVEL", 0);
  expect_recv(session_recv_end, "DR-6");
  session_fire(0, id, "DR-6 order after the responses");
  session_finish("DR-6");
endtask

// one frame of 300 responses outruns the 256-entry queue
task automatic test_session_full_queue();
  logic [63:0] id;
  logic [31:0] value;
  session_start("session_full_queue.txt");
  session_fire(0, id, "buy");
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, FutPort);
  session_send("flood", 800);
  reg_expect("risk", "RESP_LOST", 300 - 256);
  reg_read("risk", "STATUS", value);
  if (value[3] !== 1'b1) fail($sformatf("risk STATUS %h after a lost response, expected queue_full", value));

  // the response records outrun their queue of 32, and every response is still applied
  begin
    int drops;
    stream_expect_drops("full queue", drops);
    reg_read("event_log", "RESP_DROPS", value);
    if (value == 0) fail("full queue: no response record dropped");
    session_model_counters("full queue after the flood");
  end
  session_fire(0, id, "buy after a full queue", 0);
  if (count_events(8'h32, 8) != 1)
    fail($sformatf("%0d queue-full events, expected one", count_events(8'h32, 8)));
  reg_write("risk", "STATUS", 32'h8);
  reg_expect("risk", "STATUS", 0, 0, 32'h8);
  session_fire(1, id, "sell after the clear");
  session_finish("full queue");
endtask

task automatic test_session_split();
  logic [63:0] id;
  session_start("session_split.txt");
  session_fire(0, id, "buy");
  session_send("split_a5");
  expect_position(0, Clip, 0, "first part");
  session_send("split_b5");
  expect_position(3, 2, 0, "second part");
  // the second fill is larger than what remains, so position takes 3 and open quantity 2
  session_send("split_a30");
  session_send("split_b30");
  expect_position(6, 0, 0, "split inside the fill");
  session_finish("split response");
endtask

// a buy fill at a sweep of distances from a sell check on the same contract
task automatic test_session_same_cycle();
  logic [63:0] id;
  int passed = 0;
  int refused = 0;
  session_start("session_same_cycle.txt", Clip + 1);
  for (int k = 0; k < 48; k++) begin
    lpt_tb_frame release_frame = session_frame($sformatf("release%0d", k));
    int base;
    // short by 2: a sell of 5 passes only once the buy fill of 1 is in the position
    reg_write("risk", session_reg("POS_LO"), 32'hFFFF_FFFE);
    reg_write("risk", session_reg("POS_HI"), 32'hFFFF);
    session_fire(0, id, "open buy");
    session_expect_id(id, 2 * k, 0, "open buy");
    base = orders_seen();
    // the fill reaches the totals about 12 offsets in, so the sweep covers both sides
    if (k < 16) begin
      serdes[FutPort].push(release_frame);
      repeat (16 - k) @(posedge clk);
      send_feed(0, '{cash(CashIdA, 460), filler(40), cash(CashIdA, 500)});
    end else begin
      send_feed(0, '{cash(CashIdA, 460), filler(40), cash(CashIdA, 500)});
      repeat (k - 16) @(posedge clk);
      serdes[FutPort].push(release_frame);
    end
    wait_serdes_idle(0);
    wait_serdes_idle(FutPort);
    session_rx_record(release_frame);
    repeat (300) @(posedge clk);
    if (orders_seen() == base) begin
      refused++;
      session_fire(1, id, "sell after the fill");
    end else begin
      passed++;
      id = frame_order_id(last_order());
    end
    release_order(id);
    repeat (20) @(posedge clk);
  end
  note($sformatf("sell beside a fill: %0d passed, %0d refused", passed, refused));
  if (passed == 0 || refused == 0) fail("the sweep did not cross the cycle of the fill");
  session_finish("fill beside an order");
endtask

task automatic test_orders_session_ack();
  logic [63:0] id;
  session_start("session_ack.txt");
  for (int k = 0; k < 6; k++) begin
    session_fire(0, id, "buy");
    session_expect_id(id, k, 0, "buy");
    if (k == 0 && order_ack(last_order()) != session_recv_start)
      fail($sformatf("first order acknowledges %h, expected %h", order_ack(last_order()), session_recv_start));
    session_send($sformatf("ack%0d", k), 250);
    if (k == 2) session_send("ack_bad", 250);
  end
  session_fire(0, id, "last buy");
  if (order_ack(last_order()) != session_recv_end)
    fail($sformatf("last order acknowledges %h, expected %h", order_ack(last_order()), session_recv_end));
  expect_recv(session_recv_end, "after the last segment");
  session_finish("acknowledgment numbers");
endtask

// a restart of the venue: syn-ack, new pointer, RESP_RESET, clear
task automatic test_session_open();
  logic [63:0] id;
  logic [31:0] isn;
  bit seen = 0;
  session_start("session_open.txt");
  isn = frame_seq("synack");
  session_fire(0, id, "buy");
  session_send("half");
  expect_recv(session_recv_start + frame_payload("half"), "half a message");

  // a pointer write is ignored while the session runs
  reg_write("session", "RCV_PTR", 32'h1234_5678);
  expect_recv(session_recv_start + frame_payload("half"), "pointer write while running");

  session_send("synack");
  expect_halt(1, "syn-ack");
  collect_records();
  foreach (side_records_seen[i])
    if (side_records_seen[i].beats[0][7:0] == 8'h04 && side_records_seen[i].beats[0][10:8] == 3'd4 &&
        side_records_seen[i].beats[1][31:0] == isn) seen = 1;
  if (!seen) fail($sformatf("no reset segment record with sequence %h", isn));
  reg_write("session", "RCV_PTR", isn + 1);
  expect_recv(isn + 1, "new initial sequence number");
  reg_expect("session", "SPEC_PTR", isn + 1);
  reg_write("decoder", "RESP_RESET", 1, FutPort);
  session_clear_halt();
  session_send("fill_new");
  expect_position(2, 3, 0, "first fill of the new stream");
  session_send("fill_next");
  expect_position(3, 2, 0, "second fill of the new stream");
  expect_recv(session_recv_end, "new stream");
  session_finish("session open");
endtask

// halt events of the session with a cause of lost responses, each checked for its segment
function automatic int session_lost_halts(input int cause, input logic [31:0] seq, input int kind);
  int n = 0;
  collect_records();
  foreach (events_seen[i]) begin
    if (events_seen[i].code != EvSessionHalt || events_seen[i].source != EvSrcSession) continue;
    if (events_seen[i].data[39:36] != 4'(cause)) continue;
    n++;
    if (events_seen[i].data[31:0] !== seq || events_seen[i].data[42:40] != 3'(kind))
      fail($sformatf("halt event of cause %0d: kind %0d sequence %h, expected kind %0d sequence %h", cause,
                     events_seen[i].data[42:40], events_seen[i].data[31:0], kind, seq));
  end
  return n;
endfunction

// malformed responses fail their segment and halt trading until the host clears it and the venue sends it again
task automatic test_session_malformed();
  logic [63:0] id;
  logic [31:0] pointer;
  session_start("session_malformed.txt");
  session_fire(0, id, "buy");
  session_send("too_short");
  expect_position(0, Clip, 0, "message shorter than 8 bytes");
  expect_recv(session_recv_start, "message shorter than 8 bytes");
  expect_halt(1, "message shorter than 8 bytes");
  session_fire(0, id, "buy after a message shorter than 8 bytes", 0);
  session_clear_halt();
  session_send("retry1");
  expect_position(1, 4, 0, "segment sent again");
  pointer = frame_seq("below_extent");
  session_send("below_extent");
  expect_position(1, 4, 0, "message shorter than its template");
  expect_recv(pointer, "message shorter than its template");
  expect_halt(1, "message shorter than its template");
  session_clear_halt();
  session_send("retry2");
  expect_position(2, 3, 0, "segment sent again");
  expect_halt(0, "malformed responses sent again");
  if (count_events(EvMalformed, EvSrcDecoder + FutPort) != 2)
    fail($sformatf("%0d malformed events on port 2, expected 2", count_events(EvMalformed, EvSrcDecoder + FutPort)));
  if (session_lost_halts(5, session_recv_start, SegInOrder) != 1) fail("no single halt event of cause 5");
  if (session_lost_halts(6, pointer, SegInOrder) != 1) fail("no single halt event of cause 6");
  expect_recv(session_recv_end, "malformed responses");
  session_fire(0, id, "buy after the malformed responses");
  session_finish("malformed responses");
endtask

// RR-5: the venue sends a fill shorter than its template's extent again and again
task automatic test_review_rr5_malformed_loop();
  logic [63:0] id;
  logic [31:0] pointer;
  session_start("session_rr5.txt");
  session_fire(0, id, "RR-5 buy on entry 0");
  session_expect_id(id, 0, 0, "RR-5 buy on entry 0");
  session_fire(0, id, "RR-5 buy on entry 1");
  session_expect_id(id, 1, 1, "RR-5 buy on entry 1");
  session_send("a");
  expect_position(2, 2 * Clip - 2, 0, "RR-5 fill before the short one");
  pointer = frame_seq("b_short");
  expect_recv(pointer, "RR-5 fill before the short one");

  // the short fill halts at its segment's verdict
  session_send("b_short");
  expect_halt(1, "RR-5 short fill");
  expect_recv(pointer, "RR-5 short fill");
  reg_expect("session", "SPEC_PTR", pointer);
  expect_position(2, 2 * Clip - 2, 0, "RR-5 short fill");
  if (session_lost_halts(6, pointer, SegInOrder) != 1) fail("RR-5: no single halt event of cause 6");
  session_fire(0, id, "RR-5 buy after the short fill", 0);

  // sent again while halted, it is dropped before the decoder
  session_send("b_short");
  expect_halt(1, "RR-5 short fill while halted");
  if (count_events(EvMalformed, EvSrcDecoder + FutPort) != 1)
    fail($sformatf("RR-5: %0d malformed events after a dropped copy, expected 1",
                   count_events(EvMalformed, EvSrcDecoder + FutPort)));

  // a clear alone lets the same bytes in, which halt once more
  session_clear_halt();
  session_send("b_short");
  expect_halt(1, "RR-5 short fill after the clear");
  expect_recv(pointer, "RR-5 short fill after the clear");
  expect_position(2, 2 * Clip - 2, 0, "RR-5 short fill after the clear");
  if (session_lost_halts(6, pointer, SegInOrder) != 2) fail("RR-5: no second halt event of cause 6");
  session_fire(1, id, "RR-5 sell after the second halt", 0);

  // the good copy and the segment behind it release every order
  session_clear_halt();
  session_send("b");
  expect_halt(0, "RR-5 good copy");
  expect_position(3, Clip, 0, "RR-5 good copy");
  expect_free(~64'h2, "RR-5 entry 0 done");
  session_send("c");
  expect_position(3 + Clip, 0, 0, "RR-5 segment behind the short fill");
  expect_free('1, "RR-5 every entry released");
  expect_recv(session_recv_end, "RR-5");
  reg_expect("session", "SEG_IN_ORDER", 5);
  reg_expect("session", "SEG_DROPPED", 3);
  reg_expect("session", "SEG_COMMITTED", 3);
  if (count_events(EvMalformed, EvSrcDecoder + FutPort) != 2)
    fail($sformatf("RR-5: %0d malformed events, expected 2", count_events(EvMalformed, EvSrcDecoder + FutPort)));
  session_fire(0, id, "RR-5 buy after the good copy");
  session_expect_id(id, 2, 0, "RR-5 buy after the good copy");
  session_finish("RR-5");
endtask

// the second half of a split message first arrives bad, and the stream goes back to the first half
task automatic test_session_split_bad();
  logic [63:0] id;
  session_start("session_split_bad.txt");
  session_fire(0, id, "buy");
  session_send("first");
  expect_position(0, Clip, 0, "first half");
  session_send("second_bad");
  expect_position(0, Clip, 0, "second half with a bad fcs");
  expect_recv(frame_seq("second_bad"), "second half with a bad fcs");
  session_send("second");
  expect_position(2, 0, 0, "second half sent again");
  expect_free('1, "order done");
  session_finish("split with a bad second half");
endtask

// reset while a segment of responses is on port 2, then a new session from the reset values
task automatic test_session_reset_mid();
  logic [63:0] id;
  lpt_tb_frame long_segment;
  session_start("session_dr6.txt");
  for (int k = 0; k < 3; k++) session_fire(0, id, "buy before the reset");
  long_segment = session_frame("dr6_full");
  serdes[FutPort].push(long_segment);
  wait_frame_start(long_segment);
  repeat (60) @(posedge clk);

  // the serdes pause through the clearing, because the model takes every block from the reset on
  for (int p = 0; p < NumPorts; p++) serdes_on[p] = 0;
  assert_reset(3);
  u_axis.flush();
  record_cursor = 0;
  events_seen.delete();
  side_records_seen.delete();
  wait_ready();
  for (int p = 0; p < NumPorts; p++) serdes_on[p] = 1;

  // the session, the queue and the order table start over
  reg_expect("session", "CONTROL", 0);
  reg_expect("session", "STATUS", 0);
  reg_expect("session", "RCV_PTR", 0);
  reg_expect("risk", "RESP_LEVEL", 0);
  reg_expect("order_tx", "RECV_PTR", 0);
  expect_position(0, 0, 0, "after the reset");
  expect_free('1, "after the reset");

  wait_serdes_idle(FutPort);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  for (int p = 0; p < NumPorts; p++) feed_seq[p] = 0;
  setup_trading(0, 0);
  review_send(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  session_use_contract();
  session_configure();
  session_load("session_dr6.txt");
  reg_write("risk", session_reg("LIMIT"), 1_000_000);
  for (int k = 0; k < 3; k++) begin
    session_fire(0, id, "buy after the reset");
    session_expect_id(id, k, k, "buy after the reset");
  end
  session_send("dr6_full", 400);
  expect_position(3 * Clip, 0, 0, "fills after the reset");
  expect_free('1, "orders done after the reset");
  session_finish("reset in mid-segment");
endtask

// random orders and responses, each step's expected position, open quantities and pointer from the generator
task automatic test_session_random();
  logic [63:0] id;
  int steps = 0;
  session_start("session_random.txt");
  foreach (session_steps[i]) begin
    string op;
    string tag;
    int side, counter, entry;
    longint position, open_buy, open_sell;
    longint pointer;
    string what = $sformatf("random step %0d", i);
    void'($sscanf(session_steps[i], "%s", op));
    if (op == "fire") begin
      void'($sscanf(session_steps[i], "%s %d %d %d", op, side, counter, entry));
      session_fire(side, id, what);
      session_expect_id(id, counter, entry, what);
    end else if (op == "send") begin
      void'($sscanf(session_steps[i], "%s %s", op, tag));
      session_send(tag);
    end else if (op == "clear") begin
      expect_halt(1, what);
      session_clear_halt();
    end else if (op == "expect") begin
      void'($sscanf(session_steps[i], "%s %d %d %d %d", op, position, open_buy, open_sell, pointer));
      expect_position(position, open_buy, open_sell, what);
      expect_recv(32'(pointer), what);
    end else begin
      fail($sformatf("%s: unknown step %s", what, session_steps[i]));
    end
    steps++;
  end
  if (steps == 0) fail("no random steps");
  note($sformatf("%0d random session steps", steps));
  session_finish("random session");
endtask

// a done and a host release of the same entry at a sweep of distances
task automatic test_session_release_race();
  logic [63:0] id;
  logic [31:0] stray;
  logic [31:0] stray_after;
  int done_first = 0;
  int release_first = 0;
  session_start("session_release_race.txt");
  for (int k = 0; k < 40; k++) begin
    lpt_tb_frame done_frame = session_frame($sformatf("done%0d", k));
    session_fire(0, id, "buy");
    session_expect_id(id, k, 0, "buy");
    reg_read("risk", "STRAY_RELEASES", stray);
    serdes[FutPort].push(done_frame);
    repeat (k) @(posedge clk);
    release_order(id);
    wait_serdes_idle(FutPort);
    session_rx_record(done_frame);
    repeat (150) @(posedge clk);
    expect_position(0, 0, 0, "done and release");
    expect_free('1, "done and release");
    reg_read("risk", "STRAY_RELEASES", stray_after);
    // the later of the two finds the entry closed: a stray release, or an unknown order
    if (stray_after == stray + 1) done_first++;
    else if (stray_after == stray) release_first++;
    else fail($sformatf("round %0d: %0d stray releases", k, stray_after - stray));
  end
  note($sformatf("done and release: done first %0d, release first %0d", done_first, release_first));
  if (done_first == 0 || release_first == 0) fail("the sweep did not cross the cycle of the judgment");
  session_finish("release beside a done");
endtask

// the done of port 2 that names this frame ID is taken off the verdict broadcast once, as a missing verdict
int drop_done_id = -1;
longint drop_done_cycle = -1;

`ifdef TB_NETLIST
// the verdict broadcast is not a net of a flat netlist
always @(posedge clk) if (drop_done_id >= 0) fail("dropping a verdict needs the RTL");
`else
always @(posedge clk) begin : drop_done
  vbus_t [NumPorts-1:0] value;
  if (drop_done_id >= 0) begin
    #(ClockPeriodNs * 0.1);
    value = dut.vbus;
    if (value[FutPort].done && value[FutPort].done_id == 4'(drop_done_id)) begin
      value[FutPort].done = 0;
      value[FutPort].done_id = '0;
      value[FutPort].good = 0;
      force dut.vbus = value;
      drop_done_id = -1;
      drop_done_cycle = cycle;
      @(posedge clk);
      #(ClockPeriodNs * 0.05);
      release dut.vbus;
    end
  end
end
`endif

// CR-8: a segment whose verdict never comes holds its response capture. The pointer write that lets the session go
// of it drops it, which gives the capture a bad verdict, so the stream does not stop and the whole fill sent again
// is applied.
task automatic test_review_cr8_stopped_responses();
  logic [63:0] id;
  logic [31:0] value;
  logic [31:0] head;
  session_start("session_cr8.txt");
  session_fire(0, id, "CR-8 buy");
  session_expect_id(id, 0, 0, "CR-8 buy");

  // the first five bytes of a fill, whose done is taken off the broadcast
  reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
`ifdef TB_MODEL
  if (model_on) lpt_model_drop_done(FutPort, int'(value[3:0]));
`endif
  drop_done_id = int'(value[3:0]);
  session_send("head");
  if (drop_done_cycle < 0) fail("CR-8: the done of the first segment was not on the broadcast");
  reg_expect("session", "STATUS", 32'h2, 0, 32'h3);
  session_model_resp_state("CR-8 capture without a verdict", value);
  if (value[1:0] !== 2'b11) fail($sformatf("CR-8: RESP_STATE %b without a verdict, expected partial and held", value[3:0]));

  // the pointer write while disabled drops the segment and releases its capture with a bad verdict
  head = frame_seq("head");
  reg_write("session", "CONTROL", 0);
  reg_write("session", "RCV_PTR", head);
  reg_write("session", "CONTROL", 1);
  reg_expect("session", "STATUS", 0, 0, 32'h3);
  expect_recv(head, "CR-8 pointer back at the first segment");
  session_model_resp_state("CR-8 capture released", value);
  if (value[3:0] !== 4'b0000) fail($sformatf("CR-8: RESP_STATE %b after the pointer write", value[3:0]));

  // the whole fill and done from the pointer, then the next order
  session_send("whole");
  expect_halt(0, "CR-8 whole fill");
  expect_position(2, 0, 0, "CR-8 whole fill");
  expect_free('1, "CR-8 entry released");
  expect_recv(head + frame_payload("whole"), "CR-8 whole fill");
  session_model_counters("CR-8 whole fill");
  session_fire(0, id, "CR-8 buy after the fill");
  session_expect_id(id, 1, 0, "CR-8 buy after the fill");
  session_send("after");
  expect_position(6, 0, 0, "CR-8 fill of the next order");
  expect_free('1, "CR-8 every entry released");
  expect_halt(0, "CR-8 next order");
  expect_recv(session_recv_end, "CR-8 next order");
  session_finish("CR-8");
endtask

// check 2: a trigger swept against the session halt of a segment ahead of the pointer. The decision unit does not
// fire once it sees the halt, so only a halt that rises between a decision and its request is refused with code 2.
task automatic test_session_halt_request();
  logic [63:0] id;
  int passed = 0;
  int refused = 0;
  int quiet = 0;
  session_start("session_halt_request.txt");
  for (int k = 0; k < 56; k++) begin
    lpt_tb_frame ahead = session_frame("ahead");
    logic [31:0] count_before;
    logic [31:0] after;
    logic [31:0] last;
    int base = orders_seen();
    reg_read("risk", "REFUSED", count_before);
    if (k < 16) begin
      serdes[FutPort].push(ahead);
      repeat (16 - k) @(posedge clk);
      send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
    end else begin
      send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
      repeat (k - 16) @(posedge clk);
      serdes[FutPort].push(ahead);
    end
    wait_serdes_idle(0);
    wait_serdes_idle(FutPort);
    session_rx_record(ahead);
    repeat (300) @(posedge clk);
    expect_halt(1, $sformatf("round %0d", k));
    reg_read("risk", "REFUSED", after);
    if (orders_seen() == base + 1) begin
      passed++;
      id = frame_order_id(last_order());
      release_order(id);
    end else if (orders_seen() != base) begin
      fail($sformatf("round %0d: %0d orders", k, orders_seen() - base));
    end else if (after == count_before + 1) begin
      refused++;
      reg_read("risk", "LAST_REFUSE", last);
      if (last[7:0] != 2) fail($sformatf("round %0d: refusal code %0d, expected 2", k, last[7:0]));
    end else if (after == count_before) begin
      quiet++;
    end else begin
      fail($sformatf("round %0d: %0d refusals", k, after - count_before));
    end
    session_clear_halt();
    repeat (20) @(posedge clk);
  end
  note($sformatf("trigger beside a session halt: %0d passed, %0d refused, %0d not decided", passed, refused, quiet));
  if (passed == 0 || refused == 0 || quiet == 0) fail("the sweep did not cross the halt between a decision and its request");
  session_finish("session halt beside a request");
endtask

// check 2: a trigger swept against the queue-full halt of the 257th response of a segment
task automatic test_session_full_request();
  logic [63:0] id;
  int passed = 0;
  int refused = 0;
  int quiet = 0;
  session_start("session_full_request.txt");
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, FutPort);
  for (int k = 0; k < 48; k++) begin
    lpt_tb_frame flood = session_frame("flood");
    logic [31:0] count_before;
    logic [31:0] after;
    logic [31:0] last;
    logic [31:0] status;
    int base = orders_seen();
    reg_write("session", "CONTROL", 0);
    reg_write("session", "RCV_PTR", session_recv_start);
    reg_write("session", "CONTROL", 1);
    reg_read("risk", "REFUSED", count_before);
    // the 257th response is captured about 370 cycles after the start of the flood
    serdes[FutPort].push(flood);
    wait_frame_start(flood);
    repeat (320 + k) @(posedge clk);
    send_feed(0, '{cash(CashIdA, 540), filler(40), cash(CashIdA, 500)});
    wait_serdes_idle(0);
    wait_serdes_idle(FutPort);
    session_rx_record(flood);
    repeat (500) @(posedge clk);
    reg_read("risk", "STATUS", status);
    if (status[3] !== 1'b1) fail($sformatf("round %0d: risk STATUS %h, expected queue_full", k, status));
    reg_read("risk", "REFUSED", after);
    if (orders_seen() == base + 1) begin
      passed++;
      id = frame_order_id(last_order());
      release_order(id);
    end else if (orders_seen() != base) begin
      fail($sformatf("round %0d: %0d orders", k, orders_seen() - base));
    end else if (after == count_before + 1) begin
      refused++;
      reg_read("risk", "LAST_REFUSE", last);
      if (last[7:0] != 2) fail($sformatf("round %0d: refusal code %0d, expected 2", k, last[7:0]));
    end else if (after == count_before) begin
      quiet++;
    end else begin
      fail($sformatf("round %0d: %0d refusals", k, after - count_before));
    end
    reg_write("risk", "STATUS", 32'h8);
    reg_expect("risk", "STATUS", 0, 0, 32'h8);
    repeat (20) @(posedge clk);
  end
  note($sformatf("trigger beside a queue-full halt: %0d passed, %0d refused, %0d not decided", passed, refused, quiet));
  if (passed == 0 || refused == 0 || quiet == 0)
    fail("the sweep did not cross the queue-full halt between a decision and its request");
  session_finish("queue-full halt beside a request");
endtask

// a kill written at a sweep of distances from the judgment of a fill and a done
task automatic test_session_kill_judgment();
  logic [63:0] id;
  session_start("session_kill_judgment.txt");
  for (int k = 0; k < 40; k++) begin
    lpt_tb_frame close = session_frame($sformatf("close%0d", k));
    session_fire(0, id, "buy");
    session_expect_id(id, k, 0, "buy");
    serdes[FutPort].push(close);
    repeat (k) @(posedge clk);
    reg_write("risk", "CONTROL", 1);
    wait_serdes_idle(FutPort);
    session_rx_record(close);
    repeat (150) @(posedge clk);
    expect_position(k + 1, 0, 0, $sformatf("round %0d fill beside a kill", k));
    expect_free('1, $sformatf("round %0d done beside a kill", k));
    session_fire(0, id, $sformatf("round %0d buy while killed", k), 0);
    expect_refusal(1, $sformatf("round %0d buy while killed", k));
    reg_write("risk", "CONTROL", 0);
    repeat (20) @(posedge clk);
  end
  if (count_events(EvKill) != 40) fail($sformatf("%0d kill events, expected 40", count_events(EvKill)));
`ifdef TB_MODEL
  // the model knows the cycle of each judgment and of each kill pulse
  if (model_on) begin
    longint met = lpt_model_session_counter(cycle - 2, 16);
    note($sformatf("responses judged in the cycle of a kill pulse: %0d", met));
    if (met == 0) fail("no kill pulse fell in the cycle of a judgment");
  end
`endif
  session_finish("kill beside a judgment");
endtask

// A pointer write drops the head of a fill whose done is taken off the broadcast, so its capture is released and
// the stream returns to the message boundary before it. The tail, sent next, is then framed from its first byte
// and found malformed, which marks it lost, and a second pointer write drops it while it arrives. Neither drop
// halts the session, and the next order trades after RESP_RESET.
task automatic test_session_lost_unfollowed();
  logic [63:0] id;
  logic [63:0] first_id;
  logic [31:0] value;
  logic [31:0] tail;
  logic [31:0] next;
  longint written;
  lpt_tb_frame f;
  session_start("session_lost_unfollowed.txt");
  session_fire(0, first_id, "buy");

  // the head of a fill loses its done, and the session is moved past it
  reg_read("mac", "NEXT_FRAME_ID", value, FutPort);
`ifdef TB_MODEL
  if (model_on) lpt_model_drop_done(FutPort, int'(value[3:0]));
`endif
  drop_done_id = int'(value[3:0]);
  session_send("head");
  if (drop_done_cycle < 0) fail("the done of the head segment was not on the broadcast");
  tail = frame_seq("tail");
  next = tail + frame_payload("tail");
  reg_write("session", "CONTROL", 0);
  reg_write("session", "RCV_PTR", tail);
  reg_write("session", "CONTROL", 1);
  session_model_resp_state("head dropped", value);
  if (value[3:0] !== 4'b0000) fail($sformatf("RESP_STATE %b after the head was dropped", value[3:0]));

  // the tail is found malformed at its first message and dropped while it arrives
  f = session_frame("tail");
  serdes[FutPort].push(f);
  wait_frame_start(f);
  repeat (20) @(posedge clk);
  reg_write("session", "CONTROL", 0);
  reg_write("session", "RCV_PTR", next);
  written = cycle;
  wait_serdes_idle(FutPort);
  session_rx_record(f);
  if (f.end_cycle() <= written) fail($sformatf("pointer write done in %0d, after the tail ended in %0d", written,
                                               f.end_cycle()));
  repeat (150) @(posedge clk);

  expect_halt(0, "tail dropped after its finding");
  reg_expect("session", "STATUS", 0, 0, 32'h3);
  expect_recv(next, "tail dropped after its finding");
  expect_position(0, Clip, 0, "nothing of the fill applied");
  if (count_events(EvMalformed, EvSrcDecoder + FutPort) != 1)
    fail($sformatf("%0d malformed events of port 2, expected 1", count_events(EvMalformed, EvSrcDecoder + FutPort)));
  if (session_lost_halts(5, tail, SegInOrder) != 0) fail("halt event for the dropped tail");
  session_model_resp_state("tail dropped after its finding", value);
  session_model_counters("tail dropped after its finding");

  // RESP_RESET, enable, the host releases the order whose fill was lost, and the next order trades
  reg_write("decoder", "RESP_RESET", 1, FutPort);
  reg_write("session", "CONTROL", 1);
  release_order(first_id);
  repeat (20) @(posedge clk);
  expect_position(0, 0, 0, "lost order released");
  session_fire(0, id, "buy after the release");
  session_expect_id(id, 1, 0, "buy after the release");
  session_send("after");
  expect_position(4, 0, 0, "fill of the next order");
  expect_free('1, "every entry released");
  expect_recv(session_recv_end, "next order");
  session_finish("drop of a malformed segment");
endtask
