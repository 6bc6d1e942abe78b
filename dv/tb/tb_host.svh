// host frames on the order session: the order template's addresses and ports and a payload of H - 54 bytes
localparam int HostMarkerAt = 56;
localparam byte unsigned HostMarker = 8'h48;
localparam int HostHeaderLength = 54;
localparam int HostLongestWait = 32;

typedef struct {
  int length;
  bit patch;
  bit invert;
  byte unsigned data[];
} host_frame_t;

host_frame_t host_queued[$];

`ifdef TB_MODEL
import "DPI-C" function int lpt_model_host_status(input longint now);
`endif

function automatic bit is_host_frame(input lpt_tb_tx_frame f);
  return f.data.size() > HostMarkerAt && f.data[HostMarkerAt] == HostMarker;
endfunction

function automatic int frame_gap(input lpt_tb_tx_frame f);
  return (f.data.size() % 8 <= 3) ? 1 : 2;
endfunction

// patched frames are segments of the session, unpatched ones UDP datagrams outside it
function automatic host_frame_t host_frame(input int length, input bit patch, input bit invert, input int fill);
  host_frame_t h;
  h.length = length;
  h.patch = patch;
  h.invert = invert;
  h.data = new[length];
  foreach (h.data[i]) h.data[i] = (i < HostHeaderLength) ? order_template[i] : 8'(fill + 3 * i);
  if (patch) begin
    h.data[16] = 8'((length - 14) >> 8);
    h.data[17] = 8'(length - 14);
    foreach (h.data[i]) if (i inside {[OffIpId:OffIpId+1], [OffIpCsum:OffIpCsum+1], [OffSeq:OffAck+3], [OffTcpCsum:OffTcpCsum+1]}) h.data[i] = 0;
  end else begin
    h.data[16] = 8'((length - 14) >> 8);
    h.data[17] = 8'(length - 14);
    h.data[23] = 8'd17;
    h.data[OffIpCsum] = 0;
    h.data[OffIpCsum + 1] = 0;
    h.data[38] = 8'((length - 34) >> 8);
    h.data[39] = 8'(length - 34);
    h.data[40] = 0;
    h.data[41] = 0;
  end
  h.data[HostMarkerAt] = HostMarker;
  if (!patch) begin
    logic [15:0] sum = ~csum_bytes(h.data, 14, 33);
    h.data[OffIpCsum] = sum[15:8];
    h.data[OffIpCsum + 1] = sum[7:0];
  end
  return h;
endfunction

