#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

/* pending front-end register changes, by the mac cycle they apply from */
enum front_change_kind { CHANGE_MAX_LEN, CHANGE_GROUP_LO, CHANGE_GROUP_HI, CHANGE_GROUP_MATCH, CHANGE_HIBER_TIMER };

typedef struct {
  int64_t m;
  int port;
  int kind;
  int index;
  uint32_t value;
} front_change_t;

#define MAX_FCHANGES 4096
/* frame length in bytes at or below which a frame has not claimed its id */
#define CLAIM_LENGTH 40
static front_change_t front_changes[MAX_FCHANGES];
static int front_change_len;

/* decoder table operation that waits for an idle decoder */
enum dec_op { DECODER_TMPL_CMD, DECODER_TYPE, DECODER_SEQ_CMD };

typedef struct {
  int port;
  int op;
  int index;
  uint32_t value;
  int64_t q;
  uint64_t seq;
  template_t staging;
} decoder_wait_t;

#define MAX_DWAIT 256
static decoder_wait_t decoder_wait[MAX_DWAIT];
static int decoder_wait_len;
static int64_t decoder_applied[NUM_LINKS];

/* record waiting for its cycle to be final */
typedef struct {
  record_t rec;
  int msg_index;
  int64_t packet;
} qrec_t;

/* per-port extra state kept here */
typedef struct {
  /* presented blocks by cycle, two deep */
  int pres_valid[4];
  int pres_sh[4];
  uint64_t pres_payload[4];
  int pres_deliver[4];
  int64_t pres_cycle[4];
  int64_t no_test_until;
  uint64_t descrambler;

  /* group table */
  uint64_t group_addr[NUM_GROUPS];
  int group_port[NUM_GROUPS];
  int group_channel[NUM_GROUPS];
  int group_line[NUM_GROUPS];
  int group_valid[NUM_GROUPS];

  /* current frame */
  int nbeats;
  int eof_beat;
  int keep_zero_eof;

  /* parser */
  int parse_state; /* 0 undecided, 1 accepted, 2 dropped, 3 short */
  int pay_start;
  int last_pay;
  int64_t pay_first_cycle;

  /* decoder packet */
  int packet_active;
  int64_t packet_id;
  int packet_hdr;
  uint64_t packet_s;
  uint64_t packet_e;
  int packet_n;
  uint64_t packet_k;
  int packet_ended;
  int packet_paylen;
  int64_t packet_end_cycle;
  int packet_mal;
  int packet_mal_m;
  int packet_mal_cause;
  int64_t packet_mal_cycle;
  int packet_msg;
  int packet_pos;
  int packet_channel;
  int packet_line;
  uint64_t packet_f0;
  uint64_t packet_f1;
  int packet_fill;
  int packet_skipped;
  int packet_delivered;
  int packet_fid;
  int64_t packet_frame;
  tod_t packet_stamp;
  int pending_count;
  record_t pending_rec[8];
  int pending_beat[8];
  int pending_index[8];
  int packet_pend_done;
  int last_pay_rel;

  /* the last counted message, held until no finding can take it back */
  int count_index;
  int count_pending;
  int count_id;
  int64_t count_cycle;

  /* held capture */
  int capture_active;
  int capture_channel;
  int64_t capture_frame;
  int64_t capture_e4;
  uint64_t capture_value;
  int capture_fid;
  int capture_line;
  int capture_skipped;

  /* a held capture that the next packet's capture, in cycle displaced_until, applies as bad unless its verdict
     comes by then */
  int displaced_active;
  int displaced_channel;
  int64_t displaced_frame;
  int64_t displaced_e4;
  uint64_t displaced_value;
  int displaced_fid;
  int displaced_line;
  int displaced_skipped;
  int64_t displaced_until;

  /* decoder open-packet window for table writes */
  int64_t open_from;
  int64_t open_until;
  int open_unknown;
  int64_t last_pay_beat_cycle;

  /* queued records */
  qrec_t queue[64];
  int queued;

  /* decoder events by cycle */
  int64_t event_cycle[64];
  int event_prio[64];
  uint64_t event_data[64];
  int event_code[64];
  int event_count;

  int64_t frames_started;
  int claimed;

  /* session segment of port 2 waiting for its tcp checksum */
  int tcp_check;
  int tcp_last;
  int tcp_start;
  int tcp_length;
  int64_t tcp_decision;
  uint32_t tcp_pseudo;
  /* frame bytes of the payload that the parser passes to the decoder, from -1 for none */
  int tcp_pay_from;
  int tcp_pay_to;
  int link_was_up;
  int64_t link_cycle[16];
  int link_state[16];

  /* a gap whose outcome waits for the fault bit of its compare cycle h + 2 */
  int gap_pending;
  int gap_channel;
  int gap_line;
  int gap_long;
  int64_t gap_h;
  uint64_t gap_lo;
  uint64_t gap_hi;
  uint64_t gap_tag;
  uint64_t gap_s;
  uint32_t gap_window;

  /* capture of a fill packet, which moves lo at e + 4 */
  int fillcap_active;
  int fillcap_channel;
  int fillcap_line;
  int fillcap_fid;
  int64_t fillcap_e4;
  uint64_t fillcap_lo;
} fport_t;

/* fill range of a channel; the range is open in cycles opened to expires - 1 unless it closes before */
typedef struct {
  int open;
  int line;
  uint64_t lo;
  uint64_t hi;
  int64_t opened;
  int64_t expires;
} fill_t;

#define FILL_HISTORY 16
typedef struct {
  int64_t from;
  fill_t state;
} fill_hist_t;

typedef struct {
  int64_t from;
  uint32_t value;
} timed_t;

static fill_t fills[NUM_LINKS][NUM_CHANNELS];
static fill_hist_t fill_hist[NUM_LINKS][NUM_CHANNELS][FILL_HISTORY];
static int fill_hist_len[NUM_LINKS][NUM_CHANNELS];
static timed_t window_hist[NUM_LINKS][FILL_HISTORY];
static int window_len[NUM_LINKS];
static timed_t load_hist[NUM_LINKS][NUM_CHANNELS][FILL_HISTORY];
static int load_len[NUM_LINKS][NUM_CHANNELS];

/* speculative copy by the cycle from which each write holds */
typedef struct {
  int64_t from;
  uint64_t value;
  int restore;
} spec_t;

static spec_t spec_hist[NUM_LINKS][NUM_CHANNELS][FILL_HISTORY];
static int spec_len[NUM_LINKS][NUM_CHANNELS];

static fport_t front[NUM_LINKS];
/* id of the next frame per port whose done the testbench removes from the broadcast, plus one */
static int drop_done[NUM_LINKS];

static uint64_t rd_le(const uint8_t *p, int n)
{
  uint64_t v = 0;
  for (int i = n - 1; i >= 0; i--)
    v = v << 8 | p[i];
  return v;
}

static int rd_be16(const uint8_t *p)
{
  return p[0] << 8 | p[1];
}

void front_reset(void)
{
  memset(front, 0, sizeof front);
  memset(fills, 0, sizeof fills);
  memset(fill_hist, 0, sizeof fill_hist);
  memset(fill_hist_len, 0, sizeof fill_hist_len);
  memset(window_hist, 0, sizeof window_hist);
  memset(window_len, 0, sizeof window_len);
  memset(load_hist, 0, sizeof load_hist);
  memset(load_len, 0, sizeof load_len);
  memset(spec_hist, 0, sizeof spec_hist);
  memset(spec_len, 0, sizeof spec_len);
  memset(drop_done, 0, sizeof drop_done);
  front_change_len = 0;
  decoder_wait_len = 0;
  for (int p = 0; p < NUM_LINKS; p++)
    decoder_applied[p] = -1;
  for (int p = 0; p < NUM_LINKS; p++) {
    port_t *pt = &M->port[p];
    memset(pt, 0, sizeof *pt);
    pt->port = p;
    pt->known = M->reset_cycle - 1;
    pt->max_len = 1522;
    pt->hiber_timer = 781250;
    for (int i = 0; i < FRAME_RING; i++)
      pt->ring[i].number = -1;
    front[p].open_until = -1;
    front[p].no_test_until = -1;
    front[p].descrambler = (1ull << 58) - 1;
    front[p].link_was_up = 1;
    for (int i = 0; i < 16; i++)
      front[p].link_cycle[i] = -1;
  }
}

/* frame records */
static frame_rec_t *frame_rec(int p, int64_t number)
{
  frame_rec_t *r = &M->port[p].ring[number % FRAME_RING];
  return r->number == number ? r : NULL;
}

const frame_rec_t *front_frame(int p, int64_t number)
{
  return number >= 0 ? frame_rec(p, number) : NULL;
}

/* the frame whose start broadcast last named id before cycle x, or -1 */
int64_t front_frame_owner(int p, int id, int64_t x)
{
  for (int64_t n = M->port[p].frame_number; n >= 0 && n > M->port[p].frame_number - 48; n--) {
    const frame_rec_t *r = frame_rec(p, n);
    if (r && r->id == id && r->start_cycle >= 0 && r->start_cycle < x)
      return n;
  }
  return -1;
}

/* the next frame with the id of frame `number` once its start is known, or NULL. Unclaimed frames hand their id
   on, so the next one need not be 16 frames later. */
const frame_rec_t *front_frame_reuse(int p, int64_t number)
{
  const frame_rec_t *r = frame_rec(p, number);
  if (!r)
    return NULL;
  for (int64_t n = number + 1; n <= M->port[p].frame_number; n++) {
    const frame_rec_t *next = frame_rec(p, n);
    if (next && next->id == r->id)
      return next->start_cycle >= 0 ? next : NULL;
  }
  return NULL;
}

/* the verdict a holder of frame `frame` captured in cycle `capture` learns, and when */
int front_holder_verdict(int p, int64_t frame, int64_t capture, int64_t *cycle, int *good)
{
  frame_rec_t *r = frame_rec(p, frame);
  /* a reusing frame counts from its start broadcast, which its first beat gives */
  const frame_rec_t *reuse = front_frame_reuse(p, frame);
  int closed;
  if (!r) {
    model_error("port %d frame %lld no longer held", p, (long long)frame);
    *cycle = capture;
    *good = 0;
    return 1;
  }
  /* a capture after the frame's own done reads it in the scoreboard, which no removal from the broadcast reaches */
  if (r->closed && (r->done_dropped || r->late) && r->sb_cycle <= capture &&
      !(reuse && reuse->start_cycle < capture)) {
    *cycle = r->sb_cycle - 1;
    *good = r->good;
    return 1;
  }
  /* a frame whose done was removed is resolved only by the reuse of its id */
  closed = r->closed && !r->done_dropped;
  /* an id reuse before the verdict resolves the holder as bad */
  if (reuse && reuse->start_cycle <= capture && (!closed || reuse->start_cycle < r->verdict_cycle)) {
    if (reuse->start_cycle < capture)
      model_note("port %d frame id %d reused before a capture", p, r->id);
    *cycle = capture;
    *good = 0;
    return 1;
  }
  if (closed) {
    if (reuse && reuse->start_cycle > capture && reuse->start_cycle < r->verdict_cycle) {
      *cycle = reuse->start_cycle;
      *good = 0;
      return 1;
    }
    *cycle = r->verdict_cycle;
    *good = r->good && !r->late;
    return 1;
  }
  if (r->done_dropped && reuse) {
    *cycle = reuse->start_cycle;
    *good = 0;
    return 1;
  }
  return 0;
}

