#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

static void lane_reads(int lane, int64_t e, int slot);
static void reset_lane_reads(void);

void tod_command(int64_t a, int set_time, int apply_offset, int load_incr);


/* channel faults, kept per decoder */
typedef struct {
  int fault;
  int open;
  int count;
  int mask;
  int64_t last_event;
} fault_t;

static fault_t faults[NUM_PORTS][NUM_CHANNELS];

/* counters of the feed lines and fills, each increment visible in reads from its cycle on: units 0 to 2 are the
   decoders (line * 5 + kind), 3 the estimator and 4 the book */
#define FILL_UNITS 5
#define FILL_IDS 10
static struct {
  int64_t *from;
  int len;
  int cap;
} fill_counts[FILL_UNITS][FILL_IDS];

void fill_count(int unit, int id, int64_t from)
{
  if (unit < 0 || unit >= FILL_UNITS || id < 0 || id >= FILL_IDS)
    return;
  if (fill_counts[unit][id].len == fill_counts[unit][id].cap) {
    fill_counts[unit][id].cap = fill_counts[unit][id].cap ? 2 * fill_counts[unit][id].cap : 256;
    fill_counts[unit][id].from =
        (int64_t *)realloc(fill_counts[unit][id].from, sizeof(int64_t) * (size_t)fill_counts[unit][id].cap);
  }
  fill_counts[unit][id].from[fill_counts[unit][id].len++] = from;
}

int64_t fill_counter_at(int unit, int id, int64_t x)
{
  int64_t n = 0;
  if (unit < 0 || unit >= FILL_UNITS || id < 0 || id >= FILL_IDS)
    return 0;
  for (int i = 0; i < fill_counts[unit][id].len; i++)
    if (fill_counts[unit][id].from[i] <= x)
      n++;
  return n & 0xFFFFFFFF;
}

/* estimator feed entries per lane, for host operations that wait */
#define ENTRY_RING 64
static int64_t feed_entry[NUM_CASH][ENTRY_RING];

/* decision inputs of the current decision cycle */
static int64_t decision_cycle = -1;
static int decision_index_upd;
static trig_frame_t decision_lane_trig[NUM_CASH];
static int decision_book_upd;
static trig_frame_t decision_fut_trig;
static int decision_cleared;
static int64_t decide_pushed = -1;

/* transmitter */
typedef struct {
  order_t order;
  int64_t o;
} tx_entry_t;

/* one order transmitter, port 2 for session 0 and port 3 for session 1 */
typedef struct {
  int session;
  tx_entry_t queue[8];
  int queue_len;
  tx_entry_t purge[16];
  int purge_failed[16];
  int purge_mark[16];
  int purge_len;
  int64_t port_free;
  int busy;
  int current;
  int64_t current_index;
  int poison;
  int64_t last_index;
  int64_t last_e;
  tx_entry_t current_entry;
  int64_t s;
  int T, K, pmax;
  int64_t ready_o;

  /* registers */
  uint8_t template_bytes[128];
  int template_len;
  int max_frame_len;
  uint32_t tcp_payload_len;
  uint32_t ip_id;
  uint32_t send_ptr;
  uint32_t ip_csum_base;
  uint32_t tcp_csum_base;
  int field_offset[10];
  int field_enable[10];
  uint32_t instrument[MAX_CONTRACTS];
  int64_t send_ptr_write_cycle;
} tx_t;

static tx_t txs[NUM_SESSIONS];

/* constituent slots per lane for the full recomputation */
static int constituent_list[NUM_CASH][NUM_SLOTS];
static int constituent_len[NUM_CASH];
static int constituent_dirty[NUM_CASH];

/* a price row is fresh from a feed update until a plain price write or an epoch increment of its lane */
static uint8_t fresh[NUM_CASH][MAX_INDICES * MAX_CONSTITUENTS];

/* host releases and release_i of the cycle, so that one of each on an entry counts once */
static int64_t tx_release_at[NUM_ENTRIES];
static int64_t host_release_at[NUM_ENTRIES];
static int host_release_counted[NUM_ENTRIES];

/* an entry released in cycle x still counts, with its quantity, for the checks of cycle x */
static int64_t released_at[NUM_ENTRIES];
static uint64_t released_qty[NUM_ENTRIES];

void back_reset(void)
{
  memset(faults, 0, sizeof faults);
  for (int u = 0; u < FILL_UNITS; u++)
    for (int i = 0; i < FILL_IDS; i++)
      fill_counts[u][i].len = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NUM_CHANNELS; c++)
      faults[p][c].last_event = -1;
  for (int l = 0; l < NUM_CASH; l++)
    for (int i = 0; i < ENTRY_RING; i++)
      feed_entry[l][i] = -1;
  reset_lane_reads();
  decision_cycle = -1;
  decide_pushed = -1;
  memset(txs, 0, sizeof txs);
  for (int k = 0; k < NUM_SESSIONS; k++) {
    tx_t *tx = &txs[k];
    tx->session = k;
    tx->port_free = -1;
    tx->template_len = 60;
    tx->max_frame_len = 0x5EE;
    tx->send_ptr_write_cycle = -1;
  }
  for (int e = 0; e < NUM_ENTRIES; e++)
    tx_release_at[e] = host_release_at[e] = released_at[e] = -1;
  memset(fresh, 0, sizeof fresh);
  host_reset();
  kal_reset();
  session_reset();
  resp_reset();
  memset(constituent_len, 0, sizeof constituent_len);
  constituent_dirty[0] = constituent_dirty[1] = 1;
  for (int c = 0; c < MAX_CONTRACTS; c++) {
    M->ct[c].armed_buy = 1;
    M->ct[c].armed_sell = 1;
    M->ct[c].hold_until = -1;
  }
  for (int k = 0; k < MAX_INDICES; k++)
    M->active[k] = 0;
  M->bucket_cycle = M->reset_cycle;
}

/* the session halts and the failover halt as halt_o of the risk gate shows them in cycle n */
static int trade_halted(int64_t n)
{
  if (fo_enabled(n))
    return fo_halted(n);
  return session_halted_of(0, n) || session_halted_of(1, n);
}

/* event log, kept sorted on output */
void log_event(int64_t cycle, int code, int source, uint64_t data)
{
  report_t *r;
  tod_t ts;
  if (M->events_len == M->events_cap) {
    M->events_cap = M->events_cap ? M->events_cap * 2 : 256;
    M->events = (report_t *)realloc(M->events, sizeof(report_t) * (size_t)M->events_cap);
  }
  /* an event is placed at the edge that ends cycle + 1, which the stream must not have passed */
  if (cycle + 1 < stream_now())
    model_error("event %02x of cycle %lld logged after the stream passed cycle %lld", code,
                (long long)cycle, (long long)stream_now());
  /* input 11 carries one alert a cycle, and a queue-full alert yields to a kill or release mismatch */
  if (source == EV_SRC_RISK_ALERT)
    for (int i = M->events_len - 1; i >= 0 && i >= M->events_len - 64; i--) {
      report_t *o = &M->events[i];
      if (o->status || o->cycle != cycle || (o->beats[0] >> 8 & 0x1F) != EV_SRC_RISK_ALERT)
        continue;
      if (code == EV_RESP_QUEUE_FULL) {
        cycle++;
        session_port_count(ALERT_YIELDS, cycle);
      } else if ((o->beats[0] >> 16 & 0xFF) == EV_RESP_QUEUE_FULL) {
        ts = tod_at(++o->cycle);
        session_port_count(ALERT_YIELDS, o->cycle);
        o->beats[0] = (o->beats[0] & 0xFFFFFFFFull) | (uint64_t)ts.ns << 32;
        o->beats[1] = ts.sec & 0xFFFFFFFFFFFFull;
      }
      break;
    }
  ts = tod_at(cycle);
  r = &M->events[M->events_len++];
  memset(r, 0, sizeof *r);
  r->cycle = cycle;
  r->count = 3;
  /* the risk gate's alerts come in on their own input with the gate's source */
  r->beats[0] = 0x01 | (uint64_t)(source & 0x1F) << 8 | (uint64_t)(code & 0xFF) << 16 |
                (uint64_t)((source == EV_SRC_RISK_ALERT ? EV_SRC_RISK : source) & 0xFF) << 24 | (uint64_t)ts.ns << 32;
  r->beats[1] = ts.sec & 0xFFFFFFFFFFFFull;
  r->beats[2] = data & 0xFFFFFFFFFFFFull;
  model_note("event %02x source %d cycle %lld data %llx", code, source, (long long)cycle,
             (unsigned long long)data);
}

/* channel faults */
static int inhibit(int p)
{
  int m = 0;
  for (int c = 0; c < NUM_CHANNELS; c++)
    if (faults[p][c].fault || faults[p][c].open)
      m |= faults[p][c].mask;
  return m & 0xFF;
}

/* fault bit of a channel as processed so far */
int back_channel_fault(int p, int c)
{
  return faults[p][c].fault;
}

/* The fault bit on the pins in cycle x, with the queued fault events and clears of the cycles up to x. The front
   end calls it within the step of a cycle after that cycle's link state, and a clear acknowledged later than that
   is taken with the link up. */
int back_channel_fault_at(int p, int c, int64_t x)
{
  fault_t f = faults[p][c];
  for (int64_t t = M->processed + 1; t <= x; t++) {
    int clear = -1;
    int64_t ack = 0;
    for (int i = 0; i < M->heap_len; i++) {
      const event_t *ev = &M->heap[i];
      if (ev->cycle != t || ev->a != p)
        continue;
      if (ev->type == EVT_FAULT && (ev->b >> c & 1) && f.last_event != t) {
        f.last_event = t;
        f.fault = 1;
        f.count = (f.count + 1) & 0xFF;
      } else if (ev->type == EVT_FAULT_CLEAR && (int)(ev->d & 0xF) == c) {
        clear = (int)(ev->d >> 8 & 0xFF);
        ack = ev->c;
      }
    }
    if (clear >= 0 && f.last_event != t && f.count == clear && (ack > M->port[p].known + 1 || front_link_up(p, ack)))
      f.fault = 0;
  }
  return f.fault;
}

/* an open fill range blocks its channel like a fault, from the cycle given */
void back_fill_block(int p, int c, int open)
{
  faults[p][c].open = open;
}

int back_index_blocked(int index)
{
  return ((inhibit(0) | inhibit(1)) >> index) & 1;
}

int back_contract_blocked(int contract)
{
  return (inhibit(2) >> contract) & 1;
}

static void fault_event(int p, int mask, int64_t cycle)
{
  int pulse = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) {
    fault_t *f = &faults[p][c];
    if (!(mask >> c & 1))
      continue;
    if (f->last_event == cycle)
      continue;
    f->last_event = cycle;
    f->fault = 1;
    f->count = (f->count + 1) & 0xFF;
    pulse |= f->mask;
  }
  /* a futures fault empties the books of its contracts with the record timing */
  if (p == FUT_PORT && (pulse & 0xFF))
    ev_push(cycle + 11, PRIO_LOOKUP, EVT_BOOK_CLEAR, pulse & 0xFF, 0, 0, 0, NULL);
}

