#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

#define HISTORY 4096
#define MAX_SWRITES 256
#define MAX_LOST 64
#define EVENT_RING 64
#define MAX_CLEARS 256

/* segment kinds */
enum { SEG_IN_ORDER, SEG_OUT_OF_ORDER, SEG_DUPLICATE, SEG_TRIMMED, SEG_RESET, SEG_FIN, SEG_DROPPED, SEG_COMMITTED };

#define TCP_FIN 0x01
#define TCP_SYN 0x02
#define TCP_RST 0x04

/* a host write of the session region, effective from cycle a + 1 */
typedef struct {
  int64_t a;
  int offset;
  uint32_t data;
  int strobe;
} swrite_t;

/* counters that the model predicts, by id: the eight segment record kinds, then the response, decoder and
   parser counters, and the judgments that meet a kill pulse */
enum {
  CNT_RESP_APPLIED = 8,
  CNT_RESP_DROPPED,
  CNT_RESP_IGNORED,
  CNT_RESP_LOST,
  CNT_RESP_SENT,
  CNT_RESP_LEVEL,
  CNT_DROP_TCP,
  CNT_DROP_TCP_HEADER,
  CNT_KILL_JUDGED,
  /* the ids of model.h follow */
  NUM_COUNTERS = ALERT_YIELDS + 1
};

/* value of a register from a cycle on */
typedef struct {
  int64_t from[HISTORY];
  uint32_t value[HISTORY];
  int len;
  int head;
} history_t;

typedef struct {
  int active;
  int64_t frame;
  int fid;
  tod_t stamp;
  int64_t d;
  int kind;
  uint32_t seq;
  uint32_t ack;
  int flags;
  int length;
  int64_t v;
  int good;
  int lost;
  int lost_cause;
} segment_t;

/* one counter increment, visible in reads from cycle `from` on */
typedef struct {
  int64_t *from;
  int *id;
  int len;
  int cap;
  int64_t clear_from[MAX_CLEARS];
  int clears;
  int64_t parser_clear_from[MAX_CLEARS];
  int parser_clears;
} counts_t;

typedef struct {
  int enable;
  uint32_t local_ip;
  uint32_t remote_ip;
  int local_port;
  int remote_port;
  uint32_t committed;
  uint32_t speculative;
  int halted;
  int64_t halted_from;
  uint32_t timeout;
  int64_t restart;
  int expired;
  int64_t link_checked;
  int link_before;
  history_t enable_history;
  swrite_t writes[MAX_SWRITES];
  int writes_len;
  segment_t seg;
  history_t ptr_history;
  history_t halt_history;
  int64_t lost_halts[MAX_LOST];
  int lost_len;
  int64_t event_cycles[EVENT_RING];
  int lost_event_cycles[EVENT_RING];
  int events_len;
} sess_rx_t;

/* response stream of the futures decoder: position in the current message and its bytes so far */
typedef struct {
  int have;
  int need;
  int stopped;
  int stopped_partial;
  int matched;
  template_t tmpl;
  uint8_t bytes[65536];
} rstream_t;

#define MAX_RESP 4096
#define RESP_DEPTH 256
#define RESP_GROUPS 32
#define CAPTURE_RING 64
#define HOST_COMMANDS 16

/* RESP_STATE bits */
#define STATE_PARTIAL 1
#define STATE_HELD 2
#define STATE_MALFORMED 4
#define STATE_STOPPED 8

/* a change of RESP_STATE bits, seen in reads from cycle `from` on */
typedef struct {
  int64_t from;
  int bits;
  int value;
} rchange_t;

/* a response capture of cycle c, no longer held from cycle `end` on (-1 while it stands), and the cycle of the
   bad verdict it applied (-1 for none) */
typedef struct {
  int64_t frame;
  int64_t c;
  int64_t end;
  int64_t bad_v;
} rcapture_t;

/* a response of the beat at n, put in the queue only once every input that can still drop it is known */
typedef struct {
  int64_t n;
  int64_t frame;
  int fid;
  int kind;
  uint64_t order_id;
  int32_t price;
  uint32_t size;
  uint32_t leaves;
  int held;
} rlater_t;

/* a finding of the response stream in the beat at n */
typedef struct {
  int64_t n;
  int64_t frame;
  int fid;
  int cause;
} rfinding_t;

#define LATER_RING 64
#define FINDING_RING 16
#define RESET_RING 64

typedef struct {
  int64_t c;
  int64_t frame;
  int fid;
  int kind;
  uint64_t order_id;
  int32_t price;
  uint32_t size;
  uint32_t leaves;
  int64_t v;
  int good;
  int64_t r;
} resp_t;

typedef struct {
  rstream_t live;
  rstream_t committed;
  rstream_t held;
  int settle;
  int64_t settle_frame;
  int settle_fid;
  int64_t settle_e;
  int64_t settle_drop;
  rlater_t later[LATER_RING];
  int later_head;
  int later_len;
  rfinding_t findings[FINDING_RING];
  int findings_head;
  int findings_len;
  int64_t beat;
  int beat_partial;
  int64_t resets[RESET_RING];
  int resets_len;
  int64_t reset_applied;
  int capture;
  int64_t capture_frame;
  int64_t capture_cycle;
  int64_t open_frame;
  int open_start;
  int open_next;
  int open_last;
  int open_first;
  int64_t open_cycle;
  int open_dropped;
  int open_stopped;
  int64_t open_drop;
  int64_t capture_drop;
  int restore_pending;
  int64_t restore_cycle;
  int64_t stopped_from;
  rchange_t *changes;
  int changes_len;
  int changes_cap;
  int partial;
  int malformed;
  rcapture_t captures[CAPTURE_RING];
  int captures_len;

  resp_t q[MAX_RESP];
  int head;
  int len;
  int64_t last_r;
  int64_t full_history_from[256];
  int full_history_value[256];
  int full_len;
  int64_t full_clear_a;
  int64_t lost_cycle;
  int overfill_contract[MAX_RESP];
  int overfill_side[MAX_RESP];
  int64_t overfill_cycle[MAX_RESP];
  int overfill_len;
  uint64_t pending[MAX_CONTRACTS][2];

  /* host fills and closes: the slot cycle x + 1 of each, in which no response leaves */
  int64_t host_slot[HOST_COMMANDS];
  int host_fill[HOST_COMMANDS];
  uint64_t host_id[HOST_COMMANDS];
  uint32_t host_qty[HOST_COMMANDS];
  int32_t host_price[HOST_COMMANDS];
  int host_len;
} resp_queue_t;

/* one order session with its response stream and queue: session 0 on port 2, session 1 on port 3 */
typedef struct {
  int session;
  int port;
  counts_t c;
  sess_rx_t s;
  resp_queue_t r;
} sess_t;

static sess_t sessions[NUM_SESSIONS];
static sess_t *cur = &sessions[0];

#define C (cur->c)
#define S (cur->s)
#define R (cur->r)

/* every entry point works on the session it names and restores the caller's */
#define ENTER(k) \
  sess_t *saved = cur; \
  cur = &sessions[(k) & 1]
#define LEAVE() cur = saved

static void local_session_port_count(int id, int64_t from);
static void local_resp_host_command(int64_t x, int fill, uint64_t id, uint32_t qty, int32_t price);
static void local_session_parser_drop(int header, int64_t d);
static void local_session_parser_clear(int64_t a);
static void local_session_host_write(int64_t h, int offset, uint32_t data, int strobe);
static int local_session_match(uint32_t src_ip, uint32_t dst_ip, int src_port, int dst_port, int64_t d);
static int local_session_segment(int64_t frame, int fid, tod_t stamp, int64_t d, const uint8_t *tcp, int length, int *skip);
static void local_session_tcp_checked(int64_t frame, int64_t c, int good);
static uint32_t local_session_recv_ptr(int64_t x);
static int local_session_halted(int64_t x);
static void local_resp_host_write(int64_t a, int offset, uint32_t data);
static int local_resp_queue_full(int64_t x);
static void local_session_payload_open(int64_t frame, int pay_start, int last_pay, int64_t first_cycle);
static void local_session_payload_bytes(int64_t frame, int last_byte);
static void local_session_payload_end(int64_t frame, int last_byte, int ending_beat);
static void local_resp_progress(int64_t n);
static int local_resp_overfill(int contract, int side, int64_t x);
static uint64_t local_resp_pending(int contract, int side);

static void count(int id, int64_t from)
{
  if (C.len == C.cap) {
    C.cap = C.cap ? 2 * C.cap : 65536;
    C.from = (int64_t *)realloc(C.from, sizeof(int64_t) * (size_t)C.cap);
    C.id = (int *)realloc(C.id, sizeof(int) * (size_t)C.cap);
  }
  C.from[C.len] = from;
  C.id[C.len++] = id;
}

/* a parser or decoder counter event of the session's port, visible in reads from cycle `from` on */
static void local_session_port_count(int id, int64_t from)
{
  count(id, from);
}

static int parser_counter(int id)
{
  return id == CNT_DROP_TCP || id == CNT_DROP_TCP_HEADER || (id >= PORT_FRAMES && id <= PORT_SHORT);
}

/* a tcp frame dropped by the parser's header or session check in its decision cycle d */
static void local_session_parser_drop(int header, int64_t d)
{
  count(header ? CNT_DROP_TCP_HEADER : CNT_DROP_TCP, d + 1);
}

