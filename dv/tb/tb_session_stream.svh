`ifdef TB_MODEL
import "DPI-C" function longint lpt_model_session_value(input longint now, input int which);
`endif

// venue side of the order session, the reverse of the order template
localparam logic [47:0] VenueMac = 48'h02_00_00_EE_00_01;
localparam logic [47:0] EngineMac = 48'h02_00_00_AA_00_02;
localparam logic [31:0] VenueAck = 32'h1000_0000;
localparam int MaxSegmentPayload = 1460;

typedef enum int {
  RespAccepted,
  RespFill,
  RespDone,
  RespCancel,
  RespReject,
  RespFillShort,
  RespDoneShort,
  RespAcceptedShort
} resp_layout_e;

typedef struct {
  int index;
  int msg_type;
  int kind;
  int length;
  int id_off;
  int price_off;
  int size_off;
  int leaves_off;
} resp_layout_t;

// the layouts of the generated session cases, loaded as templates 4 to 11
resp_layout_t resp_layouts[8] = '{
  '{4, 'h61, 3, 24, 4, 12, 16, -1},
  '{5, 'h62, 4, 24, 4, 12, 16, 20},
  '{6, 'h63, 5, 12, 4, -1, -1, -1},
  '{7, 'h64, 6, 12, 4, -1, -1, -1},
  '{8, 'h65, 7, 12, 4, -1, -1, -1},
  '{9, 'h66, 4, 15, 3, -1, 11, -1},
  '{10, 'h67, 5, 11, 3, -1, -1, -1},
  '{11, 'h68, 3, 11, 3, -1, -1, -1}
};

function automatic void put_le(ref byte unsigned body[$], input int at, input longint value, input int bytes);
  for (int i = 0; i < bytes; i++) body[at+i] = 8'(value >> (8 * i));
endfunction

function automatic void stream_response(ref byte unsigned stream[$], input resp_layout_e layout,
                                        input logic [63:0] id, input int price = 0, input int size = 0,
                                        input int leaves = 0);
  resp_layout_t l = resp_layouts[layout];
  byte unsigned body[$];
  for (int i = 0; i < l.length; i++) body.push_back(0);
  put_le(body, 0, l.length, 2);
  body[2] = 8'(l.msg_type);
  put_le(body, l.id_off, id, 8);
  if (l.price_off >= 0) put_le(body, l.price_off, price, 4);
  if (l.size_off >= 0) put_le(body, l.size_off, size, 4);
  if (l.leaves_off >= 0) put_le(body, l.leaves_off, leaves, 4);
  foreach (body[i]) stream.push_back(body[i]);
endfunction

