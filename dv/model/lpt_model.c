#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

model_t *M;

/* every input and query can be written to a file and replayed outside the simulator */
static FILE *record_file;

static void record(const char *fmt, ...)
{
  va_list ap;
  if (!record_file) {
    const char *path = getenv("LPT_MODEL_RECORD");
    if (!path)
      return;
    record_file = fopen(path, "w");
    if (!record_file)
      return;
  }
  va_start(ap, fmt);
  vfprintf(record_file, fmt, ap);
  va_end(ap);
  fflush(record_file);
}

static void model_free(void)
{
  if (!M)
    return;
  for (int i = 0; i < M->heap_len; i++)
    free(M->heap[i].ptr);
  free(M->heap);
  free(M->orders);
  free(M->events);
  free(M->reports);
  free(M->rec_log);
  free(M);
  M = NULL;
}

static void locked_lpt_model_reset(int num_indices, int num_constituents, int num_contracts)
{
  lpt_model_reset_at(0, num_indices, num_constituents, num_contracts);
}

static void locked_lpt_model_reset_at(long long cycle, int num_indices, int num_constituents, int num_contracts)
{
  record("R %lld %d %d %d\n", cycle, num_indices, num_constituents, num_contracts);
  model_free();
  M = (model_t *)calloc(1, sizeof(model_t));
  if (num_indices < 1 || num_indices > MAX_INDICES || num_constituents < 1 ||
      num_constituents > MAX_CONSTITUENTS || num_contracts < 1 || num_contracts > MAX_CONTRACTS) {
    model_error("build sizes out of range (%d indices, %d constituents, %d contracts)", num_indices,
                num_constituents, num_contracts);
    if (num_indices < 1 || num_indices > MAX_INDICES)
      num_indices = 1;
    if (num_constituents < 1 || num_constituents > MAX_CONSTITUENTS)
      num_constituents = 32;
    if (num_contracts < 1 || num_contracts > MAX_CONTRACTS)
      num_contracts = 1;
  }
  M->num_indices = num_indices;
  M->num_constituents = num_constituents;
  M->num_contracts = num_contracts;
  M->reset_cycle = cycle;
  /* ready follows the estimator clearing, which starts in the first cycle out of reset */
  M->ready_cycle = cycle + (num_indices * num_constituents > 4096 ? num_indices * num_constituents : 4096);
  M->input_cycle = cycle;
  M->given = cycle;
  M->processed = cycle - 1;
  M->stepped = cycle - 1;
  M->kill_pulse_cycle = -1;
  /* price rows start at tag 0xFFFF after the clearing */
  for (int l = 0; l < NUM_CASH; l++)
    for (int i = 0; i < MAX_INDICES * MAX_CONSTITUENTS; i++)
      M->tag[l][i] = 0xFFFF;
  tod_reset(cycle);
  stream_reset(cycle);
  front_reset();
  back_reset();
  fo_reset();
}

/* ready seen by `cycle` at the latest. The reset cycle itself skips the clearing, as the self-test does,
   and any other cycle before the end of the clearing is a design fault. */
static void locked_lpt_model_ready(long long cycle)
{
  record("Y %lld\n", cycle);
  if (!M || cycle >= M->ready_cycle)
    return;
  if (cycle != M->reset_cycle) {
    model_error("engine ready by cycle %lld, but the clearing after the reset of cycle %lld ends in cycle %lld",
                cycle, (long long)M->reset_cycle, (long long)M->ready_cycle);
    return;
  }
  M->ready_cycle = cycle;
}

/* every input of cycles below `cycle` has been given */
static void advance_to(int64_t cycle)
{
  if (cycle < M->input_cycle) {
    model_error("input at cycle %lld after cycle %lld", (long long)cycle, (long long)M->input_cycle);
    return;
  }
  M->given = cycle;
  /* the front end of cycle c reads time commands of earlier cycles, so step both together */
  while (M->stepped < cycle - 1) {
    if (M->poll)
      fo_poll(M->stepped + 1);
    run_until(M->stepped + 1);
    M->stepped++;
    front_advance(M->stepped);
    fo_link_note(M->stepped);
  }
  M->input_cycle = cycle;
  run_until(cycle);
}

