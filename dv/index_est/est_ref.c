#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* some simulators compile this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;
typedef __int128 s128;

#define LANES 2
#define BANKS 2
#define BUCKETS 1024
#define WAYS 4
#define SLOTS 4096
#define MAX_INDICES 8
#define MAX_CONSTITUENTS 1024
#define MEMBERSHIPS 4

static const u128 acc_mask = (((u128)1) << 80) - 1;

/* instrument lookup */

typedef struct {
  int valid;
  uint32_t id;
  int slot;
} way_t;

static way_t host_table[LANES][BANKS][BUCKETS][WAYS];
static way_t dut_table[LANES][BANKS][BUCKETS][WAYS];
static unsigned char dirty[LANES][BANKS][BUCKETS];
static uint32_t host_seed[LANES][BANKS];
static uint32_t dut_seed[LANES][BANKS];
static uint32_t rng_state = 1;

static uint32_t rotl(uint32_t x, int n) { return (x << n) | (x >> (32 - n)); }

int ref_hash(int bank, int id, int seed) {
  static const int rot[2] = {11, 19};
  static const int shift[2] = {16, 13};
  uint32_t a = (uint32_t)id ^ (uint32_t)seed;
  uint32_t m = a + rotl(a, rot[bank & 1]);
  uint32_t c = m ^ (m >> shift[bank & 1]);
  return (int)((c ^ (c >> 10) ^ (c >> 20) ^ (c >> 30)) & 0x3ff);
}

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

void ref_lookup_reset(int host_too) {
  memset(dut_table, 0, sizeof(dut_table));
  memset(dut_seed, 0, sizeof(dut_seed));
  if (host_too) {
    memset(host_table, 0, sizeof(host_table));
    memset(dirty, 0, sizeof(dirty));
    memset(host_seed, 0, sizeof(host_seed));
  }
}

void ref_set_host_seed(int lane, int bank, int seed, int random_seed) {
  host_seed[lane][bank] = (uint32_t)seed;
  rng_state = (uint32_t)random_seed | 1u;
}

void ref_set_dut_seed(int lane, int bank, int seed) { dut_seed[lane][bank] = (uint32_t)seed; }

/* cuckoo placement as host software does it, returns 0 when the walk gives up */
int ref_place(int lane, int id, int slot) {
  way_t item = {1, (uint32_t)id, slot};
  int bank = 0;
  for (int kick = 0; kick < 2000; kick++) {
    for (int b = 0; b < BANKS; b++) {
      int bucket = ref_hash(b, (int)item.id, (int)host_seed[lane][b]);
      for (int w = 0; w < WAYS; w++) {
        if (!host_table[lane][b][bucket][w].valid) {
          host_table[lane][b][bucket][w] = item;
          dirty[lane][b][bucket] = 1;
          return 1;
        }
      }
    }
    bank = (int)(next_random() & 1);
    int bucket = ref_hash(bank, (int)item.id, (int)host_seed[lane][bank]);
    int w = (int)(next_random() % WAYS);
    way_t evicted = host_table[lane][bank][bucket][w];
    host_table[lane][bank][bucket][w] = item;
    dirty[lane][bank][bucket] = 1;
    item = evicted;
  }
  return 0;
}

/* writes one way directly, to plant duplicates that placement would never make */
void ref_host_way(int lane, int bank, int bucket, int way, int valid, int id, int slot) {
  way_t entry = {valid, (uint32_t)id, slot};
  host_table[lane][bank][bucket][way] = entry;
  dirty[lane][bank][bucket] = 1;
}

int ref_take_dirty(int lane, int *bank, int *bucket) {
  for (int b = 0; b < BANKS; b++) {
    for (int k = 0; k < BUCKETS; k++) {
      if (dirty[lane][b][k]) {
        dirty[lane][b][k] = 0;
        *bank = b;
        *bucket = k;
        return 1;
      }
    }
  }
  return 0;
}

void ref_host_get_way(int lane, int bank, int bucket, int way, int *valid, int *id, int *slot) {
  way_t entry = host_table[lane][bank][bucket][way];
  *valid = entry.valid;
  *id = (int)entry.id;
  *slot = entry.slot;
}

void ref_dut_set_way(int lane, int bank, int bucket, int way, int valid, int id, int slot) {
  way_t entry = {valid, (uint32_t)id, slot & 0xfff};
  dut_table[lane][bank][bucket][way] = entry;
}

void ref_dut_get_way(int lane, int bank, int bucket, int way, int *valid, int *id, int *slot) {
  way_t entry = dut_table[lane][bank][bucket][way];
  *valid = entry.valid;
  *id = (int)entry.id;
  *slot = entry.slot;
}