static void local_session_parser_clear(int64_t a)
{
  if (C.parser_clears < MAX_CLEARS)
    C.parser_clear_from[C.parser_clears++] = a + 1;
}


static void history_set(history_t *h, int64_t from, uint32_t value)
{
  if (h->len && h->value[(h->head + h->len - 1) % HISTORY] == value)
    return;
  if (h->len == HISTORY) {
    h->head = (h->head + 1) % HISTORY;
    h->len--;
  }
  h->from[(h->head + h->len) % HISTORY] = from;
  h->value[(h->head + h->len) % HISTORY] = value;
  h->len++;
}

static uint32_t history_at(const history_t *h, int64_t x)
{
  uint32_t value = 0;
  for (int i = 0; i < h->len; i++) {
    int k = (h->head + i) % HISTORY;
    if (h->from[k] > x)
      break;
    value = h->value[k];
  }
  return value;
}

static void session_record(int64_t cycle, const segment_t *s, int kind);

/* kinds whose payload reaches the decoder and whose verdict moves the pointers */
static int admitted_kind(int kind)
{
  return kind == SEG_IN_ORDER || kind == SEG_FIN || kind == SEG_TRIMMED;
}

/* an admitted segment that ends in a FIN, and the other kinds that halt at a good verdict */
static int halts_when_good(const segment_t *s)
{
  if (admitted_kind(s->kind))
    return (s->flags & TCP_FIN) != 0;
  return s->kind == SEG_RESET || s->kind == SEG_OUT_OF_ORDER;
}

static uint64_t event_data(int kind, int cause, int fid, uint32_t seq)
{
  return (uint64_t)seq | (uint64_t)(fid & 0xF) << 32 | (uint64_t)(cause & 0xF) << 36 | (uint64_t)(kind & 7) << 40;
}

/* a halt of an unmarked lost response gives way to any other session event of its cycle */
static void session_log(int64_t cycle, int code, uint64_t data, int unmarked)
{
  int n = S.events_len < EVENT_RING ? S.events_len : EVENT_RING;
  int k;
  for (int i = 0; i < n; i++) {
    if (S.event_cycles[i] != cycle)
      continue;
    if (unmarked)
      return;
    if (S.lost_event_cycles[i])
      model_error("session event of cycle %lld meets a lost-response halt event placed before it", (long long)cycle);
  }
  k = S.events_len % EVENT_RING;
  S.event_cycles[k] = cycle;
  S.lost_event_cycles[k] = unmarked;
  S.events_len++;
  log_event(cycle, code, cur->session ? EV_SRC_SESSION1 : EV_SRC_SESSION, data);
}

void session_reset(void)
{
  for (int k = 0; k < NUM_SESSIONS; k++) {
    ENTER(k);
    cur->session = k;
    cur->port = k ? ORDER_PORT1 : FUT_PORT;
    memset(&S, 0, sizeof S);
    C.len = 0;
    C.clears = 0;
    C.parser_clears = 0;
    history_set(&S.ptr_history, M->reset_cycle, 0);
    history_set(&S.halt_history, M->reset_cycle, 0);
    history_set(&S.enable_history, M->reset_cycle, 0);
    S.restart = M->reset_cycle;
    S.link_checked = M->reset_cycle - 1;
    S.link_before = 0;
    LEAVE();
  }
}

/* the halt reads set from cycle `from`, and a failure goes to the failover unit when the halt was clear and the
   session enabled in the cycle before */
static void halt_set(int64_t from, int cause)
{
  if (!history_at(&S.halt_history, from - 1) && history_at(&S.enable_history, from - 1))
    fo_session_fail(cur->session, from, cause);
  if (!S.halted)
    S.halted_from = from;
  S.halted = 1;
  history_set(&S.halt_history, from, 1);
}

/* receive timer: restarted in cycle r, expiring in r + TIMEOUT */
static void timer_restart(int64_t r)
{
  if (r > S.restart) {
    S.restart = r;
    S.expired = 0;
  }
}

/* the timer is held restarted while the halt reads set, and the halt clear's own CONTROL write restarts it in the
   last halted cycle */
static int64_t timer_expiry(void)
{
  int64_t e = S.restart + (int64_t)S.timeout;
  if (!S.timeout || S.expired || !S.enable || (S.halted && e >= S.halted_from))
    return -1;
  return e;
}

/* session 1 loses port 3's link in n when it is enabled in n, the link is down in n, and in n - 1 the link was up,
   the session disabled or the unit in reset; the halt reads set from n + 1 */
static int64_t link_next(int64_t x)
{
  int64_t n = S.link_checked + 1;
  if (cur->session != 1 || !front_has_port3() || n + 1 > x || n > M->port[ORDER_PORT1].known)
    return -1;
  return n;
}

static void link_step(int64_t n)
{
  int up, enabled;
  enabled = (int)history_at(&S.enable_history, n);
  /* a disabled cycle needs no link state, and the front end keeps only the last few */
  if (!enabled) {
    S.link_before = 0;
    S.link_checked = n;
    return;
  }
  up = front_link_up(ORDER_PORT1, n);
  if (enabled && !up && (S.link_before || !history_at(&S.enable_history, n - 1) || n == M->reset_cycle)) {
    halt_set(n + 1, FAIL_LINK);
    session_log(n + 1, EV_SESSION_HALT, event_data(SEG_DROPPED, 9, 0, history_at(&S.ptr_history, n)), 1);
  }
  S.link_before = up;
  S.link_checked = n;
}

/* the verdict of the followed segment, taken at the edge that ends v */
static void verdict_edge(int64_t v)
{
  segment_t *s = &S.seg;
  if (admitted_kind(s->kind)) {
    if (s->good) {
      S.committed = S.speculative;
      history_set(&S.ptr_history, v + 1, S.committed);
    } else {
      S.speculative = S.committed;
    }
  }
  if (s->good)
    timer_restart(v);
  if (s->lost || (s->good && halts_when_good(s)))
    halt_set(v + 1, s->lost ? FAIL_LOST : s->kind == SEG_RESET ? FAIL_RESET : s->kind == SEG_OUT_OF_ORDER ? FAIL_GAP
                                                                                                   : FAIL_CLOSE);
  s->active = 0;
}

static void resp_segment_dropped(int64_t x, int64_t frame);

/* the bytes of data whose strobes are set, over old */
static uint32_t strobe_merge(uint32_t old, uint32_t data, int strobe)
{
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strobe >> i & 1)
      mask |= 0xFFu << (8 * i);
  return (old & ~mask) | (data & mask);
}

/* a write at the edge that ends a */
static void write_edge(const swrite_t *w)
{
  uint32_t d = w->data;
  if (w->offset == REG(SESSION_CONTROL)) {
    /* both control bits lie in byte 0 */
    if (w->strobe & 1) {
      S.enable = (int)FIELD(SESSION_CONTROL, ENABLE, d);
      history_set(&S.enable_history, w->a + 1, (uint32_t)S.enable);
      timer_restart(w->a);
      if (FIELD(SESSION_CONTROL, HALT_CLEAR, d)) {
        S.halted = 0;
        history_set(&S.halt_history, w->a + 1, 0);
      }
    }
  } else if (w->offset == REG(SESSION_TIMEOUT)) {
    S.timeout = strobe_merge(S.timeout, d, w->strobe);
    timer_restart(w->a);
  } else if (w->offset == REG(SESSION_LOCAL_IP)) {
    S.local_ip = strobe_merge(S.local_ip, d, w->strobe);
  } else if (w->offset == REG(SESSION_REMOTE_IP)) {
    S.remote_ip = strobe_merge(S.remote_ip, d, w->strobe);
  } else if (w->offset == REG(SESSION_PORTS)) {
    d = strobe_merge((uint32_t)S.local_port | (uint32_t)S.remote_port << 16, d, w->strobe);
    S.local_port = (int)FIELD(SESSION_PORTS, LOCAL, d);
    S.remote_port = (int)FIELD(SESSION_PORTS, REMOTE, d);
  } else if (w->offset == REG(SESSION_RCV_PTR)) {
    /* taken only while halted or disabled in the ack cycle, and the followed segment is forgotten */
    if (S.halted || !S.enable) {
      d = strobe_merge(S.committed, d, w->strobe);
      S.committed = S.speculative = d;
      history_set(&S.ptr_history, w->a + 1, d);
      if (S.seg.active && admitted_kind(S.seg.kind))
        resp_segment_dropped(w->a + 1, S.seg.frame);
      S.seg.active = 0;
    }
  }
}

static void findings_flush(void);
static int findings_busy;

static int verdict_known(int64_t *v)
{
  segment_t *s = &S.seg;
  int64_t at;
  int good;
  if (!s->active)
    return 0;
  if (s->v < 0) {
    if (!front_holder_verdict(cur->port, s->frame, s->d + 1, &at, &good))
      return 0;
    /* a pointer write acknowledged by the verdict cycle drops the segment, and such a write has reached the model
       once it has every input of cycle at - 3 */
    if (M->given < at - 2)
      return 0;
    /* a lost mark of a finding still held back goes first */
    if (findings_busy)
      return 0;
    findings_flush();
    /* a pointer write that may drop the segment by then goes first */
    for (int i = 0; i < S.writes_len; i++)
      if (S.writes[i].offset == REG(SESSION_RCV_PTR) && S.writes[i].a <= at)
        return 0;
    s->v = at;
    s->good = good;

    /* the verdict's record and halt event are placed as soon as the verdict is known */
    if (admitted_kind(s->kind))
      session_record(at + 1, s, good ? SEG_COMMITTED : SEG_DROPPED);
    if (s->lost)
      session_log(at + 1, EV_SESSION_HALT, event_data(s->kind, s->lost_cause, s->fid, s->seq), 0);
    else if (good && halts_when_good(s))
      session_log(at + 1, EV_SESSION_HALT, event_data(s->kind, 0, s->fid, s->seq), 0);
  }
  *v = s->v;
  return 1;
}