/* decision inputs of cycle d */
static void dec_touch(int64_t d)
{
  if (decision_cycle != d) {
    decision_cycle = d;
    decision_index_upd = 0;
    decision_book_upd = 0;
    decision_cleared = 0;
    memset(decision_lane_trig, 0, sizeof decision_lane_trig);
    memset(&decision_fut_trig, 0, sizeof decision_fut_trig);
  }
}

static void dec_inputs(int64_t d)
{
  if (decision_cycle != d) {
    decision_cycle = d;
    decision_index_upd = 0;
    decision_book_upd = 0;
    decision_cleared = 0;
    memset(decision_lane_trig, 0, sizeof decision_lane_trig);
    memset(&decision_fut_trig, 0, sizeof decision_fut_trig);
  }
  if (decide_pushed != d) {
    decide_pushed = d;
    ev_push(d, PRIO_DECIDE, EVT_DECIDE, 0, 0, 0, 0, NULL);
  }
}

/* index estimator */
static void constituent_rebuild(int lane)
{
  constituent_len[lane] = 0;
  for (int s = 0; s < NUM_SLOTS; s++)
    if (M->slot_rec[lane][s].constituent)
      constituent_list[lane][constituent_len[lane]++] = s;
  constituent_dirty[lane] = 0;
}

static void index_check(void)
{
  i128 full[MAX_INDICES][2];
  memset(full, 0, sizeof full);
  for (int l = 0; l < NUM_CASH; l++) {
    if (constituent_dirty[l])
      constituent_rebuild(l);
    for (int i = 0; i < constituent_len[l]; i++) {
      const slot_rec_t *r = &M->slot_rec[l][constituent_list[l][i]];
      i128 price = M->price[l][r->price_row];
      for (int j = 0; j < 4; j++) {
        if (!r->member_valid[j])
          continue;
        full[r->member_index[j]][0] += price * M->weight[l][r->member_index[j]][r->member_row[j]][0];
        full[r->member_index[j]][1] += price * M->weight[l][r->member_index[j]][r->member_row[j]][1];
      }
    }
  }
  for (int k = 0; k < M->num_indices; k++)
    for (int b = 0; b < 2; b++)
      if (wrap80(full[k][b]) != wrap80(M->acc[k][b]))
        model_error("index %d bank %c: incremental sum differs from the full sum", k, 'A' + b);
  M->index_checks++;
}

static int price_row_ok(int row)
{
  return row >= 0 && row < M->num_indices * M->num_constituents;
}

/* one lane operation, processed at entry + 8 in entry order */
static void lane_apply(lane_op_t *op, int64_t v)
{
  int l = op->lane;
  slot_rec_t *r = &M->slot_rec[l][op->slot & 0xFFF];
  switch (op->op) {
  case 0: { /* feed update or price write */
    int touched = 0;
    i128 delta;
    if (!r->constituent)
      break;
    if (op->reload && fresh[l][r->price_row])
      break;

    /* a fill writes only a row last written before the channel's last load or by an older number */
    if (op->is_feed && op->feed.fill) {
      int row = r->price_row;
      if (M->row_load_count[l][row] == op->feed.load_count && !seq_after(op->feed.seq, M->row_seq[l][row])) {
        fill_count(3, 2 + l, v - 4);
        break;
      }
      fill_count(3, l, v - 4);
    }
    if (op->is_feed) {
      M->row_seq[l][r->price_row] = op->feed.seq;
      M->row_load_count[l][r->price_row] = (uint8_t)op->feed.load_count;
    } else {
      M->row_seq[l][r->price_row] = op->seq;
      M->row_load_count[l][r->price_row] = (uint8_t)op->load_count;
    }
    delta = (i128)op->value - (i128)M->price[l][r->price_row];
    M->price[l][r->price_row] = op->value;
    if (op->is_feed) {
      M->tag[l][r->price_row] = M->epoch[l];
      fresh[l][r->price_row] = 1;
    } else if (!op->reload) {
      M->tag[l][r->price_row] = (uint16_t)(M->epoch[l] - 1);
      fresh[l][r->price_row] = 0;
    }
    for (int j = 0; j < 4; j++) {
      int k;
      if (!r->member_valid[j])
        continue;
      k = r->member_index[j];
      M->acc[k][0] = wrap80(M->acc[k][0] + delta * M->weight[l][k][r->member_row[j]][0]);
      M->acc[k][1] = wrap80(M->acc[k][1] + delta * M->weight[l][k][r->member_row[j]][1]);
      touched |= 1 << k;
    }
    if (op->is_feed && touched)
      fill_count(3, 4 + l, v - 4);
    if (op->is_feed && touched && !op->feed.fill) {
      dec_inputs(v);
      decision_index_upd |= touched;
      decision_lane_trig[l].valid = 1;
      decision_lane_trig[l].fid = op->feed.fid;
      decision_lane_trig[l].frame = op->feed.frame;
      decision_lane_trig[l].stamp = op->feed.stamp;
    }
    index_check();
    break;
  }
  case 1: { /* weight write */
    int found = -1;
    if (r->constituent)
      for (int j = 0; j < 4; j++)
        if (r->member_valid[j] && r->member_index[j] == op->index)
          found = j;
    if (found < 0)
      break;
    {
      int k = op->index, b = op->bank;
      int32_t *w = &M->weight[l][k][r->member_row[found]][b];
      i128 dw = (i128)op->value - (i128)*w;
      *w = op->value;
      M->acc[k][b] = wrap80(M->acc[k][b] + dw * (i128)M->price[l][r->price_row]);
    }
    index_check();
    break;
  }
  case 2: /* record write */
    *r = op->rec;
    constituent_dirty[l] = 1;
    index_check();
    break;
  case 3: /* epoch */
    M->epoch[l]++;
    memset(fresh[l], 0, sizeof fresh[l]);
    break;
  default:
    break;
  }
}

static int feed_entered(int lane, int64_t e)
{
  for (int i = 0; i < ENTRY_RING; i++)
    if (feed_entry[lane][i] == e)
      return 1;
  return 0;
}

static void est_host_op(lane_op_t *op, int64_t q)
{
  ev_push(q + 1, PRIO_LANE, EVT_LANE_RETRY, 0, 0, 0, 0, op);
}

/* lookup of one cash record */
static void lookup(record_t *rec, int64_t r)
{
  int l = rec->port;
  int hits = 0, slot = 0;
  for (int b = 0; b < 2; b++) {
    int bucket = (int)lookup_hash(b, rec->inst_id, M->seed[l][b]);
    for (int w = 0; w < NUM_WAYS; w++) {
      way_t *way = &M->bucket[l][b][bucket][w];
      if (way->valid && way->id == rec->inst_id) {
        if (!hits)
          slot = way->slot;
        hits++;
      }
    }
  }
  if (!hits) {
    M->lookup_misses[l]++;
    free(rec);
    return;
  }
  if (hits > 1) {
    M->lookup_errors[l]++;
    log_event(r + 3, EV_TABLE_ERROR, EV_SRC_LOOKUP + l, (uint64_t)slot << 32 | rec->inst_id);
  }
  {
    int64_t e = r + 3;
    lane_op_t *op = (lane_op_t *)calloc(1, sizeof(lane_op_t));
    feed_entry[l][e % ENTRY_RING] = e;
    lane_reads(l, e, slot);
    op->op = 0;
    op->lane = l;
    op->slot = slot;
    op->value = rec->price;
    op->is_feed = 1;
    op->feed = *rec;
    ev_push(e + 8, PRIO_LANE, EVT_LANE_OP, (int)(e & 0x7FFFFFFF), 0, e, 0, op);
  }
  free(rec);
}

/* futures book, contract match in the record cycle */
static void book_match(record_t *rec)
{
  rec->contract = -1;
  for (int i = 0; i < M->num_contracts; i++) {
    if (M->ct_valid[i] && M->ct_id[i] == rec->inst_id) {
      rec->contract = i;
      break;
    }
  }
  if (rec->contract < 0 || rec->side > 1) {
    free(rec);
    return;
  }
  ev_push(rec->t + 11, PRIO_BOOK, EVT_FUT_RECORD, 0, 0, 0, 0, rec);
}

static void book_record(record_t *rec, int64_t v)
{
  int c = rec->contract;
  {
    book_seq_t *bs = &M->book_seq[c][rec->side];
    if (decision_cycle == v && (decision_cleared >> c & 1)) {
      free(rec);
      return;
    }

    /* a fill writes only a side that is forgotten, written before the channel's last load or older */
    if (rec->fill) {
      if (bs->known && bs->load_count == rec->load_count && !seq_after(rec->seq, bs->seq)) {
        fill_count(4, 1, v + 1);
        free(rec);
        return;
      }
      fill_count(4, 0, v + 1);
    }
    bs->seq = rec->seq;
    bs->load_count = rec->load_count;
    bs->known = 1;
    if (rec->side == 0) {
      M->book[c].bid_px = rec->size ? rec->price : 0;
      M->book[c].bid_sz = rec->size;
    } else {
      M->book[c].ask_px = rec->size ? rec->price : 0;
      M->book[c].ask_sz = rec->size;
    }
    if (rec->fill) {
      free(rec);
      return;
    }
    dec_inputs(v);
    decision_book_upd |= 1 << c;
    decision_fut_trig.valid = 1;
    decision_fut_trig.fid = rec->fid;
    decision_fut_trig.frame = rec->frame;
    decision_fut_trig.stamp = rec->stamp;
  }
  free(rec);
}

/* decision of cycle d */
static void risk_request(order_req_t *req, int64_t q);

