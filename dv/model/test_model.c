#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

static int failures;

#define EXPECT(cond, ...)                     \
  do {                                        \
    if (!(cond)) {                            \
      failures++;                             \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                    \
      printf("\n");                           \
    }                                         \
  } while (0)

/* hash worked examples of the instrument lookup section */
static void test_hash(void)
{
  EXPECT(lookup_hash(0, 0x12345678u, 0x9E3779B9u) == 0x39C, "bank 0 example");
  EXPECT(lookup_hash(1, 0x12345678u, 0x7F4A7C15u) == 0x2FB, "bank 1 example");
  EXPECT(lookup_hash(0, 1, 0) == 0x003, "bank 0 id 1");
  EXPECT(lookup_hash(1, 1, 0) == 0x241, "bank 1 id 1");
}

/* crc-32 check value and the receive residue */
static void test_crc(void)
{
  uint8_t buf[64];
  uint32_t fcs;
  memcpy(buf, "123456789", 9);
  EXPECT(crc32_frame(buf, 9) == 0xCBF43926u, "crc-32 check value");
  for (int i = 0; i < 60; i++)
    buf[i] = (uint8_t)(i * 7 + 3);
  fcs = crc32_frame(buf, 60);
  for (int i = 0; i < 4; i++)
    buf[60 + i] = (uint8_t)(fcs >> (8 * i));
  EXPECT(crc32_update(0xFFFFFFFFu, buf, 64) == 0xDEBB20E3u, "residue over data and fcs");
  buf[10] ^= 1;
  EXPECT(crc32_update(0xFFFFFFFFu, buf, 64) != 0xDEBB20E3u, "residue after a bit error");
}

/* ipv4 header checksum of a known header */
static void test_checksum(void)
{
  static const uint8_t hdr[20] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                                  0xB8, 0x61, 0xC0, 0xA8, 0x00, 0x01, 0xC0, 0xA8, 0x00, 0xC7};
  uint8_t zero[20];
  EXPECT(csum_fold(csum_add(0, hdr, 20)) == 0xFFFF, "header with its checksum sums to 0xFFFF");
  memcpy(zero, hdr, 20);
  zero[10] = zero[11] = 0;
  EXPECT((uint16_t)~csum_fold(csum_add(0, zero, 20)) == 0xB861, "checksum of the header");
}

/* fair value: floor shifts and both saturations */
static void test_fair_value(void)
{
  int64_t t48;
  i128 t56;
  i128 max80 = ((i128)1 << 79) - 1;
  int64_t max64 = INT64_MAX;
  int64_t f;

  f = fair_value((i128)120 << 16, 0, 1 << 24, 0, &t48, &t56);
  EXPECT(f == (120 << 16) && t48 == (120 << 16), "ratio one, no shift");

  f = fair_value(max80, 0, 1 << 24, max64, &t48, &t56);
  EXPECT(t56 == ((i128)1 << 47) - 1, "index saturates to 48 bits");
  EXPECT(f == max64, "fair value saturates to 64 bits");

  f = fair_value(-max80 - 1, 0, INT32_MAX, INT64_MIN, &t48, &t56);
  EXPECT(t56 == asr(-((i128)1 << 47) * INT32_MAX, 24), "negative saturation then product");
  EXPECT(f == INT64_MIN, "fair value saturates low");

  f = fair_value(-1, 4, 3, 10, &t48, &t56);
  EXPECT(t56 == -1 && f == 9, "floor shifts round toward minus infinity");

  f = fair_value(((i128)1 << 80) + 5, 0, 1 << 24, 0, &t48, &t56);
  EXPECT(f == 5, "index read modulo 2^80");

  /* index term beyond 48 bits is saturated in the report but not in the fair value */
  f = fair_value(((i128)1 << 47) - 1, 0, INT32_MAX, 0, &t48, &t56);
  EXPECT(t48 == ((int64_t)1 << 47) - 1 && (i128)f == t56, "report term saturates to 48 bits");
}

static void test_int80(void)
{
  i128 top = ((i128)1 << 79) - 1;
  EXPECT(wrap80(top + 1) == -((i128)1 << 79), "80-bit wrap");
  EXPECT(wrap80(-((i128)1 << 79) - 1) == top, "80-bit wrap below");
  EXPECT(asr(-5, 1) == -3 && asr(5, 1) == 2, "floor shift");
  EXPECT(sat_bits((i128)1 << 40, 32) == INT32_MAX, "sat 32");
}

/* frame and block helpers for the end-to-end case */
typedef struct {
  uint8_t b[2048];
  int n;
} frame_t;

static void put16(uint8_t *p, int v)
{
  p[0] = (uint8_t)(v >> 8);
  p[1] = (uint8_t)v;
}

static void udp_frame(frame_t *f, uint64_t dst, int udp_port, const uint8_t *pay, int len)
{
  int e = 14, tl = 20 + 8 + len;
  uint32_t fcs;
  memset(f, 0, sizeof *f);
  for (int i = 0; i < 6; i++)
    f->b[i] = (uint8_t)(dst >> (40 - 8 * i));
  f->b[6] = 0x02;
  put16(f->b + 12, 0x0800);
  f->b[e] = 0x45;
  put16(f->b + e + 2, tl);
  f->b[e + 8] = 64;
  f->b[e + 9] = 17;
  f->b[e + 12] = 10;
  f->b[e + 16] = 239;
  put16(f->b + e + 10, (uint16_t)~csum_fold(csum_add(0, f->b + e, 20)));
  put16(f->b + e + 20, 4000);
  put16(f->b + e + 22, udp_port);
  put16(f->b + e + 24, 8 + len);
  memcpy(f->b + e + 28, pay, (size_t)len);
  f->n = e + tl;
  while (f->n < 60)
    f->b[f->n++] = 0;
  fcs = crc32_frame(f->b, (size_t)f->n);
  for (int i = 0; i < 4; i++)
    f->b[f->n++] = (uint8_t)(fcs >> (8 * i));
}

typedef struct {
  int sh;
  uint64_t payload;
  int gap_after;
} block_t;

static int encode(const frame_t *f, block_t *out)
{
  static const int ttype[8] = {0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF};
  int n = 0, i = 0;
  memset(out, 0, sizeof(block_t) * (size_t)(f->n / 8 + 3));
  out[n].sh = 1;
  out[n].payload = 0x78 | 0x555555555555ull << 8 | 0xD5ull << 56;
  n++;
  for (; i + 8 <= f->n; i += 8) {
    uint64_t v = 0;
    for (int k = 7; k >= 0; k--)
      v = v << 8 | f->b[i + k];
    out[n].sh = 2;
    out[n].payload = v;
    n++;
  }
  {
    int rest = f->n - i;
    uint64_t v = (uint64_t)ttype[rest];
    for (int k = 0; k < rest; k++)
      v |= (uint64_t)f->b[i + k] << (8 + 8 * k);
    out[n].sh = 1;
    out[n].payload = v;
    n++;
  }
  return n;
}

#define A(unit, inst, name) ((int)LPT_##unit##_BASE | (inst) << 14 | (int)LPT_##unit##_##name)

static int64_t now;
static const uint64_t cash_mac = 0x01005E000001ull;
static uint64_t cash_seq = 2;
static int bubble[NUM_LINKS];
static int64_t presented0;
static block_t stream[NUM_LINKS][4096];
static int stream_len[NUM_LINKS];

static void host(int addr, uint32_t data)
{
  lpt_model_host_write(now, addr, (int)data);
  now += 6;
}

static uint64_t scrambler[NUM_LINKS];

static uint64_t scramble(int p, uint64_t in)
{
  uint64_t s = scrambler[p], out = 0;
  for (int i = 0; i < 64; i++) {
    uint64_t bit = (in >> i & 1) ^ (s >> 38 & 1) ^ (s >> 57 & 1);
    out |= bit << i;
    s = ((s << 1) | bit) & ((1ull << 58) - 1);
  }
  scrambler[p] = s;
  return out;
}


static void tick(void)
{
  for (int p = 0; p < NUM_LINKS; p++) {
    block_t b = {1, 0x1E, 0};
    if (bubble[p]) {
      bubble[p]--;
      continue;
    }
    if (stream_len[p]) {
      b = stream[p][0];
      memmove(&stream[p][0], &stream[p][1], sizeof(block_t) * (size_t)(--stream_len[p]));
      bubble[p] = b.gap_after;
    }
    if (p == 1)
      lpt_model_rx_block_plain(now, p, b.sh, (long long)b.payload);
    else
      lpt_model_rx_block(now, p, b.sh, (long long)scramble(p, b.payload));
    if (p == 0)
      presented0++;
  }
  now++;
}

static void run(int cycles)
{
  for (int i = 0; i < cycles; i++)
    tick();
}

static void queue_frame(int p, const frame_t *f)
{
  stream_len[p] += encode(f, &stream[p][stream_len[p]]);
  /* inter-packet gap */
  stream[p][stream_len[p]].sh = 1;
  stream[p][stream_len[p]].gap_after = 0;
  stream[p][stream_len[p]++].payload = 0x1E;
}

/* cycle at which the block holding frame byte `byte` of the next queued frame is presented */
static int64_t byte_block_cycle(int p, int byte)
{
  return now + stream_len[p] + 1 + byte / 8;
}

static void le(uint8_t *p, uint64_t v, int n)
{
  for (int i = 0; i < n; i++)
    p[i] = (uint8_t)(v >> (8 * i));
}

static int64_t clear_faults(int p)
{
  /* the host reads the fault count and clears with it */
  int count = lpt_model_fault_count(now, p, 0);
  host(A(DECODER, p, FAULT_CLEAR), (uint32_t)(count << 8));
  return count;
}

static const uint64_t fut_mac = 0x01005E000002ull;

/* order template of the transmitter instance: ethernet, ipv4, tcp and a 20-byte message */
static void load_order_template(int inst)
{
  uint8_t t[128];
  uint32_t ip_sum, tcp_sum;
  int e = 14, u = 34;
  memset(t, 0, sizeof t);
  for (int i = 0; i < 6; i++)
    t[i] = (uint8_t)(0x10 + i);
  put16(t + 12, 0x0800);
  t[e] = 0x45;
  put16(t + e + 2, 20 + 20 + 20);
  t[e + 8] = 64;
  t[e + 9] = 6;
  t[e + 12] = 10;
  t[e + 15] = 1;
  t[e + 16] = 10;
  t[e + 19] = 2;
  put16(t + u, 40000);
  put16(t + u + 2, 9000);
  t[u + 12] = 0x50;
  t[u + 13] = 0x18;
  put16(t + u + 14, 1024);
  t[54] = 20;
  t[56] = 0x30;
  ip_sum = csum_fold(csum_add(0, t + e, 20));
  {
    uint8_t pseudo[12];
    memcpy(pseudo, t + e + 12, 8);
    pseudo[8] = 0;
    pseudo[9] = 6;
    put16(pseudo + 10, 40);
    tcp_sum = csum_fold(csum_add(csum_add(0, pseudo, 12), t + u, 40));
  }
  for (int i = 0; i < 32; i++)
    host(A(ORDER_TX, inst, TEMPLATE_0) + 4 * i,
         (uint32_t)(t[4 * i] | t[4 * i + 1] << 8 | t[4 * i + 2] << 16 | (uint32_t)t[4 * i + 3] << 24));
  host(A(ORDER_TX, inst, TEMPLATE_LEN), 74);
  host(A(ORDER_TX, inst, TCP_PAYLOAD_LEN), 20);
  host(A(ORDER_TX, inst, IP_CSUM_BASE), ip_sum);
  host(A(ORDER_TX, inst, TCP_CSUM_BASE), tcp_sum);
  host(A(ORDER_TX, inst, FIELD_ORDER_ID), 58u | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_INSTRUMENT), 66u | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_SIDE), 57u | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_PRICE), 70u | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_QTY), 62u + 100u);
  host(A(ORDER_TX, inst, FIELD_IP_ID), (uint32_t)(e + 4) | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_TCP_SEQ), (uint32_t)(u + 4) | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_TCP_ACK), (uint32_t)(u + 8) | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_IP_CSUM), (uint32_t)(e + 10) | 1u << 8);
  host(A(ORDER_TX, inst, FIELD_TCP_CSUM), (uint32_t)(u + 16) | 1u << 8);
  host(A(ORDER_TX, inst, INSTRUMENT_0), 5001);
}

/* reset, lock, configure and a two-sided book (bid 99, ask 100) */
static void setup_engine(void)
{
  frame_t f;
  uint8_t pay[256];

  now = 100;
  stream_len[0] = stream_len[1] = stream_len[2] = stream_len[3] = 0;
  bubble[0] = bubble[1] = bubble[2] = bubble[3] = 0;
  presented0 = 0;
  cash_seq = 2;
  lpt_model_reset_at(now, 4, 512, 8);
  lpt_model_ready(now);
  for (int p = 0; p < NUM_LINKS; p++)
    scrambler[p] = 0x2AAAAAAAAAAAAAAull + (uint64_t)p;
  run(100);
  EXPECT(M->port[0].status_lock && M->port[2].status_lock, "block lock after idles");

  /* parser groups and decoder templates */
  host(A(PARSER, 0, GROUP0_ADDR_LO), (uint32_t)cash_mac);
  host(A(PARSER, 0, GROUP0_ADDR_HI), (uint32_t)(cash_mac >> 32));
  host(A(PARSER, 0, GROUP0_MATCH), 5000u | 0u << 16 | 1u << 31);
  host(A(PARSER, 2, GROUP0_ADDR_LO), (uint32_t)fut_mac);
  host(A(PARSER, 2, GROUP0_ADDR_HI), (uint32_t)(fut_mac >> 32));
  host(A(PARSER, 2, GROUP0_MATCH), 6000u | 0u << 16 | 1u << 31);
  host(A(DECODER, 0, TMPL_KIND), KIND_CASH);
  host(A(DECODER, 0, TMPL_ID), 4u | 1u << 31);
  host(A(DECODER, 0, TMPL_PRICE), 8u | 1u << 31);
  host(A(DECODER, 0, TMPL_CMD), 0u);
  host(A(DECODER, 0, TYPE_0), 0x10u | 1u << 8);
  host(A(DECODER, 2, TMPL_KIND), KIND_FUTURES);
  host(A(DECODER, 2, TMPL_SIDE), 3u | 1u << 31);
  host(A(DECODER, 2, TMPL_ID), 4u | 1u << 31);
  host(A(DECODER, 2, TMPL_PRICE), 8u | 1u << 31);
  host(A(DECODER, 2, TMPL_SIZE), 12u | 1u << 31);
  host(A(DECODER, 2, TMPL_CMD), 0u);
  host(A(DECODER, 2, TYPE_0), 0x20u | 1u << 8);
  host(A(DECODER, 0, MASK_0), 0x01u);
  host(A(DECODER, 2, MASK_0), 0x01u);
  run(20);
  EXPECT(M->port[0].tmpl[0].valid && M->port[2].tmpl[0].valid, "templates loaded");
  clear_faults(0);
  clear_faults(2);

  /* lookup, estimator, book, decision, risk */
  {
    int bucket = (int)lookup_hash(0, 1001, 0);
    host(A(LOOKUP, 0, WAY0_ID), 1001);
    host(A(LOOKUP, 0, WAY0_SLOT), 5u | 1u << 31);
    host(A(LOOKUP, 0, BUCKET_WRITE), (uint32_t)bucket);
  }
  host(A(ESTIMATOR, 0, STG_SLOT), 5);
  host(A(ESTIMATOR, 0, STG_RECORD), 0u | 1u << 31);
  host(A(ESTIMATOR, 0, STG_MEMBER0), 0u | 0u << 16 | 1u << 31);
  host(A(ESTIMATOR, 0, CMD_RECORD), 0);
  host(A(ESTIMATOR, 0, STG_VALUE), 0x10000);
  host(A(ESTIMATOR, 0, CMD_WEIGHT), 0u);
  host(A(ESTIMATOR, 0, STG_VALUE), 100);
  host(A(ESTIMATOR, 0, CMD_PRICE), 0u);
  host(A(BOOK, 0, C0_INST_ID), 5001);
  host(A(BOOK, 0, C0_VALID), 1);
  host(A(DECISION, 0, C0_INDEX), 0);
  host(A(DECISION, 0, C0_RATIO), 1u << 24);
  host(A(DECISION, 0, C0_BUY_THR_LO), 1u << 16);
  host(A(DECISION, 0, C0_BUY_THR_HI), 0);
  host(A(DECISION, 0, C0_SELL_THR_LO), 0xFFFFFFFFu);
  host(A(DECISION, 0, C0_SELL_THR_HI), 0x7FFFFFFFu);
  host(A(DECISION, 0, C0_CLIP), 10);
  host(A(DECISION, 0, C0_ENABLE), 1);
  host(A(RISK, 0, MAX_SIZE), 100);
  host(A(RISK, 0, COLLAR), 1000);
  host(A(RISK, 0, BUCKET_DEPTH), 10);
  host(A(RISK, 0, TOKENS), 10);
  host(A(RISK, 0, C0_LIMIT), 1000);

  load_order_template(0);
  run(40);
  EXPECT(M->acc[0][0] == (i128)100 << 16, "price write reaches the accumulator");

  /* futures book: bid 99 x 5, ask 100 x 5 */
  memset(pay, 0, sizeof pay);
  le(pay, 1, 8);
  le(pay + 8, 2, 2);
  for (int m = 0; m < 2; m++) {
    uint8_t *msg = pay + 10 + 16 * m;
    le(msg, 16, 2);
    msg[2] = 0x20;
    msg[3] = (uint8_t)m;
    le(msg + 4, 5001, 4);
    le(msg + 8, (uint64_t)(m ? 100 : 99), 4);
    le(msg + 12, 5, 4);
  }
  host(A(DECODER, 2, SEQ_LOAD_LO), 1);
  host(A(DECODER, 2, SEQ_CMD), 0);
  host(A(DECODER, 0, SEQ_LOAD_LO), 1);
  host(A(DECODER, 0, SEQ_CMD), 0);
  run(20);
  udp_frame(&f, fut_mac, 6000, pay, 42);
  queue_frame(2, &f);
  run(60);
  EXPECT(M->book[0].bid_px == 99 && M->book[0].ask_px == 100 && M->book[0].ask_sz == 5,
         "book after the futures frame");
  EXPECT(lpt_model_order_count() == 0, "no order from a book update with fair value zero");

}