/* the done of the next frame of port p that closes with this id never reaches the broadcast */
void front_drop_done(int p, int id)
{
  drop_done[p] = (id & 0xF) + 1;
}

/* the removed done of the last frame of port p with this id comes back to the broadcast in cycle x */
void front_late_done(int p, int id, int64_t x)
{
  port_t *pt = &M->port[p];
  for (int64_t n = pt->frame_number; n >= 0 && n > pt->frame_number - FRAME_RING; n--) {
    frame_rec_t *r = frame_rec(p, n);
    if (!r || r->id != (id & 0xF))
      continue;
    if (!r->closed || !r->done_dropped || x < r->verdict_cycle)
      model_error("port %d frame id %d has no removed done to place in cycle %lld", p, id, (long long)x);
    r->done_dropped = 0;
    r->late = 1;
    r->verdict_cycle = x;
    return;
  }
  model_error("port %d frame id %d not held", p, id);
}

int64_t front_done_cycle(int p, int id)
{
  port_t *pt = &M->port[p];
  for (int64_t n = pt->frame_number; n >= 0 && n > pt->frame_number - FRAME_RING; n--) {
    frame_rec_t *r = frame_rec(p, n);
    if (r && r->id == (id & 0xF))
      return r->closed ? r->verdict_cycle : -1;
  }
  return -1;
}

static void port_count(int p, int id, int64_t from)
{
  if (p == FUT_PORT || p == ORDER_PORT1)
    session_port_count_of(p == ORDER_PORT1, id, from);
}

/* the frame is classified by the beat just in, and its counter moves at the edge that ends that beat's cycle */
static void classify(int p, int state, int id)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  f->parse_state = state;
  if (state == 2)
    pt->count_hdr_drops++;
  if (id)
    port_count(p, id, pt->beat_cycle[f->nbeats - 1]);
}

/* a message is counted in cycle n + 4 of its type byte unless a finding at it or before it came by n + 1 */
static void message_count_flush(int p)
{
  fport_t *f = &front[p];
  if (!f->count_pending)
    return;
  f->count_pending = 0;
  if (f->packet_mal && f->packet_mal_m <= f->count_index && f->packet_mal_cycle <= f->count_cycle + 1)
    return;
  port_count(p, f->count_id, f->count_cycle + 4);
}

/* decoder events, one per cycle, by priority */
static void dec_event(int p, int64_t cycle, int prio, int code, uint64_t data)
{
  fport_t *f = &front[p];
  for (int i = 0; i < f->event_count; i++) {
    if (f->event_cycle[i] == cycle) {
      port_count(p, PORT_EVENT_DROPS, cycle + 1);
      if (prio < f->event_prio[i]) {
        f->event_prio[i] = prio;
        f->event_code[i] = code;
        f->event_data[i] = data;
      }
      return;
    }
  }
  if (f->event_count == 64) {
    model_error("decoder event buffer full on port %d", p);
    return;
  }
  f->event_cycle[f->event_count] = cycle;
  f->event_prio[f->event_count] = prio;
  f->event_code[f->event_count] = code;
  f->event_data[f->event_count] = data;
  f->event_count++;
}

/* an event of the response stream, which meets the packet events of its cycle by the same priority */
void front_decoder_event(int p, int64_t cycle, int code, uint64_t data)
{
  dec_event(p, cycle, code == EV_SEQ_GAP ? 0 : code == EV_MALFORMED ? 1 : 2, code, data);
}

static void dec_event_flush(int p, int64_t upto)
{
  fport_t *f = &front[p];
  int j = 0;
  for (int i = 0; i < f->event_count; i++) {
    if (f->event_cycle[i] <= upto) {
      log_event(f->event_cycle[i], f->event_code[i], p == ORDER_PORT1 ? EV_SRC_RESP_DECODER : EV_SRC_DECODER + p,
                f->event_data[i]);
    } else {
      f->event_cycle[j] = f->event_cycle[i];
      f->event_prio[j] = f->event_prio[i];
      f->event_code[j] = f->event_code[i];
      f->event_data[j] = f->event_data[i];
      j++;
    }
  }
  f->event_count = j;
}

static void fault(int p, int channel_mask, int64_t cycle)
{
  ev_push(cycle, PRIO_FAULT, EVT_FAULT, p, channel_mask, 0, 0, NULL);
}

/* The speculative copy in cycle x. A verdict can be applied before its cycle, so its restore is placed by the cycle
   it holds from, and a restore wins over a capture's write that holds from the same cycle. */
static uint64_t spec_at(int p, int c, int64_t x)
{
  const spec_t *best = NULL;
  for (int i = 0; i < spec_len[p][c] && i < FILL_HISTORY; i++) {
    const spec_t *h = &spec_hist[p][c][i];
    if (h->from > x)
      continue;
    if (!best || h->from > best->from || (h->from == best->from && h->restore >= best->restore))
      best = h;
  }
  return best ? best->value : 0;
}

static void spec_set(int p, int c, int64_t from, uint64_t value, int restore)
{
  spec_t *h = &spec_hist[p][c][spec_len[p][c] % FILL_HISTORY];
  h->from = from;
  h->value = value;
  h->restore = restore;
  spec_len[p][c]++;
  if (spec_len[p][c] >= 2 * FILL_HISTORY)
    spec_len[p][c] -= FILL_HISTORY;
  M->port[p].chan[c].speculative = spec_at(p, c, INT64_MAX);
}

/* value of a register history in cycle x */
static uint32_t timed_at(const timed_t *h, int len, int64_t x)
{
  int64_t best = -1;
  uint32_t value = 0;
  for (int i = 0; i < len && i < FILL_HISTORY; i++)
    if (h[i].from <= x && h[i].from >= best) {
      best = h[i].from;
      value = h[i].value;
    }
  return value;
}

static void timed_set(timed_t *h, int *len, int64_t from, uint32_t value)
{
  h[*len % FILL_HISTORY].from = from;
  h[*len % FILL_HISTORY].value = value;
  (*len)++;
  /* keep the ring indexable as a whole once it wraps */
  if (*len >= 2 * FILL_HISTORY)
    *len -= FILL_HISTORY;
}

static uint32_t window_at(int p, int64_t x)
{
  return timed_at(window_hist[p], window_len[p], x);
}

static int load_count_at(int p, int c, int64_t x)
{
  return (int)timed_at(load_hist[p][c], load_len[p][c], x);
}

/* the state of a channel's range from cycle `from` on, for the host's reads */
static void fill_note(int p, int c, int64_t from)
{
  fill_hist_t *h = &fill_hist[p][c][fill_hist_len[p][c] % FILL_HISTORY];
  h->from = from;
  h->state = fills[p][c];
  fill_hist_len[p][c]++;
  if (fill_hist_len[p][c] >= 2 * FILL_HISTORY)
    fill_hist_len[p][c] -= FILL_HISTORY;
}

static const fill_t *fill_state_at(int p, int c, int64_t x)
{
  static const fill_t none = {0, 0, 0, 0, 0, 0};
  const fill_t *best = &none;
  int64_t best_from = -1;
  for (int i = 0; i < fill_hist_len[p][c] && i < FILL_HISTORY; i++) {
    const fill_hist_t *h = &fill_hist[p][c][i];
    if (h->from <= x && h->from >= best_from) {
      best_from = h->from;
      best = &h->state;
    }
  }
  return best;
}

static void gap_settle(int p, int64_t n);

/* a gap still waiting on the channel settles before its range is asked about */
static void gap_due(int p, int c, int64_t x)
{
  const fport_t *f = &front[p];
  if (f->gap_pending && f->gap_channel == c && x >= f->gap_h + 3)
    gap_settle(p, INT64_MAX);
}

static int fill_open_at(int p, int c, int64_t x)
{
  const fill_t *fl = &fills[p][c];
  gap_due(p, c, x);
  return fl->open && fl->opened <= x && x < fl->expires;
}

static void dec_event(int p, int64_t cycle, int prio, int code, uint64_t data);

/* the range is closed on the pins from cycle x, which lifts its block unless a fault holds it */
static void fill_close(int p, int c, int64_t x)
{
  fills[p][c].open = 0;
  fill_note(p, c, x);
  ev_push(x, PRIO_FAULT, EVT_FILL_BLOCK, p, c, 0, 0, NULL);
}

/* A deadline that passes in the cycle of another fault of its channel is an event of that cycle too, which the
   event order sends or drops. */
static void deadline_meets(int p, int c, int64_t x)
{
  fill_t *fl = &fills[p][c];
  if (fl->open && fl->expires == x)
    dec_event(p, x, 5, EV_RANGE_FAULT,
              (uint64_t)c | 1u << 8 | (uint64_t)fl->line << 12 | ((fl->hi - fl->lo + 1) & 0xFFFF) << 16);
}

/* a fault that closes the channel's range, with EvRangeFault in place of the fault's own event */
static void range_fault(int p, int c, int64_t x, int cause, int fid, int prio)
{
  fill_t *fl = &fills[p][c];
  uint64_t length = fl->open ? fl->hi - fl->lo + 1 : 0;
  if (cause != 1)
    deadline_meets(p, c, x);
  fault(p, 1 << c, x);
  dec_event(p, x, prio, EV_RANGE_FAULT,
            (uint64_t)c | (uint64_t)(fid & 0xF) << 4 | (uint64_t)cause << 8 | (uint64_t)fl->line << 12 |
                (length & 0xFFFF) << 16);
  if (fl->open)
    fill_close(p, c, x);
}

/* a range still open in cycle x whose deadline has passed faulted at its deadline */
static void fill_expire(int p, int c, int64_t x)
{
  fill_t *fl = &fills[p][c];
  gap_due(p, c, x);
  if (fl->open && fl->expires <= x)
    range_fault(p, c, fl->expires, 1, 0, 5);
}

/* a fill record leaves only while its range is still open in the cycle before it */
static int fill_leaves(int p, const record_t *r)
{
  const fill_t *fl;
  if (!r->fill)
    return 1;
  fill_expire(p, r->channel, r->t - 1);
  fl = fill_state_at(p, r->channel, r->t - 1);
  return fl->open && fl->opened <= r->t - 1 && r->t - 1 < fl->expires;
}

