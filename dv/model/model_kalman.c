#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

#define CAPTURE_RING 64
/* obs_i of a decision of cycle d is in cycle d + 6 */
#define OBS_DELAY 6

/* an observation from its capture until it is ready or discarded */
typedef struct {
  int valid;
  int contract;
  int64_t value;
  tod_t stamp;
  int fid;
  int64_t capture;
  int64_t wait[NUM_PORTS][NUM_FRAME_IDS];
} kal_obs_t;

typedef struct {
  int valid;
  int64_t value;
  tod_t stamp;
  int fid;
  int64_t cycle;
} kal_ready_t;

typedef struct {
  int64_t cycle;
  int contract;
  int64_t value;
  tod_t stamp;
  int fid;
} kal_capture_t;

typedef struct {
  int64_t cycle;
  int offset;
  uint32_t data;
  uint32_t stage[15];
} kal_host_t;

static kal_capture_t captures[CAPTURE_RING];
static int capture_head, capture_len;
static kal_host_t host_ops[16];
static int host_len;

static kal_obs_t pending[MAX_CONTRACTS];
static kal_ready_t ready[MAX_CONTRACTS];
static uint32_t stage[15];
static uint32_t freeze;
static int64_t kal_cycle;

/* filter state of one contract, fixed point and double precision */
typedef struct {
  i128 level;
  i128 drift;
  i128 p00;
  i128 p01;
  i128 p11;
  double level_d;
  double drift_d;
  double p00_d;
  double p01_d;
  double p11_d;
  tod_t stamp;
  int stamp_valid;
} kal_state_t;

static kal_state_t state[MAX_CONTRACTS];
static i128 capture_words[5];
static uint32_t param_q0[MAX_CONTRACTS], param_q1[MAX_CONTRACTS], param_r[MAX_CONTRACTS];

static void kal_engine_reset(void);
static int kal_engine_busy(void);
static void kal_engine_start(int64_t c, kal_ready_t *slots);
static void kal_engine_finish(int64_t c);
static void kal_engine_params(int64_t c);
static void kal_engine_command(int64_t c, int op, int contract, const uint32_t *words);

static int64_t count_taken, count_discarded, count_replaced, count_ready, count_frozen;
static int64_t count_updates, count_cancelled;

void kal_reset(void)
{
  capture_head = capture_len = 0;
  host_len = 0;
  memset(pending, 0, sizeof pending);
  memset(ready, 0, sizeof ready);
  memset(stage, 0, sizeof stage);
  freeze = 0;
  kal_cycle = M->reset_cycle;
  count_taken = count_discarded = count_replaced = count_ready = count_frozen = 0;
  for (int c = 0; c < MAX_CONTRACTS; c++)
    M->basis[c] = 0;
  kal_engine_reset();
}

/* observation of the decision unit, on obs_i in cycle x */
void kal_capture(int64_t x, int contract, int64_t value, tod_t stamp, int fid)
{
  kal_capture_t *k;
  if (x < kal_cycle) {
    model_error("filter observation of cycle %lld given after cycle %lld", (long long)x, (long long)kal_cycle);
    return;
  }
  if (capture_len == CAPTURE_RING) {
    model_error("filter capture ring full");
    return;
  }
  k = &captures[(capture_head + capture_len++) % CAPTURE_RING];
  k->cycle = x;
  k->contract = contract;
  k->value = value;
  k->stamp = stamp;
  k->fid = fid;
}

/* host command or register write, applied at the edge that ends cycle a */
void kal_host_write(int64_t a, int offset, uint32_t data)
{
  kal_host_t *h;
  kal_to(a);
  if (offset >= REG(KALMAN_STAGE_LEVEL_W0) && offset <= REG(KALMAN_STAGE_P11_W2)) {
    stage[(offset - REG(KALMAN_STAGE_LEVEL_W0)) / 4] = data;
    return;
  }
  if (host_len == 16) {
    model_error("filter host queue full");
    return;
  }
  h = &host_ops[host_len++];
  h->cycle = a;
  h->offset = offset;
  h->data = data;
  memcpy(h->stage, stage, sizeof stage);
}