static void test_end_to_end(void)
{
  frame_t f;
  uint8_t pay[256];
  int64_t t_cash;
  unsigned char order[LPT_MODEL_FRAME_MAX];
  int length, pad, inverted;
  long long tx;

  setup_engine();
  /* cash price 120: fair value 120 against an ask of 100 fires a buy */
  memset(pay, 0, sizeof pay);
  le(pay, 1, 8);
  le(pay + 8, 1, 2);
  le(pay + 10, 12, 2);
  pay[12] = 0x10;
  le(pay + 14, 1001, 4);
  le(pay + 18, 120, 4);
  udp_frame(&f, cash_mac, 5000, pay, 22);
  /* payload starts at frame byte 42, the price ends at payload byte 21 */
  t_cash = byte_block_cycle(0, 42 + 21);
  queue_frame(0, &f);
  run(80);
  EXPECT(M->acc[0][0] == (i128)120 << 16, "feed price reaches the accumulator");
  EXPECT(lpt_model_next_order(now, order, &length, &tx, &pad, &inverted) == 1, "one order");
  EXPECT(tx == t_cash + LAT_TOTAL, "order start block at t + 29 (got %lld, t %lld)", tx,
         (long long)t_cash);
  EXPECT(!inverted, "good trigger frame gives a good fcs");
  EXPECT(crc32_update(0xFFFFFFFFu, order, (size_t)length) == 0xDEBB20E3u, "order fcs");
  EXPECT(order[70] == 100 && order[62] == 0 && order[57] == 0, "price patched, quantity field disabled");
  EXPECT(order[58] == 0 && order[66] == (5001 & 0xFF), "order id and instrument patched");
  EXPECT(csum_fold(csum_add(0, order + 14, 20)) == 0xFFFF, "ipv4 checksum of the order");
  EXPECT(M->open_buy[0] == 5, "open quantity after the pass");
  {
    long long beats[16];
    int count;
    long long cyc;
    EXPECT(lpt_model_next_report(now, beats, &count, &cyc) == 1 && count == 14, "order report");
    EXPECT((beats[2] & 0xFFFFFFFF) == 100 && (beats[2] >> 32) == 5, "report price and quantity");
    EXPECT(beats[11] == (long long)120 << 16, "report fair value");
    {
      /* time of day from reset: 2.56 ns less 0.24 * 2^-32 ns per cycle */
      const unsigned long long incr = 2ull << 32 | 0x8F5C28F6u;
      unsigned long long tx_ns = (unsigned long long)(((unsigned __int128)(tx - 100) * incr) >> 32);
      int64_t start = t_cash - (42 + 21) / 8 - 1;
      unsigned long long trig_ns = (unsigned long long)(((unsigned __int128)(start - 100) * incr) >> 32);
      EXPECT((unsigned long long)(beats[3] & 0xFFFFFFFF) == tx_ns, "report tx stamp");
      EXPECT((unsigned long long)((unsigned long long)beats[3] >> 32) == trig_ns,
             "report trigger stamp is the start block time (got %llu, want %llu)",
             (unsigned long long)beats[3] >> 32, trig_ns);
      EXPECT(((beats[6] >> 52) & 1) && !((beats[7] >> 52) & 1) && !((beats[8] >> 52) & 1),
             "only the cash trigger frame of the decision cycle");
    }
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}


/* cash packet: one cash message, then `tail` ignored messages of 16 bytes */
static int cash_packet(uint8_t *pay, uint64_t seq, int32_t price, int tail)
{
  int n = 10;
  le(pay, seq, 8);
  le(pay + 8, (uint64_t)(1 + tail), 2);
  le(pay + n, 12, 2);
  pay[n + 2] = 0x10;
  le(pay + n + 4, 1001, 4);
  le(pay + n + 8, (uint64_t)(uint32_t)price, 4);
  n += 12;
  for (int i = 0; i < tail; i++) {
    memset(pay + n, 0, 16);
    le(pay + n, 16, 2);
    pay[n + 2] = 0x99;
    n += 16;
  }
  return n;
}


/* queue one cash frame and return the cycle of its price block */
static int64_t send_cash(int32_t price, int tail, int gap_after_price, int corrupt, int64_t *term)
{
  frame_t f;
  uint8_t pay[1500];
  int len = cash_packet(pay, cash_seq, price, tail);
  int start = stream_len[0];
  int64_t t;
  udp_frame(&f, cash_mac, 5000, pay, len);
  if (corrupt)
    f.b[f.n - 10] ^= 0x40;
  t = byte_block_cycle(0, 42 + 21);
  queue_frame(0, &f);
  if (term)
    *term = now + stream_len[0] - 2;
  if (gap_after_price) {
    stream[0][start + 1 + (42 + 21) / 8].gap_after = gap_after_price;
    if (term)
      *term += gap_after_price;
  }
  return t;
}

static int take_order(int64_t *tx, int *pad, int *inverted, unsigned char *order, int *length)
{
  long long txc;
  int got = lpt_model_next_order(now, order, length, &txc, pad, inverted);
  *tx = txc;
  return got;
}

static void test_scenarios(void)
{
  unsigned char order[LPT_MODEL_FRAME_MAX];
  int length, pad, inverted;
  int64_t tx, t, term;

  /* re-arm with a lower price, no order */
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "no order while the edge is below");

  /* a bubble after the price block delays the order by its length */
  t = send_cash(130, 2, 3, 0, NULL);
  cash_seq += 3;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length), "order after a bubble");
  EXPECT(tx == t + 3 + LAT_TOTAL, "bubble of 3 delays the order (got %lld, t %lld)", (long long)tx,
         (long long)t);
  EXPECT(pad == 0 && !inverted, "short trigger frame needs no pad");

  /* bad fcs on a long trigger frame: pad up to the verdict, fcs inverted */
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(140, 30, 0, 1, &term);
  run(200);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length), "order from a bad frame");
  {
    int64_t v = term + 4 + VERDICT_DELAY, s = t + LAT_TOTAL;
    int k = 74 / 8;
    int64_t want = v + 2 - s - k;
    if (want < 0)
      want = 0;
    EXPECT(tx == s, "order of a bad frame still leaves at t + 29");
    EXPECT(pad == want, "pad from the verdict cycle (got %d, want %lld)", pad, (long long)want);
    EXPECT(inverted, "bad trigger frame inverts the fcs");
    EXPECT(crc32_update(0xFFFFFFFFu, order, (size_t)length) != 0xDEBB20E3u, "fcs is bad");
    EXPECT(length == 74 + 8 * pad + 4, "frame length with the pad");
  }
  EXPECT(lpt_model_fault(now, 0, 0), "bad verdict faults the channel");
  EXPECT(M->open_buy[0] == 10, "poisoned order released its quantity (open %llu)",
         (unsigned long long)M->open_buy[0]);

  /* the channel stays blocked until the host clears it */
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(150, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "no order while the channel is faulted");
  clear_faults(0);
  run(10);
  EXPECT(!lpt_model_fault(now, 0, 0), "fault cleared");
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(150, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length) && tx == t + LAT_TOTAL,
         "order after the clear");

  /* a sequence gap blocks the trigger of its own packet */
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  cash_seq += 5;
  t = send_cash(160, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "gap blocks its own trigger");
  EXPECT(lpt_model_fault(now, 0, 0), "gap faults the channel");
  clear_faults(0);
  run(10);

  /* a refused order: quantity above the maximum size */
  host(A(RISK, 0, MAX_SIZE), 2);
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(170, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "refused order not sent");
  {
    long long beats[16];
    int count, found = 0;
    long long cyc;
    while (lpt_model_next_event(now, beats, &count, &cyc))
      if (((beats[0] >> 16) & 0xFF) == EV_RISK_REFUSE) {
        found = 1;
        EXPECT((beats[2] & 0xFF) == 6, "refusal code 6 (got %lld)", beats[2] & 0xFF);
        EXPECT(cyc == t + OFF_DECISION + LAT_DECISION + 2, "refusal cycle q + 2");
      }
    EXPECT(found, "refusal event");
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

static uint64_t fut_seq = 2;

/* futures packet with one message per entry of {inst, side, price, size} */
static void send_fut(int n, const uint32_t *inst, const int *side, const int32_t *price,
                     const uint32_t *size)
{
  frame_t f;
  uint8_t pay[512];
  memset(pay, 0, sizeof pay);
  le(pay, fut_seq, 8);
  le(pay + 8, (uint64_t)n, 2);
  for (int m = 0; m < n; m++) {
    uint8_t *msg = pay + 10 + 16 * m;
    le(msg, 16, 2);
    msg[2] = 0x20;
    msg[3] = (uint8_t)side[m];
    le(msg + 4, inst[m], 4);
    le(msg + 8, (uint32_t)price[m], 4);
    le(msg + 12, size[m], 4);
  }
  fut_seq += (uint64_t)n;
  udp_frame(&f, fut_mac, 6000, pay, 10 + 16 * n);
  queue_frame(2, &f);
}

static void test_decision_paths(void)
{
  unsigned char order[LPT_MODEL_FRAME_MAX];
  int length, pad, inverted;
  int64_t tx, t;

  setup_engine();
  fut_seq = 3;
  cash_seq = 1;

  /* contract 1 on the same index with its own book */
  host(A(BOOK, 0, C1_INST_ID), 5002);
  host(A(BOOK, 0, C1_VALID), 1);
  host(A(DECISION, 0, C1_INDEX), 0);
  host(A(DECISION, 0, C1_RATIO), 1u << 24);
  host(A(DECISION, 0, C1_BUY_THR_LO), 1u << 16);
  host(A(DECISION, 0, C1_BUY_THR_HI), 0);
  host(A(DECISION, 0, C1_SELL_THR_LO), 0xFFFFFFFFu);
  host(A(DECISION, 0, C1_SELL_THR_HI), 0x7FFFFFFFu);
  host(A(DECISION, 0, C1_CLIP), 3);
  host(A(DECISION, 0, C1_ENABLE), 1);
  host(A(RISK, 0, C1_LIMIT), 1000);
  host(A(ORDER_TX, 0, INSTRUMENT_1), 5002);
  {
    uint32_t inst[2] = {5002, 5002};
    int side[2] = {0, 1};
    int32_t price[2] = {98, 101};
    uint32_t size[2] = {7, 7};
    send_fut(2, inst, side, price, size);
  }
  run(80);
  EXPECT(M->book[1].bid_px == 98 && M->book[1].ask_px == 101, "second book");

  /* both contracts qualify, the lower one fires, the other stays armed */
  t = send_cash(130, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length) && tx == t + LAT_TOTAL, "first order");
  EXPECT(order[66] == (5001 & 0xFF) && order[67] == (5001 >> 8), "contract 0 wins the arbitration");
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "one fire per cycle");
  EXPECT(M->ct[1].armed_buy == 1 && M->ct[0].armed_buy == 0, "loser keeps its flag");

  /* the next trigger fires contract 1, contract 0 has no armed flag */
  t = send_cash(131, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length) && tx == t + LAT_TOTAL, "second order");
  EXPECT(order[66] == (5002 & 0xFF), "contract 1 fires next");
  EXPECT(order[70] == 101, "price at the ask of contract 1");
  EXPECT(order[58] == (1 << 6 | 1) && order[59] == 0, "order id is the counter and the entry");

  /* cooldown: contract 0 re-arms but stays held off */
  host(A(DECISION, 0, C0_COOLDOWN), 2000);
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(140, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length), "order after re-arm");
  EXPECT(order[66] == (5001 & 0xFF), "contract 0 fires after re-arm");
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(140, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  {
    int got = take_order(&tx, &pad, &inverted, order, &length);
    EXPECT(got && order[66] == (5002 & 0xFF), "contract 0 held off by its cooldown, contract 1 fires");
  }
  run(2000);
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(140, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length) && order[66] == (5001 & 0xFF),
         "contract 0 fires after its cooldown");
  while (take_order(&tx, &pad, &inverted, order, &length))
    ;

  /* weight bank B and a swap: bank B weight 2.0 doubles the fair value */
  run(2100);
  host(A(ESTIMATOR, 0, STG_SLOT), 5);
  host(A(ESTIMATOR, 0, STG_VALUE), 0x20000);
  host(A(ESTIMATOR, 0, CMD_WEIGHT), 1u << 1);
  run(20);
  EXPECT(M->acc[0][1] == (i128)140 * 0x20000 && M->acc[0][0] == (i128)140 * 0x10000,
         "weight write adds its change times the price");
  host(A(ESTIMATOR, 0, CMD_SWAP), 1);
  run(20);
  EXPECT(M->active[0] == 1, "swap makes bank B active");
  host(A(DECISION, 0, C0_ENABLE), 0);
  host(A(DECISION, 0, C1_ENABLE), 0);
  host(A(DECISION, 0, C0_ENABLE), 1);
  host(A(DECISION, 0, C0_COOLDOWN), 0);
  t = send_cash(80, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length), "bank B fair value 160 fires");
  {
    long long beats[16];
    int count;
    long long cyc;
    long long last = 0;
    while (lpt_model_next_report(now, beats, &count, &cyc))
      last = beats[11];
    EXPECT(last == (long long)160 << 16, "report fair value from bank B (got %lld)", last >> 16);
  }

  /* reload epoch: a reload write skips a row the feed wrote in this epoch */
  host(A(ESTIMATOR, 0, CMD_EPOCH), 0);
  t = send_cash(90, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  host(A(ESTIMATOR, 0, STG_SLOT), 5);
  host(A(ESTIMATOR, 0, STG_VALUE), 77);
  host(A(ESTIMATOR, 0, CMD_PRICE), 1u << 1);
  run(20);
  EXPECT(M->price[0][0] == 90, "reload skipped a row written by the feed");
  host(A(ESTIMATOR, 0, CMD_EPOCH), 0);
  host(A(ESTIMATOR, 0, CMD_PRICE), 1u << 1);
  run(20);
  EXPECT(M->price[0][0] == 77, "reload writes a row not written in the new epoch");

  /* a feed write 65,536 increments back and a plain write 65,535 back are both reloaded */
  t = send_cash(91, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  for (int i = 0; i < 65536; i++)
    host(A(ESTIMATOR, 0, CMD_EPOCH), 0);
  host(A(ESTIMATOR, 0, STG_VALUE), 66);
  host(A(ESTIMATOR, 0, CMD_PRICE), 1u << 1);
  run(20);
  EXPECT(M->price[0][0] == 66, "reload after a full wrap of the epoch writes the row (%d)", M->price[0][0]);
  host(A(ESTIMATOR, 0, STG_VALUE), 70);
  host(A(ESTIMATOR, 0, CMD_PRICE), 0);
  for (int i = 0; i < 65535; i++)
    host(A(ESTIMATOR, 0, CMD_EPOCH), 0);
  host(A(ESTIMATOR, 0, STG_VALUE), 71);
  host(A(ESTIMATOR, 0, CMD_PRICE), 1u << 1);
  run(20);
  EXPECT(M->price[0][0] == 71, "reload 65,535 increments after a plain write writes the row (%d)", M->price[0][0]);

  /* a futures gap faults the channel and empties its books */
  fut_seq += 10;
  {
    uint32_t inst[1] = {5001};
    int side[1] = {0};
    int32_t price[1] = {97};
    uint32_t size[1] = {3};
    send_fut(1, inst, side, price, size);
  }
  run(80);
  EXPECT(lpt_model_fault(now, 2, 0), "futures gap faults the channel");
  EXPECT(M->book[0].ask_sz == 0 && M->book[0].bid_px == 97 && M->book[0].bid_sz == 3,
         "gap empties the book before the packet's own record");
  EXPECT(M->book[1].ask_sz == 7, "books outside the mask keep their sides");

  /* kill refuses every order */
  host(A(DECISION, 0, C1_ENABLE), 1);
  host(A(RISK, 0, CONTROL), 1);
  t = send_cash(200, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "kill refuses");
  {
    long long beats[16];
    int count, kill = 0, refuse = 0;
    long long cyc;
    while (lpt_model_next_event(now, beats, &count, &cyc)) {
      if (((beats[0] >> 16) & 0xFF) == EV_KILL)
        kill++;
      if (((beats[0] >> 16) & 0xFF) == EV_RISK_REFUSE && (beats[2] & 0xFF) == 1)
        refuse++;
    }
    EXPECT(kill == 1 && refuse == 1, "kill and refusal events (%d, %d)", kill, refuse);
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* decoder sequence cases and malformed packets, cycles worked from the feed decoder section */
typedef struct {
  int len;
  int type;
  int32_t price;
} msg_t;

/* queue one packet on port 0 and return the cycle of its start block */
static int64_t send_pkt(uint64_t seq, int count, const msg_t *msgs, int n, int payload_cut)
{
  frame_t f;
  uint8_t pay[1500];
  int len = 10;
  int64_t s;
  le(pay, seq, 8);
  le(pay + 8, (uint64_t)count, 2);
  for (int i = 0; i < n; i++) {
    memset(pay + len, 0x33, (size_t)(msgs[i].len < 3 ? 3 : msgs[i].len));
    le(pay + len, (uint64_t)msgs[i].len, 2);
    pay[len + 2] = (uint8_t)msgs[i].type;
    if (msgs[i].type == 0x10) {
      le(pay + len + 4, 1001, 4);
      le(pay + len + 8, (uint32_t)msgs[i].price, 4);
    }
    len += msgs[i].len < 3 ? 3 : msgs[i].len;
  }
  if (payload_cut)
    len -= payload_cut;
  udp_frame(&f, cash_mac, 5000, pay, len);
  s = now + stream_len[0];
  queue_frame(0, &f);
  return s;
}

/* pins cycle of the block holding payload byte j of a frame started at s */
static int64_t pay_block(int64_t s, int j)
{
  return s + 1 + (42 + j) / 8;
}

static int find_event(int code, long long *beats, long long *cycle)
{
  int count;
  while (lpt_model_next_event(now, beats, &count, cycle))
    if (((beats[0] >> 16) & 0xFF) == code)
      return 1;
  return 0;
}

static void test_decoder_cases(void)
{
  long long beats[16], cyc;
  int base;
  int64_t s;
  msg_t m4[5] = {{12, 0x10, 11}, {12, 0x10, 12}, {12, 0x10, 13}, {12, 0x10, 14}, {12, 0x10, 15}};

  setup_engine();
  M->rec_log_on = 1;
  while (lpt_model_next_event(now, beats, &base, &cyc))
    ;

  /* in order from 1 */
  base = M->rec_log_len;
  send_pkt(1, 2, m4, 2, 0);
  run(60);
  EXPECT(M->rec_log_len == base + 2, "in-order packet gives two records");

  /* overlap: expected 3, packet 2 of 3 messages, the first is skipped */
  base = M->rec_log_len;
  send_pkt(2, 3, m4, 3, 0);
  run(60);
  EXPECT(M->rec_log_len == base + 2 && M->rec_log[base].price == 12, "overlap skips message 0");
  EXPECT(M->port[0].chan[0].speculative == 5 && M->port[0].chan[0].committed == 5, "sequence 5 after overlap");

  /* duplicate: no record, no fault */
  base = M->rec_log_len;
  send_pkt(1, 3, m4, 3, 0);
  run(60);
  EXPECT(M->rec_log_len == base && !lpt_model_fault(now, 0, 0), "duplicate packet skipped");

  /* cause 1: message 2 has length 5, records of 0 and 1 leave, event at n + 2 */
  {
    msg_t m[4] = {{12, 0x10, 21}, {12, 0x10, 22}, {5, 0x10, 0}, {12, 0x10, 24}};
    int byte1 = 10 + 24 + 1;
    base = M->rec_log_len;
    s = send_pkt(5, 4, m, 4, 0);
    run(80);
    EXPECT(M->rec_log_len == base + 2, "malformed cause 1 keeps the earlier records");
    EXPECT(find_event(EV_MALFORMED, beats, &cyc), "malformed event");
    EXPECT(cyc == pay_block(s, byte1) + 6, "cause 1 fault cycle (got %lld, want %lld)", cyc,
           (long long)(pay_block(s, byte1) + 6));
    EXPECT(((beats[2] >> 8) & 0xFFFF) == 2 && ((beats[2] >> 24) & 0xF) == 1, "m 2, cause 1");
    EXPECT(M->port[0].chan[0].speculative == 5 && M->port[0].chan[0].committed == 5,
           "the malformed frame's bad verdict restores the committed sequence");
    clear_faults(0);
    run(10);
  }

  /* cause 4: count 2 with three messages, found at byte 0 of message 2 */
  {
    msg_t m[3] = {{12, 0x10, 31}, {12, 0x10, 32}, {12, 0x10, 33}};
    base = M->rec_log_len;
    s = send_pkt(5, 2, m, 3, 0);
    run(80);
    EXPECT(M->rec_log_len == base + 2, "extra message gives no record");
    EXPECT(find_event(EV_MALFORMED, beats, &cyc) && cyc == pay_block(s, 10 + 24) + 6 &&
               ((beats[2] >> 24) & 0xF) == 4 && ((beats[2] >> 8) & 0xFFFF) == 2,
           "cause 4 at message index N");
    clear_faults(0);
    run(10);
  }

  /* cause 4 at the end: count 4 with three messages */
  {
    msg_t m[3] = {{12, 0x10, 41}, {12, 0x10, 42}, {12, 0x10, 43}};
    base = M->rec_log_len;
    s = send_pkt(5, 4, m, 3, 0);
    run(80);
    EXPECT(M->rec_log_len == base + 3, "short count keeps every record");
    EXPECT(find_event(EV_MALFORMED, beats, &cyc) && cyc == pay_block(s, 10 + 36 - 1) + 6 &&
               ((beats[2] >> 8) & 0xFFFF) == 3,
           "cause 4 at the payload end, m 3");
    EXPECT(M->port[0].chan[0].speculative == 5, "sequence restored after a short count");
    clear_faults(0);
    run(10);
  }

  /* cause 3: the last message runs past the payload */
  {
    msg_t m[2] = {{12, 0x10, 51}, {30, 0x10, 52}};
    base = M->rec_log_len;
    s = send_pkt(5, 2, m, 2, 10);
    run(80);
    EXPECT(M->rec_log_len == base + 1, "a cut message whose record is due after the finding is dropped");
    EXPECT(find_event(EV_MALFORMED, beats, &cyc) && ((beats[2] >> 24) & 0xF) == 3 &&
               ((beats[2] >> 8) & 0xFFFF) == 1 && cyc == pay_block(s, 10 + 12 + 30 - 10 - 1) + 6,
           "cause 3 at the ending beat");
    clear_faults(0);
    run(10);
  }

  /* cause 3 two beats after the price: the record leaves before the finding */
  {
    msg_t m[2] = {{12, 0x10, 61}, {40, 0x10, 62}};
    base = M->rec_log_len;
    s = send_pkt(5, 2, m, 2, 10);
    run(80);
    EXPECT(M->rec_log_len == base + 2 && M->rec_log[base + 1].price == 62,
           "a cut message whose record left before the finding keeps it");
    EXPECT(find_event(EV_MALFORMED, beats, &cyc) && ((beats[2] >> 24) & 0xF) == 3, "cause 3 again");
    clear_faults(0);
    run(10);
  }

  /* a start block cuts a frame inside message 2: cause 3 at the eof beat, then a bad verdict */
  {
    msg_t m[4] = {{16, 0x10, 71}, {16, 0x10, 72}, {16, 0x10, 73}, {16, 0x10, 74}};
    int64_t s2;
    int keep = 1 + (42 + 10 + 40) / 8;
    base = M->rec_log_len;
    while (find_event(EV_MALFORMED, beats, &cyc))
      ;
    s = send_pkt(5, 4, m, 4, 0);
    stream_len[0] = (int)(s - now) + keep;
    s2 = send_pkt(5, 1, m4, 1, 0);
    EXPECT(s2 == s + keep, "cut frame layout");
    run(80);
    EXPECT(find_event(EV_MALFORMED, beats, &cyc) && ((beats[2] >> 24) & 0xF) == 3 &&
               ((beats[2] >> 8) & 0xFFFF) == 2 && cyc == s2 + 5 + 1,
           "eof before pay_last: cause 3 in the cut message (cycle %lld, want %lld)", cyc,
           (long long)(s2 + 6));
    EXPECT(M->rec_log_len >= base + 2 && M->rec_log[base].price == 71 && M->rec_log[base + 1].price == 72,
           "records before the cut leave");
    clear_faults(0);
    run(10);
  }

  /* a gap raises its event at h + 3 from payload byte 9 */
  {
    base = M->rec_log_len;
    s = send_pkt(40, 1, m4, 1, 0);
    run(80);
    EXPECT(M->rec_log_len == base + 1, "a gap still decodes");
    EXPECT(find_event(EV_SEQ_GAP, beats, &cyc) && cyc == pay_block(s, 9) + 7 &&
               (uint64_t)(beats[2] >> 8) == 40,
           "gap event cycle and sequence");
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* loss of lock: 16 invalid headers, link events, faults every cycle while down */
static void test_link(void)
{
  long long beats[16], cyc;
  int64_t n16 = 0, n16_start = 0, down = -1, up = -1;
  int count0, count1;
  setup_engine();
  while (lpt_model_next_event(now, beats, &count0, &cyc))
    ;
  count0 = lpt_model_fault_count(now, 0, 0);
  {
    /* tested headers restart their count every 64 after the lock at the 64th block */
    int phase = (int)((presented0 - 64) % 64);
    int kth = phase + 16 <= 64 ? 16 : 64 - phase + 16;
    for (int i = 0; i < 40; i++) {
      stream[0][stream_len[0]].sh = 3;
      stream[0][stream_len[0]].payload = 0x1E;
      stream[0][stream_len[0]++].gap_after = 0;
    }
    n16 = now + kth - 1;
    n16_start = now;
  }
  run(200);
  while (lpt_model_next_event(now, beats, &count1, &cyc)) {
    if (((beats[0] >> 16) & 0xFF) == EV_LINK_DOWN && (beats[0] >> 8 & 0xF) == 0)
      down = cyc;
    if (((beats[0] >> 16) & 0xFF) == EV_LINK_UP && (beats[0] >> 8 & 0xF) == 0)
      up = cyc;
  }
  EXPECT(down == n16 + 2, "link down two cycles after the 16th invalid header (got %lld, want %lld)",
         (long long)down, (long long)(n16 + 2));
  /* each tested invalid header slips and leaves three blocks untested, then 64 valid headers lock */
  {
    int64_t last = n16_start + 39, y = n16;
    while (y + 4 <= last)
      y += 4;
    EXPECT(up == y + 4 + 63 + 2, "link up after 64 tested headers (got %lld, want %lld)", (long long)up,
           (long long)(y + 4 + 63 + 2));
  }
  count1 = lpt_model_fault_count(now, 0, 0);
  EXPECT(((count1 - count0) & 0xFF) == 1, "one fault event per outage (%d)", (count1 - count0) & 0xFF);
  EXPECT(lpt_model_fault(now, 2, 0) == 0 && lpt_model_fault(now, 0, 0) == 1, "only the port's channels");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* time commands take effect two cycles after their acknowledge */
static void test_time(void)
{
  const uint64_t incr = 2ull << 32 | 0x8F5C28F6u;
  int64_t h;
  tod_t v;
  now = 50;
  lpt_model_reset_at(now, 1, 32, 1);
  lpt_model_ready(now);
  run(10);
  host(A(TIME, 0, SET_NS), 999999999u);
  host(A(TIME, 0, SET_SEC_LO), 7);
  h = now;
  host(A(TIME, 0, COMMAND), 1);
  run(10);
  v = tod_at(h + 4);
  EXPECT(v.sec == 0, "old time in the cycle after the acknowledge");
  v = tod_at(h + 5);
  EXPECT(v.sec == 7 && v.ns == 999999999u, "set time from a + 2");
  v = tod_at(h + 6);
  EXPECT(v.sec == 8 && v.ns == 1, "carry into seconds (%llu.%u)", (unsigned long long)v.sec, v.ns);
  {
    int64_t h1 = h;
    host(A(TIME, 0, OFFSET_NS), (uint32_t)-5);
    host(A(TIME, 0, OFFSET_SEC), (uint32_t)-1);
    h = now;
    host(A(TIME, 0, COMMAND), 2);
    run(10);
    {
      /* independent: the set time advanced by the increment, then minus 1 s and 5 ns */
      const unsigned __int128 w = (unsigned __int128)1000000000u << 32;
      unsigned __int128 total = ((unsigned __int128)999999999u << 32) +
                                (unsigned __int128)incr * (uint64_t)(h + 5 - (h1 + 5));
      uint64_t sec = 7 + (uint64_t)(total / w);
      __int128 x = (__int128)(total % w) - ((__int128)5 << 32);
      if (x < 0) {
        x += (__int128)w;
        sec--;
      }
      sec--;
      v = tod_at(h + 5);
      EXPECT(v.sec == sec && v.ns == (uint32_t)(x >> 32), "offset applied at a + 2 (%llu.%u, want %llu.%u)",
             (unsigned long long)v.sec, v.ns, (unsigned long long)sec, (unsigned)(x >> 32));
    }
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint32_t rnd(uint32_t n)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state % n);
}

/* random traffic on all three ports, checked by the model's own invariants and the wire rules */
static void send_cash_port(int p, uint64_t *seq, int n, const uint32_t *inst, const int32_t *price,
                           int corrupt)
{
  frame_t f;
  uint8_t pay[1024];
  int len = 10;
  le(pay, *seq, 8);
  le(pay + 8, (uint64_t)n, 2);
  for (int i = 0; i < n; i++) {
    memset(pay + len, 0, 12);
    le(pay + len, 12, 2);
    pay[len + 2] = 0x10;
    le(pay + len + 4, inst[i], 4);
    le(pay + len + 8, (uint32_t)price[i], 4);
    len += 12;
  }
  *seq += (uint64_t)n;
  udp_frame(&f, cash_mac, 5000, pay, len);
  if (corrupt)
    f.b[f.n - 1] ^= 1;
  queue_frame(p, &f);
}

static void test_random_engine(void)
{
  unsigned char order[LPT_MODEL_FRAME_MAX];
  int length, pad, inverted, orders = 0, poisoned = 0;
  int64_t tx, last_end = -1;
  uint64_t seq[2] = {1, 1};
  const uint32_t insts[2][4] = {{1001, 1101, 1102, 1103}, {2001, 2002, 2003, 2004}};

  setup_engine();
  fut_seq = 3;
  /* port 1 feeds lane 1 */
  host(A(PARSER, 1, GROUP0_ADDR_LO), (uint32_t)cash_mac);
  host(A(PARSER, 1, GROUP0_ADDR_HI), (uint32_t)(cash_mac >> 32));
  host(A(PARSER, 1, GROUP0_MATCH), 5000u | 0u << 16 | 1u << 31);
  host(A(DECODER, 1, TMPL_KIND), KIND_CASH);
  host(A(DECODER, 1, TMPL_ID), 4u | 1u << 31);
  host(A(DECODER, 1, TMPL_PRICE), 8u | 1u << 31);
  host(A(DECODER, 1, TMPL_CMD), 0u);
  host(A(DECODER, 1, TYPE_0), 0x10u | 1u << 8);
  host(A(DECODER, 1, MASK_0), 0x03u);
  host(A(DECODER, 1, SEQ_LOAD_LO), 1);
  host(A(DECODER, 1, SEQ_CMD), 0);
  host(A(DECODER, 0, SEQ_LOAD_LO), 1);
  host(A(DECODER, 0, SEQ_CMD), 0);
  run(40);
  clear_faults(1);
  /* instruments, records and weights of both lanes, every one in index 0 and some in index 1 */
  for (int l = 0; l < 2; l++) {
    for (int i = 0; i < 4; i++) {
      int slot = 10 + i, bucket = (int)lookup_hash(0, insts[l][i], 0);
      if (l == 0 && i == 0)
        continue;
      host(A(LOOKUP, l, WAY0_ID), insts[l][i]);
      host(A(LOOKUP, l, WAY0_SLOT), (uint32_t)slot | 1u << 31);
      host(A(LOOKUP, l, BUCKET_READ), (uint32_t)bucket);
      run(4);
      {
        /* put the entry in the first free way of the bucket */
        int way = 0;
        while (way < NUM_WAYS && M->way_stage[l][way].valid)
          way++;
        host(A(LOOKUP, l, WAY0_ID) + 8 * way, insts[l][i]);
        host(A(LOOKUP, l, WAY0_SLOT) + 8 * way, (uint32_t)slot | 1u << 31);
      }
      host(A(LOOKUP, l, BUCKET_WRITE), (uint32_t)bucket);
      host(A(ESTIMATOR, 0, STG_SLOT), (uint32_t)slot);
      host(A(ESTIMATOR, 0, STG_RECORD), (uint32_t)(l * 8 + i + 1) | 1u << 31);
      host(A(ESTIMATOR, 0, STG_MEMBER0), (uint32_t)(i + 1) | 0u << 16 | 1u << 31);
      host(A(ESTIMATOR, 0, STG_MEMBER1), (uint32_t)(i + 1) | 1u << 16 | (uint32_t)(i & 1) << 31);
      host(A(ESTIMATOR, 0, CMD_RECORD), (uint32_t)l);
      host(A(ESTIMATOR, 0, STG_VALUE), 0x4000u * (uint32_t)(i + 1));
      host(A(ESTIMATOR, 0, CMD_WEIGHT), (uint32_t)l | 0u << 4);
      host(A(ESTIMATOR, 0, STG_VALUE), (uint32_t)-0x2000);
      host(A(ESTIMATOR, 0, CMD_WEIGHT), (uint32_t)l | 1u << 1 | 0u << 4);
      if (i & 1) {
        host(A(ESTIMATOR, 0, STG_VALUE), 0x10000u);
        host(A(ESTIMATOR, 0, CMD_WEIGHT), (uint32_t)l | 1u << 4);
      }
    }
  }
  host(A(RISK, 0, BUCKET_DEPTH), 1000);
  host(A(RISK, 0, TOKENS), 1000);
  host(A(RISK, 0, MAX_SIZE), 100);
  host(A(RISK, 0, COLLAR), 100000);
  host(A(RISK, 0, C0_LIMIT), 1000000);
  host(A(DECISION, 0, C0_HYST_LO), 0);
  host(A(DECISION, 0, C0_RATIO), 2917776);
  host(A(DECISION, 0, C0_SELL_THR_LO), 1u << 16);
  host(A(DECISION, 0, C0_SELL_THR_HI), 0);
  run(40);

  for (int round = 0; round < 400; round++) {
    int p = (int)rnd(3);
    if (p < 2) {
      uint32_t inst[6];
      int32_t price[6];
      int n = 1 + (int)rnd(6);
      for (int i = 0; i < n; i++) {
        inst[i] = insts[p][rnd(4)];
        price[i] = 90 + (int32_t)rnd(40);
      }
      send_cash_port(p, &seq[p], n, inst, price, rnd(12) == 0);
    } else {
      uint32_t inst[2] = {5001, 5001};
      int side[2] = {0, 1};
      int32_t mid = 95 + (int32_t)rnd(30);
      int32_t price[2] = {mid - 1, mid + (int32_t)rnd(2)};
      uint32_t size[2] = {1 + rnd(9), 1 + rnd(9)};
      send_fut(2, inst, side, price, size);
    }
    run(3 + (int)rnd(20));
    if (round % 50 == 49) {
      run(60);
      clear_faults(0);
      clear_faults(1);
      clear_faults(2);
      seq[0] = M->port[0].chan[0].committed;
      seq[1] = M->port[1].chan[0].committed;
      fut_seq = M->port[2].chan[0].committed;
      /* every order has left, so the host frees the table */
      for (int e = 0; e < NUM_ENTRIES; e++)
        if ((M->entry_open | M->entry_intx) >> e & 1) {
          uint64_t id = M->entry_counter[e] << 6 | (uint64_t)e;
          host(A(RISK, 0, RELEASE_LO), (uint32_t)id);
          host(A(RISK, 0, RELEASE_HI), (uint32_t)(id >> 32));
        }
    }
    while (take_order(&tx, &pad, &inverted, order, &length)) {
      int good = crc32_update(0xFFFFFFFFu, order, (size_t)length) == 0xDEBB20E3u;
      int g = (length % 8) <= 3 ? 1 : 2;
      orders++;
      poisoned += inverted;
      EXPECT(good != inverted, "fcs matches the inverted flag");
      EXPECT(length == 74 + 8 * pad + 4, "length from the pad");
      EXPECT(tx >= last_end, "order starts after the previous frame and its gap");
      last_end = tx + 1 + length / 8 + 1 + g;
    }
  }
  run(300);
  printf("random engine: %d orders, %d poisoned, %lld index checks\n", orders, poisoned,
         (long long)M->index_checks);
  EXPECT(orders > 20, "random traffic gives orders");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* block decode of the receive PCS section against its field table */
static void test_blocks(void)
{
  uint8_t lane[8], ctrl;
  uint64_t v;

  v = 0x4B | 0x11ull << 8 | 0x22ull << 16 | 0x33ull << 24 | 0x0ull << 32 | 0x00ull << 36 | 0x1Eull << 43 |
      0x00ull << 50 | 0x06ull << 57;
  block_decode(1, v, lane, &ctrl);
  EXPECT(ctrl == 0xF1 && lane[0] == 0x9C && lane[1] == 0x11 && lane[3] == 0x33 && lane[4] == 0x07 &&
             lane[5] == 0xFE && lane[6] == 0x07 && lane[7] == 0x06,
         "type 0x4B ordered set and four control codes");
  v = 0x2D | 0x1Eull << 8 | 0xFull << 36 | 0xAAull << 40 | 0xBBull << 48 | 0xCCull << 56;
  block_decode(1, v, lane, &ctrl);
  EXPECT(ctrl == 0x1F && lane[0] == 0xFE && lane[1] == 0x07 && lane[4] == 0x5C && lane[5] == 0xAA &&
             lane[7] == 0xCC,
         "type 0x2D");
  v = 0x99 | 0x5Aull << 8 | 0x1Eull << 22;
  block_decode(1, v, lane, &ctrl);
  EXPECT(ctrl == 0xFE && lane[0] == 0x5A && lane[1] == 0xFD && lane[2] == 0xFE && lane[3] == 0x07,
         "type 0x99 terminate in lane 1, control codes from bit 22");
  v = 0xE1 | 0x0000060504030201ull << 8 | 0x06ull << 57;
  block_decode(1, v, lane, &ctrl);
  EXPECT(lane[5] == 0x06 && lane[6] == 0xFD && lane[7] == 0x06 && ctrl == 0xC0, "type 0xE1");
  block_decode(1, 0x33, lane, &ctrl);
  EXPECT(ctrl == 0xFF && lane[0] == 0xFE, "start in lane 4 is an error block");
  block_decode(1, 0x1E | 0x7Full << 8, lane, &ctrl);
  EXPECT(ctrl == 0xFF && lane[1] == 0xFE && lane[0] == 0xFE, "unknown control code makes an error block");
  block_decode(1, 0x55 | 0x3ull << 32, lane, &ctrl);
  EXPECT(ctrl == 0xFF && lane[4] == 0xFE, "unknown ordered-set code makes an error block");
  block_decode(0, 0x1E, lane, &ctrl);
  EXPECT(ctrl == 0xFF, "invalid sync header makes an error block");
  block_decode(2, 0x0807060504030201ull, lane, &ctrl);
  EXPECT(ctrl == 0 && lane[0] == 1 && lane[7] == 8, "data block lanes");
}

/* a kill while orders wait in the transmitter queue purges them and releases their entries */
static void test_kill_purge(void)
{
  unsigned char order[LPT_MODEL_FRAME_MAX];
  int length, pad, inverted, sent = 0;
  int64_t tx, s, t1;
  msg_t m[8];

  setup_engine();
  host(A(RISK, 0, MAX_SIZE), 100);
  for (int i = 0; i < 8; i++) {
    m[i].len = 12;
    m[i].type = 0x10;
    m[i].price = (i & 1) ? 140 : 100;
  }
  s = send_pkt(1, 8, m, 8, 0);
  t1 = pay_block(s, 10 + 12 + 11);
  run((int)(t1 + 34 - now));
  EXPECT(lpt_model_tx_queue_count(now) >= 2, "orders wait in the queue (%d)", lpt_model_tx_queue_count(now));
  host(A(RISK, 0, CONTROL), 1);
  run(100);
  while (take_order(&tx, &pad, &inverted, order, &length))
    sent++;
  EXPECT(sent == 1, "only the order on the wire is sent (%d)", sent);
  EXPECT(M->open_buy[0] == 5, "purged orders give their quantity back (open %llu)",
         (unsigned long long)M->open_buy[0]);
  EXPECT(__builtin_popcountll((M->entry_open | M->entry_intx)) == 1, "one entry stays busy");

  /* host release by client order ID: an older use of the entry, the live order, then the live order again */
  {
    int e = __builtin_ctzll(M->entry_open | M->entry_intx);
    uint64_t id = M->entry_counter[e] << 6 | (uint64_t)e;
    uint64_t open = M->open_buy[0];
    uint64_t stale = id + (1u << 6);
    int events = M->events_len;
    host(A(RISK, 0, RELEASE_LO), (uint32_t)stale);
    host(A(RISK, 0, RELEASE_HI), (uint32_t)(stale >> 32));
    run(10);
    EXPECT(M->open_buy[0] == open && (M->entry_open >> e & 1), "a mismatching release changes nothing");
    EXPECT(lpt_model_counter(9) == 1 && lpt_model_counter(7) == 0, "mismatch counted (%lld)", lpt_model_counter(9));
    EXPECT(M->events_len == events + 1 && (M->events[events].beats[0] >> 16 & 0xFF) == 0x33 &&
               M->events[events].beats[2] == (stale & 0xFFFFFFFFFFFFull),
           "mismatch event with the ID's low 48 bits");
    host(A(RISK, 0, RELEASE_LO), (uint32_t)id);
    host(A(RISK, 0, RELEASE_HI), (uint32_t)(id >> 32));
    run(10);
    EXPECT(M->open_buy[0] == open - 5 && !(M->entry_open >> e & 1) && lpt_model_counter(7) == 1,
           "the live ID releases its order");
    host(A(RISK, 0, RELEASE_HI), (uint32_t)(id >> 32));
    run(10);
    EXPECT(lpt_model_counter(8) == 1 && lpt_model_counter(7) == 1, "a second release is stray");
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* host frame on an idle port, an order requested in the cycle after a host frame's start, and one requested
   in the cycle the host frame would start */
static void test_host_frames(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  uint8_t buffer[256];
  int length, pad, inverted;
  int64_t tx, h, t;
  long long beats[16], cyc;
  int count;

  setup_engine();
  for (int i = 0; i < 256; i++)
    buffer[i] = (uint8_t)(7 * i + 1);
  for (int i = 0; i < 64; i++)
    host(A(ORDER_TX, 0, HOST_BUF_0) + 4 * i,
         (uint32_t)buffer[4 * i] | (uint32_t)buffer[4 * i + 1] << 8 | (uint32_t)buffer[4 * i + 2] << 16 |
             (uint32_t)buffer[4 * i + 3] << 24);
  host(A(ORDER_TX, 0, HOST_LEN), 300);
  h = now;
  host(A(ORDER_TX, 0, HOST_SEND), 1);
  host(A(ORDER_TX, 0, HOST_LEN), 60);
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, frame, &length), "host frame sent");
  EXPECT(tx == h + 5, "host frame start block in h + 5 on an idle port (got %lld, h %lld)", (long long)tx,
         (long long)h);
  EXPECT(length == 260 && !memcmp(frame, buffer, 256) && !inverted, "unpatched 256-byte frame as written");
  EXPECT(crc32_update(0xFFFFFFFFu, frame, (size_t)length) == 0xDEBB20E3u, "host frame fcs");
  EXPECT(lpt_model_next_record(now, 0x05, beats, &count, &cyc) && count == 3 &&
             ((beats[0] >> 16) & 0x1FF) == 256 && !((beats[0] >> 8) & 3) && cyc == tx + 1 + 260 / 8,
         "host frame report in e with its length");
  EXPECT(host_sent() == 1, "a write while busy is refused and the length stays 256");

  /* a request in d + 1, so o = d + 3, waits for the 32 data blocks, the terminate and a gap of 2 */
  cash_seq = 1;
  t = send_cash(120, 0, 0, 0, NULL);
  cash_seq++;
  run((int)(t + LAT_TOTAL - 2 - 3 - 4 - now));
  h = now;
  lpt_model_host_write(now, A(ORDER_TX, 0, HOST_SEND), 1);
  run(120);
  EXPECT(take_order(&tx, &pad, &inverted, frame, &length) && length == 260 && tx == h + 5, "host frame first");
  EXPECT(take_order(&tx, &pad, &inverted, frame, &length) && length != 260, "order behind it");
  EXPECT(tx == t + LAT_TOTAL + 32, "order waits the rest of the host frame and its gap (got %lld, want %lld)",
         (long long)tx, (long long)(t + LAT_TOTAL + 32));

  /* a request in the host frame's own cycle d holds it back until the order's frame and gap are over */
  t = send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(120, 0, 0, 0, NULL);
  cash_seq++;
  run((int)(t + LAT_TOTAL - 4 - 4 - now));
  h = now;
  lpt_model_host_write(now, A(ORDER_TX, 0, HOST_SEND), 1);
  run(120);
  EXPECT(take_order(&tx, &pad, &inverted, frame, &length) && length != 260 && tx == t + LAT_TOTAL,
         "order at t + 29 ahead of the held host frame (got %lld, want %lld)", (long long)tx,
         (long long)(t + LAT_TOTAL));
  {
    int64_t free_from = tx + 1 + length / 8 + ((length % 8) <= 3 ? 1 : 2);
    EXPECT(take_order(&tx, &pad, &inverted, frame, &length) && length == 260 && tx == free_from + 1,
           "host frame after the order and its gap (got %lld, want %lld)", (long long)tx, (long long)(free_from + 1));
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* event queue: placement by input number, drops when full, stream held by tready */
static void test_stream(void)
{
  long long beats[16], cyc;
  int count, n = 0, last_input = -1, ordered = 1;
  now = 10;
  lpt_model_reset_at(now, 1, 32, 1);
  lpt_model_ready(now);
  for (int64_t c = now; c < now + 40; c++)
    lpt_model_axis_tready(c, 0);
  for (int i = 9; i >= 0; i--)
    log_event(now + 5, 0x7F, i, (uint64_t)i);
  for (int i = 0; i < 10; i++)
    log_event(now + 6, 0x7E, i, (uint64_t)i);
  lpt_model_advance(now + 60);
  now += 60;
  while (lpt_model_next_event(now, beats, &count, &cyc)) {
    int input = (int)(beats[0] >> 8 & 0xF);
    if (n < 10 && input != n)
      ordered = 0;
    if (n >= 10 && input <= last_input)
      ordered = 0;
    last_input = n >= 10 ? input : -1;
    n++;
  }
  EXPECT(n == 16 && lpt_model_drops(0) == 4, "16 events queued and 4 dropped (%d, %lld)", n,
         lpt_model_drops(0));
  EXPECT(ordered, "events placed by input number");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* the stream starts no record during the clearing, so events of that time fill the queue */
static void test_stream_ready(void)
{
  long long beats[16], cyc;
  int count, n = 0;
  now = 10;
  lpt_model_reset_at(now, 1, 32, 1);
  for (int i = 0; i < 20; i++)
    log_event(now + 100 + 4 * i, 0x7D, 8, (uint64_t)i);
  now += 4096 + 100;
  lpt_model_advance(now);
  while (lpt_model_next_event(now, beats, &count, &cyc)) {
    EXPECT((beats[2] & 0xFFFF) == (uint64_t)n, "event %d of the clearing in order (data %lld)", n, beats[2]);
    n++;
  }
  EXPECT(n == 16 && lpt_model_drops(0) == 4, "16 events of the clearing kept and 4 dropped (%d, %lld)", n,
         lpt_model_drops(0));
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

static uint64_t random_seq = 1;

typedef struct {
  int64_t cycle;
  int sh;
  uint64_t payload;
} sched_t;

static sched_t sched[200000];
static int sched_len;

typedef struct {
  uint32_t inst;
  int32_t price;
  int64_t t;
} expect_t;

static expect_t expect_list[20000];
static int expect_len;

static void test_random_decode(void)
{
  int64_t c;
  int frames = 300;
  now = 5000;
  lpt_model_reset_at(now, 2, 64, 2);
  lpt_model_ready(now);
  M->rec_log_on = 1;
  for (int p = 0; p < NUM_LINKS; p++)
    scrambler[p] = 0x155555555555555ull ^ (uint64_t)p;
  stream_len[0] = stream_len[1] = stream_len[2] = stream_len[3] = 0;
  run(80);
  host(A(PARSER, 0, GROUP0_ADDR_LO), (uint32_t)cash_mac);
  host(A(PARSER, 0, GROUP0_ADDR_HI), (uint32_t)(cash_mac >> 32));
  host(A(PARSER, 0, GROUP0_MATCH), 5000u | 3u << 16 | 1u << 31);
  /* two cash layouts */
  host(A(DECODER, 0, TMPL_KIND), KIND_CASH);
  host(A(DECODER, 0, TMPL_ID), 4u | 1u << 31);
  host(A(DECODER, 0, TMPL_PRICE), 8u | 1u << 31);
  host(A(DECODER, 0, TMPL_CMD), 0u);
  host(A(DECODER, 0, TMPL_ID), 11u | 1u << 31);
  host(A(DECODER, 0, TMPL_PRICE), 7u | 1u << 31);
  host(A(DECODER, 0, TMPL_CMD), 1u);
  host(A(DECODER, 0, TYPE_0), 0x10u | 1u << 8);
  host(A(DECODER, 0, TYPE_1), 0x11u | 1u << 8);
  host(A(DECODER, 0, SEQ_LOAD_LO), 1);
  host(A(DECODER, 0, SEQ_CMD), 3);
  run(20);
  EXPECT(M->port[0].tmpl[1].valid && M->port[0].tmpl[1].extent == 15, "second template, extent 15");

  /* schedule: frames with random tags, options, messages and bubbles */
  c = now;
  sched_len = 0;
  expect_len = 0;
  for (int fr = 0; fr < frames; fr++) {
    frame_t f;
    uint8_t pay[1400];
    int tags = (int)rnd(3), ihl = 5 + (int)rnd(4);
    int n = 10, count = 0, e, u, P;
    int64_t block_cycle[400];
    int nblocks;
    block_t blocks[400];
    struct {
      int price_off;
      uint32_t inst;
      int32_t price;
    } msgs[120];
    int nmsg = 0;
    int want = 1 + (int)rnd(12);
    for (int m = 0; m < want && n < 1300; m++) {
      int kind = (int)rnd(3);
      int len;
      if (kind == 0) {
        len = 12 + (int)rnd(10);
        le(pay + n, (uint64_t)len, 2);
        pay[n + 2] = 0x10;
        memset(pay + n + 3, 0xAB, (size_t)len - 3);
        msgs[nmsg].inst = rnd(1u << 31);
        msgs[nmsg].price = (int32_t)(rnd(2000000) - 1000000);
        le(pay + n + 4, msgs[nmsg].inst, 4);
        le(pay + n + 8, (uint32_t)msgs[nmsg].price, 4);
        msgs[nmsg].price_off = n + 11;
        nmsg++;
      } else if (kind == 1) {
        len = 15 + (int)rnd(10);
        le(pay + n, (uint64_t)len, 2);
        pay[n + 2] = 0x11;
        memset(pay + n + 3, 0xCD, (size_t)len - 3);
        msgs[nmsg].inst = rnd(1u << 31);
        msgs[nmsg].price = (int32_t)(rnd(2000000) - 1000000);
        le(pay + n + 11, msgs[nmsg].inst, 4);
        le(pay + n + 7, (uint32_t)msgs[nmsg].price, 4);
        msgs[nmsg].price_off = n + 10;
        nmsg++;
      } else {
        len = 8 + (int)rnd(30);
        le(pay + n, (uint64_t)len, 2);
        pay[n + 2] = 0x77;
        memset(pay + n + 3, 0x5A, (size_t)len - 3);
      }
      n += len;
      count++;
    }
    le(pay, random_seq, 8);
    le(pay + 8, (uint64_t)count, 2);
    random_seq += (uint64_t)count;

    /* frame with tags and options */
    memset(&f, 0, sizeof f);
    for (int i = 0; i < 6; i++)
      f.b[i] = (uint8_t)(cash_mac >> (40 - 8 * i));
    e = 12;
    for (int i = 0; i < tags; i++) {
      put16(f.b + e, i ? 0x88A8 : 0x8100);
      put16(f.b + e + 2, 100 + i);
      e += 4;
    }
    put16(f.b + e, 0x0800);
    e += 2;
    f.b[e] = (uint8_t)(0x40 | ihl);
    put16(f.b + e + 2, 4 * ihl + 8 + n);
    f.b[e + 8] = 64;
    f.b[e + 9] = 17;
    put16(f.b + e + 10, (uint16_t)~csum_fold(csum_add(0, f.b + e, (size_t)(4 * ihl))));
    u = e + 4 * ihl;
    put16(f.b + u + 2, 5000);
    put16(f.b + u + 4, 8 + n);
    P = u + 8;
    memcpy(f.b + P, pay, (size_t)n);
    f.n = P + n;
    while (f.n < 60)
      f.b[f.n++] = 0;
    {
      uint32_t fcs = crc32_frame(f.b, (size_t)f.n);
      for (int i = 0; i < 4; i++)
        f.b[f.n++] = (uint8_t)(fcs >> (8 * i));
    }
    nblocks = encode(&f, blocks);
    for (int b = 0; b < nblocks; b++) {
      if (rnd(10) == 0)
        c += 1 + rnd(3);
      block_cycle[b] = c;
      sched[sched_len].cycle = c;
      sched[sched_len].sh = blocks[b].sh;
      sched[sched_len].payload = blocks[b].payload;
      sched_len++;
      c++;
    }
    /* expected records: t from the price block, delayed to the block after it */
    for (int m = 0; m < nmsg; m++) {
      int byte = P + msgs[m].price_off;
      int pb = 1 + byte / 8;
      int last_beat = 1 + (P + n - 1) / 8;
      expect_list[expect_len].inst = msgs[m].inst;
      expect_list[expect_len].price = msgs[m].price;
      if (pb == last_beat)
        expect_list[expect_len].t = block_cycle[pb] + OFF_RECORD;
      else
        expect_list[expect_len].t = block_cycle[pb + 1] - 1 + OFF_RECORD;
      expect_len++;
    }
    /* gap of idles */
    for (int i = 0; i < 1 + (int)rnd(4); i++) {
      sched[sched_len].cycle = c;
      sched[sched_len].sh = 1;
      sched[sched_len].payload = 0x1E;
      sched_len++;
      c++;
    }
  }

  /* play the schedule, idles on the other ports */
  {
    int i = 0;
    while (i < sched_len || now < c + 40) {
      for (int p = 0; p < NUM_PORTS; p++) {
        if (p == 0) {
          if (i < sched_len && sched[i].cycle == now) {
            lpt_model_rx_block(now, 0, sched[i].sh, (long long)scramble(0, sched[i].payload));
            i++;
          }
        } else {
          lpt_model_rx_block(now, p, 1, (long long)scramble(p, 0x1E));
        }
      }
      now++;
    }
  }
  lpt_model_advance(now);
  printf("random decode: %d frames, %d records\n", frames, expect_len);
  EXPECT(expect_len > 500 && M->rec_log_len == expect_len, "record count %d, expected %d", M->rec_log_len, expect_len);
  {
    int bad = 0;
    for (int i = 0; i < expect_len && i < M->rec_log_len; i++) {
      record_t *r = &M->rec_log[i];
      if (r->inst_id != expect_list[i].inst || r->price != expect_list[i].price ||
          r->t != expect_list[i].t || r->channel != 3) {
        if (bad++ < 5)
          printf("record %d: inst %u price %d t %lld, expected inst %u price %d t %lld\n", i,
                 r->inst_id, r->price, (long long)r->t, expect_list[i].inst, expect_list[i].price,
                 (long long)expect_list[i].t);
      }
    }
    EXPECT(bad == 0, "%d records differ", bad);
  }
  EXPECT(!lpt_model_fault(now, 0, 3) || lpt_model_fault_count(now, 0, 3) > 0, "fault state read");
  EXPECT(M->port[0].count_frames_good == frames, "every frame good (%lld)",
         (long long)M->port[0].count_frames_good);
  EXPECT(M->port[0].count_gaps == 0 && M->port[0].count_malformed == 0, "no gap, no malformed packet");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* replay of a file written with LPT_MODEL_RECORD */
static int replay(const char *path)
{
  FILE *in = fopen(path, "r");
  char kind;
  long long a, b2;
  int x, y, z, w;
  unsigned long long u;
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  long long beats[16];
  int orders = 0, records = 0;
  if (!in) {
    printf("cannot open %s\n", path);
    return 1;
  }
  while (fscanf(in, " %c", &kind) == 1) {
    int ok = 1;
    switch (kind) {
    case 'R': ok = fscanf(in, "%lld %d %d %d", &a, &x, &y, &z) == 4; if (ok) lpt_model_reset_at(a, x, y, z); break;
    case 'Y': ok = fscanf(in, "%lld", &a) == 1; if (ok) lpt_model_ready(a); break;
    case 'A': ok = fscanf(in, "%lld", &a) == 1; if (ok) lpt_model_advance(a); break;
    case 'B': ok = fscanf(in, "%lld %d %d %llx", &a, &x, &y, &u) == 4; if (ok) lpt_model_rx_block(a, x, y, (long long)u); break;
    case 'P': ok = fscanf(in, "%lld %d %d %llx", &a, &x, &y, &u) == 4; if (ok) lpt_model_rx_block_plain(a, x, y, (long long)u); break;
    case 'W': ok = fscanf(in, "%lld %x %x", &a, (unsigned *)&x, (unsigned *)&y) == 3; if (ok) lpt_model_host_write(a, x, y); break;
    case 'S': ok = fscanf(in, "%lld %x %x %x", &a, (unsigned *)&x, (unsigned *)&y, (unsigned *)&z) == 4; if (ok) lpt_model_host_write_strobe(a, x, y, z); break;
    case 'T': ok = fscanf(in, "%lld %d", &a, &x) == 2; if (ok) lpt_model_axis_tready(a, x); break;
    case 'O': ok = fscanf(in, "%lld", &a) == 1; if (ok) orders += lpt_model_next_order(a, frame, &x, &b2, &y, &z); break;
    case 'Q': ok = fscanf(in, "%lld", &a) == 1; if (ok) records += lpt_model_next_report(a, beats, &x, &b2); break;
    case 'E': ok = fscanf(in, "%lld", &a) == 1; if (ok) records += lpt_model_next_event(a, beats, &x, &b2); break;
    case 'N': ok = fscanf(in, "%lld %d", &a, &w) == 2; if (ok) orders += lpt_model_next_tx(a, w, frame, &x, &b2, &y, &z, &w); break;
    case 'M': ok = fscanf(in, "%lld", &a) == 1; if (ok) orders += lpt_model_next_tx_any(a, &w, frame, &x, &b2, &y, &z, &w); break;
    default: ok = 0; break;
    }
    if (!ok) {
      printf("unparsed line of kind %c in %s\n", kind, path);
      fclose(in);
      return 1;
    }
  }
  fclose(in);
  printf("replay: %d orders and %d records taken, %d model errors\n", orders, records, lpt_model_errors());
  return lpt_model_errors() != 0;
}

/* a venue segment to the engine, 10.1.0.3:8080 to 10.1.0.2:50000 */
static void tcp_frame(frame_t *f, uint32_t seq, int flags, const uint8_t *pay, int len, int bad_sum)
{
  int e = 14, u = 34, tl = 40 + len;
  uint32_t sum, fcs;
  memset(f, 0, sizeof *f);
  f->b[0] = 0x02;
  f->b[3] = 0xAA;
  f->b[5] = 0x02;
  put16(f->b + 12, 0x0800);
  f->b[e] = 0x45;
  put16(f->b + e + 2, tl);
  f->b[e + 8] = 64;
  f->b[e + 9] = 6;
  le(f->b + e + 12, 0x0300010Au, 4);
  le(f->b + e + 16, 0x0200010Au, 4);
  put16(f->b + e + 10, (uint16_t)~csum_fold(csum_add(0, f->b + e, 20)));
  put16(f->b + u, 8080);
  put16(f->b + u + 2, 50000);
  for (int i = 0; i < 4; i++)
    f->b[u + 4 + i] = (uint8_t)(seq >> (24 - 8 * i));
  f->b[u + 12] = 0x50;
  f->b[u + 13] = (uint8_t)flags;
  put16(f->b + u + 14, 0xFFFF);
  if (len)
    memcpy(f->b + u + 20, pay, (size_t)len);
  sum = csum_add(0, f->b + e + 12, 8) + 6 + (uint32_t)(tl - 20);
  sum = csum_add(sum, f->b + u, (size_t)(tl - 20));
  put16(f->b + u + 16, (uint16_t)(~csum_fold(sum) ^ (bad_sum ? 1 : 0)));
  f->n = e + tl;
  while (f->n < 60)
    f->b[f->n++] = 0;
  fcs = crc32_frame(f->b, (size_t)f->n);
  for (int i = 0; i < 4; i++)
    f->b[f->n++] = (uint8_t)(fcs >> (8 * i));
}

/* one segment through port 2; its segment records and the pointer after its verdict */
static int session_payload(uint32_t seq, int flags, const uint8_t *pay, int len, int bad_sum, int *kinds,
                          int64_t *first_cycle)
{
  frame_t f;
  long long beats[16], cyc;
  int count, n = 0;
  tcp_frame(&f, seq, flags, pay, len, bad_sum);
  /* decision beat 6 is at the parser input three cycles after its block is on the pins */
  *first_cycle = byte_block_cycle(2, 48) + 3 + 2;
  queue_frame(2, &f);
  run(80);
  while (n < 2 && lpt_model_next_record(now, 0x04, beats, &count, &cyc)) {
    if (n == 0 && cyc != *first_cycle)
      *first_cycle = -cyc;
    EXPECT((uint32_t)beats[1] == seq, "segment record sequence %x", seq);
    kinds[n++] = (int)(beats[0] >> 8 & 7);
  }
  return n;
}

/* a segment of one message of type 0x7B, which no template matches, or of its first len bytes */
static int session_step(uint32_t seq, int flags, int len, int bad_sum, int *kinds, int64_t *first_cycle)
{
  static const uint8_t msg[8] = {8, 0, 0x7B, 0, 0, 0, 0, 0};
  return session_payload(seq, flags, msg, len, bad_sum, kinds, first_cycle);
}

/* first cycle from `from` on in which the port 2 counter `id` reads above `value`, or -1 */
static int64_t counter_rises(int id, long long value, int64_t from)
{
  for (int64_t x = from; x <= now; x++)
    if (lpt_model_session_counter(x, id) > value)
      return x;
  return -1;
}

/* first cycle from `from` on in which RESP_STATE reads `state`, or -1 */
static int64_t state_reaches(int state, int64_t from)
{
  for (int64_t x = from; x <= now; x++)
    if (lpt_model_resp_state(x) == state)
      return x;
  return -1;
}

static void test_session(void)
{
  int kinds[2];
  int64_t at;
  long long beats[16], cyc;
  setup_engine();
  host(A(SESSION, 0, LOCAL_IP), 0x0A010002u);
  host(A(SESSION, 0, REMOTE_IP), 0x0A010003u);
  host(A(SESSION, 0, PORTS), 50000u | 8080u << 16);
  host(A(SESSION, 0, RCV_PTR), 0xFFFFFFF8u);
  host(A(SESSION, 0, CONTROL), 1u);
  run(20);

  /* in order across the wrap, classified at d + 2 and committed */
  EXPECT(session_step(0xFFFFFFF8u, 0x18, 8, 0, kinds, &at) == 2 && kinds[0] == 0 && kinds[1] == 7,
         "in-order segment then committed");
  EXPECT(at > 0, "classification record at d + 2 (got %lld)", (long long)-at);
  EXPECT(session_recv_ptr(now) == 0, "pointer wraps to 0");

  /* a resent segment and one 2^31 ahead are duplicates, with an event each */
  EXPECT(session_step(0xFFFFFFF8u, 0x18, 8, 0, kinds, &at) == 1 && kinds[0] == 2, "duplicate");
  EXPECT(find_event(EV_SEGMENT, beats, &cyc) && ((beats[2] >> 40) & 7) == 2, "duplicate event");
  EXPECT(session_step(0x80000000u, 0x18, 8, 0, kinds, &at) == 1 && kinds[0] == 2, "2^31 ahead reads as behind");
  EXPECT(session_recv_ptr(now) == 0 && !session_halted(now), "pointer kept, no halt");

  /* a bad tcp checksum is admitted, then dropped by its verdict */
  EXPECT(session_step(0, 0x18, 8, 1, kinds, &at) == 2 && kinds[0] == 0 && kinds[1] == 6,
         "bad checksum admitted then dropped");
  EXPECT(session_recv_ptr(now) == 0 && M->port[2].count_frames_bad == 1, "bad checksum keeps the pointer");
  EXPECT(session_step(0, 0x18, 8, 0, kinds, &at) == 2 && kinds[1] == 7 && session_recv_ptr(now) == 8,
         "good copy advances by 8");

  /* a fin takes one number and halts, and a segment while halted is dropped */
  EXPECT(session_step(8, 0x11, 0, 0, kinds, &at) == 2 && kinds[0] == 5 && kinds[1] == 7, "fin");
  EXPECT(session_recv_ptr(now) == 9 && session_halted(now), "fin takes one number and halts");
  EXPECT(find_event(EV_SESSION_HALT, beats, &cyc) && ((beats[2] >> 40) & 7) == 5, "halt event of the fin");
  EXPECT(session_step(9, 0x18, 8, 0, kinds, &at) == 1 && kinds[0] == 6, "dropped while halted");
  host(A(SESSION, 0, CONTROL), 3u);
  run(10);
  EXPECT(!session_halted(now), "halt cleared");

  /* out of order halts at its good verdict */
  EXPECT(session_step(20, 0x18, 8, 0, kinds, &at) == 1 && kinds[0] == 1, "out of order");
  EXPECT(session_halted(now) && session_recv_ptr(now) == 9, "gap halts with the pointer kept");

  /* a segment whose done is taken off the broadcast holds its capture, and the pointer write that drops the
     segment gives that capture a bad verdict, so the next segment is decoded and committed without a stop */
  host(A(SESSION, 0, CONTROL), 3u);
  run(10);
  lpt_model_drop_done(2, M->port[2].next_id);
  EXPECT(session_step(9, 0x18, 8, 0, kinds, &at) == 1 && kinds[0] == 0, "segment without a verdict");
  EXPECT(lpt_model_resp_state(now) == 2, "capture held (state %d)", lpt_model_resp_state(now));
  host(A(SESSION, 0, CONTROL), 0u);
  host(A(SESSION, 0, RCV_PTR), 17u);
  host(A(SESSION, 0, CONTROL), 1u);
  run(10);
  EXPECT(lpt_model_resp_state(now) == 0, "capture released by the pointer write (state %d)", lpt_model_resp_state(now));
  EXPECT(session_step(17, 0x18, 8, 0, kinds, &at) == 2 && kinds[0] == 0 && kinds[1] == 7,
         "segment after the dropped one committed");
  EXPECT(!session_halted(now) && session_recv_ptr(now) == 25 && lpt_model_resp_state(now) == 0,
         "no stop and no halt (state %d)", lpt_model_resp_state(now));
  host(A(DECODER, 2, RESP_RESET), 1u);
  run(10);
  EXPECT(lpt_model_resp_state(now) == 0, "RESP_RESET leaves the stream empty");
  EXPECT(lpt_model_session_counter(now, 0) == 5 && lpt_model_session_counter(now, 7) == 4,
         "in-order and committed records counted (%lld, %lld)", lpt_model_session_counter(now, 0),
         lpt_model_session_counter(now, 7));

  /* five bytes of a message leave the stream partial, with a single change */
  host(A(SESSION, 0, CONTROL), 3u);
  run(10);
  {
    int64_t start = now;
    int changes = 0;
    EXPECT(session_step(25, 0x18, 5, 0, kinds, &at) == 2 && kinds[1] == 7, "segment with a partial message");
    EXPECT(lpt_model_resp_state(start) == 0 && lpt_model_resp_state(now) == 1, "partial after the segment (state %d)",
           lpt_model_resp_state(now));
    for (int64_t x = start + 1; x < now; x++)
      changes += (lpt_model_resp_state(x) ^ lpt_model_resp_state(x - 1)) & 1;
    EXPECT(changes == 1, "partial changes %d times", changes);
  }
}

static void put_message(uint8_t *p, int length, int type, uint64_t order_id)
{
  memset(p, 0, (size_t)length);
  le(p, (uint64_t)length, 2);
  p[2] = (uint8_t)type;
  if (length >= 12)
    le(p + 4, order_id, 8);
}

/* counters and RESP_STATE bits of the response stream, each change against the cycle of its beat */
static void test_resp_state(void)
{
  enum { RESPONSES = 12 };
  uint8_t pay[64];
  int kinds[2];
  int64_t at, start, rise, set;
  long long messages, misses, responses, malformed, bad_verdicts;

  setup_engine();
  host(A(SESSION, 0, LOCAL_IP), 0x0A010002u);
  host(A(SESSION, 0, REMOTE_IP), 0x0A010003u);
  host(A(SESSION, 0, PORTS), 50000u | 8080u << 16);
  host(A(SESSION, 0, RCV_PTR), 0u);
  host(A(SESSION, 0, CONTROL), 1u);

  /* a fill of extent 12 for type 0x30 in template 1 */
  host(A(DECODER, 2, TMPL_KIND), KIND_FILL);
  host(A(DECODER, 2, TMPL_ID), 0u);
  host(A(DECODER, 2, TMPL_PRICE), 0u);
  host(A(DECODER, 2, TMPL_SIZE), 0u);
  host(A(DECODER, 2, TMPL_SIDE), 0u);
  host(A(DECODER, 2, TMPL_ORDER_ID), 4u | 1u << 31);
  host(A(DECODER, 2, TMPL_CMD), 1u);
  run(10);
  host(A(DECODER, 2, TYPE_1), 0x30u | 1u << 8);
  run(20);
  messages = lpt_model_session_counter(now, PORT_MESSAGES);
  misses = lpt_model_session_counter(now, PORT_TYPE_MISSES);
  responses = lpt_model_session_counter(now, RESPONSES);
  malformed = lpt_model_session_counter(now, PORT_MALFORMED);
  bad_verdicts = lpt_model_session_counter(now, PORT_BAD_VERDICTS);

  /* payload from frame byte 54 (lane 6): a fill ending in beat 8, a type miss ending in beat 9 and five bytes of
     the next fill, so the stream turns partial after beat 6, three cycles before the response is on resp_o */
  put_message(pay, 12, 0x30, 0x41);
  put_message(pay + 12, 8, 0x7B, 0);
  put_message(pay + 20, 12, 0x30, 0x42);
  start = now;
  EXPECT(session_payload(0, 0x18, pay, 25, 0, kinds, &at) == 2 && kinds[0] == 0 && kinds[1] == 7,
         "segment of two messages and a partial one committed");
  rise = counter_rises(RESPONSES, responses, start);
  set = state_reaches(1, start);
  EXPECT(rise > 0 && set == rise - 5 && lpt_model_resp_state(set - 1) == 0,
         "partial from beat 6 + 1 (cycle %lld), response counted at beat 8 + 4 (cycle %lld)", (long long)set,
         (long long)rise);
  EXPECT(lpt_model_session_counter(now, RESPONSES) == responses + 1, "one response counted");
  EXPECT(lpt_model_session_counter(now, PORT_MESSAGES) == messages &&
             lpt_model_session_counter(now, PORT_TYPE_MISSES) == misses,
         "response stream messages not counted as messages (%lld) or type misses (%lld)",
         lpt_model_session_counter(now, PORT_MESSAGES), lpt_model_session_counter(now, PORT_TYPE_MISSES));
  EXPECT(lpt_model_resp_state(now) == 1, "partial after the segment (state %d)", lpt_model_resp_state(now));

  /* the rest of the fill ends in beat 7, where a message of length 4 is found short: the finding keeps partial
     from before beat 7, the response leaves and the segment's flag restores the stream of the first segment */
  put_message(pay, 12, 0x30, 0x42);
  memmove(pay, pay + 5, 7);
  le(pay + 7, 4, 2);
  pay[9] = 0x30;
  start = now;
  EXPECT(session_payload(25, 0x18, pay, 10, 0, kinds, &at) == 2 && kinds[0] == 0 && kinds[1] == 6,
         "malformed segment dropped by its verdict");
  rise = counter_rises(RESPONSES, responses + 1, start);
  set = state_reaches(5, start);
  EXPECT(rise > 0 && set == rise - 3 && lpt_model_resp_state(set - 1) == 1,
         "malformed from beat 7 + 1 with partial kept (cycle %lld), response at beat 7 + 4 (cycle %lld)",
         (long long)set, (long long)rise);
  EXPECT(counter_rises(PORT_MALFORMED, malformed, start) == set + 1,
         "malformed stream counted in the cycle after the finding (cycle %lld, finding %lld)",
         (long long)counter_rises(PORT_MALFORMED, malformed, start), (long long)set);
  EXPECT(lpt_model_session_counter(now, PORT_BAD_VERDICTS) == bad_verdicts, "bad segment verdict not counted");
  EXPECT(lpt_model_resp_state(now) == 1, "restored to the committed partial message (state %d)",
         lpt_model_resp_state(now));

  /* after RESP_RESET and a clear of the halt, a message of length 4 at the segment's start is found in beat 6,
     with partial 0 before it */
  host(A(DECODER, 2, RESP_RESET), 1u);
  host(A(SESSION, 0, CONTROL), 3u);
  run(10);
  EXPECT(lpt_model_resp_state(now) == 0, "RESP_RESET clears the stream (state %d)", lpt_model_resp_state(now));
  le(pay, 4, 2);
  pay[2] = 0x30;
  start = now;
  EXPECT(session_payload(25, 0x18, pay, 8, 0, kinds, &at) == 2 && kinds[1] == 6, "short message dropped");
  set = state_reaches(4, start);
  EXPECT(set > 0 && lpt_model_resp_state(set - 1) == 0 &&
             counter_rises(PORT_MALFORMED, malformed + 1, start) == set + 1,
         "malformed without partial from cycle %lld", (long long)set);
  EXPECT(lpt_model_resp_state(now) == 0, "restored to the empty stream (state %d)", lpt_model_resp_state(now));
  EXPECT(lpt_model_session_counter(now, PORT_MESSAGES) == messages &&
             lpt_model_session_counter(now, PORT_TYPE_MISSES) == misses &&
             lpt_model_session_counter(now, PORT_BAD_VERDICTS) == bad_verdicts,
         "decoder message and verdict counters untouched by the stream");
}

/* the frame's fcs again after an edit, over its first n bytes */
static void refcs(frame_t *f, int n)
{
  uint32_t fcs = crc32_frame(f->b, (size_t)n);
  f->n = n;
  for (int i = 0; i < 4; i++)
    f->b[f->n++] = (uint8_t)(fcs >> (8 * i));
}

/* a port 2 packet of futures messages (type 0x20) and one type miss, cut `cut` bytes short */
static void fut_packet(frame_t *f, uint64_t seq, int count, int futures, int miss, int cut)
{
  uint8_t pay[512];
  int len = 10;
  memset(pay, 0, sizeof pay);
  le(pay, seq, 8);
  le(pay + 8, (uint64_t)count, 2);
  for (int i = 0; i < futures; i++) {
    le(pay + len, 16, 2);
    pay[len + 2] = 0x20;
    le(pay + len + 4, 2002, 4);
    le(pay + len + 8, 100, 4);
    le(pay + len + 12, 1, 4);
    len += 16;
  }
  if (miss) {
    le(pay + len, 8, 2);
    pay[len + 2] = 0x77;
    len += 8;
  }
  udp_frame(f, fut_mac, 6000, pay, len - cut);
}

static void port_frame(const frame_t *f)
{
  queue_frame(2, f);
  run(80);
}

static void test_port_counters(void)
{
  static const struct {
    int id;
    long long delta;
  } want[] = {
      {PORT_FRAMES, 14},       {PORT_ACCEPTED, 5},       {PORT_DROP_ETHERTYPE, 1}, {PORT_DROP_IP_HEADER, 1},
      {PORT_DROP_LENGTH, 1},   {PORT_DROP_FRAGMENT, 1},  {PORT_DROP_PROTOCOL, 1},  {PORT_DROP_CHECKSUM, 1},
      {PORT_DROP_UDP_LENGTH, 1}, {PORT_DROP_GROUP, 1},   {PORT_SHORT, 1},          {PORT_MESSAGES, 5},
      {PORT_DUPLICATES, 3},    {PORT_TYPE_MISSES, 2},    {PORT_GAPS, 1},           {PORT_MALFORMED, 2},
      {PORT_RECORDS, 5},       {PORT_BAD_VERDICTS, 2},   {PORT_EVENT_DROPS, 0},
  };
  long long before[64];
  frame_t f, base;
  uint64_t seq;
  int e = 14;

  setup_engine();
  run(100);
  for (size_t i = 0; i < sizeof want / sizeof want[0]; i++)
    before[i] = lpt_model_session_counter(now, want[i].id);
  seq = M->port[2].chan[0].speculative;

  /* two futures messages and a type miss, the same packet again as a duplicate, then a gap */
  fut_packet(&f, seq, 3, 2, 1, 0);
  port_frame(&f);
  port_frame(&f);
  fut_packet(&f, seq + 10, 3, 2, 1, 0);
  port_frame(&f);
  clear_faults(2);
  run(10);

  /* count 1 with two messages: message 1 is found at its byte 0 and not counted */
  fut_packet(&f, seq + 13, 1, 2, 0, 0);
  port_frame(&f);
  clear_faults(2);
  run(10);

  /* a message cut in the beat of its type byte is found there and not counted */
  fut_packet(&f, seq + 13, 1, 1, 0, 13);
  EXPECT((42 + 10 + 2) / 8 == (42 + 13 - 1) / 8, "type byte and last payload byte share a beat");
  port_frame(&f);
  clear_faults(2);
  run(10);

  /* one frame for each drop of the parser, and a short one */
  fut_packet(&base, seq + 14, 1, 1, 0, 0);
  f = base;
  put16(f.b + 12, 0x86DD);
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  f.b[e] = 0x65;
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  put16(f.b + e + 2, 20);
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  f.b[e + 6] |= 0x20;
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  f.b[e + 9] = 1;
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  f.b[e + 10] ^= 0x01;
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  put16(f.b + e + 24, 9);
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  put16(f.b + e + 22, 6001);
  refcs(&f, base.n - 4);
  port_frame(&f);
  f = base;
  refcs(&f, 34);
  port_frame(&f);
  run(100);

  for (size_t i = 0; i < sizeof want / sizeof want[0]; i++) {
    long long got = lpt_model_session_counter(now, want[i].id) - before[i];
    EXPECT(got == want[i].delta, "port 2 counter %d moved by %lld, expected %lld", want[i].id, got, want[i].delta);
  }
}

/* the session and a fill template of extent 12 for type 0x30 (order ID at byte 4), pointer at `pointer` */
static void session_setup(uint32_t pointer)
{
  setup_engine();
  host(A(SESSION, 0, LOCAL_IP), 0x0A010002u);
  host(A(SESSION, 0, REMOTE_IP), 0x0A010003u);
  host(A(SESSION, 0, PORTS), 50000u | 8080u << 16);
  host(A(SESSION, 0, RCV_PTR), pointer);
  host(A(SESSION, 0, CONTROL), 1u);
  host(A(DECODER, 2, TMPL_KIND), KIND_FILL);
  host(A(DECODER, 2, TMPL_ID), 0u);
  host(A(DECODER, 2, TMPL_PRICE), 0u);
  host(A(DECODER, 2, TMPL_SIZE), 0u);
  host(A(DECODER, 2, TMPL_SIDE), 0u);
  host(A(DECODER, 2, TMPL_ORDER_ID), 4u | 1u << 31);
  host(A(DECODER, 2, TMPL_CMD), 1u);
  run(10);
  host(A(DECODER, 2, TYPE_1), 0x30u | 1u << 8);
  run(20);
}

/* order IDs of the response records placed so far */
static int take_responses(uint64_t *ids, int max)
{
  long long beats[16], cyc;
  int count, n = 0;
  while (lpt_model_next_record(now, 0x03, beats, &count, &cyc))
    if (n < max)
      ids[n++] = (uint64_t)beats[1];
  return n;
}

/* trimmed segments: classification, the bytes passed, the pointer and the halt of a FIN */
static void test_session_trim(void)
{
  enum { RESPONSES = 12, TRIMMED = 3 };
  uint8_t stream[256], pay[64];
  uint64_t ids[16];
  int kinds[2];
  int64_t at;
  long long before;
  for (int k = 0; k < 8; k++)
    put_message(stream + 12 * k, 12, 0x30, 0x100 + (uint64_t)k);

  session_setup(1000);
  take_responses(ids, 16);
  EXPECT(session_payload(1000, 0x18, stream, 12, 0, kinds, &at) == 2 && kinds[1] == 7, "first message in order");
  EXPECT(take_responses(ids, 16) == 1 && ids[0] == 0x100, "first response");

  /* one byte below the pointer: the rest of the segment is decoded from the pointer */
  EXPECT(session_payload(1011, 0x18, stream + 11, 13, 0, kinds, &at) == 2 && kinds[0] == TRIMMED && kinds[1] == 7,
         "overlap of one byte trimmed and committed (%d, %d)", kinds[0], kinds[1]);
  EXPECT(at > 0, "trimmed classification record at d + 2");
  EXPECT(session_recv_ptr(now) == 1024, "pointer past the trimmed segment (%u)", session_recv_ptr(now));
  EXPECT(take_responses(ids, 16) == 1 && ids[0] == 0x101, "response of the bytes above the pointer");

  /* a whole message below the pointer, and a segment that ends inside a message */
  EXPECT(session_payload(1012, 0x18, stream + 12, 30, 0, kinds, &at) == 2 && kinds[0] == TRIMMED && kinds[1] == 7,
         "overlap of a whole message");
  EXPECT(session_recv_ptr(now) == 1042 && lpt_model_resp_state(now) == 1, "pointer and partial message");
  EXPECT(take_responses(ids, 16) == 1 && ids[0] == 0x102, "one response from the trimmed segment");
  EXPECT(session_payload(1030, 0x18, stream + 30, 30, 0, kinds, &at) == 2 && kinds[0] == TRIMMED,
         "trim inside a message");
  EXPECT(take_responses(ids, 16) == 2 && ids[0] == 0x103 && ids[1] == 0x104, "the cut message completed");

  /* a segment that ends at the pointer is a duplicate */
  EXPECT(session_payload(1048, 0x18, stream + 48, 12, 0, kinds, &at) == 1 && kinds[0] == 2,
         "segment ending at the pointer is a duplicate");

  /* a bad checksum drops the trimmed segment and keeps both pointers */
  before = lpt_model_session_counter(now, RESPONSES);
  EXPECT(session_payload(1050, 0x18, stream + 50, 22, 1, kinds, &at) == 2 && kinds[0] == TRIMMED && kinds[1] == 6,
         "trimmed segment with a bad checksum dropped");
  EXPECT(session_recv_ptr(now) == 1060 && !session_halted(now), "pointer kept after a bad trimmed segment");
  EXPECT(lpt_model_session_counter(now, RESPONSES) == before + 1, "its response still leaves the decoder");
  take_responses(ids, 16);
  EXPECT(session_payload(1059, 0x18, stream + 59, 13, 0, kinds, &at) == 2 && kinds[0] == TRIMMED && kinds[1] == 7,
         "the same bytes again");
  EXPECT(take_responses(ids, 16) == 1 && ids[0] == 0x105, "response decoded again from the committed stream");

  /* a FIN at the end of a trimmed segment takes one number and halts */
  memcpy(pay, stream + 70, 14);
  EXPECT(session_payload(1070, 0x19, pay, 14, 0, kinds, &at) == 2 && kinds[0] == TRIMMED && kinds[1] == 7,
         "trimmed segment with a fin");
  EXPECT(session_recv_ptr(now) == 1085 && session_halted(now), "fin counted and the session halted (%u)",
         session_recv_ptr(now));
  EXPECT(session_payload(1080, 0x18, stream + 80, 12, 0, kinds, &at) == 1 && kinds[0] == 6, "dropped while halted");
  EXPECT(lpt_model_session_counter(now, TRIMMED) == 6, "trimmed records counted (%lld)",
         lpt_model_session_counter(now, TRIMMED));
}

/* held bad segment A, then its copy B trimmed behind it */
/* A's done comes back in B's decision cycle, so B is classified against the pointer from before the restore */
static void test_held_verdict(void)
{
  enum { RESPONSES = 12 };
  uint8_t pay[120];
  uint64_t ids[16];
  long long beats[16], cyc;
  frame_t f;
  int kinds[2], id, count, n = 0;
  int64_t at, pay_block;
  long long before;
  for (int k = 0; k < 10; k++)
    put_message(pay + 12 * k, 12, 0x30, 0x200 + (uint64_t)k);

  session_setup(0);
  take_responses(ids, 16);
  before = lpt_model_session_counter(now, RESPONSES);
  id = M->port[2].next_id;
  lpt_model_drop_done(2, id);
  tcp_frame(&f, 0, 0x18, pay, 24, 1);
  queue_frame(2, &f);

  /* B's decision beat 6 and its first payload byte share a block, at the parser three cycles later */
  tcp_frame(&f, 0, 0x18, pay, 96, 0);
  pay_block = byte_block_cycle(2, 54);
  queue_frame(2, &f);
  run((int)(pay_block - 1 - now));
  lpt_model_late_done(2, id, pay_block + 3);
  run(200);
  while (n < 4 && lpt_model_next_record(now, 0x04, beats, &count, &cyc))
    kinds[n++ < 2 ? 0 : 1] = (int)(beats[0] >> 8 & 7);
  EXPECT(n == 4 && kinds[0] == 6 && kinds[1] == 7, "A dropped, B classified and committed (%d records)", n);
  EXPECT(take_responses(ids, 16) == 2 && ids[0] == 0x200 && ids[1] == 0x201, "A's two responses only");
  EXPECT(lpt_model_session_counter(now, RESPONSES) == before + 2, "nothing of B counted");
  EXPECT(lpt_model_session_counter(now, 3) == 1, "B trimmed against the pointer of before the restore");
  EXPECT(lpt_model_resp_state(now) == 8 && session_recv_ptr(now) == 96 && session_halted(now),
         "B stops the stream, is committed and halts (state %d)", lpt_model_resp_state(now));
  {
    int found = 0;
    while (find_event(EV_SESSION_HALT, beats, &cyc))
      found += ((beats[2] >> 36) & 0xF) == 7 && ((beats[2] >> 40) & 7) == 3 && (uint32_t)beats[2] == 0;
    EXPECT(found == 1, "one halt event of cause 7 with B's kind and sequence (%d)", found);
  }

  /* RESP_RESET and a clear, and the next segment starts a message */
  host(A(DECODER, 2, RESP_RESET), 1u);
  host(A(SESSION, 0, CONTROL), 3u);
  run(10);
  EXPECT(session_payload(96, 0x18, pay + 96, 12, 0, kinds, &at) == 2 && kinds[1] == 7, "segment after B");
  EXPECT(take_responses(ids, 16) == 1 && ids[0] == 0x208, "its response");
}

/* the case above with A's done back from four cycles to one cycle before B's first payload beat: B, A's copy and
   one more fill, stops the stream exactly when the done is in B's decision cycle, and is otherwise in order and
   decoded */
static void test_held_verdict_edge(void)
{
  enum { RESPONSES = 12 };
  uint8_t pay[24];
  frame_t f;
  int id;
  put_message(pay, 12, 0x30, 0x300);
  put_message(pay + 12, 12, 0x30, 0x301);
  for (int offset = -4; offset <= -1; offset++) {
    int64_t first_beat;
    long long before;
    session_setup(0);
    before = lpt_model_session_counter(now, RESPONSES);
    id = M->port[2].next_id;
    lpt_model_drop_done(2, id);
    tcp_frame(&f, 0, 0x18, pay, 12, 1);
    queue_frame(2, &f);
    tcp_frame(&f, 0, 0x18, pay, 24, 0);
    first_beat = byte_block_cycle(2, 54) + 4;
    queue_frame(2, &f);
    run((int)(first_beat - 6 - now));
    lpt_model_late_done(2, id, first_beat + offset);
    run(200);
    if (offset == -1)
      EXPECT(lpt_model_resp_state(now) == 8 && session_halted(now) &&
                 lpt_model_session_counter(now, RESPONSES) == before + 1,
             "done in B's decision cycle: B stops the stream (state %d, halted %d)", lpt_model_resp_state(now),
             session_halted(now));
    else
      EXPECT(lpt_model_resp_state(now) == 0 && !session_halted(now) &&
                 lpt_model_session_counter(now, RESPONSES) == before + 3,
             "done %d cycles before B's first payload beat: B decoded (state %d, halted %d)", -offset,
             lpt_model_resp_state(now), session_halted(now));
  }
}

/* pointer write whose drop reaches the decoder between a segment's ending beat and its capture */
/* the capture is bad although the frame's verdict is good, and a write acknowledged in the verdict cycle itself
   still drops the segment after its capture has committed */
static void test_capture_drop(void)
{
  uint8_t pay[24];
  uint64_t ids[4];
  long long beats[16], cyc;
  frame_t f;
  put_message(pay, 12, 0x30, 0x500);
  put_message(pay + 12, 12, 0x30, 0x501);
  static const int offsets[3] = {1, 4, 5};
  for (int i = 0; i < 3; i++) {
    int offset = offsets[i];
    int count, records = 0, kind = -1;
    int64_t decision, ending;
    session_setup(0);
    take_responses(ids, 4);
    tcp_frame(&f, 0, 0x18, pay, 21, 0);
    decision = byte_block_cycle(2, 48) + 3;
    ending = byte_block_cycle(2, 54 + 20) + 4;
    queue_frame(2, &f);
    run((int)(decision - 2 - now));
    lpt_model_host_write(now, A(SESSION, 0, CONTROL), 0);

    /* the write is acknowledged in ending + offset - 1 and drop_i follows in ending + offset */
    run((int)(ending + offset - 1 - 3 - now));
    lpt_model_host_write(now, A(SESSION, 0, RCV_PTR), 21);
    run(100);
    while (lpt_model_next_record(now, 0x04, beats, &count, &cyc)) {
      kind = (int)(beats[0] >> 8 & 7);
      records++;
    }
    EXPECT(records == 1 && kind == 0, "drop %d after the ending beat: classified, no verdict record (%d records)",
           offset, records);
    EXPECT(session_recv_ptr(now) == 21, "drop %d after the ending beat: pointer written", offset);
    EXPECT(take_responses(ids, 4) == 1 && ids[0] == 0x500, "drop %d after the ending beat: the fill leaves", offset);
    EXPECT(lpt_model_resp_state(now) == (offset <= 4 ? 0 : 1),
           "drop %d after the ending beat: partial fill dropped only by a drop up to the capture (state %d)", offset,
           lpt_model_resp_state(now));
    EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
  }
}

/* held capture of A resolved in the capture cycle of B, both with bad tcp checksums */
/* B is classified while the session still waits for A, against the rule of one segment at a time, and the model
   reports that once */
static void test_held_before_capture(void)
{
  uint8_t pay[24];
  frame_t f;
  int id;
  int64_t capture;
  put_message(pay, 12, 0x30, 0x600);
  put_message(pay + 12, 12, 0x30, 0x601);
  session_setup(0);
  id = M->port[2].next_id;
  lpt_model_drop_done(2, id);
  tcp_frame(&f, 0, 0x18, pay, 17, 1);
  queue_frame(2, &f);
  tcp_frame(&f, 17, 0x18, pay + 17, 7, 1);
  capture = byte_block_cycle(2, 54 + 6) + 4 + 4;
  queue_frame(2, &f);
  run((int)(capture - 5 - now));
  lpt_model_late_done(2, id, capture);
  run(150);
  EXPECT(!(lpt_model_resp_state(now) & 8), "no stop with the held verdict in the capture cycle (state %d)",
         lpt_model_resp_state(now));
  EXPECT(lpt_model_resp_state(now) == 0, "stream back before A (state %d)", lpt_model_resp_state(now));
  EXPECT(lpt_model_errors() == 1 && strstr(lpt_model_last_error(), "awaits its verdict"),
         "one model error, for the session rule (%d: %s)", lpt_model_errors(), lpt_model_last_error());
}

/* RESP_RESET acknowledged in cycle a inside a segment: the responses of the beats at a - 2 to a are dropped, a finding
   in the beat at a - 1 is still reported, and the next beat is decoded from a message boundary */
static void test_reset_in_segment(void)
{
  enum { RESPONSES = 12 };
  uint8_t pay[64];
  uint64_t ids[8];
  long long beats[16], cyc, responses, malformed;
  frame_t f;
  int kinds[2], count, n, found = 0;
  int64_t a, finding;

  /* fills end in beats 8, 9 and 11, six bytes of a fill start in beat 11, and a fresh fill starts with beat 12;
     the reset is acknowledged with beat 11 */
  memset(pay, 0, sizeof pay);
  put_message(pay, 12, 0x30, 0x700);
  put_message(pay + 12, 12, 0x30, 0x701);
  put_message(pay + 24, 12, 0x30, 0x702);
  put_message(pay + 36, 12, 0x30, 0x7FF);
  put_message(pay + 42, 12, 0x30, 0x703);
  session_setup(0);
  take_responses(ids, 8);
  tcp_frame(&f, 0, 0x18, pay, 54, 0);
  a = byte_block_cycle(2, 88) + 4;
  queue_frame(2, &f);
  run((int)(a - 2 - now));
  lpt_model_host_write(now, A(DECODER, 2, RESP_RESET), 1);
  run(100);
  n = 0;
  while (n < 2 && lpt_model_next_record(now, 0x04, beats, &count, &cyc))
    kinds[n++] = (int)(beats[0] >> 8 & 7);
  EXPECT(n == 2 && kinds[1] == 7, "segment with a reset inside committed");
  n = take_responses(ids, 8);
  EXPECT(n == 2 && ids[0] == 0x700 && ids[1] == 0x703, "responses of beats 8 and 12 only (%d, %llx, %llx)", n,
         (unsigned long long)ids[0], (unsigned long long)ids[1]);
  EXPECT(lpt_model_resp_state(now) == 0, "message boundary after the segment (state %d)", lpt_model_resp_state(now));

  /* a fill ends in beat 8, the next in beat 9, and a message of length 4 has byte 1 in beat 9, the beat before the
     reset: no response leaves, and the finding is reported with MALFORMED up to the reset */
  memset(pay, 0, sizeof pay);
  put_message(pay, 12, 0x30, 0x710);
  put_message(pay + 12, 12, 0x30, 0x711);
  le(pay + 24, 4, 2);
  pay[26] = 0x30;
  responses = lpt_model_session_counter(now, RESPONSES);
  malformed = lpt_model_session_counter(now, PORT_MALFORMED);
  tcp_frame(&f, 54, 0x18, pay, 28, 0);
  a = byte_block_cycle(2, 80) + 4;
  finding = a;
  queue_frame(2, &f);
  run((int)(a - 2 - now));
  lpt_model_host_write(now, A(DECODER, 2, RESP_RESET), 1);
  run(100);
  EXPECT(take_responses(ids, 8) == 0 && lpt_model_session_counter(now, RESPONSES) == responses,
         "no response of the beats before the reset");
  while (find_event(EV_MALFORMED, beats, &cyc))
    found += cyc == finding + 1 && ((beats[2] >> 24) & 0xF) == 5;
  EXPECT(found == 1, "the finding of the beat before the reset is logged (%d)", found);
  EXPECT(lpt_model_session_counter(now, PORT_MALFORMED) == malformed + 1, "and counted");
  EXPECT(lpt_model_resp_state(finding) == 5 && lpt_model_resp_state(finding + 1) == 0,
         "MALFORMED with PARTIAL kept up to the reset (%d, %d)", lpt_model_resp_state(finding),
         lpt_model_resp_state(finding + 1));
  EXPECT(session_halted(now), "the lost responses halt the session");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());

  /* the same message of length 4 with byte 1 in the beat of the reset's acknowledge, whose write is given after the
     blocks of its handshake cycle as the testbench gives it: that beat is not checked, and the next one starts a
     message of length 48 */
  host(A(SESSION, 0, CONTROL), 3u);
  run(10);
  take_responses(ids, 8);
  malformed = lpt_model_session_counter(now, PORT_MALFORMED);
  tcp_frame(&f, 54, 0x18, pay, 28, 0);
  a = byte_block_cycle(2, 72) + 4;
  queue_frame(2, &f);
  run((int)(a - 2 - now + 1));
  lpt_model_host_write(now - 1, A(DECODER, 2, RESP_RESET), 1);
  run(100);
  EXPECT(lpt_model_session_counter(now, PORT_MALFORMED) == malformed && !session_halted(now),
         "no finding in the beat of the reset");
  EXPECT(take_responses(ids, 8) == 0 && lpt_model_resp_state(now) == 1,
         "no response, and a partial message after the reset (state %d)", lpt_model_resp_state(now));
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* template load acknowledged in a segment's first payload beat, taken in the idle cycle of a bubble */
/* the fill whose type byte comes before the bubble keeps the old template (order ID at byte 4), and the next fill
   takes the loaded one (order ID at byte 3) */
static void test_template_in_segment(void)
{
  uint8_t pay[24];
  uint64_t ids[4];
  frame_t f;
  int first, n;
  int64_t a;
  put_message(pay, 12, 0x30, 0x900);
  put_message(pay + 12, 12, 0x30, 0x901);
  session_setup(0);
  take_responses(ids, 4);
  host(A(DECODER, 2, TMPL_ORDER_ID), 3u | 1u << 31);
  run(10);
  tcp_frame(&f, 0, 0x18, pay, 24, 0);
  first = stream_len[2];
  a = byte_block_cycle(2, 48) + 4;
  queue_frame(2, &f);
  stream[2][first + 1 + 56 / 8].gap_after = 2;
  run((int)(a - 2 - now));
  lpt_model_host_write(now, A(DECODER, 2, TMPL_CMD), 1u);
  run(100);
  n = take_responses(ids, 4);
  EXPECT(n == 2 && ids[0] == 0x900 && ids[1] == 0x090100,
         "template of the type byte for each fill (%d, %llx, %llx)", n, (unsigned long long)ids[0],
         (unsigned long long)ids[1]);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* byte strobes: the session's pointer and control take only the strobed bytes, and the decoder takes RESP_RESET
   whole */
static void test_write_strobes(void)
{
  uint8_t pay[12];
  int kinds[2];
  int64_t at;
  put_message(pay, 12, 0x30, 0xA00);
  session_setup(0);
  host(A(SESSION, 0, CONTROL), 0u);
  host(A(SESSION, 0, RCV_PTR), 0x11223344u);
  lpt_model_host_write_strobe(now, A(SESSION, 0, RCV_PTR), (int)0xAABBCCDDu, 0x5);
  now += 6;
  run(10);
  EXPECT(session_recv_ptr(now) == 0x11BB33DDu, "pointer bytes 0 and 2 written (%x)", session_recv_ptr(now));
  host(A(SESSION, 0, RCV_PTR), 0u);
  lpt_model_host_write_strobe(now, A(SESSION, 0, CONTROL), 1, 0x2);
  now += 6;
  run(10);
  EXPECT(session_payload(0, 0x18, pay, 7, 0, kinds, &at) == 0 && session_recv_ptr(now) == 0,
         "enable without byte 0 not taken, segment dropped by the parser");
  lpt_model_host_write_strobe(now, A(SESSION, 0, CONTROL), 1, 0x1);
  now += 6;
  run(10);
  EXPECT(session_payload(0, 0x18, pay, 7, 0, kinds, &at) == 2 && session_recv_ptr(now) == 7 &&
             lpt_model_resp_state(now) == 1,
         "enable in byte 0 taken, segment with a partial fill committed");
  lpt_model_host_write_strobe(now, A(DECODER, 2, RESP_RESET), 1, 0x2);
  now += 6;
  run(10);
  EXPECT(lpt_model_resp_state(now) == 0, "RESP_RESET taken whole (state %d)", lpt_model_resp_state(now));
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* held capture of a port 2 futures packet applied as bad by the next packet's capture */
/* the restore of the speculative copy wins over the next packet's write, so a third packet in sequence finds a gap */
static void test_packet_displaced(void)
{
  long long beats[16], cyc;
  long long bad_verdicts, gaps;
  uint64_t seq;
  frame_t f;
  int id, held = 0;
  setup_engine();
  run(50);
  bad_verdicts = lpt_model_session_counter(now, PORT_BAD_VERDICTS);
  gaps = lpt_model_session_counter(now, PORT_GAPS);
  id = M->port[2].next_id;
  seq = M->port[2].chan[0].committed;
  lpt_model_drop_done(2, id);
  fut_packet(&f, seq, 1, 1, 0, 0);
  queue_frame(2, &f);
  fut_packet(&f, seq + 1, 1, 1, 0, 0);
  queue_frame(2, &f);
  run(80);
  fut_packet(&f, seq + 2, 1, 1, 0, 0);
  queue_frame(2, &f);
  run(80);
  while (find_event(EV_BAD_VERDICT, beats, &cyc))
    held += ((beats[2] >> 4) & 0xF) == id;
  EXPECT(held == 1, "bad verdict event of the held packet (%d)", held);
  EXPECT(lpt_model_session_counter(now, PORT_BAD_VERDICTS) == bad_verdicts + 1, "one bad verdict counted");
  EXPECT(lpt_model_session_counter(now, PORT_GAPS) == gaps + 1, "the third packet finds a gap");
  EXPECT(lpt_model_fault(now, 2, 0), "channel fault set");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* segment cut at the maximum frame length that loses its done */
/* its verdict comes three cycles after the ending beat, so the capture reads it from the scoreboard and is not held */
static void test_scoreboard_capture(void)
{
  uint8_t pay[40];
  frame_t f;
  int held = 0;
  int64_t start;
  memset(pay, 0, sizeof pay);
  put_message(pay, 12, 0x30, 0xB00);
  session_setup(0);
  host(A(MAC, 2, MAX_FRAME_LENGTH), 80u);
  run(10);
  lpt_model_drop_done(2, M->port[2].next_id);
  start = now;
  tcp_frame(&f, 0, 0x18, pay, 40, 0);
  queue_frame(2, &f);
  run(100);
  for (int64_t x = start; x <= now; x++)
    held |= lpt_model_resp_state(x) & 2;
  EXPECT(!held && !(lpt_model_resp_state(now) & 8), "capture of the cut segment never held (state %d)",
         lpt_model_resp_state(now));
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* lost done of a segment, resolved by the frame that reuses its ID fifteen packets later */
/* the session takes that start as a bad verdict and keeps the pointer, and the venue's copy is committed in order */
static void test_session_reuse(void)
{
  uint8_t pay[12];
  long long beats[16], cyc;
  frame_t f;
  uint64_t seq;
  int kinds[2], count, n = 0;
  int64_t at;
  put_message(pay, 12, 0x30, 0xC00);
  session_setup(0);
  lpt_model_drop_done(2, M->port[2].next_id);
  EXPECT(session_payload(0, 0x18, pay, 12, 0, kinds, &at) == 1 && kinds[0] == 0, "segment without a verdict");
  seq = M->port[2].chan[0].committed;
  for (int k = 0; k < 16; k++) {
    fut_packet(&f, seq + (uint64_t)k, 1, 1, 0, 0);
    queue_frame(2, &f);
  }
  run(400);
  while (n < 2 && lpt_model_next_record(now, 0x04, beats, &count, &cyc))
    kinds[n++] = (int)(beats[0] >> 8 & 7);
  EXPECT(n == 1 && kinds[0] == 6, "dropped at the start that reuses the ID (%d records)", n);
  EXPECT(session_recv_ptr(now) == 0 && !session_halted(now), "pointer kept, no halt");
  EXPECT(session_payload(0, 0x18, pay, 12, 0, kinds, &at) == 2 && kinds[0] == 0 && kinds[1] == 7 &&
             session_recv_ptr(now) == 12,
         "the copy in order and committed");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* an EvMalformed of the response stream and a bad verdict event in one cycle: the first is sent and the other
   counted in CNT_EVENT_DROPS, and a gap event wins over the first */
static void test_event_order(void)
{
  long long beats[16], cyc;
  long long drops;
  int count, malformed = 0, gaps = 0, others = 0;
  setup_engine();
  run(50);
  drops = lpt_model_session_counter(now, PORT_EVENT_DROPS);
  front_decoder_event(2, now + 20, EV_BAD_VERDICT, 0x1);
  front_decoder_event(2, now + 20, EV_MALFORMED, 0x30 | 5ull << 24);
  front_decoder_event(2, now + 30, EV_MALFORMED, 0x40 | 6ull << 24);
  front_decoder_event(2, now + 30, EV_SEQ_GAP, 0x2);
  run(60);
  while (lpt_model_next_event(now, beats, &count, &cyc)) {
    int code = (int)(beats[0] >> 16 & 0xFF);
    if (code == EV_MALFORMED && (beats[2] & 0xFF) == 0x30)
      malformed++;
    else if (code == EV_SEQ_GAP && (beats[2] & 0xFF) == 0x2)
      gaps++;
    else if (code == EV_MALFORMED || code == EV_BAD_VERDICT)
      others++;
  }
  EXPECT(malformed == 1 && gaps == 1 && others == 0, "malformed sent over a bad verdict, gap over malformed (%d, %d, %d)",
         malformed, gaps, others);
  EXPECT(lpt_model_session_counter(now, PORT_EVENT_DROPS) == drops + 2, "two events dropped");
}


/* feed lines A and B on port 0 (udp ports 5000 and 5001) and port 2 (6000 and 6001), channel 0 */
static void lines_setup(int window)
{
  setup_engine();
  M->rec_log_on = 1;
  host(A(PARSER, 0, GROUP1_ADDR_LO), (uint32_t)cash_mac);
  host(A(PARSER, 0, GROUP1_ADDR_HI), (uint32_t)(cash_mac >> 32));
  host(A(PARSER, 0, GROUP1_MATCH), 5001u | 0u << 16 | 1u << 20 | 1u << 31);
  host(A(PARSER, 2, GROUP1_ADDR_LO), (uint32_t)fut_mac);
  host(A(PARSER, 2, GROUP1_ADDR_HI), (uint32_t)(fut_mac >> 32));
  host(A(PARSER, 2, GROUP1_MATCH), 6001u | 0u << 16 | 1u << 20 | 1u << 31);
  host(A(DECODER, 0, FILL_WINDOW), (uint32_t)window);
  host(A(DECODER, 2, FILL_WINDOW), (uint32_t)window);
  run(20);
}

/* queue one cash packet of line `line` on port 0, a bad fcs if asked, and return its start block */
static int64_t send_line(int line, uint64_t seq, int count, const msg_t *msgs, int n, int bad_fcs)
{
  frame_t f;
  uint8_t pay[1500];
  int len = 10;
  int64_t s;
  le(pay, seq, 8);
  le(pay + 8, (uint64_t)count, 2);
  for (int i = 0; i < n; i++) {
    memset(pay + len, 0x33, (size_t)msgs[i].len);
    le(pay + len, (uint64_t)msgs[i].len, 2);
    pay[len + 2] = (uint8_t)msgs[i].type;
    if (msgs[i].type == 0x10) {
      le(pay + len + 4, 1001, 4);
      le(pay + len + 8, (uint32_t)msgs[i].price, 4);
    }
    len += msgs[i].len;
  }
  udp_frame(&f, cash_mac, 5000 + line, pay, len);
  if (bad_fcs)
    f.b[f.n - 1] ^= 0x01;
  s = now + stream_len[0];
  queue_frame(0, &f);
  return s;
}

/* decoder events of a port in arrival order */
typedef struct {
  int code;
  uint64_t data;
  long long cycle;
} decoder_event_t;

static int decoder_events(int p, decoder_event_t *out, int max)
{
  long long beats[16], cyc;
  int count, n = 0;
  while (lpt_model_next_event(now, beats, &count, &cyc)) {
    if ((beats[0] >> 8 & 0xF) != EV_SRC_DECODER + p || n == max)
      continue;
    out[n].code = (int)(beats[0] >> 16 & 0xFF);
    out[n].data = (uint64_t)beats[2];
    out[n].cycle = cyc;
    n++;
  }
  return n;
}

/* decoder cycle of the beat holding payload byte j of a packet started at s */
static int64_t dec_cycle(int64_t s, int j)
{
  return pay_block(s, j) + 4;
}

#define FS(x, which) lpt_model_fill_state((x), 0, 0, (which))
#define LC(x, line, id) lpt_model_line_counter((x), 0, (line), (id))

/* open, fill with skipped, fill and live messages, shrink from below, close filled, the rule for packets skipped
   whole, and the window write */
static void test_fill_range(void)
{
  msg_t m[4] = {{12, 0x10, 0}, {12, 0x10, 0}, {12, 0x10, 0}, {12, 0x10, 0}};
  decoder_event_t ev[16];
  int n, base, fault_count;
  int64_t s, h, e;

  lines_setup(1000);
  n = decoder_events(0, ev, 16);

  /* in order on line A: expected 1, two live records */
  m[0].price = 11;
  m[1].price = 12;
  base = M->rec_log_len;
  send_line(0, 1, 2, m, 2, 0);
  run(80);
  EXPECT(M->rec_log_len == base + 2 && !M->rec_log[base].fill && M->rec_log[base].seq == 1 &&
             M->rec_log[base + 1].seq == 2 && M->rec_log[base].line == 0 && M->rec_log[base].load_count == 1,
         "live records carry line A, numbers 1 and 2 and load count 1");

  /* line A jumps to 6: range [3, 5] opens in h + 3, every message live */
  m[0].price = 16;
  m[1].price = 17;
  base = M->rec_log_len;
  s = send_line(0, 6, 2, m, 2, 0);
  h = dec_cycle(s, 9);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && ev[0].cycle == h + 3 && (ev[0].data & 0xF) == 0 &&
             (ev[0].data >> 8) == 3,
         "EvRangeOpen with gap length 3 and line A in h + 3 (%d events, code %02x, cycle %lld, want %lld)", n,
         n ? ev[0].code : 0, n ? ev[0].cycle : 0, (long long)(h + 3));
  EXPECT(M->rec_log_len == base + 2 && !M->rec_log[base].fill && M->rec_log[base + 1].seq == 7,
         "the opening packet decodes live");
  EXPECT(!FS(h + 2, LPT_FILL_OPEN) && FS(h + 3, LPT_FILL_OPEN) && FS(h + 3, LPT_FILL_LOW) == 3 &&
             FS(h + 3, LPT_FILL_HIGH) == 5 && FS(h + 3, LPT_FILL_LENGTH) == 3 && FS(h + 3, LPT_FILL_LINE) == 0 &&
             FS(h + 3, LPT_FILL_DEADLINE) == 1000 && FS(h + 4, LPT_FILL_DEADLINE) == 999,
         "fill state from h + 3");
  EXPECT(FS(now, LPT_FILL_BLOCKED) && back_index_blocked(0) && !lpt_model_fault(now, 0, 0),
         "an open range blocks index 0 without a fault");
  EXPECT(LC(h + 2, 0, 2) == 0 && LC(h + 3, 0, 2) == 1 && LC(now, 1, 2) == 0, "CNT_OPENED_A from h + 3");
  EXPECT(M->port[0].chan[0].speculative == 8, "expected number 8 after the open");
  fault_count = lpt_model_fault_count(now, 0, 0);

  /* line B from 2 with three messages: 2 skipped, 3 and 4 fill, lo moves to 5 */
  m[0].price = 22;
  m[1].price = 23;
  m[2].price = 24;
  base = M->rec_log_len;
  send_line(1, 2, 3, m, 3, 0);
  run(80);
  EXPECT(M->rec_log_len == base + 2 && M->rec_log[base].fill && M->rec_log[base].seq == 3 &&
             M->rec_log[base].price == 23 && M->rec_log[base + 1].fill && M->rec_log[base + 1].seq == 4 &&
             M->rec_log[base].line == 1,
         "messages 3 and 4 fill, message 2 is skipped");
  EXPECT(FS(now, LPT_FILL_OPEN) && FS(now, LPT_FILL_LOW) == 5 && FS(now, LPT_FILL_LENGTH) == 1,
         "the range shrinks from below to [5, 5]");
  EXPECT(LC(now, 1, 3) == 2 && LC(now, 1, 0) == 1 && LC(now, 0, 0) == 2, "CNT_FILLS_B and CNT_DELIVERED");
  EXPECT(M->price[0][0] == 17 && lpt_model_fill_counter(now, 2) == 2 && lpt_model_fill_counter(now, 0) == 0,
         "fills 3 and 4 are older than the row's number 7 and are refused");

  /* line B from 5 with four messages: 5 fills, 6 and 7 skipped, 8 live, and the range closes filled */
  m[0].price = 25;
  m[1].price = 26;
  m[2].price = 27;
  m[3].price = 28;
  base = M->rec_log_len;
  s = send_line(1, 5, 4, m, 4, 0);
  e = dec_cycle(s, 10 + 48 - 1);
  run(80);
  EXPECT(M->rec_log_len == base + 2 && M->rec_log[base].fill && M->rec_log[base].seq == 5 &&
             !M->rec_log[base + 1].fill && M->rec_log[base + 1].seq == 8 && M->rec_log[base + 1].price == 28,
         "one packet with skipped, fill and live messages");
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_FILLED && ev[0].cycle == e + 5 && (ev[0].data >> 8) == 1,
         "EvRangeFilled of line B in e + 5 (%d events, cycle %lld, want %lld)", n, n ? ev[0].cycle : 0,
         (long long)(e + 5));
  EXPECT(FS(e + 4, LPT_FILL_OPEN) && !FS(e + 5, LPT_FILL_OPEN) && !FS(now, LPT_FILL_BLOCKED) && !back_index_blocked(0),
         "the block lifts in e + 5");
  EXPECT(M->price[0][0] == 28 && M->port[0].chan[0].speculative == 9, "the live message writes, expected 9");
  EXPECT(lpt_model_fault_count(now, 0, 0) == fault_count, "a filled range gives no fault");

  /* skipped whole with a bad fcs while the window is 1000: counted only */
  send_line(0, 3, 2, m, 2, 1);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 0 && !lpt_model_fault(now, 0, 0) && lpt_model_fault_count(now, 0, 0) == fault_count,
         "a bad verdict on a packet skipped whole sets no fault and logs nothing");
  EXPECT(LC(now, 0, 1) == 1 && LC(now, 0, 4) == 1, "CNT_SKIPPED_A and CNT_SKIPPED_BAD_A");

  /* the same with a window of 0: the release behaviour */
  host(A(DECODER, 0, FILL_WINDOW), 0);
  run(10);
  send_line(0, 3, 2, m, 2, 1);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_BAD_VERDICT && lpt_model_fault(now, 0, 0), "window 0: bad verdict faults");
  EXPECT(LC(now, 0, 1) == 2 && LC(now, 0, 4) == 1, "still skipped whole, not counted as a skipped bad verdict");
  clear_faults(0);
  run(10);

  /* an open range keeps filling after a write of 0, and then no range opens */
  host(A(DECODER, 0, FILL_WINDOW), 1000);
  run(10);
  m[0].type = 0x99;
  m[0].len = 16;
  s = send_line(0, 11, 1, m, 1, 0);
  run(80);
  h = dec_cycle(s, 9);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && FS(now, LPT_FILL_OPEN) && FS(now, LPT_FILL_LOW) == 9 &&
             FS(now, LPT_FILL_HIGH) == 10,
         "range [9, 10]");
  host(A(DECODER, 0, FILL_WINDOW), 0);
  run(10);
  EXPECT(FS(now, LPT_FILL_DEADLINE) == h + 3 + 1000 - now, "the range keeps its deadline after a write of 0");
  m[0].type = 0x10;
  m[0].len = 12;
  m[1].type = 0x10;
  m[1].len = 12;
  send_line(1, 9, 2, m, 2, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_FILLED && !FS(now, LPT_FILL_OPEN), "filled after the window write");
  s = send_line(0, 20, 1, m, 1, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_SEQ_GAP && !FS(now, LPT_FILL_OPEN) && lpt_model_fault(now, 0, 0),
         "window 0: a gap faults as in the release");
  clear_faults(0);
  run(10);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* open a range [e, e + 1] on line A with one type miss, and return the start block */
static int64_t open_two(uint64_t e)
{
  msg_t miss = {16, 0x99, 0};
  return send_line(0, e + 2, 1, &miss, 1, 0);
}

static int range_fault_cause(const decoder_event_t *ev, int n, int *index)
{
  for (int i = 0; i < n; i++)
    if (ev[i].code == EV_RANGE_FAULT) {
      *index = i;
      return (int)(ev[i].data >> 8 & 0xF);
    }
  return 0;
}

/* range faults of causes 1 to 8, each with the fault, the event and the range closed */
static void test_fill_faults(void)
{
  msg_t m[2] = {{12, 0x10, 40}, {5, 0x10, 0}};
  decoder_event_t ev[16];
  int n, i = 0, count;
  uint64_t e = 1;
  int64_t s, h, o;

  lines_setup(1000);
  decoder_events(0, ev, 16);

  /* cause 4: a gap above 65,535 opens nothing */
  count = lpt_model_fault_count(now, 0, 0);
  s = send_line(0, e + 70000, 1, m, 1, 0);
  h = dec_cycle(s, 9);
  run(80);
  e += 70001;
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && range_fault_cause(ev, n, &i) == 4 && ev[i].cycle == h + 3 && (ev[i].data >> 12 & 1) == 0 &&
             (ev[i].data >> 16) == 0,
         "cause 4 in h + 3 with length 0");
  EXPECT(lpt_model_fault(now, 0, 0) && !FS(now, LPT_FILL_OPEN) && lpt_model_fault_count(now, 0, 0) == count + 1,
         "cause 4 faults without a range");
  clear_faults(0);
  run(10);

  /* cause 2: a second gap */
  open_two(e);
  run(80);
  e += 3;
  s = send_line(0, e + 2, 1, m, 1, 0);
  h = dec_cycle(s, 9);
  run(80);
  e += 3;
  n = decoder_events(0, ev, 16);
  EXPECT(n == 2 && range_fault_cause(ev, n, &i) == 2 && ev[i].cycle == h + 3 && (ev[i].data >> 16) == 2 &&
             (ev[i].data >> 12 & 1) == 0,
         "cause 2 in h + 3 with the unfilled length 2");
  EXPECT(lpt_model_fault(now, 0, 0) && !FS(h + 3, LPT_FILL_OPEN) && FS(h + 2, LPT_FILL_OPEN), "cause 2 closes");
  clear_faults(0);
  run(10);

  /* cause 3: line B brings a number above lo */
  open_two(e);
  run(80);
  s = send_line(1, e + 1, 1, m, 1, 0);
  h = dec_cycle(s, 9);
  run(80);
  e += 3;
  n = decoder_events(0, ev, 16);
  EXPECT(n == 2 && range_fault_cause(ev, n, &i) == 3 && ev[i].cycle == h + 3 && (ev[i].data >> 16) == 2 &&
             (ev[i].data >> 12 & 1) == 0,
         "cause 3 in h + 3 with the range's line A");
  EXPECT(lpt_model_fault(now, 0, 0) && !FS(now, LPT_FILL_OPEN), "cause 3 closes");
  clear_faults(0);
  run(10);

  /* cause 6: a bad verdict on an in-order packet */
  open_two(e);
  run(80);
  e += 3;
  send_line(0, e, 1, m, 1, 1);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 2 && range_fault_cause(ev, n, &i) == 6 && (ev[i].data >> 16) == 2, "cause 6 in place of EvBadVerdict");
  EXPECT(lpt_model_fault(now, 0, 0) && !FS(now, LPT_FILL_OPEN), "cause 6 closes");
  clear_faults(0);
  run(10);

  /* cause 7: a malformed packet (message 1 of length 5), then its own bad verdict as in the release */
  open_two(e);
  run(80);
  e += 3;
  send_line(0, e, 2, m, 2, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 3 && range_fault_cause(ev, n, &i) == 7 && i == 1 && ev[2].code == EV_BAD_VERDICT,
         "cause 7 in place of EvMalformed, then EvBadVerdict (%d events)", n);
  EXPECT(lpt_model_fault(now, 0, 0) && !FS(now, LPT_FILL_OPEN), "cause 7 closes");
  clear_faults(0);
  run(10);

  /* cause 5: a sequence load of the channel, which also counts a load */
  EXPECT(FS(now, LPT_FILL_LOAD_COUNT) == 1, "one load by the setup");
  open_two(e);
  run(80);
  host(A(DECODER, 0, SEQ_LOAD_LO), 500);
  host(A(DECODER, 0, SEQ_CMD), 0);
  run(20);
  e = 500;
  n = decoder_events(0, ev, 16);
  EXPECT(n == 2 && range_fault_cause(ev, n, &i) == 5 && (ev[i].data >> 4 & 0xF) == 0 && (ev[i].data >> 16) == 2,
         "cause 5 with frame ID 0");
  EXPECT(lpt_model_fault(now, 0, 0) && !FS(now, LPT_FILL_OPEN) && FS(now, LPT_FILL_LOAD_COUNT) == 2,
         "cause 5 closes and the load count is 2");
  clear_faults(0);
  run(10);

  /* cause 1: a window of 50 passes */
  host(A(DECODER, 0, FILL_WINDOW), 50);
  run(10);
  s = open_two(e);
  o = dec_cycle(s, 9) + 3;
  count = lpt_model_fault_count(now, 0, 0);
  run(120);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 2 && range_fault_cause(ev, n, &i) == 1 && ev[i].cycle == o + 50 && (ev[i].data >> 4 & 0xF) == 0 &&
             (ev[i].data >> 16) == 2,
         "cause 1 in o + W with frame ID 0 (cycle %lld, want %lld)", n ? ev[i].cycle : 0, (long long)(o + 50));
  EXPECT(FS(o, LPT_FILL_DEADLINE) == 50 && FS(o + 49, LPT_FILL_DEADLINE) == 1 && FS(o + 49, LPT_FILL_OPEN) &&
             !FS(o + 50, LPT_FILL_OPEN),
         "deadline counts from W to 1");
  EXPECT(lpt_model_fault(now, 0, 0) && lpt_model_fault_count(now, 0, 0) == count + 1, "cause 1 is a fault event");
  clear_faults(0);
  run(10);

  /* cause 8: link loss closes the range with no decoder event */
  e += 3;
  host(A(DECODER, 0, FILL_WINDOW), 1000);
  run(10);
  open_two(e);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && FS(now, LPT_FILL_OPEN), "range open before the outage");
  for (int k = 0; k < 40; k++) {
    stream[0][stream_len[0]].sh = 3;
    stream[0][stream_len[0]].payload = 0x1E;
    stream[0][stream_len[0]++].gap_after = 0;
  }
  run(200);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 0 && !FS(now, LPT_FILL_OPEN) && lpt_model_fault(now, 0, 0), "link loss closes without an event");
  clear_faults(0);
  run(10);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* price row numbers: host writes with a number, refused and applied fills, and fills that start no decision */
static void test_fill_rows(void)
{
  msg_t m[1] = {{12, 0x10, 11}};
  msg_t miss = {16, 0x99, 0};
  unsigned char order[LPT_MODEL_FRAME_MAX];
  int length, pad, inverted;
  int64_t tx, t;

  lines_setup(1000);
  send_line(0, 1, 1, m, 1, 0);
  run(80);
  EXPECT(lpt_model_price_row(now, 0, 0, 1) == 1 && lpt_model_price_row(now, 0, 0, 2) == 1, "live write of 1");

  /* a host price write stores its number and load count */
  host(A(ESTIMATOR, 0, STG_SEQ_LO), 1000);
  host(A(ESTIMATOR, 0, STG_SEQ_HI), 0);
  host(A(ESTIMATOR, 0, STG_LOAD_COUNT), 1);
  host(A(ESTIMATOR, 0, STG_VALUE), 50);
  host(A(ESTIMATOR, 0, CMD_PRICE), 0);
  run(20);
  EXPECT(M->price[0][0] == 50 && lpt_model_price_row(now, 0, 0, 1) == 1000, "host write of 1000");

  /* range [2, 3], then a fill of 2 older than 1000 is refused */
  send_line(0, 4, 1, &miss, 1, 0);
  run(80);
  m[0].price = 33;
  send_line(1, 2, 1, m, 1, 0);
  run(80);
  EXPECT(M->price[0][0] == 50 && lpt_model_fill_counter(now, 2) == 1 && lpt_model_price_row(now, 0, 0, 1) == 1000,
         "an older fill changes nothing");

  /* a host write and a weight write of the same row after the refused fill */
  host(A(ESTIMATOR, 0, STG_SEQ_LO), 1001);
  host(A(ESTIMATOR, 0, STG_VALUE), 60);
  host(A(ESTIMATOR, 0, CMD_PRICE), 0);
  host(A(ESTIMATOR, 0, STG_VALUE), 0x20000);
  host(A(ESTIMATOR, 0, CMD_WEIGHT), 0);
  run(30);
  EXPECT(M->acc[0][0] == (i128)60 * 0x20000, "accumulator is 60 times weight 2.0");

  /* fill of 3 closes the range, a load makes the count 2, and a fill of 5 with count 2 is applied */
  m[0].price = 34;
  send_line(1, 3, 1, m, 1, 0);
  run(80);
  EXPECT(!FS(now, LPT_FILL_OPEN) && M->price[0][0] == 60, "refused fill of 3 still closes the range");
  host(A(DECODER, 0, SEQ_LOAD_LO), 5);
  host(A(DECODER, 0, SEQ_CMD), 0);
  run(20);
  EXPECT(!lpt_model_fault(now, 0, 0) && FS(now, LPT_FILL_LOAD_COUNT) == 2, "a load without a range, count 2");
  send_line(0, 8, 1, &miss, 1, 0);
  run(80);
  m[0].price = 35;
  send_line(1, 5, 1, m, 1, 0);
  run(80);
  EXPECT(M->price[0][0] == 35 && lpt_model_price_row(now, 0, 0, 1) == 5 && lpt_model_price_row(now, 0, 0, 2) == 2 &&
             lpt_model_fill_counter(now, 0) == 1,
         "a fill with another load count is applied");
  EXPECT(M->acc[0][0] == (i128)35 * 0x20000, "the applied fill moves the accumulator");

  /* a fill of 6 at 200 would fire if live, but starts no decision */
  m[0].price = 200;
  send_line(1, 6, 1, m, 1, 0);
  run(80);
  EXPECT(M->price[0][0] == 200 && lpt_model_fill_counter(now, 0) == 2, "fill of 6 applied");
  EXPECT(!take_order(&tx, &pad, &inverted, order, &length), "a fill starts no decision");
  EXPECT(lpt_model_fill_counter(now, 4) == 3, "UPDATES0 counts two applied fills and the live record");

  /* range [7, 7] closes after the fill of 7, and the next live record fires on a fair value of 2 x 201 */
  send_line(1, 7, 1, m, 1, 0);
  run(80);
  EXPECT(!FS(now, LPT_FILL_OPEN) && !back_index_blocked(0), "range closed");
  m[0].price = 201;
  t = dec_cycle(send_line(0, 9, 1, m, 1, 0), 21) - 4;
  run(80);
  EXPECT(take_order(&tx, &pad, &inverted, order, &length) && tx == t + LAT_TOTAL, "live record fires at t + 29");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* futures packet of a udp port on port 2 whose messages {type, side, price, size} are of contract 5001 */
static void send_fut_typed(int udp_port, uint64_t seq, int n, const int *type, const int *side, const int32_t *price,
                           const uint32_t *size, int bad_fcs)
{
  frame_t f;
  uint8_t pay[512];
  memset(pay, 0, sizeof pay);
  le(pay, seq, 8);
  le(pay + 8, (uint64_t)n, 2);
  for (int m = 0; m < n; m++) {
    uint8_t *msg = pay + 10 + 16 * m;
    le(msg, 16, 2);
    msg[2] = (uint8_t)type[m];
    msg[3] = (uint8_t)side[m];
    le(msg + 4, 5001, 4);
    le(msg + 8, (uint32_t)price[m], 4);
    le(msg + 12, size[m], 4);
  }
  udp_frame(&f, fut_mac, udp_port, pay, 10 + 16 * n);
  if (bad_fcs)
    f.b[f.n - 1] ^= 0x01;
  queue_frame(2, &f);
}

/* the same with every message of one type */
static void send_fut_line(int udp_port, uint64_t seq, int n, const int *side, const int32_t *price,
                          const uint32_t *size, int type, int bad_fcs)
{
  int types[31];
  for (int m = 0; m < n && m < 31; m++)
    types[m] = type;
  send_fut_typed(udp_port, seq, n, types, side, price, size, bad_fcs);
}

/* book sides: refused fill, a fault pulse of another channel forgets the side, then an older fill is applied */
static void test_fill_book(void)
{
  int side[1] = {0};
  int32_t price[1];
  uint32_t size[1];

  lines_setup(1000);
  host(A(PARSER, 2, GROUP2_ADDR_LO), (uint32_t)fut_mac);
  host(A(PARSER, 2, GROUP2_ADDR_HI), (uint32_t)(fut_mac >> 32));
  host(A(PARSER, 2, GROUP2_MATCH), 6002u | 1u << 16 | 1u << 31);
  host(A(DECODER, 2, MASK_0), 0x0101u);
  run(20);
  EXPECT(lpt_model_book_side(now, 0, 0, 2) == 1 && lpt_model_book_side(now, 0, 0, 4) == 1, "bid of 1 known");

  /* line A jumps from 3 to 5, range [3, 4], live bid 98 x 4 of 5 */
  price[0] = 98;
  size[0] = 4;
  send_fut_line(6000, 5, 1, side, price, size, 0x20, 0);
  run(80);
  EXPECT(M->book[0].bid_px == 98 && lpt_model_book_side(now, 0, 0, 2) == 5, "live bid of 5");

  /* fill bid of 3 is refused */
  price[0] = 97;
  size[0] = 1;
  send_fut_line(6001, 3, 1, side, price, size, 0x20, 0);
  run(80);
  EXPECT(M->book[0].bid_px == 98 && M->book[0].bid_sz == 4 && lpt_model_fill_counter(now, 7) == 1,
         "older fill refused by the bid side");

  /* a bad verdict on channel 1 pulses contract 0 and forgets both sides */
  send_fut_line(6002, 0, 1, side, price, size, 0x99, 1);
  run(80);
  EXPECT(lpt_model_fault(now, 2, 1) && M->book[0].bid_sz == 0 && lpt_model_book_side(now, 0, 0, 4) == 0,
         "fault pulse of channel 1 empties the book and forgets the bid");
  EXPECT(FS(now, LPT_FILL_OPEN) == 0 && lpt_model_fill_state(now, 2, 0, LPT_FILL_OPEN), "channel 0 range still open");

  /* fill bid of 4 is older than 5 but the side is forgotten */
  price[0] = 96;
  size[0] = 2;
  send_fut_line(6001, 4, 1, side, price, size, 0x20, 0);
  run(80);
  EXPECT(M->book[0].bid_px == 96 && M->book[0].bid_sz == 2 && lpt_model_book_side(now, 0, 0, 2) == 4 &&
             lpt_model_book_side(now, 0, 0, 4) == 1 && lpt_model_fill_counter(now, 6) == 1,
         "fill applied to a forgotten side");
  EXPECT(!lpt_model_fill_state(now, 2, 0, LPT_FILL_OPEN), "range of port 2 closed filled");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* sequence load of channel 0 on port p */
static void load_channel_of(int p, uint64_t value)
{
  host(A(DECODER, p, SEQ_LOAD_LO), (uint32_t)value);
  host(A(DECODER, p, SEQ_LOAD_HI), (uint32_t)(value >> 32));
  host(A(DECODER, p, SEQ_CMD), 0);
  run(20);
}

static void load_channel(uint64_t value)
{
  load_channel_of(0, value);
}

/* live records of one packet from record base on, numbered from s */
static int live_from(int base, int count, uint64_t s)
{
  if (M->rec_log_len != base + count)
    return 0;
  for (int i = 0; i < count; i++)
    if (M->rec_log[base + i].fill || M->rec_log[base + i].seq != s + (uint64_t)i)
      return 0;
  return 1;
}

/* in order across 2^64 with a window of 0: S + N carries and the channel expects the number after the packet */
static void test_seq_wrap_in_order(void)
{
  const uint64_t start = 0xFFFFFFFFFFFFFFFEull;
  msg_t m[3] = {{12, 0x10, 500}, {12, 0x10, 540}, {12, 0x10, 500}};
  decoder_event_t ev[16];
  int64_t dups;
  int base;

  lines_setup(0);
  decoder_events(0, ev, 16);
  load_channel(start);
  base = M->rec_log_len;
  send_line(0, start, 3, m, 3, 0);
  run(80);
  EXPECT(live_from(base, 3, start) && M->rec_log[base + 2].seq == 0, "records numbered 2^64 - 2, 2^64 - 1 and 0");
  EXPECT(M->port[0].chan[0].speculative == 1 && lpt_model_fill_state(now, 0, 0, LPT_FILL_SPECULATIVE) == 1,
         "expected 1 after the wrap (%llu)", (unsigned long long)M->port[0].chan[0].speculative);

  dups = M->port[0].count_dups;
  for (uint64_t s = 1; s <= 10; s += 3) {
    base = M->rec_log_len;
    send_line(0, s, 3, m, 3, 0);
    run(80);
    EXPECT(live_from(base, 3, s) && M->port[0].chan[0].speculative == s + 3,
           "packet %llu in order (%d records, speculative copy %llu)", (unsigned long long)s, M->rec_log_len - base,
           (unsigned long long)M->port[0].chan[0].speculative);
  }
  EXPECT(M->port[0].count_dups == dups && decoder_events(0, ev, 16) == 0 && !lpt_model_fault(now, 0, 0),
         "no duplicate, no event and no fault");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a fill whose capture passes 2^64 - 1: lo wraps to 2 and passes hi, so the range closes filled */
static void test_seq_wrap_fill(void)
{
  const uint64_t v = 0xFFFFFFFFFFFFFFF4ull;
  msg_t m[12];
  decoder_event_t ev[16];
  int64_t s, e;
  int64_t dups;
  int base, n, faults;

  for (int i = 0; i < 12; i++)
    m[i] = (msg_t){12, 0x10, 500 + i};
  lines_setup(5000);
  decoder_events(0, ev, 16);
  load_channel(v);
  faults = lpt_model_fault_count(now, 0, 0);
  send_line(0, v, 2, m, 2, 0);
  run(80);
  send_line(0, v + 4, 3, m, 3, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && (uint64_t)FS(now, LPT_FILL_LOW) == v + 2 &&
             (uint64_t)FS(now, LPT_FILL_HIGH) == v + 3 && M->port[0].chan[0].speculative == v + 7,
         "range [V + 2, V + 3] opens on line A and the channel expects V + 7");

  /* line B from V + 2: two fills, three skipped, seven live up to number 1 */
  base = M->rec_log_len;
  s = send_line(1, v + 2, 12, m, 12, 0);
  e = dec_cycle(s, 10 + 12 * 12 - 1);
  run(120);
  EXPECT(M->rec_log_len == base + 9 && M->rec_log[base].fill && M->rec_log[base].seq == v + 2 &&
             M->rec_log[base + 1].fill && M->rec_log[base + 1].seq == v + 3 && live_from(base + 2, 7, v + 7) &&
             M->rec_log[base + 8].seq == 1,
         "fills of V + 2 and V + 3, then live V + 7 to 1 (%d records)", M->rec_log_len - base);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_FILLED && ev[0].cycle == e + 5,
         "EvRangeFilled in e + 5 (%d events, code %02x, cycle %lld, want %lld)", n, n ? ev[0].code : 0,
         n ? ev[0].cycle : 0, (long long)(e + 5));
  EXPECT(FS(e + 4, LPT_FILL_OPEN) && !FS(e + 5, LPT_FILL_OPEN) && FS(now, LPT_FILL_LOW) == 2 &&
             M->port[0].chan[0].speculative == 2 && lpt_model_fault_count(now, 0, 0) == faults,
         "closed filled with lo 2, expected 2 and no fault (lo %lld)", FS(now, LPT_FILL_LOW));

  dups = M->port[0].count_dups;
  base = M->rec_log_len;
  send_line(0, 2, 3, m, 3, 0);
  run(80);
  EXPECT(live_from(base, 3, 2) && M->port[0].chan[0].speculative == 5 && M->port[0].count_dups == dups &&
             decoder_events(0, ev, 16) == 0 && !lpt_model_fault(now, 0, 0),
         "the packet from 2 is in order");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a gap across 2^64 - 1 with a window of 0: the packet from 1 lies three after 2^64 - 2 */
static void test_seq_wrap_gap(void)
{
  const uint64_t start = 0xFFFFFFFFFFFFFFFEull;
  msg_t m[3] = {{12, 0x10, 500}, {12, 0x10, 510}, {12, 0x10, 520}};
  decoder_event_t ev[16];
  int64_t dups, gaps;
  int base, n;

  lines_setup(0);
  load_channel(start);
  decoder_events(0, ev, 16);
  dups = M->port[0].count_dups;
  gaps = M->port[0].count_gaps;
  EXPECT(!lpt_model_fault(now, 0, 0), "channel healthy after the load");

  base = M->rec_log_len;
  send_line(0, 1, 3, m, 3, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(live_from(base, 3, 1), "messages 1 to 3 decoded live (%d records)", M->rec_log_len - base);
  EXPECT(M->port[0].count_gaps == gaps + 1 && M->port[0].count_dups == dups, "a gap, no duplicate");
  EXPECT(n == 1 && ev[0].code == EV_SEQ_GAP && (ev[0].data >> 8) == 1 && lpt_model_fault(now, 0, 0),
         "EvSeqGap of S = 1 and the fault (%d events, code %02x)", n, n ? ev[0].code : 0);
  EXPECT(M->port[0].chan[0].speculative == 4 && FS(now, LPT_FILL_SPECULATIVE) == 4, "expected 4 (%llu)",
         (unsigned long long)M->port[0].chan[0].speculative);

  for (uint64_t s = 4; s <= 7; s += 3) {
    base = M->rec_log_len;
    send_line(0, s, 3, m, 3, 0);
    run(80);
    EXPECT(live_from(base, 3, s) && M->port[0].chan[0].speculative == s + 3,
           "packet %llu in order (%d records)", (unsigned long long)s, M->rec_log_len - base);
  }
  EXPECT(M->port[0].count_dups == dups && M->port[0].count_gaps == gaps + 1 && decoder_events(0, ev, 16) == 0,
         "no duplicate and no further gap");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* line B's copy of the packet that passes 2^64 - 1 lies wholly before E = 1 and is a duplicate */
static void test_seq_wrap_copy(void)
{
  const uint64_t start = 0xFFFFFFFFFFFFFFFEull;
  msg_t m[3] = {{12, 0x10, 500}, {12, 0x10, 510}, {12, 0x10, 520}};
  decoder_event_t ev[16];
  int64_t dups, gaps, skipped;
  int base;

  lines_setup(5000);
  load_channel(start);
  decoder_events(0, ev, 16);
  dups = M->port[0].count_dups;
  gaps = M->port[0].count_gaps;
  skipped = LC(now, 1, 1);

  base = M->rec_log_len;
  send_line(0, start, 3, m, 3, 0);
  run(80);
  EXPECT(live_from(base, 3, start) && M->port[0].chan[0].speculative == 1, "line A from 2^64 - 2, expected 1");
  send_line(1, start, 3, m, 3, 0);
  run(80);
  EXPECT(M->rec_log_len == base + 3 && M->port[0].count_dups == dups + 1 && LC(now, 1, 1) == skipped + 1 &&
             M->port[0].chan[0].speculative == 1,
         "line B's copy skipped as a duplicate (%d records, %lld duplicates)", M->rec_log_len - base,
         (long long)(M->port[0].count_dups - dups));

  base = M->rec_log_len;
  send_line(0, 1, 3, m, 3, 0);
  run(80);
  send_line(1, 1, 3, m, 3, 0);
  run(80);
  EXPECT(live_from(base, 3, 1) && M->port[0].count_dups == dups + 2 && M->port[0].chan[0].speculative == 4,
         "the packet from 1 once live and once skipped (%d records)", M->rec_log_len - base);
  EXPECT(M->port[0].count_gaps == gaps && decoder_events(0, ev, 16) == 0 && !lpt_model_fault(now, 0, 0) &&
             !FS(now, LPT_FILL_OPEN),
         "no gap, no event, no fault and no range");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a range opened below 2^64 - 1 is filled by line B after line A has carried E on to 3 */
static void test_seq_wrap_range(void)
{
  const uint64_t v = 0xFFFFFFFFFFFFFFF4ull;
  msg_t m[8];
  decoder_event_t ev[16];
  int64_t dups, gaps;
  int base, n, faults;

  for (int i = 0; i < 8; i++)
    m[i] = (msg_t){12, 0x10, 600 + i};
  lines_setup(5000);
  load_channel(v);
  decoder_events(0, ev, 16);
  faults = lpt_model_fault_count(now, 0, 0);
  send_line(0, v, 2, m, 2, 0);
  run(80);
  send_line(0, v + 4, 3, m, 3, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && (uint64_t)FS(now, LPT_FILL_LOW) == v + 2 &&
             (uint64_t)FS(now, LPT_FILL_HIGH) == v + 3 && M->port[0].chan[0].speculative == v + 7,
         "range [V + 2, V + 3] opens on line A and the channel expects V + 7");

  base = M->rec_log_len;
  send_line(0, v + 7, 8, m, 8, 0);
  run(100);
  EXPECT(live_from(base, 8, v + 7) && M->port[0].chan[0].speculative == 3 && FS(now, LPT_FILL_OPEN),
         "eight live messages up to 2, expected 3, range still open");

  gaps = M->port[0].count_gaps;
  base = M->rec_log_len;
  send_line(1, v + 2, 2, m, 2, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(M->rec_log_len == base + 2 && M->rec_log[base].fill && M->rec_log[base].seq == v + 2 &&
             M->rec_log[base + 1].fill && M->rec_log[base + 1].seq == v + 3,
         "fills of V + 2 and V + 3 (%d records)", M->rec_log_len - base);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_FILLED && !FS(now, LPT_FILL_OPEN),
         "range closes filled (%d events, code %02x)", n, n ? ev[0].code : 0);
  EXPECT(M->port[0].chan[0].speculative == 3 && FS(now, LPT_FILL_SPECULATIVE) == 3 &&
             lpt_model_fault_count(now, 0, 0) == faults && !lpt_model_fault(now, 0, 0) &&
             M->port[0].count_gaps == gaps,
         "no fault, no gap and the channel still expects 3 (%llu)",
         (unsigned long long)M->port[0].chan[0].speculative);

  dups = M->port[0].count_dups;
  base = M->rec_log_len;
  send_line(0, 3, 2, m, 2, 0);
  run(80);
  EXPECT(live_from(base, 2, 3) && M->port[0].count_dups == dups, "the packet from 3 is in order");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* fills numbered after 2^64 - 1 are newer than a price row and a book side that hold 2^64 - 4 */
static void test_seq_wrap_fill_newer(void)
{
  const uint64_t v = 0xFFFFFFFFFFFFFFFCull;
  msg_t cash[5] = {{12, 0x10, 70}, {16, 0x99, 0}, {16, 0x99, 0}, {16, 0x99, 0}, {16, 0x99, 0}};
  msg_t miss = {16, 0x99, 0};
  int types[5] = {0x20, 0x99, 0x99, 0x99, 0x99};
  int side[5] = {0, 0, 0, 0, 0};
  int32_t price[5] = {98, 0, 0, 0, 0};
  uint32_t size[5] = {4, 0, 0, 0, 0};
  long long applied[8];
  decoder_event_t ev[16];
  int n;

  lines_setup(100000);
  load_channel_of(0, v);
  load_channel_of(2, v);
  for (int i = 0; i < 8; i++)
    applied[i] = lpt_model_fill_counter(now, i);

  send_line(0, v, 5, cash, 5, 0);
  send_fut_typed(6000, v, 5, types, side, price, size, 0);
  run(80);
  EXPECT(M->price[0][0] == 70 && (uint64_t)lpt_model_price_row(now, 0, 0, 1) == v, "row of X holds V");
  EXPECT(M->book[0].bid_px == 98 && (uint64_t)lpt_model_book_side(now, 0, 0, 2) == v, "bid of k holds V");
  EXPECT(M->port[0].chan[0].speculative == 1 && M->port[2].chan[0].speculative == 1, "both channels expect 1");

  send_line(0, 3, 1, &miss, 1, 0);
  send_fut_typed(6000, 3, 1, types + 1, side, price, size, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && FS(now, LPT_FILL_LOW) == 1 && FS(now, LPT_FILL_HIGH) == 2 &&
             lpt_model_fill_state(now, 2, 0, LPT_FILL_OPEN),
         "ranges [1, 2] open on both ports (%d events)", n);

  cash[0].price = 75;
  cash[1] = miss;
  price[0] = 97;
  size[0] = 7;
  send_line(1, 1, 2, cash, 2, 0);
  send_fut_typed(6001, 1, 2, types, side, price, size, 0);
  run(80);
  EXPECT(M->price[0][0] == 75 && lpt_model_price_row(now, 0, 0, 1) == 1 &&
             lpt_model_fill_counter(now, 0) == applied[0] + 1 && lpt_model_fill_counter(now, 2) == applied[2],
         "the estimator applies the fill of 1 (price %d, FILLS_APPLIED0 +%lld, FILLS_REFUSED0 +%lld)",
         M->price[0][0], lpt_model_fill_counter(now, 0) - applied[0], lpt_model_fill_counter(now, 2) - applied[2]);
  EXPECT(M->book[0].bid_px == 97 && M->book[0].bid_sz == 7 && lpt_model_book_side(now, 0, 0, 2) == 1 &&
             lpt_model_fill_counter(now, 6) == applied[6] + 1 && lpt_model_fill_counter(now, 7) == applied[7],
         "the book applies the fill of 1 (bid %d x %u, FILLS_APPLIED +%lld, FILLS_REFUSED +%lld)",
         M->book[0].bid_px, M->book[0].bid_sz, lpt_model_fill_counter(now, 6) - applied[6],
         lpt_model_fill_counter(now, 7) - applied[7]);
  EXPECT(!FS(now, LPT_FILL_OPEN) && !lpt_model_fill_state(now, 2, 0, LPT_FILL_OPEN) && !lpt_model_fault(now, 0, 0) &&
             !lpt_model_fault(now, 2, 0),
         "both ranges closed filled without a fault");
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_FILLED, "EvRangeFilled on port 0 (%d events)", n);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* numbers exactly 2^63 apart: the packet is a gap, while one 2^63 - 1 before E is a duplicate */
static void test_seq_half_range(void)
{
  const uint64_t e = 5, half = 1ull << 63;
  msg_t m[2] = {{12, 0x10, 500}, {12, 0x10, 510}};
  decoder_event_t ev[16];
  int64_t dups, gaps;
  int base, n;

  lines_setup(0);
  load_channel(e);
  decoder_events(0, ev, 16);
  dups = M->port[0].count_dups;
  gaps = M->port[0].count_gaps;

  base = M->rec_log_len;
  send_line(0, e + half + 1, 2, m, 2, 0);
  run(80);
  EXPECT(M->rec_log_len == base && M->port[0].count_dups == dups + 1 && M->port[0].count_gaps == gaps &&
             M->port[0].chan[0].speculative == e && !lpt_model_fault(now, 0, 0),
         "S = E - (2^63 - 1) is a duplicate (%d records)", M->rec_log_len - base);

  base = M->rec_log_len;
  send_line(0, e + half, 2, m, 2, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(live_from(base, 2, e + half) && M->port[0].count_gaps == gaps + 1 && M->port[0].count_dups == dups + 1,
         "S = E + 2^63 is a gap and decoded live (%d records)", M->rec_log_len - base);
  EXPECT(n == 1 && ev[0].code == EV_SEQ_GAP && lpt_model_fault(now, 0, 0), "EvSeqGap and the fault (%d events)", n);

  /* S + N lies 2^63 - 2 before E, so E is the later of the two and stays */
  EXPECT(M->port[0].chan[0].speculative == e, "the channel still expects E (%llu)",
         (unsigned long long)M->port[0].chan[0].speculative);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* failover: session 0 on port 2 with responses, port 3's transmitter loaded, failover on, session 1 standby */
#define FO_CONTROL A(FAILOVER, 0, CONTROL)
#define FO_COMMAND A(FAILOVER, 0, COMMAND)

static void fo_setup(int enable, int standby)
{
  session_setup(1000);
  load_order_template(1);
  cash_seq = 1;
  if (enable)
    host(FO_CONTROL, 1);
  if (standby)
    host(FO_COMMAND, FO_STANDBY | 1u << 4);
  run(10);
}

/* a TIMEOUT write in this cycle whose expiry puts the session down in cycle d */
static void timeout_at(int session, int64_t d)
{
  EXPECT(d - now - 4 >= 1, "timeout too close (%lld)", (long long)(d - now - 4));
  lpt_model_host_write(now, A(SESSION, session, TIMEOUT), (int)(d - now - 4));
}

/* a command given in this cycle, deciding in m = now + 4 */
static int64_t fo_command_now(int op, int session)
{
  lpt_model_host_write(now, FO_COMMAND, op | session << 4);
  return now + 4;
}

/* a re-arming price, then the cycle of the price block of a buy at 120 */
static int64_t fo_trigger(void)
{
  int64_t t;
  send_cash(100, 0, 0, 0, NULL);
  cash_seq++;
  run(80);
  t = send_cash(120, 0, 0, 0, NULL);
  cash_seq++;
  return t;
}

/* a logged event with this code and source, the nth of them */
static int fo_find(int code, int source, int nth, uint64_t *data, int64_t *cycle)
{
  for (int i = 0; i < M->events_len; i++) {
    const report_t *r = &M->events[i];
    if ((int)(r->beats[0] >> 16 & 0xFF) != code || (int)(r->beats[0] >> 8 & 0x1F) != source)
      continue;
    if (nth-- > 0)
      continue;
    *data = r->beats[2];
    *cycle = r->cycle;
    return 1;
  }
  return 0;
}

/* order reports placed so far, the last one kept */
static int fo_last_report(long long *beats)
{
  long long b[16], cyc;
  int count, n = 0;
  memset(beats, 0, 16 * sizeof *beats);
  while (lpt_model_next_report(now, b, &count, &cyc)) {
    memcpy(beats, b, sizeof b);
    n++;
  }
  return n;
}

static int fo_next_tx(int port, int64_t *tx, int *inverted, unsigned char *frame, int *length)
{
  long long txc = -1;
  int pad, host_frame = 0;
  *inverted = 0;
  *length = 0;
  int got = lpt_model_next_tx(now, port, frame, length, &txc, &pad, inverted, &host_frame);
  *tx = txc;
  return got && !host_frame;
}

/* a receive timeout of the active session with a standby: the down cycle, the states, K = 2 and L on port 3 */
static void test_fo_timeout(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted;
  int64_t t, d, tx, at, end;
  uint64_t data;
  long long beats[16];

  fo_setup(1, 1);
  EXPECT(lpt_model_session_state(now, 0) == SESS_ACTIVE && lpt_model_session_state(now, 1) == SESS_STANDBY &&
             lpt_model_active_session(now) == 0,
         "session 0 active, session 1 standby");
  EXPECT(lpt_model_tx_line(now, 3) == 1, "port 3 idle");
  t = fo_trigger();
  /* the order is checked in d + 1 and passes in d + 2, the first pass that goes to the new session */
  d = t + 25;
  timeout_at(0, d);
  run(150);
  EXPECT(lpt_model_down_cycle(0, 0) == d, "down cycle r + T + 1 (%lld, want %lld)", lpt_model_down_cycle(0, 0),
         (long long)d);
  EXPECT(!lpt_model_session_value_of(d - 1, 0, 1) && lpt_model_session_value_of(d, 0, 1), "session halt from d");
  EXPECT(lpt_model_session_state(d, 0) == SESS_ACTIVE && lpt_model_session_state(d + 1, 0) == SESS_DOWN &&
             lpt_model_session_state(d + 1, 1) == SESS_ACTIVE,
         "states change at the edge that ends d");
  EXPECT(lpt_model_active_session(d) == 0 && lpt_model_active_session(d + 1) == 1, "fo_o.active from d + 1");
  EXPECT(lpt_model_fail_cause(d + 1, 0) == FAIL_TIMEOUT && (lpt_model_failover_status(d + 1) & 0x70F) == 0x508,
         "cause and STATUS (%x)", lpt_model_failover_status(d + 1));
  EXPECT(fo_next_tx(3, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL && !inverted,
         "order passing in d + 2 leaves port 3 at t + 29 (%lld, want %lld)", (long long)tx,
         (long long)(t + LAT_TOTAL));
  end = tx + 1 + length / 8;
  EXPECT(tx > 0 && tx <= now && lpt_model_tx_line(tx - 1, 3) == 1 && lpt_model_tx_line(tx, 3) == 0,
         "port 3 line busy from the start block");
  EXPECT(!fo_next_tx(2, &tx, &inverted, frame, &length), "nothing on port 2");
  EXPECT(lpt_model_entry_state(now, 0, 0) && lpt_model_entry_state(now, 0, 1) == 1, "entry of session 1");
  {
    long long cyc;
    int count;
    EXPECT(!lpt_model_next_report_of(now, 0, beats, &count, &cyc) &&
               lpt_model_next_report_of(now, 1, beats, &count, &cyc) && (beats[5] >> 48 & 3) == RESOLVE_NONE &&
               (beats[5] >> 50 & 1) == 1 && cyc == end,
           "report of session 1 from its own queue in e, resolve none");
    EXPECT(fo_last_report(beats) == 0, "a report taken by session is not given again");
  }
  EXPECT(fo_find(EV_SESSION_DOWN, EV_SRC_FAILOVER, 0, &data, &at) && at == d + 2 &&
             data == (0 | FAIL_TIMEOUT << 4 | SESS_ACTIVE << 8),
         "EvSessionDown in d + 2 (%lld, data %llx)", (long long)at, (unsigned long long)data);
  EXPECT(fo_find(EV_FAILOVER, EV_SRC_FAILOVER, 0, &data, &at) && at == d + 3 && data == (0 | 1 << 4),
         "EvFailover behind it in d + 3");
  EXPECT(fo_find(EV_SESSION_HALT, EV_SRC_SESSION, 0, &data, &at) && at == d && (data >> 36 & 0xF) == 8,
         "timer halt event of session 0 with cause 8");
  EXPECT(lpt_model_failover_counter(d, 0, 0) == 0 && lpt_model_failover_counter(d + 1, 0, 0) == 1 &&
             lpt_model_session_counter_of(d + 1, 0, LPT_MODEL_FO_COUNTER) == 1 &&
             lpt_model_failover_counter(d + 1, 0, 8) == 1,
         "FAILOVERS_0 and DOWN_0 count at the edge that ends d");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* the order checked in d passes in d + 1 and goes to the failed session, which purges it */
static void test_fo_k_boundary(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted;
  int64_t t, d, tx;
  long long beats[16];

  fo_setup(1, 1);
  t = fo_trigger();
  d = t + 26;
  timeout_at(0, d);
  run(150);
  EXPECT(!fo_next_tx(2, &tx, &inverted, frame, &length) && !fo_next_tx(3, &tx, &inverted, frame, &length),
         "the order passing in d + 1 never starts");
  EXPECT(fo_last_report(beats) == 1 && (beats[5] >> 48 & 3) == RESOLVE_PURGED && (beats[5] >> 50 & 1) == 0 &&
             (beats[3] & 0xFFFFFFFF) == 0 && (beats[5] & 0xFFFFFFFFFFFFll) == 0 && (beats[0] >> 24 & 0xFF) == 0,
         "purge report of session 0 without a stamp or pad");
  EXPECT(lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 1) == 1 && M->open_buy[0] == 0 &&
             !lpt_model_entry_state(now, 0, 0),
         "FAIL_PURGED_0 counts and the quantity is released");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* purge, poison and orphan by the cycle in which the start block is encoded, and by the first FCS block */
static void fo_resolve_case(int template_len)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length = 0, inverted, f;
  int64_t t, tx = 0, start, c, e;
  long long beats[16];
  uint64_t data;
  int64_t at;

  /* a run without failure gives the start and end cycles */
  fo_setup(1, 1);
  host(A(ORDER_TX, 0, TEMPLATE_LEN), (uint32_t)template_len);
  t = fo_trigger();
  run(150);
  EXPECT(fo_next_tx(2, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL && (length - template_len) % 8 == 4,
         "order on port 2 with its template");
  f = length;
  start = tx - 1;
  e = tx + 1 + f / 8;
  c = e - (f % 8 >= 4 ? 1 : 2);

  for (int k = 0; k < 5; k++) {
    int64_t d = k == 0 ? start - 1 : k == 1 ? start : k == 2 ? c : k == 3 ? c + 1 : e + 1;
    int want = k == 0 ? RESOLVE_PURGED : k <= 2 ? RESOLVE_POISONED : k == 3 ? RESOLVE_ORPHANED : RESOLVE_NONE;
    int sent;
    fo_setup(1, 1);
    host(A(ORDER_TX, 0, TEMPLATE_LEN), (uint32_t)template_len);
    t = fo_trigger();
    timeout_at(0, d + (t + LAT_TOTAL - 1 - start));
    d += t + LAT_TOTAL - 1 - start;
    run(200);
    sent = fo_next_tx(2, &tx, &inverted, frame, &length);
    EXPECT(fo_last_report(beats) == 1 && (int)(beats[5] >> 48 & 3) == want, "failure in %+lld of the start: resolve %d, want %d",
           (long long)(d - (tx - 1)), (int)(beats[5] >> 48 & 3), want);
    if (k == 0) {
      EXPECT(!sent, "purged order never starts");
    } else if (k <= 2) {
      EXPECT(sent && inverted && crc32_update(0xFFFFFFFFu, frame, (size_t)length) != 0xDEBB20E3u,
             "poisoned order sent in full with an inverted FCS (failure at %lld)", (long long)d);
      EXPECT(fo_find(EV_ORDER_POISONED, EV_SRC_ORDER_TX, 0, &data, &at) && (data >> 17 & 1) && at == e,
             "EvOrderPoisoned with bit 17 in e");
      EXPECT(lpt_model_session_counter_of(e - 1, 0, LPT_MODEL_FO_COUNTER + 2) == 0 &&
                 lpt_model_session_counter_of(e, 0, LPT_MODEL_FO_COUNTER + 2) == 1,
             "FAIL_POISONED counts at the edge that ends e - 1");
      EXPECT(M->open_buy[0] == 0 && !lpt_model_entry_state(now, 0, 0), "poisoned quantity released");
    } else {
      EXPECT(sent && !inverted && crc32_update(0xFFFFFFFFu, frame, (size_t)length) == 0xDEBB20E3u,
             "order with its good FCS before d is sent whole");
      EXPECT(lpt_model_entry_state(now, 0, 0) && lpt_model_entry_state(now, 0, 2) && M->open_buy[0] == 5,
             "entry stays open as an orphan with its quantity");
      EXPECT(lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 3) == 1, "ORPHANED_0 counts once");
    }
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* the first FCS byte in the Terminate block (template 74) and in the block before it (template 78) */
static void test_fo_resolve(void)
{
  fo_resolve_case(74);
  fo_resolve_case(78);
}

/* venue responses of a down session and to an orphan, host fill, host close and a host command naming no orphan */
static void test_fo_orphan(void)
{
  uint8_t msg[24];
  int kinds[2];
  int64_t t, d, first;
  uint64_t id;
  long long beats[16] = {0}, cyc;
  int count;

  fo_setup(1, 1);
  host(A(DECODER, 2, TMPL_KIND), KIND_FILL);
  host(A(DECODER, 2, TMPL_ORDER_ID), 4u | 1u << 31);
  host(A(DECODER, 2, TMPL_SIZE), 12u | 1u << 31);
  host(A(DECODER, 2, TMPL_PRICE), 16u | 1u << 31);
  host(A(DECODER, 2, TMPL_CMD), 2u);
  run(10);
  host(A(DECODER, 2, TYPE_2), 0x31u | 1u << 8);
  run(20);
  t = fo_trigger();
  run(150);
  id = M->entry_counter[0] << 6;
  d = now + 20;
  timeout_at(0, d);
  run(60);
  EXPECT(lpt_model_entry_state(now, 0, 2) && M->open_buy[0] == 5, "the sent order is an orphan");
  while (lpt_model_next_record(now, 0x03, beats, &count, &cyc))
    ;

  /* the venue's fill while session 0 is down: reported with not_applied, nothing applied */
  host(A(SESSION, 0, TIMEOUT), 0);
  host(A(SESSION, 0, CONTROL), 1u | 1u << 1);
  run(10);
  memset(msg, 0, sizeof msg);
  le(msg, 20, 2);
  msg[2] = 0x31;
  le(msg + 4, id, 8);
  le(msg + 12, 2, 4);
  le(msg + 16, 100, 4);
  EXPECT(session_payload(1000, 0x18, msg, 20, 0, kinds, &first) == 2 && kinds[1] == 7, "fill segment committed");
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 6 &&
             (beats[0] >> 21 & 1) && !(beats[0] >> 20 & 1),
         "fill of the orphan on the down session: outcome 6, not applied (%llx)", (unsigned long long)beats[0]);
  EXPECT(M->position[0] == 0 && M->open_buy[0] == 5, "nothing applied");

  /* standby again, the venue's fill is untagged and still not applied to the orphan */
  host(FO_COMMAND, FO_STANDBY | 0u << 4);
  run(10);
  EXPECT(lpt_model_session_state(now, 0) == SESS_STANDBY, "session 0 standby");
  EXPECT(session_payload(1020, 0x18, msg, 20, 0, kinds, &first) == 2, "second fill segment");
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 6 &&
             !(beats[0] >> 21 & 1),
         "fill of the orphan: outcome 6 without the tag");
  EXPECT(lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 4) == 2 && lpt_model_session_counter(now, 8) == 0,
         "both counted in NOT_APPLIED_0 and not in RESP_APPLIED");

  /* host fill of 2 at 101: position 2, open 3 */
  host(A(RISK, 0, HOST_ID_LO), (uint32_t)id);
  host(A(RISK, 0, HOST_ID_HI), (uint32_t)(id >> 32));
  host(A(RISK, 0, HOST_QTY), 2);
  host(A(RISK, 0, HOST_PRICE), 101);
  host(A(RISK, 0, HOST_FILL), 0);
  run(10);
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 7 &&
             (beats[0] >> 8 & 7) == KIND_FILL && (uint64_t)beats[1] == id && beats[2] == (101ll | 2ll << 32),
         "host fill record, outcome 7");
  EXPECT(M->position[0] == 2 && M->open_buy[0] == 3 && lpt_model_entry_state(now, 0, 2),
         "host fill moves 2 into the position and the entry stays an orphan");

  /* host close: the rest is released */
  host(A(RISK, 0, HOST_CLOSE), 0);
  run(10);
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 8 &&
             (beats[0] >> 8 & 7) == KIND_DONE && beats[2] == 0,
         "host close record, outcome 8");
  EXPECT(M->position[0] == 2 && M->open_buy[0] == 0 && !lpt_model_entry_state(now, 0, 0), "host close frees the entry");

  /* the same ID again names no orphan */
  host(A(RISK, 0, HOST_CLOSE), 0);
  run(10);
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 3,
         "host close of a free entry is unknown");
  EXPECT(lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 6) == 2 &&
             lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 7) == 1,
         "HOST_RESOLVED and HOST_UNKNOWN");
  (void)t;
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a fill in the segment whose FIN puts the session down is early and applied, a fill after the reopening is an
   orphan's, and at a second down cycle the orphan of the first carries no early mark */
static void test_fo_early(void)
{
  uint8_t msg[24];
  int kinds[2];
  int64_t first, d;
  uint64_t id;
  long long beats[16] = {0}, cyc;
  int count;
  uint32_t pointer;

  fo_setup(1, 1);
  host(A(DECODER, 2, TMPL_KIND), KIND_FILL);
  host(A(DECODER, 2, TMPL_ORDER_ID), 4u | 1u << 31);
  host(A(DECODER, 2, TMPL_SIZE), 12u | 1u << 31);
  host(A(DECODER, 2, TMPL_PRICE), 16u | 1u << 31);
  host(A(DECODER, 2, TMPL_CMD), 2u);
  run(10);
  host(A(DECODER, 2, TYPE_2), 0x31u | 1u << 8);
  run(20);
  fo_trigger();
  run(150);
  id = M->entry_counter[0] << 6;
  EXPECT(lpt_model_entry_state(now, 0, 0) && !lpt_model_entry_state(now, 0, 2) && M->open_buy[0] == 5,
         "the sent order is open and no orphan");
  while (lpt_model_next_record(now, 0x03, beats, &count, &cyc))
    ;

  /* fill of 2 with FIN: captured before the down cycle, judged after it */
  memset(msg, 0, sizeof msg);
  le(msg, 20, 2);
  msg[2] = 0x31;
  le(msg + 4, id, 8);
  le(msg + 12, 2, 4);
  le(msg + 16, 100, 4);
  EXPECT(session_payload(1000, 0x19, msg, 20, 0, kinds, &first) >= 1, "FIN segment");
  run(40);
  d = lpt_model_down_cycle(0, 0);
  EXPECT(d > 0 && lpt_model_fail_cause(d + 1, 0) == FAIL_CLOSE, "session 0 down by the close (%lld)", (long long)d);
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 0 &&
             !(beats[0] >> 21 & 1) && cyc >= d + 2,
         "early fill applied (%llx in cycle %lld, down %lld)", (unsigned long long)beats[0], cyc, (long long)d);
  EXPECT(M->position[0] == 2 && M->open_buy[0] == 3 && lpt_model_entry_state(now, 0, 2),
         "early fill moves 2 and the entry stays an orphan");
  EXPECT(lpt_model_session_counter(now, 8) == 1 && lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 4) == 0,
         "counted in RESP_APPLIED, not in NOT_APPLIED_0");
  EXPECT(lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 3) == 1, "ORPHANED_0 once");

  /* reopened as standby: a fill of the orphan is not early */
  pointer = (uint32_t)lpt_model_session_value_of(now, 0, 0);
  host(A(SESSION, 0, CONTROL), 1u | 1u << 1);
  host(FO_COMMAND, FO_STANDBY | 0u << 4);
  run(10);
  EXPECT(lpt_model_session_state(now, 0) == SESS_STANDBY, "session 0 standby");
  EXPECT(session_payload(pointer, 0x18, msg, 20, 0, kinds, &first) >= 1, "fill after the reopening");
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 6 &&
             !(beats[0] >> 21 & 1),
         "fill of the orphan after the reopening: outcome 6 (%llx)", (unsigned long long)beats[0]);
  EXPECT(M->position[0] == 2 && M->open_buy[0] == 3, "nothing applied");

  /* a second close: its fill is early, but the orphan of the first failure has no early mark */
  EXPECT(session_payload(pointer + 20, 0x19, msg, 20, 0, kinds, &first) >= 1, "second FIN segment");
  run(40);
  EXPECT(lpt_model_down_cycle(0, 1) > d, "second down cycle of session 0 (%lld)", lpt_model_down_cycle(0, 1));
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 6 &&
             cyc >= lpt_model_down_cycle(0, 1) + 2,
         "early fill of an earlier orphan: outcome 6 (%llx)", (unsigned long long)beats[0]);
  EXPECT(M->position[0] == 2 && M->open_buy[0] == 3, "nothing applied");
  EXPECT(lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 3) == 1,
         "ORPHANED_0 does not count an orphan again at the second failure");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* planned switch, first order on the new port, and each refusal reason that the model can reach */
static void test_fo_switch(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted;
  int64_t t, m, tx, at;
  uint64_t data;

  fo_setup(0, 0);
  /* commands act with failover disabled too */
  m = fo_command_now(FO_SWITCH, 1);
  run(10);
  EXPECT(fo_find(EV_SWITCH_REFUSED, EV_SRC_FAILOVER, 0, &data, &at) && at == m + 2 &&
             data == (FO_SWITCH | 1 << 4 | SESS_DOWN << 8 | 1 << 12),
         "switch to a down session refused with reason 1 (%llx)", (unsigned long long)data);
  m = fo_command_now(FO_STANDBY, 0);
  run(10);
  EXPECT(fo_find(EV_SWITCH_REFUSED, EV_SRC_FAILOVER, 1, &data, &at) && at == m + 2 &&
             data == (FO_STANDBY | 0 << 4 | SESS_ACTIVE << 8 | 2 << 12),
         "standby of the active session refused with reason 2");
  m = fo_command_now(FO_STANDBY, 1);
  run(10);
  EXPECT(lpt_model_session_state(m, 1) == SESS_DOWN && lpt_model_session_state(m + 1, 1) == SESS_STANDBY,
         "standby from m + 1");
  EXPECT(fo_find(EV_SESSION_STANDBY, EV_SRC_FAILOVER, 0, &data, &at) && at == m + 2 && data == 1, "EvSessionStandby");

  /* the switch acknowledged in w sends orders passing from w + 3 on the new port */
  t = fo_trigger();
  run((int)(t + 21 - now));
  m = fo_command_now(FO_SWITCH, 1);
  EXPECT(m - 1 + 3 == t + 27, "switch placed for the order's pass cycle");
  run(150);
  EXPECT(lpt_model_active_session(m) == 0 && lpt_model_active_session(m + 1) == 1 &&
             lpt_model_session_state(m + 1, 0) == SESS_STANDBY,
         "session 1 active from m + 1, session 0 standby");
  EXPECT(fo_next_tx(3, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL, "first order on port 3 at t + 29");
  EXPECT(fo_find(EV_HOST_SWITCH, EV_SRC_FAILOVER, 0, &data, &at) && at == m + 2 && data == (0 | 1 << 4),
         "EvHostSwitch");
  EXPECT(lpt_model_failover_counter(m + 1, 0, 9) == 1 && lpt_model_failover_counter(now, 0, 10) == 2,
         "SWITCHES and REFUSED");

  /* one pass earlier goes to the old port */
  fo_setup(0, 1);
  t = fo_trigger();
  run((int)(t + 22 - now));
  m = fo_command_now(FO_SWITCH, 1);
  run(150);
  if (m - 1 + 3 == t + 28)
    EXPECT(fo_next_tx(2, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL, "order passing in w + 2 on port 2");
  else
    EXPECT(0, "switch not placed one pass after the order (w %lld, t %lld)", (long long)(m - 1), (long long)t);

  /* halt clear with no active session is refused with reason 4, switch to the active one with reason 1 */
  m = fo_command_now(FO_SWITCH, 1);
  run(10);
  EXPECT(fo_find(EV_SWITCH_REFUSED, EV_SRC_FAILOVER, 0, &data, &at) && (data >> 12 & 0xF) == 1 &&
             (data >> 8 & 3) == SESS_ACTIVE,
         "switch to the active session refused with reason 1");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* failure and command in one decision cycle, one cycle apart each way, and both sessions failing together */
static void test_fo_same_cycle(void)
{
  int64_t d, m, at;
  uint64_t data;

  /* d = m: the failure acts, the switch is refused with reason 5 */
  fo_setup(1, 1);
  d = now + 30;
  timeout_at(0, d);
  run(d - 4 - now);
  m = fo_command_now(FO_SWITCH, 1);
  run(20);
  EXPECT(m == d, "command placed in d");
  EXPECT(lpt_model_active_session(d + 1) == 1 && lpt_model_session_state(d + 1, 0) == SESS_DOWN,
         "failover as without the command");
  EXPECT(fo_find(EV_SWITCH_REFUSED, EV_SRC_FAILOVER, 0, &data, &at) && (data >> 12 & 0xF) == 5 &&
             (data >> 8 & 3) == SESS_STANDBY,
         "switch refused with reason 5 (%llx)", (unsigned long long)data);
  {
    uint64_t down, over;
    int64_t down_at, over_at;
    EXPECT(fo_find(EV_SESSION_DOWN, EV_SRC_FAILOVER, 0, &down, &down_at) &&
               fo_find(EV_FAILOVER, EV_SRC_FAILOVER, 0, &over, &over_at) && down_at == d + 2 && over_at == d + 3 &&
               at == d + 4,
           "event order: down, failover, refusal");
  }

  /* d = m + 1: the old session is standby when it fails */
  fo_setup(1, 1);
  d = now + 30;
  timeout_at(0, d);
  run(d - 5 - now);
  m = fo_command_now(FO_SWITCH, 1);
  run(20);
  EXPECT(m + 1 == d && lpt_model_active_session(d + 1) == 1 && lpt_model_session_state(d + 1, 0) == SESS_DOWN,
         "switch taken, then the standby fails");
  EXPECT(!fo_find(EV_FAILOVER, EV_SRC_FAILOVER, 0, &data, &at) && fo_find(EV_SESSION_DOWN, EV_SRC_FAILOVER, 0, &data, &at) &&
             (data >> 8 & 3) == SESS_STANDBY,
         "a standby failure is no failover");
  EXPECT(lpt_model_failover_counter(now, 0, 0) == 0, "FAILOVERS_0 stays 0");

  /* m = d + 1: a switch to the session that has just taken over is refused with reason 1 */
  fo_setup(1, 1);
  d = now + 30;
  timeout_at(0, d);
  run(d - 3 - now);
  m = fo_command_now(FO_SWITCH, 1);
  run(20);
  EXPECT(m == d + 1 && fo_find(EV_SWITCH_REFUSED, EV_SRC_FAILOVER, 0, &data, &at) && (data >> 12 & 0xF) == 1,
         "switch after the failover refused with reason 1");

  /* both sessions fail in one cycle: both down, failover halt, and orders from d + 2 refused */
  fo_setup(1, 1);
  host(A(SESSION, 1, CONTROL), 1);
  d = now + 40;
  timeout_at(0, d);
  now += 6;
  timeout_at(1, d);
  run(20 + (int)(d - now));
  EXPECT(lpt_model_session_state(d + 1, 0) == SESS_DOWN && lpt_model_session_state(d + 1, 1) == SESS_DOWN &&
             lpt_model_failover_halt(d + 1) && !lpt_model_failover_halt(d),
         "both down and the halt set at the edge that ends d");
  EXPECT(fo_find(EV_SESSION_DOWN, EV_SRC_FAILOVER, 1, &data, &at) && (data & 1) == 1 && at == d + 3 &&
             fo_find(EV_NO_STANDBY, EV_SRC_FAILOVER, 0, &data, &at) && at == d + 4 &&
             data == (0 | SESS_STANDBY << 8),
         "down 0, down 1, no standby with the other's state of d");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* no standby: the failover halt refuses orders until a session is active again and the host clears it */
static void test_fo_no_standby(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted;
  int64_t t, d, tx, at;
  uint64_t data;

  fo_setup(1, 0);
  d = now + 30;
  timeout_at(0, d);
  run(60);
  EXPECT(lpt_model_failover_halt(d + 1) && lpt_model_active_session(d + 1) == 0, "halt set, active unchanged");
  EXPECT(fo_find(EV_NO_STANDBY, EV_SRC_FAILOVER, 0, &data, &at) && data == (0 | SESS_DOWN << 8), "EvNoStandby");
  {
    long long passed = lpt_model_counter(0);
    t = fo_trigger();
    run(150);
    EXPECT(!fo_next_tx(2, &tx, &inverted, frame, &length) && !fo_next_tx(3, &tx, &inverted, frame, &length) &&
               lpt_model_counter(0) == passed,
           "no order passes under the failover halt");
  }
  fo_command_now(FO_HALT_CLEAR, 0);
  run(10);
  EXPECT(fo_find(EV_SWITCH_REFUSED, EV_SRC_FAILOVER, 0, &data, &at) && (data >> 12 & 0xF) == 4,
         "halt clear with no active session refused with reason 4");
  host(FO_COMMAND, FO_STANDBY | 1u << 4);
  host(FO_COMMAND, FO_SWITCH | 1u << 4);
  host(FO_COMMAND, FO_HALT_CLEAR);
  run(10);
  EXPECT(!lpt_model_failover_halt(now) && lpt_model_active_session(now) == 1, "trading resumes on session 1");
  t = fo_trigger();
  run(150);
  EXPECT(fo_next_tx(3, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL, "order on port 3 after the recovery");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a kill and a failure in one cycle purge the queued orders once, as failure purges */
static void test_fo_kill(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted, sent = 0, purged = 0;
  int64_t s, t1, tx, x;
  long long beats[16], cyc;
  int count;
  msg_t m[8];

  fo_setup(1, 1);
  for (int i = 0; i < 8; i++) {
    m[i].len = 12;
    m[i].type = 0x10;
    m[i].price = (i & 1) ? 140 : 100;
  }
  s = send_pkt(1, 8, m, 8, 0);
  cash_seq = 2;
  t1 = pay_block(s, 10 + 12 + 11);
  run((int)(t1 + 34 - now));
  EXPECT(lpt_model_tx_queue_count(now) >= 2, "orders wait in the queue (%d)", lpt_model_tx_queue_count(now));
  /* a kill acknowledged in w pulses in w + 1, the failure is put in the same cycle */
  x = now + 6 + 4;
  timeout_at(0, x);
  run(6);
  lpt_model_host_write(now, A(RISK, 0, CONTROL), 1);
  run(120);
  while (fo_next_tx(2, &tx, &inverted, frame, &length))
    sent++;
  while (lpt_model_next_report(now, beats, &count, &cyc))
    if ((beats[5] >> 48 & 3) == RESOLVE_PURGED)
      purged++;
  EXPECT(lpt_model_down_cycle(0, 0) == x, "failure in the kill cycle");
  EXPECT(sent >= 1 && purged >= 1 && sent + purged == lpt_model_counter(0) &&
             lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 1) == purged,
         "queued orders purged once each as failure purges (%d sent, %d purged of %lld)", sent, purged,
         lpt_model_counter(0));
  EXPECT(M->open_buy[0] == (lpt_model_entry_state(now, 0, 2) ? 5u : 0u) &&
             M->open_buy[0] == 5 * (uint64_t)lpt_model_session_counter_of(now, 0, LPT_MODEL_FO_COUNTER + 3),
         "only the order on the wire can keep its quantity, as an orphan (%llu)", (unsigned long long)M->open_buy[0]);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* failover disabled: a timeout is the release halt, nothing else; a reset in mid-failover restores the reset state */
static void test_fo_disabled_and_reset(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted;
  int64_t t, d, tx, at;
  uint64_t data;

  fo_setup(0, 1);
  d = now + 30;
  timeout_at(0, d);
  run(60);
  EXPECT(lpt_model_session_value_of(d, 0, 1) && lpt_model_session_state(now, 0) == SESS_ACTIVE &&
             lpt_model_down_cycle(0, 0) < 0,
         "halt only, no failure taken");
  EXPECT(!fo_find(EV_SESSION_DOWN, EV_SRC_FAILOVER, 0, &data, &at), "no failover event");
  t = fo_trigger();
  run(150);
  EXPECT(!fo_next_tx(2, &tx, &inverted, frame, &length), "the session halt stops trading with failover disabled");
  (void)t;

  /* the timer restarts with a good segment and stops at TIMEOUT 0 */
  fo_setup(0, 0);
  host(A(SESSION, 0, TIMEOUT), 300);
  run(150);
  {
    int kinds[2];
    int64_t first;
    EXPECT(session_step(1000, 0x10, 0, 0, kinds, &first) >= 1, "heartbeat segment");
  }
  run(100);
  EXPECT(!lpt_model_session_value_of(now, 0, 1) && lpt_model_session_value_of(now, 0, 3) < 200,
         "a good segment restarts the timer (%lld)", lpt_model_session_value_of(now, 0, 3));
  host(A(SESSION, 0, TIMEOUT), 0);
  run(400);
  EXPECT(!lpt_model_session_value_of(now, 0, 1), "TIMEOUT 0 never expires");

  /* reset in mid-failover */
  fo_setup(1, 1);
  d = now + 30;
  timeout_at(0, d);
  run(60);
  EXPECT(lpt_model_active_session(now) == 1, "failed over");
  lpt_model_reset_at(now, 4, 512, 8);
  lpt_model_ready(now);
  EXPECT(lpt_model_session_state(now, 0) == SESS_ACTIVE && lpt_model_session_state(now, 1) == SESS_DOWN &&
             lpt_model_active_session(now) == 0 && !lpt_model_failover_halt(now) &&
             lpt_model_failover_counter(now, 0, 0) == 0 && lpt_model_failover_status(now) == (SESS_ACTIVE | 1 << 16),
         "reset values after a reset in mid-failover (%x)", lpt_model_failover_status(now));
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a halted session's timer is held restarted: no expiry while halted, a segment dropped while halted adds nothing,
   and the timer expires T after the halt clear's acknowledge cycle */
static void test_session_halted_timer(void)
{
  int kinds[2];
  int64_t first, c, halt_at = -1, at;
  uint64_t data;

  fo_setup(0, 0);
  host(A(SESSION, 0, TIMEOUT), 100);
  run(20);
  EXPECT(session_step(1000, 0x11, 0, 0, kinds, &first) >= 1, "FIN segment");
  run(400);
  EXPECT(lpt_model_session_value_of(now, 0, 1) && lpt_model_session_value_of(now, 0, 3) == 0,
         "halted by the close, timer held (%lld)", lpt_model_session_value_of(now, 0, 3));
  EXPECT(session_step(1001, 0x10, 0, 0, kinds, &first) == 1 && kinds[0] == 6, "heartbeat dropped while halted");
  run(150);
  EXPECT(fo_find(EV_SESSION_HALT, EV_SRC_SESSION, 0, &data, &at) && !fo_find(EV_SESSION_HALT, EV_SRC_SESSION, 1, &data, &at),
         "no timeout while halted");

  c = now + CSR_REQ + 1;
  host(A(SESSION, 0, CONTROL), 1u | 1u << 1);
  run(150);
  for (int64_t x = c + 1; x <= now && halt_at < 0; x++)
    if (lpt_model_session_value_of(x, 0, 1))
      halt_at = x;
  EXPECT(halt_at == c + 101, "timeout halt from c + T + 1 (%lld, c %lld)", (long long)halt_at, (long long)c);
  EXPECT(fo_find(EV_SESSION_HALT, EV_SRC_SESSION, 1, &data, &at) && at == c + 101 && (data >> 36 & 0xF) == 8,
         "EvSessionHalt of the timeout (%lld)", (long long)at);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* the four causes that the model can raise on session 0: d is the first cycle the session halt reads set */
static void test_fo_causes(void)
{
  static const int cause[4] = {FAIL_RESET, FAIL_CLOSE, FAIL_GAP, FAIL_LOST};
  uint8_t bad[16];
  int kinds[2];
  int64_t first, start, d;
  uint64_t data;
  int64_t at;

  memset(bad, 0, sizeof bad);
  le(bad, 4, 2);
  bad[2] = 0x30;
  for (int k = 0; k < 4; k++) {
    fo_setup(1, 1);
    start = now;
    if (k == 0)
      session_step(1000, 0x14, 0, 0, kinds, &first);
    else if (k == 1)
      session_step(1000, 0x11, 8, 0, kinds, &first);
    else if (k == 2)
      session_step(1100, 0x10, 8, 0, kinds, &first);
    else
      session_payload(1000, 0x18, bad, 12, 0, kinds, &first);
    run(40);
    d = -1;
    for (int64_t x = start; x <= now && d < 0; x++)
      if (lpt_model_session_value_of(x, 0, 1))
        d = x;
    EXPECT(d > 0 && lpt_model_down_cycle(0, 0) == d, "cause %d: down cycle %lld, first halt cycle %lld", cause[k],
           lpt_model_down_cycle(0, 0), (long long)d);
    EXPECT(lpt_model_fail_cause(now, 0) == cause[k] && lpt_model_active_session(d + 1) == 1,
           "cause %d stored and session 1 takes over", cause[k]);
    EXPECT(fo_find(EV_SESSION_DOWN, EV_SRC_FAILOVER, 0, &data, &at) && (int)(data >> 4 & 7) == cause[k] && at == d + 2,
           "EvSessionDown with cause %d", cause[k]);
    EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
  }

  /* a failure of the down session is ignored */
  fo_setup(1, 0);
  session_step(1000, 0x14, 0, 0, kinds, &first);
  run(40);
  EXPECT(lpt_model_down_cycle(0, 0) > 0 && lpt_model_down_cycle(1, 0) < 0, "session 0 down, session 1 untouched");
  host(A(SESSION, 0, CONTROL), 1u | 1u << 1);
  run(10);
  session_step(1000, 0x14, 0, 0, kinds, &first);
  run(40);
  EXPECT(lpt_model_session_value_of(now, 0, 1) && lpt_model_down_cycle(0, 1) < 0 &&
             lpt_model_failover_counter(now, 0, 8) == 1,
         "second reset of the down session halts it but is no failure");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* fill template on port 2, session 1 active with session 0 standby */
static void fo_fill_on_session1(void)
{
  fo_setup(1, 1);
  host(A(DECODER, 2, TMPL_KIND), KIND_FILL);
  host(A(DECODER, 2, TMPL_ORDER_ID), 4u | 1u << 31);
  host(A(DECODER, 2, TMPL_SIZE), 12u | 1u << 31);
  host(A(DECODER, 2, TMPL_PRICE), 16u | 1u << 31);
  host(A(DECODER, 2, TMPL_CMD), 2u);
  run(10);
  host(A(DECODER, 2, TYPE_2), 0x31u | 1u << 8);
  host(A(SESSION, 1, CONTROL), 1);
  host(FO_COMMAND, FO_SWITCH | 1u << 4);
  run(10);
}

/* responses of both queues in one cycle: a venue fill on queue 0 and a host fill of a session 1 orphan on queue 1
   reach contract 0's totals at one edge */
static void test_fo_two_applies(void)
{
  uint8_t msg[24];
  int kinds[2];
  int64_t first, d, u = -1, judge;
  uint64_t orphan, live;
  long long beats[16] = {0}, cyc;
  int count;

  for (int pass = 0; pass < 2; pass++) {
    fo_fill_on_session1();

    /* an order on port 3, then session 1 times out and session 0 takes over */
    fo_trigger();
    run(150);
    orphan = M->entry_counter[0] << 6;
    d = now + 20;
    timeout_at(1, d);
    run(40);
    EXPECT(lpt_model_active_session(now) == 0 && lpt_model_entry_state(now, 0, 1) == 1 &&
               lpt_model_entry_state(now, 0, 2),
           "session 1's order is an orphan after the failover to session 0");

    /* a live order of session 0 and the venue's fill of 3 for it */
    fo_trigger();
    run(150);
    live = M->entry_counter[1] << 6 | 1u;
    EXPECT(lpt_model_entry_state(now, 1, 0) && lpt_model_entry_state(now, 1, 1) == 0, "live order of session 0");
    while (lpt_model_next_record(now, 0x03, beats, &count, &cyc))
      ;
    memset(msg, 0, sizeof msg);
    le(msg, 20, 2);
    msg[2] = 0x31;
    le(msg + 4, live, 8);
    le(msg + 12, 3, 4);
    le(msg + 16, 100, 4);
    host(A(RISK, 0, HOST_ID_LO), (uint32_t)orphan);
    host(A(RISK, 0, HOST_ID_HI), (uint32_t)(orphan >> 32));
    host(A(RISK, 0, HOST_QTY), 4);
    host(A(RISK, 0, HOST_PRICE), 100);
    if (pass == 0) {
      session_payload(1000, 0x18, msg, 20, 0, kinds, &first);
      EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 0, "venue fill applied");
      u = cyc - 1;

      /* a venue fill on queue 0 naming session 1's entry is an unknown order */
      le(msg + 4, orphan, 8);
      session_payload(1020, 0x18, msg, 20, 0, kinds, &first);
      EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 3 &&
                 !(beats[0] >> 20 & 1) && !(beats[0] >> 21 & 1),
             "fill naming the other session's entry: outcome 3 on queue 0");
      EXPECT(M->position[0] == 3 && lpt_model_entry_state(now, 0, 3) == 5, "the other session's entry unchanged");
      continue;
    }

    /* the same fill again, with the host fill judged in its cycle u */
    {
      frame_t f;
      tcp_frame(&f, 1000, 0x18, msg, 20, 0);
      queue_frame(2, &f);
      judge = u - 3;
      run((int)(judge - now - 3));
      lpt_model_host_write(now, A(RISK, 0, HOST_FILL), 0);
      run(80);
    }
    {
      int venue = 0, host_fill = 0;
      while (lpt_model_next_record(now, 0x03, beats, &count, &cyc)) {
        if (cyc == u + 1 && (beats[0] >> 16 & 0xF) == 0 && !(beats[0] >> 20 & 1))
          venue = 1;
        if (cyc == u + 1 && (beats[0] >> 16 & 0xF) == 7 && (beats[0] >> 20 & 1))
          host_fill = 1;
      }
      EXPECT(venue && host_fill, "venue fill of queue 0 and host fill of queue 1 judged in one cycle %lld",
             (long long)u);
    }
    EXPECT(lpt_model_risk_total(now, 0, 0) == 7 && lpt_model_risk_total(now, 0, 1) == 3,
           "both fills reach position and open quantity at one edge (position %lld, open %lld)",
           lpt_model_risk_total(now, 0, 0), lpt_model_risk_total(now, 0, 1));
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* records of both response queues in one cycle leave by the turn: after a record of session 0 the host fill of
   queue 1 goes first, whatever the order in which they were placed */
static void test_fo_stream_turn(void)
{
  uint8_t msg[24];
  int kinds[2];
  int64_t first, d, u = -1;
  uint64_t orphan, live;
  long long beats[16] = {0}, cyc;
  int count;

  for (int pass = 0; pass < 2; pass++) {
    fo_fill_on_session1();

    /* an orphan of session 1 and a live order of session 0 */
    fo_trigger();
    run(150);
    orphan = M->entry_counter[0] << 6;
    d = now + 20;
    timeout_at(1, d);
    run(40);
    fo_trigger();
    run(150);
    live = M->entry_counter[1] << 6 | 1u;

    /* a fill of 1 of session 0 leaves the turn at session 1 */
    memset(msg, 0, sizeof msg);
    le(msg, 20, 2);
    msg[2] = 0x31;
    le(msg + 4, live, 8);
    le(msg + 12, 1, 4);
    le(msg + 16, 100, 4);
    session_payload(1000, 0x18, msg, 20, 0, kinds, &first);
    EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && !(beats[0] >> 20 & 1), "first fill on queue 0");
    host(A(RISK, 0, HOST_ID_LO), (uint32_t)orphan);
    host(A(RISK, 0, HOST_ID_HI), (uint32_t)(orphan >> 32));
    host(A(RISK, 0, HOST_QTY), 4);
    host(A(RISK, 0, HOST_PRICE), 100);
    if (pass == 0) {
      session_payload(1020, 0x18, msg, 20, 0, kinds, &first);
      EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc), "second fill on queue 0");
      u = cyc - 1;
      continue;
    }

    /* the second fill again, with the host fill of queue 1 judged in its cycle u */
    {
      frame_t f;
      int order[2] = {-1, -1};
      tcp_frame(&f, 1020, 0x18, msg, 20, 0);
      queue_frame(2, &f);
      run((int)(u - 3 - now - 3));
      lpt_model_host_write(now, A(RISK, 0, HOST_FILL), 0);
      run(80);
      for (int i = 0; i < 2 && lpt_model_next_record(now, 0x03, beats, &count, &cyc); i++)
        order[i] = cyc == u + 1 ? (int)(beats[0] >> 20 & 1) : -1;
      EXPECT(order[0] == 1 && order[1] == 0, "records of cycle %lld leave session 1 first (%d %d)", (long long)u + 1,
             order[0], order[1]);
    }
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* the bounded wait is behind a host frame of the order's own port only */
static void test_fo_host_frames(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted, host_frame;
  long long txc;
  int pad;
  int64_t t, h, tx;

  fo_setup(0, 1);
  host(FO_COMMAND, FO_SWITCH | 1u << 4);
  for (int inst = 0; inst < NUM_SESSIONS; inst++) {
    for (int i = 0; i < 64; i++)
      host(A(ORDER_TX, inst, HOST_BUF_0) + 4 * i, 0x01010101u * (uint32_t)(i + 1 + 64 * inst));
    host(A(ORDER_TX, inst, HOST_LEN), 256);
  }
  run(20);

  /* a host frame of port 2 starting just before the request leaves port 3 alone */
  t = fo_trigger();
  run((int)(t + LAT_TOTAL - 2 - 3 - 4 - now));
  h = now;
  lpt_model_host_write(now, A(ORDER_TX, 0, HOST_SEND), 1);
  run(150);
  EXPECT(lpt_model_next_tx(now, 2, frame, &length, &txc, &pad, &inverted, &host_frame) && host_frame &&
             txc == h + 5 && length == 260,
         "host frame on port 2 at h + 5");
  EXPECT(fo_next_tx(3, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL,
         "order on port 3 at t + 29 beside port 2's host frame (%lld, want %lld)", (long long)tx,
         (long long)(t + LAT_TOTAL));

  /* the same on port 3 makes the order wait for the rest of the frame and its gap */
  t = fo_trigger();
  run((int)(t + LAT_TOTAL - 2 - 3 - 4 - now));
  h = now;
  lpt_model_host_write(now, A(ORDER_TX, 1, HOST_SEND), 1);
  run(150);
  EXPECT(lpt_model_next_tx(now, 3, frame, &length, &txc, &pad, &inverted, &host_frame) && host_frame &&
             txc == h + 5 && length == 260,
         "host frame on port 3 at h + 5");
  EXPECT((lpt_model_host_status_of(h + 5, 1) & 2) && !(lpt_model_host_status_of(h + 5, 0) & 2) &&
             lpt_model_host_status_of(now, 1) == 0,
         "HOST_STATUS busy on port 3's transmitter only");
  EXPECT(fo_next_tx(3, &tx, &inverted, frame, &length) && tx == t + LAT_TOTAL + 32,
         "order on port 3 waits the rest of its port's host frame and the gap (%lld, want %lld)", (long long)tx,
         (long long)(t + LAT_TOTAL + 32));
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* a host fill takes its queue's slot x + 1, so a venue response that would leave in x + 1 leaves behind it */
static void test_fo_host_slot(void)
{
  uint8_t msg[24];
  int kinds[2];
  int64_t first, y = -1;
  uint64_t id;
  long long beats[16] = {0}, cyc;
  int count;

  for (int pass = 0; pass < 2; pass++) {
    fo_setup(1, 1);
    host(A(DECODER, 2, TMPL_KIND), KIND_FILL);
    host(A(DECODER, 2, TMPL_ORDER_ID), 4u | 1u << 31);
    host(A(DECODER, 2, TMPL_SIZE), 12u | 1u << 31);
    host(A(DECODER, 2, TMPL_PRICE), 16u | 1u << 31);
    host(A(DECODER, 2, TMPL_CMD), 2u);
    run(10);
    host(A(DECODER, 2, TYPE_2), 0x31u | 1u << 8);
    run(20);
    fo_trigger();
    run(150);
    id = M->entry_counter[0] << 6;
    timeout_at(0, now + 20);
    run(60);
    host(A(SESSION, 0, TIMEOUT), 0);
    host(A(SESSION, 0, CONTROL), 1u | 1u << 1);
    host(FO_COMMAND, FO_STANDBY | 0u << 4);
    host(A(RISK, 0, HOST_ID_LO), (uint32_t)id);
    host(A(RISK, 0, HOST_ID_HI), (uint32_t)(id >> 32));
    host(A(RISK, 0, HOST_QTY), 1);
    host(A(RISK, 0, HOST_PRICE), 100);
    run(10);
    while (lpt_model_next_record(now, 0x03, beats, &count, &cyc))
      ;
    memset(msg, 0, sizeof msg);
    le(msg, 20, 2);
    msg[2] = 0x31;
    le(msg + 4, id, 8);
    le(msg + 12, 1, 4);
    le(msg + 16, 100, 4);
    if (pass == 0) {
      session_payload(1000, 0x18, msg, 20, 0, kinds, &first);
      EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 16 & 0xF) == 6,
             "venue fill of the orphan, outcome 6");
      y = cyc;
      continue;
    }

    /* the venue's response leaves in r = y - 3, and the host fill acknowledged in r - 1 takes that slot */
    {
      frame_t f;
      int64_t h = y - 3 - 1 - 3;
      long long first_cycle = -1, second_cycle = -1;
      int first_outcome = -1, second_outcome = -1;
      tcp_frame(&f, 1000, 0x18, msg, 20, 0);
      queue_frame(2, &f);
      run((int)(h - now));
      lpt_model_host_write(now, A(RISK, 0, HOST_FILL), 0);
      run(80);
      if (lpt_model_next_record(now, 0x03, beats, &count, &cyc)) {
        first_cycle = cyc;
        first_outcome = (int)(beats[0] >> 16 & 0xF);
      }
      if (lpt_model_next_record(now, 0x03, beats, &count, &cyc)) {
        second_cycle = cyc;
        second_outcome = (int)(beats[0] >> 16 & 0xF);
      }
      EXPECT(first_outcome == 7 && first_cycle == y && second_outcome == 6 && second_cycle == y + 1,
             "host fill in the slot (%d in %lld), the venue response one cycle later (%d in %lld, want %lld)",
             first_outcome, first_cycle, second_outcome, second_cycle, (long long)(y + 1));
      EXPECT(M->position[0] == 1 && M->open_buy[0] == 4, "only the host fill applied");
    }
  }
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* random failures, commands and triggers: every passed order leaves on one port or is purged, once */
static void test_fo_random(void)
{
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted, host_frame, pad, port;
  long long txc, beats[16], cyc;
  int count, frames = 0, purged = 0, reports = 0;
  int64_t last_tx[2] = {-1, -1};

  rng_state = 0x5DEECE66Dull;
  fo_setup(1, 1);
  host(A(SESSION, 1, CONTROL), 1);
  host(A(RISK, 0, BUCKET_INTERVAL), 20);
  for (int step = 0; step < 240; step++) {
    uint32_t r = rnd(10);
    if (r < 5) {
      int64_t t = fo_trigger();
      /* now and then a failure lands near the order's pass, start or FCS */
      if (rnd(4) == 0)
        lpt_model_host_write(now, A(SESSION, fo_route(now), TIMEOUT), (int)(t + 20 + rnd(20) - now));
      run((int)rnd(60));
    } else if (r == 5 && rnd(2)) {
      lpt_model_host_write(now, A(SESSION, rnd(2), TIMEOUT), (int)(5 + rnd(60)));
      run(6);
    } else if (r == 6) {
      /* reopen whatever is down and trade again */
      for (int k = 0; k < NUM_SESSIONS; k++) {
        host(A(SESSION, k, TIMEOUT), 0);
        host(A(SESSION, k, CONTROL), 3);
        host(FO_COMMAND, FO_STANDBY | (uint32_t)k << 4);
      }
      host(FO_COMMAND, FO_SWITCH | rnd(2) << 4);
      host(FO_COMMAND, FO_HALT_CLEAR);
    } else if (r == 7) {
      host(FO_COMMAND, FO_SWITCH | rnd(2) << 4);
    } else if (r == 8) {
      host(FO_COMMAND, FO_HALT_CLEAR);
    } else {
      uint32_t e = rnd(4);
      host(A(RISK, 0, HOST_ID_LO), (uint32_t)(M->entry_counter[e] << 6 | e));
      host(A(RISK, 0, HOST_ID_HI), (uint32_t)((M->entry_counter[e] << 6) >> 32));
      host(A(RISK, 0, HOST_QTY), rnd(6));
      host(rnd(2) ? A(RISK, 0, HOST_FILL) : A(RISK, 0, HOST_CLOSE), 0);
    }
    while (lpt_model_next_tx_any(now, &port, frame, &length, &txc, &pad, &inverted, &host_frame)) {
      EXPECT(!host_frame && (port == 2 || port == 3) && txc > last_tx[port - 2], "frames of a port in start order");
      last_tx[port - 2] = txc;
      frames++;
    }
  }
  host(A(SESSION, 0, TIMEOUT), 0);
  host(A(SESSION, 1, TIMEOUT), 0);
  run(300);
  while (lpt_model_next_tx_any(now, &port, frame, &length, &txc, &pad, &inverted, &host_frame))
    frames++;
  while (lpt_model_next_report(now, beats, &count, &cyc)) {
    reports++;
    if ((beats[5] >> 48 & 3) == RESOLVE_PURGED)
      purged++;
  }
  EXPECT(lpt_model_counter(0) > 0 && frames + purged == lpt_model_counter(0) && reports == lpt_model_counter(0),
         "each of %lld passed orders sent or purged once (%d frames, %d purged, %d reports)", lpt_model_counter(0),
         frames, purged, reports);
  EXPECT(lpt_model_down_cycle(0, 0) > 0 || lpt_model_down_cycle(1, 0) > 0, "the run took failures");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
  printf("failover random: %lld orders, %lld refused, halt %d, %d purged, %lld and %lld failures\n", lpt_model_counter(0), lpt_model_counter(1), lpt_model_failover_halt(now), purged,
         lpt_model_failover_counter(now, 0, 8), lpt_model_failover_counter(now, 1, 8));
}

/* port 3: session 1 segments and responses, a foreign frame dropped, and the loss of its link */
static void test_port3_lane(void)
{
  uint8_t msg[24];
  frame_t f;
  long long beats[16] = {0}, cyc;
  int count, segs = 0, session_bit = 0;
  int64_t d, tx;
  unsigned char frame[LPT_MODEL_FRAME_MAX];
  int length, inverted;

  fo_setup(1, 0);
  EXPECT(front_has_port3() && M->port[3].status_lock, "port 3 steps and locks");
  host(A(SESSION, 1, LOCAL_IP), 0x0A010002u);
  host(A(SESSION, 1, REMOTE_IP), 0x0A010003u);
  host(A(SESSION, 1, PORTS), 50000u | 8080u << 16);
  host(A(SESSION, 1, RCV_PTR), 5000);
  host(A(SESSION, 1, CONTROL), 1u);
  host(A(DECODER, 3, TMPL_KIND), KIND_FILL);
  host(A(DECODER, 3, TMPL_ORDER_ID), 4u | 1u << 31);
  host(A(DECODER, 3, TMPL_SIZE), 12u | 1u << 31);
  host(A(DECODER, 3, TMPL_PRICE), 16u | 1u << 31);
  host(A(DECODER, 3, TMPL_CMD), 2u);
  run(10);
  host(A(DECODER, 3, TYPE_2), 0x31u | 1u << 8);
  host(FO_COMMAND, FO_STANDBY | 1u << 4);
  host(FO_COMMAND, FO_SWITCH | 1u << 4);
  run(10);
  fo_trigger();
  run(150);
  EXPECT(fo_next_tx(3, &tx, &inverted, frame, &length), "order on port 3");
  while (lpt_model_next_record(now, 0x04, beats, &count, &cyc))
    ;

  /* a fill of 3 from the venue on port 3 */
  memset(msg, 0, sizeof msg);
  le(msg, 20, 2);
  msg[2] = 0x31;
  le(msg + 4, M->entry_counter[0] << 6, 8);
  le(msg + 12, 3, 4);
  le(msg + 16, 100, 4);
  tcp_frame(&f, 5000, 0x18, msg, 20, 0);
  queue_frame(3, &f);
  run(80);
  while (lpt_model_next_record(now, 0x04, beats, &count, &cyc)) {
    segs++;
    session_bit = (int)(beats[0] >> 11 & 1);
  }
  EXPECT(segs == 2 && session_bit == 1 && lpt_model_session_value_of(now, 1, 0) == 5020,
         "session 1 segment classified and committed (%d records, pointer %lld)", segs,
         lpt_model_session_value_of(now, 1, 0));
  EXPECT(lpt_model_next_record(now, 0x03, beats, &count, &cyc) && (beats[0] >> 20 & 1) && (beats[0] >> 16 & 0xF) == 0,
         "fill of queue 1 applied (%llx)", (unsigned long long)beats[0]);
  EXPECT(M->position[0] == 3 && M->open_buy[0] == 2, "position 3 after the fill on port 3");

  /* a udp frame on port 3 is dropped by protocol */
  udp_frame(&f, cash_mac, 5000, msg, 20);
  queue_frame(3, &f);
  run(80);
  EXPECT(lpt_model_session_counter_of(now, 1, PORT_DROP_PROTOCOL) == 1, "udp on port 3 in DROP_PROTOCOL (%lld)",
         lpt_model_session_counter_of(now, 1, PORT_DROP_PROTOCOL));

  /* the link of port 3 goes: bad sync headers until the lock is lost */
  for (int i = 0; i < 40; i++) {
    stream[3][stream_len[3]].sh = 0;
    stream[3][stream_len[3]].gap_after = 0;
    stream[3][stream_len[3]++].payload = 0;
  }
  run(80);
  d = lpt_model_down_cycle(1, 0);
  EXPECT(d > 0 && lpt_model_fail_cause(now, 1) == FAIL_LINK && lpt_model_session_value_of(d, 1, 1) &&
             !lpt_model_session_value_of(d - 1, 1, 1) && lpt_model_active_session(d + 1) == 0 &&
             lpt_model_failover_counter(now, 1, 0) == 1,
         "port 3 link loss: session 1 down in the first halt cycle %lld and session 0 takes over", (long long)d);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

void test_feed_line_coincide(void);

int main(int argc, char **argv)
{
  if (argc == 3 && !strcmp(argv[1], "replay"))
    return replay(argv[2]);
  test_hash();
  test_crc();
  test_checksum();
  test_fair_value();
  test_int80();
  test_blocks();
  test_stream();
  test_stream_ready();
  test_end_to_end();
  test_scenarios();
  test_decision_paths();
  test_decoder_cases();
  test_link();
  test_time();
  test_random_engine();
  test_kill_purge();
  test_host_frames();
  test_random_decode();
  test_session();
  test_resp_state();
  test_session_trim();
  test_held_verdict();
  test_held_verdict_edge();
  test_capture_drop();
  test_held_before_capture();
  test_reset_in_segment();
  test_template_in_segment();
  test_write_strobes();
  test_packet_displaced();
  test_scoreboard_capture();
  test_session_reuse();
  test_event_order();
  test_port_counters();
  test_fill_range();
  test_fill_faults();
  test_fill_rows();
  test_fill_book();
  test_seq_wrap_in_order();
  test_seq_wrap_fill();
  test_seq_wrap_gap();
  test_seq_wrap_copy();
  test_seq_wrap_range();
  test_seq_wrap_fill_newer();
  test_seq_half_range();
  test_feed_line_coincide();
  test_fo_timeout();
  test_fo_k_boundary();
  test_fo_resolve();
  test_fo_orphan();
  test_fo_early();
  test_session_halted_timer();
  test_fo_switch();
  test_fo_same_cycle();
  test_fo_no_standby();
  test_fo_kill();
  test_fo_disabled_and_reset();
  test_fo_causes();
  test_fo_two_applies();
  test_fo_stream_turn();
  test_fo_host_frames();
  test_fo_host_slot();
  test_fo_random();
  test_port3_lane();
  failures += kal_selftest();
  if (failures) {
    printf("%d checks failed\n", failures);
    return 1;
  }
  printf("model self-test passed\n");
  return 0;
}

/* coinciding feed line cases */

/* port 2 channel 0 at expected number e after a gap with the window at 0, then the window set */
static uint64_t coincide_start(int window)
{
  int side[1] = {0};
  int32_t price[1] = {90};
  uint32_t size[1] = {1};
  lines_setup(0);
  send_fut_line(6000, 1000, 1, side, price, size, 0x20, 0);
  run(80);
  clear_faults(2);
  host(A(DECODER, 2, FILL_WINDOW), (uint32_t)window);
  run(20);
  return 1001;
}

/* the deadline passes in the cycle of a second gap, whose event is sent and the deadline's dropped and counted */
static void test_deadline_meets_gap(void)
{
  enum { Window = 100 };
  int side[1] = {1};
  int32_t price[1] = {95};
  uint32_t size[1] = {2};
  decoder_event_t ev[16];
  int n, i = 0, count;
  long long drops;
  uint64_t e = coincide_start(Window);
  int64_t s1, s2, o;

  decoder_events(2, ev, 16);
  count = lpt_model_fault_count(now, 2, 0);
  s1 = now + stream_len[2];
  send_fut_line(6000, e + 2, 1, side, price, size, 0x20, 0);
  o = s1 + 14;
  while (now + stream_len[2] < s1 + Window)
    run(1);
  s2 = now + stream_len[2];
  drops = lpt_model_session_counter(now, PORT_EVENT_DROPS);
  send_fut_line(6000, e + 4, 1, side, price, size, 0x20, 0);
  run(80);
  n = decoder_events(2, ev, 16);
  EXPECT(s2 == s1 + Window, "second gap placed at the deadline (%lld, %lld)", (long long)s2, (long long)s1);
  EXPECT(n == 2 && ev[0].code == EV_RANGE_OPEN && ev[0].cycle == o && range_fault_cause(ev, n, &i) == 2 &&
             ev[i].cycle == o + Window,
         "range open in o and cause 2 sent in o + W");
  EXPECT(lpt_model_session_counter(now, PORT_EVENT_DROPS) == drops + 1, "deadline event dropped and counted");
  EXPECT(lpt_model_fault(now, 2, 0) && lpt_model_fault_count(now, 2, 0) == count + 1,
         "one fault event in o + W");
  EXPECT(!lpt_model_fill_state(o + Window, 2, 0, LPT_FILL_OPEN) &&
             lpt_model_fill_state(o + Window - 1, 2, 0, LPT_FILL_OPEN),
         "range closed in o + W");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* An opening packet found malformed in h + 1, h + 2 and h + 3, by a short message placed in each beat. Its bad
   verdict then restores the expected number to 1. */
static void test_malformed_opener(void)
{
  msg_t m[2] = {{8, 0x99, 0}, {4, 0x99, 0}};
  decoder_event_t ev[16];
  int n, count, opened;
  uint64_t e = 1;
  int64_t s, h;

  lines_setup(1000);
  decoder_events(0, ev, 16);

  /* a message of 4 bytes at payload byte 10, found in h + 1: the compare finds the fault, a gap */
  count = lpt_model_fault_count(now, 0, 0);
  opened = (int)LC(now, 0, 2);
  m[0].len = 4;
  s = send_line(0, e + 5, 1, m, 1, 0);
  h = dec_cycle(s, 9);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(dec_cycle(s, 11) + 1 == h + 1, "first finding in h + 1");
  EXPECT(n == 3 && ev[0].code == EV_MALFORMED && ev[0].cycle == h + 2 && ev[1].code == EV_SEQ_GAP &&
             ev[1].cycle == h + 3 && ev[2].code == EV_BAD_VERDICT,
         "malformed in h + 2, a gap in h + 3 and the bad verdict");
  EXPECT(!FS(now, LPT_FILL_OPEN) && LC(now, 0, 2) == opened && lpt_model_fault_count(now, 0, 0) == count + 3,
         "no range after a finding in h + 1");
  clear_faults(0);
  run(10);

  /* the second message's length byte in beat h + 1, found in h + 2: no range and no open event */
  count = lpt_model_fault_count(now, 0, 0);
  m[0].len = 8;
  s = send_line(0, e + 5, 2, m, 2, 0);
  h = dec_cycle(s, 9);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(dec_cycle(s, 19) + 1 == h + 2, "second finding in h + 2");
  EXPECT(n == 2 && ev[0].code == EV_MALFORMED && ev[0].cycle == h + 3 && (ev[0].data >> 8 & 0xFFFF) == 1 &&
             ev[1].code == EV_BAD_VERDICT,
         "the malformed event in h + 3 and the bad verdict, no open event");
  EXPECT(!FS(h + 3, LPT_FILL_OPEN) && !FS(now, LPT_FILL_OPEN) && LC(now, 0, 2) == opened &&
             lpt_model_fault(now, 0, 0) && lpt_model_fault_count(now, 0, 0) == count + 2,
         "range kept shut by a finding in h + 2");
  clear_faults(0);
  run(10);

  /* one beat later, found in h + 3: the range opens in h + 3 and faults with cause 7 in h + 4 */
  count = lpt_model_fault_count(now, 0, 0);
  m[0].len = 16;
  s = send_line(0, e + 5, 2, m, 2, 0);
  h = dec_cycle(s, 9);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(dec_cycle(s, 27) + 1 == h + 3, "third finding in h + 3");
  EXPECT(n == 3 && ev[0].code == EV_RANGE_OPEN && ev[0].cycle == h + 3 && ev[1].code == EV_RANGE_FAULT &&
             ev[1].cycle == h + 4 && (ev[1].data >> 8 & 0xF) == 7 && ev[2].code == EV_BAD_VERDICT,
         "range open in h + 3, cause 7 in h + 4 and the bad verdict");
  EXPECT(FS(h + 3, LPT_FILL_OPEN) && !FS(h + 4, LPT_FILL_OPEN) && LC(now, 0, 2) == opened + 1 &&
             lpt_model_fault_count(now, 0, 0) == count + 2,
         "range opened and closed by the finding");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* The held capture of the in-order packet behind the opener gets its bad verdict in the cycle of the fill packet's
   first record. The range closes with cause 6 in the cycle after, so the second fill record is dropped. */
static void test_held_close_in_fill(void)
{
  int side[4] = {0, 1, 0, 1};
  int32_t price[4] = {91, 99, 92, 98};
  uint32_t size[4] = {3, 4, 5, 6};
  decoder_event_t ev[16];
  int n, i = 0, id, base, fills = 0;
  uint64_t e = coincide_start(1000);
  int64_t s, x;

  decoder_events(2, ev, 16);
  send_fut_line(6000, e + 2, 1, side, price, size, 0x20, 0);
  run(60);
  id = M->port[2].next_id;
  lpt_model_drop_done(2, id);
  send_fut_line(6000, e + 3, 1, side, price, size, 0x20, 0);
  run(60);
  base = M->rec_log_len;
  s = now + stream_len[2];
  x = s + 15;
  send_fut_line(6001, e, 4, side, price, size, 0x20, 0);
  lpt_model_late_done(2, id, x);
  run(100);
  for (int k = base; k < M->rec_log_len; k++)
    if (M->rec_log[k].fill) {
      fills++;
      EXPECT(M->rec_log[k].t == x && M->rec_log[k].seq == e, "the fill record of message 0 in the verdict cycle");
    }
  n = decoder_events(2, ev, 16);
  EXPECT(fills == 1 && lpt_model_line_counter(now, 2, 1, 3) == 1, "one fill record leaves (%d)", fills);
  EXPECT(n == 2 && ev[0].code == EV_RANGE_OPEN && range_fault_cause(ev, n, &i) == 6 && ev[i].cycle == x + 1,
         "cause 6 in the cycle after the verdict, no EvRangeFilled");
  EXPECT(!lpt_model_fill_state(x + 1, 2, 0, LPT_FILL_OPEN) && lpt_model_fill_state(x, 2, 0, LPT_FILL_OPEN),
         "range closed in x + 1");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* The capture of the fill packet writes the expected number it was compared with, which holds over the restore
   of the held bad verdict applied before it. The next in-order packet is no gap. */
static void test_held_restore_in_fill(void)
{
  int side[4] = {0, 1, 0, 1};
  int32_t price[4] = {91, 99, 92, 98};
  uint32_t size[4] = {3, 4, 5, 6};
  decoder_event_t ev[16];
  int n, id, base, live = 0, gaps = 0;
  uint64_t e = coincide_start(1000);
  int64_t s, x;

  decoder_events(2, ev, 16);
  send_fut_line(6000, e + 2, 1, side, price, size, 0x20, 0);
  run(60);
  id = M->port[2].next_id;
  lpt_model_drop_done(2, id);
  send_fut_line(6000, e + 3, 1, side, price, size, 0x20, 0);
  run(60);
  base = M->rec_log_len;
  s = now + stream_len[2];
  x = s + 15;
  send_fut_line(6001, e, 2, side, price, size, 0x20, 0);
  lpt_model_late_done(2, id, x);
  run(100);
  for (int k = base; k < M->rec_log_len; k++)
    if (!M->rec_log[k].fill)
      live++;
  EXPECT(live == 0 && M->rec_log_len == base + 1, "one fill record and nothing live (%d, %d)", M->rec_log_len - base,
         live);
  EXPECT(M->port[2].chan[0].speculative == e + 4, "expected number e + 4 after the fill packet (%llu)",
         (unsigned long long)(M->port[2].chan[0].speculative - e));
  decoder_events(2, ev, 16);
  clear_faults(2);
  run(20);

  base = M->rec_log_len;
  send_fut_line(6000, e + 4, 1, side, price, size, 0x20, 0);
  run(80);
  n = decoder_events(2, ev, 16);
  for (int i = 0; i < n; i++)
    if (ev[i].code == EV_SEQ_GAP || ev[i].code == EV_RANGE_OPEN)
      gaps++;
  EXPECT(gaps == 0 && M->rec_log_len == base + 1 && M->rec_log[base].seq == e + 4 && !M->rec_log[base].fill,
         "the next packet is in order (%d gap events, %d records)", gaps, M->rec_log_len - base);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* gap packet of one type miss on line A, with a fault clear of the given count acknowledged in h + ack */
static int64_t gap_with_clear(uint64_t seq, int ack, int count)
{
  msg_t miss = {16, 0x99, 0};
  int64_t s = send_line(0, seq, 1, &miss, 1, 0);
  int64_t h = dec_cycle(s, 9);
  while (now < h + ack - CSR_REQ)
    tick();
  lpt_model_host_write(now, A(DECODER, 0, FAULT_CLEAR), count << 8);
  run(80);
  return h;
}

/* A clear acknowledged in h + 1 takes effect by the compare in h + 2 and the gap opens a range. One refused for
   its count, and one acknowledged in h + 2, leave the packet a gap on a faulted channel. */
static void test_clear_before_compare(void)
{
  msg_t m = {12, 0x10, 21};
  decoder_event_t ev[16];
  int n, count;
  int64_t h;

  lines_setup(1000);
  decoder_events(0, ev, 16);
  send_line(0, 1, 1, &m, 1, 1);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_BAD_VERDICT && lpt_model_fault(now, 0, 0), "channel faulted, expected 1");

  count = lpt_model_fault_count(now, 0, 0);
  h = gap_with_clear(4, 1, count);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_OPEN && ev[0].cycle == h + 3 && (ev[0].data >> 8 & 0xFFFF) == 3,
         "clear in h + 1: range [1, 3] opens in h + 3 (%d events, code %02x)", n, n ? ev[0].code : 0);
  EXPECT(!lpt_model_fault(now, 0, 0) && lpt_model_fault_count(now, 0, 0) == count && FS(h + 3, LPT_FILL_OPEN) &&
             FS(h + 3, LPT_FILL_LOW) == 1,
         "clear in h + 1: no fault and the range open");

  send_line(0, 7, 1, &m, 1, 0);
  run(80);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_RANGE_FAULT && (ev[0].data >> 8 & 0xF) == 2, "second gap closes the range");

  count = lpt_model_fault_count(now, 0, 0);
  h = gap_with_clear(10, 1, (count + 1) & 0xFF);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_SEQ_GAP && ev[0].cycle == h + 3 && !FS(h + 3, LPT_FILL_OPEN) &&
             lpt_model_fault_count(now, 0, 0) == count + 1,
         "clear in h + 1 refused for its count: a gap (%d events, code %02x)", n, n ? ev[0].code : 0);

  count = lpt_model_fault_count(now, 0, 0);
  h = gap_with_clear(13, 2, count);
  n = decoder_events(0, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_SEQ_GAP && ev[0].cycle == h + 3 && !FS(h + 3, LPT_FILL_OPEN) &&
             lpt_model_fault(now, 0, 0) && lpt_model_fault_count(now, 0, 0) == count + 1,
         "clear in h + 2: a gap, and its fault in h + 3 refuses the clear (%d events, code %02x)", n,
         n ? ev[0].code : 0);
  clear_faults(0);
  run(10);
  EXPECT(!lpt_model_fault(now, 0, 0), "cleared at the end");
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

/* the held bad verdict of the packet before is applied in the compare cycle h + 2 of an opening packet, and its
   fault event keeps the range shut */
static void test_held_fault_at_compare(void)
{
  int side[1] = {0};
  int32_t price[1] = {91};
  uint32_t size[1] = {3};
  decoder_event_t ev[16];
  int n, id, count;
  uint64_t e = coincide_start(1000);
  int64_t s, h;

  decoder_events(2, ev, 16);
  count = lpt_model_fault_count(now, 2, 0);
  id = M->port[2].next_id;
  lpt_model_drop_done(2, id);
  send_fut_line(6000, e, 1, side, price, size, 0x20, 0);
  run(60);
  s = now + stream_len[2];
  h = dec_cycle(s, 9);
  send_fut_line(6000, e + 3, 1, side, price, size, 0x20, 0);
  lpt_model_late_done(2, id, h + 2);
  run(100);
  n = decoder_events(2, ev, 16);
  EXPECT(n == 1 && ev[0].code == EV_BAD_VERDICT && ev[0].cycle == h + 3,
         "the bad verdict's event in h + 3 and no range event (%d events, code %02x)", n, n ? ev[0].code : 0);
  EXPECT(!lpt_model_fill_state(h + 3, 2, 0, LPT_FILL_OPEN) && lpt_model_line_counter(now, 2, 0, 2) == 0 &&
             lpt_model_fault(now, 2, 0) &&
             lpt_model_fault_count(now, 2, 0) == count + 1,
         "no range opens and one fault event");
  clear_faults(2);
  run(10);
  EXPECT(lpt_model_errors() == 0, "model checks: %s", lpt_model_last_error());
}

void test_feed_line_coincide(void)
{
  test_deadline_meets_gap();
  test_malformed_opener();
  test_held_close_in_fill();
  test_held_restore_in_fill();
  test_clear_before_compare();
  test_held_fault_at_compare();
}