/* queued records leave once no later finding can drop them */
static void flush_records(int p, int64_t upto, int all)
{
  fport_t *f = &front[p];
  int j = 0;
  for (int i = 0; i < f->queued; i++) {
    qrec_t *q = &f->queue[i];
    if (all || q->rec.t <= upto) {
      int drop = 0;
      /* a record leaves in the finding cycle, later ones of messages from m on are dropped */
      if (q->packet == f->packet_id && f->packet_mal && f->packet_mal_m <= q->msg_index &&
          f->packet_mal_cycle < q->rec.t)
        drop = 1;
      if (!fill_leaves(p, &q->rec))
        drop = 1;
      model_note("port %d record kind %d price %d at %lld%s", p, q->rec.kind, q->rec.price,
                 (long long)q->rec.t, drop ? " dropped" : "");
      if (!drop && M->rec_log_on) {
        q->rec.load_count = load_count_at(p, q->rec.channel, q->rec.t);
        if (M->rec_log_len == M->rec_log_cap) {
          M->rec_log_cap = M->rec_log_cap ? 2 * M->rec_log_cap : 256;
          M->rec_log = (record_t *)realloc(M->rec_log, sizeof(record_t) * (size_t)M->rec_log_cap);
        }
        M->rec_log[M->rec_log_len++] = q->rec;
      }
      if (!drop) {
        record_t *r = (record_t *)malloc(sizeof(record_t));
        q->rec.load_count = load_count_at(p, q->rec.channel, q->rec.t);
        *r = q->rec;
        if (q->packet == f->packet_id)
          f->packet_delivered = 1;
        if (r->fill)
          fill_count(p, r->line * 5 + 3, r->t + 1);
        M->port[p].count_records++;
        port_count(p, PORT_RECORDS, r->t + 1);
        if (r->kind == KIND_CASH)
          ev_push(r->t, PRIO_LOOKUP, EVT_CASH_RECORD, p, 0, 0, 0, r);
        else
          ev_push(r->t, PRIO_LOOKUP, EVT_FUT_MATCH, p, 0, 0, 0, r);
      }
    } else {
      f->queue[j++] = *q;
    }
  }
  f->queued = j;
}

/* malformed finding of the open packet, the first in cycle order wins */
static void finding(int p, int64_t cycle, int m, int cause)
{
  fport_t *f = &front[p];
  if (f->packet_mal) {
    if (cycle > f->packet_mal_cycle)
      return;
    if (cycle == f->packet_mal_cycle &&
        (m > f->packet_mal_m || (m == f->packet_mal_m && cause >= f->packet_mal_cause)))
      return;
  }
  f->packet_mal = 1;
  f->packet_mal_cycle = cycle;
  f->packet_mal_m = m;
  f->packet_mal_cause = cause;
  front_verdict_flag(p, f->packet_frame, cycle + DECODER_FLAG_DELAY);
}

static int64_t byte_cycle(int p, int payload_byte)
{
  fport_t *f = &front[p];
  int b = (f->pay_start + payload_byte) / 8;
  return M->port[p].beat_cycle[b];
}

/* queue a record once its cycle is known */
static void queue_record(int p, const record_t *r, int msg_index)
{
  fport_t *f = &front[p];
  if (f->queued == 64) {
    model_error("record queue full on port %d", p);
    return;
  }
  f->queue[f->queued].rec = *r;
  f->queue[f->queued].msg_index = msg_index;
  f->queue[f->queued].packet = f->packet_id;
  f->queued++;
}

/* pending price records whose trigger beat `bi` has arrived */
static void price_trigger(int p, int bi, int64_t cycle)
{
  fport_t *f = &front[p];
  int j = 0;
  for (int i = 0; i < f->pending_count; i++) {
    if (f->pending_beat[i] < bi) {
      f->pending_rec[i].t = cycle + 2;
      queue_record(p, &f->pending_rec[i], f->pending_index[i]);
    } else {
      f->pending_rec[j] = f->pending_rec[i];
      f->pending_beat[j] = f->pending_beat[i];
      f->pending_index[j] = f->pending_index[i];
      j++;
    }
  }
  f->pending_count = j;
}

/* sequence case, fill indices and range changes of a packet whose header is in */
static void classify_packet(int p)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  int c = f->packet_channel;
  int line = f->packet_line;
  fill_t *fl = &fills[p][c];
  uint64_t s = f->packet_s, e = f->packet_e, n = (uint64_t)f->packet_n;
  int gap = seq_after(s, e);
  int duplicate = s != e && !gap && e - s >= n;
  int64_t h = byte_cycle(p, 9);
  uint64_t tag = (uint64_t)c | (uint64_t)(f->packet_fid & 0xF) << 4;
  const fill_t *hist;
  uint32_t window;

  /* The range and the window as they stand in cycle h + 2. A held capture's verdict can be known, and its close
     applied, before that cycle, so a fill reads the range from the history. */
  fill_expire(p, c, h + 2);
  hist = fill_state_at(p, c, h + 2);
  window = window_at(p, h + 2);
  f->packet_f0 = 0;
  f->packet_f1 = 0;
  f->packet_fill = 0;

  if (s == e) {
    f->packet_k = 0;
  } else if (gap) {
    f->packet_k = 0;
    pt->count_gaps++;
    port_count(p, PORT_GAPS, h + 3);
  } else if (duplicate) {
    f->packet_k = n;
    pt->count_dups++;
  } else {
    f->packet_k = e - s;
  }

  if (gap) {
    if (fill_open_at(p, c, h + 2)) {
      range_fault(p, c, h + 3, 2, f->packet_fid, 0);
    } else {
      f->gap_pending = 1;
      f->gap_channel = c;
      f->gap_line = line;
      f->gap_long = s - e > 65535;
      f->gap_h = h;
      f->gap_lo = e;
      f->gap_hi = s - 1;
      f->gap_tag = tag;
      f->gap_s = f->packet_s;
      f->gap_window = window;
    }
  } else if (hist->open && hist->opened <= h + 2 && h + 2 < hist->expires && line != hist->line &&
             hist->lo - s < n) {
    uint64_t top = hist->hi + 1 - s;
    f->packet_fill = 1;
    f->packet_f0 = hist->lo - s;
    f->packet_f1 = top < n ? top : n;
  } else if (fill_open_at(p, c, h + 2) && line != fl->line && seq_after(s, fl->lo)) {
    range_fault(p, c, h + 3, 3, f->packet_fid, 0);
  }
  f->packet_skipped = duplicate && !f->packet_fill;
}

/* message i is decoded live at K and above, as a fill in [F0, F1), and skipped otherwise */
static int msg_decoded(const fport_t *f, uint64_t i)
{
  return i >= f->packet_k || (f->packet_f0 <= i && i < f->packet_f1);
}

static int msg_fill(const fport_t *f, uint64_t i)
{
  return i < f->packet_k && f->packet_f0 <= i && i < f->packet_f1;
}

/* A gap settles in the step of cycle h + 1, by when every fault and clear that reaches the pins by its compare
   cycle h + 2 is known. A finding of the packet in h + 1 has set the fault by then. A fault event of the channel in
   h + 2, such as a finding of the packet in that cycle, keeps the range shut without an event of its own. */
static void gap_settle(int p, int64_t n)
{
  fport_t *f = &front[p];
  int c = f->gap_channel;
  int64_t h = f->gap_h;
  fill_t *fl = &fills[p][c];
  int faulted;
  if (!f->gap_pending || n < h + 1)
    return;
  f->gap_pending = 0;
  faulted = back_channel_fault_at(p, c, h + 2) || (f->packet_mal && f->packet_mal_cycle <= h + 1);

  if (faulted || !f->gap_window) {
    fault(p, 1 << c, h + 3);
    dec_event(p, h + 3, 0, EV_SEQ_GAP, f->gap_tag | (f->gap_s & 0xFFFFFFFFFFull) << 8);
    return;
  }
  if (f->gap_long) {
    fault(p, 1 << c, h + 3);
    dec_event(p, h + 3, 0, EV_RANGE_FAULT, f->gap_tag | 4u << 8 | (uint64_t)f->gap_line << 12);
    return;
  }
  if ((f->packet_mal && f->packet_mal_cycle == h + 2) || back_channel_fault_at(p, c, h + 3))
    return;

  fl->open = 1;
  fl->line = f->gap_line;
  fl->lo = f->gap_lo;
  fl->hi = f->gap_hi;
  fl->opened = h + 3;
  fl->expires = h + 3 + f->gap_window;
  fill_note(p, c, h + 3);
  ev_push(h + 3, PRIO_FAULT, EVT_FILL_BLOCK, p, c, 1, 0, NULL);
  fill_count(p, f->gap_line * 5 + 2, h + 3);
  dec_event(p, h + 3, 0, EV_RANGE_OPEN, f->gap_tag | (f->gap_hi - f->gap_lo + 1) << 8 | (uint64_t)f->gap_line << 24);
}