static void decide(int64_t d)
{
  int fired = -1;
  int qualify_buy[MAX_CONTRACTS] = {0}, qualify_sell[MAX_CONTRACTS] = {0};
  int64_t fair[MAX_CONTRACTS];
  int64_t term48[MAX_CONTRACTS];
  int any_lane = decision_lane_trig[0].valid || decision_lane_trig[1].valid;
  if (decision_cycle != d)
    return;
  kal_to(d);
  for (int c = 0; c < M->num_contracts; c++) {
    contract_cfg_t *ct = &M->ct[c];
    int k = ct->index;
    int evaluated, blocked;
    i128 idx = 0, term = 0;
    i128 eb, es;
    book_t *bk = &M->book[c];
    evaluated = ((decision_index_upd >> k & 1) && any_lane) || ((decision_book_upd >> c & 1) && decision_fut_trig.valid);
    if (!evaluated)
      continue;
    if (k < M->num_indices)
      idx = M->acc[k][M->active[k]];
    fair[c] = fair_value(idx, ct->shift, ct->ratio, M->basis[c], &term48[c], &term);
    kal_decision(c, term, fair[c]);
    /* halt_i carries the risk gate's copy of the session halt, one cycle behind the session */
    blocked = !ct->enable || k >= M->num_indices ||
              (k < M->num_indices && back_index_blocked(k)) || back_contract_blocked(c) ||
              M->halt || trade_halted(d - 1) || resp_queue_full_of(0, d) || resp_queue_full_of(1, d) ||
              bk->bid_sz == 0 || bk->ask_sz == 0 ||
              bk->bid_px >= bk->ask_px;
    /* filter observation: mid minus index term, on obs_i six cycles later */
    if ((decision_book_upd >> c & 1) && decision_fut_trig.valid && bk->bid_sz && bk->ask_sz &&
        bk->bid_px < bk->ask_px && k < M->num_indices && !back_index_blocked(k) && !back_contract_blocked(c))
      kal_capture(d + 6, c, (int64_t)(((i128)bk->bid_px + bk->ask_px) * 32768 - term), decision_fut_trig.stamp,
                  decision_fut_trig.fid);
    eb = (i128)fair[c] - (i128)bk->ask_px * 65536;
    es = (i128)bk->bid_px * 65536 - (i128)fair[c];
    if (ct->armed_buy && eb >= ct->buy_thr && !blocked && d > ct->hold_until)
      qualify_buy[c] = 1;
    if (ct->armed_sell && es >= ct->sell_thr && !blocked && d > ct->hold_until)
      qualify_sell[c] = 1;
    if ((qualify_buy[c] || qualify_sell[c]) && fired < 0)
      fired = c;
    if (eb < (i128)ct->buy_thr - ct->hyst)
      ct->armed_buy = 2;
    if (es < (i128)ct->sell_thr - ct->hyst)
      ct->armed_sell = 2;
  }
  if (fired >= 0) {
    contract_cfg_t *ct = &M->ct[fired];
    model_note("contract %d fires in decision cycle %lld", fired, (long long)d);
    book_t *bk = &M->book[fired];
    order_req_t *req = (order_req_t *)calloc(1, sizeof(order_req_t));
    int buy = qualify_buy[fired];
    req->valid = 1;
    req->contract = fired;
    req->side = buy ? 0 : 1;
    if (buy) {
      req->price = (int32_t)sat_bits((i128)bk->ask_px + ct->aggr, 32);
      req->qty = ct->clip < bk->ask_sz ? ct->clip : bk->ask_sz;
      ct->armed_buy = 0;
    } else {
      req->price = (int32_t)sat_bits((i128)bk->bid_px - ct->aggr, 32);
      req->qty = ct->clip < bk->bid_sz ? ct->clip : bk->bid_sz;
      ct->armed_sell = 0;
    }
    /* a trigger frame that is not valid is all zero, as the futures book gives for its own */
    req->trig[0] = decision_lane_trig[0];
    req->trig[1] = decision_lane_trig[1];
    req->trig[2] = decision_fut_trig;
    req->trig_port = decision_lane_trig[0].valid ? 0 : decision_lane_trig[1].valid ? 1 : 2;
    req->index = ct->index;
    req->index_term = term48[fired];
    req->basis = M->basis[fired];
    req->fair = fair[fired];
    req->book = *bk;
    req->decision_cycle = d;
    ct->hold_until = d + (int64_t)ct->cooldown;
    host_note_request(d + LAT_DECISION);
    ev_push(d + LAT_DECISION + 1, PRIO_RISK, EVT_RISK, 0, 0, d + LAT_DECISION, 0, req);
  }
  /* re-arm after the fire, so a fired side with a negative hysteresis ends clear */
  for (int c = 0; c < M->num_contracts; c++) {
    if (M->ct[c].armed_buy == 2)
      M->ct[c].armed_buy = 1;
    if (M->ct[c].armed_sell == 2)
      M->ct[c].armed_sell = 1;
  }
}

/* token bucket brought to the start of cycle x */
static void bucket_to(int64_t x)
{
  while (M->bucket_cycle < x) {
    int refill = M->bucket_interval && M->bucket_counter == M->bucket_interval - 1;
    int64_t skip;
    if (!M->bucket_interval || M->tokens >= M->bucket_depth) {
      /* nothing changes but the counter */
      skip = x - M->bucket_cycle;
      if (M->bucket_interval) {
        if (M->tokens >= M->bucket_depth) {
          M->bucket_counter = (uint32_t)((M->bucket_counter + skip) % M->bucket_interval);
          if (M->tokens > M->bucket_depth)
            M->tokens = M->bucket_depth;
        }
      }
      M->bucket_cycle = x;
      break;
    }
    M->bucket_counter = refill ? 0 : M->bucket_counter + 1;
    if (refill && M->tokens < M->bucket_depth)
      M->tokens++;
    M->bucket_cycle++;
  }
}

/* order transmitter queue */
static void tx_try_start(tx_t *tx);
static void tx_poison(tx_t *tx, order_out_t *out);

static int tx_queue_count(tx_t *tx, int64_t x)
{
  int n = 0;
  for (int i = 0; i < tx->queue_len; i++)
    if (tx->queue[i].o < x)
      n++;
  return n;
}

static void risk_request(order_req_t *req, int64_t q)
{
  int fail = 0, first = 0;
  int c = req->contract;
  int64_t x = q + 1;
  int room;
  uint64_t held = 0;
  i128 held_qty = 0;
  int session = fo_route(q + 1);
  tx_t *tx = &txs[session];
  bucket_to(x);
  for (int e = 0; e < NUM_ENTRIES; e++)
    if (released_at[e] == x) {
      held |= 1ull << e;
      if (M->entry_contract[e] == c && M->entry_side[e] == req->side)
        held_qty += released_qty[e];
    }
  /* an order that starts in cycle x is taken as still queued in x */
  room = tx_queue_count(tx, x) + (tx->ready_o == x ? 1 : 0) <= 3;
#define CHECK(code, cond)               \
  do {                                  \
    if (!(cond)) {                      \
      fail |= 1 << ((code) - 1);        \
      if (!first)                       \
        first = (code);                 \
    }                                   \
  } while (0)
  CHECK(1, !M->kill);
  /* with failover enabled a session halt no longer halts trading */
  CHECK(2, !M->halt && (fo_enabled(q) || (!session_halted_of(0, q) && !session_halted_of(1, q))) &&
               !fo_halted(q + 1) && !resp_queue_full_of(0, x) && !resp_queue_full_of(1, x));
  CHECK(3, room);
  CHECK(4, stream_report_room(x));
  CHECK(5, req->qty > 0);
  CHECK(6, req->qty <= M->max_size);
  {
    i128 dist = 2 * (i128)req->price - ((i128)req->book.bid_px + req->book.ask_px);
    if (dist < 0)
      dist = -dist;
    CHECK(7, dist <= 2 * (i128)M->collar);
  }
  if (req->side == 0)
    CHECK(8, (i128)M->position[c] + M->open_buy[c] + held_qty + req->qty <= (i128)M->limit[c] &&
                 !resp_overfill_of(0, c, 0, x) && !resp_overfill_of(1, c, 0, x));
  else
    CHECK(8, -(i128)M->position[c] + M->open_sell[c] + held_qty + req->qty <= (i128)M->limit[c] &&
                 !resp_overfill_of(0, c, 1, x) && !resp_overfill_of(1, c, 1, x));
  CHECK(9, M->tokens >= 1);
  CHECK(10, ~(M->entry_open | M->entry_intx | held) != 0);
#undef CHECK
  if (fail) {
    M->refused++;
    log_event(q + 2, EV_RISK_REFUSE, EV_SRC_RISK,
              (uint64_t)first | (uint64_t)fail << 8 | (uint64_t)c << 18 | (uint64_t)req->side << 21);
    free(req);
    return;
  }
  {
    int entry = 0;
    order_t *o;
    while ((M->entry_open | M->entry_intx | held) >> entry & 1)
      entry++;
    M->entry_open |= 1ull << entry;
    M->entry_intx |= 1ull << entry;
    M->entry_visible[entry] = x + 1;
    M->entry_counter[entry] = M->order_counter;
    M->entry_contract[entry] = c;
    M->entry_side[entry] = req->side;
    M->entry_qty[entry] = req->qty;
    M->entry_session[entry] = session;
    M->entry_orphan[entry] = 0;
    M->entry_orphan_counted[entry] = 0;
    M->entry_poisoned[entry] = 0;
    if (req->side == 0)
      M->open_buy[c] += req->qty;
    else
      M->open_sell[c] += req->qty;
    /* the token is taken at the edge that ends q + 1 */
    {
      int refill = M->bucket_interval && M->bucket_counter == M->bucket_interval - 1;
      uint32_t t = M->tokens - 1 + (uint32_t)refill;
      M->bucket_counter = (refill || !M->bucket_interval) ? 0 : M->bucket_counter + 1;
      M->tokens = t < M->bucket_depth ? t : M->bucket_depth;
      M->bucket_cycle = x + 1;
    }
    /* limits hold with the new order, and open quantity equals the busy entries */
    {
      uint64_t buy = 0, sell = 0;
      for (int i = 0; i < NUM_ENTRIES; i++) {
        if (!(M->entry_open >> i & 1) || M->entry_contract[i] != c)
          continue;
        if (M->entry_side[i] == 0)
          buy += M->entry_qty[i];
        else
          sell += M->entry_qty[i];
      }
      if (buy + resp_pending_of(0, c, 0) + resp_pending_of(1, c, 0) != M->open_buy[c] ||
          sell + resp_pending_of(0, c, 1) + resp_pending_of(1, c, 1) != M->open_sell[c])
        model_error("contract %d open quantity differs from its order table entries", c);
      if ((i128)M->position[c] + M->open_buy[c] > (i128)M->limit[c] ||
          -(i128)M->position[c] + M->open_sell[c] > (i128)M->limit[c])
        model_error("contract %d passed an order beyond its limit", c);
    }
    o = (order_t *)calloc(1, sizeof(order_t));
    o->req = *req;
    o->entry = entry;
    o->order_id = (M->order_counter << 6) | (uint64_t)entry;
    o->pass_cycle = q + 2;
    o->session = session;
    M->order_counter = (M->order_counter + 1) & ((1ull << 58) - 1);
    M->passed++;
    free(req);
    /* the order is on order_i in q + 2 */
    if (tx->queue_len == 8) {
      model_error("transmitter queue overflow in the model");
      free(o);
      return;
    }
    ev_push(q + 2, PRIO_HOST, EVT_TX_ARRIVE, entry, session, q + 2, 0, NULL);
    tx->ready_o = q + 2;
    tx->queue[tx->queue_len].order = *o;
    tx->queue[tx->queue_len].o = q + 2;
    tx->queue_len++;
    free(o);
    tx_try_start(tx);
  }
}

/* release of an order table entry applied in cycle x, effective for checks from cycle x + 1; release_i also
   ends the order's time in the transmitter */
static void release_entry(int entry, int from_tx, int64_t x)
{
  if (from_tx)
    M->entry_intx &= ~(1ull << entry);
  if (!(M->entry_open >> entry & 1))
    return;
  released_at[entry] = x;
  released_qty[entry] = M->entry_qty[entry];
  M->entry_open &= ~(1ull << entry);
  if (M->entry_side[entry] == 0)
    M->open_buy[M->entry_contract[entry]] -= M->entry_qty[entry];
  else
    M->open_sell[M->entry_contract[entry]] -= M->entry_qty[entry];
  M->entry_qty[entry] = 0;
}

/* a host release judged in cycle x names an order by its ID; a release_i of the same entry in x wins */
static void host_release(uint64_t id, int64_t x)
{
  int entry = (int)(id & 0x3F);
  if (M->entry_counter[entry] != id >> 6) {
    M->release_mismatch++;
    log_event(x + 1, EV_RELEASE_MISMATCH, EV_SRC_RISK_ALERT, id);
    return;
  }
  host_release_at[entry] = x;
  host_release_counted[entry] = 0;
  if (tx_release_at[entry] == x)
    return;
  if (!(M->entry_open >> entry & 1)) {
    M->stray_releases++;
    host_release_counted[entry] = 2;
    return;
  }
  release_entry(entry, 0, x);
  M->host_released++;
  host_release_counted[entry] = 1;
}