/* every change effective in cycle x or earlier */
static void session_to(int64_t x)
{
  for (;;) {
    int64_t v = -1;
    int have_verdict = verdict_known(&v) && v + 1 <= x;
    int64_t a = S.writes_len ? S.writes[0].a : -1;
    int have_write = S.writes_len && a + 1 <= x;
    int64_t p = S.lost_len ? S.lost_halts[0] : -1;
    int have_lost = S.lost_len && p + 1 <= x;
    int64_t e = timer_expiry();
    int have_expiry = e >= 0 && e + 1 <= x;
    int64_t n = link_next(x);
    /* a link cycle goes ahead of every change of a later cycle and behind those of its own edge */
    if (n >= 0 && (!have_write || n < a) && (!have_lost || n < p) && (!have_verdict || n < v) &&
        (!have_expiry || n < e)) {
      link_step(n);
      continue;
    }
    /* a restart in e wins over the expiry, and a lost response of the same edge takes the event */
    if (have_expiry && (!have_write || e < a) && (!have_lost || e < p) && (!have_verdict || e < v)) {
      S.expired = 1;
      halt_set(e + 1, FAIL_TIMEOUT);
      session_log(e + 1, EV_SESSION_HALT, event_data(SEG_DROPPED, 8, 0, history_at(&S.ptr_history, e)), 1);
      continue;
    }
    if (!have_verdict && !have_write && !have_lost) {
      if (n < 0)
        break;
      link_step(n);
      continue;
    }
    /* a halt set and a halt clear at one edge leave it set, so the write goes first */
    if (have_write && (!have_lost || a <= p) && (!have_verdict || a <= v)) {
      swrite_t w = S.writes[0];
      memmove(S.writes, S.writes + 1, sizeof(swrite_t) * (size_t)(S.writes_len - 1));
      S.writes_len--;
      write_edge(&w);
    } else if (have_lost && (!have_verdict || p <= v)) {
      memmove(S.lost_halts, S.lost_halts + 1, sizeof(int64_t) * (size_t)(S.lost_len - 1));
      S.lost_len--;
      halt_set(p + 1, FAIL_LOST);
    } else {
      verdict_edge(v);
    }
  }
}

static void local_session_host_write(int64_t h, int offset, uint32_t data, int strobe)
{
  int64_t a = h + CSR_REQ + 1;
  if (S.writes_len == MAX_SWRITES) {
    model_error("too many session writes ahead of the session");
    return;
  }
  if (offset == REG(SESSION_COUNTER_CLEAR)) {
    /* a clear at the edge that ends a wins over a count at that edge */
    if ((strobe & 1) && FIELD(SESSION_COUNTER_CLEAR, CLEAR, data) && C.clears < MAX_CLEARS)
      C.clear_from[C.clears++] = a + 1;
    return;
  }
  S.writes[S.writes_len].a = a;
  S.writes[S.writes_len].offset = offset;
  S.writes[S.writes_len].data = data;
  S.writes[S.writes_len].strobe = strobe;
  S.writes_len++;
}

static int local_session_match(uint32_t src_ip, uint32_t dst_ip, int src_port, int dst_port, int64_t d)
{
  session_to(d);
  return S.enable && src_ip == S.remote_ip && dst_ip == S.local_ip && src_port == S.remote_port &&
         dst_port == S.local_port;
}

static int32_t seq_diff(uint32_t x, uint32_t y)
{
  return (int32_t)(x - y);
}

/* the header of a session segment decided in cycle d; returns 1 when it is admitted, with the number of its
   payload bytes below the pointer in *skip */
static int local_session_segment(int64_t frame, int fid, tod_t stamp, int64_t d, const uint8_t *tcp, int length, int *skip)
{
  segment_t *s = &S.seg;
  uint32_t seq = (uint32_t)tcp[4] << 24 | (uint32_t)tcp[5] << 16 | (uint32_t)tcp[6] << 8 | tcp[7];
  uint32_t ack = (uint32_t)tcp[8] << 24 | (uint32_t)tcp[9] << 16 | (uint32_t)tcp[10] << 8 | tcp[11];
  int flags = tcp[13];
  int kind;
  uint32_t pointer;
  int64_t v = -1;
  int previous = 0;

  *skip = 0;
  session_to(d);

  /* the verdict of the segment before can be applied at the edge that ends d, after this classification */
  if (s->active) {
    if (verdict_known(&v) && v <= d) {
      previous = 1;
    } else {
      model_error("session segment of cycle %lld decided while the previous one awaits its verdict", (long long)d);
      s->active = 0;
    }
  }
  pointer = S.speculative;
  if (S.halted)
    kind = SEG_DROPPED;
  else if (flags & (TCP_RST | TCP_SYN))
    kind = SEG_RESET;
  else if (seq == pointer && (flags & TCP_FIN))
    kind = SEG_FIN;
  else if (seq == pointer)
    kind = SEG_IN_ORDER;
  else if (seq_diff(seq, pointer) > 0)
    kind = SEG_OUT_OF_ORDER;
  else if (seq_diff(seq + (uint32_t)length + ((flags & TCP_FIN) ? 1u : 0u), pointer) <= 0)
    kind = SEG_DUPLICATE;
  else
    kind = SEG_TRIMMED;
  if (previous)
    verdict_edge(v);

  memset(s, 0, sizeof *s);
  s->active = 1;
  s->frame = frame;
  s->fid = fid;
  s->stamp = stamp;
  s->d = d;
  s->kind = kind;
  s->seq = seq;
  s->ack = ack;
  s->flags = flags;
  s->length = length;
  s->v = -1;
  session_record(d + 2, s, kind);
  if (kind == SEG_OUT_OF_ORDER || kind == SEG_DUPLICATE)
    session_log(d + 2, EV_SEGMENT, event_data(kind, 0, fid, seq), 0);
  if (kind == SEG_DROPPED) {
    /* nothing follows a dropped segment's verdict */
    s->active = 0;
  }
  if (admitted_kind(kind)) {
    *skip = (int)(pointer - seq);
    S.speculative = seq + (uint32_t)length + ((flags & TCP_FIN) ? 1u : 0u);
    return 1;
  }
  return 0;
}

/* lost_i of cycle p from the port 2 decoder. The followed segment of that frame ID is marked and halts at its
   verdict with the cause of its first pulse, unless a pointer write taken in p drops it, and any other pulse
   halts at the edge that ends p. */
static void session_lost(int64_t p, int fid, int cause)
{
  segment_t *s = &S.seg;
  int taken = 0;
  session_to(p);
  for (int i = 0; i < S.writes_len; i++)
    if (S.writes[i].a == p && S.writes[i].offset == REG(SESSION_RCV_PTR) && (S.halted || !S.enable))
      taken = 1;
  model_note("responses of frame id %d lost in cycle %lld, cause %d", fid, (long long)p, cause);
  if (s->active && s->fid == fid && admitted_kind(s->kind) && !taken) {
    if (s->v >= 0)
      model_error("lost response of cycle %lld reported after its segment's verdict was placed", (long long)p);
    if (!s->lost)
      s->lost_cause = cause;
    s->lost = 1;
    return;
  }
  if ((S.halt_history.len && S.halt_history.from[(S.halt_history.head + S.halt_history.len - 1) % HISTORY] > p + 1) ||
      S.lost_len == MAX_LOST) {
    model_error("lost response of cycle %lld placed after the session passed that cycle", (long long)p);
    return;
  }
  S.lost_halts[S.lost_len++] = p;
  session_log(p + 1, EV_SESSION_HALT, event_data(SEG_DROPPED, cause, fid, history_at(&S.ptr_history, p)), 1);
}

/* tcp checksum of a segment, for the trace only: a failure reaches the session through the verdict */
static void local_session_tcp_checked(int64_t frame, int64_t c, int good)
{
  if (!good)
    model_note("session frame %lld failed its tcp checksum in cycle %lld", (long long)frame, (long long)c);
}

static uint32_t local_session_recv_ptr(int64_t x)
{
  session_to(x);
  return history_at(&S.ptr_history, x);
}

static int local_session_halted(int64_t x)
{
  session_to(x);
  return (int)history_at(&S.halt_history, x);
}

/* segment record on seg_rpt_o */
static void session_record(int64_t cycle, const segment_t *s, int kind)
{
  uint64_t beats[3];
  beats[0] = 0x04 | (uint64_t)(kind & 7) << 8 | (uint64_t)(cur->session & 1) << 11 | (uint64_t)(s->fid & 0xF) << 12 |
             (uint64_t)(s->flags & 0xFF) << 16 |
             (uint64_t)s->stamp.ns << 32;
  beats[1] = (uint64_t)s->seq | (uint64_t)s->ack << 32;
  beats[2] = (s->stamp.sec & 0xFFFFFFFFFFFFull) | (uint64_t)(s->length & 0xFFFF) << 48;
  stream_side_record_of(2, cur->session, cycle, beats, 3);
  count(kind & 7, cycle + 1);
}