// one venue segment: ethernet, ipv4 without options, tcp without options, payload, fcs
function automatic lpt_tb_frame venue_segment(input logic [31:0] seq, input byte unsigned payload[$],
                                              input bit fin = 0, input bit bad_fcs = 0);
  lpt_tb_frame f = new();
  byte unsigned d[];
  int total = 40 + payload.size();
  int tcp_end;
  logic [15:0] checksum;
  f.port = FutPort;
  f.tag = $sformatf("seq %h", seq);
  for (int i = 5; i >= 0; i--) f.data.push_back(EngineMac[8*i+:8]);
  for (int i = 5; i >= 0; i--) f.data.push_back(VenueMac[8*i+:8]);
  f.data.push_back(8'h08);
  f.data.push_back(8'h00);

  // ipv4: df, ttl 64, tcp
  f.data.push_back(8'h45);
  f.data.push_back(8'h00);
  f.data.push_back(8'(total >> 8));
  f.data.push_back(8'(total));
  f.data.push_back(8'h00);
  f.data.push_back(8'h01);
  f.data.push_back(8'h40);
  f.data.push_back(8'h00);
  f.data.push_back(8'd64);
  f.data.push_back(8'd6);
  f.data.push_back(8'h00);
  f.data.push_back(8'h00);
  for (int i = 3; i >= 0; i--) f.data.push_back(SessionRemoteIp[8*i+:8]);
  for (int i = 3; i >= 0; i--) f.data.push_back(SessionLocalIp[8*i+:8]);

  // tcp: ports, sequence, acknowledgment, psh ack and fin, window
  f.data.push_back(SessionRemotePort[15:8]);
  f.data.push_back(SessionRemotePort[7:0]);
  f.data.push_back(SessionLocalPort[15:8]);
  f.data.push_back(SessionLocalPort[7:0]);
  for (int i = 3; i >= 0; i--) f.data.push_back(seq[8*i+:8]);
  for (int i = 3; i >= 0; i--) f.data.push_back(VenueAck[8*i+:8]);
  f.data.push_back(8'h50);
  f.data.push_back(fin ? 8'h19 : 8'h18);
  f.data.push_back(8'hFF);
  f.data.push_back(8'hFF);
  for (int i = 0; i < 4; i++) f.data.push_back(8'h00);
  foreach (payload[i]) f.data.push_back(payload[i]);
  tcp_end = f.data.size() - 1;

  // checksums, the tcp one over the pseudo header
  d = new[f.data.size()];
  foreach (d[i]) d[i] = f.data[i];
  checksum = ~csum_bytes(d, 14, 33);
  f.data[24] = checksum[15:8];
  f.data[25] = checksum[7:0];
  checksum = csum_bytes(d, 26, 33);
  checksum = csum_add(checksum, 16'd6);
  checksum = csum_add(checksum, 16'(20 + payload.size()));
  checksum = ~csum_bytes(d, 34, tcp_end, checksum);
  f.data[50] = checksum[15:8];
  f.data[51] = checksum[7:0];

  while (f.data.size() < 60) f.data.push_back(0);
  f.append_fcs();
  if (bad_fcs) f.corrupt_fcs();
  return f;
endfunction

// orders of the test and the responses in the stream, as the risk gate section applies them
typedef struct {
  logic [63:0] id;
  bit sell;
  int remaining;
  bit open;
  int planned;
  bit planned_open;
} trim_order_t;

typedef struct {
  int last;
  int order;
  resp_layout_e layout;
  int size;
} trim_message_t;

class trim_book;
  trim_order_t orders[$];
  trim_message_t messages[$];
  int applied;
  longint position;
  longint open_buy;
  longint open_sell;

  function int open_count();
    int n = 0;
    foreach (orders[i]) n += orders[i].open;
    return n;
  endfunction

  function logic [63:0] free_mask();
    logic [63:0] mask = '1;
    foreach (orders[i]) if (orders[i].open) mask[orders[i].id[5:0]] = 0;
    return mask;
  endfunction

  function void fired(input logic [63:0] id, input bit sell);
    orders.push_back('{id, sell, Clip, 1, Clip, 1});
    if (sell) open_sell += Clip;
    else open_buy += Clip;
  endfunction

  // every message whose last byte lies below the committed pointer
  function void commit(input int pointer);
    while (applied < messages.size() && messages[applied].last < pointer) begin
      trim_message_t m = messages[applied++];
      int moved;
      case (m.layout)
        RespFill, RespFillShort: begin
          moved = (m.size < orders[m.order].remaining) ? m.size : orders[m.order].remaining;
          orders[m.order].remaining -= moved;
          if (orders[m.order].sell) begin
            position -= m.size;
            open_sell -= moved;
          end else begin
            position += m.size;
            open_buy -= moved;
          end
        end
        RespDone, RespDoneShort, RespCancel, RespReject: begin
          if (orders[m.order].sell) open_sell -= orders[m.order].remaining;
          else open_buy -= orders[m.order].remaining;
          orders[m.order].remaining = 0;
          orders[m.order].open = 0;
        end
        default: ;
      endcase
    end
  endfunction
endclass

// segments cut from one response stream at random boundaries, with repeats of earlier bytes
task automatic test_session_trim_random();
  lpt_tb_rng rng = new(seed * 977 + 31);
  trim_book book = new();
  byte unsigned stream[$];
  logic [63:0] id;
  int pointer = 0;
  int kinds[3] = '{0, 0, 0};
  int bad_segments = 0;
  int committed = 0;
  int dropped = 0;
  bit fin_trimmed;
  int checks = 0;
  int rounds = 80;
  int max_rounds = 160;
  int round;
  int trimmed = 0;
  bit [7:0] skip_lanes = '0;
  int lanes_round = -1;
  trim_start();

  // past the planned rounds only while a goal of the end check is unmet
  for (round = 0; round < max_rounds; round++) begin
    string what = $sformatf("trim round %0d", round);
    if (round >= rounds && skip_lanes == '1 && trimmed >= 10 && kinds[2] >= 3) break;

    // buys and sells while the table has room
    if (rng.chance(350) && book.open_count() < 40) begin
      bit sell = rng.chance(400);
      session_fire(sell, id, what);
      if (id !== '1) book.fired(id, sell);
      continue;
    end

    // responses to open orders
    for (int n = rng.range(1, 5); n > 0; n--) begin
      int candidates[$];
      int k;
      int pick;
      trim_message_t m;
      foreach (book.orders[i]) if (book.orders[i].planned_open) candidates.push_back(i);
      if (candidates.size() == 0) break;
      k = candidates[rng.below(candidates.size())];
      m.order = k;
      m.size = 0;
      pick = rng.below(100);
      if (pick < 45 && book.orders[k].planned > 0) begin
        m.size = rng.range(1, book.orders[k].planned);
        m.layout = RespFill;
        stream_response(stream, RespFill, book.orders[k].id, book.orders[k].sell ? SessionSellPrice : SessionBuyPrice,
                        m.size, book.orders[k].planned - m.size);
        book.orders[k].planned -= m.size;
      end else if (pick < 55) begin
        m.size = book.orders[k].planned + rng.range(1, 3);
        m.layout = RespFillShort;
        stream_response(stream, RespFillShort, book.orders[k].id, 0, m.size);
        book.orders[k].planned = 0;
      end else if (pick < 80) begin
        resp_layout_e closes[4] = '{RespDone, RespDoneShort, RespCancel, RespReject};
        m.layout = closes[rng.below(4)];
        stream_response(stream, m.layout, book.orders[k].id);
        book.orders[k].planned_open = 0;
      end else begin
        m.layout = rng.chance(500) ? RespAccepted : RespAcceptedShort;
        stream_response(stream, m.layout, book.orders[k].id, SessionBuyPrice, Clip);
      end
      m.last = stream.size() - 1;
      book.messages.push_back(m);
    end

    // the stream so far or part of it, in bursts of segments sent back to back
    begin
      int target = rng.chance(700) ? stream.size() : rng.range(pointer, stream.size());
      int guard = 0;
      while (pointer < target && guard++ < 200) begin
        int burst = rng.range(1, 4);
        lpt_tb_frame sent[$];
        for (int b = 0; b < burst && pointer < target; b++) begin
          int kind = rng.below(100);
          int first;
          int last;
          bit bad = rng.chance(60);
          byte unsigned payload[$];
          lpt_tb_frame f;

          // 0 in order, 1 from below the pointer to above it, 2 wholly below it
          if (pointer == 0 || kind < 30) kind = 0;
          else if (kind < 75) kind = 1;
          else kind = 2;
          if (kind == 0) begin
            first = pointer;
            last = pointer + rng.range(1, rng.chance(100) ? 600 : 64);
          end else if (kind == 1) begin
            int reach = rng.chance(100) ? 400 : 90;
            int most = (pointer < reach) ? pointer : reach;
            int skip = rng.range(1, most);
            int unseen[$];

            // from half way on, a count modulo 8 that no trimmed segment has skipped yet
            if (round >= rounds / 2)
              for (int lane = 0; lane < 8; lane++)
                if (!skip_lanes[lane] && ((lane == 0) ? 8 : lane) <= most) unseen.push_back(lane);
            if (unseen.size() > 0) begin
              int lowest = unseen[rng.below(unseen.size())];
              if (lowest == 0) lowest = 8;
              skip = lowest + 8 * rng.below((most - lowest) / 8 + 1);
            end
            first = pointer - skip;
            last = pointer + rng.range(1, rng.chance(100) ? 600 : 64);
          end else begin
            first = pointer - rng.range(1, (pointer < 120) ? pointer : 120);
            last = first + rng.range(1, pointer - first);
          end
          if (last > target) last = target;
          if (last - first > MaxSegmentPayload) last = first + MaxSegmentPayload;
          for (int i = first; i < last; i++) payload.push_back(stream[i]);
          f = venue_segment(session_recv_start + 32'(first), payload, 0, bad);
          serdes[FutPort].push(f);
          sent.push_back(f);
          kinds[kind]++;
          if (bad) bad_segments++;
          if (kind != 2 && bad) dropped++;
          if (kind != 2 && !bad) begin
            // SEG_TRIMMED also counts a crossing segment with a bad fcs, which is dropped, so only good ones count here
            if (kind == 1) begin
              skip_lanes[(pointer - first) % 8] = 1;
              if (skip_lanes == '1 && lanes_round < 0) lanes_round = round;
              trimmed++;
            end
            committed++;
            pointer = last;
          end
        end
        wait_serdes_idle(FutPort);
        foreach (sent[i]) session_rx_record(sent[i]);
        repeat (150) @(posedge clk);
        book.commit(pointer);
        trim_check(book, session_recv_start + 32'(pointer), 0, what);
        checks++;
      end
    end
    if (round % 10 == 9) session_model_counters(what);
  end

  // a fin at the end of a segment that starts below the pointer, taken as in order
  begin
    byte unsigned payload[$];
    int first = (pointer > 0) ? pointer - rng.range(1, (pointer < 40) ? pointer : 40) : 0;
    lpt_tb_frame f;
    for (int i = first; i < stream.size(); i++) payload.push_back(stream[i]);
    f = venue_segment(session_recv_start + 32'(first), payload, 1);
    fin_trimmed = first < pointer;
    serdes[FutPort].push(f);
    wait_serdes_idle(FutPort);
    session_rx_record(f);
    repeat (150) @(posedge clk);
    pointer = stream.size();
    book.commit(pointer);
    trim_check(book, session_recv_start + 32'(pointer) + 1, 1, "trim fin");
  end

  note($sformatf({"trim: %0d rounds, %0d bytes, %0d in order, %0d across the pointer (%0d trimmed), %0d below it, ",
                  "%0d bad, %0d checks, every skip count modulo 8 by round %0d"}, round, stream.size(), kinds[0],
                 kinds[1], trimmed, kinds[2], bad_segments, checks, lanes_round));
  if (trimmed < 10 || kinds[2] < 3) fail("trim: too few segments trimmed or below the pointer");

  // segment counts by kind, the fin segment committed as well
  reg_expect("session", "SEG_IN_ORDER", kinds[0]);
  reg_expect("session", "SEG_TRIMMED", kinds[1] + fin_trimmed);
  reg_expect("session", "SEG_DUPLICATE", kinds[2]);
  reg_expect("session", "SEG_OUT_OF_ORDER", 0);
  reg_expect("session", "SEG_FIN", !fin_trimmed);
  reg_expect("session", "SEG_COMMITTED", committed + 1);
  reg_expect("session", "SEG_DROPPED", dropped);
  if (skip_lanes != '1) fail($sformatf("trim: skipped byte counts modulo 8 seen %b, all eight needed", skip_lanes));
  session_finish("trim random");
endtask

task automatic trim_start();
  session_contract = int'((seed - 1) % Cfg.NumContracts);
  review_start();
  stream_ready_draw();
  session_use_contract();
  session_rx_open();
  session_configure();
  foreach (resp_layouts[i])
    session_template(resp_layouts[i].index, resp_layouts[i].msg_type, resp_layouts[i].kind, resp_layouts[i].id_off,
                     resp_layouts[i].price_off, resp_layouts[i].size_off, resp_layouts[i].leaves_off);
  reg_write("risk", session_reg("LIMIT"), 1_000_000);
  note($sformatf("session on contract %0d", session_contract));
endtask

// the pointer, halt and totals against the test's own account, and the same against the model
task automatic trim_check(input trim_book book, input logic [31:0] pointer, input bit halted, input string what);
  expect_recv(pointer, what);
  expect_halt(halted, what);
  expect_position(book.position, book.open_buy, book.open_sell, what);
  expect_free(book.free_mask(), what);
`ifdef TB_MODEL
  begin
    longint now = cycle - 2;
    longint model_pointer = lpt_model_session_value(now, 0);
    longint model_halt = lpt_model_session_value(now, 1);
    longint model_totals[3];
    for (int i = 0; i < 3; i++) model_totals[i] = lpt_model_risk_total(now, session_contract, i);
    if (model_pointer != longint'(pointer) || model_halt != longint'(halted))
      fail($sformatf("%s: model pointer %h halt %0d, expected %h and %0d", what, model_pointer, model_halt, pointer,
                     halted));
    if (model_totals[0] != book.position || model_totals[1] != book.open_buy || model_totals[2] != book.open_sell)
      fail($sformatf("%s: model position %0d open %0d and %0d, expected %0d, %0d and %0d", what, model_totals[0],
                     model_totals[1], model_totals[2], book.position, book.open_buy, book.open_sell));
  end
`endif
  collect_records();
endtask