static void tx_release(int entry, int64_t x)
{
  tx_release_at[entry] = x;
  if (host_release_at[entry] == x) {
    if (host_release_counted[entry] == 1) {
      /* the quantity left once, and it counts as release_i's */
      M->host_released--;
    } else if (host_release_counted[entry] == 2) {
      M->stray_releases--;
    }
    host_release_counted[entry] = 0;
  }
  release_entry(entry, 1, x);
}

/* order frame */
static void put_le(uint8_t *f, int off, uint64_t v, int n, uint8_t *mask)
{
  for (int i = 0; i < n; i++) {
    int b = off + i;
    if (b < 128 && !mask[b]) {
      f[b] = (uint8_t)(v >> (8 * i));
      mask[b] = 1;
    }
  }
}

static void put_be(uint8_t *f, int off, uint64_t v, int n, uint8_t *mask)
{
  for (int i = 0; i < n; i++) {
    int b = off + i;
    if (b < 128 && !mask[b]) {
      f[b] = (uint8_t)(v >> (8 * (n - 1 - i)));
      mask[b] = 1;
    }
  }
}

static uint32_t csum_bytes(uint32_t sum, int off, uint64_t v, int n, int big)
{
  for (int i = 0; i < n; i++) {
    int b = off + i;
    uint32_t byte = (uint32_t)(big ? v >> (8 * (n - 1 - i)) : v >> (8 * i)) & 0xFF;
    sum += (b & 1) ? byte : byte << 8;
  }
  return sum;
}

static uint16_t fold_complement(uint32_t s)
{
  while (s > 0xFFFF)
    s = (s & 0xFFFF) + (s >> 16);
  return (uint16_t)(~s & 0xFFFF);
}

/* independent check: full checksums over the patched frame */
static void check_checksums(const tx_t *tx, const uint8_t *f, int T)
{
  int e = 14;
  int ihl, tl, proto;
  if (f[12] == 0x81 && f[13] == 0x00)
    e = 18;
  if (e == 18 && f[16] == 0x81 && f[17] == 0x00)
    e = 22;
  if (!tx->field_enable[8] && !tx->field_enable[9])
    return;
  ihl = f[e] & 0xF;
  tl = f[e + 2] << 8 | f[e + 3];
  proto = f[e + 9];
  if (tx->field_enable[8] && e + 4 * ihl <= T) {
    if (csum_fold(csum_add(0, f + e, (size_t)(4 * ihl))) != 0xFFFF)
      model_error("order frame: incremental IPv4 checksum differs from a full checksum");
  }
  if (tx->field_enable[9] && proto == 6 && e + tl <= T) {
    uint8_t pseudo[12];
    uint32_t s;
    int seg = tl - 4 * ihl;
    memcpy(pseudo, f + e + 12, 8);
    pseudo[8] = 0;
    pseudo[9] = 6;
    pseudo[10] = (uint8_t)(seg >> 8);
    pseudo[11] = (uint8_t)seg;
    s = csum_add(0, pseudo, 12);
    s = csum_add(s, f + e + 4 * ihl, (size_t)seg);
    if (csum_fold(s) != 0xFFFF)
      model_error("order frame: incremental TCP checksum differs from a full checksum");
  }
}

static void build_frame(tx_t *tx, order_out_t *out)
{
  uint8_t mask[128];
  uint8_t *f = out->frame;
  const order_req_t *req = &out->order.req;
  uint32_t ip = tx->ip_csum_base, tcp = tx->tcp_csum_base;
  uint64_t value[8];
  static const int width[8] = {8, 4, 1, 4, 4, 2, 4, 4};
  memset(mask, 0, sizeof mask);
  memcpy(f, tx->template_bytes, 128);
  value[0] = out->order.order_id;
  value[1] = tx->instrument[req->contract];
  value[2] = req->side ? 1 : 0;
  value[3] = (uint32_t)req->price;
  value[4] = req->qty;
  value[5] = tx->ip_id;
  value[6] = tx->send_ptr;
  value[7] = session_recv_ptr_of(tx->session, M->processed + 1);
  out->tcp_seq = tx->send_ptr;
  /* checksums from the base and every byte of each enabled field */
  for (int i = 0; i < 8; i++) {
    int big = i >= 5;
    if (!tx->field_enable[i])
      continue;
    if (i == 5)
      ip = csum_bytes(ip, tx->field_offset[i], value[i], width[i], big);
    else
      tcp = csum_bytes(tcp, tx->field_offset[i], value[i], width[i], big);
  }
  /* lowest-numbered field wins on overlap */
  for (int i = 0; i < 8; i++) {
    if (!tx->field_enable[i])
      continue;
    if (i >= 5)
      put_be(f, tx->field_offset[i], value[i], width[i], mask);
    else
      put_le(f, tx->field_offset[i], value[i], width[i], mask);
  }
  if (tx->field_enable[8])
    put_be(f, tx->field_offset[8], fold_complement(ip), 2, mask);
  if (tx->field_enable[9])
    put_be(f, tx->field_offset[9], fold_complement(tcp), 2, mask);
  check_checksums(tx, f, tx->template_len);
}

static void order_report(order_out_t *out, int64_t e)
{
  report_t *r;
  const order_t *o = &out->order;
  const order_req_t *q = &o->req;
  if (M->reports_len == M->reports_cap) {
    M->reports_cap = M->reports_cap ? M->reports_cap * 2 : 64;
    M->reports = (report_t *)realloc(M->reports, sizeof(report_t) * (size_t)M->reports_cap);
  }
  r = &M->reports[M->reports_len++];
  memset(r, 0, sizeof *r);
  r->cycle = e;
  r->count = 14;
  r->beats[0] = 0x02 | (uint64_t)(q->contract & 7) << 8 | (uint64_t)(q->side & 1) << 11 |
                (uint64_t)(q->index & 7) << 12 | (uint64_t)(out->fcs_inverted & 1) << 15 |
                (uint64_t)(o->entry & 0x3F) << 16 | (uint64_t)(q->trig_port & 3) << 22 |
                (uint64_t)(out->pad_beats & 0xFF) << 24 | (uint64_t)out->tcp_seq << 32;
  r->beats[1] = o->order_id;
  r->beats[2] = (uint64_t)(uint32_t)q->price | (uint64_t)q->qty << 32;
  r->beats[3] = (uint64_t)out->tx_stamp.ns | (uint64_t)q->trig[0].stamp.ns << 32;
  r->beats[4] = (uint64_t)q->trig[1].stamp.ns | (uint64_t)q->trig[2].stamp.ns << 32;
  r->beats[5] = (out->tx_stamp.sec & 0xFFFFFFFFFFFFull) | (uint64_t)(out->resolve & 3) << 48 |
                (uint64_t)(o->session & 1) << 50;
  r->session = o->session & 1;
  for (int p = 0; p < NUM_PORTS; p++)
    r->beats[6 + p] = (q->trig[p].stamp.sec & 0xFFFFFFFFFFFFull) |
                      (uint64_t)(q->trig[p].fid & 0xF) << 48 | (uint64_t)(q->trig[p].valid & 1) << 52;
  r->beats[9] = (uint64_t)q->index_term;
  r->beats[10] = (uint64_t)q->basis;
  r->beats[11] = (uint64_t)q->fair;
  r->beats[12] = (uint64_t)(uint32_t)q->book.bid_px | (uint64_t)q->book.bid_sz << 32;
  r->beats[13] = (uint64_t)(uint32_t)q->book.ask_px | (uint64_t)q->book.ask_sz << 32;
}

/* resolve of a report already made, when the failure comes between its FCS and its report */
static void report_resolve(const order_out_t *out)
{
  report_t *r;
  if (out->report_index < 0 || out->report_index >= M->reports_len)
    return;
  r = &M->reports[out->report_index];
  r->beats[5] = (r->beats[5] & ~(3ull << 48)) | (uint64_t)(out->resolve & 3) << 48;
}

static order_out_t *order_slot(void)
{
  if (M->orders_len == M->orders_cap) {
    M->orders_cap = M->orders_cap ? M->orders_cap * 2 : 64;
    M->orders = (order_out_t *)realloc(M->orders, sizeof(order_out_t) * (size_t)M->orders_cap);
  }
  return &M->orders[M->orders_len++];
}

static void tx_try_start(tx_t *tx)
{
  int64_t d;
  if (tx->busy || !tx->queue_len || tx->purge_len)
    return;
  d = tx->queue[0].o + 1;
  if (tx->port_free > d)
    d = tx->port_free;
  ev_push(d, PRIO_TX, EVT_TX_START, 0, tx->session, 0, 0, NULL);
  tx->busy = 1;
}

/* verdicts of an order's triggers, captured when it enters the queue */
static int tx_verdicts(const tx_entry_t *t, int64_t *v, int *bad)
{
  int known = 1;
  *v = -1;
  *bad = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    const trig_frame_t *tr = &t->order.req.trig[p];
    int64_t at;
    int good;
    if (!tr->valid)
      continue;
    if (!front_holder_verdict(p, tr->frame, t->o, &at, &good)) {
      known = 0;
      continue;
    }
    if (!good)
      *bad = 1;
    /* resolved by the scoreboard counts as before o */
    if (at >= t->o && at > *v)
      *v = at;
  }
  return known;
}

static void tx_start(tx_t *tx, int64_t d)
{
  order_out_t *out;
  tx->busy = 1;
  if (!tx->queue_len) {
    tx->busy = 0;
    return;
  }
  if (M->kill_pulse_cycle == d) {
    /* no order starts while kill_i is high, an unmarked one tries again later */
    tx->busy = 0;
    if (tx->port_free < d + 1)
      tx->port_free = d + 1;
    tx_try_start(tx);
    return;
  }
  /* a kill in the meantime pushed the port's free cycle back */
  if (d < tx->port_free) {
    tx->busy = 0;
    tx_try_start(tx);
    return;
  }
  model_note("order %llx starts in %lld", (unsigned long long)tx->queue[0].order.order_id, (long long)d);
  tx->current_entry = tx->queue[0];
  memmove(&tx->queue[0], &tx->queue[1], sizeof(tx_entry_t) * (size_t)(tx->queue_len - 1));
  tx->queue_len--;
  out = order_slot();
  memset(out, 0, sizeof *out);
  out->order = tx->current_entry.order;
  out->ready_cycle = -1;
  out->port = tx->session ? ORDER_PORT1 : FUT_PORT;
  tx->s = d + 1;
  tx->T = tx->template_len;
  tx->K = tx->T / 8;
  tx->pmax = tx->max_frame_len >= tx->T + 4 ? (tx->max_frame_len - tx->T - 4) / 8 : 0;
  out->tx_cycle = tx->s;
  out->tx_stamp = tod_at(tx->s);
  build_frame(tx, out);
  tx->ip_id = (tx->ip_id + 1) & 0xFFFF;
  tx->current = 1;
  tx->current_index = M->orders_base + M->orders_len - 1;
  tx->poison = 0;
  ev_push(d, PRIO_TX, EVT_TX_CHECK, 0, tx->session, M->orders_base + M->orders_len - 1, 0, NULL);
}

