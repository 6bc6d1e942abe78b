// trading set-up: one index of two constituents, one contract, a fixed order template
localparam int TradeIndex = 0;
localparam int TradeContract = 0;
localparam logic [31:0] CashIdA = 32'd7;
localparam logic [31:0] CashIdB = 32'd9;
localparam logic [31:0] CashIdOther = 32'd8;
localparam logic [31:0] FutId = 32'd3;
localparam int SlotA = 5;
localparam int SlotB = 6;
localparam int SlotOther = 7;
localparam int BuyThreshold = 10;
localparam int SellThreshold = 10;
localparam int Hysteresis = 2;
localparam int Aggression = 1;
localparam int Clip = 5;
localparam int TemplateLength = 86;
localparam int TcpPayloadLength = 32;
localparam int MsgCash = 8'h43;
localparam int MsgFutures = 8'h46;
localparam int MsgFiller = 8'h58;

// frame byte offsets of the order template
localparam int OffIpId = 18;
localparam int OffIpCsum = 24;
localparam int OffSeq = 38;
localparam int OffAck = 42;
localparam int OffTcpCsum = 50;
localparam int OffOrderId = 62;
localparam int OffInstrument = 70;
localparam int OffSide = 74;
localparam int OffPrice = 78;
localparam int OffQty = 82;

byte unsigned order_template[TemplateLength];
logic [31:0] send_ptr = 32'h1000_0000;
logic [31:0] recv_ptr = 32'h2000_0000;
logic [15:0] ip_id = 16'h0100;

// bucket of an instrument ID in bank 0 with seed 0
function automatic logic [9:0] lookup_bucket0(input logic [31:0] id);
  logic [31:0] a;
  logic [31:0] m;
  logic [31:0] c;
  a = id;
  m = a + {a[20:0], a[31:21]};
  c = m ^ (m >> 16);
  return 10'((c ^ (c >> 10) ^ (c >> 20) ^ (c >> 30)) & 32'h3ff);
endfunction