/* decoder: consume the payload bytes available so far */
static void decode_step(int p)
{
  static const int width[NUM_FIELDS] = {4, 4, 4, 1, 8, 4};
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  int avail = f->packet_paylen;
  const uint8_t *pay = pt->buf + f->pay_start;

  if (!f->packet_active)
    return;

  if (!f->packet_hdr) {
    if (avail < 10) {
      if (f->packet_ended) {
        finding(p, f->packet_end_cycle + 1, 0, 3);
        f->packet_hdr = -1;
      }
      return;
    }
    f->packet_hdr = 1;
    f->packet_s = rd_le(pay, 8);
    f->packet_n = (int)rd_le(pay + 8, 2);
    classify_packet(p);
    f->packet_pos = 10;
    f->packet_msg = 0;
  }
  if (f->packet_hdr < 0)
    return;

  while (!f->packet_mal) {
    int j0 = f->packet_pos;
    int len, type, entry = -1;
    template_t *tp = NULL;

    if (j0 >= avail) {
      if (f->packet_ended && f->packet_msg < f->packet_n)
        finding(p, f->packet_end_cycle + 1, f->packet_msg, 4);
      return;
    }
    if (f->packet_msg == f->packet_n) {
      finding(p, byte_cycle(p, j0) + 1, f->packet_n, 4);
      return;
    }
    if (j0 + 3 > avail) {
      if (f->packet_ended) {
        if (j0 + 2 <= avail && (int)rd_le(pay + j0, 2) < 8)
          finding(p, byte_cycle(p, j0 + 1) + 1, f->packet_msg, 1);
        finding(p, f->packet_end_cycle + 1, f->packet_msg, 3);
      }
      return;
    }
    len = (int)rd_le(pay + j0, 2);
    type = pay[j0 + 2];
    if (len < 8) {
      finding(p, byte_cycle(p, j0 + 1) + 1, f->packet_msg, 1);
      return;
    }
    for (int i = 0; i < NUM_TEMPLATES; i++) {
      if (pt->type_valid[i] && pt->tmpl[i].valid && pt->type_value[i] == type) {
        entry = i;
        break;
      }
    }
    if (entry >= 0)
      tp = &pt->tmpl[entry];
    if (tp && len < tp->extent) {
      finding(p, byte_cycle(p, j0 + 2) + 1, f->packet_msg, 2);
      return;
    }
    if (f->count_index != f->packet_msg) {
      message_count_flush(p);
      f->count_pending = 1;
      f->count_index = f->packet_msg;
      f->count_cycle = byte_cycle(p, j0 + 2);
      f->count_id = !msg_decoded(f, (uint64_t)f->packet_msg) ? PORT_DUPLICATES : tp ? PORT_MESSAGES : PORT_TYPE_MISSES;
    }

    /* a decoded cash or futures message waits for its key fields */
    if (tp && msg_decoded(f, (uint64_t)f->packet_msg) && (tp->kind == KIND_CASH || tp->kind == KIND_FUTURES) &&
        f->packet_pend_done != f->packet_msg) {
      int price_last = j0 + tp->offset[FLD_PRICE] + 3;
      int key_last = price_last;
      for (int k = 0; k < NUM_FIELDS; k++)
        if (tp->enable[k] && j0 + tp->offset[k] + width[k] - 1 > key_last)
          key_last = j0 + tp->offset[k] + width[k] - 1;
      if (!f->packet_ended && key_last >= avail)
        return;
      if (price_last < f->packet_paylen) {
        record_t r;
        int pbeat = (f->pay_start + price_last) / 8;
        memset(&r, 0, sizeof r);
        r.kind = tp->kind;
        r.port = p;
        r.channel = f->packet_channel;
        r.fid = f->packet_fid;
        r.frame = f->packet_frame;
        r.stamp = f->packet_stamp;
        r.line = f->packet_line;
        r.fill = msg_fill(f, (uint64_t)f->packet_msg);
        r.seq = f->packet_s + (uint64_t)f->packet_msg;
        if (tp->enable[FLD_ID])
          r.inst_id = (uint32_t)rd_le(pay + j0 + tp->offset[FLD_ID], 4);
        if (tp->enable[FLD_PRICE])
          r.price = (int32_t)(uint32_t)rd_le(pay + j0 + tp->offset[FLD_PRICE], 4);
        if (tp->enable[FLD_SIZE])
          r.size = (uint32_t)rd_le(pay + j0 + tp->offset[FLD_SIZE], 4);
        if (tp->enable[FLD_SIDE])
          r.side = pay[j0 + tp->offset[FLD_SIDE]];
        if (pbeat == (f->pay_start + f->last_pay_rel) / 8 || pbeat == f->eof_beat) {
          /* price beat with pay_last or eof */
          r.t = pt->beat_cycle[pbeat] + 3;
          queue_record(p, &r, f->packet_msg);
        } else if (pbeat < f->nbeats - 1) {
          r.t = pt->beat_cycle[pbeat + 1] + 2;
          queue_record(p, &r, f->packet_msg);
        } else if (f->pending_count < 8) {
          f->pending_rec[f->pending_count] = r;
          f->pending_beat[f->pending_count] = pbeat;
          f->pending_index[f->pending_count] = f->packet_msg;
          f->pending_count++;
        }
      }
      f->packet_pend_done = f->packet_msg;
    }

    if (j0 + len > avail) {
      if (f->packet_ended)
        finding(p, f->packet_end_cycle + 1, f->packet_msg, 3);
      return;
    }
    f->packet_pos = j0 + len;
    f->packet_msg++;
  }
}

static void displaced_resolve(int p, int64_t stepped);

static void packet_end(int p)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  uint64_t value = f->packet_e;
  if (f->packet_hdr == 1) {
    uint64_t d = f->packet_mal ? (uint64_t)f->packet_mal_m : (uint64_t)f->packet_n;
    uint64_t end = f->packet_s + d;
    if (seq_after(end, f->packet_e))
      value = end;
  }
  message_count_flush(p);
  if (f->packet_mal) {
    int c = f->packet_channel;
    pt->count_malformed++;
    port_count(p, PORT_MALFORMED, f->packet_mal_cycle + 1);
    fill_expire(p, c, f->packet_mal_cycle);
    if (fill_open_at(p, c, f->packet_mal_cycle)) {
      range_fault(p, c, f->packet_mal_cycle + 1, 7, f->packet_fid, 1);
    } else {
      fault(p, 1 << c, f->packet_mal_cycle + 1);
      dec_event(p, f->packet_mal_cycle + 1, 1, EV_MALFORMED,
                (uint64_t)c | (uint64_t)(f->packet_fid & 0xF) << 4 | (uint64_t)(f->packet_mal_m & 0xFFFF) << 8 |
                    (uint64_t)(f->packet_mal_cause & 0xF) << 24);
    }
  }
  spec_set(p, f->packet_channel, f->packet_end_cycle + 5, value, 0);

  /* per-line packet counts, from the records that will still leave */
  if (f->packet_hdr == 1) {
    int delivered = f->packet_delivered;
    for (int i = 0; i < f->queued && !delivered; i++) {
      qrec_t *q = &f->queue[i];
      if (q->packet == f->packet_id &&
          !(f->packet_mal && f->packet_mal_m <= q->msg_index && f->packet_mal_cycle < q->rec.t))
        delivered = 1;
    }
    if (delivered)
      fill_count(p, f->packet_line * 5 + 0, f->packet_end_cycle + 5);
    else if (f->packet_skipped)
      fill_count(p, f->packet_line * 5 + 1, f->packet_end_cycle + 5);
  }
  if (f->packet_hdr == 1 && f->packet_fill) {
    uint64_t d = f->packet_mal ? (uint64_t)f->packet_mal_m : (uint64_t)f->packet_n;
    f->fillcap_active = 1;
    f->fillcap_channel = f->packet_channel;
    f->fillcap_line = f->packet_line;
    f->fillcap_fid = f->packet_fid;
    f->fillcap_e4 = f->packet_end_cycle + 4;
    f->fillcap_lo = f->packet_s + d;
  }

  /* a capture still unresolved gives way to this one, which decides it in its own cycle */
  displaced_resolve(p, -1);
  if (f->capture_active) {
    f->displaced_active = 1;
    f->displaced_channel = f->capture_channel;
    f->displaced_frame = f->capture_frame;
    f->displaced_e4 = f->capture_e4;
    f->displaced_value = f->capture_value;
    f->displaced_fid = f->capture_fid;
    f->displaced_line = f->capture_line;
    f->displaced_skipped = f->capture_skipped;
    f->displaced_until = f->packet_end_cycle + 4;
  }
  f->capture_active = 1;
  f->capture_channel = f->packet_channel;
  f->capture_frame = f->packet_frame;
  f->capture_e4 = f->packet_end_cycle + 4;
  f->capture_value = value;
  f->capture_fid = f->packet_fid;
  f->capture_line = f->packet_line;
  f->capture_skipped = f->packet_hdr == 1 && f->packet_skipped;
  f->open_unknown = 1;
  f->packet_active = 0;
}

/* A bad verdict applied in cycle a. One on a packet skipped whole while the window is not 0 is only counted, and
   one on a channel with an open range closes it with cause 6. */
static void bad_verdict(int p, int c, int fid, int line, int skipped, int64_t a, int prio)
{
  port_t *pt = &M->port[p];
  if (skipped && window_at(p, a)) {
    fill_count(p, line * 5 + 4, a + 1);
    return;
  }
  spec_set(p, c, a + 1, pt->chan[c].committed, 1);
  pt->count_bad_verdicts++;
  port_count(p, PORT_BAD_VERDICTS, a + 1);
  fill_expire(p, c, a);
  if (fill_open_at(p, c, a)) {
    range_fault(p, c, a + 1, 6, fid, prio);
    return;
  }
  fault(p, 1 << c, a + 1);
  dec_event(p, a + 1, prio, EV_BAD_VERDICT, (uint64_t)c | (uint64_t)(fid & 0xF) << 4);
}

/* A held capture that the next packet's capture in cycle u meets takes a bad verdict in u, unless its own verdict is
   on the broadcast by then. The model knows every such verdict once it has stepped the port to u - 1, or at once
   when stepped is -1 and the verdict is known. A restore of its channel wins over the new capture's write. */
static void displaced_resolve(int p, int64_t stepped)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  int64_t at;
  int good;
  int64_t u = f->displaced_until;
  if (!f->displaced_active)
    return;
  if (!front_holder_verdict(p, f->displaced_frame, f->displaced_e4, &at, &good) || at > u) {
    if (stepped < u - 1)
      return;
    at = u;
    good = 0;
  }
  if (at < f->displaced_e4)
    at = f->displaced_e4;
  f->displaced_active = 0;
  if (good) {
    pt->chan[f->displaced_channel].committed = f->displaced_value;
    return;
  }
  bad_verdict(p, f->displaced_channel, f->displaced_fid, f->displaced_line, f->displaced_skipped, at, 2);
}

/* the held capture is applied once the frame's verdict is known, after one it displaced */
static void capture_resolve(int p, int64_t stepped)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  int64_t at;
  int good;
  displaced_resolve(p, stepped);
  if (!f->capture_active || f->displaced_active)
    return;
  if (!front_holder_verdict(p, f->capture_frame, f->capture_e4, &at, &good))
    return;
  if (at < f->capture_e4)
    at = f->capture_e4;
  f->capture_active = 0;
  f->open_unknown = 0;
  f->open_until = at;
  if (good)
    pt->chan[f->capture_channel].committed = f->capture_value;
  else
    bad_verdict(p, f->capture_channel, f->capture_fid, f->capture_line, f->capture_skipped, at,
                at > f->capture_e4 ? 2 : 3);
}

/* the fill packet's capture moves lo in cycle e + 4, and a range with lo past hi closes filled */
static void fill_capture(int p)
{
  fport_t *f = &front[p];
  int c = f->fillcap_channel;
  fill_t *fl = &fills[p][c];
  int64_t x = f->fillcap_e4;
  if (!f->fillcap_active)
    return;
  f->fillcap_active = 0;
  fill_expire(p, c, x);
  if (!fill_open_at(p, c, x))
    return;
  if (seq_after(f->fillcap_lo, fl->lo))
    fl->lo = f->fillcap_lo;
  if (seq_after(fl->lo, fl->hi)) {
    fill_close(p, c, x + 1);
    dec_event(p, x + 1, 4, EV_RANGE_FILLED,
              (uint64_t)c | (uint64_t)(f->fillcap_fid & 0xF) << 4 | (uint64_t)f->fillcap_line << 8);
  } else {
    fill_note(p, c, x + 1);
  }
}