/* decide the pad once every trigger verdict is known or the limit is reached */
static void tx_check(tx_t *tx, int64_t index, int64_t now)
{
  order_out_t *out = &M->orders[index - M->orders_base];
  int64_t v;
  int bad;
  int known = tx_verdicts(&tx->current_entry, &v, &bad);
  int64_t limit = tx->s + tx->K + tx->pmax - 2;
  int pad, missing = 0, F, g;
  int64_t e;
  if (!known && now <= limit + 1) {
    ev_push(now + 1, PRIO_TX, EVT_TX_CHECK, 0, tx->session, index, 0, NULL);
    return;
  }
  if (!known || v > limit) {
    missing = 1;
    pad = tx->pmax;
  } else if (v < 0) {
    pad = 0;
  } else {
    int64_t p = v + 2 - tx->s - tx->K;
    pad = (int)(p < 0 ? 0 : p > tx->pmax ? tx->pmax : p);
  }
  out->pad_beats = pad;
  out->fcs_inverted = bad || missing || tx->poison;
  if (tx->poison)
    out->resolve = RESOLVE_POISONED;
  if (!out->fcs_inverted && (!known || bad))
    model_error("order %llx leaves with a good FCS from a bad trigger frame",
                (unsigned long long)out->order.order_id);
  F = tx->T + 8 * pad + 4;
  out->length = F;
  memset(out->frame + tx->T, 0, (size_t)(8 * pad));
  {
    uint32_t fcs = crc32_frame(out->frame, (size_t)(tx->T + 8 * pad));
    if (out->fcs_inverted)
      fcs = ~fcs;
    for (int i = 0; i < 4; i++)
      out->frame[tx->T + 8 * pad + i] = (uint8_t)(fcs >> (8 * i));
  }
  e = tx->s + 1 + F / 8;
  g = (F % 8) <= 3 ? 1 : 2;
  out->ready_cycle = e;
  tx->port_free = e + g;
  ev_push(e - 1, PRIO_TX, EVT_TX_END, missing, tx->session, e, (uint64_t)index, NULL);
}

static void tx_end(tx_t *tx, int64_t index, int missing, int64_t e)
{
  order_out_t *out = &M->orders[index - M->orders_base];
  /* a failure of e - 1 is decided after this event, so look it up when the FCS is in the last block */
  if (out->length % 8 >= 4 && fo_taking(tx->session, e - 1))
    tx_poison(tx, out);
  if (!out->fcs_inverted) {
    if (tx->send_ptr_write_cycle != e - 1)
      tx->send_ptr = tx->send_ptr + tx->tcp_payload_len;
  } else {
    M->entry_poisoned[out->order.entry] = 1;
    if (out->resolve == RESOLVE_POISONED)
      fo_count(tx->session, FO_CNT_POISONED, e);
    log_event(e, EV_ORDER_POISONED, tx->session ? EV_SRC_ORDER_TX1 : EV_SRC_ORDER_TX,
              (uint64_t)(out->order.entry & 0x3F) | (uint64_t)(out->order.req.contract & 7) << 8 |
                  (uint64_t)(missing & 1) << 16 | (uint64_t)(out->resolve == RESOLVE_POISONED) << 17 |
                  (uint64_t)(out->pad_beats & 0xFF) << 24);
    /* release on release_o in e, entry free for checks from e + 1 */
    ev_push(e + 1, PRIO_HOST, EVT_RELEASE, out->order.entry, 1, 0, 0, NULL);
  }
  /* the report on sent_i ends the order's time in the transmitter */
  ev_push(e + 1, PRIO_HOST, EVT_SENT, out->order.entry, 0, 0, 0, NULL);
  out->report_index = M->reports_len;
  order_report(out, e);
  tx->busy = 0;
  tx->current = 0;
  tx->last_index = index;
  tx->last_e = e;
  if (tx->queue_len)
    tx_try_start(tx);
}

static order_out_t *tx_current_out(tx_t *tx)
{
  return &M->orders[tx->current_index - M->orders_base];
}

static void tx_purge_add(tx_t *tx, const tx_entry_t *t, int failed, int64_t x)
{
  if (tx->purge_len == 16) {
    model_error("purge list overflow in the model");
    return;
  }
  tx->purge[tx->purge_len] = *t;
  tx->purge_mark[tx->purge_len] = (int)(x & 0x7FFFFFFF);
  tx->purge_failed[tx->purge_len++] = failed;
}

/* the FCS of the order in flight leaves inverted because its session failed */
static void tx_poison(tx_t *tx, order_out_t *out)
{
  int end = out->length - 4;
  uint32_t fcs;
  out->resolve = RESOLVE_POISONED;
  if (out->fcs_inverted)
    return;
  out->fcs_inverted = 1;
  fcs = ~crc32_frame(out->frame, (size_t)end);
  for (int i = 0; i < 4; i++)
    out->frame[end + i] = (uint8_t)(fcs >> (8 * i));
  (void)tx;
}

/* report of an order purged by its session's failure: no stamp, sequence, pad or FCS flag */
static void purge_report(tx_t *tx, const order_t *o, int64_t y)
{
  order_out_t out;
  memset(&out, 0, sizeof out);
  out.order = *o;
  out.port = tx->session ? ORDER_PORT1 : FUT_PORT;
  out.resolve = RESOLVE_PURGED;
  order_report(&out, y);
}

/* kill_i in cycle x marks the queued orders, which leave oldest first from x + 1 */
static void tx_kill(tx_t *tx, int64_t x)
{
  int j = 0;
  for (int i = 0; i < tx->queue_len; i++) {
    if (tx->queue[i].o <= x && tx->purge_len < 8)
      tx_purge_add(tx, &tx->queue[i], 0, x);
    else
      tx->queue[j++] = tx->queue[i];
  }
  tx->queue_len = j;
  if (tx->purge_len) {
    if (tx->port_free < x + 2)
      tx->port_free = x + 2;
    ev_push(x + 1, PRIO_TX + 1, EVT_PURGE_LEAVE, 0, tx->session, 0, 0, NULL);
  }
  if (!tx->current)
    tx->busy = 0;
  if (tx->queue_len)
    tx_try_start(tx);
}

/* one marked order leaves per cycle, but not into the release cycle of a poisoned frame */
static void tx_purge_leave(tx_t *tx, int64_t x)
{
  if (!tx->purge_len)
    return;
  /* a failure mark also keeps off the cycle before any order's report */
  if ((tx->current && tx_current_out(tx)->ready_cycle == x + 1 && tx_current_out(tx)->fcs_inverted) ||
      (tx->purge_failed[0] && ((tx->current && tx_current_out(tx)->ready_cycle == x + 1) || tx->last_e == x + 1))) {
    ev_push(x + 1, PRIO_TX + 1, EVT_PURGE_LEAVE, 0, tx->session, 0, 0, NULL);
    return;
  }
  ev_push(x + 2, PRIO_HOST, EVT_RELEASE, tx->purge[0].order.entry, 1, 0, 0, NULL);
  if (tx->purge_failed[0]) {
    purge_report(tx, &tx->purge[0].order, x + 1);
    ev_push(x + 2, PRIO_HOST, EVT_SENT, tx->purge[0].order.entry, 0, 0, 0, NULL);
    fo_count(tx->session, FO_CNT_PURGED, x + 1);
  }
  memmove(&tx->purge[0], &tx->purge[1], sizeof(tx_entry_t) * (size_t)(tx->purge_len - 1));
  memmove(&tx->purge_failed[0], &tx->purge_failed[1], sizeof(int) * (size_t)(tx->purge_len - 1));
  memmove(&tx->purge_mark[0], &tx->purge_mark[1], sizeof(int) * (size_t)(tx->purge_len - 1));
  tx->purge_len--;
  if (tx->port_free < x + 1)
    tx->port_free = x + 1;
  if (tx->purge_len)
    ev_push(x + 1, PRIO_TX + 1, EVT_PURGE_LEAVE, 0, tx->session, 0, 0, NULL);
  else if (tx->queue_len && !tx->busy)
    tx_try_start(tx);
}

/* an order on order_i in o while the session is down is marked when it enters the queue */
static void tx_arrive(tx_t *tx, int entry, int64_t o)
{
  int j = 0, was = tx->purge_len;
  if (!fo_down(tx->session, o))
    return;
  for (int i = 0; i < tx->queue_len; i++) {
    if (tx->queue[i].order.entry == entry && tx->queue[i].o == o)
      tx_purge_add(tx, &tx->queue[i], 1, o);
    else
      tx->queue[j++] = tx->queue[i];
  }
  tx->queue_len = j;
  if (!was && tx->purge_len)
    ev_push(o + 1, PRIO_TX + 1, EVT_PURGE_LEAVE, 0, tx->session, 0, 0, NULL);
}

/* fo_o.fail of the session in cycle d: purge, poison, and flag the open entries */
void back_session_down(int session, int64_t d)
{
  tx_t *tx = &txs[session];
  int was = tx->purge_len;

  /* a kill mark of the same cycle becomes a failure mark */
  for (int i = 0; i < tx->purge_len; i++)
    if (tx->purge_mark[i] == (int)(d & 0x7FFFFFFF))
      tx->purge_failed[i] = 1;
  for (int i = 0; i < tx->queue_len; i++)
    tx_purge_add(tx, &tx->queue[i], 1, d);
  tx->queue_len = 0;
  if (!was && tx->purge_len)
    ev_push(d + 1, PRIO_TX + 1, EVT_PURGE_LEAVE, 0, tx->session, 0, 0, NULL);

  /* order in flight */
  if (tx->current) {
    order_out_t *out = tx_current_out(tx);
    if (out->ready_cycle < 0) {
      tx->poison = 1;
    } else {
      int64_t c = out->ready_cycle - (out->length % 8 >= 4 ? 1 : 2);
      if (d <= c)
        tx_poison(tx, out);
      else if (!out->fcs_inverted)
        out->resolve = RESOLVE_ORPHANED;
    }
  } else if (tx->last_e >= d && tx->last_index >= M->orders_base) {
    order_out_t *out = &M->orders[tx->last_index - M->orders_base];
    if (!out->fcs_inverted && !out->host) {
      out->resolve = RESOLVE_ORPHANED;
      report_resolve(out);
    }
  }

  /* orphan flags of the risk gate, from d + 1. An orphan of an earlier failure keeps its flag cycle and its count,
     so entry_orphan_from == d + 1 also serves as the early mark of d. */
  for (int e = 0; e < NUM_ENTRIES; e++) {
    if (!(M->entry_open >> e & 1) || M->entry_session[e] != session || M->entry_visible[e] > d ||
        M->entry_orphan[e])
      continue;
    M->entry_orphan[e] = 1;
    M->entry_orphan_from[e] = d + 1;
    M->entry_orphan_counted[e] = 0;
    if (!(M->entry_intx >> e & 1) && released_at[e] != d) {
      fo_count(session, FO_CNT_ORPHANED, d + 3);
      M->entry_orphan_counted[e] = 1;
    }
  }
}

/* the port as a host frame sees it in cycle x: free, no order queued or on order_i */
int tx_port_free_for_host(int session, int64_t x)
{
  const tx_t *tx = &txs[session];
  if (tx->current || x < tx->port_free || tx->purge_len)
    return 0;
  for (int i = 0; i < tx->queue_len; i++)
    if (tx->queue[i].o <= x)
      return 0;
  return 1;
}

