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
  int count;
  int status;
  uint64_t beats[16];
} side_rec_t;

static side_rec_t *side;
static int side_len;
static int side_cap;
static int side_scan;
static int side_taken[NUM_SIDE_QUEUES];

/* event and report queues and the stream output register, one cycle at a time */
typedef struct {
  int64_t cycle;
  int event_queue[EVENT_DEPTH];
  int event_level;
  int report_queue[REPORT_DEPTH];
  int report_level;
  int readout;
  int tvalid;
  int record;
  int record_index;
  int beat;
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
  int side_queue[NUM_SIDE_QUEUES][SIDE_DEPTH_MAX];
  int side_level[NUM_SIDE_QUEUES];
  int side_readout[NUM_SIDE_QUEUES];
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
  S.readout = -1;
  free(side);
  side = NULL;
  side_len = side_cap = side_scan = 0;
  for (int k = 0; k < NUM_SIDE_QUEUES; k++) {
    S.side_readout[k] = -1;
    side_taken[k] = 0;
  }
}

/* a record presented in cycle `cycle` to queue `kind` (0 host frame, 1 response, 2 segment) */
void stream_side_record(int kind, int64_t cycle, const uint64_t *beats, int count)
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
  r->count = count;
  for (int i = 0; i < count && i < 16; i++)
    r->beats[i] = beats[i];
}

/* next record of queue `kind` that was placed, in placement order, or NULL */
const uint64_t *stream_next_side(int64_t now, int kind, int *count, int64_t *cycle)
{
  stream_to(now);
  for (int i = side_taken[kind]; i < side_len; i++) {
    side_rec_t *r = &side[i];
    if (r->kind != kind)
      continue;
    if (r->status == 0)
      return NULL;
    side_taken[kind] = i + 1;
    if (r->status == 2)
      continue;
    *count = r->count;
    *cycle = r->cycle;
    return r->beats;
  }
  side_taken[kind] = side_len;
  return NULL;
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
      if (best < 0 || ((r->beats[0] >> 8) & 0xF) < ((M->events[best].beats[0] >> 8) & 0xF))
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

/* one stream cycle n, then the edge that ends it */
static void stream_step(int64_t n)
{
  int tready = tready_at(n);
  int can_load = !S.tvalid || tready;
  int leave_event = 0, leave_report = 0, read = 0, level_before;
  int leave_side = -1, read_side[NUM_SIDE_QUEUES];
  int enable = S.enable;

  while (S.enable_len && n >= S.enable_cycle[0]) {
    S.enable = S.enable_value[0];
    memmove(&S.enable_cycle[0], &S.enable_cycle[1], sizeof(int64_t) * (size_t)(S.enable_len - 1));
    memmove(&S.enable_value[0], &S.enable_value[1], sizeof(int) * (size_t)(S.enable_len - 1));
    S.enable_len--;
  }
  /* no record starts before the engine is ready */
  enable = S.enable && n >= M->ready_cycle;

  /* the oldest report is read out of the queue memory before it can start */
  if (S.readout < 0 && S.report_level > 0 && !(S.record == 2))
    read = 1;
  for (int k = 0; k < NUM_SIDE_QUEUES; k++)
    read_side[k] = S.side_readout[k] < 0 && S.side_level[k] > 0 && S.record != 3 + k;

  if (can_load) {
    int first_side = -1;
    for (int k = NUM_SIDE_QUEUES - 1; k >= 0; k--)
      if (S.side_level[k] > 0)
        first_side = k;
    if (S.record) {
      int beats = S.record == 2 ? REPORT_BEATS
                  : S.record >= 3 ? side[S.record_index].count
                                  : EVENT_BEATS;
      S.beat++;
      if (S.beat == beats - 1) {
        if (S.record == 2)
          leave_report = 1;
        else if (S.record >= 3)
          leave_side = S.record - 3;
        else
          leave_event = 1;
      }
      S.tvalid = 1;
    } else if (enable && S.report_level == 0 && first_side >= 0) {
      if (S.side_readout[first_side] >= 0) {
        S.record = 3 + first_side;
        S.record_index = S.side_readout[first_side];
        S.beat = 0;
        S.tvalid = 1;
      } else {
        S.tvalid = 0;
      }
    } else if (enable && S.report_level > 0) {
      if (S.readout >= 0) {
        S.record = 2;
        S.record_index = S.readout;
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
  if (read)
    S.readout = S.report_queue[0];
  if (leave_report) {
    memmove(&S.report_queue[0], &S.report_queue[1], sizeof(int) * (size_t)(--S.report_level));
    S.readout = -1;
    S.record = 0;
  }
  if (leave_event) {
    memmove(&S.event_queue[0], &S.event_queue[1], sizeof(int) * (size_t)(--S.event_level));
    S.record = 0;
  }
  for (int k = 0; k < NUM_SIDE_QUEUES; k++) {
    int leaving = leave_side == k;
    if (read_side[k])
      S.side_readout[k] = S.side_queue[k][0];
    if (leaving) {
      memmove(&S.side_queue[k][0], &S.side_queue[k][1], sizeof(int) * (size_t)(--S.side_level[k]));
      S.side_readout[k] = -1;
      S.record = 0;
    }
    while (side_scan < side_len && side[side_scan].status)
      side_scan++;
    for (int i = side_scan; i < side_len; i++) {
      side_rec_t *r = &side[i];
      if (r->status || r->kind != k || r->cycle != n)
        continue;
      if (S.side_level[k] + leaving < side_depth[k]) {
        r->status = 1;
        S.side_queue[k][S.side_level[k]++] = i;
      } else {
        r->status = 2;
        S.side_drops[k]++;
      }
    }
  }
  place_events(n - 1, level_before);
  for (int i = 0; i < M->reports_len; i++) {
    report_t *r = &M->reports[i];
    if (r->status || r->cycle != n)
      continue;
    /* the level of cycle n decides, an entry leaving at this edge makes no room */
    if (S.report_level + leave_report < REPORT_DEPTH) {
      r->status = 1;
      S.report_queue[S.report_level++] = i;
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
  return S.report_level <= REPORT_DEPTH - REPORT_MARGIN;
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