static void locked_lpt_model_advance(long long cycle)
{
  record("A %lld\n", cycle);
  if (M)
    advance_to(cycle);
}

/* block as on the pins, payload scrambled */
static void locked_lpt_model_rx_block(long long cycle, int port, int sync_header, long long payload)
{
  record("B %lld %d %d %llx\n", cycle, port, sync_header, (unsigned long long)payload);
  /* blocks during reset are ignored, as the engine ignores them */
  if (!M || port < 0 || port >= NUM_LINKS || cycle < M->reset_cycle)
    return;
  advance_to(cycle);
  if (port < NUM_PORTS || front_has_port3())
    front_block_line(cycle, port, sync_header, (uint64_t)payload);
}

/* block content after descrambling */
static void locked_lpt_model_rx_block_plain(long long cycle, int port, int sync_header, long long payload)
{
  record("P %lld %d %d %llx\n", cycle, port, sync_header, (unsigned long long)payload);
  if (!M || port < 0 || port >= NUM_LINKS || cycle < M->reset_cycle)
    return;
  advance_to(cycle);
  if (port < NUM_PORTS || front_has_port3())
    front_block(cycle, port, sync_header, (uint64_t)payload);
}

static void locked_lpt_model_rx_block32(long long cycle, int port, int sync_header, int payload_lo, int payload_hi)
{
  lpt_model_rx_block(cycle, port, sync_header,
                     (long long)((uint64_t)(uint32_t)payload_hi << 32 | (uint32_t)payload_lo));
}

static void locked_lpt_model_rx_block_plain32(long long cycle, int port, int sync_header, int payload_lo,
                                int payload_hi)
{
  lpt_model_rx_block_plain(cycle, port, sync_header,
                           (long long)((uint64_t)(uint32_t)payload_hi << 32 | (uint32_t)payload_lo));
}

/* Byte strobes are taken by the order session's registers, and the feed decoders take every write whole. A write
   with partial strobes to any other unit changes nothing in the model. */
static void locked_lpt_model_host_write_strobe(long long cycle, int address, int data, int strobe)
{
  record("S %lld %x %x %x\n", cycle, (unsigned)address, (unsigned)data, (unsigned)strobe);
  int region = (address >> 16) & 0xF;
  int instance = (address >> 14) & 0x3;
  int offset = address & 0x3FFC;
  if (!M || cycle < M->reset_cycle)
    return;
  if (address & 3)
    return;
  strobe &= 0xF;
  if (strobe != 0xF && region != REGION(SESSION) && region != REGION(DECODER))
    return;
  if (cycle < M->input_cycle) {
    model_error("host write of cycle %lld given after the inputs of cycle %lld; writes must be given "
                "at their handshake cycle, in order with the blocks",
                cycle, (long long)M->input_cycle);
    return;
  }
  advance_to(cycle);
  if (region == REGION(PCS) || region == REGION(MAC) || region == REGION(PARSER) ||
      region == REGION(DECODER))
    front_host_write(cycle, region, instance, offset, (uint32_t)data);
  else if (region == REGION(SESSION) && instance < NUM_SESSIONS) {
    /* the per-cycle look-ahead for failures runs once a write can make one other than a release halt */
    if (instance == 1 || offset == REG(SESSION_TIMEOUT))
      M->poll = 1;
    session_host_write_of(instance, cycle, offset, (uint32_t)data, strobe);
  } else if (region == REGION(SESSION) && instance == 2) {
    M->poll = 1;
    fo_host_write(cycle, offset, (uint32_t)data, strobe);
  }
  else if (region != REGION(GLOBAL) && region <= REGION(EVENT_LOG))
    back_host_write(cycle, region, instance, offset, (uint32_t)data);
}