void tx_port_claim(int session, int64_t free_from)
{
  tx_t *tx = &txs[session];
  if (tx->port_free < free_from)
    tx->port_free = free_from;
}

order_out_t *tx_out_slot(void)
{
  return order_slot();
}

/* session values of a patched host frame in its cycle d */
void tx_session_take(int session, uint32_t *ident, uint32_t *seq, uint32_t *ack)
{
  tx_t *tx = &txs[session];
  *ident = tx->ip_id;
  *seq = tx->send_ptr;
  *ack = session_recv_ptr_of(session, M->processed + 1);
  tx->ip_id = (tx->ip_id + 1) & 0xFFFF;
}

void tx_session_advance(int session, int64_t e, uint32_t amount)
{
  tx_t *tx = &txs[session];
  if (tx->send_ptr_write_cycle != e - 1)
    tx->send_ptr = tx->send_ptr + amount;
}

/* register writes of the back-end units, h the handshake cycle */

typedef struct {
  int region;
  int instance;
  int offset;
  uint32_t data;
} reg_write_t;


void back_host_write(int64_t h, int region, int instance, int offset, uint32_t data)
{
  int64_t q = h + CSR_REQ;
  int64_t a = q + 1;
  reg_write_t *w;

  /* estimator commands wait for a lane slot */
  if (region == REGION(ESTIMATOR) && offset >= REG(ESTIMATOR_CMD_PRICE) && offset <= REG(ESTIMATOR_CMD_ACC)) {
    lane_op_t *op = (lane_op_t *)calloc(1, sizeof(lane_op_t));
    op->lane = (int)FIELD(ESTIMATOR_CMD_PRICE, LANE, data);
    op->slot = M->est_stage_slot & 0xFFF;
    op->value = M->est_stage_value;
    op->seq = M->est_stage_seq;
    op->load_count = M->est_stage_load_count;
    if (offset == REG(ESTIMATOR_CMD_PRICE)) {
      op->op = 0;
      op->reload = (int)FIELD(ESTIMATOR_CMD_PRICE, RELOAD, data);
    } else if (offset == REG(ESTIMATOR_CMD_WEIGHT)) {
      op->op = 1;
      op->bank = (int)FIELD(ESTIMATOR_CMD_WEIGHT, BANK, data);
      op->index = (int)FIELD(ESTIMATOR_CMD_WEIGHT, INDEX, data);
      if (op->index >= M->num_indices) {
        free(op);
        return;
      }
    } else if (offset == REG(ESTIMATOR_CMD_RECORD)) {
      slot_rec_t rec = M->est_stage_rec;
      int bad = !price_row_ok(rec.price_row);
      for (int j = 0; j < 4; j++) {
        if (!rec.member_valid[j])
          continue;
        if (rec.member_index[j] >= M->num_indices || rec.member_row[j] >= M->num_constituents)
          bad = 1;
        for (int i = 0; i < j; i++)
          if (rec.member_valid[i] && rec.member_index[i] == rec.member_index[j])
            bad = 1;
      }
      if (bad) {
        free(op);
        return;
      }
      op->op = 2;
      op->rec = rec;
    } else if (offset == REG(ESTIMATOR_CMD_READ)) {
      op->op = 4;
    } else if (offset == REG(ESTIMATOR_CMD_EPOCH)) {
      op->op = 3;
    } else if (offset == REG(ESTIMATOR_CMD_SWAP) || offset == REG(ESTIMATOR_CMD_ACC)) {
      op->op = offset == REG(ESTIMATOR_CMD_SWAP) ? 5 : 6;
      op->mask = (int)FIELD(ESTIMATOR_CMD_SWAP, MASK, data);
      op->index = (int)FIELD(ESTIMATOR_CMD_ACC, INDEX, data);
      if (op->op == 6 && op->index >= M->num_indices) {
        free(op);
        return;
      }
      ev_push(q + 1, PRIO_LANE, EVT_EST_WAIT, 0, 0, q, 0, op);
      return;
    } else {
      free(op);
      return;
    }
    est_host_op(op, q);
    return;
  }

  /* bucket commands wait for a cycle after one without a lookup */
  if (region == REGION(LOOKUP) && (offset == REG(LOOKUP_BUCKET_WRITE) || offset == REG(LOOKUP_BUCKET_READ))) {
    ev_push(q + 1, PRIO_TABLE, EVT_BUCKET_WAIT, instance | (offset == REG(LOOKUP_BUCKET_WRITE)) << 4, 0, q,
            data, NULL);
    return;
  }

  /* the decoder acknowledges in the cycle its request is first presented */
  if (region == REGION(DECODER))
    a = q;

  /* the fault clear is judged after the fault events of the cycle after its acknowledge */
  if (region == REGION(DECODER) && offset == REG(DECODER_FAULT_CLEAR)) {
    ev_push(a + 1, PRIO_LOOKUP, EVT_FAULT_CLEAR, instance, 0, a, data, NULL);
    return;
  }

  /* plain registers change at the edge that ends the acknowledge cycle */
  w = (reg_write_t *)malloc(sizeof(reg_write_t));
  w->region = region;
  w->instance = instance;
  w->offset = offset;
  w->data = data;
  ev_push(a + 1, PRIO_HOST, EVT_REG, 0, 0, a, 0, w);
}

static void set64(int64_t *v, uint32_t lo, uint32_t hi)
{
  *v = (int64_t)((uint64_t)hi << 32 | lo);
}

/* register of contract block c at `rel`, from the two first blocks' offsets */
static int contract_block(int off, int first, int second, int *rel)
{
  int stride = second - first;
  if (off < first || off >= first + stride * MAX_CONTRACTS)
    return -1;
  *rel = (off - first) % stride + first;
  return (off - first) / stride;
}

static void reg_time(int off, uint32_t d, int64_t a)
{
  /* out-of-range nanoseconds are answered with err and change nothing */
  if ((off == REG(TIME_SET_NS) || off == REG(TIME_INCR_NS)) && d >= 1000000000u)
    return;
  if (off == REG(TIME_OFFSET_NS) && ((int32_t)d > 999999999 || (int32_t)d < -999999999))
    return;
  if (off == REG(TIME_SET_NS))
    M->set_ns = d;
  else if (off == REG(TIME_SET_SEC_LO))
    M->set_sec = (M->set_sec & 0xFFFF00000000ull) | d;
  else if (off == REG(TIME_SET_SEC_HI))
    M->set_sec = (M->set_sec & 0xFFFFFFFFull) | (uint64_t)FIELD(TIME_SET_SEC_HI, SEC, d) << 32;
  else if (off == REG(TIME_INCR_FRAC))
    M->incr_frac_stage = d;
  else if (off == REG(TIME_INCR_NS))
    M->incr_ns_stage = d;
  else if (off == REG(TIME_OFFSET_NS))
    M->offset_ns = (int32_t)d;
  else if (off == REG(TIME_OFFSET_SEC))
    M->offset_sec = (int32_t)d;
  else if (off == REG(TIME_COMMAND)) {
    int set = (int)FIELD(TIME_COMMAND, SET_TIME, d), offs = (int)FIELD(TIME_COMMAND, APPLY_OFFSET, d);
    int incr = (int)FIELD(TIME_COMMAND, LOAD_INCR, d);
    if (set || offs || incr)
      tod_command(a, set, offs, incr);
  }
}

static void reg_decision(int off, uint32_t d)
{
  int rel = 0;
  int c = contract_block(off, REG(DECISION_C0_ENABLE), REG(DECISION_C1_ENABLE), &rel);
  contract_cfg_t *ct;
  if (c < 0 || c >= M->num_contracts)
    return;
  ct = &M->ct[c];
  if (rel == REG(DECISION_C0_ENABLE)) {
    ct->enable = (int)FIELD(DECISION_C0_ENABLE, ENABLE, d);
    if (ct->enable) {
      /* arms both flags after the decision of the acknowledge cycle */
      ct->armed_buy = 1;
      ct->armed_sell = 1;
    }
  } else if (rel == REG(DECISION_C0_INDEX)) {
    ct->index = (int)FIELD(DECISION_C0_INDEX, INDEX, d);
    ct->shift = (int)FIELD(DECISION_C0_INDEX, SHIFT, d);
  } else if (rel == REG(DECISION_C0_RATIO)) {
    ct->ratio = (int32_t)d;
  } else if (rel == REG(DECISION_C0_COOLDOWN)) {
    ct->cooldown = d;
  } else if (rel == REG(DECISION_C0_BUY_THR_LO)) {
    ct->lo_stage[0] = d;
  } else if (rel == REG(DECISION_C0_BUY_THR_HI)) {
    set64(&ct->buy_thr, ct->lo_stage[0], d);
  } else if (rel == REG(DECISION_C0_SELL_THR_LO)) {
    ct->lo_stage[1] = d;
  } else if (rel == REG(DECISION_C0_SELL_THR_HI)) {
    set64(&ct->sell_thr, ct->lo_stage[1], d);
  } else if (rel == REG(DECISION_C0_HYST_LO)) {
    ct->lo_stage[2] = d;
  } else if (rel == REG(DECISION_C0_HYST_HI)) {
    set64(&ct->hyst, ct->lo_stage[2], d);
  } else if (rel == REG(DECISION_C0_AGGR)) {
    ct->aggr = (int32_t)d;
  } else if (rel == REG(DECISION_C0_CLIP)) {
    ct->clip = d;
  }
}

static void reg_risk(int off, uint32_t d, int64_t x)
{
  int rel = 0;
  int c = contract_block(off, REG(RISK_C0_LIMIT), REG(RISK_C1_LIMIT), &rel);
  bucket_to(x);
  if (c >= 0) {
    if (c >= M->num_contracts)
      return;
    if (rel == REG(RISK_C0_LIMIT))
      M->limit[c] = d;
    else if (rel == REG(RISK_C0_POS_LO))
      M->pos_stage[c] = d;
    else if (rel == REG(RISK_C0_POS_HI))
      M->position[c] = (int64_t)(((uint64_t)(d & 0xFFFF) << 32 | M->pos_stage[c]) << 16) >> 16;
    return;
  }
  if (off == REG(RISK_CONTROL)) {
    int kill = (int)FIELD(RISK_CONTROL, KILL, d);
    if (kill && !M->kill) {
      M->kill_pulse_cycle = x;
      ev_push(x, PRIO_TX, EVT_KILL, 0, 0, x, 0, NULL);
      ev_push(x + 1, PRIO_TX, EVT_KILL_LOG, 0, 0, x + 1, 0, NULL);
    }
    M->kill = kill;
    M->halt = (int)FIELD(RISK_CONTROL, HALT, d);
  } else if (off == REG(RISK_MAX_SIZE)) {
    M->max_size = d;
  } else if (off == REG(RISK_COLLAR)) {
    M->collar = d;
  } else if (off == REG(RISK_BUCKET_INTERVAL)) {
    M->bucket_interval = d;
    M->bucket_counter = 0;
  } else if (off == REG(RISK_BUCKET_DEPTH)) {
    M->bucket_depth = FIELD(RISK_BUCKET_DEPTH, DEPTH, d);
    if (M->tokens > M->bucket_depth)
      M->tokens = M->bucket_depth;
  } else if (off == REG(RISK_TOKENS)) {
    uint32_t v = FIELD(RISK_TOKENS, TOKENS, d);
    M->tokens = v < M->bucket_depth ? v : M->bucket_depth;
  } else if (off == REG(RISK_STATUS)) {
    resp_host_write_of(0, x - 1, off, d);
    resp_host_write_of(1, x - 1, off, d);
  } else if (off == REG(RISK_RELEASE_LO)) {
    M->release_stage = d;
  } else if (off == REG(RISK_RELEASE_HI)) {
    host_release((uint64_t)d << 32 | M->release_stage, x);
  } else if (off == REG(RISK_HOST_ID_LO)) {
    M->host_id = (M->host_id & 0xFFFFFFFF00000000ull) | d;
  } else if (off == REG(RISK_HOST_ID_HI)) {
    M->host_id = (M->host_id & 0xFFFFFFFFull) | (uint64_t)d << 32;
  } else if (off == REG(RISK_HOST_QTY)) {
    M->host_qty = d;
  } else if (off == REG(RISK_HOST_PRICE)) {
    M->host_price = (int32_t)d;
  } else if (off == REG(RISK_HOST_FILL) || off == REG(RISK_HOST_CLOSE)) {
    int entry = (int)(M->host_id & 0x3F);
    resp_host_command(M->entry_session[entry], x - 1, off == REG(RISK_HOST_FILL), M->host_id, M->host_qty,
                      M->host_price);
  }
}