/* returns the number of matching ways, first match in bank 0 ways 0 to 3, then bank 1 */
int ref_lookup(int lane, int id, int *slot) {
  int matches = 0;
  *slot = 0;
  for (int b = 0; b < BANKS; b++) {
    int bucket = ref_hash(b, id, (int)dut_seed[lane][b]);
    for (int w = 0; w < WAYS; w++) {
      way_t entry = dut_table[lane][b][bucket][w];
      if (entry.valid && entry.id == (uint32_t)id) {
        if (matches == 0) *slot = entry.slot;
        matches++;
      }
    }
  }
  return matches;
}

/* index estimator */

typedef struct {
  int valid;
  int index;
  int row;
} member_t;

typedef struct {
  int constituent;
  int price_row;
  member_t member[MEMBERSHIPS];
} record_t;

typedef struct {
  int32_t price;
  uint16_t tag;
  uint64_t seq;
  uint8_t load_count;
  int fresh; /* written by the feed since the lane's last epoch increment */
} price_row_t;

static int num_indices = 4;
static int num_constituents = 512;
static record_t records[LANES][SLOTS];
static price_row_t prices[LANES][MAX_INDICES * MAX_CONSTITUENTS];
static int32_t weights[LANES][MAX_INDICES][MAX_CONSTITUENTS][BANKS];
static uint16_t epochs[LANES];
static u128 acc[MAX_INDICES][BANKS];
static u128 recomputed[MAX_INDICES][BANKS];

void ref_est_reset(int indices, int constituents) {
  num_indices = indices;
  num_constituents = constituents;
  memset(records, 0, sizeof(records));
  memset(weights, 0, sizeof(weights));
  memset(epochs, 0, sizeof(epochs));
  memset(acc, 0, sizeof(acc));
  for (int l = 0; l < LANES; l++) {
    for (int r = 0; r < MAX_INDICES * MAX_CONSTITUENTS; r++) {
      prices[l][r].price = 0;
      prices[l][r].tag = 0xffff;
      prices[l][r].seq = 0;
      prices[l][r].load_count = 0;
      prices[l][r].fresh = 0;
    }
  }
}

static member_t unpack_member(int word) {
  member_t m;
  m.valid = (int)(((uint32_t)word >> 31) & 1);
  m.index = (word >> 16) & 0x7;
  m.row = word & 0x3ff;
  return m;
}

static int pack_member(member_t m) {
  return (int)(((uint32_t)m.valid << 31) | ((uint32_t)m.index << 16) | (uint32_t)m.row);
}

static void add_product(int index, int bank, int64_t delta, int32_t weight) {
  s128 product = (s128)delta * (s128)weight;
  acc[index][bank] = (acc[index][bank] + (u128)product) & acc_mask;
}

void ref_record(int lane, int slot, int record_word, int m0, int m1, int m2, int m3) {
  record_t *rec = &records[lane][slot & 0xfff];
  rec->constituent = (int)(((uint32_t)record_word >> 31) & 1);
  rec->price_row = record_word & 0x1fff;
  rec->member[0] = unpack_member(m0);
  rec->member[1] = unpack_member(m1);
  rec->member[2] = unpack_member(m2);
  rec->member[3] = unpack_member(m3);
}

/* price change of a row into every valid membership, returns the touched index mask */
static int apply_price(int lane, record_t *rec, int32_t price) {
  price_row_t *row = &prices[lane][rec->price_row];
  int64_t delta = (int64_t)price - (int64_t)row->price;
  int touched = 0;
  for (int j = 0; j < MEMBERSHIPS; j++) {
    member_t m = rec->member[j];
    if (!m.valid) continue;
    touched |= 1 << m.index;
    for (int b = 0; b < BANKS; b++) add_product(m.index, b, delta, weights[lane][m.index][m.row][b]);
  }
  row->price = price;
  return touched;
}

/* a fill is newer than the row when the load counts differ or its number lies
   1 to 2^63 after the row's, modulo 2^64 */
static int fill_newer(const price_row_t *row, uint64_t seq, int load_count) {
  if (row->load_count != (uint8_t)load_count) return 1;
  uint64_t ahead = seq - row->seq;
  return ahead != 0 && ahead <= (UINT64_C(1) << 63);
}

/* feed update, returns the touched index mask; outcome is 0 for a live record
   or a non-constituent, 1 for an applied fill and 2 for a refused fill */
int ref_feed(int lane, int slot, int price, int fill, long long seq, int load_count,
             int *outcome) {
  record_t *rec = &records[lane][slot & 0xfff];
  *outcome = 0;
  if (!rec->constituent) return 0;
  price_row_t *row = &prices[lane][rec->price_row];
  if (fill) {
    if (!fill_newer(row, (uint64_t)seq, load_count)) {
      *outcome = 2;
      return 0;
    }
    *outcome = 1;
  }
  int touched = apply_price(lane, rec, price);
  row->tag = epochs[lane];
  row->fresh = 1;
  row->seq = (uint64_t)seq;
  row->load_count = (uint8_t)load_count;
  return touched;
}