/* tcp on port 2: the session segment checks, admission and the checksum that waits for the last byte */
static void parse_tcp(int p, int e, int ihl, int tl)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  const uint8_t *b = pt->buf;
  int u = e + 4 * ihl;
  int have = f->keep_zero_eof ? (f->nbeats - 1) * 8 : f->nbeats * 8;
  int offset, q, admitted, skip;
  int s = p == ORDER_PORT1;
  int64_t decision;

  if (have < u + 13) {
    if (f->eof_beat >= 0)
      classify(p, 3, PORT_SHORT);
    return;
  }
  offset = b[u + 12] >> 4;
  q = (u + 4 * (offset > 5 ? offset : 5)) / 8;
  if (f->nbeats <= q || (f->keep_zero_eof && f->nbeats - 1 == q)) {
    if (f->eof_beat >= 0)
      classify(p, 3, PORT_SHORT);
    return;
  }
  decision = pt->beat_cycle[q] - 1;
  if (csum_fold(csum_add(0, b + e, (size_t)(4 * ihl))) != 0xFFFF) {
    classify(p, 2, PORT_DROP_CHECKSUM);
    return;
  }
  if (offset < 5 || 4 * ihl + 4 * offset > tl ||
      !session_match_of(s, rd_be16(b + e + 12) << 16 | rd_be16(b + e + 14),
                        rd_be16(b + e + 16) << 16 | rd_be16(b + e + 18), rd_be16(b + u), rd_be16(b + u + 2), decision)) {
    session_parser_drop_of(s, offset < 5 || 4 * ihl + 4 * offset > tl, decision);
    classify(p, 2, 0);
    return;
  }
  classify(p, 1, PORT_ACCEPTED);
  admitted = session_segment_of(s, pt->frame_number, pt->ring[pt->frame_number % FRAME_RING].id, pt->stamp, decision,
                                b + u, tl - 4 * ihl - 4 * offset, &skip);

  /* pseudo header: addresses, protocol and tcp length */
  f->tcp_check = 1;
  f->tcp_start = u;
  f->tcp_last = e + tl - 1;
  f->tcp_length = tl - 4 * ihl;
  f->tcp_decision = decision;
  f->tcp_pseudo = csum_add(0, b + e + 12, 8) + 6 + (uint32_t)(tl - 4 * ihl);
  /* a trimmed segment is decoded from the pointer on, with the beats and capture of its whole payload */
  if (admitted && tl > 4 * ihl + 4 * offset + skip) {
    f->tcp_pay_from = u + 4 * offset;
    f->tcp_pay_to = e + tl - 1;
    f->pay_start = u + 4 * offset + skip;
    f->last_pay = e + tl - 1;
    session_payload_open_of(s, pt->frame_number, f->pay_start, f->last_pay, pt->beat_cycle[q]);
  }
}

/* the tcp checksum once the beat with the last segment byte, or an earlier eof, is in */
static void tcp_check_progress(int p, int bi, int eof)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  int64_t c;
  int good;
  if (f->tcp_check && bi < f->tcp_last / 8 && !eof)
    session_payload_bytes_of(p == ORDER_PORT1, pt->frame_number, bi * 8 + 7);
  if (!f->tcp_check || (bi < f->tcp_last / 8 && !eof))
    return;
  f->tcp_check = 0;

  /* a frame cut short ends its payload with the last byte of its last beat */
  session_payload_end_of(p == ORDER_PORT1, pt->frame_number,
                         bi < f->tcp_last / 8 ? bi * 8 + (f->keep_zero_eof ? -1 : 7) : f->tcp_last, bi);
  if (bi < f->tcp_last / 8) {
    c = pt->beat_cycle[bi] - 1;
    good = 0;
  } else {
    int64_t last = pt->beat_cycle[f->tcp_last / 8] - 1;
    c = last > f->tcp_decision ? last : f->tcp_decision;
    good = csum_fold(csum_add(f->tcp_pseudo, pt->buf + f->tcp_start, (size_t)f->tcp_length)) == 0xFFFF;
  }
  session_tcp_checked_of(p == ORDER_PORT1, pt->frame_number, c, good);
  if (!good)
    front_verdict_flag(p, pt->frame_number, c + 3);
}

/* parser classification, run as beats arrive */
static void parse_progress(int p)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  const uint8_t *b = pt->buf;
  int have = f->nbeats * 8;
  int tags = 0, e, ihl, tl, u, q;

  if (f->parse_state != 0)
    return;
  if (f->keep_zero_eof)
    have = (f->nbeats - 1) * 8;

  /* ethertype and tags */
  if (have < 14)
    goto short_check;
  if (rd_be16(b + 12) == 0x8100 || rd_be16(b + 12) == 0x88A8) {
    tags = 1;
    if (have < 18)
      goto short_check;
    if (rd_be16(b + 16) == 0x8100 || rd_be16(b + 16) == 0x88A8) {
      tags = 2;
      if (have < 22)
        goto short_check;
    }
  }
  e = 14 + 4 * tags;
  if (rd_be16(b + 12 + 4 * tags) != 0x0800) {
    classify(p, 2, PORT_DROP_ETHERTYPE);
    return;
  }
  if (have < e + 1)
    goto short_check;
  ihl = b[e] & 0xF;
  if ((b[e] >> 4) != 4 || ihl < 5) {
    classify(p, 2, PORT_DROP_IP_HEADER);
    return;
  }
  if (have < e + 4)
    goto short_check;
  tl = rd_be16(b + e + 2);
  if (tl < 4 * ihl + 8) {
    classify(p, 2, PORT_DROP_LENGTH);
    return;
  }
  if (have < e + 8)
    goto short_check;
  if (rd_be16(b + e + 6) & 0x3FFF) {
    classify(p, 2, PORT_DROP_FRAGMENT);
    return;
  }
  if (have < e + 10)
    goto short_check;
  if ((p == FUT_PORT || p == ORDER_PORT1) && b[e + 9] == 6) {
    parse_tcp(p, e, ihl, tl);
    return;
  }
  /* port 3 takes its session's segments only */
  if (b[e + 9] != 17 || p == ORDER_PORT1) {
    classify(p, 2, PORT_DROP_PROTOCOL);
    return;
  }
  u = e + 4 * ihl;
  f->pay_start = u + 8;
  q = f->pay_start / 8;
  if (f->nbeats <= q || (f->keep_zero_eof && f->nbeats - 1 == q))
    goto short_check;
  if (csum_fold(csum_add(0, b + e, (size_t)(4 * ihl))) != 0xFFFF) {
    classify(p, 2, PORT_DROP_CHECKSUM);
    return;
  }
  if (rd_be16(b + u + 4) != tl - 4 * ihl) {
    classify(p, 2, PORT_DROP_UDP_LENGTH);
    return;
  }
  {
    uint64_t mac = 0;
    int port = rd_be16(b + u + 2);
    int hit = -1;
    for (int i = 0; i < 6; i++)
      mac = mac << 8 | b[i];
    for (int i = 0; i < NUM_GROUPS; i++) {
      if (front[p].group_valid[i] && front[p].group_addr[i] == mac && front[p].group_port[i] == port) {
        hit = i;
        break;
      }
    }
    if (hit < 0) {
      classify(p, 2, PORT_DROP_GROUP);
      return;
    }
    classify(p, 1, PORT_ACCEPTED);
    f->last_pay = e + tl - 1;
    f->packet_channel = front[p].group_channel[hit];
    f->packet_line = front[p].group_line[hit];
  }
  if (f->last_pay < f->pay_start) {
    /* accepted without payload */
    f->packet_active = 0;
    return;
  }

  /* packet opens with its first payload beat, compared in the cycle after */
  gap_settle(p, INT64_MAX);
  {
    f->packet_active = 1;
    f->packet_id++;
    f->packet_hdr = 0;
    f->packet_e = spec_at(p, f->packet_channel, pt->beat_cycle[q] + 1);
    f->packet_ended = 0;
    f->packet_mal = 0;
    f->packet_delivered = 0;
    f->packet_fill = 0;
    f->packet_skipped = 0;
    f->packet_f0 = 0;
    f->packet_f1 = 0;
    f->packet_msg = 0;
    f->packet_pos = 0;
    f->pending_count = 0;
    f->packet_pend_done = -1;
    f->count_index = -1;
    f->count_pending = 0;
    f->packet_paylen = 0;
    f->last_pay_rel = f->last_pay - f->pay_start;
    f->packet_fid = pt->ring[pt->frame_number % FRAME_RING].id;
    f->packet_frame = pt->frame_number;
    f->packet_stamp = pt->stamp;
    f->pay_first_cycle = pt->beat_cycle[q];
    f->open_from = f->pay_first_cycle;
    f->open_unknown = 1;
  }
  return;

short_check:
  if (f->eof_beat >= 0)
    classify(p, 3, PORT_SHORT);
}

/* payload bytes available after beat `bi`, and the end */
static void payload_beat(int p, int bi, int64_t cycle, int eof)
{
  fport_t *f = &front[p];
  int end_byte = (bi + 1) * 8 - 1;
  if (!f->packet_active)
    return;
  /* an eof before pay_last ends the payload with the last byte of the last payload beat */
  if (f->keep_zero_eof && bi == f->eof_beat) {
    f->packet_ended = 1;
    f->packet_end_cycle = cycle;
    if (f->packet_paylen < 0)
      f->packet_paylen = 0;
  } else if (end_byte >= f->last_pay) {
    f->packet_paylen = f->last_pay - f->pay_start + 1;
    f->packet_ended = 1;
    f->packet_end_cycle = cycle;
  } else {
    f->packet_paylen = end_byte - f->pay_start + 1;
    if (eof) {
      f->packet_ended = 1;
      f->packet_end_cycle = cycle;
    }
  }
  f->last_pay_beat_cycle = cycle;
  decode_step(p);
  if (f->packet_ended) {
    /* a record still pending has its price in the ending beat */
    for (int i = 0; i < f->pending_count; i++) {
      f->pending_rec[i].t = M->port[p].beat_cycle[f->pending_beat[i]] + 3;
      queue_record(p, &f->pending_rec[i], f->pending_index[i]);
    }
    f->pending_count = 0;
    packet_end(p);
  }
}