static void reg_order_tx(tx_t *tx, int off, uint32_t d, int64_t a)
{
  int tmpl_stride = REG(ORDER_TX_TEMPLATE_1) - REG(ORDER_TX_TEMPLATE_0);
  int inst_stride = REG(ORDER_TX_INSTRUMENT_1) - REG(ORDER_TX_INSTRUMENT_0);
  static const int field_reg[10] = {
      REG(ORDER_TX_FIELD_ORDER_ID), REG(ORDER_TX_FIELD_INSTRUMENT), REG(ORDER_TX_FIELD_SIDE),
      REG(ORDER_TX_FIELD_PRICE),    REG(ORDER_TX_FIELD_QTY),        REG(ORDER_TX_FIELD_IP_ID),
      REG(ORDER_TX_FIELD_TCP_SEQ),  REG(ORDER_TX_FIELD_TCP_ACK),    REG(ORDER_TX_FIELD_IP_CSUM),
      REG(ORDER_TX_FIELD_TCP_CSUM)};
  if (host_reg_write(tx->session, off, d, a))
    return;
  if (off >= REG(ORDER_TX_TEMPLATE_0) && off < REG(ORDER_TX_TEMPLATE_0) + tmpl_stride * 32) {
    int i = (off - REG(ORDER_TX_TEMPLATE_0)) / tmpl_stride * 4;
    for (int b = 0; b < 4; b++)
      tx->template_bytes[i + b] = (uint8_t)(d >> (8 * b));
    return;
  }
  for (int i = 0; i < 10; i++) {
    if (off == field_reg[i]) {
      tx->field_offset[i] = (int)FIELD(ORDER_TX_FIELD_ORDER_ID, OFFSET, d);
      tx->field_enable[i] = (int)FIELD(ORDER_TX_FIELD_ORDER_ID, ENABLE, d);
      return;
    }
  }
  if (off >= REG(ORDER_TX_INSTRUMENT_0) && off < REG(ORDER_TX_INSTRUMENT_0) + inst_stride * MAX_CONTRACTS) {
    int c = (off - REG(ORDER_TX_INSTRUMENT_0)) / inst_stride;
    if (c < M->num_contracts)
      tx->instrument[c] = d;
    return;
  }
  if (off == REG(ORDER_TX_TEMPLATE_LEN)) {
    int len = (int)FIELD(ORDER_TX_TEMPLATE_LEN, LENGTH, d);
    tx->template_len = len < 60 ? 60 : len > 128 ? 128 : len;
  } else if (off == REG(ORDER_TX_MAX_FRAME_LEN)) {
    tx->max_frame_len = (int)FIELD(ORDER_TX_MAX_FRAME_LEN, LENGTH, d);
  } else if (off == REG(ORDER_TX_TCP_PAYLOAD_LEN)) {
    tx->tcp_payload_len = FIELD(ORDER_TX_TCP_PAYLOAD_LEN, LENGTH, d);
  } else if (off == REG(ORDER_TX_IP_ID)) {
    tx->ip_id = FIELD(ORDER_TX_IP_ID, ID, d);
  } else if (off == REG(ORDER_TX_SEND_PTR)) {
    tx->send_ptr = d;
    tx->send_ptr_write_cycle = a;
  } else if (off == REG(ORDER_TX_IP_CSUM_BASE)) {
    tx->ip_csum_base = FIELD(ORDER_TX_IP_CSUM_BASE, SUM, d);
  } else if (off == REG(ORDER_TX_TCP_CSUM_BASE)) {
    tx->tcp_csum_base = FIELD(ORDER_TX_TCP_CSUM_BASE, SUM, d);
  }
}

static void reg_apply(reg_write_t *w, int64_t x)
{
  int off = w->offset, rel = 0, c;
  uint32_t d = w->data;
  int64_t a = x - 1;
  int r = w->region;

  if (r == REGION(TIME)) {
    reg_time(off, d, a);
  } else if (r == REGION(DECODER)) {
    int mask_stride = REG(DECODER_MASK_1) - REG(DECODER_MASK_0);
    if (off >= REG(DECODER_MASK_0) && off < REG(DECODER_MASK_0) + 4 * mask_stride) {
      int base = (off - REG(DECODER_MASK_0)) / mask_stride * 4;
      for (int i = 0; i < 4; i++)
        faults[w->instance][base + i].mask = (int)(d >> (8 * i) & 0xFF);
    }
  } else if (r == REGION(LOOKUP)) {
    int way_stride = REG(LOOKUP_WAY1_ID) - REG(LOOKUP_WAY0_ID);
    if (off == REG(LOOKUP_SEED0) || off == REG(LOOKUP_SEED1)) {
      M->seed[w->instance][off == REG(LOOKUP_SEED1)] = d;
    } else if (off >= REG(LOOKUP_WAY0_ID) && off < REG(LOOKUP_WAY0_ID) + way_stride * NUM_WAYS) {
      int way = (off - REG(LOOKUP_WAY0_ID)) / way_stride;
      int reg = (off - REG(LOOKUP_WAY0_ID)) % way_stride + REG(LOOKUP_WAY0_ID);
      if (reg == REG(LOOKUP_WAY0_SLOT)) {
        M->way_stage[w->instance][way].slot = (int)FIELD(LOOKUP_WAY0_SLOT, SLOT, d);
        M->way_stage[w->instance][way].valid = (int)FIELD(LOOKUP_WAY0_SLOT, VALID, d);
      } else if (reg == REG(LOOKUP_WAY0_ID)) {
        M->way_stage[w->instance][way].id = d;
      }
    }
  } else if (r == REGION(ESTIMATOR)) {
    int member_stride = REG(ESTIMATOR_STG_MEMBER1) - REG(ESTIMATOR_STG_MEMBER0);
    if (off == REG(ESTIMATOR_STG_SLOT)) {
      M->est_stage_slot = (int32_t)FIELD(ESTIMATOR_STG_SLOT, SLOT, d);
    } else if (off == REG(ESTIMATOR_STG_VALUE)) {
      M->est_stage_value = (int32_t)d;
    } else if (off == REG(ESTIMATOR_STG_SEQ_LO)) {
      M->est_stage_seq = (M->est_stage_seq & 0xFFFFFFFF00000000ull) | d;
    } else if (off == REG(ESTIMATOR_STG_SEQ_HI)) {
      M->est_stage_seq = (M->est_stage_seq & 0xFFFFFFFFull) | (uint64_t)d << 32;
    } else if (off == REG(ESTIMATOR_STG_LOAD_COUNT)) {
      M->est_stage_load_count = (int)FIELD(ESTIMATOR_STG_LOAD_COUNT, VALUE, d);
    } else if (off == REG(ESTIMATOR_STG_RECORD)) {
      M->est_stage_rec.price_row = (int)FIELD(ESTIMATOR_STG_RECORD, PRICE_ROW, d);
      M->est_stage_rec.constituent = (int)FIELD(ESTIMATOR_STG_RECORD, CONSTITUENT, d);
    } else if (off >= REG(ESTIMATOR_STG_MEMBER0) && off < REG(ESTIMATOR_STG_MEMBER0) + 4 * member_stride) {
      int j = (off - REG(ESTIMATOR_STG_MEMBER0)) / member_stride;
      M->est_stage_rec.member_row[j] = (int)FIELD(ESTIMATOR_STG_MEMBER0, ROW, d);
      M->est_stage_rec.member_index[j] = (int)FIELD(ESTIMATOR_STG_MEMBER0, INDEX, d);
      M->est_stage_rec.member_valid[j] = (int)FIELD(ESTIMATOR_STG_MEMBER0, VALID, d);
    }
  } else if (r == REGION(BOOK)) {
    c = contract_block(off, REG(BOOK_C0_INST_ID), REG(BOOK_C1_INST_ID), &rel);
    if (c < 0 || c >= M->num_contracts)
      return;
    if (rel == REG(BOOK_C0_INST_ID)) {
      M->ct_id[c] = d;
    } else if (rel == REG(BOOK_C0_VALID)) {
      M->ct_valid[c] = (int)FIELD(BOOK_C0_VALID, VALID, d);
    } else if (rel == REG(BOOK_C0_CLEAR) && FIELD(BOOK_C0_CLEAR, CLEAR, d)) {
      memset(&M->book[c], 0, sizeof(book_t));
      M->book_seq[c][0].known = M->book_seq[c][1].known = 0;
      dec_touch(x);
      decision_cleared |= 1 << c;
    }
  } else if (r == REGION(KALMAN)) {
    kal_host_write(a, off, d);
  } else if (r == REGION(DECISION)) {
    reg_decision(off, d);
  } else if (r == REGION(RISK)) {
    reg_risk(off, d, x);
  } else if (r == REGION(ORDER_TX)) {
    if (w->instance < NUM_SESSIONS)
      reg_order_tx(&txs[w->instance], off, d, a);
  } else if (r == REGION(EVENT_LOG)) {
    if (off == REG(EVENT_LOG_CONTROL))
      stream_enable_write(x, (int)FIELD(EVENT_LOG_CONTROL, STREAM_ENABLE, d));
  }
}

/* index tables read in stage 2 by the operation that entered a lane in cycle e */
static int64_t read_cycle[NUM_CASH][ENTRY_RING];
static int read_mask[NUM_CASH][ENTRY_RING];
static int64_t weight_buffer_entry[NUM_CASH] = {-100, -100};
static int weight_buffer_index[NUM_CASH];

static void lane_reads(int lane, int64_t e, int slot)
{
  const slot_rec_t *r = &M->slot_rec[lane][slot & 0xFFF];
  int mask = 0;
  for (int j = 0; j < 4; j++)
    if (r->member_valid[j])
      mask |= 1 << r->member_index[j];
  read_cycle[lane][e % ENTRY_RING] = e;
  read_mask[lane][e % ENTRY_RING] = mask;
}