task automatic lookup_place(input int lane, input logic [31:0] id, input int slot);
  reg_write("lookup", "SEED0", 0, lane);
  reg_write("lookup", "WAY0_ID", id, lane);
  reg_write("lookup", "WAY0_SLOT", {1'b1, 19'h0, 12'(slot)}, lane);
  for (int w = 1; w < 4; w++) begin
    reg_write("lookup", $sformatf("WAY%0d_ID", w), 0, lane);
    reg_write("lookup", $sformatf("WAY%0d_SLOT", w), 0, lane);
  end
  reg_write("lookup", "BUCKET_WRITE", {15'h0, 1'b0, 6'h0, lookup_bucket0(id)}, lane);
endtask

task automatic estimator_record(input int lane, input int slot, input int price_row, input bit member,
                                input int member_row);
  reg_write("estimator", "STG_SLOT", slot);
  reg_write("estimator", "STG_RECORD", {1'b1, 18'h0, 13'(price_row)});
  reg_write("estimator", "STG_MEMBER0", member ? {1'b1, 12'h0, 3'(TradeIndex), 6'h0, 10'(member_row)} : 0);
  for (int j = 1; j < 4; j++) reg_write("estimator", $sformatf("STG_MEMBER%0d", j), 0);
  reg_write("estimator", "CMD_RECORD", lane);
endtask

task automatic estimator_weight(input int lane, input int slot, input int bank, input logic [31:0] weight);
  reg_write("estimator", "STG_SLOT", slot);
  reg_write("estimator", "STG_VALUE", weight);
  reg_write("estimator", "CMD_WEIGHT", {25'h0, 3'(TradeIndex), 2'b0, 1'(bank), 1'(lane)});
endtask

task automatic estimator_price(input int lane, input int slot, input int price);
  reg_write("estimator", "STG_SLOT", slot);
  reg_write("estimator", "STG_VALUE", price);
  reg_write("estimator", "CMD_PRICE", lane);
endtask

task automatic reg_write64(input string unit, input string name, input logic [63:0] value);
  reg_write(unit, {name, "_LO"}, value[31:0]);
  reg_write(unit, {name, "_HI"}, value[63:32]);
endtask

function automatic logic [15:0] csum_add(input logic [31:0] sum, input logic [15:0] word);
  logic [31:0] s = sum + word;
  while (s > 32'hFFFF) s = s[15:0] + (s >> 16);
  return s[15:0];
endfunction

// ones' complement sum of frame bytes first to last, even bytes high
function automatic logic [15:0] csum_bytes(input byte unsigned data[], input int first, input int last,
                                           input logic [15:0] start = 0);
  logic [15:0] sum = start;
  for (int b = first; b <= last; b++) sum = csum_add(sum, (b % 2 == 0) ? {data[b], 8'h00} : {8'h00, data[b]});
  return sum;
endfunction

function automatic void build_order_template();
  byte unsigned t[];
  t = new[TemplateLength];
  foreach (t[i]) t[i] = 0;
  // ethernet
  t[0] = 8'h02; t[1] = 8'h00; t[2] = 8'h00; t[3] = 8'hEE; t[4] = 8'h00; t[5] = 8'h01;
  t[6] = 8'h02; t[7] = 8'h00; t[8] = 8'h00; t[9] = 8'hAA; t[10] = 8'h00; t[11] = 8'h02;
  t[12] = 8'h08; t[13] = 8'h00;
  // ipv4, total length 72, df, ttl 64, tcp
  t[14] = 8'h45; t[16] = 8'h00; t[17] = 8'd72; t[20] = 8'h40; t[22] = 8'd64; t[23] = 8'd6;
  t[26] = 10; t[27] = 1; t[28] = 0; t[29] = 2;
  t[30] = 10; t[31] = 1; t[32] = 0; t[33] = 3;
  // tcp: ports, data offset 5, psh ack, window
  t[34] = 8'hC3; t[35] = 8'h50; t[36] = 8'h1F; t[37] = 8'h90;
  t[46] = 8'h50; t[47] = 8'h18; t[48] = 8'hFF; t[49] = 8'hFF;
  // order message: length, type, fields patched by the transmitter
  t[54] = 8'(TcpPayloadLength); t[55] = 0; t[56] = 8'h4F;
  foreach (t[i]) order_template[i] = t[i];
endfunction

// checksum bases with the checksums and every patched field zero
function automatic void template_bases(output logic [15:0] ip_base, output logic [15:0] tcp_base);
  byte unsigned t[];
  t = new[TemplateLength];
  foreach (t[i]) t[i] = order_template[i];
  ip_base = csum_bytes(t, 14, 33);
  // pseudo header: addresses, protocol, tcp length, then the segment
  tcp_base = csum_bytes(t, 26, 33);
  tcp_base = csum_add(tcp_base, 16'd6);
  tcp_base = csum_add(tcp_base, 16'(20 + TcpPayloadLength));
  tcp_base = csum_bytes(t, 34, TemplateLength - 1, tcp_base);
endfunction

task automatic setup_trading(input int book_bid, input int book_ask);
  logic [15:0] ip_base;
  logic [15:0] tcp_base;

  // feed ports: group 0 on channel 0, the message templates
  for (int p = 0; p < NumPorts; p++) begin
    reg_write("parser", "GROUP0_ADDR_LO", {8'h5E, 8'(8'h10 + p), 16'h0000}, p);
    reg_write("parser", "GROUP0_ADDR_HI", 32'h0100, p);
    reg_write("parser", "GROUP0_MATCH", {1'b1, 11'h0, 4'h0, 16'd30001}, p);
    load_template(p, 0, MsgCash, 1, 8, 12, -1, -1);
    load_template(p, 1, MsgFutures, 2, 4, 12, 16, 8);
    load_template(p, 2, MsgFiller, 0, -1, -1, -1, -1);
  end

  // instruments and index 0 = A + B with weights 1.0 in bank A and 2.0 in bank B
  lookup_place(0, CashIdA, SlotA);
  lookup_place(0, CashIdOther, SlotOther);
  lookup_place(1, CashIdB, SlotB);
  estimator_record(0, SlotA, 0, 1, 0);
  estimator_record(0, SlotOther, 2, 0, 0);
  estimator_record(1, SlotB, 1, 1, 1);
  estimator_weight(0, SlotA, 0, 32'h0001_0000);
  estimator_weight(0, SlotA, 1, 32'h0002_0000);
  estimator_weight(1, SlotB, 0, 32'h0001_0000);
  estimator_weight(1, SlotB, 1, 32'h0002_0000);

  // contract 0 on the futures instrument, basis held at zero
  reg_write("book", "C0_INST_ID", FutId);
  reg_write("book", "C0_VALID", 1);
  reg_write("kalman", "FREEZE", 32'hFF);
  reg_write("decision", "C0_INDEX", {18'h0, 6'd0, 5'h0, 3'(TradeIndex)});
  reg_write("decision", "C0_RATIO", 32'h0100_0000);
  reg_write("decision", "C0_COOLDOWN", 0);
  reg_write64("decision", "C0_BUY_THR", 64'(BuyThreshold) << 16);
  reg_write64("decision", "C0_SELL_THR", 64'(SellThreshold) << 16);
  reg_write64("decision", "C0_HYST", 64'(Hysteresis) << 16);
  reg_write("decision", "C0_AGGR", Aggression);
  reg_write("decision", "C0_CLIP", Clip);

  // risk limits wide open
  reg_write("risk", "MAX_SIZE", 1000);
  reg_write("risk", "COLLAR", 1_000_000);
  reg_write("risk", "C0_LIMIT", 1_000_000);
  reg_write("risk", "BUCKET_DEPTH", 16'hFFFF);
  reg_write("risk", "TOKENS", 16'hFFFF);
  reg_write("risk", "BUCKET_INTERVAL", 0);

  // order template and fields
  build_order_template();
  for (int i = 0; i < 32; i++) begin
    logic [31:0] word = 0;
    for (int b = 0; b < 4; b++) if (4 * i + b < TemplateLength) word[8*b+:8] = order_template[4*i+b];
    reg_write("order_tx", $sformatf("TEMPLATE_%0d", i), word);
  end
  reg_write("order_tx", "TEMPLATE_LEN", TemplateLength);
  reg_write("order_tx", "TCP_PAYLOAD_LEN", TcpPayloadLength);
  reg_write("order_tx", "IP_ID", ip_id);
  reg_write("order_tx", "SEND_PTR", send_ptr);
  reg_write("session", "RCV_PTR", recv_ptr);
  template_bases(ip_base, tcp_base);
  reg_write("order_tx", "IP_CSUM_BASE", ip_base);
  reg_write("order_tx", "TCP_CSUM_BASE", tcp_base);
  reg_write("order_tx", "FIELD_ORDER_ID", 32'h100 | OffOrderId);
  reg_write("order_tx", "FIELD_INSTRUMENT", 32'h100 | OffInstrument);
  reg_write("order_tx", "FIELD_SIDE", 32'h100 | OffSide);
  reg_write("order_tx", "FIELD_PRICE", 32'h100 | OffPrice);
  reg_write("order_tx", "FIELD_QTY", 32'h100 | OffQty);
  reg_write("order_tx", "FIELD_IP_ID", 32'h100 | OffIpId);
  reg_write("order_tx", "FIELD_TCP_SEQ", 32'h100 | OffSeq);
  reg_write("order_tx", "FIELD_TCP_ACK", 32'h100 | OffAck);
  reg_write("order_tx", "FIELD_IP_CSUM", 32'h100 | OffIpCsum);
  reg_write("order_tx", "FIELD_TCP_CSUM", 32'h100 | OffTcpCsum);
  reg_write("order_tx", "INSTRUMENT_0", 32'h0000_BEEF);

  // prices of the index before any trigger, then the book
  estimator_price(0, SlotA, 500);
  estimator_price(1, SlotB, 505);
  reg_write("decision", "C0_ENABLE", 1);
endtask

// feed frames built here, with the sequence of each port's channel 0
longint feed_seq[NumPorts];

typedef struct {
  int port;
  int kind;
  logic [31:0] id;
  int price;
  int size;
  int side;
  int filler;
} feed_msg_t;

function automatic lpt_tb_frame make_feed_frame(input int port, input feed_msg_t msgs[$], input int tags = 0,
                                                input int options = 0);
  lpt_tb_frame f = new();
  byte unsigned payload[$];
  int price_at[$];
  int total;
  int ip_start = 14 + 4 * tags;
  int header;
  logic [15:0] checksum;
  for (int i = 0; i < 8; i++) payload.push_back(8'(feed_seq[port] >> (8 * i)));
  payload.push_back(8'(msgs.size()));
  payload.push_back(8'(msgs.size() >> 8));
  feed_seq[port] += msgs.size();
  foreach (msgs[m]) begin
    byte unsigned body[$];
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
      price_at.push_back(payload.size() + 15);
    end else if (msgs[m].kind == MsgFutures) begin
      for (int i = 0; i < 4; i++) body[4+i] = msgs[m].id[8*i+:8];
      body[8] = 8'(msgs[m].side);
      for (int i = 0; i < 4; i++) body[12+i] = 8'(msgs[m].price >> (8 * i));
      for (int i = 0; i < 4; i++) body[16+i] = 8'(msgs[m].size >> (8 * i));
      price_at.push_back(payload.size() + 15);
    end
    foreach (body[i]) payload.push_back(body[i]);
  end

  f.data = '{8'h01, 8'h00, 8'h5e, 8'(8'h10 + port), 8'h00, 8'h00, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01};
  for (int v = 0; v < tags; v++) begin
    f.data.push_back(8'h81);
    f.data.push_back(8'h00);
    f.data.push_back(8'h00);
    f.data.push_back(8'(v + 1));
  end
  f.data.push_back(8'h08);
  f.data.push_back(8'h00);
  total = 20 + 4 * options + 8 + payload.size();
  f.data.push_back(8'(8'h45 + options));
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
  f.data.push_back(0);
  for (int i = 0; i < 4 * options; i++) f.data.push_back(8'h01);
  begin
    byte unsigned d[];
    d = new[f.data.size()];
    foreach (d[i]) d[i] = f.data[i];
    checksum = ~csum_bytes(d, ip_start, ip_start + 20 + 4 * options - 1);
  end
  f.data[ip_start + 10] = checksum[15:8];
  f.data[ip_start + 11] = checksum[7:0];
  f.data.push_back(8'h9c);
  f.data.push_back(8'h40);
  f.data.push_back(8'h75);
  f.data.push_back(8'h31);
  f.data.push_back(8'((8 + payload.size()) >> 8));
  f.data.push_back(8'(8 + payload.size()));
  f.data.push_back(0);
  f.data.push_back(0);
  header = f.data.size();
  foreach (payload[i]) f.data.push_back(payload[i]);
  while (f.data.size() < 60) f.data.push_back(0);
  foreach (price_at[i]) f.price_end.push_back(header + price_at[i]);
  f.append_fcs();
  return f;
endfunction

// messages of every sent frame, for the reference below
typedef struct {
  longint cycle;
  int port;
  feed_msg_t msg;
  lpt_tb_frame frame;
} trigger_t;

lpt_tb_frame sent_feed[$];
feed_msg_t sent_msgs[$][$];

function automatic void send_feed(input int port, input feed_msg_t msgs[$], input int tags = 0,
                                  input int options = 0, input bit bad_fcs = 0);
  lpt_tb_frame f = make_feed_frame(port, msgs, tags, options);
  if (bad_fcs) begin
    f.corrupt_fcs();
    f.tag = "bad";
  end
  serdes[port].push(f);
  sent_feed.push_back(f);
  sent_msgs.push_back(msgs);
endfunction

// expected orders from a small reference of this set-up: one index, one contract, frozen basis
typedef struct {
  longint trigger_cycle;
  longint start_cycle;
  int trig_port;
  int side;
  int price;
  int qty;
  bit poisoned;
  int pad;
  bit [2:0] trig_valid;
  int trig_frame[3];
} order_expect_t;

order_expect_t expected_orders[$];

// first trigger cycle that sees each bank swap of index 0
longint swap_from[$];

function automatic void predict_orders(input int bid_px, input int bid_sz, input int ask_px, input int ask_sz,
                                       input int price_a, input int price_b);
  trigger_t triggers[$];
  longint cycles[$];
  bit armed_buy = 1;
  bit armed_sell = 1;
  longint last_end = -100;
  int last_gap = 0;
  int frame_bytes = TemplateLength + 4;
  expected_orders.delete();

  foreach (sent_feed[i]) begin
    int k = 0;
    foreach (sent_msgs[i][m]) begin
      if (sent_msgs[i][m].kind == MsgCash || sent_msgs[i][m].kind == MsgFutures) begin
        trigger_t t;
        t.cycle = sent_feed[i].byte_cycle(sent_feed[i].price_end[k]);
        t.port = sent_feed[i].port;
        t.msg = sent_msgs[i][m];
        t.frame = sent_feed[i];
        triggers.push_back(t);
        k++;
      end
    end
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
      trigger_t g = triggers[i++];
      if (g.msg.kind == MsgCash) begin
        if (g.port == 0 && g.msg.id == CashIdA) begin
          price_a = g.msg.price;
          evaluated = 1;
          valid[0] = 1;
          frames[0] = g.frame;
        end else if (g.port == 1 && g.msg.id == CashIdB) begin
          price_b = g.msg.price;
          evaluated = 1;
          valid[1] = 1;
          frames[1] = g.frame;
        end
      end else if (g.port == FutPort && g.msg.id == FutId && g.msg.side < 2) begin
        if (g.msg.side == 0) begin
          bid_px = (g.msg.size != 0) ? g.msg.price : 0;
          bid_sz = g.msg.size;
        end else begin
          ask_px = (g.msg.size != 0) ? g.msg.price : 0;
          ask_sz = g.msg.size;
        end
        evaluated = 1;
        valid[2] = 1;
        frames[2] = g.frame;
      end
    end
    if (!evaluated) continue;

    begin
      int swaps = 0;
      foreach (swap_from[j]) if (t >= swap_from[j]) swaps++;
      fair = (64'(price_a + price_b) <<< 16) * ((swaps % 2 == 1) ? 2 : 1);
    end
    edge_buy = fair - (64'(ask_px) <<< 16);
    edge_sell = (64'(bid_px) <<< 16) - fair;
    blocked = bid_sz == 0 || ask_sz == 0 || bid_px >= ask_px;
    for (int p = 0; p < 3; p++) if (valid[p] && frames[p].tag == "inhibited") blocked = 1;
    begin
      bit buy = armed_buy && edge_buy >= (64'(BuyThreshold) <<< 16) && !blocked;
      bit sell = armed_sell && edge_sell >= (64'(SellThreshold) <<< 16) && !blocked;
      if (buy || sell) begin
        order_expect_t o;
        longint s;
        o.trigger_cycle = t;
        o.side = buy ? 0 : 1;
        o.price = buy ? ask_px + Aggression : bid_px - Aggression;
        o.qty = buy ? ((Clip < ask_sz) ? Clip : ask_sz) : ((Clip < bid_sz) ? Clip : bid_sz);
        o.trig_port = valid[0] ? 0 : valid[1] ? 1 : 2;
        o.trig_valid = valid;
        s = t + LatTotal;
        if (s < last_end + last_gap + 1) s = last_end + last_gap + 1;
        o.start_cycle = s;
        // verdict of each trigger frame four cycles after its terminate block, and the flag window
        o.poisoned = 0;
        begin
          longint v = -1;
          int k_beat = TemplateLength / 8;
          int p_max = (1518 - TemplateLength - 4) / 8;
          for (int p = 0; p < 3; p++)
            if (valid[p]) begin
              if (frames[p].tag == "bad") o.poisoned = 1;
              if (frames[p].end_cycle() + 4 + longint'(VerdictDelay) > v) v = frames[p].end_cycle() + 4 + longint'(VerdictDelay);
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
endfunction

// the order frame expected on the wire for one order
function automatic void expected_order_bytes(input order_expect_t o, input logic [63:0] order_id,
                                             input logic [31:0] seq_no, input logic [15:0] ident,
                                             output byte unsigned frame[]);
  logic [15:0] sum;
  frame = new[TemplateLength];
  foreach (frame[i]) frame[i] = order_template[i];
  for (int i = 0; i < 8; i++) frame[OffOrderId + i] = order_id[8*i+:8];
  for (int i = 0; i < 4; i++) frame[OffInstrument + i] = 8'(32'h0000_BEEF >> (8 * i));
  frame[OffSide] = 8'(o.side);
  for (int i = 0; i < 4; i++) frame[OffPrice + i] = 8'(o.price >> (8 * i));
  for (int i = 0; i < 4; i++) frame[OffQty + i] = 8'(o.qty >> (8 * i));
  frame[OffIpId] = ident[15:8];
  frame[OffIpId + 1] = ident[7:0];
  for (int i = 0; i < 4; i++) frame[OffSeq + i] = seq_no[8*(3-i)+:8];
  for (int i = 0; i < 4; i++) frame[OffAck + i] = recv_ptr[8*(3-i)+:8];
  frame[OffIpCsum] = 0;
  frame[OffIpCsum + 1] = 0;
  sum = ~csum_bytes(frame, 14, 33);
  frame[OffIpCsum] = sum[15:8];
  frame[OffIpCsum + 1] = sum[7:0];
  frame[OffTcpCsum] = 0;
  frame[OffTcpCsum + 1] = 0;
  sum = csum_bytes(frame, 26, 33);
  sum = csum_add(sum, 16'd6);
  sum = csum_add(sum, 16'(20 + TcpPayloadLength));
  sum = ~csum_bytes(frame, 34, TemplateLength - 1, sum);
  frame[OffTcpCsum] = sum[15:8];
  frame[OffTcpCsum + 1] = sum[7:0];
endfunction

int latency_min = 1 << 30;
int latency_max = -1;
int orders_checked;

task automatic check_orders();
  logic [31:0] seq_no = send_ptr;
  logic [15:0] ident = ip_id;
  int n_seen;
  collect_records();
  n_seen = tx_decoder[FutPort].frames.size();
  if (n_seen != expected_orders.size())
    fail($sformatf("%0d orders on port 2, %0d expected", n_seen, expected_orders.size()));
  foreach (expected_orders[i]) begin
    order_expect_t o = expected_orders[i];
    lpt_tb_tx_frame f;
    byte unsigned frame[];
    logic [63:0] order_id;
    int latency;
    if (i >= n_seen) begin
      fail($sformatf("order %0d (trigger cycle %0d, side %0d, price %0d) missing", i, o.trigger_cycle, o.side,
                     o.price));
      continue;
    end
    f = tx_decoder[FutPort].frames[i];
    latency = int'(f.start_cycle - o.trigger_cycle);
    if (o.start_cycle == o.trigger_cycle + LatTotal) begin
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    if (f.start_cycle != o.start_cycle)
      fail($sformatf("order %0d: start block in cycle %0d, expected %0d (trigger cycle %0d, port %0d)", i,
                     f.start_cycle, o.start_cycle, o.trigger_cycle, o.trig_port));
    for (int b = 0; b < 8; b++) order_id[8*b+:8] = (f.data.size() > OffOrderId + 7) ? f.data[OffOrderId + b] : 0;
    expected_order_bytes(o, order_id, seq_no, ident, frame);
    if (f.data.size() != TemplateLength + 8 * o.pad + 4)
      fail($sformatf("order %0d: %0d bytes, expected %0d with %0d pad beats", i, f.data.size(),
                     TemplateLength + 8 * o.pad + 4, o.pad));
    foreach (frame[b])
      if (b < f.data.size() && f.data[b] != frame[b]) begin
        fail($sformatf("order %0d: byte %0d is %h, expected %h", i, b, f.data[b], frame[b]));
        break;
      end
    for (int b = TemplateLength; b < f.data.size() - 4; b++)
      if (f.data[b] != 0) begin
        fail($sformatf("order %0d: pad byte %0d is %h", i, b, f.data[b]));
        break;
      end
    if (f.fcs != (o.poisoned ? FcsInverted : FcsGood))
      fail($sformatf("order %0d: fcs %s, trigger frame %s", i, f.fcs.name(), o.poisoned ? "bad" : "good"));
    if (order_id[63:6] != 58'(i)) fail($sformatf("order %0d: order counter %0d in the client order ID", i, order_id[63:6]));
    if (!o.poisoned) seq_no += TcpPayloadLength;
    ident++;
    orders_checked++;
  end
  note($sformatf("%0d orders checked, latency on an idle port %0d to %0d cycles", orders_checked, latency_min,
                 latency_max));
  if (orders_checked > 0 && (latency_min != LatTotal || latency_max != LatTotal))
    fail($sformatf("latency spread: %0d to %0d, specified %0d", latency_min, latency_max, LatTotal));
  if (reports_seen != expected_orders.size())
    fail($sformatf("%0d order reports, %0d orders", reports_seen, expected_orders.size()));
endtask

// order reports against the frames
task automatic check_reports();
  int k = 0;
  foreach (u_axis.records[i]) begin
    lpt_tb_axis_record r = u_axis.records[i];
    if (r.beats[0][7:0] != 8'h02) continue;
    if (k < expected_orders.size() && k < tx_decoder[FutPort].frames.size()) begin
      order_expect_t o = expected_orders[k];
      lpt_tb_tx_frame f = tx_decoder[FutPort].frames[k];
      if (r.beats[0][10:8] != TradeContract || r.beats[0][11] != o.side || r.beats[0][15] != o.poisoned
          || r.beats[0][23:22] != o.trig_port || r.beats[0][31:24] != o.pad)
        fail($sformatf("report %0d beat 0 %h: side %0d poisoned %0d port %0d pad %0d expected", k, r.beats[0],
                       o.side, o.poisoned, o.trig_port, o.pad));
      if (r.beats[2][31:0] != 32'(o.price) || r.beats[2][63:32] != 32'(o.qty))
        fail($sformatf("report %0d price %0d qty %0d, expected %0d %0d", k, $signed(r.beats[2][31:0]),
                       r.beats[2][63:32], o.price, o.qty));
      for (int p = 0; p < 3; p++)
        if (r.beats[6+p][52] != o.trig_valid[p]) fail($sformatf("report %0d trigger %0d valid %0d", k, p, r.beats[6+p][52]));
      if (f.data.size() > OffOrderId + 7) begin
        logic [63:0] id;
        for (int b = 0; b < 8; b++) id[8*b+:8] = f.data[OffOrderId + b];
        if (r.beats[1] != id) fail($sformatf("report %0d order id %h, frame has %h", k, r.beats[1], id));
      end
    end
    k++;
  end
endtask

// frees every order table entry once the orders have left
task automatic release_entries();
  foreach (tx_decoder[FutPort].frames[i]) begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[i];
    logic [63:0] id = '0;
    for (int b = 0; b < 8; b++) if (f.data.size() > OffOrderId + b) id[8*b+:8] = f.data[OffOrderId + b];
    if (f.data.size() > OffOrderId + 7 && f.fcs == FcsGood) begin
      reg_write("risk", "RELEASE_LO", id[31:0]);
      reg_write("risk", "RELEASE_HI", id[63:32]);
    end
  end
endtask

function automatic feed_msg_t cash(input logic [31:0] id, input int price);
  feed_msg_t m;
  m.kind = MsgCash;
  m.id = id;
  m.price = price;
  return m;
endfunction

function automatic feed_msg_t futures(input int side, input int price, input int size);
  feed_msg_t m;
  m.kind = MsgFutures;
  m.id = FutId;
  m.side = side;
  m.price = price;
  m.size = size;
  return m;
endfunction

function automatic feed_msg_t filler(input int length);
  feed_msg_t m;
  m.kind = MsgFiller;
  m.filler = length;
  return m;
endfunction

task automatic trading_start();
  model_compare = 1;
  start_engine();
  for (int p = 0; p < NumPorts; p++) serdes_start(p, 0);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  setup_trading(0, 0);
  u_axis.ready_permille = 700;
  // book 1000 x 1010, index 1005: no edge
  send_feed(FutPort, '{futures(0, 1000, 50), futures(1, 1010, 40)});
  wait_serdes_idle(FutPort);
endtask

task automatic trading_finish();
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (400) @(posedge clk);
  predict_orders(0, 0, 0, 0, 500, 505);
  if (expected_orders.size() == 0) fail("the stimulus gives no order, so nothing was checked");
  check_orders();
  check_reports();
endtask

// directed triggers on each port, price fields at every alignment, orders on an idle port
task automatic test_orders_directed();
  lpt_tb_rng rng = new(seed + 21);
  trading_start();
  for (int round = 0; round < 24; round++) begin
    int p = round % 3;
    feed_msg_t msgs[$];
    for (int f = 0; f < round % 4; f++) msgs.push_back(filler(8 + rng.below(12)));
    if (p == 0) msgs.push_back(cash(CashIdA, (round % 2 == 0) ? 540 : 500));
    else if (p == 1) msgs.push_back(cash(CashIdB, (round % 2 == 0) ? 480 : 505));
    else msgs.push_back(futures(1, (round % 2 == 0) ? 990 : 1010, 40));
    for (int f = 0; f < rng.below(3); f++) msgs.push_back(filler(8 + rng.below(30)));
    send_feed(p, msgs, round % 3, round % 2);
    wait_serdes_idle(p);
    repeat (60) @(posedge clk);
  end
  trading_finish();
endtask

// random traffic on all three ports, checked against the reference above
task automatic test_orders_random();
  lpt_tb_rng rng = new(seed + 22);
  int price_a = 500;
  int price_b = 505;
  trading_start();
  for (int n = 0; n < 150; n++) begin
    int p = rng.below(3);
    feed_msg_t msgs[$];
    int count = 1 + rng.below(3);
    for (int m = 0; m < count; m++) begin
      case (rng.below(5))
        0: msgs.push_back(filler(8 + rng.below(24)));
        default:
          if (p == 0) msgs.push_back(cash(rng.chance(800) ? CashIdA : CashIdOther, 480 + rng.below(60)));
          else if (p == 1) msgs.push_back(cash(CashIdB, 480 + rng.below(60)));
          else msgs.push_back(futures(rng.below(2), 995 + rng.below(20), 1 + rng.below(60)));
      endcase
    end
    send_feed(p, msgs, rng.below(3), rng.below(3));
    // one port at a time keeps at most two orders queued
    wait_serdes_idle(p);
    repeat (rng.range(20, 60)) @(posedge clk);
    if (n % 40 == 39) release_entries();
  end
  trading_finish();
endtask

// both venues update the index in one cycle: one order naming port 0
task automatic test_orders_same_cycle();
  trading_start();
  for (int round = 0; round < 6; round++) begin
    int up = (round % 2 == 0);
    send_feed(0, '{cash(CashIdA, up ? 530 : 500)});
    send_feed(1, '{cash(CashIdB, up ? 520 : 505)});
    wait_serdes_idle(0);
    wait_serdes_idle(1);
    repeat (60) @(posedge clk);
  end
  trading_finish();
  foreach (expected_orders[i])
    if (expected_orders[i].trig_valid != 3'b011) fail($sformatf("order %0d: triggers %b, not both cash ports",
                                                                 i, expected_orders[i].trig_valid));
endtask

// a bad fcs on the trigger frame after the order has started, and late verdicts that pad the order
task automatic test_orders_poison();
  trading_start();
  for (int round = 0; round < 8; round++) begin
    feed_msg_t msgs[$];
    int up = (round % 2 == 0);
    msgs.push_back(cash(CashIdA, up ? 540 : 500));
    // a long tail moves the verdict past the order's template
    for (int f = 0; f < 4 * round; f++) msgs.push_back(filler(40));
    send_feed(0, msgs, 0, 0, round % 3 == 1);
    wait_serdes_idle(0);
    repeat (80) @(posedge clk);
  end
  trading_finish();
  begin
    int poisoned = 0;
    foreach (expected_orders[i]) poisoned += expected_orders[i].poisoned;
    if (poisoned == 0) fail("no poisoned order in the poison test");
    reg_expect("order_tx", "ORDERS_POISONED", poisoned);
    reg_expect("order_tx", "SEND_PTR", send_ptr + TcpPayloadLength * (expected_orders.size() - poisoned));
  end
endtask

// a sequence gap on port 0 blocks index 0 until the host reloads the price and clears the fault
task automatic clear_fault(input int port, input int channel);
  logic [31:0] counts;
  reg_read("decoder", $sformatf("FAULT_COUNT_%0d", channel / 4), counts, port);
  reg_write("decoder", "FAULT_CLEAR", {16'h0, counts[8*(channel%4)+:8], 4'h0, 4'(channel)}, port);
endtask

task automatic test_orders_gap();
  logic [31:0] fault;
  trading_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  clear_fault(0, 0);
  reg_read("decoder", "FAULT", fault, 0);
  if (fault[0]) fail("channel 0 of port 0 still faulted after the clear");

  // trading before the gap
  send_feed(0, '{cash(CashIdA, 540)});
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);
  send_feed(0, '{cash(CashIdA, 500)});
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);

  // a packet five messages ahead: faulted before its own record
  feed_seq[0] += 5;
  send_feed(0, '{cash(CashIdA, 540)});
  sent_feed[sent_feed.size() - 1].tag = "inhibited";
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);
  reg_read("decoder", "FAULT", fault, 0);
  if (!fault[0]) fail("no fault after a sequence gap");
  if (count_events(EvSeqGap, EvSrcDecoder) != 1) fail("no gap event");
  for (int i = 0; i < 4; i++) begin
    send_feed(i % 2, '{cash((i % 2 == 0) ? CashIdA : CashIdB, (i % 2 == 0) ? 500 + 40 * (i / 2 % 2) : 505)});
    sent_feed[sent_feed.size() - 1].tag = "inhibited";
    wait_serdes_idle(i % 2);
    repeat (100) @(posedge clk);
  end

  // reload the price the feed last sent, then clear
  estimator_price(0, SlotA, 540);
  clear_fault(0, 0);
  reg_read("decoder", "FAULT", fault, 0);
  if (fault[0]) fail("fault still set after reload and clear");
  repeat (50) @(posedge clk);
  send_feed(0, '{cash(CashIdA, 500)});
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);
  send_feed(0, '{cash(CashIdA, 541)});
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);
  trading_finish();
  if (expected_orders.size() < 2) fail("gap test produced too few orders to show the block");
endtask

// a trigger one cycle before, in and after the cycle in which a weight swap takes effect, and a swap
// carried out around the cycle in which the trigger's update enters the estimator
task automatic test_orders_swap();
  int delta[6] = '{12, 13, 14, 6, 7, 8};
  trading_start();
  for (int round = 0; round < 6; round++) begin
    lpt_tb_frame f;
    longint t;
    int id;
    logic [1:0] resp;
    // re-arm on bank A, then a small move timed against a swap to bank B
    // the last three rounds carry out the swap one cycle before, in and after the update's entry, t + 10
    send_feed(0, '{cash(CashIdA, 500)});
    wait_serdes_idle(0);
    repeat (100) @(posedge clk);
    send_feed(0, '{cash(CashIdA, 501)});
    f = sent_feed[sent_feed.size() - 1];
    while (!f.started || f.block_cycle[0] < 0) @(posedge clk);
    t = f.block_cycle[0] + 1 + f.price_end[0] / 8;
    while (cycle < t + delta[round] - 1) @(posedge clk);
    id = u_axil.post_write(reg_addr("estimator", "CMD_SWAP"), 32'h1);
    u_axil.wait_write(id, resp);
    if (u_axil.write_accept_cycle[id] != t + delta[round])
      fail($sformatf("swap handshake in cycle %0d, wanted %0d", u_axil.write_accept_cycle[id], t + delta[round]));
    // the swap cycle is five cycles after the handshake, the decision of t is t + 18
    swap_from.push_back(u_axil.write_accept_cycle[id] + 5 - 18);
    wait_serdes_idle(0);
    repeat (100) @(posedge clk);
    // back to bank A
    id = u_axil.post_write(reg_addr("estimator", "CMD_SWAP"), 32'h1);
    u_axil.wait_write(id, resp);
    swap_from.push_back(u_axil.write_accept_cycle[id] + 5 - 18);
    repeat (100) @(posedge clk);
  end
  trading_finish();
endtask

// dense traffic on all three ports at once with bubbles, every order and record against the model
task automatic test_orders_dense();
  lpt_tb_rng rng = new(seed + 23);
  if (!model_on) fail("orders_dense needs the reference model");
  trading_start();
  for (int p = 0; p < NumPorts; p++) begin
    serdes[p].extra_idle_max = 3;
    serdes[p].bubble_permille = 20;
    serdes[p].bubble_burst_max = 2;
  end
  u_axis.ready_permille = 1000;
  for (int n = 0; n < 240; n++) begin
    int p = rng.below(3);
    feed_msg_t msgs[$];
    int count = 1 + rng.below(4);
    for (int m = 0; m < count; m++) begin
      if (rng.chance(200)) msgs.push_back(filler(8 + rng.below(24)));
      else if (p == 0) msgs.push_back(cash(rng.chance(800) ? CashIdA : CashIdOther, 470 + rng.below(80)));
      else if (p == 1) msgs.push_back(cash(CashIdB, 470 + rng.below(80)));
      else msgs.push_back(futures(rng.below(2), 990 + rng.below(30), rng.below(60)));
    end
    send_feed(p, msgs, rng.below(3), rng.below(4), rng.chance(60));
    if (rng.chance(300)) repeat (rng.below(40)) @(posedge clk);
    if (n % 30 == 29) begin
      for (int q = 0; q < NumPorts; q++) wait_serdes_idle(q);
      repeat (200) @(posedge clk);
      release_entries();
    end
  end
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (600) @(posedge clk);
  collect_records();
  note($sformatf("%0d orders on port 2, %0d poisoned", tx_decoder[FutPort].frames.size(),
                 count_fcs(FcsInverted)));
  if (tx_decoder[FutPort].frames.size() < 10) fail("dense traffic produced fewer than 10 orders");
endtask

function automatic int count_fcs(input fcs_e kind);
  int n = 0;
  foreach (tx_decoder[FutPort].frames[i]) if (tx_decoder[FutPort].frames[i].fcs == kind) n++;
  return n;
endfunction

// both cash ports at full rate with back-to-back 32-byte messages: every message becomes a record
task automatic test_throughput();
  int messages[NumCashPorts];
  logic [31:0] value;
  start_engine();
  for (int p = 0; p < NumCashPorts; p++) serdes_start(p, 0);
  for (int p = 0; p < NumCashPorts; p++) wait_lock(p);
  setup_trading(0, 0);
  for (int p = 0; p < NumCashPorts; p++) serdes[p].ipg = 12;
  for (int n = 0; n < 40; n++)
    for (int p = 0; p < NumCashPorts; p++) begin
      feed_msg_t msgs[$];
      for (int m = 0; m < 44; m++) begin
        feed_msg_t c = cash((p == 0) ? CashIdA : CashIdB, 400 + (n * 44 + m) % 200);
        c.filler = 32;
        msgs.push_back(c);
      end
      messages[p] += 44;
      send_feed(p, msgs);
    end
  for (int p = 0; p < NumCashPorts; p++) wait_serdes_idle(p);
  repeat (200) @(posedge clk);
  for (int p = 0; p < NumCashPorts; p++) begin
    reg_expect("decoder", "CNT_RECORDS", messages[p], p);
    reg_expect("decoder", "CNT_MALFORMED", 0, p);
    reg_expect("decoder", "CNT_GAPS", 0, p);
    reg_expect("lookup", "LOOKUPS", messages[p], p);
    reg_expect("lookup", "MISSES", 0, p);
    reg_read("mac", "GOOD_FRAMES", value, p);
    if (value != 40) fail($sformatf("port %0d: %0d good frames of 40", p, value));
  end
  reg_expect("estimator", "UPDATES0", messages[0]);
  reg_expect("estimator", "UPDATES1", messages[1]);
endtask
