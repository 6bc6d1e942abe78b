#include <stdlib.h>
#include <string.h>

#include "model.h"

#define MAX_DOWNS 256
#define FO_QUEUE 8
#define LINK_CHANGES 256

/* failover unit counters beside the per-session ones */
enum { FO_CNT_DOWN = FO_NUM_COUNTERS, FO_CNT_SWITCHES, FO_CNT_REFUSED, FO_CNT_EVENTS_DROPPED, FO_ALL_COUNTERS };

/* the unit's state as seen from cycle `from` on */
typedef struct {
  int64_t from;
  int state[NUM_SESSIONS];
  int active;
  int halt;
  int cause[NUM_SESSIONS];
} fo_snap_t;

typedef struct {
  int64_t from;
  int value;
} fo_level_t;

static struct {
  fo_snap_t *snaps;
  int snaps_len;
  int snaps_cap;
  fo_level_t enable[256];
  int enable_len;
  fo_level_t link[LINK_CHANGES];
  int link_len;
  fo_snap_t now;

  /* failure inputs and the command of the cycle being decided */
  int64_t fail_cycle[NUM_SESSIONS];
  int64_t fail_pushed[NUM_SESSIONS];
  int pushed_cause[NUM_SESSIONS];
  int fail_cause[NUM_SESSIONS];
  int64_t command_cycle;
  int command;
  int command_target;
  int64_t step_pushed;

  int64_t downs[NUM_SESSIONS][MAX_DOWNS];
  int downs_len[NUM_SESSIONS];

  /* events leave the unit's queue one per cycle */
  int64_t event_out[FO_QUEUE];
  int event_out_len;
  int64_t event_last;

  int64_t *count_from[NUM_SESSIONS][FO_ALL_COUNTERS];
  int count_len[NUM_SESSIONS][FO_ALL_COUNTERS];
  int count_cap[NUM_SESSIONS][FO_ALL_COUNTERS];

  int polling;
} F;

void fo_count(int session, int id, int64_t from)
{
  int64_t **list;
  int *len, *cap;
  if (id < 0 || id >= FO_ALL_COUNTERS)
    return;
  list = &F.count_from[session & 1][id];
  len = &F.count_len[session & 1][id];
  cap = &F.count_cap[session & 1][id];
  if (*len == *cap) {
    *cap = *cap ? 2 * *cap : 64;
    *list = (int64_t *)realloc(*list, sizeof(int64_t) * (size_t)*cap);
  }
  (*list)[(*len)++] = from;
}

int64_t fo_counter_at(int session, int id, int64_t x)
{
  int64_t n = 0;
  if (id < 0 || id >= FO_ALL_COUNTERS)
    return 0;
  for (int i = 0; i < F.count_len[session & 1][id]; i++)
    if (F.count_from[session & 1][id][i] <= x)
      n++;
  return n & 0xFFFFFFFF;
}

static void snap_push(int64_t from)
{
  if (F.snaps_len && F.snaps[F.snaps_len - 1].from == from) {
    F.snaps[F.snaps_len - 1] = F.now;
    F.snaps[F.snaps_len - 1].from = from;
    return;
  }
  if (F.snaps_len == F.snaps_cap) {
    F.snaps_cap = F.snaps_cap ? 2 * F.snaps_cap : 64;
    F.snaps = (fo_snap_t *)realloc(F.snaps, sizeof(fo_snap_t) * (size_t)F.snaps_cap);
  }
  F.snaps[F.snaps_len] = F.now;
  F.snaps[F.snaps_len++].from = from;
}

static const fo_snap_t *snap_at(int64_t x)
{
  for (int i = F.snaps_len - 1; i >= 0; i--)
    if (F.snaps[i].from <= x)
      return &F.snaps[i];
  return &F.snaps[0];
}

void fo_reset(void)
{
  for (int s = 0; s < NUM_SESSIONS; s++)
    for (int id = 0; id < FO_ALL_COUNTERS; id++)
      free(F.count_from[s][id]);
  free(F.snaps);
  memset(&F, 0, sizeof F);
  F.now.state[0] = SESS_ACTIVE;
  F.now.state[1] = SESS_DOWN;
  F.now.active = 0;
  snap_push(M->reset_cycle);
  F.enable[0].from = M->reset_cycle;
  F.enable_len = 1;
  for (int s = 0; s < NUM_SESSIONS; s++)
    F.fail_cycle[s] = F.fail_pushed[s] = -1;
  F.command_cycle = -1;
  F.step_pushed = -1;
  F.event_last = -1;
}