/* one beat out of the mac, at decoder input cycle `cycle` */
static void mac_beat(int p, int64_t cycle, const uint8_t *data, int keep_bytes, int eof)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  int bi = f->nbeats;
  if (bi * 8 + 8 > FRAME_BUF) {
    model_error("frame too long for the model buffer on port %d", p);
    return;
  }
  memset(pt->buf + bi * 8, 0, 8);
  if (keep_bytes > 0)
    memcpy(pt->buf + bi * 8, data, (size_t)keep_bytes);
  pt->beat_cycle[bi] = cycle;
  f->nbeats++;
  if (bi == 0)
    port_count(p, PORT_FRAMES, cycle);
  if (eof) {
    f->eof_beat = bi;
    f->keep_zero_eof = keep_bytes == 0;
  }

  /* a pending price sees its trigger beat */
  if (f->packet_active && f->pending_count)
    price_trigger(p, bi, cycle);

  parse_progress(p);

  /* a tcp payload beat keeps the decoder from idling, as a udp one does */
  if (f->tcp_pay_from >= 0 && bi * 8 + 7 >= f->tcp_pay_from && bi * 8 <= f->tcp_pay_to)
    f->last_pay_beat_cycle = cycle;
  tcp_check_progress(p, bi, eof);
  if (f->parse_state == 1 && f->packet_active) {
    int bytes_end = bi * 8 + 7;
    if (bytes_end >= f->pay_start)
      payload_beat(p, bi, cycle, eof);
  }
  if (eof && f->packet_active) {
    /* frame ended before the payload started */
    f->packet_ended = 1;
    f->packet_end_cycle = cycle;
    f->packet_paylen = 0;
    decode_step(p);
    packet_end(p);
  }
}

static void frame_open(int p, int64_t m, int preamble_bad)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  frame_rec_t *r;
  pt->frame_number = f->frames_started++;
  r = &pt->ring[pt->frame_number % FRAME_RING];
  r->number = pt->frame_number;
  r->id = pt->next_id;
  f->claimed = 0;
  r->start_cycle = -1;
  r->closed = 0;
  r->good = 0;
  r->verdict_cycle = -1;
  r->own_verdict_cycle = -1;
  r->flag_cycle = -1;
  r->done_dropped = 0;
  r->late = 0;
  r->sb_cycle = -1;
  pt->in_frame = 1;
  pt->drop_rest = 0;
  pt->len = 0;
  pt->crc = 0xFFFFFFFFu;
  pt->bad_code = 0;
  pt->bad_preamble = preamble_bad;
  pt->stamp = tod_at(m - 2);
  f->nbeats = 0;
  f->eof_beat = -1;
  f->keep_zero_eof = 0;
  f->parse_state = 0;
  f->packet_active = 0;
  f->pending_count = 0;
  f->tcp_check = 0;
  f->tcp_pay_from = -1;
}

/* a flag joins the verdict when start < c <= own verdict + FLAG_WINDOW */
static int flag_joins(const frame_rec_t *r, int64_t c)
{
  return c >= 0 && r->start_cycle >= 0 && c > r->start_cycle &&
         (r->own_verdict_cycle < 0 || c <= r->own_verdict_cycle + FLAG_WINDOW);
}

void front_verdict_flag(int p, int64_t frame, int64_t cycle)
{
  frame_rec_t *r = frame_rec(p, frame);
  if (!r || !flag_joins(r, cycle))
    return;
  if (r->flag_cycle < 0 || cycle < r->flag_cycle)
    r->flag_cycle = cycle;
  if (r->closed && r->good) {
    model_error("port %d flag in cycle %lld given after its frame was closed", p, (long long)cycle);
    r->good = 0;
  }
}

/* A flag of the response stream can reach the model after the frame's close, because its finding waits for a reset
   write of the beat's cycle. No holder reads a segment frame's verdict that early, so the verdict still turns bad. */
void front_verdict_flag_late(int p, int64_t frame, int64_t cycle)
{
  port_t *pt = &M->port[p];
  frame_rec_t *r = frame_rec(p, frame);
  if (!r || !flag_joins(r, cycle))
    return;
  if (r->flag_cycle < 0 || cycle < r->flag_cycle)
    r->flag_cycle = cycle;
  if (r->closed && r->good) {
    r->good = 0;
    pt->count_frames_good--;
    pt->count_frames_bad++;
  }
}

static void frame_close(int p, int64_t own_verdict, int good)
{
  port_t *pt = &M->port[p];
  frame_rec_t *r = &pt->ring[pt->frame_number % FRAME_RING];
  if (flag_joins(r, r->flag_cycle) && r->flag_cycle <= own_verdict + FLAG_WINDOW)
    good = 0;
  r->closed = 1;
  r->good = good;
  if (drop_done[p] && drop_done[p] - 1 == r->id) {
    r->done_dropped = 1;
    drop_done[p] = 0;
  }
  r->own_verdict_cycle = own_verdict;
  r->verdict_cycle = own_verdict + VERDICT_DELAY;
  r->sb_cycle = r->verdict_cycle + 1;
  if (good)
    pt->count_frames_good++;
  else
    pt->count_frames_bad++;
  pt->in_frame = 0;
  capture_resolve(p, -1);
}

/* the mac closes a frame at once in cycle m */
static void early_close(int p, int64_t m)
{
  fport_t *f = &front[p];
  port_t *pt = &M->port[p];
  frame_rec_t *r = &pt->ring[pt->frame_number % FRAME_RING];
  uint8_t none[8] = {0};
  if (f->nbeats == 0)
    r->start_cycle = m + 1;
  mac_beat(p, m + 2, none, 0, 1);
  frame_close(p, m + 1, 0);
}

/* control code of a 7-bit field, 0 when the code is not in the table */
static int control_char(int code, uint8_t *out)
{
  static const uint8_t codes[9] = {0x00, 0x06, 0x1E, 0x2D, 0x33, 0x4B, 0x55, 0x66, 0x78};
  static const uint8_t chars[9] = {0x07, 0x06, 0xFE, 0x1C, 0x3C, 0x7C, 0xBC, 0xDC, 0xF7};
  for (int i = 0; i < 9; i++) {
    if (codes[i] == code) {
      *out = chars[i];
      return 1;
    }
  }
  return 0;
}

static int ordered_set(int code, uint8_t *out)
{
  if (code != 0x0 && code != 0xF)
    return 0;
  *out = code == 0 ? 0x9C : 0x5C;
  return 1;
}

/* 64b/66b block content into eight xgmii lanes, an error block on any fault */
void block_decode(int sh, uint64_t payload, uint8_t *lane, uint8_t *ctrl_out)
{
  int type = (int)(payload & 0xFF);
  uint8_t ctrl = 0;
  int ok = 1;
  uint8_t d[8];

  for (int k = 0; k < 7; k++)
    d[k] = (uint8_t)(payload >> (8 + 8 * k));
  d[7] = 0;
  if (sh == 2) {
    for (int k = 0; k < 8; k++)
      lane[k] = (uint8_t)(payload >> (8 * k));
    *ctrl_out = 0;
    return;
  }
  if (sh != 1)
    ok = 0;
  else {
    switch (type) {
    case 0x1E:
      for (int k = 0; k < 8; k++)
        ok &= control_char((int)(payload >> (8 + 7 * k) & 0x7F), &lane[k]);
      ctrl = 0xFF;
      break;
    case 0x2D:
      for (int k = 0; k < 4; k++)
        ok &= control_char((int)(payload >> (8 + 7 * k) & 0x7F), &lane[k]);
      ok &= ordered_set((int)(payload >> 36 & 0xF), &lane[4]);
      for (int k = 5; k < 8; k++)
        lane[k] = (uint8_t)(payload >> (8 * k));
      ctrl = 0x1F;
      break;
    case 0x55:
      ok &= ordered_set((int)(payload >> 32 & 0xF), &lane[0]);
      for (int k = 1; k < 4; k++)
        lane[k] = d[k - 1];
      ok &= ordered_set((int)(payload >> 36 & 0xF), &lane[4]);
      for (int k = 5; k < 8; k++)
        lane[k] = (uint8_t)(payload >> (8 * k));
      ctrl = 0x11;
      break;
    case 0x78:
      lane[0] = 0xFB;
      for (int k = 1; k < 8; k++)
        lane[k] = d[k - 1];
      ctrl = 0x01;
      break;
    case 0x4B:
      ok &= ordered_set((int)(payload >> 32 & 0xF), &lane[0]);
      for (int k = 1; k < 4; k++)
        lane[k] = d[k - 1];
      for (int k = 4; k < 8; k++)
        ok &= control_char((int)(payload >> (36 + 7 * (k - 4)) & 0x7F), &lane[k]);
      ctrl = 0xF1;
      break;
    case 0x87: case 0x99: case 0xAA: case 0xB4: case 0xCC: case 0xD2: case 0xE1: case 0xFF: {
      int n = type == 0x87 ? 0 : type == 0x99 ? 1 : type == 0xAA ? 2 : type == 0xB4 ? 3
            : type == 0xCC ? 4 : type == 0xD2 ? 5 : type == 0xE1 ? 6 : 7;
      for (int k = 0; k < n; k++)
        lane[k] = d[k];
      lane[n] = 0xFD;
      ctrl = (uint8_t)(0xFF << n);
      /* control codes after the terminate follow n data bytes and 7 - n ignored bits */
      for (int k = n + 1; k < 8; k++)
        ok &= control_char((int)(payload >> (8 + 8 * n + (7 - n) + 7 * (k - n - 1)) & 0x7F), &lane[k]);
      break;
    }
    default:
      ok = 0;
      break;
    }
  }
  if (!ok) {
    for (int k = 0; k < 8; k++)
      lane[k] = 0xFE;
    ctrl = 0xFF;
  }
  *ctrl_out = ctrl;
}

/* xgmii word of one block in mac cycle m */
static void mac_word(int p, int64_t m, int sh, uint64_t payload)
{
  port_t *pt = &M->port[p];
  fport_t *f = &front[p];
  uint8_t lane[8];
  uint8_t ctrl;

  block_decode(sh, payload, lane, &ctrl);

  /* start word */
  if ((ctrl & 1) && lane[0] == 0xFB) {
    int bad_pre = 0;
    for (int k = 1; k < 7; k++)
      if ((ctrl >> k & 1) || lane[k] != 0x55)
        bad_pre = 1;
    if ((ctrl >> 7 & 1) || lane[7] != 0xD5)
      bad_pre = 1;
    if (pt->in_frame)
      early_close(p, m);
    frame_open(p, m, bad_pre);
    return;
  }
  if (!pt->in_frame || pt->drop_rest)
    return;

  {
    int term = -1;
    for (int k = 0; k < 8; k++) {
      if (ctrl >> k & 1) {
        if (lane[k] == 0xFD)
          term = k;
        break;
      }
    }
    int nbytes = term >= 0 ? term : 8;
    frame_rec_t *r = &pt->ring[pt->frame_number % FRAME_RING];
    if (pt->len + nbytes > pt->max_len) {
      pt->drop_rest = 1;
      early_close(p, m);
      pt->in_frame = 0;
      return;
    }
    if (f->nbeats == 0)
      r->start_cycle = m + 1;
    /* the frame claims its id with the word that takes it past the shortest header */
    if (!f->claimed && pt->len + nbytes > CLAIM_LENGTH) {
      f->claimed = 1;
      pt->next_id = (pt->next_id + 1) & 0xF;
    }
    if (term < 0 && ctrl)
      pt->bad_code = 1;
    pt->crc = crc32_update(pt->crc, lane, (size_t)nbytes);
    pt->len += nbytes;
    if (term >= 0) {
      int good = pt->crc == 0xDEBB20E3u && pt->len >= 64 && !pt->bad_code && !pt->bad_preamble;
      mac_beat(p, m + 2, lane, nbytes, 1);
      frame_close(p, m + 2, good);
    } else {
      mac_beat(p, m + 2, lane, 8, 0);
    }
  }
}