static void host_apply(int64_t c, const kal_host_t *h)
{
  int stride = REG(KALMAN_C1_BASIS_LO) - REG(KALMAN_C0_BASIS_LO);
  int ct = (h->offset - REG(KALMAN_C0_BASIS_LO)) / stride;
  int rel = (h->offset - REG(KALMAN_C0_BASIS_LO)) % stride + REG(KALMAN_C0_BASIS_LO);
  if (h->offset == REG(KALMAN_FREEZE)) {
    freeze = FIELD(KALMAN_FREEZE, FREEZE, h->data);
  } else if (h->offset == REG(KALMAN_CMD)) {
    int op = (int)FIELD(KALMAN_CMD, OP, h->data), contract = (int)FIELD(KALMAN_CMD, CONTRACT, h->data);
    if (contract < M->num_contracts && (op == 1 || op == 2))
      kal_engine_command(c, op, contract, h->stage);
  } else if (h->offset >= REG(KALMAN_C0_BASIS_LO) && ct < M->num_contracts) {
    if (rel == REG(KALMAN_C0_Q_LEVEL))
      param_q0[ct] = h->data;
    else if (rel == REG(KALMAN_C0_Q_DRIFT))
      param_q1[ct] = h->data;
    else if (rel == REG(KALMAN_C0_R_OBS))
      param_r[ct] = h->data;
  }
}

/* wait set of a capture in cycle x: the ids pending in the scoreboard of its decision cycle, each as the
   scoreboard of x shows it. An unclaimed frame can hand its id to the next frame in between, and the
   observation then waits for that frame. Returns 0 when one of them is already resolved bad. */
static int wait_set(kal_obs_t *o, int64_t x)
{
  int64_t d = x - OBS_DELAY;
  int keep = 1;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < NUM_FRAME_IDS; i++) {
      int64_t n = front_frame_owner(p, i, d);
      const frame_rec_t *r = n >= 0 ? front_frame(p, n) : NULL;
      o->wait[p][i] = -1;
      if (!r || (r->closed && r->verdict_cycle < d))
        continue;
      n = front_frame_owner(p, i, x);
      r = front_frame(p, n);
      if (!r) {
        model_error("filter capture: port %d frame %lld no longer held", p, (long long)n);
        continue;
      }
      if (!(r->closed && r->verdict_cycle < x))
        o->wait[p][i] = n;
      else if (!r->good)
        keep = 0;
    }
  return keep;
}

/* broadcasts up to cycle c: 1 ready, -1 discarded, 0 still waiting */
static int wait_step(kal_obs_t *o, int64_t c)
{
  int waiting = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < NUM_FRAME_IDS; i++) {
      int64_t n = o->wait[p][i];
      const frame_rec_t *r, *reuse;
      if (n < 0)
        continue;
      r = front_frame(p, n);
      reuse = front_frame_reuse(p, n);
      if (reuse && reuse->start_cycle <= c)
        return -1;
      if (!r) {
        model_error("filter wait: port %d frame %lld no longer held", p, (long long)n);
        return -1;
      }
      if (r->closed && r->verdict_cycle <= c) {
        if (!r->good)
          return -1;
        o->wait[p][i] = -1;
        continue;
      }
      waiting = 1;
    }
  return waiting ? 0 : 1;
}

static void make_ready(const kal_obs_t *o, int64_t c)
{
  kal_ready_t *r = &ready[o->contract];
  r->valid = 1;
  r->cycle = c;
  r->value = o->value;
  r->stamp = o->stamp;
  r->fid = o->fid;
  count_ready++;
  model_note("filter observation of contract %d (capture %lld) ready, value %lld", o->contract,
             (long long)o->capture, (long long)o->value);
}