/* host price write, returns 1 when a reload write was skipped */
int ref_price(int lane, int slot, int price, int reload, long long seq, int load_count) {
  record_t *rec = &records[lane][slot & 0xfff];
  if (!rec->constituent) return 0;
  price_row_t *row = &prices[lane][rec->price_row];
  if (reload) {
    if (row->fresh) return 1;
    apply_price(lane, rec, price);
    row->seq = (uint64_t)seq;
    row->load_count = (uint8_t)load_count;
    return 0;
  }
  apply_price(lane, rec, price);
  row->seq = (uint64_t)seq;
  row->load_count = (uint8_t)load_count;
  row->tag = (uint16_t)(epochs[lane] - 1);
  row->fresh = 0;
  return 0;
}

/* weight write, returns 1 when the record has no such membership */
int ref_weight(int lane, int slot, int index, int bank, int value) {
  record_t *rec = &records[lane][slot & 0xfff];
  if (!rec->constituent) return 1;
  for (int j = 0; j < MEMBERSHIPS; j++) {
    member_t m = rec->member[j];
    if (!m.valid || m.index != index) continue;
    int32_t old = weights[lane][index][m.row][bank];
    int64_t delta = (int64_t)value - (int64_t)old;
    int64_t price = prices[lane][rec->price_row].price;
    s128 product = (s128)delta * (s128)price;
    acc[index][bank] = (acc[index][bank] + (u128)product) & acc_mask;
    weights[lane][index][m.row][bank] = value;
    return 0;
  }
  return 1;
}

void ref_epoch(int lane) {
  epochs[lane]++;
  for (int r = 0; r < MAX_INDICES * MAX_CONSTITUENTS; r++) prices[lane][r].fresh = 0;
}

int ref_get_epoch(int lane) { return epochs[lane]; }

/* indices whose weight table an operation on this slot reads in stage 2 */
int ref_read_mask(int lane, int slot) {
  record_t *rec = &records[lane][slot & 0xfff];
  int mask = 0;
  for (int j = 0; j < MEMBERSHIPS; j++) {
    if (rec->member[j].valid) mask |= 1 << rec->member[j].index;
  }
  return mask;
}

/* slot read: 0 record, 1 to 4 memberships, 5 price, 6 tag, 8 + 2j and 9 + 2j weights A and B,
   16 and 17 number low and high, 18 load count */
int ref_read_word(int lane, int slot, int which) {
  record_t *rec = &records[lane][slot & 0xfff];
  if (which == 0) return (int)(((uint32_t)rec->constituent << 31) | (uint32_t)rec->price_row);
  if (which >= 1 && which <= 4) return pack_member(rec->member[which - 1]);
  if (which == 5) return prices[lane][rec->price_row].price;
  if (which == 6) return prices[lane][rec->price_row].tag;
  if (which == 16) return (int)(uint32_t)prices[lane][rec->price_row].seq;
  if (which == 17) return (int)(uint32_t)(prices[lane][rec->price_row].seq >> 32);
  if (which == 18) return prices[lane][rec->price_row].load_count;
  if (which >= 8 && which < 16) {
    member_t m = rec->member[(which - 8) / 2];
    if (!m.valid) return 0;
    return weights[lane][m.index][m.row][(which - 8) % 2];
  }
  return 0;
}

void ref_acc(int index, int bank, long long *low, int *high) {
  *low = (long long)(uint64_t)acc[index][bank];
  *high = (int)(uint32_t)((acc[index][bank] >> 64) & 0xffff);
}

void ref_recomputed(int index, int bank, long long *low, int *high) {
  *low = (long long)(uint64_t)recomputed[index][bank];
  *high = (int)(uint32_t)((recomputed[index][bank] >> 64) & 0xffff);
}

/* full recomputation from prices and weights, returns a mask of (index, bank) that differ */
int ref_check(void) {
  memset(recomputed, 0, sizeof(recomputed));
  for (int l = 0; l < LANES; l++) {
    for (int s = 0; s < SLOTS; s++) {
      record_t *rec = &records[l][s];
      if (!rec->constituent) continue;
      int64_t price = prices[l][rec->price_row].price;
      for (int j = 0; j < MEMBERSHIPS; j++) {
        member_t m = rec->member[j];
        if (!m.valid) continue;
        for (int b = 0; b < BANKS; b++) {
          s128 product = (s128)price * (s128)weights[l][m.index][m.row][b];
          recomputed[m.index][b] = (recomputed[m.index][b] + (u128)product) & acc_mask;
        }
      }
    }
  }
  int differ = 0;
  for (int k = 0; k < MAX_INDICES; k++) {
    for (int b = 0; b < BANKS; b++) {
      if (recomputed[k][b] != acc[k][b]) differ |= 1 << (2 * k + b);
    }
  }
  return differ;
}

#ifdef __cplusplus
}
#endif
