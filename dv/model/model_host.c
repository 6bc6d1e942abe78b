#include <stdlib.h>
#include <string.h>

#include "model.h"

#define HOST_BUF_BYTES 256
#define HOST_FIELDS 5

enum { HF_IP_ID, HF_TCP_SEQ, HF_TCP_ACK, HF_IP_CSUM, HF_TCP_CSUM };

static const int host_field_width[HOST_FIELDS] = {2, 4, 4, 2, 2};

/* host frame registers and the frame in flight of one transmitter */
typedef struct {
  uint8_t buffer[HOST_BUF_BYTES];
  int length;
  int patch;
  int invert;
  uint32_t payload_len;
  uint32_t ip_base;
  uint32_t tcp_base;
  int field_offset[HOST_FIELDS];
  int field_enable[HOST_FIELDS];

  /* pending from a cycle, then started in d and ended in e */
  int64_t pending_from;
  int64_t start_d;
  int64_t end_e;
  int64_t frames_sent;

  /* report fields */
  tod_t report_stamp;
  int report_patched;
  int report_inverted;
  uint32_t report_seq;
  uint32_t report_ack;
} host_t;

static host_t hosts[NUM_SESSIONS];
static host_t *hc = &hosts[0];

/* recent requests at the risk gate's input, at most one per cycle */
#define REQUEST_HISTORY 16
static int64_t request_cycle[REQUEST_HISTORY];
static int request_next;

void host_reset(void)
{
  memset(hosts, 0, sizeof hosts);
  for (int k = 0; k < NUM_SESSIONS; k++) {
    hosts[k].length = 60;
    hosts[k].pending_from = -1;
    hosts[k].start_d = -1;
    hosts[k].end_e = -1;
  }
  hc = &hosts[0];
  for (int i = 0; i < REQUEST_HISTORY; i++)
    request_cycle[i] = -1;
  request_next = 0;
}

/* a decision's order request on the risk gate's input in cycle q, passed or refused */
void host_note_request(int64_t q)
{
  request_cycle[request_next] = q;
  request_next = (request_next + 1) % REQUEST_HISTORY;
}

static int host_reg_apply(int session, int offset, uint32_t data, int64_t a);

static int request_in_risk_gate(int64_t x)
{
  for (int i = 0; i < REQUEST_HISTORY; i++)
    if (request_cycle[i] == x - 1 || request_cycle[i] == x)
      return 1;
  return 0;
}

/* busy from the edge after the send's acknowledge through e - 1 */
int host_busy_of(int session, int64_t x)
{
  const host_t *hc = &hosts[session & 1];
  if (hc->pending_from < 0 || x < hc->pending_from)
    return 0;
  return hc->start_d < 0 || x <= hc->end_e - 1;
}

int host_pending_of(int session, int64_t x)
{
  const host_t *hc = &hosts[session & 1];
  return hc->pending_from >= 0 && x >= hc->pending_from && (hc->start_d < 0 || x <= hc->start_d);
}

int host_busy(int64_t x)
{
  return host_busy_of(0, x);
}

int host_pending(int64_t x)
{
  return host_pending_of(0, x);
}

int64_t host_sent(void)
{
  return hosts[0].frames_sent;
}

/* a write to a host frame register, acknowledged in a; returns 0 for other registers */
int host_reg_write(int session, int offset, uint32_t data, int64_t a)
{
  int taken;
  hc = &hosts[session & 1];
  taken = host_reg_apply(session & 1, offset, data, a);
  hc = &hosts[0];
  return taken;
}