/* decoder table operations wait for an idle decoder; the cycle that applies a verdict
   is taken as still open, a reading the feed decoder section leaves open */
static int decoder_idle(int p, int64_t c)
{
  fport_t *f = &front[p];
  if (f->packet_active && f->open_from <= c)
    return 0;
  if (f->open_unknown && f->open_from <= c)
    return 0;
  if (f->open_from <= c && c <= f->open_until)
    return 0;
  if (f->last_pay_beat_cycle == c)
    return 0;
  return 1;
}

void front_dwait_apply(int p, decoder_wait_t *w, int64_t c);

static void decoder_wait_try(int p, int64_t c)
{
  for (int i = 0; i < decoder_wait_len; i++) {
    decoder_wait_t *w = &decoder_wait[i];
    if (w->port != p || c < w->q + 1)
      continue;
    /* one command waits at a time, one acknowledged in its request cycle q while another waits is refused */
    if (decoder_applied[p] >= w->q) {
      model_note("port %d decoder command of cycle %lld refused behind a waiting one", p, (long long)w->q);
    } else {
      if (!decoder_idle(p, c))
        return;
      front_dwait_apply(p, w, c);
      decoder_applied[p] = c;
    }
    memmove(&decoder_wait[i], &decoder_wait[i + 1], sizeof(decoder_wait_t) * (size_t)(decoder_wait_len - i - 1));
    decoder_wait_len--;
    return;
  }
}

static void apply_fchanges(int p, int64_t m)
{
  int j = 0;
  for (int i = 0; i < front_change_len; i++) {
    front_change_t *c = &front_changes[i];
    if (c->port == p && c->m <= m) {
      fport_t *f = &front[p];
      port_t *pt = &M->port[p];
      switch (c->kind) {
      case CHANGE_MAX_LEN:
        pt->max_len = (int)c->value;
        break;
      case CHANGE_HIBER_TIMER:
        pt->hiber_timer = c->value;
        break;
      case CHANGE_GROUP_LO:
        f->group_addr[c->index] = (f->group_addr[c->index] & 0xFFFF00000000ull) | c->value;
        break;
      case CHANGE_GROUP_HI:
        f->group_addr[c->index] = (f->group_addr[c->index] & 0xFFFFFFFFull) |
                                  (uint64_t)FIELD(PARSER_GROUP0_ADDR_HI, ADDR, c->value) << 32;
        break;
      case CHANGE_GROUP_MATCH:
        f->group_port[c->index] = (int)FIELD(PARSER_GROUP0_MATCH, PORT, c->value);
        f->group_channel[c->index] = (int)FIELD(PARSER_GROUP0_MATCH, CHANNEL, c->value);
        f->group_line[c->index] = (int)FIELD(PARSER_GROUP0_MATCH, LINE, c->value);
        f->group_valid[c->index] = (int)FIELD(PARSER_GROUP0_MATCH, VALID, c->value);
        break;
      }
    } else {
      front_changes[j++] = *c;
    }
  }
  front_change_len = j;
}

/* one pins cycle n of port p, with the block presented in n if any */
static void step_port(int p, int64_t n, int valid, int sh, uint64_t payload)
{
  port_t *pt = &M->port[p];
  fport_t *f = &front[p];
  int idx = (int)(n & 3);
  int link_up = pt->status_lock && !pt->status_hiber;
  int accepted = valid && n >= M->ready_cycle;

  /* the first cycle of an outage faults every channel one cycle later, reset counting as up, and closes every
     range without an event of its own */
  if (!link_up && f->link_was_up && p != ORDER_PORT1) {
    fault(p, 0xFFFF, n + 1);
    for (int c = 0; c < NUM_CHANNELS; c++) {
      fill_expire(p, c, n);
      if (fill_open_at(p, c, n)) {
        deadline_meets(p, c, n + 1);
        fill_close(p, c, n + 1);
      }
    }
  }
  f->link_was_up = link_up;
  f->link_cycle[n & 15] = n;
  f->link_state[n & 15] = link_up;
  gap_settle(p, n);

  /* mac cycle n sees the word of the block presented in n - 2 */
  apply_fchanges(p, n);
  {
    int pi = (int)((n - 2) & 3);
    if (!link_up) {
      if (pt->in_frame && !pt->drop_rest)
        early_close(p, n);
      else
        pt->in_frame = 0;
    } else if (f->pres_cycle[pi] == n - 2 && f->pres_valid[pi] && f->pres_deliver[pi]) {
      mac_word(p, n, f->pres_sh[pi], f->pres_payload[pi]);
    }
  }

  /* edge ending n: test the block presented in n - 1 */
  {
    int pi = (int)((n - 1) & 3);
    int edge_lock = pt->lock;
    int tested = 0, invalid = 0;
    if (f->pres_cycle[pi] == n - 1 && f->pres_valid[pi] && n - 1 > f->no_test_until) {
      tested = 1;
      invalid = !(f->pres_sh[pi] == 1 || f->pres_sh[pi] == 2);
      pt->sh_cnt++;
      if (invalid)
        pt->sh_bad++;
      if (!pt->lock) {
        if (invalid) {
          pt->sh_cnt = 0;
          pt->sh_bad = 0;
          f->no_test_until = n + 2;
        } else if (pt->sh_cnt == 64) {
          pt->lock = 1;
          pt->sh_cnt = 0;
          pt->sh_bad = 0;
        }
      } else {
        if (pt->sh_bad == 16) {
          pt->lock = 0;
          pt->sh_cnt = 0;
          pt->sh_bad = 0;
          f->no_test_until = n + 2;
        } else if (pt->sh_cnt == 64) {
          pt->sh_cnt = 0;
          pt->sh_bad = 0;
        }
      }
    }

    /* hi-ber monitor */
    if (!edge_lock || !pt->lock) {
      pt->hiber = 0;
      pt->ber_cnt = 0;
      pt->ber_window_start = n + 1;
    } else {
      if (tested && invalid && pt->ber_cnt < HIBER_LIMIT)
        pt->ber_cnt++;
      if (pt->ber_cnt == HIBER_LIMIT && !pt->hiber) {
        pt->hiber = 1;
        log_event(n + 1, EV_HI_BER, (p == ORDER_PORT1 ? EV_SRC_PCS3 : EV_SRC_PCS + p), 3);
      }
      if (n - pt->ber_window_start >= (int64_t)pt->hiber_timer - 1) {
        if (pt->ber_cnt < HIBER_LIMIT)
          pt->hiber = 0;
        pt->ber_cnt = 0;
        pt->ber_window_start = n + 1;
      }
    }
    if (pt->lock != pt->status_lock)
      log_event(n + 1, pt->lock ? EV_LINK_UP : EV_LINK_DOWN, (p == ORDER_PORT1 ? EV_SRC_PCS3 : EV_SRC_PCS + p),
                (uint64_t)(pt->lock ? 1 : 0) | (uint64_t)((pt->lock && pt->hiber) ? 2 : 0));
    pt->status_lock = pt->lock;
    pt->status_hiber = pt->lock && pt->hiber;
  }

  /* the block presented now, delivered if status in n + 1 shows the link up */
  f->pres_cycle[idx] = n;
  f->pres_valid[idx] = accepted;
  f->pres_sh[idx] = sh;
  f->pres_payload[idx] = payload;
  f->pres_deliver[idx] = pt->status_lock && !pt->status_hiber;

  /* records, captures, events and decoder waits settle */
  flush_records(p, n + 3, 0);
  capture_resolve(p, n);
  fill_capture(p);
  if (p == FUT_PORT || p == ORDER_PORT1)
    resp_progress_of(p == ORDER_PORT1, n);
  for (int c = 0; c < NUM_CHANNELS; c++)
    fill_expire(p, c, n + 2);
  dec_event_flush(p, n + 2);
  decoder_wait_try(p, n + 2);
  pt->known = n;
}

void front_advance(int64_t cycle)
{
  for (int p = 0; p < NUM_LINKS; p++)
    while (M->port[p].known < cycle)
      step_port(p, M->port[p].known + 1, 0, 0, 0);
}

/* self-synchronizing descrambler over every accepted block */
static uint64_t descramble(int p, uint64_t in)
{
  uint64_t s = front[p].descrambler, out = 0;
  for (int i = 0; i < 64; i++) {
    uint64_t bit = in >> i & 1;
    out |= (bit ^ (s >> 38 & 1) ^ (s >> 57 & 1)) << i;
    s = ((s << 1) | bit) & ((1ull << 58) - 1);
  }
  front[p].descrambler = s;
  return out;
}

void front_block_line(int64_t cycle, int port, int sync_header, uint64_t payload)
{
  if (cycle >= M->ready_cycle)
    payload = descramble(port, payload);
  front_block(cycle, port, sync_header, payload);
}

void front_block(int64_t cycle, int port, int sync_header, uint64_t payload)
{
  front_advance(cycle - 1);
  if (M->port[port].known >= cycle) {
    model_error("port %d block at cycle %lld given twice or out of order", port, (long long)cycle);
    return;
  }
  step_port(port, cycle, 1, sync_header & 3, payload);
}

/* link_up_i of cycle c, once the front end has stepped it */
int front_link_up(int p, int64_t c)
{
  fport_t *f = &front[p];
  if (f->link_cycle[c & 15] != c) {
    model_error("port %d link state of cycle %lld asked out of range", p, (long long)c);
    return 1;
  }
  return f->link_state[c & 15];
}