/* the edge that ends cycle c */
static void kal_edge(int64_t c)
{
  kal_obs_t fresh[MAX_CONTRACTS];
  int fresh_valid[MAX_CONTRACTS] = {0};
  kal_obs_t now_ready[2 * MAX_CONTRACTS];
  int now_ready_len = 0;

  /* observations arriving in cycle c */
  while (capture_len && captures[capture_head].cycle <= c) {
    kal_capture_t *k = &captures[capture_head];
    capture_head = (capture_head + 1) % CAPTURE_RING;
    capture_len--;
    if (k->cycle < c) {
      model_error("filter capture of cycle %lld missed", (long long)k->cycle);
      continue;
    }
    if (freeze >> k->contract & 1) {
      count_frozen++;
      continue;
    }
    count_taken++;
    {
      kal_obs_t *o = &fresh[k->contract];
      int64_t owner = front_frame_owner(FUT_PORT, k->fid, c);
      const frame_rec_t *own = owner >= 0 ? front_frame(FUT_PORT, owner) : NULL;
      memset(o, 0, sizeof *o);
      o->valid = 1;
      o->contract = k->contract;
      o->value = k->value;
      o->stamp = k->stamp;
      o->fid = k->fid;
      o->capture = c;
      fresh_valid[k->contract] = 1;
      /* own frame already bad and not pending again, or a frame of the decision cycle resolved bad since */
      if (own && own->closed && own->verdict_cycle < c && !own->good) {
        fresh_valid[k->contract] = 0;
        count_discarded++;
        model_note("filter observation of contract %d discarded at capture, own frame bad", k->contract);
      } else if (!wait_set(o, c)) {
        fresh_valid[k->contract] = 0;
        count_discarded++;
        model_note("filter observation of contract %d discarded at capture, a frame of its decision cycle bad",
                   k->contract);
      }
    }
  }

  /* waiting observations, then the new ones, with the broadcasts of cycle c */
  for (int ct = 0; ct < M->num_contracts; ct++) {
    int outcome;
    if (pending[ct].valid) {
      outcome = wait_step(&pending[ct], c);
      if (outcome < 0) {
        count_discarded++;
        pending[ct].valid = 0;
        model_note("filter observation of contract %d discarded", ct);
      } else if (outcome > 0) {
        now_ready[now_ready_len++] = pending[ct];
        pending[ct].valid = 0;
      }
    }
    if (!fresh_valid[ct])
      continue;
    outcome = wait_step(&fresh[ct], c);
    if (outcome < 0) {
      count_discarded++;
      model_note("filter observation of contract %d discarded in its capture cycle", ct);
    } else if (outcome > 0) {
      now_ready[now_ready_len++] = fresh[ct];
    } else {
      if (pending[ct].valid)
        count_replaced++;
      pending[ct] = fresh[ct];
    }
  }

  /* the engine starts on the slots of cycle c, before this edge writes them */
  kal_engine_start(c, ready);

  /* host writes acknowledged in cycle c, then the update that ends in c */
  {
    int kept = 0;
    for (int i = 0; i < host_len; i++) {
      if (host_ops[i].cycle > c)
        host_ops[kept++] = host_ops[i];
      else
        host_apply(c, &host_ops[i]);
    }
    host_len = kept;
  }
  kal_engine_finish(c);

  for (int i = 0; i < now_ready_len; i++)
    make_ready(&now_ready[i], c);
  kal_engine_params(c);
}

/* every edge that ends a cycle below y */
void kal_to(int64_t y)
{
  while (kal_cycle < y) {
    int64_t next = y;
    int busy = kal_engine_busy();
    for (int ct = 0; ct < M->num_contracts; ct++)
      busy |= pending[ct].valid;
    if (!busy) {
      if (capture_len && captures[capture_head].cycle < next)
        next = captures[capture_head].cycle;
      for (int i = 0; i < host_len; i++)
        if (host_ops[i].cycle < next)
          next = host_ops[i].cycle;
      if (next > kal_cycle) {
        kal_cycle = next;
        continue;
      }
    }
    kal_edge(kal_cycle);
    kal_cycle++;
  }
}