void resp_reset(void)
{
  for (int k = 0; k < NUM_SESSIONS; k++) {
    ENTER(k);
    free(R.changes);
    memset(&R, 0, sizeof R);
    R.reset_applied = -1;
    R.beat = -1;
    R.stopped_from = -1;
    R.open_frame = -1;
    R.open_drop = -1;
    R.capture_drop = -1;
    R.last_r = M->reset_cycle;
    R.full_clear_a = -1;
    R.lost_cycle = -1;
    LEAVE();
  }
}

static void state_change(int64_t from, int bits, int value)
{
  if (R.changes_len == R.changes_cap) {
    R.changes_cap = R.changes_cap ? 2 * R.changes_cap : 1024;
    R.changes = (rchange_t *)realloc(R.changes, sizeof(rchange_t) * (size_t)R.changes_cap);
  }
  R.changes[R.changes_len].from = from;
  R.changes[R.changes_len].bits = bits;
  R.changes[R.changes_len++].value = value;
}

/* a finding freezes the stream, so partial keeps its value from before the beat of the finding */
static int stream_partial(const rstream_t *s)
{
  return s->stopped ? s->stopped_partial : s->have > 0;
}

/* partial and malformed of the live stream after the bytes of a beat at the input in cycle n */
static void stream_state(int64_t n)
{
  int partial = stream_partial(&R.live);
  int malformed = R.live.stopped != 0;
  if (partial != R.partial)
    state_change(n + 1, STATE_PARTIAL, partial ? STATE_PARTIAL : 0);
  if (malformed != R.malformed)
    state_change(n + 1, STATE_MALFORMED, malformed ? STATE_MALFORMED : 0);
  R.partial = partial;
  R.malformed = malformed;
}

/* the live stream replaced at the edge that ends cycle v */
static void stream_replaced(int64_t v)
{
  R.partial = stream_partial(&R.live);
  R.malformed = R.live.stopped != 0;
  state_change(v + 1, STATE_PARTIAL | STATE_MALFORMED,
               (R.partial ? STATE_PARTIAL : 0) | (R.malformed ? STATE_MALFORMED : 0));
}

/* RESP_RESET acknowledged in cycle a: the next tcp payload byte starts a message */
static void local_resp_host_write(int64_t a, int offset, uint32_t data)
{
  (void)data;
  if (offset == REG(DECODER_RESP_RESET)) {
    R.resets[R.resets_len++ % RESET_RING] = a;
    state_change(a + 1, STATE_PARTIAL | STATE_MALFORMED | STATE_STOPPED, 0);
    for (int i = 0; i < CAPTURE_RING; i++)
      if (R.captures[i].end < 0 && R.captures[i].c <= a)
        R.captures[i].end = a + 1;
  }
  else if (offset == REG(RISK_STATUS) && FIELD(RISK_STATUS, QUEUE_FULL, data))
    R.full_clear_a = a;
}

/* a RESP_RESET acknowledged in a cycle from lo to hi */
static int reset_within(int64_t lo, int64_t hi)
{
  for (int i = R.resets_len > RESET_RING ? R.resets_len - RESET_RING : 0; i < R.resets_len; i++)
    if (R.resets[i % RESET_RING] >= lo && R.resets[i % RESET_RING] <= hi)
      return 1;
  return 0;
}

/* the first RESP_RESET not yet applied, or INT64_MAX */
static int64_t reset_next(void)
{
  int64_t a = INT64_MAX;
  for (int i = R.resets_len > RESET_RING ? R.resets_len - RESET_RING : 0; i < R.resets_len; i++)
    if (R.resets[i % RESET_RING] > R.reset_applied && R.resets[i % RESET_RING] < a)
      a = R.resets[i % RESET_RING];
  return a;
}

/* RESP_RESET acknowledged in cycle a drops both copies of the stream, any held capture and a stop at the edge that
   ends a, and the next byte taken starts a message, also inside a segment */
static void resp_reset_apply(int64_t x)
{
  int64_t a = -1;
  for (int i = R.resets_len > RESET_RING ? R.resets_len - RESET_RING : 0; i < R.resets_len; i++)
    if (R.resets[i % RESET_RING] > R.reset_applied && R.resets[i % RESET_RING] < x &&
        R.resets[i % RESET_RING] > a)
      a = R.resets[i % RESET_RING];
  if (a < 0)
    return;
  R.reset_applied = a;
  R.partial = 0;
  R.malformed = 0;
  memset(&R.live, 0, sizeof R.live);
  memset(&R.committed, 0, sizeof R.committed);
  R.capture = 0;
  R.restore_pending = 0;
  R.open_dropped = 0;
  R.stopped_from = -1;
  for (int i = 0; i < CAPTURE_RING; i++)
    if (R.captures[i].end < 0 && R.captures[i].c <= a)
      R.captures[i].end = a + 1;
}

static void full_set(int64_t from, int value)
{
  if (R.full_len && R.full_history_value[R.full_len - 1] == value)
    return;
  if (R.full_len == 256) {
    memmove(R.full_history_from, R.full_history_from + 1, sizeof(int64_t) * 255);
    memmove(R.full_history_value, R.full_history_value + 1, sizeof(int) * 255);
    R.full_len--;
  }
  R.full_history_from[R.full_len] = from;
  R.full_history_value[R.full_len++] = value;
}

/* the queue-full halt in cycle x */
static int local_resp_queue_full(int64_t x)
{
  int value = 0;
  if (R.full_clear_a >= 0 && R.full_clear_a + 1 <= x) {
    if (R.lost_cycle != R.full_clear_a)
      full_set(R.full_clear_a + 1, 0);
    R.full_clear_a = -1;
  }
  for (int i = 0; i < R.full_len; i++) {
    if (R.full_history_from[i] > x)
      break;
    value = R.full_history_value[i];
  }
  return value;
}

/* verdicts of queued responses, once their frame has one; each leaves one cycle after the later of
   its verdict and the previous response */
static int64_t slot_skip(int64_t r)
{
  for (int i = R.host_len > HOST_COMMANDS ? R.host_len - HOST_COMMANDS : 0; i < R.host_len; i++)
    if (R.host_slot[i % HOST_COMMANDS] == r)
      return slot_skip(r + 1);
  return r;
}

static void resp_resolve(void)
{
  for (int i = R.head; i < R.len; i++) {
    resp_t *e = &R.q[i % MAX_RESP];
    int64_t at;
    int good;
    if (e->r >= 0)
      continue;
    if (!front_holder_verdict(cur->port, e->frame, e->c, &at, &good))
      return;
    e->v = at > e->c ? at : e->c;
    e->good = good;
    e->r = slot_skip(e->v + 1 > R.last_r + 1 ? e->v + 1 : R.last_r + 1);
    R.last_r = e->r;
    /* the back end's state at event cycle x is what checks of cycle x see, so the judgment of cycle u
       runs at u + 1, ahead of the releases applied in that cycle */
    ev_push(e->r + 3, -1, EVT_RESP_JUDGE, cur->session, 0, (int64_t)i, 0, NULL);
  }
}

/* a response on resp_i in cycle c */
static void resp_capture(int64_t c, int64_t frame, int fid, int kind, uint64_t order_id, int32_t price, uint32_t size,
                         uint32_t leaves)
{
  int level = 0, groups = 0, joins = 0;
  int64_t last_frame = -1;
  resp_resolve();
  for (int i = R.head; i < R.len; i++) {
    resp_t *e = &R.q[i % MAX_RESP];
    if (e->r >= 0 && e->r < c)
      continue;
    level++;
    if (e->frame != last_frame)
      groups++;
    last_frame = e->frame;
  }
  joins = level > 0 && last_frame == frame;
  if (level >= RESP_DEPTH || (!joins && groups >= RESP_GROUPS) || R.len - R.head >= MAX_RESP) {
    if (!resp_queue_full_of(0, c + 1) && !resp_queue_full_of(1, c + 1)) {
      int64_t at = c + 2;
      if (M->kill_pulse_cycle >= 0 && M->kill_pulse_cycle + 1 == at)
        at++;
      log_event(at, 0x32, EV_SRC_RISK_ALERT,
                (uint64_t)(fid & 0xF) | (uint64_t)(kind & 7) << 8 | (uint64_t)cur->session << 16);
    }
    full_set(c + 1, 1);
    count(CNT_RESP_LOST, c + 2);
    R.lost_cycle = c;
    model_note("response of cycle %lld lost at queue level %d", (long long)c, level);
    return;
  }
  {
    resp_t *e = &R.q[R.len % MAX_RESP];
    memset(e, 0, sizeof *e);
    e->c = c;
    e->frame = frame;
    e->fid = fid;
    e->kind = kind;
    e->order_id = order_id;
    e->price = price;
    e->size = size;
    e->leaves = leaves;
    e->v = -1;
    e->r = -1;
    R.len++;
  }
  resp_resolve();
}

static uint64_t rd_field(const uint8_t *b, int off, int width)
{
  uint64_t v = 0;
  for (int i = width - 1; i >= 0; i--)
    v = v << 8 | b[off + i];
  return v;
}

