#include <stdlib.h>
#include <string.h>

#include "model.h"

#define EVENT_DEPTH 16
#define REPORT_DEPTH 32
#define REPORT_MARGIN 8
#define REPORT_BEATS 14
#define EVENT_BEATS 3
#define SIDE_DEPTH_MAX 32

/* host frame reports, response records and segment records, each in a queue of its own */
static const int side_depth[NUM_SIDE_QUEUES] = {8, 32, 16};

typedef struct {
  int64_t cycle;
  int kind;
  int session;
  int count;
  int status;
  int64_t start;
  uint64_t beats[16];
} side_rec_t;

static side_rec_t *side;
static int side_len;
static int side_cap;
static int side_scan;
static int side_taken[NUM_SIDE_QUEUES][NUM_SESSIONS + 1];

/* record queues: kind 0 order reports, kinds 1 to 3 the side queues, one queue per session each */
#define NUM_KINDS (1 + NUM_SIDE_QUEUES)
#define QUEUE_MAX 32

/* event and record queues and the stream output register, one cycle at a time */
typedef struct {
  int64_t cycle;
  int event_queue[EVENT_DEPTH];
  int event_level;
  int queue[NUM_KINDS][NUM_SESSIONS][QUEUE_MAX];
  int level[NUM_KINDS][NUM_SESSIONS];
  int readout[NUM_KINDS][NUM_SESSIONS];
  int last_session[NUM_KINDS];
  int tvalid;
  int record;
  int record_kind;
  int record_session;
  int record_index;
  int beat;
  int64_t starts;
  int enable;
  int64_t enable_cycle[64];
  int enable_value[64];
  int enable_len;
  int64_t *tready_low;
  int tready_len;
  int tready_cap;
  int tready_head;
  int *placed;
  int placed_len;
  int placed_cap;
  int placed_head;
  int scan_from;
  int report_scan;
  int64_t side_drops[NUM_SIDE_QUEUES];
} stream_t;

static stream_t S;

void stream_reset(int64_t cycle)
{
  free(S.tready_low);
  free(S.placed);
  memset(&S, 0, sizeof S);
  S.cycle = cycle;
  S.enable = 1;
  for (int k = 0; k < NUM_KINDS; k++) {
    S.last_session[k] = NUM_SESSIONS - 1;
    for (int t = 0; t < NUM_SESSIONS; t++)
      S.readout[k][t] = -1;
  }
  free(side);
  side = NULL;
  side_len = side_cap = side_scan = 0;
  memset(side_taken, 0, sizeof side_taken);
}

/* a record of a session presented in cycle `cycle` to queue `kind` (0 host frame, 1 response, 2 segment) */
void stream_side_record_of(int kind, int session, int64_t cycle, const uint64_t *beats, int count)
{
  side_rec_t *r;
  if (cycle < S.cycle)
    model_error("record of queue %d in cycle %lld given after the stream passed cycle %lld", kind,
                (long long)cycle, (long long)S.cycle);
  if (side_len == side_cap) {
    side_cap = side_cap ? 2 * side_cap : 64;
    side = (side_rec_t *)realloc(side, sizeof(side_rec_t) * (size_t)side_cap);
  }
  r = &side[side_len++];
  memset(r, 0, sizeof *r);
  r->cycle = cycle;
  r->kind = kind;
  r->session = session & 1;
  r->count = count;
  r->start = -1;
  for (int i = 0; i < count && i < 16; i++)
    r->beats[i] = beats[i];
}

void stream_side_record(int kind, int64_t cycle, const uint64_t *beats, int count)
{
  stream_side_record_of(kind, 0, cycle, beats, count);
}

/* next record of queue `kind` and a session (NUM_SESSIONS for either) that was placed. The records of one session
   come in placement order. Those of both come in the order in which they started on the stream, and the ones not
   started yet follow in placement order. */
const uint64_t *stream_next_side_of(int64_t now, int kind, int session, int *count, int64_t *cycle)
{
  int *taken = &side_taken[kind][session];
  int best = -1, first = -1;
  stream_to(now);
  while (*taken < side_len) {
    const side_rec_t *r = &side[*taken];
    if (r->kind == kind && (session == NUM_SESSIONS || r->session == session) && r->status != 2 && r->status != 3)
      break;
    ++*taken;
  }
  for (int i = *taken; i < side_len; i++) {
    side_rec_t *r = &side[i];
    if (r->kind != kind || (session < NUM_SESSIONS && r->session != session) || r->status == 2 || r->status == 3)
      continue;
    if (r->status == 0)
      break;
    if (first < 0)
      first = i;
    if (session < NUM_SESSIONS)
      break;
    if (r->start >= 0 && (best < 0 || r->start < side[best].start))
      best = i;
  }
  if (best < 0)
    best = first;
  if (best < 0)
    return NULL;
  /* a record taken through one pointer is not given again through the other */
  side[best].status = 3;
  *count = side[best].count;
  *cycle = side[best].cycle;
  return side[best].beats;
}