function automatic void host_bases(input host_frame_t h, output logic [15:0] ip_base, output logic [15:0] tcp_base);
  ip_base = csum_bytes(h.data, 14, 33);
  tcp_base = csum_bytes(h.data, 26, 33);
  tcp_base = csum_add(tcp_base, 16'd6);
  tcp_base = csum_add(tcp_base, 16'(h.length - 34));
  tcp_base = csum_bytes(h.data, 34, h.length - 1, tcp_base);
endfunction

task automatic host_fields_setup();
  reg_write("order_tx", "HOST_FIELD_IP_ID", 32'h100 | OffIpId);
  reg_write("order_tx", "HOST_FIELD_TCP_SEQ", 32'h100 | OffSeq);
  reg_write("order_tx", "HOST_FIELD_TCP_ACK", 32'h100 | OffAck);
  reg_write("order_tx", "HOST_FIELD_IP_CSUM", 32'h100 | OffIpCsum);
  reg_write("order_tx", "HOST_FIELD_TCP_CSUM", 32'h100 | OffTcpCsum);
endtask

task automatic host_load(input host_frame_t h);
  logic [15:0] ip_base;
  logic [15:0] tcp_base;
  for (int i = 0; i < (h.length + 3) / 4; i++) begin
    logic [31:0] word = 0;
    for (int b = 0; b < 4; b++) if (4 * i + b < h.length) word[8*b+:8] = h.data[4*i+b];
    reg_write("order_tx", $sformatf("HOST_BUF_%0d", i), word);
  end
  host_bases(h, ip_base, tcp_base);
  reg_write("order_tx", "HOST_LEN", h.length);
  reg_write("order_tx", "HOST_CTRL", {30'h0, h.invert, h.patch});
  reg_write("order_tx", "HOST_PAYLOAD_LEN", h.patch ? h.length - HostHeaderLength : 0);
  reg_write("order_tx", "HOST_IP_CSUM_BASE", ip_base);
  reg_write("order_tx", "HOST_TCP_CSUM_BASE", tcp_base);
endtask

// the send command, returning its handshake cycle
task automatic host_send(input host_frame_t h, output longint handshake);
  int id;
  logic [1:0] resp;
  id = u_axil.post_write(reg_addr("order_tx", "HOST_SEND"), 1);
  u_axil.wait_write(id, resp);
  handshake = u_axil.write_accept_cycle[id];
  if (resp !== 2'b00) fail($sformatf("HOST_SEND answered %b", resp));
  else host_queued.push_back(h);
endtask

task automatic host_status_expect(input logic [1:0] expected, input string what, input logic [1:0] mask = 2'b11);
  logic [31:0] value;
  int id;
  logic [1:0] resp;
  id = u_axil.post_read(reg_addr("order_tx", "HOST_STATUS"));
  u_axil.wait_read(id, value, resp);
  if ((value[1:0] & mask) !== (expected & mask))
    fail($sformatf("%s: HOST_STATUS %b, expected %b (mask %b)", what, value[1:0], expected, mask));
`ifdef TB_MODEL
  if (model_on && lpt_model_host_status(u_axil.read_accept_cycle[id] + 2) != int'(value[1:0]))
    fail($sformatf("%s: HOST_STATUS %b, model %0d", what, value[1:0],
                   lpt_model_host_status(u_axil.read_accept_cycle[id] + 2)));
`endif
endtask

task automatic host_wait_idle(input int limit = 4000);
  logic [31:0] value;
  int guard = 0;
  do begin
    reg_read("order_tx", "HOST_STATUS", value);
    guard++;
  end while (value[1] !== 1'b0 && guard < limit / 8);
  if (value[1] !== 1'b0) fail("host frame still busy");
endtask

// every host frame on port 2 against what was written: length, unpatched bytes, fcs
function automatic void host_check_frames(input string what);
  int k = 0;
  foreach (tx_decoder[FutPort].frames[i]) begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[i];
    host_frame_t h;
    if (!is_host_frame(f)) continue;
    if (k >= host_queued.size()) begin
      fail($sformatf("%s: host frame at cycle %0d not sent by the test", what, f.start_cycle));
      k++;
      continue;
    end
    h = host_queued[k++];
    if (f.data.size() != h.length + 4) begin
      fail($sformatf("%s: host frame %0d of %0d bytes, written %0d", what, k - 1, f.data.size(), h.length + 4));
      continue;
    end
    for (int b = 0; b < h.length; b++) begin
      bit field = h.patch && b inside {[OffIpId:OffIpId+1], [OffIpCsum:OffIpCsum+1], [OffSeq:OffAck+3],
                                       [OffTcpCsum:OffTcpCsum+1]};
      if (!field && f.data[b] != h.data[b]) begin
        fail($sformatf("%s: host frame %0d byte %0d is %h, written %h", what, k - 1, b, f.data[b], h.data[b]));
        break;
      end
    end
    if (f.fcs != (h.invert ? FcsInverted : FcsGood))
      fail($sformatf("%s: host frame %0d fcs %s, invert %0d", what, k - 1, f.fcs.name(), h.invert));
  end
  if (k != host_queued.size()) fail($sformatf("%s: %0d host frames sent, %0d seen", what, host_queued.size(), k));
endfunction

function automatic logic [31:0] tx_frame_seq(input lpt_tb_tx_frame f);
  logic [31:0] value = 0;
  for (int b = 0; b < 4; b++) if (f.data.size() > OffSeq + b) value[8*(3-b)+:8] = f.data[OffSeq + b];
  return value;
endfunction

// the wait of every order against the frame before it on the port, triggers in order
function automatic void host_wait_check(input longint triggers[$], input string what, input int min_met = 1);
  int k = 0;
  int met = 0;
  int longest = 0;
  lpt_tb_tx_frame frames[$];
  frames = tx_decoder[FutPort].frames;
  foreach (frames[i]) begin
    longint t;
    longint o;
    longint wait_cycles;
    longint allowed = 0;
    if (is_host_frame(frames[i])) continue;
    if (k >= triggers.size()) begin
      fail($sformatf("%s: order at cycle %0d has no trigger", what, frames[i].start_cycle));
      k++;
      continue;
    end
    t = triggers[k++];
    o = t + LatTotal - 2;
    wait_cycles = frames[i].start_cycle - (t + LatTotal);
    if (i > 0) begin
      longint free_from = frames[i-1].end_cycle + frame_gap(frames[i-1]);
      allowed = (free_from - o - 1 > 0) ? free_from - o - 1 : 0;
    end
    if (wait_cycles != allowed)
      fail($sformatf("%s: order of trigger %0d starts in %0d, a wait of %0d where the frame before allows %0d", what,
                     t, frames[i].start_cycle, wait_cycles, allowed));
    // a host frame never starts in or after the cycle q = o - 2 of the order's request
    if (i > 0 && is_host_frame(frames[i-1]) && frames[i-1].start_cycle - 1 >= o - 2)
      fail($sformatf("%s: host frame started in %0d ahead of the order of trigger %0d requested in %0d", what,
                     frames[i-1].start_cycle - 1, t, o - 2));
    // the order met the host frame when that frame or its gap still held the port in o + 1
    if (i > 0 && is_host_frame(frames[i-1]) && frames[i-1].start_cycle <= o && allowed > 0) begin
      met++;
      if (wait_cycles > longest) longest = int'(wait_cycles);
      if (wait_cycles > allowed || wait_cycles > HostLongestWait)
        fail($sformatf("%s: order of trigger %0d waits %0d cycles for a host frame, rest and gap %0d", what, t,
                       wait_cycles, allowed));
    end
  end
  if (k != triggers.size()) fail($sformatf("%s: %0d triggers, %0d orders", what, triggers.size(), k));
  if (met < min_met) fail($sformatf("%s: %0d orders met a host frame, the stimulus is meant for %0d", what, met, min_met));
  $display("FIGURE host_frame_wait test %s orders_meeting_host_frame %0d longest_wait_cycles %0d limit %0d", what, met,
           longest, HostLongestWait);
endfunction

// frees the order table entries of the orders sent so far
task automatic release_order_entries();
  foreach (tx_decoder[FutPort].frames[i]) begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[i];
    if (!is_host_frame(f) && f.data.size() > OffOrderId && f.fcs == FcsGood)
      release_order(frame_order_id(f));
  end
endtask

task automatic host_start();
  trading_start();
  host_fields_setup();
  host_queued.delete();
endtask

// a cash trigger on port 0 behind a long run of fillers, so that its cycle is known early
task automatic host_timed_trigger(input int price, output lpt_tb_frame f, output longint t);
  feed_msg_t msgs[$];
  for (int i = 0; i < 6; i++) msgs.push_back(filler(40));
  msgs.push_back(cash(CashIdA, price));
  send_feed(0, msgs);
  f = sent_feed[sent_feed.size() - 1];
  wait_frame_start(f);
  t = f.block_cycle[0] + 1 + f.price_end[0] / 8;
endtask

// HOST_SEND with its handshake in exactly cycle h
task automatic host_send_at(input host_frame_t h, input longint at_cycle);
  int id;
  logic [1:0] resp;
  while (cycle < at_cycle - 1) @(posedge clk);
  id = u_axil.post_write(reg_addr("order_tx", "HOST_SEND"), 1);
  u_axil.wait_write(id, resp);
  if (u_axil.write_accept_cycle[id] != at_cycle)
    fail($sformatf("HOST_SEND handshake in cycle %0d, wanted %0d", u_axil.write_accept_cycle[id], at_cycle));
  if (resp !== 2'b00) fail($sformatf("HOST_SEND answered %b", resp));
  else host_queued.push_back(h);
endtask

// a trigger placed at every block of a 256-byte host frame, from before its start to after its gap
// the request is on the risk gate's input in o - 2, and a host frame that has not started by then is held back
task automatic test_orders_host_sweep();
  host_frame_t h;
  longint triggers[$];
  host_start();
  h = host_frame(256, 1, 0, 17);
  host_load(h);
  // the order is on order_i in o = t + 27 and the host frame starts in d = handshake + 4 on an idle port
  for (int k = -3; k <= HostLongestWait + 4; k++) begin
    lpt_tb_frame f;
    longint t;
    host_timed_trigger((k % 2 == 0) ? 540 : 470, f, t);
    triggers.push_back(t);
    host_send_at(h, t + longint'(LatTotal) - 2 - longint'(k) - 4);
    wait_serdes_idle(0);
    repeat (120) @(posedge clk);
    if (tx_decoder[FutPort].frames.size() > 0) begin
      lpt_tb_tx_frame last = tx_decoder[FutPort].frames[tx_decoder[FutPort].frames.size() - 1];
      if (k > 2 && is_host_frame(last)) fail($sformatf("k %0d: the order left before a started host frame", k));
      if (k <= 2 && !is_host_frame(last)) fail($sformatf("k %0d: the host frame left before the order", k));
    end
    if (k % 16 == 15) release_order_entries();
  end
  repeat (200) @(posedge clk);
  collect_records();
  host_check_frames("host sweep");
  host_wait_check(triggers, "orders_host_sweep", HostLongestWait);
  if (tx_decoder[FutPort].frames.size() != 2 * triggers.size())
    fail($sformatf("%0d frames on port 2, expected %0d orders and as many host frames",
                   tx_decoder[FutPort].frames.size(), triggers.size()));
endtask

// random host frames between random trading traffic on the three ports
task automatic test_orders_host_random();
  lpt_tb_rng rng = new(seed + 41);
  longint triggers[$];
  bit meet_high = 1;
  host_start();
  for (int n = 0; n < 160; n++) begin
    int p = rng.below(3);
    feed_msg_t msgs[$];
    int count = 1 + rng.below(3);
    // large moves of the index in half of the cash frames, so that orders are frequent
    bit swing = rng.chance(500);
    bit host = rng.chance(400);
    // most host frames are aimed at an order, whose trigger then ends a frame of port 0 and moves the index the
    // other way from the last aimed one, so that it fires whatever the random traffic left
    bit meet = host && rng.chance(800);
    if (meet) p = 0;
    for (int m = 0; m < count; m++) begin
      if (rng.chance(200)) msgs.push_back(filler(8 + rng.below(24)));
      else if (p == 0) msgs.push_back(cash(rng.chance(800) ? CashIdA : CashIdOther, swing ? 540 : 470 + rng.below(80)));
      else if (p == 1) msgs.push_back(cash(CashIdB, swing ? 470 : 470 + rng.below(80)));
      else msgs.push_back(futures(rng.below(2), 995 + rng.below(20), 1 + rng.below(60)));
    end
    if (meet) begin
      msgs.push_back(cash(CashIdA, meet_high ? 540 : 470));
      meet_high = !meet_high;
    end
    if (host) begin
      host_frame_t h = host_frame(60 + rng.below(197), rng.chance(750), rng.chance(100), rng.below(256));
      host_wait_idle();
      host_load(h);
      if (meet) send_feed(p, msgs);
      else send_feed(p, msgs, rng.below(3), rng.below(3));
      begin
        lpt_tb_frame f = sent_feed[sent_feed.size() - 1];
        longint handshake;
        longint at_cycle = -1;
        // an aimed host frame starts 3 or more cycles before the order, within its own length
        wait_frame_start(f);
        if (meet)
          at_cycle = f.block_cycle[0] + 1 + f.price_end[f.price_end.size() - 1] / 8 + longint'(LatTotal) - 6 -
                     longint'(rng.range(3, h.length / 8));
        if (at_cycle > cycle + 2) host_send_at(h, at_cycle);
        else host_send(h, handshake);
      end
    end else begin
      send_feed(p, msgs, rng.below(3), rng.below(3));
    end
    wait_serdes_idle(p);
    repeat (rng.range(30, 70)) @(posedge clk);
    if (n % 30 == 29) release_order_entries();
  end
  host_wait_idle();
  for (int p = 0; p < NumPorts; p++) wait_serdes_idle(p);
  repeat (400) @(posedge clk);
  collect_records();
  predict_orders(0, 0, 0, 0, 500, 505);
  foreach (expected_orders[i]) triggers.push_back(expected_orders[i].trigger_cycle);
  host_check_frames("host random");
  host_wait_check(triggers, "orders_host_random", 3);
  note($sformatf("%0d host frames and %0d orders on port 2", host_queued.size(), triggers.size()));
endtask

// shortest and longest frames, back to back, writes refused while busy, a poisoned order between two host frames
task automatic test_orders_host_cases();
  int lengths[11] = '{60, 61, 63, 64, 67, 68, 128, 252, 253, 255, 256};
  host_frame_t h;
  longint handshake;
  logic [31:0] value;
  logic [1:0] resp;
  int base;
  host_start();
  reg_expect("order_tx", "HOST_LEN", 60);
  host_status_expect(2'b00, "idle");

  // every length from the shortest, and the longest
  foreach (lengths[i]) begin
    h = host_frame(lengths[i], i % 3 != 2, 0, 5 * i);
    host_load(h);
    host_send(h, handshake);
    host_status_expect(2'b10, $sformatf("length %0d after the send", lengths[i]), 2'b10);
    host_wait_idle();
    repeat (20) @(posedge clk);
  end
  base = tx_decoder[FutPort].frames.size();
  if (base != 11) fail($sformatf("%0d host frames of the length sweep on port 2, expected 11", base));
  else if (tx_decoder[FutPort].frames[0].start_cycle == 0) fail("no start cycle on the first host frame");

  // back to back: the next send as soon as busy drops, the gap is the only space between the frames
  h = host_frame(100, 1, 0, 77);
  host_load(h);
  host_send(h, handshake);
  host_wait_idle();
  host_send(h, handshake);
  host_wait_idle();
  repeat (20) @(posedge clk);
  begin
    lpt_tb_tx_frame a = tx_decoder[FutPort].frames[base];
    lpt_tb_tx_frame b = tx_decoder[FutPort].frames[base + 1];
    if (tx_frame_seq(b) != tx_frame_seq(a) + 32'(h.length - HostHeaderLength))
      fail($sformatf("back to back: sequence %h after %h", tx_frame_seq(b), tx_frame_seq(a)));
    if (b.start_cycle < a.end_cycle + frame_gap(a) + 1)
      fail($sformatf("back to back: second start %0d, first ended %0d", b.start_cycle, a.end_cycle));
  end

  // writes to the buffer and host registers while a frame is busy are refused and change nothing
  h = host_frame(256, 1, 0, 91);
  host_load(h);
  host_send(h, handshake);
  u_axil.write(reg_addr("order_tx", "HOST_BUF_20"), 32'hDEAD_BEEF, resp);
  if (resp !== 2'b10) fail($sformatf("buffer write during a send answered %b, expected SLVERR", resp));
  u_axil.write(reg_addr("order_tx", "HOST_LEN"), 32'd70, resp);
  if (resp !== 2'b10) fail($sformatf("HOST_LEN write during a send answered %b, expected SLVERR", resp));
  u_axil.write(reg_addr("order_tx", "HOST_SEND"), 32'd1, resp);
  if (resp !== 2'b10) fail($sformatf("HOST_SEND during a send answered %b, expected SLVERR", resp));
  host_wait_idle();
  reg_expect("order_tx", "HOST_LEN", 256);
  reg_read("order_tx", "HOST_BUF_20", value);
  if (value != {h.data[83], h.data[82], h.data[81], h.data[80]}) fail($sformatf("HOST_BUF_20 %h after a refused write", value));
  u_axil.write(reg_addr("order_tx", "HOST_BUF_20"), {h.data[83], h.data[82], h.data[81], h.data[80]}, resp);
  if (resp !== 2'b00) fail($sformatf("buffer write after the frame answered %b", resp));

  // patched host frame, poisoned order, patched host frame: the order takes no sequence space
  h = host_frame(90, 1, 0, 33);
  host_load(h);
  base = tx_decoder[FutPort].frames.size();
  host_send(h, handshake);
  host_wait_idle();
  send_feed(0, '{cash(CashIdA, 540)}, 0, 0, 1);
  feed_seq[0] -= 1;
  wait_serdes_idle(0);
  repeat (100) @(posedge clk);
  host_send(h, handshake);
  host_wait_idle();
  repeat (40) @(posedge clk);
  if (tx_decoder[FutPort].frames.size() != base + 3) begin
    fail($sformatf("poisoned order between host frames: %0d frames, expected 3", tx_decoder[FutPort].frames.size() - base));
  end else begin
    lpt_tb_tx_frame first = tx_decoder[FutPort].frames[base];
    lpt_tb_tx_frame order = tx_decoder[FutPort].frames[base + 1];
    lpt_tb_tx_frame second = tx_decoder[FutPort].frames[base + 2];
    if (is_host_frame(order) || order.fcs != FcsInverted) fail("the order between the host frames is not poisoned");
    if (tx_frame_seq(order) != tx_frame_seq(first) + 32'(h.length - HostHeaderLength))
      fail($sformatf("poisoned order sequence %h after a host frame at %h", tx_frame_seq(order), tx_frame_seq(first)));
    if (tx_frame_seq(second) != tx_frame_seq(order))
      fail($sformatf("host frame after a poisoned order: sequence %h, order %h", tx_frame_seq(second), tx_frame_seq(order)));
  end

  // an inverted host frame leaves the send pointer where it was
  h = host_frame(70, 1, 1, 44);
  host_load(h);
  reg_read("order_tx", "SEND_PTR", value);
  host_send(h, handshake);
  host_wait_idle();
  reg_expect("order_tx", "SEND_PTR", value);
  reg_expect("order_tx", "HOST_SENT", host_queued.size());
  repeat (100) @(posedge clk);
  collect_records();
  host_check_frames("host cases");
  begin
    int host_reports = 0;
    foreach (side_records_seen[i]) if (side_records_seen[i].beats[0][7:0] == 8'h05) host_reports++;
    if (host_reports != host_queued.size())
      fail($sformatf("%0d host frame reports, %0d host frames", host_reports, host_queued.size()));
  end
endtask

// kill while a host frame is on the wire and while one waits behind queued orders
task automatic test_orders_host_kill();
  host_frame_t h;
  lpt_tb_frame f;
  longint t;
  longint handshake;
  logic [31:0] purged;
  int base;
  int id;
  logic [1:0] resp;
  host_start();
  h = host_frame(256, 1, 0, 3);
  host_load(h);

  // an order queued behind a started host frame is purged, the host frame ends in full
  base = tx_decoder[FutPort].frames.size();
  host_timed_trigger(540, f, t);
  host_send_at(h, t + LatTotal - 2 - 6 - 4);
  while (cycle < t + LatTotal) @(posedge clk);
  id = u_axil.post_write(reg_addr("risk", "CONTROL"), 32'h1);
  u_axil.wait_write(id, resp);
  wait_serdes_idle(0);
  host_wait_idle();
  repeat (100) @(posedge clk);
  if (tx_decoder[FutPort].frames.size() != base + 1 || !is_host_frame(tx_decoder[FutPort].frames[base]))
    fail($sformatf("kill during a host frame: %0d frames, expected the host frame alone",
                   tx_decoder[FutPort].frames.size() - base));
  reg_read("order_tx", "ORDERS_PURGED", purged);
  if (purged != 1) fail($sformatf("kill during a host frame: %0d orders purged, expected 1", purged));
  if (count_events(EvKill) != 1) fail("kill during a host frame: no kill event");

  // the host can send right after the kill
  host_send(h, handshake);
  host_wait_idle();
  reg_write("risk", "CONTROL", 0);
  release_order_entries();
  repeat (50) @(posedge clk);

  // two orders from one frame, a host frame pending behind them, a kill purging the second
  base = tx_decoder[FutPort].frames.size();
  begin
    feed_msg_t msgs[$];
    for (int i = 0; i < 6; i++) msgs.push_back(filler(40));
    msgs.push_back(cash(CashIdA, 470));
    msgs.push_back(cash(CashIdA, 540));
    send_feed(0, msgs);
    f = sent_feed[sent_feed.size() - 1];
    wait_frame_start(f);
    t = f.block_cycle[0] + 1 + f.price_end[0] / 8;
  end
  host_send_at(h, t + LatTotal - 2 - 4 + 3);
  while (cycle < t + LatTotal + 1) @(posedge clk);
  id = u_axil.post_write(reg_addr("risk", "CONTROL"), 32'h1);
  u_axil.wait_write(id, resp);
  wait_serdes_idle(0);
  host_wait_idle();
  repeat (100) @(posedge clk);
  if (tx_decoder[FutPort].frames.size() != base + 2)
    fail($sformatf("kill with a pending host frame: %0d frames, expected one order and the host frame",
                   tx_decoder[FutPort].frames.size() - base));
  else if (is_host_frame(tx_decoder[FutPort].frames[base]) || !is_host_frame(tx_decoder[FutPort].frames[base + 1]))
    fail("kill with a pending host frame: the order did not leave before the host frame");
  reg_read("order_tx", "ORDERS_PURGED", purged);
  if (purged != 2) fail($sformatf("kill with a pending host frame: %0d orders purged in all, expected 2", purged));
  reg_write("risk", "CONTROL", 0);
  collect_records();
  host_check_frames("host kill");
endtask

// reset while a host frame is on the wire: no partial frame after it, host state back to reset values
task automatic test_orders_host_reset();
  host_frame_t h;
  longint handshake;
  int base;
  logic [31:0] value;
  host_start();
  h = host_frame(256, 1, 0, 61);
  host_load(h);
  host_send(h, handshake);
  while (tx_decoder[FutPort].in_frame == 0) @(posedge clk);
  repeat (10) @(posedge clk);
  base = tx_decoder[FutPort].frames.size();
  host_queued.delete();
  assert_reset(3);
  wait_ready();
  if (tx_decoder[FutPort].frames.size() != base) fail("a frame ended on port 2 across the reset");
  host_status_expect(2'b00, "after reset");
  reg_expect("order_tx", "HOST_LEN", 60);
  reg_expect("order_tx", "HOST_CTRL", 0);
  reg_expect("order_tx", "HOST_SENT", 0);
  reg_read("order_tx", "HOST_BUF_0", value);
  if (value != 0) fail($sformatf("HOST_BUF_0 reads %h after reset", value));
  repeat (200) @(posedge clk);
  if (tx_decoder[FutPort].frames.size() != base) fail("a frame left port 2 after reset without a send");

  // a frame after the reset leaves whole
  h = host_frame(64, 0, 0, 9);
  host_load(h);
  host_send(h, handshake);
  host_wait_idle();
  repeat (40) @(posedge clk);
  if (tx_decoder[FutPort].frames.size() != base + 1) fail("no host frame after the reset");
  else begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[base];
    if (f.data.size() != 68 || f.fcs != FcsGood || f.data[HostMarkerAt] != HostMarker)
      fail($sformatf("host frame after reset: %0d bytes, fcs %s", f.data.size(), f.fcs.name()));
  end
  reg_expect("order_tx", "HOST_SENT", 1);
endtask

// RR-4: the send timed so that an idle port would start the host frame from 5 cycles before the order's risk
// request to 4 cycles after it
task automatic test_review_rr4_host_start();
  host_frame_t h;
  longint triggers[$];
  int host_first = 0;
  host_start();
  h = host_frame(256, 1, 0, 23);
  host_load(h);
  for (int j = -5; j <= 4; j++) begin
    lpt_tb_frame f;
    longint t;
    longint request;
    longint idle_start;
    int base;
    string what;
    base = tx_decoder[FutPort].frames.size();
    host_timed_trigger((j % 2 == 0) ? 540 : 470, f, t);
    triggers.push_back(t);
    request = t + longint'(LatTotal) - 4;
    idle_start = request + longint'(j);
    what = $sformatf("RR-4 host start at request %0d", j);
    host_send_at(h, idle_start - 4);
    wait_serdes_idle(0);
    repeat (120) @(posedge clk);
    if (tx_decoder[FutPort].frames.size() != base + 2) begin
      fail($sformatf("%s: %0d frames on port 2, expected the order and the host frame", what,
                     tx_decoder[FutPort].frames.size() - base));
      continue;
    end
    begin
      lpt_tb_tx_frame first = tx_decoder[FutPort].frames[base];
      lpt_tb_tx_frame second = tx_decoder[FutPort].frames[base + 1];
      if (j < 0) begin
        // the frame started before the request left the decision unit, so the order waits for it
        host_first++;
        if (!is_host_frame(first)) fail($sformatf("%s: the order left ahead of the host frame", what));
        else if (first.start_cycle != idle_start + 1)
          fail($sformatf("%s: host start block in %0d, expected %0d", what, first.start_cycle, idle_start + 1));
      end else if (is_host_frame(first)) begin
        fail($sformatf("%s: the host frame started in %0d ahead of an order in the risk stages", what,
                       first.start_cycle));
      end else begin
        longint free_from = first.end_cycle + frame_gap(first) + 1;
        longint host_expected = (idle_start + 1 > free_from) ? idle_start + 1 : free_from;
        if (first.start_cycle != t + LatTotal)
          fail($sformatf("%s: order start block in %0d, expected t + %0d = %0d", what, first.start_cycle, LatTotal,
                         t + LatTotal));
        if (second.start_cycle != host_expected)
          fail($sformatf("%s: host start block in %0d, expected %0d", what, second.start_cycle, host_expected));
      end
    end
  end

  // a refused request holds the host frame as long as a passed one, in q and q + 1
  reg_write("risk", "MAX_SIZE", 0);
  for (int j = -1; j <= 2; j++) begin
    lpt_tb_frame f;
    longint t;
    longint request;
    longint idle_start;
    longint expected;
    int base;
    base = tx_decoder[FutPort].frames.size();
    host_timed_trigger((j % 2 == 0) ? 540 : 470, f, t);
    request = t + longint'(LatTotal) - 4;
    idle_start = request + longint'(j);
    expected = (j < 0) ? idle_start + 1 : ((idle_start > request + 2) ? idle_start : request + 2) + 1;
    host_send_at(h, idle_start - 4);
    wait_serdes_idle(0);
    repeat (80) @(posedge clk);
    if (tx_decoder[FutPort].frames.size() != base + 1 || !is_host_frame(tx_decoder[FutPort].frames[base]))
      fail($sformatf("RR-4 refused request %0d: %0d frames on port 2, expected the host frame alone", j,
                     tx_decoder[FutPort].frames.size() - base));
    else if (tx_decoder[FutPort].frames[base].start_cycle != expected)
      fail($sformatf("RR-4 refused request %0d: host start block in %0d, expected %0d", j,
                     tx_decoder[FutPort].frames[base].start_cycle, expected));
  end
  begin
    int refused = count_events(EvRiskRefuse);
    if (refused != 4) fail($sformatf("RR-4: %0d refusal events, expected 4", refused));
  end

  repeat (200) @(posedge clk);
  collect_records();
  host_check_frames("RR-4");
  host_wait_check(triggers, "review_rr4_host_start", host_first);
endtask