/* the held capture's verdict commits or restores the stream when it is on the broadcast by cycle x */
/* the held capture's verdict: its frame's own, or a bad one in the cycle of a session drop that names it first */
static int held_verdict(int64_t *at, int *good)
{
  int known = front_holder_verdict(cur->port, R.capture_frame, R.capture_cycle, at, good);
  if (R.capture_drop >= 0 && (!known || *at >= R.capture_drop)) {
    *at = R.capture_drop;
    *good = 0;
    return 1;
  }
  return known;
}

static int resp_capture_resolve(int64_t x)
{
  int64_t at;
  int good;
  rcapture_t *k;
  if (!R.capture)
    return 1;
  if (!held_verdict(&at, &good) || at > x)
    return 0;
  if (at < R.capture_cycle)
    at = R.capture_cycle;
  if (reset_next() <= at)
    return 0;
  R.capture = 0;
  k = &R.captures[(R.captures_len - 1) % CAPTURE_RING];
  if (k->end < 0)
    k->end = at + 1;
  if (good) {
    memcpy(&R.committed, &R.held, sizeof R.held);
  } else {
    k->bad_v = at;
    memcpy(&R.live, &R.committed, sizeof R.live);
    stream_replaced(at);
  }
  return 1;
}

static int resp_stopped(int64_t x)
{
  return R.stopped_from >= 0 && R.stopped_from <= x;
}

static void capture_hold(int64_t frame, int64_t c, const rstream_t *state)
{
  R.capture = 1;
  R.capture_frame = frame;
  R.capture_cycle = c;
  R.capture_drop = -1;
  memcpy(&R.held, state, sizeof *state);
  R.captures[R.captures_len % CAPTURE_RING].frame = frame;
  R.captures[R.captures_len % CAPTURE_RING].c = c;
  R.captures[R.captures_len % CAPTURE_RING].end = -1;
  R.captures[R.captures_len % CAPTURE_RING].bad_v = -1;
  R.captures_len++;
}

/* an admitted segment whose payload beats start in cycle first_cycle, decoded from byte pay_start on */
static void local_session_payload_open(int64_t frame, int pay_start, int last_pay, int64_t first_cycle)
{
  R.open_frame = frame;
  R.open_start = pay_start;
  R.open_next = pay_start;
  R.open_last = last_pay;
  R.open_first = 1;
  R.open_cycle = first_cycle;
  R.open_dropped = 0;
  R.open_stopped = 0;
  R.open_drop = -1;
}

static void resp_settle(void);

/* the segment's first byte at the decoder input in cycle n */
static void payload_first(int64_t n)
{
  /* the capture of the segment before is settled, and RESP_RESET drops both copies of the stream, any held
     capture and a stop */
  resp_settle();
  resp_reset_apply(n);
}

/* a bad verdict of the held capture restores the live stream at the edge that ends its cycle */
static void restore_apply(void)
{
  if (!R.restore_pending)
    return;
  R.restore_pending = 0;
  memcpy(&R.live, &R.committed, sizeof R.live);
  stream_replaced(R.restore_cycle);
}

/* stream stop of a segment open across a bad verdict applied in v, in v or in v + 1 when its payload starts then */
/* a RESP_RESET of the stop cycle wins, and a stream already stopped gives no second pulse */
static void stop_behind_verdict(int fid)
{
  int64_t s = R.open_cycle > R.restore_cycle ? R.open_cycle : R.restore_cycle;
  if (R.open_stopped)
    return;
  R.open_stopped = 1;
  if (reset_within(s, s) || resp_stopped(s))
    return;
  model_note("response stream stopped in cycle %lld behind the bad verdict of cycle %lld", (long long)s,
             (long long)R.restore_cycle);
  R.stopped_from = s + 1;
  state_change(s + 1, STATE_STOPPED, STATE_STOPPED);
  session_lost(s + 1, fid, 7);
}

/* held capture's verdict against a beat at the decoder input in cycle n (0 decoded, 1 findings only, 2 dropped) */
/* a bad verdict applied in v drops the responses of the beats of v - 2 to v, but the findings of v - 2 and v - 1
   still stand because they come by v */
static int held_verdict_beat(int64_t n, int fid)
{
  int64_t at;
  int good;
  if (R.capture && held_verdict(&at, &good) && (at > R.capture_cycle ? at : R.capture_cycle) < reset_next()) {
    int64_t v = at > R.capture_cycle ? at : R.capture_cycle;
    if (good && v <= n) {
      resp_capture_resolve(v);
    } else if (!good && v - 2 <= n) {
      rcapture_t *k = &R.captures[(R.captures_len - 1) % CAPTURE_RING];
      if (k->end < 0)
        k->end = v + 1;
      k->bad_v = v;
      R.capture = 0;
      R.restore_pending = 1;
      R.restore_cycle = v;
      R.open_dropped = R.open_cycle <= v + 1;
    }
  }
  if (!R.open_dropped) {
    restore_apply();
    return 0;
  }
  if (n <= R.restore_cycle)
    return n < R.restore_cycle ? 1 : 2;
  stop_behind_verdict(fid);
  return 2;
}

static void finding_report(const rfinding_t *f)
{
  session_lost(f->n + 1, f->fid, f->cause);
  count(PORT_MALFORMED, f->n + 2);
  front_verdict_flag_late(cur->port, f->frame, f->n + 2);
  front_decoder_event(cur->port, f->n + 2, EV_MALFORMED, (uint64_t)(f->fid & 0xF) << 4 | (uint64_t)f->cause << 24);
}

/* findings wait for every input of cycle n - 2, because a RESP_RESET acknowledged in n leaves the beat at n
   unchecked and its write can reach the model after the blocks that give that beat */
static void findings_flush(void)
{
  if (findings_busy)
    return;
  findings_busy = 1;
  while (R.findings_len && M->given > R.findings[R.findings_head].n - 2) {
    rfinding_t f = R.findings[R.findings_head];
    R.findings_head = (R.findings_head + 1) % FINDING_RING;
    R.findings_len--;
    if (reset_within(f.n, f.n))
      model_note("finding of the beat of cycle %lld dropped by RESP_RESET", (long long)f.n);
    else
      finding_report(&f);
  }
  findings_busy = 0;
}

static void resp_finding(int64_t n, int64_t frame, int fid, int cause)
{
  if (R.findings_len == FINDING_RING) {
    model_error("too many findings waiting for their inputs");
    return;
  }
  {
    rfinding_t *f = &R.findings[(R.findings_head + R.findings_len) % FINDING_RING];
    f->n = n;
    f->frame = frame;
    f->fid = fid;
    f->cause = cause;
  }
  R.findings_len++;
  findings_flush();
}

/* the open segment's bytes up to last_byte, decoded into responses as their beats arrive */
static void resp_decode(int64_t frame, int last_byte)
{
  static const int width[NUM_FIELDS] = {4, 4, 4, 1, 8, 4};
  port_t *pt = &M->port[cur->port];
  rstream_t *s = &R.live;
  int last = last_byte < R.open_last ? last_byte : R.open_last;
  int first = R.open_next;
  int fid = pt->ring[frame % FRAME_RING].id;
  int held = 0;
  if (last < first)
    return;
  R.open_next = last + 1;
  if (R.open_first) {
    R.open_first = 0;
    payload_first(pt->beat_cycle[first / 8]);
  }

  for (int x = first; x <= last; x++) {
    int64_t n = pt->beat_cycle[x / 8];
    if (n != R.beat || x == first) {
      session_to(n);
      resp_reset_apply(n);
      held = R.open_drop >= 0 && n >= R.open_drop ? 2 : held_verdict_beat(n, fid);

      /* nothing of a stopped stream is decoded until RESP_RESET, which drops the beats of its cycle and the two
         before, whose findings still stand */
      if (resp_stopped(n) || reset_within(n, n))
        held = 2;
      else if (!held && reset_within(n + 1, n + 2))
        held = 1;
      if (n != R.beat) {
        R.beat = n;
        R.beat_partial = s->have > 0;
      }
    }
    if (s->stopped)
      break;
    if (held == 2)
      continue;
    s->stopped_partial = R.beat_partial;
    s->bytes[s->have++] = pt->buf[x];
    if (s->have == 2) {
      int length = (int)rd_field(s->bytes, 0, 2);
      if (length < 8) {
        s->stopped = 1;
        resp_finding(n, frame, fid, 5);
      } else {
        s->need = length;
      }
    } else if (s->have == 3) {
      /* the template in force at the type byte decodes the whole message */
      int type = s->bytes[2];
      s->matched = 0;
      for (int i = 0; i < NUM_TEMPLATES; i++) {
        if (pt->type_valid[i] && pt->tmpl[i].valid && pt->type_value[i] == type) {
          s->matched = 1;
          s->tmpl = pt->tmpl[i];
          if (s->need < pt->tmpl[i].extent) {
            s->stopped = 1;
            resp_finding(n, frame, fid, 6);
          }
          break;
        }
      }
    }
    if (s->stopped) {
      stream_state(n);
      break;
    }
    if (s->have >= 3 && s->have == s->need) {
      const template_t *t = &s->tmpl;
      if (s->matched && t->kind >= KIND_ACCEPTED && t->kind <= KIND_REJECT && !held) {
        rlater_t *r = &R.later[(R.later_head + R.later_len) % LATER_RING];
        uint64_t value[NUM_FIELDS];
        for (int k = 0; k < NUM_FIELDS; k++)
          value[k] = t->enable[k] ? rd_field(s->bytes, t->offset[k], width[k]) : 0;
        if (R.later_len == LATER_RING) {
          model_error("too many responses waiting for their inputs");
        } else {
          r->n = n;
          r->frame = frame;
          r->fid = fid;
          r->kind = t->kind;
          r->order_id = value[FLD_ORDER_ID];
          r->price = (int32_t)(uint32_t)value[FLD_PRICE];
          r->size = (uint32_t)value[FLD_SIZE];
          r->leaves = (uint32_t)value[FLD_LEAVES];
          r->held = R.capture ? R.captures_len - 1 : -1;
          R.later_len++;
        }
      }
      s->have = 0;
      s->need = 0;
    }
    stream_state(n);
  }
}