const uint64_t *stream_next_side(int64_t now, int kind, int *count, int64_t *cycle)
{
  return stream_next_side_of(now, kind, NUM_SESSIONS, count, cycle);
}

/* the host clears or sets stream_enable from cycle x */
void stream_enable_write(int64_t x, int enable)
{
  if (S.enable_len == 64) {
    model_error("too many stream enable writes ahead of the stream");
    return;
  }
  S.enable_cycle[S.enable_len] = x;
  S.enable_value[S.enable_len++] = enable;
}

void stream_tready(int64_t cycle, int tready)
{
  if (cycle < S.cycle) {
    model_error("m_axis_tready of cycle %lld given after the stream passed cycle %lld", (long long)cycle,
                (long long)S.cycle);
    return;
  }
  if (tready)
    return;
  if (S.tready_len == S.tready_cap) {
    S.tready_cap = S.tready_cap ? 2 * S.tready_cap : 256;
    S.tready_low = (int64_t *)realloc(S.tready_low, sizeof(int64_t) * (size_t)S.tready_cap);
  }
  S.tready_low[S.tready_len++] = cycle;
}

static int tready_at(int64_t n)
{
  while (S.tready_head < S.tready_len && S.tready_low[S.tready_head] < n)
    S.tready_head++;
  return !(S.tready_head < S.tready_len && S.tready_low[S.tready_head] == n);
}

static void place_event(int index)
{
  if (S.placed_len == S.placed_cap) {
    S.placed_cap = S.placed_cap ? 2 * S.placed_cap : 256;
    S.placed = (int *)realloc(S.placed, sizeof(int) * (size_t)S.placed_cap);
  }
  S.placed[S.placed_len++] = index;
}

/* events of cycle y enter the queue at the edge that ends y + 1, by input number; room is
   counted from the level before the edge, so an entry leaving at it makes none */
static void place_events(int64_t y, int level_before)
{
  int room = EVENT_DEPTH - level_before;
  for (;;) {
    int best = -1;
    while (S.scan_from < M->events_len && M->events[S.scan_from].status)
      S.scan_from++;
    for (int i = S.scan_from; i < M->events_len; i++) {
      report_t *r = &M->events[i];
      if (r->status || r->cycle != y)
        continue;
      if (best < 0 || ((r->beats[0] >> 8) & 0x1F) < ((M->events[best].beats[0] >> 8) & 0x1F))
        best = i;
    }
    if (best < 0)
      break;
    if (room > 0) {
      M->events[best].status = 1;
      S.event_queue[S.event_level++] = best;
      place_event(best);
      room--;
    } else {
      M->events[best].status = 2;
      M->event_drops++;
    }
  }
}

static int record_beats(int kind, int index)
{
  return kind == 0 ? REPORT_BEATS : side[index].count;
}

static int queue_depth(int kind)
{
  return kind == 0 ? REPORT_DEPTH : side_depth[kind - 1];
}