/* decoder register writes that wait */
void front_dwait_apply(int p, decoder_wait_t *w, int64_t c)
{
  port_t *pt = &M->port[p];
  switch (w->op) {
  case DECODER_TYPE:
    pt->type_value[w->index] = (int)FIELD(DECODER_TYPE_0, TYPE, w->value);
    pt->type_valid[w->index] = (int)FIELD(DECODER_TYPE_0, VALID, w->value);
    break;
  case DECODER_SEQ_CMD:
    pt->chan[w->index].committed = w->seq;
    spec_set(p, w->index, c + 1, w->seq, 1);
    timed_set(load_hist[p][w->index], &load_len[p][w->index], c + 1,
              (load_count_at(p, w->index, c) + 1) & 0xFF);
    fill_expire(p, w->index, c);
    if (fill_open_at(p, w->index, c))
      range_fault(p, w->index, c + 1, 5, 0, 6);
    break;
  case DECODER_TMPL_CMD: {
    int op = (int)FIELD(DECODER_TMPL_CMD, OP, w->value);
    template_t *t = &pt->tmpl[w->index];
    if (op == 0) {
      template_t s = w->staging;
      static const int width[NUM_FIELDS] = {4, 4, 4, 1, 8, 4};
      int code = 0;
      int req[NUM_FIELDS] = {0}, allow[NUM_FIELDS] = {0};
      if (!code) {
        switch (s.kind) {
        case KIND_CASH:
          req[FLD_ID] = req[FLD_PRICE] = 1;
          allow[FLD_ID] = allow[FLD_PRICE] = 1;
          break;
        case KIND_FUTURES:
          req[FLD_ID] = req[FLD_PRICE] = req[FLD_SIZE] = req[FLD_SIDE] = 1;
          allow[FLD_ID] = allow[FLD_PRICE] = allow[FLD_SIZE] = allow[FLD_SIDE] = 1;
          break;
        case KIND_ACCEPTED: case KIND_FILL: case KIND_DONE: case KIND_CANCEL: case KIND_REJECT:
          req[FLD_ORDER_ID] = 1;
          allow[FLD_ORDER_ID] = allow[FLD_PRICE] = allow[FLD_SIZE] = allow[FLD_LEAVES] = 1;
          break;
        default:
          break;
        }
        for (int k = 0; k < NUM_FIELDS; k++)
          if ((req[k] && !s.enable[k]) || (s.enable[k] && !allow[k]))
            code = 2;
      }
      if (!code)
        for (int k = 0; k < NUM_FIELDS; k++)
          if (s.enable[k] && s.offset[k] + width[k] - 1 > 65534)
            code = 3;
      if (!code)
        for (int k = 0; k < NUM_FIELDS; k++)
          if (s.enable[k] && s.offset[k] < 3)
            code = 4;
      if (!code)
        for (int a = 0; a < NUM_FIELDS; a++)
          for (int b = a + 1; b < NUM_FIELDS; b++)
            if (s.enable[a] && s.enable[b] && s.offset[a] < s.offset[b] + width[b] &&
                s.offset[b] < s.offset[a] + width[a])
              code = 5;
      if (!code && (s.kind == KIND_CASH || s.kind == KIND_FUTURES) && s.offset[FLD_PRICE] + 3 < 10)
        code = 6;
      if (!code && (s.kind == KIND_CASH || s.kind == KIND_FUTURES))
        for (int k = 0; k < NUM_FIELDS; k++)
          if (s.enable[k] && s.offset[k] + width[k] - 1 > s.offset[FLD_PRICE] + 11)
            code = 7;
      s.extent = 0;
      for (int k = 0; k < NUM_FIELDS; k++)
        if (s.enable[k] && s.offset[k] + width[k] > s.extent)
          s.extent = s.offset[k] + width[k];
      if (code) {
        t->valid = 0;
        model_note("port %d template %d rejected with code %d", p, w->index, code);
      } else {
        *t = s;
        t->valid = 1;
      }
    } else if (op == 2) {
      t->valid = 0;
    }
    break;
  }
  }
}

/* front-end register writes, h the write handshake cycle */
void front_host_write(int64_t h, int region, int instance, int offset, uint32_t data)
{
  int64_t q = h + CSR_REQ;
  int64_t w = q + 1;
  int p = instance;
  if (p >= NUM_LINKS)
    return;
  if (region == REGION(PCS)) {
    if (offset == REG(PCS_HI_BER_TIMER) && front_change_len < MAX_FCHANGES)
      front_changes[front_change_len++] = (front_change_t){w + 1, p, CHANGE_HIBER_TIMER, 0, FIELD(PCS_HI_BER_TIMER, CYCLES, data)};
    return;
  }
  if (region == REGION(MAC)) {
    if (offset == REG(MAC_MAX_FRAME_LENGTH) && front_change_len < MAX_FCHANGES)
      front_changes[front_change_len++] = (front_change_t){w + 1, p, CHANGE_MAX_LEN, 0, FIELD(MAC_MAX_FRAME_LENGTH, BYTES, data)};
    return;
  }
  if (region == REGION(PARSER)) {
    int stride = REG(PARSER_GROUP1_ADDR_LO) - REG(PARSER_GROUP0_ADDR_LO);
    int first = REG(PARSER_GROUP0_ADDR_LO);
    if ((p == FUT_PORT || p == ORDER_PORT1) && offset == REG(PARSER_COUNTER_CLEAR) &&
        FIELD(PARSER_COUNTER_CLEAR, CLEAR, data))
      session_parser_clear_of(p == ORDER_PORT1, w);
    /* port 3 has no group table */
    if (p != ORDER_PORT1 && offset >= first && offset < first + stride * NUM_GROUPS && front_change_len < MAX_FCHANGES) {
      int entry = (offset - first) / stride;
      int rel = (offset - first) % stride + first;
      int kind = rel == REG(PARSER_GROUP0_ADDR_LO)   ? CHANGE_GROUP_LO
                 : rel == REG(PARSER_GROUP0_ADDR_HI) ? CHANGE_GROUP_HI
                 : rel == REG(PARSER_GROUP0_MATCH)   ? CHANGE_GROUP_MATCH
                                                    : -1;
      if (kind >= 0)
        front_changes[front_change_len++] = (front_change_t){w, p, kind, entry, data};
    }
    return;
  }
  if (region == REGION(DECODER)) {
    port_t *pt = &M->port[p];
    decoder_wait_t wt;
    int type_stride = REG(DECODER_TYPE_1) - REG(DECODER_TYPE_0);
    /* the response decoder of port 3 has the response-stream registers only */
    if (p == ORDER_PORT1 && !(offset >= REG(DECODER_TMPL_KIND) && offset <= REG(DECODER_TMPL_LEAVES)) &&
        !(offset >= REG(DECODER_TYPE_0) && offset < REG(DECODER_TYPE_0) + type_stride * NUM_TEMPLATES) &&
        offset != REG(DECODER_RESP_RESET))
      return;
    memset(&wt, 0, sizeof wt);
    wt.port = p;
    wt.q = q;
    wt.value = data;
    if (offset == REG(DECODER_TMPL_KIND)) {
      pt->staging.kind = (int)FIELD(DECODER_TMPL_KIND, KIND, data);
      return;
    }
    {
      static const int reg[NUM_FIELDS] = {REG(DECODER_TMPL_ID), REG(DECODER_TMPL_PRICE), REG(DECODER_TMPL_SIZE),
                                          REG(DECODER_TMPL_SIDE), REG(DECODER_TMPL_ORDER_ID),
                                          REG(DECODER_TMPL_LEAVES)};
      for (int k = 0; k < NUM_FIELDS; k++) {
        if (offset == reg[k]) {
          pt->staging.offset[k] = (int)FIELD(DECODER_TMPL_ID, OFFSET, data);
          pt->staging.enable[k] = (int)FIELD(DECODER_TMPL_ID, EN, data);
          return;
        }
      }
    }
    if (offset == REG(DECODER_RESP_RESET)) {
      resp_host_write_of(p == ORDER_PORT1, h + CSR_REQ, offset, data);
      return;
    }
    if (offset == REG(DECODER_TMPL_CMD)) {
      int op = (int)FIELD(DECODER_TMPL_CMD, OP, data);
      wt.op = DECODER_TMPL_CMD;
      wt.index = (int)FIELD(DECODER_TMPL_CMD, INDEX, data);
      if (op == 3)
        return;
      if (op == 1) {
        /* read-back changes only the staging registers */
        pt->staging = pt->tmpl[wt.index];
        return;
      }
      wt.staging = pt->staging;
    } else if (offset == REG(DECODER_FILL_WINDOW)) {
      timed_set(window_hist[p], &window_len[p], q + 1, FIELD(DECODER_FILL_WINDOW, WINDOW, data));
      return;
    } else if (offset == REG(DECODER_SEQ_LOAD_LO)) {
      pt->seq_load = (pt->seq_load & 0xFFFFFFFF00000000ull) | data;
      return;
    } else if (offset == REG(DECODER_SEQ_LOAD_HI)) {
      pt->seq_load = (pt->seq_load & 0xFFFFFFFFull) | (uint64_t)data << 32;
      return;
    } else if (offset == REG(DECODER_SEQ_CMD)) {
      wt.op = DECODER_SEQ_CMD;
      wt.index = (int)FIELD(DECODER_SEQ_CMD, CHANNEL, data);
      wt.seq = pt->seq_load;
    } else if (offset >= REG(DECODER_TYPE_0) && offset < REG(DECODER_TYPE_0) + type_stride * NUM_TEMPLATES) {
      wt.op = DECODER_TYPE;
      wt.index = (offset - REG(DECODER_TYPE_0)) / type_stride;
    } else {
      /* masks and fault clears belong to the back end */
      back_host_write(h, region, instance, offset, data);
      return;
    }
    if (decoder_wait_len == MAX_DWAIT) {
      model_error("too many waiting decoder commands");
      return;
    }
    decoder_wait[decoder_wait_len++] = wt;
    return;
  }
}

/* fill state, blocking, load count and speculative expected number of a channel as the host reads them in cycle now */
long long lpt_model_fill_state(long long now, int port, int channel, int which)
{
  long long value = 0;
  model_lock();
  if (M && port >= 0 && port < NUM_PORTS && channel >= 0 && channel < NUM_CHANNELS) {
    const fill_t *fl;
    int open;
    if (now > M->input_cycle)
      lpt_model_advance(now);
    fl = fill_state_at(port, channel, now);
    open = fl->open && fl->opened <= now && now < fl->expires;
    switch (which) {
    case LPT_FILL_OPEN: value = open; break;
    case LPT_FILL_LINE: value = fl->line; break;
    case LPT_FILL_LENGTH: value = open ? (long long)((fl->hi - fl->lo + 1) & 0xFFFF) : 0; break;
    case LPT_FILL_LOW: value = (long long)fl->lo; break;
    case LPT_FILL_HIGH: value = (long long)fl->hi; break;
    case LPT_FILL_DEADLINE: value = open ? fl->expires - now : 0; break;
    case LPT_FILL_BLOCKED: value = open || back_channel_fault(port, channel); break;
    case LPT_FILL_LOAD_COUNT: value = load_count_at(port, channel, now); break;
    case LPT_FILL_WINDOW: value = window_at(port, now); break;
    case LPT_FILL_SPECULATIVE: value = (long long)spec_at(port, channel, now); break;
    default: break;
    }
  }
  model_unlock();
  return value;
}

/* per-line counters of a decoder in cycle now */
long long lpt_model_line_counter(long long now, int port, int line, int id)
{
  long long value = 0;
  model_lock();
  if (M && port >= 0 && port < NUM_PORTS && line >= 0 && line <= 1 && id >= 0 && id < 5) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fill_counter_at(port, line * 5 + id, now);
  }
  model_unlock();
  return value;
}