int fo_enabled(int64_t x)
{
  for (int i = F.enable_len - 1; i >= 0; i--)
    if (F.enable[i].from <= x)
      return F.enable[i].value;
  return 0;
}

/* fo_o.active of cycle x, which an order checked in x takes */
int fo_route(int64_t x)
{
  return snap_at(x)->active;
}

int fo_halted(int64_t x)
{
  return fo_enabled(x) && snap_at(x)->halt;
}

int fo_down(int session, int64_t x)
{
  return fo_enabled(x) && snap_at(x)->state[session & 1] == SESS_DOWN;
}

int fo_failed(int session, int64_t x)
{
  for (int i = F.downs_len[session & 1] - 1; i >= 0; i--)
    if (F.downs[session & 1][i] == x)
      return 1;
  return 0;
}

int fo_state(int session, int64_t x)
{
  return snap_at(x)->state[session & 1];
}

int fo_cause(int session, int64_t x)
{
  return snap_at(x)->cause[session & 1];
}

int64_t fo_down_cycle(int session, int nth)
{
  if (nth < 0 || nth >= F.downs_len[session & 1])
    return -1;
  return F.downs[session & 1][nth];
}

/* the latest down cycle of the session at or before x, or -1 */
int64_t fo_latest_down(int session, int64_t x)
{
  for (int i = F.downs_len[session & 1] - 1; i >= 0; i--)
    if (F.downs[session & 1][i] <= x)
      return F.downs[session & 1][i];
  return -1;
}

/* the front end names every port it steps, and one that steps ports 0 to 2 only leaves port 3 unnamed */
int front_has_port3(void)
{
  return M->port[ORDER_PORT1].port == ORDER_PORT1;
}

/* port 3 link as the PCS reports it, kept by its changes, and read up while the front end does not step port 3 */
void fo_link_note(int64_t n)
{
  int up;
  if (!front_has_port3())
    return;
  up = front_link_up(ORDER_PORT1, n);
  if (F.link_len && F.link[F.link_len - 1].value == up)
    return;
  if (F.link_len == LINK_CHANGES) {
    memmove(F.link, F.link + 1, sizeof(fo_level_t) * (LINK_CHANGES - 1));
    F.link_len--;
  }
  F.link[F.link_len].from = n;
  F.link[F.link_len++].value = up;
}

int fo_link_up(int64_t x)
{
  if (!front_has_port3())
    return 1;
  for (int i = F.link_len - 1; i >= 0; i--)
    if (F.link[i].from <= x)
      return F.link[i].value;
  return 1;
}

static void step_push(int64_t x)
{
  if (F.step_pushed == x)
    return;
  F.step_pushed = x;
  ev_push(x, PRIO_TX + 2, EVT_FO_STEP, 0, 0, 0, 0, NULL);
}

/* a failure of cycle d that the step of d will take, for the events of d that run before it */
int fo_taking(int session, int64_t d)
{
  return F.fail_cycle[session & 1] == d && fo_enabled(d) && F.now.state[session & 1] != SESS_DOWN;
}

/* fail_o of session s with its cause, reaching the unit in d - 1 */
int fo_session_fail(int session, int64_t d, int cause)
{
  /* causes that set the halt at one edge report the lowest code */
  if (F.fail_pushed[session & 1] == d) {
    if (cause < F.pushed_cause[session & 1])
      F.pushed_cause[session & 1] = cause;
    return 0;
  }
  if (F.fail_pushed[session & 1] > d)
    return 0;
  F.fail_pushed[session & 1] = d;
  F.pushed_cause[session & 1] = cause;
  /* without a failover write nothing can take the failure; one found late is an error only if it would be taken */
  if (!M->poll)
    return 0;
  if (d <= M->processed) {
    if (fo_enabled(d))
      model_error("session %d failure of cycle %lld found after the model passed that cycle", session, (long long)d);
    return 0;
  }
  ev_push(d, PRIO_HOST, EVT_FO_FAIL, session, cause, d, 0, NULL);
  return 1;
}

void fo_enable_write(int64_t a, int enable)
{
  ev_push(a + 1, PRIO_HOST, EVT_FO_ENABLE, enable, 0, 0, 0, NULL);
}