static int host_reg_apply(int session, int offset, uint32_t data, int64_t a)
{
  int64_t q = a - 1;
  int buf_first = REG(ORDER_TX_HOST_BUF_0);
  int buf_stride = REG(ORDER_TX_HOST_BUF_1) - REG(ORDER_TX_HOST_BUF_0);
  static const int field_reg[HOST_FIELDS] = {
      REG(ORDER_TX_HOST_FIELD_IP_ID), REG(ORDER_TX_HOST_FIELD_TCP_SEQ), REG(ORDER_TX_HOST_FIELD_TCP_ACK),
      REG(ORDER_TX_HOST_FIELD_IP_CSUM), REG(ORDER_TX_HOST_FIELD_TCP_CSUM)};
  int is_field = -1;
  int is_buf = offset >= buf_first && offset < buf_first + buf_stride * (HOST_BUF_BYTES / 4);

  for (int i = 0; i < HOST_FIELDS; i++)
    if (offset == field_reg[i])
      is_field = i;
  if (!is_buf && is_field < 0 && offset != REG(ORDER_TX_HOST_SEND) && offset != REG(ORDER_TX_HOST_CTRL) &&
      offset != REG(ORDER_TX_HOST_LEN) && offset != REG(ORDER_TX_HOST_PAYLOAD_LEN) &&
      offset != REG(ORDER_TX_HOST_IP_CSUM_BASE) && offset != REG(ORDER_TX_HOST_TCP_CSUM_BASE))
    return 0;

  /* refused with err while busy, judged in the request cycle */
  if (host_busy_of(session, q)) {
    model_note("host frame register %03x write refused while busy in %lld", offset, (long long)q);
    return 1;
  }

  if (is_buf) {
    int i = (offset - buf_first) / buf_stride * 4;
    for (int b = 0; b < 4; b++)
      hc->buffer[i + b] = (uint8_t)(data >> (8 * b));
  } else if (is_field >= 0) {
    hc->field_offset[is_field] = (int)FIELD(ORDER_TX_HOST_FIELD_IP_ID, OFFSET, data);
    hc->field_enable[is_field] = (int)FIELD(ORDER_TX_HOST_FIELD_IP_ID, ENABLE, data);
  } else if (offset == REG(ORDER_TX_HOST_SEND)) {
    if (FIELD(ORDER_TX_HOST_SEND, SEND, data)) {
      hc->pending_from = a + 1;
      hc->start_d = -1;
      hc->end_e = -1;
      ev_push(a + 1, PRIO_TX, EVT_HOST_TRY, 0, session, 0, 0, NULL);
    }
  } else if (offset == REG(ORDER_TX_HOST_CTRL)) {
    hc->patch = (int)FIELD(ORDER_TX_HOST_CTRL, PATCH, data);
    hc->invert = (int)FIELD(ORDER_TX_HOST_CTRL, INVERT, data);
  } else if (offset == REG(ORDER_TX_HOST_LEN)) {
    int n = (int)FIELD(ORDER_TX_HOST_LEN, LENGTH, data);
    hc->length = n < 60 ? 60 : n > HOST_BUF_BYTES ? HOST_BUF_BYTES : n;
  } else if (offset == REG(ORDER_TX_HOST_PAYLOAD_LEN)) {
    hc->payload_len = FIELD(ORDER_TX_HOST_PAYLOAD_LEN, LENGTH, data);
  } else if (offset == REG(ORDER_TX_HOST_IP_CSUM_BASE)) {
    hc->ip_base = FIELD(ORDER_TX_HOST_IP_CSUM_BASE, SUM, data);
  } else if (offset == REG(ORDER_TX_HOST_TCP_CSUM_BASE)) {
    hc->tcp_base = FIELD(ORDER_TX_HOST_TCP_CSUM_BASE, SUM, data);
  }
  return 1;
}

static uint32_t add_field(uint32_t sum, int offset, uint64_t value, int width)
{
  for (int i = 0; i < width; i++) {
    uint32_t byte = (uint32_t)(value >> (8 * (width - 1 - i))) & 0xFF;
    sum += ((offset + i) & 1) ? byte : byte << 8;
  }
  return sum;
}

static void place_field(uint8_t *frame, uint8_t *taken, int offset, uint64_t value, int width)
{
  for (int i = 0; i < width; i++) {
    int b = offset + i;
    if (b < 8 || b >= hc->length || taken[b])
      continue;
    frame[b] = (uint8_t)(value >> (8 * (width - 1 - i)));
    taken[b] = 1;
  }
}

static uint16_t complement(uint32_t sum)
{
  while (sum > 0xFFFF)
    sum = (sum & 0xFFFF) + (sum >> 16);
  return (uint16_t)(~sum & 0xFFFF);
}

static void host_start(int session, int64_t d)
{
  order_out_t *out;
  int frame_bytes = hc->length + 4;
  int64_t s = d + 1;
  int64_t e = s + 1 + frame_bytes / 8;
  int gap = (frame_bytes % 8) <= 3 ? 1 : 2;
  uint32_t ident = 0, seq = 0, ack = 0;
  uint32_t fcs;

  hc->start_d = d;
  hc->end_e = e;
  tx_port_claim(session, e + gap);
  out = tx_out_slot();
  memset(out, 0, sizeof *out);
  out->host = 1;
  out->port = session ? ORDER_PORT1 : FUT_PORT;
  out->tx_cycle = s;
  out->tx_stamp = tod_at(s);
  out->length = frame_bytes;
  out->fcs_inverted = hc->invert;
  out->ready_cycle = e;
  memcpy(out->frame, hc->buffer, (size_t)hc->length);

  if (hc->patch) {
    uint8_t taken[HOST_BUF_BYTES];
    uint32_t ip = hc->ip_base, tcp = hc->tcp_base;
    uint64_t value[3];
    tx_session_take(session, &ident, &seq, &ack);
    value[HF_IP_ID] = ident;
    value[HF_TCP_SEQ] = seq;
    value[HF_TCP_ACK] = ack;
    if (hc->field_enable[HF_IP_ID])
      ip = add_field(ip, hc->field_offset[HF_IP_ID], ident, 2);
    for (int i = HF_TCP_SEQ; i <= HF_TCP_ACK; i++)
      if (hc->field_enable[i])
        tcp = add_field(tcp, hc->field_offset[i], value[i], 4);
    memset(taken, 0, sizeof taken);
    for (int i = HF_IP_ID; i <= HF_TCP_ACK; i++)
      if (hc->field_enable[i])
        place_field(out->frame, taken, hc->field_offset[i], value[i], host_field_width[i]);
    if (hc->field_enable[HF_IP_CSUM])
      place_field(out->frame, taken, hc->field_offset[HF_IP_CSUM], complement(ip), 2);
    if (hc->field_enable[HF_TCP_CSUM])
      place_field(out->frame, taken, hc->field_offset[HF_TCP_CSUM], complement(tcp), 2);
    out->tcp_seq = seq;
  }

  fcs = crc32_frame(out->frame, (size_t)hc->length);
  if (hc->invert)
    fcs = ~fcs;
  for (int i = 0; i < 4; i++)
    out->frame[hc->length + i] = (uint8_t)(fcs >> (8 * i));
  hc->report_stamp = out->tx_stamp;
  hc->report_patched = hc->patch;
  hc->report_inverted = hc->invert;
  hc->report_seq = seq;
  hc->report_ack = ack;
  model_note("host frame of %d bytes starts in %lld, ends in %lld", hc->length, (long long)d, (long long)e);
  ev_push(e - 1, PRIO_TX, EVT_HOST_END, 0, session, e, 0, NULL);
}