/* one stream cycle n, then the edge that ends it */
static void stream_step(int64_t n)
{
  int tready = tready_at(n);
  int can_load = !S.tvalid || tready;
  int leave_event = 0, level_before;
  int leave_kind = -1, leave_session = -1;
  int read[NUM_KINDS][NUM_SESSIONS];
  int enable = S.enable;

  while (S.enable_len && n >= S.enable_cycle[0]) {
    S.enable = S.enable_value[0];
    memmove(&S.enable_cycle[0], &S.enable_cycle[1], sizeof(int64_t) * (size_t)(S.enable_len - 1));
    memmove(&S.enable_value[0], &S.enable_value[1], sizeof(int) * (size_t)(S.enable_len - 1));
    S.enable_len--;
  }
  /* no record starts before the engine is ready */
  enable = S.enable && n >= M->ready_cycle;

  /* the oldest record of each queue is read out of the queue memory before it can start */
  for (int k = 0; k < NUM_KINDS; k++)
    for (int t = 0; t < NUM_SESSIONS; t++)
      read[k][t] = S.readout[k][t] < 0 && S.level[k][t] > 0 &&
                   !(S.record == 2 && S.record_kind == k && S.record_session == t);

  if (can_load) {
    int kind = -1;
    for (int k = NUM_KINDS - 1; k >= 0; k--)
      if (S.level[k][0] > 0 || S.level[k][1] > 0)
        kind = k;
    if (S.record) {
      int beats = S.record == 2 ? record_beats(S.record_kind, S.record_index) : EVENT_BEATS;
      S.beat++;
      if (S.beat == beats - 1) {
        if (S.record == 2) {
          leave_kind = S.record_kind;
          leave_session = S.record_session;
        } else {
          leave_event = 1;
        }
      }
      S.tvalid = 1;
    } else if (enable && kind >= 0) {
      /* the two queues of a kind take turns */
      int t = !S.last_session[kind];
      if (S.level[kind][t] == 0)
        t = !t;
      if (S.readout[kind][t] >= 0) {
        S.record = 2;
        S.record_kind = kind;
        S.record_session = t;
        S.record_index = S.readout[kind][t];
        S.last_session[kind] = t;
        if (kind > 0)
          side[S.record_index].start = S.starts++;
        S.beat = 0;
        S.tvalid = 1;
      } else {
        S.tvalid = 0;
      }
    } else if (enable && S.event_level > 0) {
      S.record = 1;
      S.record_index = S.event_queue[0];
      S.beat = 0;
      S.tvalid = 1;
    } else {
      S.tvalid = 0;
    }
  }

  /* edge that ends n */
  level_before = S.event_level;
  for (int k = 0; k < NUM_KINDS; k++)
    for (int t = 0; t < NUM_SESSIONS; t++)
      if (read[k][t])
        S.readout[k][t] = S.queue[k][t][0];
  if (leave_kind >= 0) {
    int k = leave_kind, t = leave_session;
    memmove(&S.queue[k][t][0], &S.queue[k][t][1], sizeof(int) * (size_t)(--S.level[k][t]));
    S.readout[k][t] = -1;
    S.record = 0;
  }
  if (leave_event) {
    memmove(&S.event_queue[0], &S.event_queue[1], sizeof(int) * (size_t)(--S.event_level));
    S.record = 0;
  }

  /* side records of cycle n */
  while (side_scan < side_len && side[side_scan].status)
    side_scan++;
  for (int i = side_scan; i < side_len; i++) {
    side_rec_t *r = &side[i];
    int k = r->kind + 1, t = r->session;
    int leaving = leave_kind == k && leave_session == t;
    if (r->status || r->cycle != n)
      continue;
    if (S.level[k][t] + leaving < queue_depth(k)) {
      r->status = 1;
      S.queue[k][t][S.level[k][t]++] = i;
    } else {
      r->status = 2;
      S.side_drops[r->kind]++;
    }
  }
  place_events(n - 1, level_before);

  /* order reports of cycle n; the level of cycle n decides, an entry leaving at this edge makes no room */
  while (S.report_scan < M->reports_len && M->reports[S.report_scan].status)
    S.report_scan++;
  for (int i = S.report_scan; i < M->reports_len; i++) {
    report_t *r = &M->reports[i];
    int t = r->session & 1;
    int leaving = leave_kind == 0 && leave_session == t;
    if (r->status || r->cycle != n)
      continue;
    if (S.level[0][t] + leaving < REPORT_DEPTH) {
      r->status = 1;
      S.queue[0][t][S.level[0][t]++] = i;
    } else {
      r->status = 2;
      M->report_drops++;
    }
  }
}

void stream_to(int64_t x)
{
  while (S.cycle < x)
    stream_step(S.cycle++);
}

/* report_room_o in cycle n */
int stream_report_room(int64_t n)
{
  stream_to(n);
  return S.level[0][0] <= REPORT_DEPTH - REPORT_MARGIN && S.level[0][1] <= REPORT_DEPTH - REPORT_MARGIN;
}

/* next placed event in queue order, once its placement is known */
int stream_next_event(int64_t now)
{
  stream_to(now);
  if (S.placed_head >= S.placed_len)
    return -1;
  return S.placed[S.placed_head++];
}

/* first cycle the stream has not simulated yet */
int64_t stream_now(void)
{
  return S.cycle;
}

/* records of queue `kind` (0 host frame, 1 response, 2 segment) dropped by a full queue up to cycle `now` */
int64_t stream_side_drops(int64_t now, int kind)
{
  stream_to(now);
  return kind >= 0 && kind < NUM_SIDE_QUEUES ? S.side_drops[kind] : 0;
}