int64_t kal_counter(int id)
{
  switch (id) {
  case 0: return count_taken;
  case 1: return count_discarded;
  case 2: return count_replaced;
  case 3: return count_ready;
  case 4: return count_frozen;
  case 5: return count_updates;
  case 6: return count_cancelled;
  default: return 0;
  }
}

int kal_obs_status(int contract)
{
  if (contract < 0 || contract >= MAX_CONTRACTS)
    return 0;
  return pending[contract].valid | ready[contract].valid << 1;
}

/* 96-bit state word from three staging words */
static i128 word96(const uint32_t *w)
{
  u128 v = (u128)w[2] << 64 | (u128)w[1] << 32 | w[0];
  return (i128)(v << 32) >> 32;
}

/* the level rounded once to Q48.16, ties toward plus infinity, saturated */
static int64_t publish(i128 level)
{
  return (int64_t)sat_bits(asr(level + ((i128)1 << 31), 32), 64);
}

/* update engine */
#define UPDATE_CYCLES 48

typedef struct {
  int running;
  int contract;
  int64_t start;
  int cancelled;
  int64_t value;
  tod_t stamp;
  int64_t ready_cycle;
  uint32_t q0, q1, r;
} kal_update_t;

static kal_update_t engine;
static int last_started;
static uint32_t last_interval[MAX_CONTRACTS];
static int64_t last_innovation[MAX_CONTRACTS];
static int64_t last_publish[MAX_CONTRACTS];
static int64_t last_ready[MAX_CONTRACTS];

/* accuracy against the double filter */
static double max_basis_lsb, max_fair_lsb;
static int64_t accuracy_updates, accuracy_decisions;

static void kal_engine_reset(void)
{
  memset(state, 0, sizeof state);
  memset(capture_words, 0, sizeof capture_words);
  memset(&engine, 0, sizeof engine);
  last_started = M->num_contracts - 1;
  memset(param_q0, 0, sizeof param_q0);
  memset(param_q1, 0, sizeof param_q1);
  memset(param_r, 0, sizeof param_r);
  memset(last_interval, 0, sizeof last_interval);
  memset(last_innovation, 0, sizeof last_innovation);
  count_updates = count_cancelled = 0;
  for (int c = 0; c < MAX_CONTRACTS; c++)
    last_publish[c] = last_ready[c] = -1;
  max_basis_lsb = max_fair_lsb = 0;
  accuracy_updates = accuracy_decisions = 0;
}

/* rnd(v, s): round to nearest with ties up for s > 0, exact scaling otherwise */
static i128 rnd(i128 v, int s)
{
  if (s > 0)
    return asr(v + ((i128)1 << (s - 1)), s);
  return v * ((i128)1 << -s);
}

static i128 sat64(i128 v)
{
  return sat_bits(v, 64);
}

static i128 pos(i128 v)
{
  return v < 0 ? 0 : v;
}

/* every double of magnitude 2^52 or more is an integer already */
static double dfloor(double v)
{
  double t;
  if (v >= 4503599627370496.0 || v <= -4503599627370496.0)
    return v;
  t = (double)(long long)v;
  return t > v ? t - 1 : t;
}

static double dabs(double v)
{
  return v < 0 ? -v : v;
}

static double two_pow(int n)
{
  double v = 1;
  for (; n > 0; n--)
    v *= 2;
  for (; n < 0; n++)
    v /= 2;
  return v;
}

/* the double filter's published basis, in Q48.16 LSB */
static double double_basis(const kal_state_t *s)
{
  return dfloor(s->level_d * 65536.0 + 0.5);
}

static void double_from_fixed(kal_state_t *s)
{
  s->level_d = (double)s->level * two_pow(-48);
  s->drift_d = (double)s->drift * two_pow(-80);
  s->p00_d = (double)s->p00 * two_pow(-48);
  s->p01_d = (double)s->p01 * two_pow(-80);
  s->p11_d = (double)s->p11 * two_pow(-112);
}