/* host frame report of cycle e, type 0x05 */
static void host_report(int64_t e)
{
  uint64_t beats[3];
  beats[0] = HOST_REPORT_TYPE | (uint64_t)(hc->report_patched & 1) << 8 | (uint64_t)(hc->report_inverted & 1) << 9 |
             (uint64_t)(hc == &hosts[1]) << 10 |
             (uint64_t)(hc->length & 0x1FF) << 16 | (uint64_t)hc->report_stamp.ns << 32;
  beats[1] = (uint64_t)hc->report_seq | (uint64_t)hc->report_ack << 32;
  beats[2] = hc->report_stamp.sec & 0xFFFFFFFFFFFFull;
  stream_side_record_of(0, hc == &hosts[1], e, beats, HOST_REPORT_BEATS);
}

/* a pending host frame starts in the first cycle in which the port is free, no order waits and no request
   was on the risk gate's input in that cycle or the one before */
void host_event(event_t *ev)
{
  int64_t x = ev->cycle;
  int session = ev->b & 1;
  hc = &hosts[session];
  if (ev->type == EVT_HOST_TRY) {
    if (host_pending_of(session, x) && hc->start_d < 0) {
      if (tx_port_free_for_host(session, x) && !request_in_risk_gate(x))
        host_start(session, x);
      else
        ev_push(x + 1, PRIO_TX, EVT_HOST_TRY, 0, session, 0, 0, NULL);
    }
  } else if (ev->type == EVT_HOST_END) {
    hc->frames_sent++;
    if (hc->report_patched && !hc->report_inverted)
      tx_session_advance(session, ev->c, hc->payload_len);
    host_report(ev->c);
  }
  hc = &hosts[0];
}

/* record type to its queue */
static int side_kind(int type)
{
  return type == HOST_REPORT_TYPE ? 0 : type == 0x03 ? 1 : type == 0x04 ? 2 : -1;
}

int lpt_model_next_record(long long now, int type, long long *beats, int *count, long long *cycle)
{
  int kind = side_kind(type), n = 0, found = 0;
  int64_t at = 0;
  const uint64_t *b;
  model_lock();
  if (M && kind >= 0) {
    lpt_model_advance(now);
    b = stream_next_side(now, kind, &n, &at);
    if (b) {
      for (int i = 0; i < n; i++)
        beats[i] = (long long)b[i];
      *count = n;
      *cycle = at;
      found = 1;
    }
  }
  model_unlock();
  return found;
}

/* the next record of a type from one session's queue */
int lpt_model_next_record_of(long long now, int type, int session, long long *beats, int *count, long long *cycle)
{
  int kind = side_kind(type), n = 0, found = 0;
  int64_t at = 0;
  const uint64_t *b;
  model_lock();
  if (M && kind >= 0 && session >= 0 && session < NUM_SESSIONS) {
    lpt_model_advance(now);
    b = stream_next_side_of(now, kind, session, &n, &at);
    if (b) {
      for (int i = 0; i < n; i++)
        beats[i] = (long long)b[i];
      *count = n;
      *cycle = at;
      found = 1;
    }
  }
  model_unlock();
  return found;
}

/* host frame reports (0x05), response records (0x03) or segment records (0x04) dropped before cycle `now` */
long long lpt_model_record_drops(long long now, int type)
{
  int kind = side_kind(type);
  long long drops = 0;
  model_lock();
  if (M && kind >= 0) {
    lpt_model_advance(now);
    drops = (long long)stream_side_drops(now, kind);
  }
  model_unlock();
  return drops;
}

/* HOST_STATUS of a transmitter instance as a read in cycle `now` returns it */
int lpt_model_host_status_of(long long now, int session)
{
  int value = 0;
  model_lock();
  if (M && session >= 0 && session < NUM_SESSIONS) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = host_pending_of(session, now) | host_busy_of(session, now) << 1;
  }
  model_unlock();
  return value;
}

/* HOST_STATUS as a read in cycle `now` returns it */
int lpt_model_host_status(long long now)
{
  int value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = host_pending(now) | host_busy(now) << 1;
  }
  model_unlock();
  return value;
}