/* a COMMAND write acknowledged in w decides in m = w + 1 */
void fo_command(int64_t w, int command, int target)
{
  if (command == 0)
    return;
  ev_push(w + 1, PRIO_HOST, EVT_FO_CMD, command, target, 0, 0, NULL);
}

void fo_host_write(int64_t h, int offset, uint32_t data, int strobe)
{
  int64_t w = h + CSR_REQ + 1;
  if (!(strobe & 1))
    return;
  if (offset == REG(FAILOVER_CONTROL))
    fo_enable_write(w, (int)FIELD(FAILOVER_CONTROL, ENABLE, data));
  else if (offset == REG(FAILOVER_COMMAND))
    fo_command(w, (int)FIELD(FAILOVER_COMMAND, OP, data), (int)FIELD(FAILOVER_COMMAND, SESSION, data));
}

/* one event of decision cycle x into the unit's queue */
static void fo_log(int64_t x, int code, uint64_t data)
{
  int64_t y;
  int held = 0;
  for (int i = 0; i < F.event_out_len; i++)
    if (F.event_out[i] > x + 1)
      held++;
  if (held >= FO_QUEUE) {
    fo_count(0, FO_CNT_EVENTS_DROPPED, x + 1);
    return;
  }
  y = x + 2 > F.event_last + 1 ? x + 2 : F.event_last + 1;
  F.event_last = y;
  if (F.event_out_len == FO_QUEUE) {
    memmove(F.event_out, F.event_out + 1, sizeof(int64_t) * (FO_QUEUE - 1));
    F.event_out_len--;
  }
  F.event_out[F.event_out_len++] = y;
  log_event(y, code, EV_SRC_FAILOVER, data);
}

/* a refused command, with its session's state in m */
static void fo_refuse(int64_t m, int reason, const int *before)
{
  int s = F.command_target & 1;
  fo_count(0, FO_CNT_REFUSED, m + 1);
  fo_log(m, EV_SWITCH_REFUSED,
         (uint64_t)(F.command & 3) | (uint64_t)s << 4 | (uint64_t)(before[s] & 3) << 8 |
             (uint64_t)(reason & 0xF) << 12);
}

/* the failures and the command of cycle x, at the edge that ends x */
static void fo_step(int64_t x)
{
  int taken[NUM_SESSIONS] = {0, 0};
  int input[NUM_SESSIONS] = {0, 0};
  int enable = fo_enabled(x);
  int before[NUM_SESSIONS];
  int s, t;

  for (s = 0; s < NUM_SESSIONS; s++) {
    before[s] = F.now.state[s];
    input[s] = F.fail_cycle[s] == x;
    taken[s] = input[s] && enable && F.now.state[s] != SESS_DOWN;
  }

  /* failures */
  for (s = 0; s < NUM_SESSIONS; s++) {
    if (!taken[s])
      continue;
    F.now.cause[s] = F.fail_cause[s];
    if (F.downs_len[s] < MAX_DOWNS)
      F.downs[s][F.downs_len[s]++] = x;
    else
      model_error("more than %d failures of session %d for the model's history", MAX_DOWNS, s);
    fo_count(s, FO_CNT_DOWN, x + 1);
    fo_log(x, EV_SESSION_DOWN, (uint64_t)s | (uint64_t)(F.fail_cause[s] & 7) << 4 | (uint64_t)(before[s] & 3) << 8);
  }
  if (taken[0] && taken[1]) {
    F.now.state[0] = F.now.state[1] = SESS_DOWN;
    F.now.halt = 1;
    fo_log(x, EV_NO_STANDBY, (uint64_t)F.now.active | (uint64_t)(before[!F.now.active] & 3) << 8);
  } else if (taken[0] || taken[1]) {
    s = taken[1];
    t = !s;
    if (before[s] == SESS_ACTIVE) {
      F.now.state[s] = SESS_DOWN;
      if (before[t] == SESS_STANDBY && (t == 0 || fo_link_up(x))) {
        F.now.state[t] = SESS_ACTIVE;
        F.now.active = t;
        fo_count(s, FO_CNT_FAILOVERS, x + 1);
        fo_log(x, EV_FAILOVER, (uint64_t)s | (uint64_t)t << 4);
      } else {
        F.now.halt = 1;
        fo_log(x, EV_NO_STANDBY, (uint64_t)s | (uint64_t)(before[t] & 3) << 8);
      }
    } else {
      F.now.state[s] = SESS_DOWN;
    }
  }

  /* command */
  if (F.command_cycle == x) {
    int op = F.command;
    int target = F.command_target & 1;
    if (enable && (input[0] || input[1])) {
      fo_refuse(x, 5, before);
    } else if (op == FO_STANDBY) {
      if (F.now.state[target] != SESS_DOWN) {
        fo_refuse(x, 2, before);
      } else {
        F.now.state[target] = SESS_STANDBY;
        fo_log(x, EV_SESSION_STANDBY, (uint64_t)target);
      }
    } else if (op == FO_SWITCH) {
      if (F.now.state[target] != SESS_STANDBY) {
        fo_refuse(x, 1, before);
      } else if (target == 1 && !fo_link_up(x)) {
        fo_refuse(x, 3, before);
      } else {
        int old = F.now.active;
        if (F.now.state[old] == SESS_ACTIVE)
          F.now.state[old] = SESS_STANDBY;
        F.now.state[target] = SESS_ACTIVE;
        F.now.active = target;
        fo_count(0, FO_CNT_SWITCHES, x + 1);
        fo_log(x, EV_HOST_SWITCH, (uint64_t)old | (uint64_t)target << 4);
      }
    } else if (op == FO_HALT_CLEAR) {
      if (F.now.state[0] != SESS_ACTIVE && F.now.state[1] != SESS_ACTIVE)
        fo_refuse(x, 4, before);
      else
        F.now.halt = 0;
    }
  }
  snap_push(x + 1);
  for (s = 0; s < NUM_SESSIONS; s++)
    if (taken[s])
      back_session_down(s, x);
}