static uint32_t interval(const kal_state_t *s, tod_t stamp)
{
  i128 delta;
  if (!s->stamp_valid)
    return 0;
  delta = ((i128)stamp.sec - (i128)s->stamp.sec) * 1000000000 + ((i128)stamp.ns - (i128)s->stamp.ns);
  if (delta < 0)
    return 0;
  if (delta > 0xFFFFFFFF)
    return 0xFFFFFFFFu;
  return (uint32_t)delta;
}

/* steps 6 to 9: seed from bits 31:24 of the mantissa, then two Newton-Raphson iterations, the first on the
   upper 25 bits of the mantissa. v receives r0, a, e1, r1, e2 and r2. */
static i128 reciprocal_steps(i128 x, i128 *v)
{
  int i = (int)(x >> 24 & 0xFF);
  v[0] = ((1 << 20) + 513 + 2 * i) / (2 * (513 + 2 * i));
  v[1] = x >> 8;
  v[2] = ((i128)1 << 34) - v[1] * v[0];
  v[3] = v[0] * ((i128)1 << 14) + rnd(v[0] * v[2], 20);
  v[4] = asr(((i128)1 << 56) - x * v[3], 20);
  v[5] = v[3] * ((i128)1 << 8) + rnd(v[3] * v[4], 28);
  return v[5];
}

static i128 reciprocal(i128 x)
{
  i128 v[6];
  return reciprocal_steps(x, v);
}

/* the fixed-point update, step by step as the basis filter section lists them */
static void update_fixed(kal_state_t *s, uint32_t dt, int64_t z, uint32_t q0, uint32_t q1, uint32_t r,
                         int64_t *innovation)
{
  i128 L = s->level, D = s->drift, P00 = s->p00, P01 = s->p01, P11 = s->p11;
  i128 P01old = P01, u, S, y, x, r2, K0, K1;
  int b, h;

  P01 = sat64(P01 + sat64(rnd((i128)dt * P11, 32)));
  L = sat_bits(L + rnd(D * (i128)dt, 32), 96);
  u = sat64(P01old + P01);
  P00 = sat64(P00 + rnd((i128)q0 * dt, 8));
  P00 = pos(sat64(P00 + sat64(rnd((i128)dt * u, 32))));
  P11 = pos(sat64(P11 + rnd((i128)q1 * dt, 16)));
  S = P00 + ((i128)r << 24);
  if (S > (((i128)1 << 63) - 1))
    S = ((i128)1 << 63) - 1;
  y = sat64(rnd((i128)z * ((i128)1 << 32) - L, 16));
  *innovation = (int64_t)y;

  if (S > 0) {
    for (b = 62; b > 0 && !(S >> b & 1); b--)
      ;
    h = 62 - b;
    x = (S << h) >> 30;
    r2 = reciprocal(x);
    K0 = rnd(P00 * r2, 32 - h);
    if (K0 > ((i128)1 << 62))
      K0 = (i128)1 << 62;
    K1 = sat64(rnd(P01 * r2, 54 - h));
    L = sat_bits(L + rnd(K0 * y, 46), 96);
    D = sat64(D + sat64(rnd(K1 * y, 24)));
    P00 = rnd(K0 * (i128)r, 38);
    P11 = pos(sat64(P11 - sat64(rnd(K1 * P01, 40))));
    P01 = sat64(rnd(K1 * (i128)r, 16));
  }
  s->level = L;
  s->drift = D;
  s->p00 = P00;
  s->p01 = P01;
  s->p11 = P11;
}

