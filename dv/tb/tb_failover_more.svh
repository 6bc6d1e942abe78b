// venue side of session 1, the reverse of port 3's order template
localparam logic [47:0] Session1EngineMac = 48'h02_00_00_AA_00_03;
localparam logic [47:0] Session1VenueMac = 48'h02_00_00_EE_00_03;
localparam logic [7:0] TcpPushAck = 8'h18;
localparam logic [7:0] TcpFinPushAck = 8'h19;
localparam logic [7:0] TcpFinAck = 8'h11;
localparam logic [7:0] TcpReset = 8'h04;

// one venue segment of a session: ethernet, ipv4 and tcp without options, payload, fcs
function automatic lpt_tb_frame fo_segment(input int session, input logic [31:0] seq, input byte unsigned payload[$],
                                           input logic [7:0] flags);
  lpt_tb_frame f = new();
  byte unsigned d[];
  int total = 40 + payload.size();
  int tcp_end;
  logic [15:0] checksum;
  logic [47:0] engine_mac = session ? Session1EngineMac : EngineMac;
  logic [47:0] venue_mac = session ? Session1VenueMac : VenueMac;
  logic [31:0] engine_ip = session ? Session1LocalIp : SessionLocalIp;
  logic [31:0] venue_ip = session ? Session1RemoteIp : SessionRemoteIp;
  logic [15:0] engine_port = session ? Session1LocalPort : SessionLocalPort;
  logic [15:0] venue_port = session ? Session1RemotePort : SessionRemotePort;
  logic [31:0] ack = session ? Session1SendStart : VenueAck;
  f.port = session ? OrderPort1 : FutPort;
  f.tag = $sformatf("session %0d seq %h", session, seq);
  for (int i = 5; i >= 0; i--) f.data.push_back(engine_mac[8*i+:8]);
  for (int i = 5; i >= 0; i--) f.data.push_back(venue_mac[8*i+:8]);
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
  for (int i = 3; i >= 0; i--) f.data.push_back(venue_ip[8*i+:8]);
  for (int i = 3; i >= 0; i--) f.data.push_back(engine_ip[8*i+:8]);

  // tcp
  f.data.push_back(venue_port[15:8]);
  f.data.push_back(venue_port[7:0]);
  f.data.push_back(engine_port[15:8]);
  f.data.push_back(engine_port[7:0]);
  for (int i = 3; i >= 0; i--) f.data.push_back(seq[8*i+:8]);
  for (int i = 3; i >= 0; i--) f.data.push_back(ack[8*i+:8]);
  f.data.push_back(8'h50);
  f.data.push_back(flags);
  f.data.push_back(8'hFF);
  f.data.push_back(8'hFF);
  for (int i = 0; i < 4; i++) f.data.push_back(8'h00);
  foreach (payload[i]) f.data.push_back(payload[i]);
  tcp_end = f.data.size() - 1;

  // checksums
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
  return f;
endfunction

// the test's view of the open orders, followed from the order reports and response records on the stream.
// planned is what the venue and the host have already been told to fill or close, so that no fill is sent
// above an order's remaining quantity while its records are still on their way.
typedef struct {
  int session;
  bit sell;
  int remaining;
  int planned;
  bit planned_open;
  bit orphan;
} fo_book_order_t;

localparam int FoTrafficLimit = 30;

fo_book_order_t fo_book[logic [63:0]];
int fo_book_host[logic [63:0]];
int fo_book_cursor;
longint fo_book_position;
bit fo_book_down[2];
int fo_book_overfills;
logic [31:0] fo_book_drops[2];
longint fo_traffic_exposure;

function automatic void fo_book_apply(input lpt_tb_axis_record r);
  logic [63:0] id = r.beats[1];
  int kind = int'(r.beats[0][10:8]);
  int outcome = int'(r.beats[0][19:16]);
  bit not_applied = r.beats[0][21];
  int size = int'(r.beats[2][63:32]);
  bit known = fo_book.exists(id);
  bit host = fo_book_host.exists(id) && outcome inside {3, 7, 8};
  if (not_applied) return;

  // fills move the position by their size, whatever the order's remaining quantity
  if (outcome inside {0, 1, 7} && kind == KindFill && known)
    fo_book_position += fo_book[id].sell ? -longint'(size) : longint'(size);
  if (!known) return;
  if (outcome == 1) fo_book_overfills++;
  if (host) begin
    fo_book_host[id]--;
    if (fo_book_host[id] <= 0) fo_book_host.delete(id);
  end
  case (outcome)
    0, 1, 7: begin
      if (kind == KindFill) fo_book[id].remaining -= (size < fo_book[id].remaining) ? size : fo_book[id].remaining;
      else if (kind inside {KindDone, KindCancel, KindReject}) fo_book.delete(id);
      if (outcome == 7 && fo_book.exists(id)) fo_book[id].orphan = 1;
    end
    8: fo_book.delete(id);
    6: fo_book[id].orphan = 1;
    3: begin
      // a host command that names no orphan: the order is live, or it was closed already
      if (host) fo_book[id].orphan = 0;
      else if (kind inside {KindDone, KindCancel, KindReject}) fo_book.delete(id);
    end
    default: ;
  endcase
endfunction

function automatic void fo_book_update();
  collect_records();
  while (fo_book_cursor < u_axis.records.size()) begin
    lpt_tb_axis_record r = u_axis.records[fo_book_cursor++];
    if (r.beats[0][7:0] == 8'h02 && r.beats.size() == 14) begin
      logic [63:0] id = r.beats[1];
      int session = report_session(r);
      int resolve = report_resolve(r);
      int qty = int'(r.beats[2][63:32]);
      if (resolve != ResolvePurged && !r.beats[0][15])
        fo_book[id] = '{session, r.beats[0][11], qty, qty, 1, resolve == ResolveOrphaned || fo_book_down[session]};
    end else if (r.beats[0][7:0] == 8'h03 && r.beats.size() == 3) fo_book_apply(r);
  end
endfunction

// every open order of a session that went down is taken for an orphan
function automatic void fo_book_failed(input int session);
  foreach (fo_book[id]) if (fo_book[id].session == session) fo_book[id].orphan = 1;
endfunction

// waits until the response queues, the event log and the stream are empty, then follows the records
task automatic fo_book_sync(input string what);
  logic [31:0] level;
  logic [31:0] irq;
  logic [31:0] drops;
  int quiet = 0;
  int guard = 0;
  int seen = u_axis.records.size();
  while (quiet < 3 && guard < 200) begin
    repeat (60) @(posedge clk);
    reg_read("risk", "RESP_LEVEL", level);
    reg_read("event_log", "IRQ_STATUS", irq);
    if (level == 0 && irq[1:0] == 0 && irq[7] == 0 && u_axis.records.size() == seen) quiet++;
    else quiet = 0;
    seen = u_axis.records.size();
    guard++;
  end
  if (guard == 200) fail($sformatf("%s: the records never drained", what));
  reg_read("event_log", "RESP_DROPS", drops);
  if (drops != fo_book_drops[0])
    fail($sformatf("%s: %0d response records dropped, so the test cannot follow the orders", what, drops));
  fo_book_drops[0] = drops;
  reg_read("event_log", "REPORT_DROPS", drops);
  if (drops != fo_book_drops[1]) fail($sformatf("%s: %0d order reports dropped", what, drops));
  fo_book_drops[1] = drops;
  fo_book_update();
  foreach (fo_book[id]) begin
    fo_book[id].planned = fo_book[id].remaining;
    fo_book[id].planned_open = 1;
  end
  fo_traffic_limits(what, 1);
  fo_model_position(what);
endtask

// position and open quantities within the limit, and with exact set equal to the records followed so far
task automatic fo_traffic_limits(input string what, input bit exact);
  logic [31:0] low;
  logic [31:0] high;
  longint position;
  longint open_buy;
  longint open_sell;
  reg_read("risk", session_reg("POS_LO"), low);
  reg_read("risk", session_reg("POS_HI"), high);
  position = {high, low};
  reg_read("risk", session_reg("OPEN_BUY_LO"), low);
  reg_read("risk", session_reg("OPEN_BUY_HI"), high);
  open_buy = {high, low};
  reg_read("risk", session_reg("OPEN_SELL_LO"), low);
  reg_read("risk", session_reg("OPEN_SELL_HI"), high);
  open_sell = {high, low};
  if (position + open_buy > fo_traffic_exposure) fo_traffic_exposure = position + open_buy;
  if (-position + open_sell > fo_traffic_exposure) fo_traffic_exposure = -position + open_sell;
  if (position + open_buy > FoTrafficLimit || -position + open_sell > FoTrafficLimit)
    fail($sformatf("%s: position %0d open buy %0d sell %0d break the limit %0d", what, position, open_buy, open_sell,
                   FoTrafficLimit));
  if (exact) begin
    longint book_buy = 0;
    longint book_sell = 0;
    foreach (fo_book[id])
      if (fo_book[id].sell) book_sell += fo_book[id].remaining;
      else book_buy += fo_book[id].remaining;
    if (position != fo_book_position || open_buy != book_buy || open_sell != book_sell)
      fail($sformatf("%s: position %0d open buy %0d sell %0d, the records give %0d, %0d and %0d", what, position,
                     open_buy, open_sell, fo_book_position, book_buy, book_sell));
  end
endtask

// venue responses of a session for up to four of its orders, the planned quantities moved with them
function automatic void fo_traffic_payload(input int session, lpt_tb_rng rng, input bit orphans,
                                           ref byte unsigned payload[$], output int count);
  logic [63:0] ids[$];
  count = 0;
  foreach (fo_book[id])
    if (fo_book[id].session == session && fo_book[id].planned_open && (orphans || !fo_book[id].orphan))
      ids.push_back(id);
  while (ids.size() > 4) ids.delete(rng.below(ids.size()));
  for (int i = ids.size() - 1; i > 0; i--) begin
    int j = rng.below(i + 1);
    logic [63:0] swap = ids[i];
    ids[i] = ids[j];
    ids[j] = swap;
  end
  foreach (ids[i]) begin
    logic [63:0] id = ids[i];
    int price = fo_book[id].sell ? SessionSellPrice : SessionBuyPrice;
    int left = fo_book[id].planned;
    int pick = rng.below(10);
    if (pick < 2) stream_response(payload, RespAccepted, id, price, left);
    else if (pick < 5 && left > 0) begin
      int size = rng.range(1, left);
      stream_response(payload, RespFill, id, price, size, left - size);
      fo_book[id].planned -= size;
    end else if (pick < 7) begin
      if (left > 0) stream_response(payload, RespFill, id, price, left, 0);
      stream_response(payload, RespDone, id);
      fo_book[id].planned = 0;
      fo_book[id].planned_open = 0;
    end else begin
      stream_response(payload, (pick == 7) ? RespDone : (pick == 8) ? RespCancel : RespReject, id);
      fo_book[id].planned_open = 0;
    end
    count++;
  end
endfunction

// the venue's next byte of each session, and its failures
logic [31:0] fo_venue_seq[2];
bit fo_decoder_stopped[2];

task automatic fo_venue_send(input int session, input byte unsigned payload[$], input logic [7:0] flags = TcpPushAck);
  lpt_tb_frame f = fo_segment(session, fo_venue_seq[session], payload, flags);
  serdes[f.port].push(f);
  fo_venue_seq[session] += payload.size() + ((flags & 8'h01) ? 1 : 0);
  wait_serdes_idle(f.port);
  fo_rx_record(f);
endtask

// one failure of a session by its cause
task automatic fo_traffic_fail(input int session, input int cause, lpt_tb_rng rng);
  byte unsigned payload[$];
  int count;
  case (cause)
    FailReset: fo_venue_send(session, payload, TcpReset);
    FailClose: begin
      if (rng.chance(300)) fo_traffic_payload(session, rng, 0, payload, count);
      fo_venue_send(session, payload, payload.size() ? TcpFinPushAck : TcpFinAck);
    end
    FailGap: begin
      lpt_tb_frame f;
      repeat (8) payload.push_back(8'h00);
      f = fo_segment(session, fo_venue_seq[session] + 1000, payload, TcpPushAck);
      serdes[f.port].push(f);
      wait_serdes_idle(f.port);
      fo_rx_record(f);
    end
    FailLost: begin
      // a message of 6 bytes stops the response stream, and the venue's pointer stays before it
      lpt_tb_frame f;
      stream_response(payload, RespFill, '0, 0, 1, 4);
      payload[0] = 8'd6;
      f = fo_segment(session, fo_venue_seq[session], payload, TcpPushAck);
      serdes[f.port].push(f);
      wait_serdes_idle(f.port);
      fo_rx_record(f);
      fo_decoder_stopped[session] = 1;
    end
    FailTimeout: fo_write_at("session", "TIMEOUT", rng.range(1, 120), session, cycle + 4);
    FailLink: begin
      fo_status_t s;
      int guard = 0;
      serdes[OrderPort1].inject_bad_sh(600);
      repeat (800) @(posedge clk);
      wait_lock(OrderPort1);
      do begin
        repeat (50) @(posedge clk);
        fo_read_status(s);
        guard++;
      end while (!s.link_up && guard < 100);
      if (!s.link_up) fail("random traffic: port 3's link never came back");
    end
    default: fail($sformatf("random traffic: cause %0d", cause));
  endcase
endtask

// reopen every session that is down, the venue going on from its next byte
task automatic fo_traffic_reopen(input fo_status_t s);
  for (int k = 0; k < 2; k++)
    if (s.state[k] == SessDown) begin
      if (fo_decoder_stopped[k]) reg_write(k ? "resp_decoder" : "decoder", "RESP_RESET", 1, k ? OrderPort1 : FutPort);
      fo_decoder_stopped[k] = 0;
      fo_reopen(k, fo_venue_seq[k]);
      fo_book_down[k] = 0;
    end
endtask

// the host fills part of some orphans and closes them, and leaves others for later
task automatic fo_traffic_resolve(lpt_tb_rng rng, input bit all);
  logic [63:0] ids[$];
  fo_book_sync("resolve");
  foreach (fo_book[id]) if (fo_book[id].orphan) ids.push_back(id);
  foreach (ids[i]) begin
    logic [63:0] id = ids[i];
    int pick = all ? 9 : rng.below(10);
    if (pick < 2) continue;
    if (pick < 6 && fo_book[id].planned > 0) begin
      int size = rng.range(1, fo_book[id].planned);
      fo_book_host[id]++;
      fo_host_resolve(id, 0, size, fo_book[id].sell ? SessionSellPrice : SessionBuyPrice);
      fo_book[id].planned -= size;
    end
    fo_book_host[id]++;
    fo_host_resolve(id, 1);
  end
  fo_book_sync("resolve");
endtask

// random triggers, switches, failures of every cause, venue responses on both ports, host frames and host fills
// and closes of orphans on fixed seeds
localparam int FoTrafficRounds = 400;

task automatic test_fo_random_traffic();
  lpt_tb_rng rng = new(seed * 6007 + 11);
  int causes[$] = '{FailReset, FailClose, FailGap, FailLost, FailTimeout, FailLink};
  int injected[int];
  int taken[int];
  int failures = 0;
  int segments = 0;
  int host_frames = 0;
  int host_commands;
  int limit_refusals = 0;
  int around[3] = '{0, 0, 0};
  int mark;
  int prev_state[2] = '{SessActive, SessStandby};
  fo_status_t s;
  logic [31:0] value;
  fo_book.delete();
  fo_book_host.delete();
  fo_book_cursor = 0;
  fo_book_position = 0;
  fo_book_down = '{0, 0};
  fo_book_overfills = 0;
  fo_book_drops = '{0, 0};
  fo_traffic_exposure = 0;
  fo_decoder_stopped = '{0, 0};
  fo_start("fo_random_traffic.txt", 1, FoTrafficLimit);
  fo_book_cursor = u_axis.records.size();
  fo_venue_seq[0] = session_recv_start;
  fo_venue_seq[1] = Session1RecvStart;
  for (int i = causes.size() - 1; i > 0; i--) begin
    int j = rng.below(i + 1);
    int swap = causes[i];
    causes[i] = causes[j];
    causes[j] = swap;
  end
  for (int k = 0; k < 2; k++) fo_host_load(fo_host_frame(k, 21 + k), k);

  for (int round = 0; round < FoTrafficRounds + causes.size(); round++) begin
    int choice = rng.below(20);
    int forced = -1;
    string what = $sformatf("random traffic round %0d", round);
    fo_read_status(s);
    // the rounds past the last random one fail a session by each cause not injected yet
    if (round >= FoTrafficRounds) begin
      forced = causes[round - FoTrafficRounds];
      if (injected.exists(forced)) continue;
      fo_traffic_reopen(s);
      fo_read_status(s);
      if (s.halt) begin
        fo_command(FoSwitch, 0);
        fo_command(FoHaltClear, 0);
      end
      repeat (20) @(posedge clk);
      fo_read_status(s);
    end

    if (forced >= 0 || choice inside {12, 13}) begin
      int cause = (forced >= 0) ? forced : causes[failures % causes.size()];
      int victim = (s.state[0] == SessActive) ? (rng.chance(700) ? 0 : 1) : (rng.chance(700) ? 1 : 0);
      if (cause == FailLink) victim = 1;
      if (s.state[victim] == SessDown) victim = 1 - victim;
      if (cause == FailLink && victim == 0) cause = FailTimeout;
      if (s.state[victim] != SessDown) begin
        fo_traffic_fail(victim, cause, rng);
        injected[cause] = 1;
        failures++;
        repeat (300) @(posedge clk);
        fo_read_status(s);
        if (s.state[victim] != SessDown || s.cause[victim] != cause)
          fail($sformatf("%s: session %0d state %0d cause %0d after a failure of cause %0d", what, victim,
                         s.state[victim], s.cause[victim], cause));
        else taken[cause] = 1;
      end
    end else if (choice < 5) begin
      if (rng.chance(500)) send_feed(0, '{cash(CashIdA, 540), filler(8 + 8 * rng.below(4)), cash(CashIdA, 500)});
      else send_feed(0, '{cash(CashIdA, 460), filler(8 + 8 * rng.below(4)), cash(CashIdA, 500)});
      repeat (rng.range(0, 40)) @(posedge clk);
    end else if (choice == 5) begin
      fo_command(FoSwitch, rng.below(2));
    end else if (choice < 12) begin
      // one port, or both at once
      lpt_tb_frame sent[$];
      int first = rng.below(2);
      fo_book_sync(what);
      for (int k = 0; k < ((choice >= 10) ? 2 : 1); k++) begin
        int session = (first + k) % 2;
        byte unsigned payload[$];
        int count;
        fo_traffic_payload(session, rng, s.state[session] == SessDown || rng.chance(200), payload, count);
        if (count == 0 || (s.state[session] == SessDown && !rng.chance(300))) continue;
        sent.push_back(fo_segment(session, fo_venue_seq[session], payload, TcpPushAck));
        serdes[sent[$].port].push(sent[$]);
        fo_venue_seq[session] += payload.size();
        segments++;
      end
      wait_serdes_idle(FutPort);
      wait_serdes_idle(OrderPort1);
      foreach (sent[i]) fo_rx_record(sent[i]);
    end else if (choice == 14) begin
      // a segment of the active session cut by its receive timeout, fills only at its start
      int session = s.active;
      if (s.state[session] != SessDown && !s.halt) begin
        byte unsigned payload[$];
        lpt_tb_frame f;
        int count;
        // with no live order the accepted responses name an ID past every order counter
        logic [63:0] target = '1;
        fo_book_sync(what);
        fo_traffic_payload(session, rng, 0, payload, count);
        foreach (fo_book[id]) if (fo_book[id].session == session && fo_book[id].planned_open && !fo_book[id].orphan) target = id;
        for (int k = 0; k < 20; k++) stream_response(payload, RespAccepted, target);
        f = fo_segment(session, fo_venue_seq[session], payload, TcpPushAck);
        fo_venue_seq[session] += payload.size();
        mark = u_axis.records.size();
        serdes[f.port].push(f);
        wait_frame_start(f);
        fo_write_at("session", "TIMEOUT", rng.range(20, 160), session, cycle + 4);
        wait_serdes_idle(f.port);
        fo_rx_record(f);
        injected[FailTimeout] = 1;
        segments++;
        // the segment's verdict restarts the timer when the session is still up, so the expiry can come later
        repeat (400) @(posedge clk);
        fo_read_status(s);
        if (s.state[session] != SessDown || s.cause[session] != FailTimeout)
          fail($sformatf("%s: session %0d state %0d cause %0d after a timeout in its segment", what, session,
                         s.state[session], s.cause[session]));
        collect_records();
        for (int i = mark; i < u_axis.records.size(); i++)
          if (u_axis.records[i].beats[0][7:0] == 8'h03 && u_axis.records[i].beats[0][20] == 1'(session)) begin
            if (u_axis.records[i].beats[0][21]) around[2]++;
            else if (u_axis.records[i].beats[0][19:16] == 6) begin
              // the segment names a live order, so a response captured before the down cycle is early
              fail($sformatf("%s: response of order %h with outcome 6 in the segment cut by the timeout", what,
                             u_axis.records[i].beats[1]));
              around[1]++;
            end
            else if (u_axis.records[i].beats[0][19:16] == 0) around[0]++;
          end
      end
    end else if (choice == 15) begin
      int k = rng.below(2);
      reg_read("order_tx", "HOST_STATUS", value, k);
      if (value[1] == 0) begin
        reg_write("order_tx", "HOST_SEND", 1, k);
        host_frames++;
      end
    end else if (choice == 16) begin
      fo_traffic_resolve(rng, 0);
    end else begin
      fo_traffic_reopen(s);
      if (s.halt && rng.chance(800)) begin
        fo_command(FoSwitch, rng.below(2));
        fo_command(FoHaltClear, 0);
      end
    end

    wait_serdes_idle(0);
    repeat (rng.range(10, 200)) @(posedge clk);
    fo_read_status(s);
    for (int k = 0; k < 2; k++) begin
      if (s.state[k] == SessDown && prev_state[k] != SessDown) begin
        fo_book_update();
        fo_book_down[k] = 1;
        fo_book_failed(k);
      end
      prev_state[k] = s.state[k];
    end

    // the host recovers a session after a while, and trading after a failover halt
    if ((s.state[0] == SessDown || s.state[1] == SessDown) && rng.chance(350)) fo_traffic_reopen(s);
    fo_read_status(s);
    if (s.halt && rng.chance(500)) begin
      fo_command(FoSwitch, (s.state[1] == SessStandby) ? 1 : 0);
      fo_command(FoHaltClear, 0);
      repeat (10) @(posedge clk);
    end
    fo_read_status(s);
    for (int k = 0; k < 2; k++) begin
      if (s.state[k] == SessDown && prev_state[k] != SessDown) begin
        fo_book_update();
        fo_book_down[k] = 1;
        fo_book_failed(k);
      end
      prev_state[k] = s.state[k];
    end
    fo_traffic_limits(what, 0);
    note($sformatf("%s: choice %0d, sessions %0d/%0d active %0d halt %0d, %0d open orders", what, choice, s.state[0],
                   s.state[1], s.active, s.halt, fo_book.num()));
  end

  // drain: every session open again, orphans closed by the host and live orders by their venue
  fo_book_sync("random traffic drain");
  for (int pass = 0; pass < 4 && fo_book.num() > 0; pass++) begin
    fo_read_status(s);
    fo_traffic_reopen(s);
    fo_read_status(s);
    if (s.halt || s.state[s.active] != SessActive) begin
      fo_command(FoSwitch, 0);
      fo_command(FoHaltClear, 0);
    end
    fo_traffic_resolve(rng, 1);
    for (int k = 0; k < 2; k++) begin
      byte unsigned payload[$];
      foreach (fo_book[id])
        if (fo_book[id].session == k && !fo_book[id].orphan) stream_response(payload, RespDone, id);
      if (payload.size() > 0) begin
        fo_venue_send(k, payload);
        segments++;
      end
    end
    fo_book_sync("random traffic drain");
  end
  repeat (200) @(posedge clk);
  fo_book_sync("random traffic end");
  if (fo_book.num() != 0) begin
    foreach (fo_book[id])
      fail($sformatf("random traffic: order %h of session %0d still open with %0d, orphan %0d", id,
                     fo_book[id].session, fo_book[id].remaining, fo_book[id].orphan));
  end
  expect_free('1, "random traffic end");
  fo_traffic_limits("random traffic end", 1);
  fo_expect_position(fo_book_position, 0, 0, "random traffic end");
  fo_model_position("random traffic");
  fo_traffic_counters("random traffic");

  // every cause injected and taken
  foreach (causes[i])
    if (!taken.exists(causes[i])) fail($sformatf("random traffic: no failure of cause %0d was seen", causes[i]));
  if (fo_book_overfills != 0) fail($sformatf("random traffic: %0d overfills", fo_book_overfills));
  fo_traffic_passed("random traffic");
  fo_random_check();
  reg_read("risk", "HOST_RESOLVED", value);
  host_commands = int'(value);
  foreach (events_seen[i])
    if (events_seen[i].code == EvRiskRefuse && events_seen[i].source == EvSrcRisk)
      limit_refusals += (events_seen[i].data[7:0] == 8);
  note($sformatf("random traffic: %0d failures, %0d venue segments, %0d host frames, %0d host fills and closes",
                 failures, segments, host_frames, host_commands));
  note($sformatf("random traffic: largest exposure %0d of the limit %0d", fo_traffic_exposure, FoTrafficLimit));
  note($sformatf("random traffic: %0d orders refused at the limit, segments cut by a timeout gave %0d responses applied, %0d to orphans and %0d tagged",
                 limit_refusals, around[0], around[1], around[2]));
  fo_finish("random traffic");
endtask

// PASSED, the order counter and the order reports agree, one report an order
task automatic fo_traffic_passed(input string what);
  logic [31:0] passed;
  logic [31:0] count;
  int reports[logic [63:0]];
  int total = 0;
  collect_records();
  foreach (u_axis.records[i])
    if (u_axis.records[i].beats[0][7:0] == 8'h02 && u_axis.records[i].beats.size() == 14) begin
      reports[u_axis.records[i].beats[1]]++;
      total++;
    end
  foreach (reports[id]) if (reports[id] != 1) fail($sformatf("%s: order %h reported %0d times", what, id, reports[id]));
  reg_read("risk", "PASSED", passed);
  reg_read("risk", "ORDER_COUNT_LO", count);
  if (passed != total || count != total)
    fail($sformatf("%s: PASSED %0d, order counter %0d, %0d order reports", what, passed, count, total));
endtask

// response, host command and segment counters of both queues and sessions against the model
string fo_traffic_risk_counters[4] = '{"RESP_APPLIED", "RESP_DROPPED", "RESP_IGNORED", "RESP_LOST"};

task automatic fo_traffic_counters(input string what);
`ifdef TB_MODEL
  logic [31:0] value;
  longint expected;
  if (!model_on) return;
  foreach (fo_traffic_risk_counters[i]) begin
    reg_read("risk", fo_traffic_risk_counters[i], value);
    expected = lpt_model_session_counter(cycle - 2, 8 + i);
    if (longint'(value) != expected)
      fail($sformatf("%s: %s reads %0d, model %0d", what, fo_traffic_risk_counters[i], value, expected));
  end
  reg_read("risk", "HOST_RESOLVED", value);
  expected = lpt_model_session_counter_of(cycle - 2, 0, 46) + lpt_model_session_counter_of(cycle - 2, 1, 46);
  if (longint'(value) != expected) fail($sformatf("%s: HOST_RESOLVED reads %0d, model %0d", what, value, expected));
  reg_read("risk", "HOST_UNKNOWN", value);
  expected = lpt_model_session_counter_of(cycle - 2, 0, 47) + lpt_model_session_counter_of(cycle - 2, 1, 47);
  if (longint'(value) != expected) fail($sformatf("%s: HOST_UNKNOWN reads %0d, model %0d", what, value, expected));
  for (int s = 0; s < 2; s++)
    for (int i = 0; i < 8; i++) begin
      reg_read("session", session_counters[i][1], value, s);
      expected = lpt_model_session_counter_of(cycle - 2, s, i);
      if (longint'(value) != expected)
        fail($sformatf("%s: %s of session %0d reads %0d, model %0d", what, session_counters[i][1], s, value, expected));
    end
`endif
endtask

// both response queues overflow in one window: one halt and one alert, every response applied or counted lost
localparam int FoFloodResponses = 300;
localparam int FoQueueDepth = 256;

task automatic test_fo_queue_full_both();
  logic [63:0] id;
  logic [31:0] value;
  logic [31:0] applied[2];
  logic [31:0] drops;
  logic [31:0] counts[2];
  lpt_tb_frame floods[2];
  int alerts = 0;
  int records = 0;
  int mark;
  int cursor;
  fo_start("fo_queue_full_both.txt");
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, FutPort);
  reg_write("mac", "MAX_FRAME_LENGTH", 9000, OrderPort1);
  fo_fire(0, FutPort, id, "both full: o0 on session 0");
  session_expect_id(id, 0, 0, "both full");
  fo_command(FoSwitch, 1);
  repeat (20) @(posedge clk);
  fo_fire(0, OrderPort1, id, "both full: o1 on session 1");
  session_expect_id(id, 1, 1, "both full");
  reg_read("risk", "RESP_APPLIED", applied[0]);
  mark = fo_event_mark();
  collect_records();
  cursor = u_axis.records.size();

  // both floods start on their lines in the same cycle
  floods[0] = fo_frame("flood0");
  floods[1] = fo_frame("flood1");
  serdes[FutPort].push(floods[0]);
  serdes[OrderPort1].push(floods[1]);
  wait_serdes_idle(FutPort);
  wait_serdes_idle(OrderPort1);
  foreach (floods[k]) fo_rx_record(floods[k]);
  repeat (50) @(posedge clk);

  // the halt blocks the contract in the decision unit, so a buy gives neither an order nor a refusal
  reg_read("risk", "STATUS", value);
  if (value[3] !== 1'b1) fail($sformatf("both full: risk STATUS %h, expected queue_full", value));
  reg_read("risk", "PASSED", counts[0]);
  reg_read("risk", "REFUSED", counts[1]);
  fo_fire(0, -1, id, "both full: buy under the queue-full halt");
  reg_expect("risk", "PASSED", counts[0]);
  reg_expect("risk", "REFUSED", counts[1]);
  repeat (800) @(posedge clk);

  reg_expect("risk", "RESP_LOST", 2 * (FoFloodResponses - FoQueueDepth));
  reg_read("risk", "RESP_APPLIED", applied[1]);
  if (applied[1] - applied[0] != 2 * FoQueueDepth)
    fail($sformatf("both full: %0d responses applied, expected %0d", applied[1] - applied[0], 2 * FoQueueDepth));
  reg_expect("risk", "RESP_LEVEL", 0);
  fo_expect_position(0, 2 * Clip, 0, "both full");

  // one alert, naming queue 0 when both queues lose their first response in one cycle
  collect_records();
  for (int i = mark; i < events_seen.size(); i++)
    if (events_seen[i].code == EvRespQueueFull && events_seen[i].source == EvSrcRisk) begin
      int expected_queue = (floods[1].block_cycle[0] < floods[0].block_cycle[0]) ? 1 : 0;
      alerts++;
      note($sformatf("both full: alert data %h, floods from cycles %0d and %0d", events_seen[i].data,
                     floods[0].block_cycle[0], floods[1].block_cycle[0]));
      if (events_seen[i].data[16] != 1'(expected_queue) || events_seen[i].data[10:8] != KindAccepted)
        fail($sformatf("both full: alert data %h, expected queue %0d and kind %0d (floods from cycles %0d and %0d)",
                       events_seen[i].data, expected_queue, KindAccepted, floods[0].block_cycle[0],
                       floods[1].block_cycle[0]));
    end
  if (alerts != 1) fail($sformatf("both full: %0d queue-full alerts, expected one", alerts));

  // every kept response gave a record, or a record drop counted by the event log
  begin
    int guard = 0;
    do begin
      repeat (50) @(posedge clk);
      reg_read("event_log", "IRQ_STATUS", value);
      guard++;
    end while ((value[7] || value[1:0] != 0) && guard < 100);
    if (guard == 100) fail("both full: the event log never drained");
  end
  collect_records();
  for (int i = cursor; i < u_axis.records.size(); i++)
    if (u_axis.records[i].beats[0][7:0] == 8'h03) records++;
  reg_read("event_log", "RESP_DROPS", drops);
  note($sformatf("both full: %0d response records on the stream, %0d dropped", records, drops));
  if (records + drops != 2 * FoQueueDepth)
    fail($sformatf("both full: %0d response records and %0d dropped, expected %0d", records, drops, 2 * FoQueueDepth));
`ifdef TB_MODEL
  if (model_on && longint'(drops) != lpt_model_record_drops(cycle, 8'h03))
    fail($sformatf("both full: RESP_DROPS %0d, model %0d", drops, lpt_model_record_drops(cycle, 8'h03)));
`endif

  // the clear lets orders pass again on the active port
  reg_write("risk", "STATUS", 32'h8);
  reg_expect("risk", "STATUS", 0, 0, 32'h8);
  fo_fire(0, OrderPort1, id, "both full: buy after the clear");
  fo_expect_state(SessStandby, SessActive, 1, 0, "both full");
  fo_model_position("both full");
  fo_traffic_counters("both full");
  fo_finish("both full");
endtask