void fo_event(event_t *ev)
{
  int64_t x = ev->cycle;
  switch (ev->type) {
  case EVT_FO_ENABLE:
    if (F.enable_len == 256) {
      model_error("too many failover CONTROL writes for the model's history");
      break;
    }
    F.enable[F.enable_len].from = x;
    F.enable[F.enable_len++].value = ev->a;
    break;
  case EVT_FO_FAIL:
    F.fail_cycle[ev->a & 1] = x;
    F.fail_cause[ev->a & 1] = F.fail_pushed[ev->a & 1] == x ? F.pushed_cause[ev->a & 1] : ev->b;
    step_push(x);
    break;
  case EVT_FO_CMD:
    F.command_cycle = x;
    F.command = ev->a;
    F.command_target = ev->b;
    step_push(x);
    break;
  case EVT_FO_STEP:
    fo_step(x);
    break;
  default:
    break;
  }
}

/* failures are found by the session models as they run, so look ahead to cycle x before the back end gets there */
void fo_poll(int64_t x)
{
  if (F.polling)
    return;
  F.polling = 1;
  for (int s = 0; s < NUM_SESSIONS; s++)
    session_poll(s, x);
  F.polling = 0;
}

long long lpt_model_failover_counter(long long now, int session, int id)
{
  long long value = 0;
  model_lock();
  if (M && id >= 0 && id < FO_ALL_COUNTERS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fo_counter_at(session, id, now);
  }
  model_unlock();
  return value;
}

int lpt_model_session_state(long long now, int session)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fo_state(session, now);
  }
  model_unlock();
  return value;
}

int lpt_model_active_session(long long now)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fo_route(now);
  }
  model_unlock();
  return value;
}

int lpt_model_failover_halt(long long now)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fo_halted(now);
  }
  model_unlock();
  return value;
}

int lpt_model_fail_cause(long long now, int session)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = fo_cause(session, now);
  }
  model_unlock();
  return value;
}

long long lpt_model_down_cycle(int session, int nth)
{
  long long value = -1;
  model_lock();
  if (M)
    value = fo_down_cycle(session, nth);
  model_unlock();
  return value;
}

/* STATUS of the failover unit as a read in cycle now returns it */
int lpt_model_failover_status(long long now)
{
  int value = 0;
  model_lock();
  if (M) {
    const fo_snap_t *v;
    if (now > M->input_cycle)
      lpt_model_advance(now);
    v = snap_at(now);
    value = v->state[0] | v->state[1] << 2 | v->active << 4 | v->halt << 5 | v->cause[0] << 8 |
            v->cause[1] << 12 | fo_link_up(now) << 16;
  }
  model_unlock();
  return value;
}