/* the next frame of a port (-1 for either) in start order, once its pad and FCS are known */
static int take_frame(long long now, int port, unsigned char *frame, int *length, long long *tx_cycle, int *pad_beats,
                      int *fcs_inverted, int *host, int *frame_port)
{
  order_out_t *o = NULL;
  if (!M)
    return 0;
  advance_to(now);
  for (int i = M->orders_head; i < M->orders_len; i++) {
    if (M->orders[i].taken || (port >= 0 && M->orders[i].port != port))
      continue;
    o = &M->orders[i];
    break;
  }
  if (!o || o->ready_cycle < 0)
    return 0;
  o->taken = 1;
  memcpy(frame, o->frame, (size_t)(o->length < LPT_MODEL_FRAME_MAX ? o->length : LPT_MODEL_FRAME_MAX));
  *length = o->length;
  *tx_cycle = o->tx_cycle;
  *pad_beats = o->pad_beats;
  *fcs_inverted = o->fcs_inverted;
  if (host)
    *host = o->host;
  if (frame_port)
    *frame_port = o->port;
  while (M->orders_head < M->orders_len && M->orders[M->orders_head].taken)
    M->orders_head++;
  /* taken orders are dropped from the front, pending events index orders from orders_base */
  if (M->orders_head >= 256 && 2 * M->orders_head >= M->orders_len) {
    memmove(M->orders, M->orders + M->orders_head,
            sizeof(order_out_t) * (size_t)(M->orders_len - M->orders_head));
    M->orders_len -= M->orders_head;
    M->orders_base += M->orders_head;
    M->orders_head = 0;
  }
  return 1;
}

static int locked_lpt_model_next_order(long long now, unsigned char *frame, int *length, long long *tx_cycle,
                         int *pad_beats, int *fcs_inverted)
{
  record("O %lld\n", now);
  return take_frame(now, FUT_PORT, frame, length, tx_cycle, pad_beats, fcs_inverted, NULL, NULL);
}

static int locked_lpt_model_next_report(long long now, long long *beats, int *count, long long *cycle)
{
  record("Q %lld\n", now);
  report_t *r;
  if (!M)
    return 0;
  advance_to(now);
  stream_to(now);
  while (M->reports_head < M->reports_len &&
         (M->reports[M->reports_head].status == 2 || M->reports[M->reports_head].status == 3))
    M->reports_head++;
  if (M->reports_head >= M->reports_len)
    return 0;
  r = &M->reports[M->reports_head];
  if (r->status != 1)
    return 0;
  M->reports_head++;
  for (int k = 0; k < r->count; k++)
    beats[k] = (long long)r->beats[k];
  *count = r->count;
  *cycle = r->cycle;
  return 1;
}

/* the next order report of one session's queue; reports taken here are not given by lpt_model_next_report */
int lpt_model_next_report_of(long long now, int session, long long *beats, int *count, long long *cycle)
{
  int found = 0;
  model_lock();
  if (M) {
    advance_to(now);
    stream_to(now);
    for (int i = M->reports_head; i < M->reports_len; i++) {
      report_t *r = &M->reports[i];
      if (r->session != session || r->status == 2 || r->status == 3)
        continue;
      if (r->status != 1)
        break;
      r->status = 3;
      for (int k = 0; k < r->count; k++)
        beats[k] = (long long)r->beats[k];
      *count = r->count;
      *cycle = r->cycle;
      found = 1;
      break;
    }
  }
  model_unlock();
  return found;
}

static int locked_lpt_model_next_event(long long now, long long *beats, int *count, long long *cycle)
{
  record("E %lld\n", now);
  int i;
  if (!M)
    return 0;
  advance_to(now);
  i = stream_next_event(now);
  if (i < 0)
    return 0;
  for (int k = 0; k < M->events[i].count; k++)
    beats[k] = (long long)M->events[i].beats[k];
  *count = M->events[i].count;
  *cycle = M->events[i].cycle;
  return 1;
}

/* m_axis_tready of a cycle, given with the other inputs of that cycle; high when never given */
static void locked_lpt_model_axis_tready(long long cycle, int tready)
{
  record("T %lld %d\n", cycle, tready);
  if (!M || cycle < M->reset_cycle)
    return;
  advance_to(cycle);
  stream_tready(cycle, tready);
}