static void update_double(kal_state_t *s, uint32_t dt, int64_t z, uint32_t q0, uint32_t q1, uint32_t r)
{
  double t = dt, p01old = s->p01_d, S, K0, K1, y, p01pred, R = r * two_pow(-24);
  s->level_d += s->drift_d * t;
  s->p01_d += t * s->p11_d;
  s->p00_d += t * (p01old + s->p01_d) + q0 * two_pow(-56) * t;
  if (s->p00_d < 0)
    s->p00_d = 0;
  s->p11_d += q1 * two_pow(-128) * t;
  if (s->p11_d < 0)
    s->p11_d = 0;
  S = s->p00_d + R;
  if (S <= 0)
    return;
  K0 = s->p00_d / S;
  K1 = s->p01_d / S;
  y = (double)z * two_pow(-16) - s->level_d;
  p01pred = s->p01_d;
  s->level_d += K0 * y;
  s->drift_d += K1 * y;
  s->p00_d = K0 * R;
  s->p01_d = K1 * R;
  s->p11_d -= K1 * p01pred;
  if (s->p11_d < 0)
    s->p11_d = 0;
}

static void engine_complete(int64_t c)
{
  kal_state_t *s = &state[engine.contract];
  uint32_t dt = interval(s, engine.stamp);
  int64_t innovation = 0;
  double diff;
  update_fixed(s, dt, engine.value, engine.q0, engine.q1, engine.r, &innovation);
  update_double(s, dt, engine.value, engine.q0, engine.q1, engine.r);
  s->stamp = engine.stamp;
  s->stamp_valid = 1;
  last_interval[engine.contract] = dt;
  last_innovation[engine.contract] = innovation;
  M->basis[engine.contract] = publish(s->level);
  last_publish[engine.contract] = c;
  last_ready[engine.contract] = engine.ready_cycle;
  count_updates++;
  diff = dabs((double)M->basis[engine.contract] - double_basis(s));
  if (diff > max_basis_lsb)
    max_basis_lsb = diff;
  accuracy_updates++;
  model_note("filter update of contract %d in cycle %lld: dt %u, z %lld, basis %lld, double %.3f", engine.contract,
             (long long)c, dt, (long long)engine.value, (long long)M->basis[engine.contract],
             s->level_d * 65536.0);
  engine.running = 0;
}

static int startable(const kal_ready_t *slots)
{
  for (int ct = 0; ct < M->num_contracts; ct++)
    if (slots[ct].valid && !(freeze >> ct & 1))
      return 1;
  return 0;
}

static int kal_engine_busy(void)
{
  return engine.running || startable(ready);
}

/* the engine in cycle c: start an update when free, with the slots as they are in cycle c */
static void kal_engine_start(int64_t c, kal_ready_t *slots)
{
  if (engine.running)
    return;
  for (int k = 1; k <= M->num_contracts; k++) {
    int ct = (last_started + k) % M->num_contracts;
    if (!slots[ct].valid || (freeze >> ct & 1))
      continue;
    engine.running = 1;
    engine.contract = ct;
    engine.start = c;
    engine.cancelled = 0;
    engine.value = slots[ct].value;
    engine.stamp = slots[ct].stamp;
    engine.ready_cycle = slots[ct].cycle;
    slots[ct].valid = 0;
    last_started = ct;
    return;
  }
}

/* parameters as they are in cycle s + 1 */
static void kal_engine_params(int64_t c)
{
  if (engine.running && engine.start == c) {
    engine.q0 = param_q0[engine.contract];
    engine.q1 = param_q1[engine.contract];
    engine.r = param_r[engine.contract];
  }
}

static void kal_engine_finish(int64_t c)
{
  if (!engine.running || engine.start + UPDATE_CYCLES - 1 != c)
    return;
  if (engine.cancelled) {
    count_cancelled++;
    engine.running = 0;
    return;
  }
  engine_complete(c);
}

static void kal_engine_command(int64_t c, int op, int contract, const uint32_t *words)
{
  kal_state_t *s = &state[contract];
  if (op == 1) {
    s->level = word96(words);
    s->drift = sat64(word96(words + 3));
    s->p00 = sat64(word96(words + 6));
    s->p01 = sat64(word96(words + 9));
    s->p11 = sat64(word96(words + 12));
    s->stamp_valid = 0;
    double_from_fixed(s);
    M->basis[contract] = publish(s->level);
    last_publish[contract] = c;
    if (engine.running && engine.contract == contract)
      engine.cancelled = 1;
  } else {
    capture_words[0] = s->level;
    capture_words[1] = s->drift;
    capture_words[2] = s->p00;
    capture_words[3] = s->p01;
    capture_words[4] = s->p11;
  }
}