static void reset_lane_reads(void)
{
  for (int l = 0; l < NUM_CASH; l++) {
    for (int i = 0; i < ENTRY_RING; i++)
      read_cycle[l][i] = -1;
    weight_buffer_entry[l] = -100;
  }
}

static int lane_read_mask(int lane, int64_t e)
{
  if (e < 0)
    return 0;
  return read_cycle[lane][e % ENTRY_RING] == e ? read_mask[lane][e % ENTRY_RING] : 0;
}

/* a weight write may enter in c when the previous one left stage 3 and its buffer drained;
   the buffer is taken as empty from the cycle after the one that writes it to the table */
static int weight_write_free(int lane, int64_t c)
{
  int64_t e = weight_buffer_entry[lane];
  if (e < 0)
    return 1;
  if (c < e + 4)
    return 0;
  for (int64_t x = e + 4; x < c; x++)
    if (!(lane_read_mask(lane, x - 2) >> weight_buffer_index[lane] & 1))
      return 1;
  return 0;
}

/* estimator operation entry: no feed update in the entry cycle */
static void lane_retry(lane_op_t *op, int64_t c)
{
  int l = op->lane;
  if (feed_entered(l, c) || (op->op == 1 && !weight_write_free(l, c))) {
    ev_push(c + 1, PRIO_LANE, EVT_LANE_RETRY, 0, 0, 0, 0, op);
    return;
  }
  if (op->op == 1) {
    weight_buffer_entry[l] = c;
    weight_buffer_index[l] = op->index;
  }
  /* record writes and epoch increments read no weight table */
  if (op->op == 0 || op->op == 1 || op->op == 4)
    lane_reads(l, c, op->slot);
  M->last_host_entry = c;
  if (op->op == 4) {
    free(op);
    return;
  }
  ev_push(c + 8, PRIO_LANE, EVT_LANE_OP, 0, 0, c, 0, op);
}

static void est_wait(lane_op_t *op, int64_t q, int64_t c)
{
  int64_t a = q + 1;
  if (a < M->last_host_entry + 7)
    a = M->last_host_entry + 7;
  if (c < a) {
    ev_push(a, PRIO_LANE, EVT_EST_WAIT, 0, 0, q, 0, op);
    return;
  }
  if (op->op == 5) {
    ev_push(a + 2, PRIO_HOST, EVT_SWAP, op->mask, 0, 0, 0, NULL);
  }
  free(op);
}

/* a bucket command lands in the first cycle whose previous cycle had no looked-up record */
static int64_t last_lookup[NUM_CASH][ENTRY_RING];

static void bucket_wait(int lane, int64_t q, uint32_t data, int64_t c, int write)
{
  int busy = 0;
  for (int i = 0; i < ENTRY_RING; i++)
    if (last_lookup[lane][i] == c - 1)
      busy = 1;
  if (busy) {
    ev_push(c + 1, PRIO_TABLE, EVT_BUCKET_WAIT, lane | write << 4, 0, q, data, NULL);
    return;
  }
  if (write) {
    int bank = (int)(data >> 16 & 1), bucket = (int)(data & 0x3FF);
    for (int w = 0; w < NUM_WAYS; w++)
      M->bucket[lane][bank][bucket][w] = M->way_stage[lane][w];
  } else {
    int bank = (int)(data >> 16 & 1), bucket = (int)(data & 0x3FF);
    for (int w = 0; w < NUM_WAYS; w++)
      M->way_stage[lane][w] = M->bucket[lane][bank][bucket][w];
  }
}

void back_event(event_t *ev)
{
  int64_t x = ev->cycle;
  switch (ev->type) {
  case EVT_FAULT:
    fault_event(ev->a, ev->b, x);
    break;
  case EVT_FILL_BLOCK:
    back_fill_block(ev->a, ev->b, (int)ev->c);
    break;
  case EVT_FAULT_CLEAR: {
    int c = (int)(ev->d & 0xF), count = (int)(ev->d >> 8 & 0xFF);
    fault_t *f = &faults[ev->a][c];
    /* a fault event in the acknowledge cycle keeps the fault, and no clear acts while the link is down */
    if (f->last_event == x || f->count != count || !front_link_up(ev->a, ev->c))
      model_note("fault clear of port %d channel %d refused (count %d, written %d)", ev->a, c,
                 f->count, count);
    else
      f->fault = 0;
    break;
  }
  case EVT_BOOK_CLEAR:
    for (int c = 0; c < MAX_CONTRACTS; c++)
      if (ev->a >> c & 1) {
        memset(&M->book[c], 0, sizeof(book_t));
        M->book_seq[c][0].known = M->book_seq[c][1].known = 0;
      }
    dec_touch(x);
    decision_cleared |= ev->a;
    break;
  case EVT_CASH_RECORD: {
    record_t *r = (record_t *)ev->ptr;
    last_lookup[r->port][x % ENTRY_RING] = x;
    lookup(r, x);
    break;
  }
  case EVT_LANE_OP:
    lane_apply((lane_op_t *)ev->ptr, x);
    free(ev->ptr);
    break;
  case EVT_LANE_RETRY:
    lane_retry((lane_op_t *)ev->ptr, x);
    break;
  case EVT_EST_WAIT:
    est_wait((lane_op_t *)ev->ptr, ev->c, x);
    break;
  case EVT_SWAP:
    for (int k = 0; k < M->num_indices; k++)
      if (ev->a >> k & 1)
        M->active[k] ^= 1;
    break;
  case EVT_BUCKET_WAIT:
    bucket_wait(ev->a & 0xF, ev->c, (uint32_t)ev->d, x, ev->a >> 4 & 1);
    break;
  case EVT_FUT_MATCH:
    book_match((record_t *)ev->ptr);
    break;
  case EVT_FUT_RECORD:
    book_record((record_t *)ev->ptr, x);
    break;
  case EVT_DECIDE:
    decide(x);
    break;
  case EVT_RISK:
    risk_request((order_req_t *)ev->ptr, ev->c);
    break;
  case EVT_REG:
    reg_apply((reg_write_t *)ev->ptr, x);
    free(ev->ptr);
    break;
  case EVT_RELEASE:
    if (ev->b)
      tx_release(ev->a, x);
    else
      release_entry(ev->a, ev->b, x);
    break;
  case EVT_SENT:
    M->entry_intx &= ~(1ull << ev->a);
    if ((M->entry_open >> ev->a & 1) && M->entry_orphan[ev->a] && !M->entry_orphan_counted[ev->a]) {
      fo_count(M->entry_session[ev->a], FO_CNT_ORPHANED, x + 3);
      M->entry_orphan_counted[ev->a] = 1;
    }
    break;
  case EVT_TX_ARRIVE:
    tx_arrive(&txs[ev->b & 1], ev->a, ev->c);
    break;
  case EVT_FO_FAIL:
  case EVT_FO_CMD:
  case EVT_FO_ENABLE:
  case EVT_FO_STEP:
    fo_event(ev);
    break;
  case EVT_RESP_JUDGE:
  case EVT_RESP_TOTALS:
    resp_event(ev);
    break;
  case EVT_KILL_LOG:
    /* the kill alert is on its own input in w + 2, whatever the refusals of that cycle */
    log_event(x, EV_KILL, EV_SRC_RISK_ALERT, 0);
    break;
  case EVT_TX_START:
    tx_start(&txs[ev->b & 1], x);
    break;
  case EVT_TX_CHECK:
    tx_check(&txs[ev->b & 1], ev->c, x);
    break;
  case EVT_TX_END:
    tx_end(&txs[ev->b & 1], (int64_t)ev->d, ev->a, ev->c);
    break;
  case EVT_KILL:
    /* kill_i in cycle x marks the queued orders of both ports, which leave oldest first from x + 1 */
    for (int k = 0; k < NUM_SESSIONS; k++)
      tx_kill(&txs[k], x);
    break;
  case EVT_HOST_TRY:
  case EVT_HOST_END:
    host_event(ev);
    break;
  case EVT_PURGE_LEAVE:
    tx_purge_leave(&txs[ev->b & 1], x);
    break;
  default:
    break;
  }
}

/* fault state as the host reads it, for cross-checks and clears */
static int locked_lpt_model_fault_count(long long now, int port, int channel)
{
  if (!M || port < 0 || port >= NUM_PORTS || channel < 0 || channel >= NUM_CHANNELS)
    return 0;
  lpt_model_advance(now);
  return faults[port][channel].count;
}

static int locked_lpt_model_fault(long long now, int port, int channel)
{
  if (!M || port < 0 || port >= NUM_PORTS || channel < 0 || channel >= NUM_CHANNELS)
    return 0;
  lpt_model_advance(now);
  return faults[port][channel].fault;
}

/* orders waiting in the transmitter queue, as STATUS.queue_count shows them */
static int locked_lpt_model_tx_queue_count(long long now)
{
  if (!M)
    return 0;
  lpt_model_advance(now);
  return txs[0].queue_len;
}

/* the queue count of either transmitter */
int lpt_model_tx_queue_count_of(long long now, int session)
{
  int result = 0;
  model_lock();
  if (M && session >= 0 && session < NUM_SESSIONS) {
    lpt_model_advance(now);
    result = txs[session].queue_len;
  }
  model_unlock();
  return result;
}

/* entry points, one caller at a time */
int lpt_model_fault_count(long long now, int port, int channel)
{
  int result;
  model_lock();
  result = locked_lpt_model_fault_count(now, port, channel);
  model_unlock();
  return result;
}

int lpt_model_fault(long long now, int port, int channel)
{
  int result;
  model_lock();
  result = locked_lpt_model_fault(now, port, channel);
  model_unlock();
  return result;
}

int lpt_model_tx_queue_count(long long now)
{
  int result;
  model_lock();
  result = locked_lpt_model_tx_queue_count(now);
  model_unlock();
  return result;
}

long long lpt_model_fill_counter(long long now, int id)
{
  long long value = 0;
  model_lock();
  if (M && id >= 0 && id < 8) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = id < 6 ? fill_counter_at(3, id, now) : fill_counter_at(4, id - 6, now);
  }
  model_unlock();
  return value;
}

long long lpt_model_price_row(long long now, int lane, int row, int which)
{
  long long value = 0;
  model_lock();
  if (M && lane >= 0 && lane < NUM_CASH && row >= 0 && row < MAX_INDICES * MAX_CONSTITUENTS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = which == 0 ? M->price[lane][row] : which == 1 ? (long long)M->row_seq[lane][row] : M->row_load_count[lane][row];
  }
  model_unlock();
  return value;
}

long long lpt_model_book_side(long long now, int contract, int side, int which)
{
  long long value = 0;
  model_lock();
  if (M && contract >= 0 && contract < MAX_CONTRACTS && side >= 0 && side <= 1) {
    const book_t *b = &M->book[contract];
    const book_seq_t *q = &M->book_seq[contract][side];
    if (now > M->input_cycle)
      lpt_model_advance(now);
    switch (which) {
    case 0: value = side ? b->ask_px : b->bid_px; break;
    case 1: value = side ? b->ask_sz : b->bid_sz; break;
    case 2: value = (long long)q->seq; break;
    case 3: value = q->load_count; break;
    case 4: value = q->known; break;
    default: break;
    }
  }
  model_unlock();
  return value;
}
