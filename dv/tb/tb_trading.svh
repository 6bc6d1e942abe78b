localparam logic [31:0] FutIdSecond = 32'd4;
localparam logic [31:0] FutIdUnknown = 32'd77;
localparam logic [63:0] ThresholdNever = 64'h3FFF_FFFF_FFFF_FFFF;

// reference of contract 0 on index 0 with index = weight_a x price_a + weight_b x price_b (bank A)
longint trade_price_a;
longint trade_price_b;
longint trade_weight_a;
longint trade_weight_b;
int trade_shift;
logic signed [31:0] trade_ratio;
logic signed [63:0] trade_basis;
int trade_bid_px;
int trade_bid_sz;
int trade_ask_px;
int trade_ask_sz;
logic signed [63:0] trade_buy_thr;
logic signed [63:0] trade_sell_thr;
logic signed [63:0] trade_hyst;
int trade_aggr;
int trade_clip;
bit trade_enable;
bit trade_armed_buy;
bit trade_armed_sell;
int trade_fires;

// outcome of the last step: -1 none, 0 buy, 1 sell
int trade_last_side;
logic [63:0] trade_last_id;

function automatic logic signed [63:0] trade_sat64(input logic signed [80:0] value);
  logic signed [80:0] high = (81'sd1 <<< 63) - 1;
  logic signed [80:0] low = -(81'sd1 <<< 63);
  if (value > high) return high[63:0];
  if (value < low) return low[63:0];
  return value[63:0];
endfunction

function automatic logic signed [47:0] trade_sat48(input logic signed [80:0] value);
  logic signed [80:0] high = (81'sd1 <<< 47) - 1;
  logic signed [80:0] low = -(81'sd1 <<< 47);
  if (value > high) return high[47:0];
  if (value < low) return low[47:0];
  return value[47:0];
endfunction

// fair value of the decision section for a given cash price of constituent A
function automatic void trade_fair(input longint price_a, output logic signed [63:0] term,
                                  output logic signed [63:0] fair);
  logic signed [80:0] weight_a = trade_weight_a;
  logic signed [80:0] weight_b = trade_weight_b;
  logic signed [80:0] index_sum = weight_a * price_a + weight_b * trade_price_b;
  logic signed [79:0] index_value = index_sum[79:0];
  logic signed [80:0] shifted = index_value;
  logic signed [80:0] x;
  logic signed [80:0] ratio = trade_ratio;
  logic signed [80:0] t;
  logic signed [80:0] basis = trade_basis;
  shifted = shifted >>> trade_shift;
  x = trade_sat48(shifted);
  t = (x * ratio) >>> 24;
  term = 64'(t);
  fair = trade_sat64(t + basis);
endfunction

function automatic logic signed [80:0] trade_edge(input int side, input longint price_a);
  logic signed [63:0] term;
  logic signed [63:0] fair;
  logic signed [80:0] fair_wide;
  logic signed [80:0] bid = trade_bid_px;
  logic signed [80:0] ask = trade_ask_px;
  trade_fair(price_a, term, fair);
  fair_wide = fair;
  return (side == 0) ? fair_wide - (ask <<< 16) : (bid <<< 16) - fair_wide;
endfunction

// host set-up, kept in step with the reference
task automatic trade_set_thr(input logic signed [63:0] buy, input logic signed [63:0] sell);
  reg_write64("decision", "C0_BUY_THR", buy);
  reg_write64("decision", "C0_SELL_THR", sell);
  trade_buy_thr = buy;
  trade_sell_thr = sell;
endtask

task automatic trade_set_hyst(input logic signed [63:0] value);
  reg_write64("decision", "C0_HYST", value);
  trade_hyst = value;
endtask

task automatic trade_set_index(input int shift, input logic signed [31:0] ratio);
  reg_write("decision", "C0_INDEX", {18'h0, 6'(shift), 5'h0, 3'(TradeIndex)});
  reg_write("decision", "C0_RATIO", ratio);
  trade_shift = shift;
  trade_ratio = ratio;
endtask

// the level carries 32 more fractional bits than the snapshot, so a level of basis x 2^32 publishes basis
task automatic trade_set_basis(input logic signed [63:0] value);
  reg_write("kalman", "STAGE_LEVEL_W0", 0);
  reg_write("kalman", "STAGE_LEVEL_W1", value[31:0]);
  reg_write("kalman", "STAGE_LEVEL_W2", value[63:32]);
  reg_write("kalman", "CMD", {22'h0, 2'd1, 5'h0, 3'(TradeContract)});
  trade_basis = value;
endtask

task automatic trade_set_weight_a(input logic signed [31:0] weight);
  estimator_weight(0, SlotA, 0, weight);
  trade_weight_a = weight;
endtask

task automatic trade_set_order(input int aggr, input int clip);
  reg_write("decision", "C0_AGGR", aggr);
  reg_write("decision", "C0_CLIP", clip);
  trade_aggr = aggr;
  trade_clip = clip;
endtask

task automatic trade_set_enable(input bit value);
  reg_write("decision", "C0_ENABLE", value);
  trade_enable = value;
  if (value) begin
    trade_armed_buy = 1;
    trade_armed_sell = 1;
  end
endtask

function automatic int trade_orders();
  return tx_decoder[FutPort].frames.size();
endfunction

function automatic logic [31:0] trade_frame_word(input lpt_tb_tx_frame f, input int offset);
  logic [31:0] value = '0;
  for (int b = 0; b < 4; b++) if (f.data.size() > offset + b) value[8*b+:8] = f.data[offset+b];
  return value;
endfunction

function automatic logic [63:0] trade_frame_id(input lpt_tb_tx_frame f);
  return {trade_frame_word(f, OffOrderId + 4), trade_frame_word(f, OffOrderId)};
endfunction

// order report with this client order ID, waiting for the stream
task automatic trade_find_report(input logic [63:0] id, output lpt_tb_axis_record found);
  found = null;
  for (int wait_cycles = 0; wait_cycles < 3000 && found == null; wait_cycles++) begin
    foreach (u_axis.records[i])
      if (u_axis.records[i].beats.size() == 14 && u_axis.records[i].beats[0][7:0] == 8'h02
          && u_axis.records[i].beats[1] == id)
        found = u_axis.records[i];
    if (found == null) @(posedge clk);
  end
endtask

// newest refusal event of the risk gate
function automatic bit trade_last_refusal(output logic [47:0] data);
  bit seen = 0;
  collect_records();
  foreach (events_seen[i])
    if (events_seen[i].code == EvRiskRefuse && events_seen[i].source == EvSrcRisk) begin
      data = events_seen[i].data;
      seen = 1;
    end
  return seen;
endfunction

function automatic int trade_refusals();
  return count_events(EvRiskRefuse, EvSrcRisk);
endfunction

// one feed message through the engine against the reference; refuse is the expected risk code or 0
task automatic trade_step(input int port, input feed_msg_t msg, input bit blocked, input string what,
                          input int refuse = 0, input logic [9:0] refuse_mask = 0, input int settle = 120);
  bit evaluated = 0;
  bit book_blocked;
  bit buy;
  bit sell;
  logic signed [80:0] edge_buy;
  logic signed [80:0] edge_sell;
  logic signed [80:0] buy_thr = trade_buy_thr;
  logic signed [80:0] sell_thr = trade_sell_thr;
  logic signed [80:0] hyst = trade_hyst;
  logic signed [63:0] term;
  logic signed [63:0] fair;
  int base = trade_orders();
  int refusals_before = trade_refusals();
  int side;
  int price;
  int qty;

  // the message
  if (msg.kind == MsgCash) begin
    if (port == 0 && msg.id == CashIdA) begin
      trade_price_a = msg.price;
      evaluated = 1;
    end else if (port == 1 && msg.id == CashIdB) begin
      trade_price_b = msg.price;
      evaluated = 1;
    end
  end else if (msg.kind == MsgFutures && port == FutPort && msg.id == FutId && msg.side < 2) begin
    if (msg.side == 0) begin
      trade_bid_px = (msg.size != 0) ? msg.price : 0;
      trade_bid_sz = msg.size;
    end else begin
      trade_ask_px = (msg.size != 0) ? msg.price : 0;
      trade_ask_sz = msg.size;
    end
    evaluated = 1;
  end

  // the decision
  trade_fair(trade_price_a, term, fair);
  edge_buy = trade_edge(0, trade_price_a);
  edge_sell = trade_edge(1, trade_price_a);
  book_blocked = trade_bid_sz == 0 || trade_ask_sz == 0 || trade_bid_px >= trade_ask_px;
  buy = evaluated && trade_armed_buy && edge_buy >= buy_thr && !blocked && !book_blocked && trade_enable;
  sell = evaluated && trade_armed_sell && edge_sell >= sell_thr && !blocked && !book_blocked && trade_enable;
  if (buy) sell = 0;
  side = buy ? 0 : sell ? 1 : -1;
  if (buy) trade_armed_buy = 0;
  if (sell) trade_armed_sell = 0;
  if (evaluated && edge_buy < buy_thr - hyst) trade_armed_buy = 1;
  if (evaluated && edge_sell < sell_thr - hyst) trade_armed_sell = 1;
  if (side >= 0) trade_fires++;
  price = buy ? trade_ask_px + trade_aggr : trade_bid_px - trade_aggr;
  qty = buy ? ((trade_clip < trade_ask_sz) ? trade_clip : trade_ask_sz)
            : ((trade_clip < trade_bid_sz) ? trade_clip : trade_bid_sz);
  trade_last_side = side;
  trade_last_id = '0;

  send_feed(port, '{msg});
  wait_serdes_idle(port);
  repeat (settle) @(posedge clk);

  // the order or its absence
  if (side < 0 || refuse != 0) begin
    if (trade_orders() != base)
      fail($sformatf("%s: %0d orders, expected none (edges %0d / %0d)", what, trade_orders() - base,
                     edge_buy, edge_sell));
  end else if (trade_orders() != base + 1) begin
    fail($sformatf("%s: %0d orders, expected one %s at %0d x %0d", what, trade_orders() - base,
                   buy ? "buy" : "sell", price, qty));
  end else begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[base];
    lpt_tb_axis_record r;
    trade_last_id = trade_frame_id(f);
    if (f.fcs != FcsGood) fail($sformatf("%s: order fcs %s", what, f.fcs.name()));
    if (f.data.size() <= OffQty + 3) fail($sformatf("%s: order frame of %0d bytes", what, f.data.size()));
    else if (f.data[OffSide] != side || trade_frame_word(f, OffPrice) != 32'(price)
             || trade_frame_word(f, OffQty) != 32'(qty))
      fail($sformatf("%s: order side %0d price %0d qty %0d, expected %0d %0d %0d", what, f.data[OffSide],
                     $signed(trade_frame_word(f, OffPrice)), trade_frame_word(f, OffQty), side, price, qty));
    trade_find_report(trade_last_id, r);
    if (r == null) fail($sformatf("%s: no order report for client order ID %h", what, trade_last_id));
    else begin
      if (r.beats[0][10:8] != TradeContract || r.beats[0][11] != side[0])
        fail($sformatf("%s: report beat 0 %h, contract %0d side %0d expected", what, r.beats[0], TradeContract,
                       side));
      if (r.beats[9] != 64'(trade_sat48(term)))
        fail($sformatf("%s: index term %h, expected %h", what, r.beats[9], trade_sat48(term)));
      if (r.beats[10] != trade_basis) fail($sformatf("%s: basis %h, expected %h", what, r.beats[10], trade_basis));
      if (r.beats[11] != fair) fail($sformatf("%s: fair value %h, expected %h", what, r.beats[11], fair));
      if (r.beats[12] != {32'(trade_bid_sz), 32'(trade_bid_px)} || r.beats[13] != {32'(trade_ask_sz), 32'(trade_ask_px)})
        fail($sformatf("%s: report book %h %h", what, r.beats[12], r.beats[13]));
    end
  end

  // the refusal event
  if (refuse != 0) begin
    logic [47:0] data;
    logic [31:0] last;
    if (side < 0) fail($sformatf("%s: the set-up gives no fire to refuse", what));
    if (trade_refusals() != refusals_before + 1 || !trade_last_refusal(data))
      fail($sformatf("%s: %0d refusal events, expected one", what, trade_refusals() - refusals_before));
    else if (data[7:0] != 8'(refuse) || data[17:8] != refuse_mask || data[20:18] != TradeContract
             || data[21] != side[0] || data[47:22] != 0)
      fail($sformatf("%s: refusal data %h, expected code %0d failed %b side %0d", what, data, refuse, refuse_mask,
                     side));
    reg_read("risk", "LAST_REFUSE", last);
    if (last[7:0] != 8'(refuse) || last[17:8] != refuse_mask)
      fail($sformatf("%s: LAST_REFUSE %h, expected code %0d failed %b", what, last, refuse, refuse_mask));
  end else if (trade_refusals() != refusals_before) begin
    fail($sformatf("%s: unexpected refusal event", what));
  end
endtask

// the stimulus must give the outcome the step was written for
function automatic void trade_intent(input int side, input string what);
  if (trade_last_side != side)
    fail($sformatf("%s: reference outcome %0d, the step was written for %0d", what, trade_last_side, side));
endfunction

task automatic trade_status(input bit armed_buy, input bit armed_sell, input string what);
  logic [31:0] value;
  reg_read("decision", "C0_STATUS", value);
  if (value[1:0] != {armed_sell, armed_buy})
    fail($sformatf("%s: C0_STATUS %h, armed buy %0d sell %0d expected", what, value, armed_buy, armed_sell));
endtask

task automatic trade_book_expect(input int contract, input int bid_px, input int bid_sz, input int ask_px,
                                 input int ask_sz, input string what);
  logic [31:0] seen[4];
  reg_read("book", $sformatf("C%0d_BID_PX", contract), seen[0]);
  reg_read("book", $sformatf("C%0d_BID_SZ", contract), seen[1]);
  reg_read("book", $sformatf("C%0d_ASK_PX", contract), seen[2]);
  reg_read("book", $sformatf("C%0d_ASK_SZ", contract), seen[3]);
  if (seen[0] != 32'(bid_px) || seen[1] != 32'(bid_sz) || seen[2] != 32'(ask_px) || seen[3] != 32'(ask_sz))
    fail($sformatf("%s: book of contract %0d %0d x %0d / %0d x %0d, expected %0d x %0d / %0d x %0d", what,
                   contract, $signed(seen[0]), seen[1], $signed(seen[2]), seen[3], bid_px, bid_sz, ask_px, ask_sz));
endtask

function automatic feed_msg_t trade_futures(input logic [31:0] id, input int side, input int price, input int size);
  feed_msg_t m = futures(side, price, size);
  m.id = id;
  return m;
endfunction

// engine, links and the order set-up, then the opening book 1000 x 50 / 1010 x 40
task automatic trade_begin();
  model_compare = 0;
  start_engine();
  for (int p = 0; p < NumPorts; p++) serdes_start(p, 0);
  for (int p = 0; p < NumPorts; p++) wait_lock(p);
  setup_trading(0, 0);
  u_axis.ready_permille = 700;
  trade_price_a = 500;
  trade_price_b = 505;
  trade_weight_a = 32'h0001_0000;
  trade_weight_b = 32'h0001_0000;
  trade_shift = 0;
  trade_ratio = 32'h0100_0000;
  trade_basis = 0;
  trade_bid_px = 0;
  trade_bid_sz = 0;
  trade_ask_px = 0;
  trade_ask_sz = 0;
  trade_buy_thr = 64'(BuyThreshold) <<< 16;
  trade_sell_thr = 64'(SellThreshold) <<< 16;
  trade_hyst = 64'(Hysteresis) <<< 16;
  trade_aggr = Aggression;
  trade_clip = Clip;
  trade_enable = 1;
  trade_armed_buy = 1;
  trade_armed_sell = 1;
  trade_fires = 0;
  trade_step(FutPort, futures(0, 1000, 50), 0, "opening bid");
  trade_step(FutPort, futures(1, 1010, 40), 0, "opening ask");
endtask

// thresholds at one LSB below and at the edge, fair value rounding and saturation, order price and size
task automatic test_trading_thresholds();
  logic signed [80:0] edge_value;
  trade_begin();
  trade_set_weight_a(32'h0002_3457);
  trade_set_index(3, 32'h0123_4567);
  trade_set_basis(64'sh0000_0000_02E4_89AB);
  trade_set_order(3, 100);
  trade_set_thr(ThresholdNever, ThresholdNever);

  // buy
  edge_value = trade_edge(0, 621);
  trade_set_thr(64'(edge_value + 1), ThresholdNever);
  trade_step(0, cash(CashIdA, 621), 0, "buy edge one LSB below the threshold");
  trade_intent(-1, "buy below");
  edge_value = trade_edge(0, 623);
  trade_set_thr(64'(edge_value), ThresholdNever);
  trade_step(0, cash(CashIdA, 623), 0, "buy edge at the threshold");
  trade_intent(0, "buy at");

  // sell, on a negative index so that both floor shifts drop set bits
  trade_set_order(2, 7);
  edge_value = trade_edge(1, -2001);
  trade_set_thr(ThresholdNever, 64'(edge_value + 1));
  trade_step(0, cash(CashIdA, -2001), 0, "sell edge one LSB below the threshold");
  trade_intent(-1, "sell below");
  edge_value = trade_edge(1, -2003);
  trade_set_thr(ThresholdNever, 64'(edge_value));
  trade_step(0, cash(CashIdA, -2003), 0, "sell edge at the threshold");
  trade_intent(1, "sell at");

  // fair value saturates high, buy edge positive only if it does
  trade_set_basis(64'h7FFF_FFFF_FFFF_FFF0);
  trade_set_thr(64'sd1 <<< 16, ThresholdNever);
  trade_step(0, cash(CashIdA, 622), 0, "fair value saturated high");
  trade_intent(0, "saturated high");

  // fair value saturates low, and the sell edge is above every 64-bit threshold
  trade_set_basis(64'h8000_0000_0000_0010);
  trade_set_thr(ThresholdNever, 64'h7FFF_FFFF_FFFF_FFFF);
  trade_step(0, cash(CashIdA, -2002), 0, "fair value saturated low");
  trade_intent(1, "saturated low");

  // shifted index saturates at 48 bits before the ratio
  trade_set_basis(0);
  trade_set_index(0, 32'h0080_0000);
  trade_set_weight_a(32'h7FFF_0000);
  trade_set_thr(64'sd1 <<< 16, 64'sd1 <<< 16);
  trade_step(0, cash(CashIdA, 1_000_000), 0, "index saturated high");
  trade_intent(0, "index high");
  trade_step(0, cash(CashIdA, -1_000_000), 0, "index saturated low");
  trade_intent(1, "index low");

  reg_expect("decision", "FIRES", trade_fires);
  note($sformatf("%0d fires checked", trade_fires));
endtask

// re-arm at the hysteresis bound and one LSB either side, buy and sell
task automatic test_trading_hysteresis();
  logic signed [63:0] hyst = (64'sd3 <<< 16) + 64'sh1234;
  trade_begin();
  trade_set_hyst(hyst);
  for (int side = 0; side < 2; side++) begin
    int fire_price = (side == 0) ? 560 : 450;
    int probe = (side == 0) ? 531 : 479;
    int step_dir = (side == 0) ? 1 : -1;
    string name = (side == 0) ? "buy" : "sell";
    logic signed [80:0] edge_value;
    trade_set_thr(64'sd10 <<< 16, 64'sd10 <<< 16);
    trade_step(0, cash(CashIdA, fire_price), 0, {name, " fire"});
    trade_intent(side, {name, " fire"});
    trade_status(side != 0, side == 0, {name, " flag after the fire"});

    // edge exactly at threshold - hysteresis, then one LSB above: no re-arm
    for (int k = 0; k < 2; k++) begin
      edge_value = trade_edge(side, probe + step_dir * k);
      if (side == 0) trade_set_thr(64'(edge_value) + hyst - k, 64'sd10 <<< 16);
      else trade_set_thr(64'sd10 <<< 16, 64'(edge_value) + hyst - k);
      trade_step(0, cash(CashIdA, probe + step_dir * k), 0, $sformatf("%s edge at the bound %+0d LSB", name, k));
      trade_intent(-1, {name, " probe"});
      trade_status(side != 0, side == 0, $sformatf("%s flag after the probe at the bound %+0d", name, k));
      trade_set_thr(64'sd10 <<< 16, 64'sd10 <<< 16);
      trade_step(0, cash(CashIdA, fire_price + step_dir * (k + 1)), 0, {name, " edge over the threshold, disarmed"});
      trade_intent(-1, {name, " disarmed"});
    end

    // one LSB below the bound re-arms
    edge_value = trade_edge(side, probe + 2 * step_dir);
    if (side == 0) trade_set_thr(64'(edge_value) + hyst + 1, 64'sd10 <<< 16);
    else trade_set_thr(64'sd10 <<< 16, 64'(edge_value) + hyst + 1);
    trade_step(0, cash(CashIdA, probe + 2 * step_dir), 0, {name, " edge one LSB below the bound"});
    trade_intent(-1, {name, " re-arm"});
    trade_status(1, 1, {name, " flag after the re-arm"});
    trade_set_thr(64'sd10 <<< 16, 64'sd10 <<< 16);
    trade_step(0, cash(CashIdA, fire_price + 3 * step_dir), 0, {name, " fire after the re-arm"});
    trade_intent(side, {name, " second fire"});
    trade_step(0, cash(CashIdA, 500), 0, "back to the mid");
  end
  reg_expect("decision", "FIRES", trade_fires);
endtask

// two triggers in one frame, the second decided a fixed number of cycles after a fire
task automatic test_trading_cooldown();
  int fillers[2] = '{0, 40};
  logic [31:0] suppressed;
  logic [31:0] suppressed_after;
  trade_begin();
  foreach (fillers[n])
    for (int k = 0; k < 2; k++) begin
      feed_msg_t msgs[$];
      lpt_tb_frame f;
      longint saved = feed_seq[0];
      int spacing;
      int measured;
      int base = trade_orders();
      msgs.push_back(cash(CashIdA, 540));
      if (fillers[n] > 0) msgs.push_back(filler(fillers[n]));
      msgs.push_back(cash(CashIdA, 470));
      f = make_feed_frame(0, msgs);
      feed_seq[0] = saved;
      spacing = f.price_end[1] / 8 - f.price_end[0] / 8;

      // cooldown ending on the second decision, then one cycle shorter
      reg_write("decision", "C0_COOLDOWN", spacing - k);
      reg_read("decision", "SUPPRESSED", suppressed);
      send_feed(0, msgs);
      f = sent_feed[sent_feed.size() - 1];
      wait_serdes_idle(0);
      repeat (150) @(posedge clk);
      measured = int'(f.byte_cycle(f.price_end[1]) - f.byte_cycle(f.price_end[0]));
      if (measured != spacing) fail($sformatf("triggers %0d cycles apart, %0d planned", measured, spacing));
      if (k == 0 && trade_orders() != base + 1)
        fail($sformatf("cooldown %0d, triggers %0d cycles apart: %0d orders, expected the buy alone", spacing - k,
                       spacing, trade_orders() - base));
      if (k == 1 && trade_orders() != base + 2)
        fail($sformatf("cooldown %0d, triggers %0d cycles apart: %0d orders, expected buy and sell", spacing - k,
                       spacing, trade_orders() - base));
      for (int i = base; i < trade_orders() && i < base + 2; i++)
        if (tx_decoder[FutPort].frames[i].data.size() > OffSide && tx_decoder[FutPort].frames[i].data[OffSide] != i - base)
          fail($sformatf("order %0d of the round has side %0d", i - base, tx_decoder[FutPort].frames[i].data[OffSide]));
      // the idle contracts follow index 0 with zero thresholds and are blocked as disabled, so each counts too
      reg_read("decision", "SUPPRESSED", suppressed_after);
      if (suppressed_after - suppressed != 2 * (Cfg.NumContracts - 1) + ((k == 0) ? 1 : 0))
        fail($sformatf("cooldown %0d: SUPPRESSED rose by %0d, expected %0d", spacing - k, suppressed_after - suppressed,
                       2 * (Cfg.NumContracts - 1) + ((k == 0) ? 1 : 0)));

      // re-arm the sell side and cool down before the next round
      trade_price_a = 470;
      trade_armed_buy = 1;
      trade_armed_sell = (k == 0);
      reg_write("decision", "C0_COOLDOWN", 0);
      repeat (100) @(posedge clk);
      trade_step(0, cash(CashIdA, 505), 0, "back to the mid");
      trade_intent(-1, "mid");
      trade_status(1, 1, "flags before the next round");
    end
endtask

// two contracts qualify in one decision cycle
task automatic test_trading_arbitration();
  logic [31:0] lost;
  int base;
  lpt_tb_axis_record r;
  trade_begin();
  reg_write("book", "C1_INST_ID", FutIdSecond);
  reg_write("book", "C1_VALID", 1);
  reg_write("decision", "C1_INDEX", {18'h0, 6'd0, 5'h0, 3'(TradeIndex)});
  reg_write("decision", "C1_RATIO", 32'h0100_0000);
  reg_write("decision", "C1_COOLDOWN", 0);
  reg_write64("decision", "C1_BUY_THR", 64'sd10 <<< 16);
  reg_write64("decision", "C1_SELL_THR", 64'sd10 <<< 16);
  reg_write64("decision", "C1_HYST", 64'sd2 <<< 16);
  reg_write("decision", "C1_AGGR", 2);
  reg_write("decision", "C1_CLIP", 3);
  reg_write("risk", "C1_LIMIT", 1_000_000);
  reg_write("order_tx", "INSTRUMENT_1", 32'h0000_CAFE);
  reg_write("decision", "C1_ENABLE", 1);

  // contract 1 book, evaluated alone with no edge
  base = trade_orders();
  send_feed(FutPort, '{trade_futures(FutIdSecond, 0, 1000, 30), trade_futures(FutIdSecond, 1, 1010, 20)});
  wait_serdes_idle(FutPort);
  repeat (150) @(posedge clk);
  if (trade_orders() != base) fail("contract 1 book alone gave an order");
  reg_read("decision", "ARB_LOST", lost);

  // both qualify to buy: contract 0 fires, contract 1 stays armed
  trade_step(0, cash(CashIdA, 540), 0, "both contracts qualify");
  trade_intent(0, "arbitration");
  reg_expect("decision", "ARB_LOST", lost + 1);
  reg_expect("decision", "C1_STATUS", 32'h3, 0, 32'h3);
  trade_status(0, 1, "contract 0 after the fire");

  // a book update of contract 1 alone: it fires on its kept flag
  base = trade_orders();
  send_feed(FutPort, '{trade_futures(FutIdSecond, 1, 1010, 25)});
  wait_serdes_idle(FutPort);
  repeat (150) @(posedge clk);
  if (trade_orders() != base + 1) fail($sformatf("contract 1 update: %0d orders, expected one", trade_orders() - base));
  else begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[base];
    if (trade_frame_word(f, OffInstrument) != 32'h0000_CAFE || f.data[OffSide] != 0
        || trade_frame_word(f, OffPrice) != 1012 || trade_frame_word(f, OffQty) != 3)
      fail($sformatf("contract 1 order: instrument %h side %0d price %0d qty %0d, expected cafe buy 1012 x 3",
                     trade_frame_word(f, OffInstrument), f.data[OffSide], trade_frame_word(f, OffPrice),
                     trade_frame_word(f, OffQty)));
    trade_find_report(trade_frame_id(f), r);
    if (r == null) fail("contract 1 order has no report");
    else if (r.beats[0][10:8] != 1) fail($sformatf("contract 1 order reported for contract %0d", r.beats[0][10:8]));
  end
  reg_expect("decision", "C1_STATUS", 32'h2, 0, 32'h3);
  reg_expect("decision", "ARB_LOST", lost + 1);
  trade_fires++;

  // the sell side: contract 0 wins again, contract 1 then sells on the next index update with contract 0 disarmed
  trade_step(0, cash(CashIdA, 470), 0, "both contracts qualify to sell");
  trade_intent(1, "sell arbitration");
  reg_expect("decision", "ARB_LOST", lost + 2);
  base = trade_orders();
  trade_price_a = 471;
  send_feed(0, '{cash(CashIdA, 471)});
  wait_serdes_idle(0);
  repeat (150) @(posedge clk);
  if (trade_orders() != base + 1) fail($sformatf("contract 1 sell: %0d orders, expected one", trade_orders() - base));
  else if (trade_frame_word(tx_decoder[FutPort].frames[base], OffInstrument) != 32'h0000_CAFE)
    fail("the kept sell was not sent for contract 1");
  trade_fires++;
  reg_expect("decision", "FIRES", trade_fires);
endtask

// each block alone, and evaluation only on an update of the contract's index or book
task automatic test_trading_blocks();
  logic [31:0] fault;
  trade_begin();

  // cash channel fault on the contract's index
  reg_write("decoder", "MASK_0", 32'h01, 0);
  clear_fault(0, 0);
  trade_step(0, cash(CashIdA, 540), 0, "cash channel clear");
  trade_intent(0, "cash clear");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  feed_seq[0] += 5;
  trade_step(0, cash(CashIdA, 540), 1, "cash channel fault");
  reg_read("decoder", "FAULT", fault, 0);
  if (!fault[0]) fail("no fault on port 0 channel 0 after the gap");
  estimator_price(0, SlotA, 540);
  clear_fault(0, 0);
  trade_step(0, cash(CashIdA, 541), 0, "cash channel cleared");
  trade_intent(0, "cash cleared");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("decoder", "MASK_0", 32'h00, 0);

  // futures channel fault: both sides emptied, then blocked with a two-sided book
  reg_write("decoder", "MASK_0", 32'h01, FutPort);
  clear_fault(FutPort, 0);
  feed_seq[FutPort] += 3;
  send_feed(FutPort, '{filler(12)});
  wait_serdes_idle(FutPort);
  repeat (100) @(posedge clk);
  reg_read("decoder", "FAULT", fault, FutPort);
  if (!fault[0]) fail("no fault on port 2 channel 0 after the gap");
  trade_book_expect(0, 0, 0, 0, 0, "book after the futures fault");
  trade_bid_px = 0;
  trade_bid_sz = 0;
  trade_ask_px = 0;
  trade_ask_sz = 0;
  trade_step(FutPort, futures(0, 1000, 50), 1, "bid under a futures fault");
  trade_step(FutPort, futures(1, 1010, 40), 1, "ask under a futures fault");
  trade_step(0, cash(CashIdA, 540), 1, "index update under a futures fault");
  clear_fault(FutPort, 0);
  trade_step(0, cash(CashIdA, 541), 0, "futures channel cleared");
  trade_intent(0, "futures cleared");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("decoder", "MASK_0", 32'h00, FutPort);

  // crossed book, bid equal to ask
  trade_step(FutPort, futures(0, 1010, 50), 0, "bid at the ask");
  trade_step(0, cash(CashIdA, 540), 0, "index update on a crossed book");
  trade_intent(-1, "crossed");
  trade_step(FutPort, futures(0, 1000, 50), 0, "book uncrossed");
  trade_intent(0, "uncrossed");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");

  // one-sided book from an ask of size zero
  trade_step(FutPort, futures(1, 1010, 0), 0, "ask emptied");
  trade_book_expect(0, 1000, 50, 0, 0, "book with the ask emptied");
  trade_step(0, cash(CashIdA, 540), 0, "index update on a one-sided book");
  trade_intent(-1, "one-sided");
  trade_step(FutPort, futures(1, 1010, 40), 0, "ask restored");
  trade_intent(0, "two-sided");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");

  // contract disabled
  trade_set_enable(0);
  trade_step(0, cash(CashIdA, 540), 0, "contract disabled");
  trade_intent(-1, "disabled");
  trade_set_enable(1);
  trade_step(0, cash(CashIdA, 541), 0, "contract enabled");
  trade_intent(0, "enabled");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");

  // trading halt
  reg_write("risk", "CONTROL", 32'h2);
  trade_step(0, cash(CashIdA, 540), 1, "trading halted");
  reg_write("risk", "CONTROL", 32'h0);
  trade_step(0, cash(CashIdA, 541), 0, "halt cleared");
  trade_intent(0, "halt cleared");
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");

  // a threshold lowered by the host fires nothing until an update of the contract
  trade_set_thr(-(64'sd10 <<< 16), 64'sd100 <<< 16);
  repeat (50) @(posedge clk);
  trade_step(0, cash(CashIdOther, 600), 0, "cash record outside the index");
  trade_intent(-1, "not a member");
  trade_step(FutPort, trade_futures(FutIdUnknown, 1, 900, 10), 0, "futures record of no contract");
  trade_intent(-1, "no contract");
  trade_step(1, cash(CashIdB, 505), 0, "update of the index at the same price");
  trade_intent(0, "index touched");
  reg_expect("decision", "FIRES", trade_fires);
endtask

// risk checks at their bounds, with the refusal code and the failing checks
task automatic test_trading_risk_limits();
  logic [31:0] value;
  logic [31:0] free_lo;
  logic [31:0] free_hi;
  int passed = 0;
  int refused = 0;
  int entry_side[64];
  int entry_qty[64];
  int open_buy = 0;
  int open_sell = 0;
  trade_begin();
  trade_set_thr(64'sd10 <<< 16, ThresholdNever);

  // position plus open quantity plus the order at the limit, then one above
  reg_write("risk", "C0_POS_LO", 7);
  reg_write("risk", "C0_POS_HI", 0);
  reg_write("risk", "C0_LIMIT", 7 + 0 + 5);
  trade_step(0, cash(CashIdA, 540), 0, "buy at the position limit");
  trade_intent(0, "limit at");
  passed++;
  open_buy += 5;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_expect("risk", "C0_OPEN_BUY_LO", open_buy);
  reg_write("risk", "C0_LIMIT", 7 + open_buy + 5 - 1);
  trade_step(0, cash(CashIdA, 540), 0, "buy one above the position limit", 8, 10'b00_1000_0000);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "C0_LIMIT", 7 + open_buy + 5);
  trade_step(0, cash(CashIdA, 540), 0, "buy at the limit again");
  passed++;
  open_buy += 5;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "C0_LIMIT", 1_000_000);

  // a sell against a short position of 3: minus position plus open sell plus the order
  trade_set_thr(ThresholdNever, 64'sd10 <<< 16);
  reg_write("risk", "C0_POS_LO", -3);
  reg_write("risk", "C0_POS_HI", 32'h0000_FFFF);
  reg_expect("risk", "C0_POS_LO", 32'hFFFF_FFFD);
  reg_expect("risk", "C0_POS_HI", 32'hFFFF_FFFF);
  reg_write("risk", "C0_LIMIT", 3 + 0 + 5);
  trade_step(0, cash(CashIdA, 470), 0, "sell at the limit against a long position");
  trade_intent(1, "sell limit");
  passed++;
  open_sell += 5;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_expect("risk", "C0_OPEN_SELL_LO", open_sell);
  reg_write("risk", "C0_LIMIT", 3 + open_sell + 5 - 1);
  trade_step(0, cash(CashIdA, 470), 0, "sell one above the limit", 8, 10'b00_1000_0000);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "C0_LIMIT", 1_000_000);
  trade_set_thr(64'sd10 <<< 16, ThresholdNever);

  // maximum order size
  reg_write("risk", "MAX_SIZE", 5);
  trade_step(0, cash(CashIdA, 540), 0, "order at the maximum size");
  passed++;
  open_buy += 5;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "MAX_SIZE", 4);
  trade_step(0, cash(CashIdA, 540), 0, "order above the maximum size", 6, 10'b00_0010_0000);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "MAX_SIZE", 1000);

  // zero quantity
  trade_set_order(Aggression, 0);
  trade_step(0, cash(CashIdA, 540), 0, "order of quantity zero", 5, 10'b00_0001_0000);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  trade_set_order(Aggression, Clip);

  // collar: price 1011 against mid 1005 is 12 half ticks
  reg_write("risk", "COLLAR", 6);
  trade_step(0, cash(CashIdA, 540), 0, "price at the collar");
  passed++;
  open_buy += 5;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "COLLAR", 5);
  trade_step(0, cash(CashIdA, 540), 0, "price beyond the collar", 7, 10'b00_0100_0000);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "COLLAR", 1_000_000);

  // token bucket: one token, empty, then one refill
  reg_write("risk", "BUCKET_INTERVAL", 0);
  reg_write("risk", "BUCKET_DEPTH", 1);
  reg_write("risk", "TOKENS", 1);
  reg_expect("risk", "TOKENS", 1);
  trade_step(0, cash(CashIdA, 540), 0, "last token");
  passed++;
  open_buy += 5;
  reg_expect("risk", "TOKENS", 0);
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  trade_step(0, cash(CashIdA, 540), 0, "bucket empty", 9, 10'b01_0000_0000);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "BUCKET_INTERVAL", 300);
  repeat (400) @(posedge clk);
  reg_expect("risk", "TOKENS", 1);
  trade_step(0, cash(CashIdA, 540), 0, "refilled token");
  passed++;
  open_buy += 5;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "BUCKET_INTERVAL", 0);
  reg_write("risk", "BUCKET_DEPTH", 16'hFFFF);
  reg_write("risk", "TOKENS", 16'hFFFF);

  // kill switch
  reg_write("risk", "CONTROL", 32'h1);
  repeat (50) @(posedge clk);
  if (count_events(EvKill, EvSrcRisk) != 1) fail("no kill event after setting the kill switch");
  trade_step(0, cash(CashIdA, 540), 0, "kill switch set", 1, 10'b00_0000_0001);
  refused++;
  trade_step(0, cash(CashIdA, 500), 0, "re-arm");
  reg_write("risk", "CONTROL", 32'h0);
  trade_step(0, cash(CashIdA, 540), 0, "kill switch cleared");
  trade_intent(0, "kill cleared");
  passed++;
  open_buy += 5;
  reg_expect("risk", "C0_OPEN_BUY_LO", open_buy);
  reg_expect("risk", "C0_OPEN_SELL_LO", open_sell);

  // fill the order table with alternating sells and buys
  trade_set_thr(64'sd10 <<< 16, 64'sd10 <<< 16);
  foreach (entry_side[i]) entry_side[i] = -1;
  foreach (tx_decoder[FutPort].frames[i]) begin
    lpt_tb_tx_frame f = tx_decoder[FutPort].frames[i];
    int entry = trade_frame_id(f) & 63;
    entry_side[entry] = f.data[OffSide];
    entry_qty[entry] = trade_frame_word(f, OffQty);
  end
  while (passed < 64) begin
    bit sell = (passed % 2 == 0);
    trade_step(0, cash(CashIdA, sell ? 470 : 540), 0, $sformatf("order %0d", passed), 0, 0, 80);
    trade_intent(sell ? 1 : 0, "table fill");
    if (trade_last_id != 0) begin
      entry_side[trade_last_id & 63] = sell;
      entry_qty[trade_last_id & 63] = 5;
    end
    if (sell) open_sell += 5;
    else open_buy += 5;
    passed++;
  end
  repeat (200) @(posedge clk);
  reg_expect("risk", "FREE_LO", 0);
  reg_expect("risk", "FREE_HI", 0);
  begin
    bit sell = (passed % 2 == 0);
    trade_step(0, cash(CashIdA, sell ? 470 : 540), 0, "order table full", 10, 10'b10_0000_0000);
    refused++;
  end

  // a host release frees the entry, and the next order takes it
  release_order(entry_order_id(17));
  if (entry_side[17] == 0) open_buy -= entry_qty[17];
  else open_sell -= entry_qty[17];
  repeat (10) @(posedge clk);
  reg_expect("risk", "FREE_LO", 32'h0002_0000);
  reg_expect("risk", "FREE_HI", 0);
  reg_expect("risk", "C0_OPEN_BUY_LO", open_buy);
  reg_expect("risk", "C0_OPEN_SELL_LO", open_sell);
  trade_step(0, cash(CashIdA, 505), 0, "back to the mid");
  trade_step(0, cash(CashIdA, 540), 0, "order after the release");
  trade_intent(0, "after release");
  passed++;
  if ((trade_last_id & 63) != 17) fail($sformatf("order after the release took entry %0d, expected 17", trade_last_id & 63));
  reg_expect("risk", "FREE_LO", 0);
  reg_expect("risk", "PASSED", passed);
  reg_expect("risk", "REFUSED", refused);
  reg_expect("risk", "HOST_RELEASED", 1);
endtask

// book records per contract, misses, bad sides and the coherent read-back
task automatic test_trading_book();
  logic [31:0] updates;
  trade_begin();
  trade_set_thr(ThresholdNever, ThresholdNever);
  trade_book_expect(0, 1000, 50, 1010, 40, "opening book");
  reg_expect("book", "UPDATES", 2);
  reg_expect("book", "MISSES", 0);

  // both halves in one frame, applied in order
  send_feed(FutPort, '{futures(0, 1002, 7), futures(1, 1008, 9), futures(0, 1003, 11)});
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  trade_book_expect(0, 1003, 11, 1008, 9, "three records in one frame");

  // a second contract leaves the first alone
  reg_write("book", "C1_INST_ID", FutIdSecond);
  reg_write("book", "C1_VALID", 1);
  send_feed(FutPort, '{trade_futures(FutIdSecond, 1, 1020, 9), trade_futures(FutIdSecond, 0, -5, 3)});
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  trade_book_expect(1, -5, 3, 1020, 9, "contract 1");
  trade_book_expect(0, 1003, 11, 1008, 9, "contract 0 after contract 1 records");
  reg_expect("book", "UPDATES", 7);

  // unknown instrument and bad side change nothing and are counted
  send_feed(FutPort, '{trade_futures(FutIdUnknown, 0, 990, 1), trade_futures(FutId, 5, 990, 1)});
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  reg_expect("book", "MISSES", 1);
  reg_expect("book", "BAD_SIDE", 1);
  reg_expect("book", "UPDATES", 7);
  trade_book_expect(0, 1003, 11, 1008, 9, "contract 0 after a miss and a bad side");
  trade_book_expect(1, -5, 3, 1020, 9, "contract 1 after a miss and a bad side");

  // an entry made invalid misses, a size of zero empties its half
  reg_write("book", "C1_VALID", 0);
  send_feed(FutPort, '{trade_futures(FutIdSecond, 0, 1, 1), futures(0, 1001, 0)});
  wait_serdes_idle(FutPort);
  repeat (60) @(posedge clk);
  reg_expect("book", "MISSES", 2);
  reg_read("book", "UPDATES", updates);
  if (updates != 8) fail($sformatf("UPDATES %0d after the empty bid, expected 8", updates));
  trade_book_expect(0, 0, 0, 1008, 9, "bid emptied");
  trade_book_expect(1, -5, 3, 1020, 9, "contract 1 after its entry was invalidated");

  // the register clear empties both halves
  reg_write("book", "C1_CLEAR", 1);
  trade_book_expect(1, 0, 0, 0, 0, "contract 1 cleared");
  if (trade_orders() != 0) fail($sformatf("%0d orders with thresholds out of reach", trade_orders()));
endtask

task automatic run_trading_test(input string name, output bit known);
  known = 1;
  case (name)
    "trading_thresholds": test_trading_thresholds();
    "trading_hysteresis": test_trading_hysteresis();
    "trading_cooldown": test_trading_cooldown();
    "trading_arbitration": test_trading_arbitration();
    "trading_blocks": test_trading_blocks();
    "trading_risk_limits": test_trading_risk_limits();
    "trading_book": test_trading_book();
    default: known = 0;
  endcase
endtask
