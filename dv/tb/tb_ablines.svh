// feed lines A and B on one venue port, with gap fill
localparam int AbHeader = 42;

lpt_tb_lines_pkg::lpt_tb_ab_feed ab_feed[NumPorts];
lpt_tb_lines_pkg::lpt_tb_ab_copy ab_sent[$];
feed_msg_t ab_msgs[int][$];

// pin cycles in which the trading index or contract is blocked, from a range or a fault
longint ab_block_from[$];
longint ab_block_to[$];

// host price writes, for the order reference
typedef struct {
  longint cycle;
  int port;
  int price;
  longint unsigned seq;
  int load_count;
} ab_host_price_t;

ab_host_price_t ab_host_prices[$];

// what the order reference saw of the fills
int ab_fills_applied[NumPorts];
int ab_fills_refused[NumPorts];
int ab_price_a = 500;
int ab_price_b = 505;
bit ab_trading = 1;

`ifdef TB_MODEL
import "DPI-C" function longint lpt_model_fill_state(input longint now, input int port, input int channel,
                                                     input int which);
import "DPI-C" function longint lpt_model_line_counter(input longint now, input int port, input int line,
                                                       input int id);
import "DPI-C" function longint lpt_model_fill_counter(input longint now, input int id);
`endif

// a register read against the model's value of the read's cycle, where the model is built in
task automatic ab_expect_model(input string unit, input string name, input int inst_no, input int source,
                               input int a, input int b, input int c, input string what);
`ifdef TB_MODEL
  logic [31:0] value;
  longint expected;
  if (!model_on) return;
  reg_read(unit, name, value, inst_no);
  case (source)
    0: expected = lpt_model_line_counter(cycle - 2, a, b, c);
    1: expected = lpt_model_fill_counter(cycle - 2, a);
    default: expected = lpt_model_fill_state(cycle - 2, a, b, c);
  endcase
  if (value != 32'(expected))
    fail($sformatf("%s: %s.%s[%0d] reads %0d, model %0d", what, unit, name, inst_no, value, expected));
`endif
endtask

task automatic ab_start(input int window, input int ports = 2);
  trading_start();
  ab_setup_lines(window, ports);
endtask