static void local_session_payload_bytes(int64_t frame, int last_byte)
{
  if (frame == R.open_frame)
    resp_decode(frame, last_byte);
}

/* the segment ends with its ending beat; the frame can end before the segment does */
/* drop_i of cycle x from the session: the open segment of that frame takes nothing more and its capture is bad, and
   a held capture of that frame takes a bad verdict in x */
static void resp_segment_dropped(int64_t x, int64_t frame)
{
  model_note("segment of frame %lld dropped by the session in cycle %lld", (long long)frame, (long long)x);
  if (frame == R.open_frame)
    R.open_drop = x;
  else if (R.settle && frame == R.settle_frame)
    R.settle_drop = x;
  else if (R.capture && frame == R.capture_frame)
    R.capture_drop = x;
}

static void local_session_payload_end(int64_t frame, int last_byte, int ending_beat)
{
  port_t *pt = &M->port[cur->port];
  int fid;
  if (frame != R.open_frame)
    return;
  resp_decode(frame, last_byte);
  if (R.open_first) {
    R.open_first = 0;
    payload_first(pt->beat_cycle[ending_beat]);
  }
  session_to(pt->beat_cycle[ending_beat]);
  R.open_frame = -1;
  fid = pt->ring[frame % FRAME_RING].id;

  /* an ending beat after the bad verdict, with none of the segment's bytes decoded after it */
  held_verdict_beat(pt->beat_cycle[ending_beat], fid);
  R.settle = 1;
  R.settle_frame = frame;
  R.settle_fid = fid;
  R.settle_e = pt->beat_cycle[ending_beat];
  R.settle_drop = R.open_drop;
  R.open_drop = -1;
}

/* capture in cycle c of the segment that ended at e, settled once every input up to c - 2 is in */
/* in c a good verdict of this capture commits its state over the held capture's, and either bad verdict restores
   the committed copy that results */
static void resp_settle(void)
{
  int64_t at;
  int good;
  int64_t frame = R.settle_frame;
  int fid = R.settle_fid;
  int64_t capture = R.settle_e + 4;
  int held, held_known = 0, held_good = 0, own_known, own_good;
  if (!R.settle)
    return;
  session_to(capture);
  R.settle = 0;
  resp_reset_apply(R.settle_e);
  held_verdict_beat(R.settle_e, fid);
  restore_apply();
  resp_capture_resolve(capture - 1);

  /* RESP_RESET drops the captures of ending beats from its cycle back to three cycles before, and one in its own
     cycle is cleared with the rest */
  if (reset_within(R.settle_e, capture)) {
    resp_reset_apply(capture + 1);
    return;
  }

  held = R.capture;
  if (held && held_verdict(&at, &good) && at <= capture) {
    held_known = 1;
    held_good = good;
  }
  own_known = R.settle_drop >= 0 || (front_holder_verdict(cur->port, frame, capture, &at, &good) && at <= capture);
  own_good = R.settle_drop < 0 && own_known && good;
  if (R.settle_drop >= 0)
    model_note("capture of cycle %lld of a dropped segment applied as bad", (long long)capture);

  /* a capture still held here with no verdict on the broadcast stops the stream, and its frame ID goes to the
     session in the next cycle */
  if (held && !held_known) {
    if (!resp_stopped(capture)) {
      model_note("response stream stopped in cycle %lld, capture of frame %lld still held", (long long)capture,
                 (long long)R.capture_frame);
      R.stopped_from = capture + 1;
      state_change(capture + 1, STATE_STOPPED, STATE_STOPPED);
      session_lost(capture + 1, fid, 7);
    }
  }

  if (held_known) {
    rcapture_t *k = &R.captures[(R.captures_len - 1) % CAPTURE_RING];
    if (k->end < 0)
      k->end = capture + 1;
    if (held_good)
      memcpy(&R.committed, &R.held, sizeof R.held);
    else
      k->bad_v = capture;
    R.capture = 0;
  }
  if (own_known && own_good)
    memcpy(&R.committed, &R.live, sizeof R.live);
  if ((held_known && !held_good) || (own_known && !own_good)) {
    memcpy(&R.live, &R.committed, sizeof R.live);
    stream_replaced(capture);
  }

  /* a capture whose verdict is not known in its cycle takes the held one's place */
  if (!own_known) {
    if (R.capture)
      R.captures[(R.captures_len - 1) % CAPTURE_RING].end = capture + 1;
    capture_hold(frame, capture, &R.live);
  }
}

/* responses whose beat lies in the three cycles that end with a bad verdict of the capture held at the beat are
   dropped, the others go to the queue */
static void resp_flush(int64_t n)
{
  while (R.later_len) {
    rlater_t *r = &R.later[R.later_head];
    int64_t v = -1;
    if (r->n + 1 > n)
      break;
    if (r->held >= 0 && r->held > R.captures_len - CAPTURE_RING) {
      const rcapture_t *k = &R.captures[r->held % CAPTURE_RING];
      int64_t at;
      int good;
      v = k->bad_v;
      if (v < 0 && R.capture && r->held == R.captures_len - 1 && held_verdict(&at, &good) && !good)
        v = at > R.capture_cycle ? at : R.capture_cycle;
    }
    R.later_head = (R.later_head + 1) % LATER_RING;
    R.later_len--;
    if ((v >= 0 && v - 2 <= r->n && r->n <= v) || reset_within(r->n, r->n + 2)) {
      model_note("response of the beat of cycle %lld dropped by a restore", (long long)r->n);
      continue;
    }
    count(CNT_RESP_SENT, r->n + 4);
    resp_capture(r->n + 3, r->frame, r->fid, r->kind, r->order_id, r->price, r->size, r->leaves);
  }
}

/* RESP_STATE as a read in cycle x returns it */
static int resp_state(int64_t x)
{
  int64_t at;
  int good;
  int value = 0;
  int64_t best[4] = {INT64_MIN, INT64_MIN, INT64_MIN, INT64_MIN};
  if (R.restore_pending && R.restore_cycle < x)
    restore_apply();
  session_to(x);
  if (R.capture && held_verdict(&at, &good) && at < x)
    resp_capture_resolve(at);
  resp_reset_apply(x);

  for (int i = 0; i < R.changes_len; i++) {
    const rchange_t *e = &R.changes[i];
    if (e->from > x)
      continue;
    for (int b = 0; b < 4; b++) {
      if (!(e->bits >> b & 1))
        continue;
      if (e->from >= best[b]) {
        best[b] = e->from;
        value = (value & ~(1 << b)) | (e->value & (1 << b));
      }
    }
  }

  /* a capture is held from the cycle after it until its verdict has been applied or another took its place */
  for (int i = 0; i < CAPTURE_RING && i < R.captures_len; i++) {
    const rcapture_t *k = &R.captures[i];
    int64_t end = k->end;
    if (end < 0 && front_holder_verdict(cur->port, k->frame, k->c, &at, &good))
      end = (at > k->c ? at : k->c) + 1;
    if (k->c < x && (end < 0 || x < end))
      value |= STATE_HELD;
  }
  return value;
}

/* the port 2 front end has stepped cycle n: responses of beats up to n - 1 and the capture of cycle n + 1 are
   settled */
static void local_resp_progress(int64_t n)
{
  int64_t v;
  findings_flush();
  verdict_known(&v);
  if (R.settle && R.settle_e + 3 <= n)
    resp_settle();
  resp_flush(n);
  resp_resolve();
}

/* a fill of `size` or a done on an entry judged in u, as the totals see them from u + 2 */
static void entry_apply(int entry, int done, uint32_t size, int overfill, int64_t u)
{
  uint64_t remaining = M->entry_qty[entry];
  int side = M->entry_side[entry];
  if (!done) {
    uint64_t moved = size < remaining ? size : remaining;
    M->entry_qty[entry] = remaining - moved;
    R.pending[M->entry_contract[entry]][side] += moved;
    ev_push(u + 2, PRIO_DECIDE, EVT_RESP_TOTALS, entry, side | cur->session << 1, (int64_t)moved, size, NULL);
    if (overfill && R.overfill_len < MAX_RESP) {
      R.overfill_contract[R.overfill_len] = M->entry_contract[entry];
      R.overfill_side[R.overfill_len] = side;
      R.overfill_cycle[R.overfill_len++] = u + 1;
    }
  } else {
    M->entry_open &= ~(1ull << entry);
    M->entry_qty[entry] = 0;
    R.pending[M->entry_contract[entry]][side] += remaining;
    ev_push(u + 2, PRIO_DECIDE, EVT_RESP_TOTALS, entry, side | cur->session << 1, (int64_t)remaining, 0, NULL);
  }
}

static int entry_orphan_at(int entry, int64_t u)
{
  return M->entry_orphan[entry] && M->entry_orphan_from[entry] <= u;
}