static long long locked_lpt_model_drops(int reports)
{
  return M ? (reports ? M->report_drops : M->event_drops) : 0;
}

static int locked_lpt_model_errors(void)
{
  return M ? M->errors : 0;
}

static const char *locked_lpt_model_last_error(void)
{
  return M ? M->last_error : "";
}

static long long locked_lpt_model_index_value(int index, int bank, int word)
{
  u128 v;
  if (!M || index < 0 || index >= MAX_INDICES || bank < 0 || bank > 1)
    return 0;
  v = (u128)wrap80(M->acc[index][bank]);
  return (long long)(uint64_t)(word ? (v >> 64) & 0xFFFF : v);
}

static int locked_lpt_model_order_count(void)
{
  return M ? (int)(M->orders_base + M->orders_len) : 0;
}

static long long locked_lpt_model_counter(int id)
{
  if (!M)
    return 0;
  switch (id) {
  case 0: return M->passed;
  case 1: return M->refused;
  case 2: return M->index_checks;
  case 3: return M->port[0].count_records + M->port[1].count_records + M->port[2].count_records;
  case 4: return M->port[0].count_frames_good + M->port[1].count_frames_good + M->port[2].count_frames_good;
  case 5: return M->port[0].count_frames_bad + M->port[1].count_frames_bad + M->port[2].count_frames_bad;
  case 6: return M->lookup_misses[0] + M->lookup_misses[1];
  case 7: return M->host_released;
  case 8: return M->stray_releases;
  case 9: return M->release_mismatch;
  default: return 0;
  }
}

/* entry points, one caller at a time */
void lpt_model_reset(int num_indices, int num_constituents, int num_contracts)
{
  model_lock();
  locked_lpt_model_reset(num_indices, num_constituents, num_contracts);
  model_unlock();
}

void lpt_model_reset_at(long long cycle, int num_indices, int num_constituents, int num_contracts)
{
  model_lock();
  locked_lpt_model_reset_at(cycle, num_indices, num_constituents, num_contracts);
  model_unlock();
}

void lpt_model_ready(long long cycle)
{
  model_lock();
  locked_lpt_model_ready(cycle);
  model_unlock();
}

void lpt_model_advance(long long cycle)
{
  model_lock();
  locked_lpt_model_advance(cycle);
  model_unlock();
}

void lpt_model_rx_block(long long cycle, int port, int sync_header, long long payload)
{
  model_lock();
  locked_lpt_model_rx_block(cycle, port, sync_header, payload);
  model_unlock();
}

void lpt_model_rx_block_plain(long long cycle, int port, int sync_header, long long payload)
{
  model_lock();
  locked_lpt_model_rx_block_plain(cycle, port, sync_header, payload);
  model_unlock();
}

void lpt_model_rx_block32(long long cycle, int port, int sync_header, int payload_lo, int payload_hi)
{
  model_lock();
  locked_lpt_model_rx_block32(cycle, port, sync_header, payload_lo, payload_hi);
  model_unlock();
}

void lpt_model_rx_block_plain32(long long cycle, int port, int sync_header, int payload_lo,
                                int payload_hi)
{
  model_lock();
  locked_lpt_model_rx_block_plain32(cycle, port, sync_header, payload_lo, payload_hi);
  model_unlock();
}

void lpt_model_host_write(long long cycle, int address, int data)
{
  model_lock();
  locked_lpt_model_host_write_strobe(cycle, address, data, 0xF);
  model_unlock();
}

void lpt_model_host_write_strobe(long long cycle, int address, int data, int strobe)
{
  model_lock();
  locked_lpt_model_host_write_strobe(cycle, address, data, strobe);
  model_unlock();
}

int lpt_model_next_order(long long now, unsigned char *frame, int *length, long long *tx_cycle,
                         int *pad_beats, int *fcs_inverted)
{
  int result;
  model_lock();
  result = locked_lpt_model_next_order(now, frame, length, tx_cycle, pad_beats, fcs_inverted);
  model_unlock();
  return result;
}