// group entries of line B, masks of channel 0, fault clears and the window
task automatic ab_setup_lines(input int window, input int ports);
  for (int p = 0; p < NumPorts; p++) begin
    logic [47:0] mac = lpt_tb_lines_pkg::lpt_tb_ab_feed::group_address(p, 1);
    reg_write("parser", "GROUP1_ADDR_LO", mac[31:0], p);
    reg_write("parser", "GROUP1_ADDR_HI", {16'h0, mac[47:32]}, p);
    reg_write("parser", "GROUP1_MATCH", {1'b1, 10'h0, 1'b1, 4'h0, 16'd30001}, p);
    reg_write("decoder", "MASK_0", 32'h01, p);
    clear_fault(p, 0);
    ab_feed[p] = new(p, seed * 7 + 64'(p));
    ab_feed[p].next_seq = feed_seq[p];
  end
  for (int p = 0; p < ports; p++) reg_write("decoder", "FILL_WINDOW", window, p);
  reg_expect("decoder", "FAULT", 0, 0, 32'h1);
  reg_expect("decoder", "FAULT", 0, 1, 32'h1);
  reg_expect("decoder", "FAULT", 0, 2, 32'h1);
endtask

function automatic lpt_tb_lines_pkg::lpt_tb_ab_packet ab_packet(input int port, input feed_msg_t msgs[$],
                                                                 input longint at = -1);
  byte unsigned bodies[$][$];
  int ends[$][$];
  lpt_tb_lines_pkg::lpt_tb_ab_packet p;
  foreach (msgs[m]) begin
    byte unsigned body[$];
    int price_end[$];
    int length;
    if (msgs[m].kind == MsgCash) length = (msgs[m].filler > 16) ? msgs[m].filler : 16;
    else if (msgs[m].kind == MsgFutures) length = 20;
    else length = msgs[m].filler;
    for (int i = 0; i < length; i++) body.push_back(0);
    body[0] = 8'(length);
    body[2] = 8'(msgs[m].kind);
    if (msgs[m].kind == MsgCash) begin
      for (int i = 0; i < 4; i++) body[8+i] = msgs[m].id[8*i+:8];
      for (int i = 0; i < 4; i++) body[12+i] = 8'(msgs[m].price >> (8 * i));
      price_end.push_back(15);
    end else if (msgs[m].kind == MsgFutures) begin
      for (int i = 0; i < 4; i++) body[4+i] = msgs[m].id[8*i+:8];
      body[8] = 8'(msgs[m].side);
      for (int i = 0; i < 4; i++) body[12+i] = 8'(msgs[m].price >> (8 * i));
      for (int i = 0; i < 4; i++) body[16+i] = 8'(msgs[m].size >> (8 * i));
      price_end.push_back(15);
    end
    bodies.push_back(body);
    ends.push_back(price_end);
  end
  if (at < 0) p = ab_feed[port].packet(bodies, ends);
  else p = ab_feed[port].packet_at(at, bodies, ends);
  ab_msgs[port * 1_000_000 + p.number] = msgs;
  return p;
endfunction

// one copy on the port, all live unless marked
function automatic lpt_tb_lines_pkg::lpt_tb_ab_copy ab_put(input int port, input lpt_tb_lines_pkg::lpt_tb_ab_packet p,
                                                          input int line, input bit bad = 0);
  lpt_tb_lines_pkg::lpt_tb_ab_copy c = ab_feed[port].copy(p, line, bad);
  c.frame.port = port;
  c.pushed = cycle;
  serdes[port].push(c.frame);
  ab_sent.push_back(c);
  return c;
endfunction

function automatic void ab_push(input int port, input lpt_tb_lines_pkg::lpt_tb_ab_copy c);
  c.frame.port = port;
  c.pushed = cycle;
  serdes[port].push(c.frame);
  ab_sent.push_back(c);
endfunction

// a fill message whose record leaves, and a message skipped as a duplicate
function automatic bit ab_fill_leaves(input lpt_tb_lines_pkg::lpt_tb_ab_copy c, input int m);
  if (m >= c.live_from || m < c.fill_first || m >= c.fill_end) return 0;
  return c.fill_records < 0 || m < c.fill_first + c.fill_records;
endfunction

function automatic bit ab_duplicate(input lpt_tb_lines_pkg::lpt_tb_ab_copy c, input int m);
  return m < c.live_from && (m < c.fill_first || m >= c.fill_end);
endfunction

function automatic void ab_skipped(input lpt_tb_lines_pkg::lpt_tb_ab_copy c);
  c.live_from = c.packet.count;
endfunction

function automatic void ab_fill(input lpt_tb_lines_pkg::lpt_tb_ab_copy c, input int first, input int last_plus_one,
                                input int live_from);
  c.fill_first = first;
  c.fill_end = last_plus_one;
  c.live_from = live_from;
endfunction

task automatic ab_settle(input int port, input int cycles = 100);
  wait_serdes_idle(port);
  repeat (cycles) @(posedge clk);
endtask

// decoder input cycle of the beat holding payload byte 9, and of the ending beat
function automatic longint ab_h(input lpt_tb_lines_pkg::lpt_tb_ab_copy c);
  return c.frame.byte_cycle(AbHeader + 9) + longint'(OffPriceBeat);
endfunction

function automatic longint ab_e(input lpt_tb_lines_pkg::lpt_tb_ab_copy c);
  return c.frame.byte_cycle(AbHeader + c.packet.payload.size() - 1) + longint'(OffPriceBeat);
endfunction

// a range opens on the pins in h + 3, closes filled with the block lifted in e + 5
function automatic longint ab_open_cycle(input lpt_tb_lines_pkg::lpt_tb_ab_copy c);
  return ab_h(c) + 3;
endfunction

function automatic longint ab_filled_cycle(input lpt_tb_lines_pkg::lpt_tb_ab_copy c);
  return ab_e(c) + 5;
endfunction

function automatic void ab_block(input longint from, input longint to);
  ab_block_from.push_back(from);
  ab_block_to.push_back(to);
endfunction

function automatic bit ab_blocked(input longint pin_cycle);
  foreach (ab_block_from[i]) if (pin_cycle >= ab_block_from[i] && pin_cycle < ab_block_to[i]) return 1;
  return 0;
endfunction

// decoder register read whose acknowledge falls in the given cycle
task automatic ab_read_at(input string name, input int port, input longint ack, output logic [31:0] value);
  int id;
  logic [1:0] resp;
  if (cycle > ack - 3) fail($sformatf("read of %s aimed at cycle %0d too late", name, ack));
  while (cycle < ack - 3) @(posedge clk);
  id = u_axil.post_read(reg_addr("decoder", name, port));
  u_axil.wait_read(id, value, resp);
  if (resp !== 2'b00) fail($sformatf("read of %s answered %b", name, resp));
  if (u_axil.read_accept_cycle[id] + 2 != ack)
    fail($sformatf("read of %s acknowledged in cycle %0d, aimed at %0d", name, u_axil.read_accept_cycle[id] + 2, ack));
endtask

// fault clear of a decoder channel, returning the first pin cycle without the fault
task automatic ab_clear(input int port, input int channel, output longint unblocked);
  logic [31:0] counts;
  int id;
  logic [1:0] resp;
  reg_read("decoder", $sformatf("FAULT_COUNT_%0d", channel / 4), counts, port);
  id = u_axil.post_write(reg_addr("decoder", "FAULT_CLEAR", port),
                         {16'h0, counts[8*(channel%4)+:8], 4'h0, 4'(channel)});
  u_axil.wait_write(id, resp);
  if (resp !== 2'b00) fail($sformatf("fault clear of port %0d answered %b", port, resp));
  // handshake h, acknowledge h + 2, cleared at the edge that ends it
  unblocked = u_axil.write_accept_cycle[id] + 3;
endtask

// host price write with a sequence number and load count
task automatic ab_host_price(input int lane, input int slot, input int price, input longint unsigned seq_no,
                             input int load_count, output longint ack);
  int id;
  logic [1:0] resp;
  ab_host_price_t h;
  reg_write("estimator", "STG_SEQ_LO", seq_no[31:0]);
  reg_write("estimator", "STG_SEQ_HI", seq_no[63:32]);
  reg_write("estimator", "STG_LOAD_COUNT", load_count);
  reg_write("estimator", "STG_SLOT", slot);
  reg_write("estimator", "STG_VALUE", price);
  id = u_axil.post_write(reg_addr("estimator", "CMD_PRICE"), lane);
  u_axil.wait_write(id, resp);
  if (resp !== 2'b00) fail($sformatf("price write of lane %0d answered %b", lane, resp));
  ack = u_axil.write_accept_cycle[id] + 2;
  h.cycle = ack - longint'(OffSlot);
  h.port = lane;
  h.price = price;
  h.seq = seq_no;
  h.load_count = load_count;
  ab_host_prices.push_back(h);
endtask

// fill state of a channel
task automatic ab_fill_state(input int port, input int channel, output bit open, output int line,
                             output int length, output longint unsigned low, output int deadline);
  logic [31:0] value;
  logic [31:0] high;
  reg_write("decoder", "FILL_SELECT", channel, port);
  reg_read("decoder", "FILL_STATE", value, port);
  open = value[0];
  line = value[4];
  length = value[31:16];
`ifdef TB_MODEL
  if (model_on && (longint'(open) != lpt_model_fill_state(cycle - 2, port, channel, 0)
                   || (open && longint'(line) != lpt_model_fill_state(cycle - 2, port, channel, 1))
                   || longint'(length) != lpt_model_fill_state(cycle - 2, port, channel, 2)))
    fail($sformatf("port %0d FILL_STATE %h differs from the model (open %0d line %0d length %0d)", port, value,
                   lpt_model_fill_state(cycle - 2, port, channel, 0), lpt_model_fill_state(cycle - 2, port, channel, 1),
                   lpt_model_fill_state(cycle - 2, port, channel, 2)));
`endif
  reg_read("decoder", "FILL_LOW_LO", value, port);
  reg_read("decoder", "FILL_LOW_HI", high, port);
  low = {high, value};
  reg_read("decoder", "FILL_DEADLINE", value, port);
  deadline = value[23:0];
`ifdef TB_MODEL
  if (model_on && longint'(deadline) != lpt_model_fill_state(cycle - 2, port, channel, 5))
    fail($sformatf("port %0d FILL_DEADLINE %0d, model %0d", port, deadline,
                   lpt_model_fill_state(cycle - 2, port, channel, 5)));
  if (model_on && open && low != longint'(lpt_model_fill_state(cycle - 2, port, channel, 3)))
    fail($sformatf("port %0d FILL_LOW %0d, model %0d", port, low, lpt_model_fill_state(cycle - 2, port, channel, 3)));
`endif
endtask

task automatic ab_expect_open(input int port, input int line, input int length, input longint unsigned low,
                              input string what);
  bit open;
  int seen_line;
  int seen_length;
  longint unsigned seen_low;
  int deadline;
  ab_fill_state(port, 0, open, seen_line, seen_length, seen_low, deadline);
  if (!open || seen_line != line || seen_length != length || seen_low != low)
    fail($sformatf("%s: fill state open %0d line %0d length %0d low %0d, expected open line %0d length %0d low %0d",
                   what, open, seen_line, seen_length, seen_low, line, length, low));
  reg_expect("decoder", "FILL_OPEN", 1, port, 32'h1);
  reg_expect("decoder", "BLOCKED", 1, port, 32'h1);
endtask

task automatic ab_expect_closed(input int port, input bit faulted, input string what);
  bit open;
  int line;
  int length;
  longint unsigned low;
  int deadline;
  ab_fill_state(port, 0, open, line, length, low, deadline);
  if (open) fail($sformatf("%s: range of port %0d still open", what, port));
  if (length != 0 || deadline != 0)
    fail($sformatf("%s: closed range of port %0d reads length %0d and deadline %0d", what, port, length, deadline));
  reg_expect("decoder", "FILL_OPEN", 0, port, 32'h1);
  reg_expect("decoder", "FAULT", faulted, port, 32'h1);
  reg_expect("decoder", "BLOCKED", faulted, port, 32'h1);
endtask

// decoder events of one port with one code, in stream order
function automatic int ab_events(input logic [7:0] code, input int port, ref event_rec_t found[$]);
  found.delete();
  collect_records();
  foreach (events_seen[i])
    if (events_seen[i].code == code && events_seen[i].source == 8'(EvSrcDecoder + port))
      found.push_back(events_seen[i]);
  return found.size();
endfunction

function automatic void ab_expect_event_count(input logic [7:0] code, input int port, input int expected,
                                              input string what);
  event_rec_t found[$];
  int n = ab_events(code, port, found);
  if (n != expected) fail($sformatf("%s: %0d events %h on port %0d, expected %0d", what, n, code, port, expected));
endfunction

function automatic void ab_expect_open_event(input int port, input int n, input int gap, input int line,
                                             input string what);
  event_rec_t found[$];
  if (ab_events(EvRangeOpen, port, found) <= n) begin
    fail($sformatf("%s: no range open event %0d on port %0d", what, n, port));
    return;
  end
  if (found[n].data[3:0] != 0 || found[n].data[23:8] != 16'(gap) || found[n].data[24] != line
      || found[n].data[47:25] != 0)
    fail($sformatf("%s: range open event data %h, expected gap %0d line %0d", what, found[n].data, gap, line));
endfunction

function automatic void ab_expect_filled_event(input int port, input int n, input int line, input string what);
  event_rec_t found[$];
  if (ab_events(EvRangeFilled, port, found) <= n) begin
    fail($sformatf("%s: no range filled event %0d on port %0d", what, n, port));
    return;
  end
  if (found[n].data[3:0] != 0 || found[n].data[8] != line || found[n].data[47:9] != 0)
    fail($sformatf("%s: range filled event data %h, expected line %0d", what, found[n].data, line));
endfunction

function automatic void ab_expect_fault_event(input int port, input int n, input int cause, input int line,
                                              input int unfilled, input string what);
  event_rec_t found[$];
  if (ab_events(EvRangeFault, port, found) <= n) begin
    fail($sformatf("%s: no range fault event %0d on port %0d", what, n, port));
    return;
  end
  if (found[n].data[3:0] != 0 || found[n].data[11:8] != 4'(cause) || (line >= 0 && found[n].data[12] != line)
      || (unfilled >= 0 && found[n].data[31:16] != 16'(unfilled)) || found[n].data[15:13] != 0
      || found[n].data[47:32] != 0)
    fail($sformatf("%s: range fault event data %h, expected cause %0d line %0d unfilled %0d", what,
                   found[n].data, cause, line, unfilled));
  if (cause inside {1, 5} && found[n].data[7:4] != 0)
    fail($sformatf("%s: range fault event of cause %0d with frame ID %0d", what, cause, found[n].data[7:4]));
endfunction

// per-line counters of a port, and the messages of every copy split between decoded and duplicate
task automatic ab_expect_line_counters(input int port, input string what);
  int delivered[2] = '{0, 0};
  int skipped[2] = '{0, 0};
  int fills[2] = '{0, 0};
  int messages = 0;
  int duplicates = 0;
  // frames of send_feed go to group 0, line A, and are delivered live
  foreach (sent_feed[i])
    if (sent_feed[i].port == port) begin
      delivered[0]++;
      messages += sent_msgs[i].size();
    end
  foreach (ab_sent[i]) begin
    lpt_tb_lines_pkg::lpt_tb_ab_copy c = ab_sent[i];
    int records = 0;
    if (c.frame.port != port) continue;
    for (int m = 0; m < c.packet.count; m++) begin
      if (ab_duplicate(c, m)) duplicates++;
      else messages++;
      if (ab_fill_leaves(c, m)) begin
        fills[c.line]++;
        records++;
      end else if (m >= c.live_from) begin
        records++;
      end
    end
    if (records > 0) delivered[c.line]++;
    else skipped[c.line]++;
  end
  reg_expect("decoder", "CNT_DELIVERED_A", delivered[0], port);
  reg_expect("decoder", "CNT_DELIVERED_B", delivered[1], port);
  reg_expect("decoder", "CNT_SKIPPED_A", skipped[0], port);
  reg_expect("decoder", "CNT_SKIPPED_B", skipped[1], port);
  reg_expect("decoder", "CNT_FILLS_A", fills[0], port);
  reg_expect("decoder", "CNT_FILLS_B", fills[1], port);
  // fill messages count as messages, the skipped ones as duplicates
  reg_expect("decoder", "CNT_MESSAGES", messages, port);
  reg_expect("decoder", "CNT_DUPLICATES", duplicates, port);
  begin
    string names[5] = '{"DELIVERED", "SKIPPED", "OPENED", "FILLS", "SKIPPED_BAD"};
    for (int line = 0; line < 2; line++)
      for (int id = 0; id < 5; id++)
        ab_expect_model("decoder", $sformatf("CNT_%s_%s", names[id], line ? "B" : "A"), port, 0, port, line, id,
                        what);
  end
endtask

// records of every cash and futures message of the good copies, the opening book included
typedef struct {
  longint cycle;
  int port;
  feed_msg_t msg;
  lpt_tb_frame frame;
  bit fill;
  bit host;
  longint unsigned seq;
  int load_count;
} ab_trigger_t;

typedef struct {
  int value;
  int size;
  longint unsigned seq;
  int load_count;
} ab_row_t;

// sequence numbers run modulo 2^64, and seq_no is newer when it lies 1 to 2^63 after the row's
function automatic bit ab_newer(input ab_row_t row, input longint unsigned seq_no, input int load_count);
  longint unsigned behind = row.seq - seq_no;
  return row.load_count != load_count || behind[63];
endfunction

// Expected orders of the trading set-up with fills. A fill writes its row or book side only when newer and
// starts no decision, a host price write stores its own number, and a decision sees the block of pin cycle
// t + 18 for a price byte at the serdes in cycle t.
function automatic void ab_predict_orders();
  ab_trigger_t triggers[$];
  ab_row_t rows[3];
  ab_row_t bid;
  ab_row_t ask;
  bit armed_buy = 1;
  bit armed_sell = 1;
  longint last_end = -100;
  int last_gap = 0;
  int frame_bytes;
  expected_orders.delete();
  ab_fills_applied = '{0, 0, 0};
  ab_fills_refused = '{0, 0, 0};
  rows[0] = '{500, 0, 0, 0};
  rows[1] = '{505, 0, 0, 0};
  rows[2] = '{0, 0, 0, 0};
  bid = '{0, 0, 0, 0};
  ask = '{0, 0, 0, 0};

  foreach (sent_feed[i]) begin
    int k = 0;
    longint unsigned s = 0;
    foreach (sent_msgs[i][m])
      if (sent_msgs[i][m].kind == MsgCash || sent_msgs[i][m].kind == MsgFutures) begin
        ab_trigger_t t;
        t.cycle = sent_feed[i].byte_cycle(sent_feed[i].price_end[k++]);
        t.port = sent_feed[i].port;
        t.msg = sent_msgs[i][m];
        t.frame = sent_feed[i];
        t.fill = 0;
        t.host = 0;
        t.seq = s + longint'(m);
        t.load_count = 0;
        triggers.push_back(t);
      end
  end
  foreach (ab_sent[i]) begin
    lpt_tb_lines_pkg::lpt_tb_ab_copy c = ab_sent[i];
    feed_msg_t msgs[$] = ab_msgs[c.frame.port * 1_000_000 + c.packet.number];
    if (c.bad && c.live_from >= c.packet.count && c.fill_end <= c.fill_first) continue;
    foreach (c.packet.price_at[k]) begin
      int m = c.packet.price_msg[k];
      ab_trigger_t t;
      if (m < c.live_from && !ab_fill_leaves(c, m)) continue;
      t.cycle = c.frame.byte_cycle(c.frame.price_end[k]);
      t.port = c.frame.port;
      t.msg = msgs[m];
      t.frame = c.frame;
      t.fill = m < c.live_from;
      t.host = 0;
      t.seq = c.packet.seq + longint'(m);
      t.load_count = c.load_count;
      triggers.push_back(t);
    end
  end
  foreach (ab_host_prices[i]) begin
    ab_trigger_t t;
    t.cycle = ab_host_prices[i].cycle;
    t.port = ab_host_prices[i].port;
    t.msg = cash((t.port == 0) ? CashIdA : CashIdB, ab_host_prices[i].price);
    t.frame = null;
    t.fill = 0;
    t.host = 1;
    t.seq = ab_host_prices[i].seq;
    t.load_count = ab_host_prices[i].load_count;
    triggers.push_back(t);
  end
  triggers.sort() with (item.cycle * 4 + item.port);

  for (int i = 0; i < triggers.size(); ) begin
    longint t = triggers[i].cycle;
    bit evaluated = 0;
    bit [2:0] valid = 0;
    lpt_tb_frame frames[3];
    logic signed [63:0] fair;
    logic signed [63:0] edge_buy;
    logic signed [63:0] edge_sell;
    bit blocked;
    while (i < triggers.size() && triggers[i].cycle == t) begin
      ab_trigger_t g = triggers[i++];
      int lane;
      if (g.msg.kind == MsgCash) begin
        // row 2 holds the instrument of port 0 outside the index
        int row = -1;
        if (g.port == 0 && g.msg.id == CashIdA) row = 0;
        else if (g.port == 1 && g.msg.id == CashIdB) row = 1;
        else if (g.port == 0 && g.msg.id == CashIdOther) row = 2;
        if (row < 0) continue;
        if (g.fill) begin
          if (ab_newer(rows[row], g.seq, g.load_count)) begin
            rows[row] = '{g.msg.price, 0, g.seq, g.load_count};
            ab_fills_applied[g.port]++;
          end else begin
            ab_fills_refused[g.port]++;
          end
          continue;
        end
        rows[row] = '{g.msg.price, 0, g.seq, g.load_count};
        if (g.host || row == 2) continue;
        lane = row;
        evaluated = 1;
        valid[lane] = 1;
        frames[lane] = g.frame;
      end else if (g.port == FutPort && g.msg.id == FutId && g.msg.side < 2) begin
        ab_row_t side_row = '{(g.msg.size != 0) ? g.msg.price : 0, g.msg.size, g.seq, g.load_count};
        if (g.fill) begin
          if (ab_newer((g.msg.side == 0) ? bid : ask, g.seq, g.load_count)) begin
            if (g.msg.side == 0) bid = side_row;
            else ask = side_row;
            ab_fills_applied[FutPort]++;
          end else begin
            ab_fills_refused[FutPort]++;
          end
          continue;
        end
        if (g.msg.side == 0) bid = side_row;
        else ask = side_row;
        evaluated = 1;
        valid[2] = 1;
        frames[2] = g.frame;
      end
    end
    if (!evaluated || !ab_trading) continue;

    begin
      int swaps = 0;
      foreach (swap_from[j]) if (t >= swap_from[j]) swaps++;
      fair = (64'(rows[0].value + rows[1].value) <<< 16) * ((swaps % 2 == 1) ? 2 : 1);
    end
    edge_buy = fair - (64'(ask.value) <<< 16);
    edge_sell = (64'(bid.value) <<< 16) - fair;
    blocked = bid.size == 0 || ask.size == 0 || bid.value >= ask.value || ab_blocked(t + 18);
    for (int p = 0; p < 3; p++) if (valid[p] && frames[p].tag == "inhibited") blocked = 1;
    begin
      bit buy = armed_buy && edge_buy >= (64'(BuyThreshold) <<< 16) && !blocked;
      bit sell = armed_sell && edge_sell >= (64'(SellThreshold) <<< 16) && !blocked;
      if (buy || sell) begin
        order_expect_t o;
        longint s;
        o.trigger_cycle = t;
        o.side = buy ? 0 : 1;
        o.price = buy ? ask.value + Aggression : bid.value - Aggression;
        o.qty = buy ? ((Clip < ask.size) ? Clip : ask.size) : ((Clip < bid.size) ? Clip : bid.size);
        o.trig_port = valid[0] ? 0 : valid[1] ? 1 : 2;
        o.trig_valid = valid;
        s = t + LatTotal;
        if (s < last_end + last_gap + 1) s = last_end + last_gap + 1;
        o.start_cycle = s;
        o.poisoned = 0;
        begin
          longint v = -1;
          int k_beat = TemplateLength / 8;
          int p_max = (1518 - TemplateLength - 4) / 8;
          for (int p = 0; p < 3; p++)
            if (valid[p]) begin
              if (frames[p].tag == "bad") o.poisoned = 1;
              if (frames[p].end_cycle() + 4 + longint'(VerdictDelay) > v)
                v = frames[p].end_cycle() + 4 + longint'(VerdictDelay);
            end
          o.pad = int'(v + 2 - s - k_beat);
          if (o.pad < 0) o.pad = 0;
          if (o.pad > p_max) o.pad = p_max;
        end
        frame_bytes = TemplateLength + 8 * o.pad + 4;
        last_end = s + 1 + frame_bytes / 8;
        last_gap = (frame_bytes % 8 <= 3) ? 1 : 2;
        expected_orders.push_back(o);
        if (buy) armed_buy = 0;
        else armed_sell = 0;
      end
      if (edge_buy < (64'(BuyThreshold - Hysteresis) <<< 16)) armed_buy = 1;
      if (edge_sell < (64'(SellThreshold - Hysteresis) <<< 16)) armed_sell = 1;
    end
  end
  ab_price_a = rows[0].value;
  ab_price_b = rows[1].value;
endfunction

// orders, reports, fill counters of the estimator and book, and the index against a full recomputation
task automatic ab_finish(input int min_orders = 1);
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (400) @(posedge clk);
  ab_predict_orders();
  if (expected_orders.size() < min_orders)
    fail($sformatf("the stimulus gives %0d orders, fewer than %0d", expected_orders.size(), min_orders));
  check_orders();
  check_reports();
  reg_expect("estimator", "FILLS_APPLIED0", ab_fills_applied[0]);
  reg_expect("estimator", "FILLS_APPLIED1", ab_fills_applied[1]);
  reg_expect("estimator", "FILLS_REFUSED0", ab_fills_refused[0]);
  reg_expect("estimator", "FILLS_REFUSED1", ab_fills_refused[1]);
  reg_expect("book", "FILLS_APPLIED", ab_fills_applied[FutPort]);
  reg_expect("book", "FILLS_REFUSED", ab_fills_refused[FutPort]);
  begin
    string names[8] = '{"FILLS_APPLIED0", "FILLS_APPLIED1", "FILLS_REFUSED0", "FILLS_REFUSED1", "UPDATES0",
                        "UPDATES1", "FILLS_APPLIED", "FILLS_REFUSED"};
    for (int id = 0; id < 8; id++)
      ab_expect_model((id < 6) ? "estimator" : "book", names[id], 0, 1, id, 0, 0, "end of test");
  end
  ab_expect_index("end of test");
endtask

// the index from the rows that the order reference ends with, and from the model
task automatic ab_expect_index(input string what);
  longint weight_a[2] = '{64'h1_0000, 64'h2_0000};
  longint weight_b[2] = '{64'h1_0000, 64'h2_0000};
  ab_predict_orders();
  expect_index(ab_price_a, ab_price_b, weight_a, weight_b, what);
endtask