/* fair value of a decision against the one the double filter's basis gives */
void kal_decision(int contract, i128 term, int64_t fair)
{
  double diff = dabs((double)fair - ((double)term + double_basis(&state[contract])));
  accuracy_decisions++;
  if (diff > max_fair_lsb)
    max_fair_lsb = diff;
}

/* a query sees cycle now, or an earlier cycle whose host writes have all been placed: a write event of cycle
   input_cycle may still be waiting, and it applies at the edge that ends the cycle before */
static void kal_query_to(long long now)
{
  kal_to(now < M->input_cycle - 1 ? now : M->input_cycle - 1);
}

long long lpt_model_kalman_basis(long long now, int contract)
{
  long long v = 0;
  model_lock();
  if (M && contract >= 0 && contract < MAX_CONTRACTS) {
    kal_query_to(now);
    v = M->basis[contract];
  }
  model_unlock();
  return v;
}

/* word w (0 to 2) of state value k (level, drift, p00, p01, p11), or of the capture words from k = 5 */
int lpt_model_kalman_state(long long now, int contract, int k, int w)
{
  int v = 0;
  model_lock();
  if (M && contract >= 0 && contract < MAX_CONTRACTS && k >= 0 && k < 10 && w >= 0 && w < 3) {
    i128 values[5];
    kal_query_to(now);
    values[0] = state[contract].level;
    values[1] = state[contract].drift;
    values[2] = state[contract].p00;
    values[3] = state[contract].p01;
    values[4] = state[contract].p11;
    if (k < 5)
      v = (int)(uint32_t)((u128)values[k] >> (32 * w));
    if (k >= 5)
      v = (int)(uint32_t)((u128)capture_words[k - 5] >> (32 * w));
  }
  model_unlock();
  return v;
}

long long lpt_model_kalman_counter(long long now, int id)
{
  long long v = 0;
  model_lock();
  if (M) {
    kal_query_to(now);
    v = kal_counter(id);
  }
  model_unlock();
  return v;
}

int lpt_model_kalman_obs_status(long long now, int contract)
{
  int v = 0;
  model_lock();
  if (M) {
    kal_query_to(now);
    v = kal_obs_status(contract);
  }
  model_unlock();
  return v;
}

/* 0: snapshot write cycle, 1: interval, 2: innovation, 3: start cycle of the running update, 4: cycle in
   which the observation of the last update became ready */
long long lpt_model_kalman_value(long long now, int contract, int which)
{
  long long v = 0;
  model_lock();
  if (M && contract >= 0 && contract < MAX_CONTRACTS) {
    kal_query_to(now);
    switch (which) {
    case 0: v = last_publish[contract]; break;
    case 1: v = last_interval[contract]; break;
    case 2: v = last_innovation[contract]; break;
    case 3: v = engine.running && engine.contract == contract ? engine.start : -1; break;
    case 4: v = last_ready[contract]; break;
    default: break;
    }
  }
  model_unlock();
  return v;
}

/* 0: largest basis difference in LSB, 1: largest fair value difference, 2: updates, 3: decisions */
double lpt_model_kalman_accuracy(int which)
{
  double v = 0;
  model_lock();
  if (M) {
    switch (which) {
    case 0: v = max_basis_lsb; break;
    case 1: v = max_fair_lsb; break;
    case 2: v = (double)accuracy_updates; break;
    case 3: v = (double)accuracy_decisions; break;
    default: break;
    }
  }
  model_unlock();
  return v;
}