int lpt_model_next_report(long long now, long long *beats, int *count, long long *cycle)
{
  int result;
  model_lock();
  result = locked_lpt_model_next_report(now, beats, count, cycle);
  model_unlock();
  return result;
}

int lpt_model_next_event(long long now, long long *beats, int *count, long long *cycle)
{
  int result;
  model_lock();
  result = locked_lpt_model_next_event(now, beats, count, cycle);
  model_unlock();
  return result;
}

void lpt_model_axis_tready(long long cycle, int tready)
{
  model_lock();
  locked_lpt_model_axis_tready(cycle, tready);
  model_unlock();
}

long long lpt_model_drops(int reports)
{
  long long result;
  model_lock();
  result = locked_lpt_model_drops(reports);
  model_unlock();
  return result;
}

int lpt_model_errors(void)
{
  int result;
  model_lock();
  result = locked_lpt_model_errors();
  model_unlock();
  return result;
}

const char *lpt_model_last_error(void)
{
  const char *result;
  model_lock();
  result = locked_lpt_model_last_error();
  model_unlock();
  return result;
}

long long lpt_model_index_value(int index, int bank, int word)
{
  long long result;
  model_lock();
  result = locked_lpt_model_index_value(index, bank, word);
  model_unlock();
  return result;
}

int lpt_model_order_count(void)
{
  int result;
  model_lock();
  result = locked_lpt_model_order_count();
  model_unlock();
  return result;
}

long long lpt_model_counter(int id)
{
  long long result;
  model_lock();
  result = locked_lpt_model_counter(id);
  model_unlock();
  return result;
}

long long lpt_model_session_value(long long now, int which)
{
  long long value = 0;
  model_lock();
  if (M) {
    if (now > M->input_cycle)
      lpt_model_advance(now);
    value = lpt_model_session_value_of(now, 0, which);
  }
  model_unlock();
  return value;
}

int lpt_model_next_tx(long long now, int port, unsigned char *frame, int *length, long long *tx_cycle, int *pad_beats,
                      int *fcs_inverted, int *host)
{
  int result = 0;
  model_lock();
  record("N %lld %d\n", now, port);
  if (port == FUT_PORT || port == ORDER_PORT1)
    result = take_frame(now, port, frame, length, tx_cycle, pad_beats, fcs_inverted, host, NULL);
  model_unlock();
  return result;
}

int lpt_model_next_tx_any(long long now, int *port, unsigned char *frame, int *length, long long *tx_cycle,
                          int *pad_beats, int *fcs_inverted, int *host)
{
  int result;
  model_lock();
  record("M %lld\n", now);
  result = take_frame(now, -1, frame, length, tx_cycle, pad_beats, fcs_inverted, host, port);
  model_unlock();
  return result;
}

/* an order port carries a frame from its start block to its Terminate block and idle otherwise */
int lpt_model_tx_line(long long now, int port)
{
  int result = -1;
  model_lock();
  if (M && (port == FUT_PORT || port == ORDER_PORT1)) {
    if (now > M->input_cycle)
      advance_to(now);
    result = 1;
    for (int i = 0; i < M->orders_len; i++) {
      const order_out_t *o = &M->orders[i];
      if (o->port == port && o->tx_cycle <= now && (o->ready_cycle < 0 || now <= o->ready_cycle))
        result = 0;
    }
  }
  model_unlock();
  return result;
}

/* order table entry in cycle now */
long long lpt_model_entry_state(long long now, int entry, int which)
{
  long long value = 0;
  model_lock();
  if (M && entry >= 0 && entry < NUM_ENTRIES) {
    if (now > M->input_cycle)
      advance_to(now);
    switch (which) {
    case 0: value = (long long)(M->entry_open >> entry & 1); break;
    case 1: value = M->entry_session[entry]; break;
    case 2: value = M->entry_orphan[entry] && M->entry_orphan_from[entry] <= now; break;
    case 3: value = (long long)M->entry_qty[entry]; break;
    case 4: value = (long long)M->entry_counter[entry]; break;
    case 5: value = (long long)(M->entry_intx >> entry & 1); break;
    default: break;
    }
  }
  model_unlock();
  return value;
}