/* the early count loaded at the latest down cycle before u is nonzero exactly while the responses captured
   before that cycle are judged, because the queue keeps arrival order, and the early mark is set for the entries
   flagged at that cycle */
static int early_orphan_at(int entry, int64_t c, int64_t u)
{
  int64_t down = fo_latest_down(cur->session, u - 1);
  return down >= 0 && c < down && M->entry_orphan[entry] && M->entry_orphan_from[entry] == down + 1;
}

/* response record of the current queue, with its session and not-applied bits */
static void resp_record(int64_t y, int kind, int fid, int outcome, uint32_t leaves, uint64_t order_id, int32_t price,
                        uint32_t size, int not_applied)
{
  uint64_t beats[3];
  beats[0] = 0x03 | (uint64_t)(kind & 7) << 8 | (uint64_t)(fid & 0xF) << 12 | (uint64_t)(outcome & 0xF) << 16 |
             (uint64_t)(cur->session & 1) << RESP_REC_SESSION_BIT |
             (uint64_t)(not_applied & 1) << RESP_REC_NOT_APPLIED_BIT | (uint64_t)leaves << 32;
  beats[1] = order_id;
  beats[2] = (uint64_t)(uint32_t)price | (uint64_t)size << 32;
  stream_side_record_of(1, cur->session, y, beats, 3);
}

/* judged in cycle u against the order table of cycle u */
static void resp_judge(int index, int64_t u)
{
  resp_t *e = &R.q[index % MAX_RESP];
  int entry = (int)(e->order_id & 0x3F);
  uint64_t counter = e->order_id >> 6;
  int outcome;
  uint64_t remaining = M->entry_qty[entry];
  int open = (M->entry_open >> entry & 1) && M->entry_visible[entry] <= u;
  /* the tag belongs to the capture cycle, whose failover state is settled by now */
  int tagged = fo_failed(cur->session, e->c) || fo_down(cur->session, e->c);
  if (!e->good)
    outcome = 2;
  else if (e->kind < KIND_ACCEPTED || e->kind > KIND_REJECT)
    outcome = 5;
  else if (!open || M->entry_session[entry] != cur->session)
    outcome = 3;
  else if (M->entry_counter[entry] != counter)
    outcome = 4;
  else if (entry_orphan_at(entry, u) && !early_orphan_at(entry, e->c, u))
    outcome = 6;
  else if (e->kind == KIND_FILL && e->size > remaining)
    outcome = 1;
  else
    outcome = 0;

  if (!tagged && outcome <= 1 && e->kind == KIND_FILL)
    entry_apply(entry, 0, e->size, outcome == 1, u);
  else if (!tagged && outcome == 0 && e->kind >= KIND_DONE)
    entry_apply(entry, 1, 0, 0, u);
  if (tagged || outcome == 6)
    fo_count(cur->session, FO_CNT_NOT_APPLIED, u + 2);
  else
    count(outcome <= 1 ? CNT_RESP_APPLIED : outcome == 2 ? CNT_RESP_DROPPED : CNT_RESP_IGNORED, u + 2);
  if (M->kill_pulse_cycle == u)
    count(CNT_KILL_JUDGED, u + 1);
  model_note("response %d kind %d order %llx outcome %d%s in cycle %lld", index, e->kind,
             (unsigned long long)e->order_id, outcome, tagged ? " not applied" : "", (long long)u);

  resp_record(u + 1, e->kind, e->fid, outcome, e->leaves, e->order_id, e->price, e->size, tagged);
  while (R.head < R.len && R.q[R.head % MAX_RESP].r >= 0 && R.head <= index)
    R.head++;
}

/* host fill or close k, judged in u = x + 3 */
static void host_judge(int k, int64_t u)
{
  int i = k % HOST_COMMANDS;
  uint64_t id = R.host_id[i];
  int entry = (int)(id & 0x3F);
  int fill = R.host_fill[i];
  int open = (M->entry_open >> entry & 1) && M->entry_visible[entry] <= u;
  int known = open && M->entry_session[entry] == cur->session && M->entry_counter[entry] == id >> 6 &&
              entry_orphan_at(entry, u);
  int outcome = !known ? 3 : fill ? 7 : 8;
  if (known && fill)
    entry_apply(entry, 0, R.host_qty[i], R.host_qty[i] > M->entry_qty[entry], u);
  else if (known)
    entry_apply(entry, 1, 0, 0, u);
  fo_count(0, known ? FO_CNT_HOST_RESOLVED : FO_CNT_HOST_UNKNOWN, u + 2);
  model_note("host %s of order %llx outcome %d in cycle %lld", fill ? "fill" : "close", (unsigned long long)id,
             outcome, (long long)u);
  resp_record(u + 1, fill ? KIND_FILL : KIND_DONE, 0, outcome, 0, id, fill ? R.host_price[i] : 0,
              fill ? R.host_qty[i] : 0, 0);
}

/* a HOST_FILL or HOST_CLOSE acknowledged in x takes slot x + 1 of the queue, and the responses not yet judged that
   would leave from x + 1 on move behind it */
static void local_resp_host_command(int64_t x, int fill, uint64_t id, uint32_t qty, int32_t price)
{
  int k = R.host_len % HOST_COMMANDS;
  int64_t slot = x + 1;
  int64_t previous = -1;
  R.host_slot[k] = slot;
  R.host_fill[k] = fill;
  R.host_id[k] = id;
  R.host_qty[k] = qty;
  R.host_price[k] = price;
  ev_push(x + 4, -1, EVT_RESP_JUDGE, cur->session, 1, (int64_t)R.host_len, 0, NULL);
  R.host_len++;
  for (int i = R.head; i < R.len; i++) {
    resp_t *e = &R.q[i % MAX_RESP];
    if (e->r < 0)
      break;
    if (e->r < slot) {
      previous = e->r;
      continue;
    }
    e->r = slot_skip(e->v + 1 > previous + 1 ? e->v + 1 : previous + 1);
    previous = e->r;
    R.last_r = e->r;
    ev_push(e->r + 3, -1, EVT_RESP_JUDGE, cur->session, 0, (int64_t)i, 0, NULL);
  }
}

/* an overfill of the contract and side reaches the totals at the edge that ends x - 1 */
static int local_resp_overfill(int contract, int side, int64_t x)
{
  for (int i = 0; i < R.overfill_len; i++)
    if (R.overfill_contract[i] == contract && R.overfill_side[i] == side && R.overfill_cycle[i] == x)
      return 1;
  return 0;
}

void resp_event(event_t *ev)
{
  ENTER(ev->type == EVT_RESP_JUDGE ? ev->a : ev->b >> 1);
  if (ev->type == EVT_RESP_JUDGE && ev->b) {
    host_judge((int)ev->c, ev->cycle - 1);
  } else if (ev->type == EVT_RESP_JUDGE) {
    /* a judgment moved behind a host slot leaves its old event behind */
    if (R.q[ev->c % MAX_RESP].r + 3 == ev->cycle)
      resp_judge((int)ev->c, ev->cycle - 1);
  } else if (ev->type == EVT_RESP_TOTALS) {
    int entry = ev->a;
    int c = M->entry_contract[entry];
    uint64_t moved = (uint64_t)ev->c;
    uint64_t size = ev->d;
    R.pending[c][ev->b & 1] -= moved;
    if ((ev->b & 1) == 0) {
      M->open_buy[c] -= moved;
      M->position[c] += (int64_t)size;
    } else {
      M->open_sell[c] -= moved;
      M->position[c] -= (int64_t)size;
    }
    M->position[c] = (int64_t)((uint64_t)M->position[c] << 16) >> 16;
  }
  LEAVE();
}

/* quantity out of the entries whose totals change at the next edge */
static uint64_t local_resp_pending(int contract, int side)
{
  return R.pending[contract][side];
}

/* a counter as a read in cycle x returns it */
static uint32_t counter_at(int id, int64_t x)
{
  int64_t clear = -1;
  uint64_t n = 0;
  if (id == CNT_RESP_LEVEL) {
    resp_resolve();
    for (int i = R.head; i < R.len; i++) {
      const resp_t *e = &R.q[i % MAX_RESP];
      if (e->c < x && (e->r < 0 || e->r >= x))
        n++;
    }
    return (uint32_t)n;
  }
  if (id < 8)
    for (int i = 0; i < C.clears; i++)
      if (C.clear_from[i] <= x && C.clear_from[i] > clear)
        clear = C.clear_from[i];
  if (parser_counter(id))
    for (int i = 0; i < C.parser_clears; i++)
      if (C.parser_clear_from[i] <= x && C.parser_clear_from[i] > clear)
        clear = C.parser_clear_from[i];
  for (int i = 0; i < C.len; i++)
    if (C.id[i] == id && C.from[i] <= x && C.from[i] > clear)
      n++;
  /* the session's and the parser's counters saturate, the others wrap */
  if ((id < 8 || parser_counter(id)) && n > 0xFFFFFFFFull)
    n = 0xFFFFFFFFull;
  return (uint32_t)n;
}

static int summed_counter(int id);

long long lpt_model_session_counter(long long now, int id)
{
  long long value = 0;
  model_lock();
  if (M && id >= 0 && id < NUM_COUNTERS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = counter_at(id, now);
    if (summed_counter(id)) {
      ENTER(1);
      value = (uint32_t)(value + counter_at(id, now));
      LEAVE();
    }
  }
  model_unlock();
  return value;
}