/* checks of the update arithmetic for the model's self-test, returning the number of failures */
int kal_selftest(void)
{
  int failures = 0;
  kal_state_t s, d;
  int64_t innovation;

  /* reciprocal at both ends of every seed interval and at spread mantissas: within 2^-31.8 of 2^64 / x,
     |x r2 - 2^64| at most 2^32.2, and every value of steps 6 to 9 in its specified range */
  for (int64_t k = 0; k < 512 + 200001; k++) {
    static const int64_t low[6] = {513, (int64_t)1 << 24, -39844936, 8388576, -6117, (int64_t)1 << 31};
    static const int64_t high[6] = {1022, ((int64_t)1 << 25) - 1, 40763392, 16777152, 388534, (int64_t)1 << 32};
    static const char *names[6] = {"r0", "a", "e1", "r1", "e2", "r2"};
    i128 x, v[6], miss;
    int bad = 0;
    if (k < 512)
      x = ((i128)1 << 32) + ((i128)(k / 2) << 24) + (k % 2 ? ((i128)1 << 24) - 1 : 0);
    else
      x = ((i128)1 << 32) + (i128)(((u128)(k - 512) * 0xFFFFFFFFull) / 200000);
    reciprocal_steps(x, v);
    for (int n = 0; n < 6; n++)
      if (v[n] < low[n] || v[n] > high[n]) {
        printf("FAIL filter reciprocal of %llx: %s = %lld out of range\n", (unsigned long long)x, names[n],
               (long long)v[n]);
        bad = 1;
      }
    miss = x * v[5] - ((i128)1 << 64);
    if (miss < 0)
      miss = -miss;
    if (miss > 4933621867LL) {
      printf("FAIL filter reciprocal of %llx: x r2 - 2^64 = %lld\n", (unsigned long long)x, (long long)miss);
      bad = 1;
    }
    if (bad) {
      failures++;
      break;
    }
  }

  /* ties of the snapshot rounding go toward plus infinity */
  if (publish((i128)1 << 31) != 1 || publish(-((i128)1 << 31)) != 0 || publish(((i128)1 << 31) - 1) != 0 ||
      publish(-((i128)1 << 31) - 1) != -1) {
    printf("FAIL filter snapshot rounding\n");
    failures++;
  }

  /* equal level variance and R give a gain of one half: the level moves half the innovation */
  memset(&s, 0, sizeof s);
  s.p00 = (i128)1 << 48;
  update_fixed(&s, 0, (int64_t)8 << 16, 0, 0, 1u << 24, &innovation);
  if (innovation != (int64_t)8 << 32 || s.level != (i128)4 << 48 || s.p00 != (i128)1 << 47) {
    printf("FAIL filter half gain: level %llx p00 %llx innovation %llx\n", (unsigned long long)s.level,
           (unsigned long long)s.p00, (unsigned long long)innovation);
    failures++;
  }

  /* with no covariance and no noise an update moves the level by the drift alone */
  memset(&s, 0, sizeof s);
  s.drift = (i128)3 << 80;
  update_fixed(&s, 1000, (int64_t)1 << 40, 0, 0, 0, &innovation);
  if (s.level != (i128)3000 << 48 || s.drift != (i128)3 << 80) {
    printf("FAIL filter zero covariance update\n");
    failures++;
  }

  /* gain near 1/32 with the observation 15 LSB above the level: converges with the double filter */
  memset(&s, 0, sizeof s);
  s.level = -((i128)15 << 32);
  s.p00 = (i128)1 << 35;
  double_from_fixed(&s);
  d = s;
  for (int n = 0; n < 300; n++) {
    double diff;
    update_fixed(&s, 768, 0, 370000000u, 0, 1u << 16, &innovation);
    update_double(&s, 768, 0, 370000000u, 0, 1u << 16);
    diff = dabs((double)publish(s.level) - double_basis(&s));
    if (diff > 2) {
      printf("FAIL filter small gain: update %d basis %lld double %.0f\n", n, (long long)publish(s.level),
             double_basis(&s));
      failures++;
      break;
    }
  }
  if (publish(s.level) != 0) {
    printf("FAIL filter small gain: basis %lld after 300 updates\n", (long long)publish(s.level));
    failures++;
  }
  (void)d;
  return failures;
}