int lpt_model_resp_state(long long now)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = resp_state(now);
  }
  model_unlock();
  return value;
}

void lpt_model_drop_done(int port, int id)
{
  model_lock();
  if (M && port >= 0 && (port < NUM_PORTS || (port == ORDER_PORT1 && front_has_port3())))
    front_drop_done(port, id);
  model_unlock();
}

/* the cycle of the done of the last frame of the port with this id, taken away or not, or -1 */
long long lpt_model_done_cycle(int port, int id)
{
  long long value = -1;
  model_lock();
  if (M && port >= 0 && (port < NUM_PORTS || (port == ORDER_PORT1 && front_has_port3())))
    value = front_done_cycle(port, id);
  model_unlock();
  return value;
}

uint32_t lpt_model_recv_ptr(long long now)
{
  uint32_t value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = local_session_recv_ptr(now);
  }
  model_unlock();
  return value;
}

/* position (which 0), open buy (1) and open sell (2) quantity of a contract as a read in cycle now returns them */
long long lpt_model_risk_total(long long now, int contract, int which)
{
  long long value = 0;
  model_lock();
  if (M && contract >= 0 && contract < MAX_CONTRACTS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = which == 0 ? (long long)M->position[contract] :
            which == 1 ? (long long)M->open_buy[contract] : (long long)M->open_sell[contract];
  }
  model_unlock();
  return value;
}

void lpt_model_late_done(int port, int id, long long cycle)
{
  model_lock();
  if (M && port >= 0 && (port < NUM_PORTS || (port == ORDER_PORT1 && front_has_port3())))
    front_late_done(port, id, cycle);
  model_unlock();
}

/* entry points by session */
void session_port_count_of(int session, int id, int64_t from)
{
  ENTER(session);
  local_session_port_count(id, from);
  LEAVE();
}

void session_port_count(int id, int64_t from)
{
  session_port_count_of(0, id, from);
}

void session_parser_drop_of(int session, int header, int64_t d)
{
  ENTER(session);
  local_session_parser_drop(header, d);
  LEAVE();
}

void session_parser_drop(int header, int64_t d)
{
  session_parser_drop_of(0, header, d);
}

void session_parser_clear_of(int session, int64_t a)
{
  ENTER(session);
  local_session_parser_clear(a);
  LEAVE();
}

void session_parser_clear(int64_t a)
{
  session_parser_clear_of(0, a);
}

void session_host_write_of(int session, int64_t h, int offset, uint32_t data, int strobe)
{
  ENTER(session);
  local_session_host_write(h, offset, data, strobe);
  LEAVE();
}

void session_host_write(int64_t h, int offset, uint32_t data, int strobe)
{
  session_host_write_of(0, h, offset, data, strobe);
}

int session_match_of(int session, uint32_t src_ip, uint32_t dst_ip, int src_port, int dst_port, int64_t d)
{
  int value;
  ENTER(session);
  value = local_session_match(src_ip, dst_ip, src_port, dst_port, d);
  LEAVE();
  return value;
}

int session_match(uint32_t src_ip, uint32_t dst_ip, int src_port, int dst_port, int64_t d)
{
  return session_match_of(0, src_ip, dst_ip, src_port, dst_port, d);
}

int session_segment_of(int session, int64_t frame, int fid, tod_t stamp, int64_t d, const uint8_t *tcp, int length, int *skip)
{
  int value;
  ENTER(session);
  value = local_session_segment(frame, fid, stamp, d, tcp, length, skip);
  LEAVE();
  return value;
}

int session_segment(int64_t frame, int fid, tod_t stamp, int64_t d, const uint8_t *tcp, int length, int *skip)
{
  return session_segment_of(0, frame, fid, stamp, d, tcp, length, skip);
}

void session_tcp_checked_of(int session, int64_t frame, int64_t c, int good)
{
  ENTER(session);
  local_session_tcp_checked(frame, c, good);
  LEAVE();
}

void session_tcp_checked(int64_t frame, int64_t c, int good)
{
  session_tcp_checked_of(0, frame, c, good);
}

uint32_t session_recv_ptr_of(int session, int64_t x)
{
  uint32_t value;
  ENTER(session);
  value = local_session_recv_ptr(x);
  LEAVE();
  return value;
}

uint32_t session_recv_ptr(int64_t x)
{
  return session_recv_ptr_of(0, x);
}

int session_halted_of(int session, int64_t x)
{
  int value;
  ENTER(session);
  value = local_session_halted(x);
  LEAVE();
  return value;
}

int session_halted(int64_t x)
{
  return session_halted_of(0, x);
}

void resp_host_write_of(int session, int64_t a, int offset, uint32_t data)
{
  ENTER(session);
  local_resp_host_write(a, offset, data);
  LEAVE();
}

void resp_host_write(int64_t a, int offset, uint32_t data)
{
  resp_host_write_of(0, a, offset, data);
}

int resp_queue_full_of(int session, int64_t x)
{
  int value;
  ENTER(session);
  value = local_resp_queue_full(x);
  LEAVE();
  return value;
}

int resp_queue_full(int64_t x)
{
  return resp_queue_full_of(0, x);
}

void session_payload_open_of(int session, int64_t frame, int pay_start, int last_pay, int64_t first_cycle)
{
  ENTER(session);
  local_session_payload_open(frame, pay_start, last_pay, first_cycle);
  LEAVE();
}

void session_payload_open(int64_t frame, int pay_start, int last_pay, int64_t first_cycle)
{
  session_payload_open_of(0, frame, pay_start, last_pay, first_cycle);
}

void session_payload_bytes_of(int session, int64_t frame, int last_byte)
{
  ENTER(session);
  local_session_payload_bytes(frame, last_byte);
  LEAVE();
}

void session_payload_bytes(int64_t frame, int last_byte)
{
  session_payload_bytes_of(0, frame, last_byte);
}

void session_payload_end_of(int session, int64_t frame, int last_byte, int ending_beat)
{
  ENTER(session);
  local_session_payload_end(frame, last_byte, ending_beat);
  LEAVE();
}

void session_payload_end(int64_t frame, int last_byte, int ending_beat)
{
  session_payload_end_of(0, frame, last_byte, ending_beat);
}

void resp_progress_of(int session, int64_t n)
{
  ENTER(session);
  local_resp_progress(n);
  LEAVE();
}

void resp_progress(int64_t n)
{
  resp_progress_of(0, n);
}

int resp_overfill_of(int session, int contract, int side, int64_t x)
{
  int value;
  ENTER(session);
  value = local_resp_overfill(contract, side, x);
  LEAVE();
  return value;
}

int resp_overfill(int contract, int side, int64_t x)
{
  return resp_overfill_of(0, contract, side, x);
}

uint64_t resp_pending_of(int session, int contract, int side)
{
  uint64_t value;
  ENTER(session);
  value = local_resp_pending(contract, side);
  LEAVE();
  return value;
}

uint64_t resp_pending(int contract, int side)
{
  return resp_pending_of(0, contract, side);
}

void session_poll(int session, int64_t x)
{
  ENTER(session);
  session_to(x);
  LEAVE();
}

/* TIMEOUT in force in cycle x, and the cycles since the timer's last restart */
uint32_t session_timeout(int session, int64_t x)
{
  uint32_t value;
  ENTER(session);
  session_to(x);
  value = S.timeout;
  LEAVE();
  return value;
}

int64_t session_timer(int session, int64_t x)
{
  int64_t value;
  ENTER(session);
  session_to(x);
  value = S.enable && !history_at(&S.halt_history, x) ? x - S.restart : 0;
  LEAVE();
  return value;
}

/* the risk gate's response counters count both queues */
static int summed_counter(int id)
{
  return id == CNT_RESP_APPLIED || id == CNT_RESP_DROPPED || id == CNT_RESP_IGNORED || id == CNT_RESP_LOST;
}

long long lpt_model_session_counter_of(long long now, int session, int id)
{
  long long value = 0;
  model_lock();
  if (M && id >= 0 && id < NUM_COUNTERS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    ENTER(session);
    value = counter_at(id, now);
    LEAVE();
  } else if (M && id == LPT_MODEL_FO_COUNTER + FO_CNT_PARSER_DROPS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    ENTER(session);
    value = session ? counter_at(CNT_DROP_TCP, now) : 0;
    LEAVE();
  } else if (M && id >= LPT_MODEL_FO_COUNTER && id < LPT_MODEL_FO_COUNTER + FO_NUM_COUNTERS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fo_counter_at(session, id - LPT_MODEL_FO_COUNTER, now);
  }
  model_unlock();
  return value;
}

long long lpt_model_session_value_of(long long now, int session, int which)
{
  long long value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    if (which == 0)
      value = session_recv_ptr_of(session, now);
    else if (which == 1)
      value = session_halted_of(session, now);
    else if (which == 2)
      value = session_timeout(session, now);
    else if (which == 3)
      value = session_timer(session, now);
  }
  model_unlock();
  return value;
}

int lpt_model_resp_state_of(long long now, int session)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    ENTER(session);
    value = resp_state(now);
    LEAVE();
  }
  model_unlock();
  return value;
}

void resp_host_command(int session, int64_t x, int fill, uint64_t id, uint32_t qty, int32_t price)
{
  ENTER(session);
  local_resp_host_command(x, fill, id, qty, price);
  LEAVE();
}
