#include <stdint.h>
#include <stdio.h>

/* ranges of r0, a, e1, r1, e2 and r2 in the update arithmetic of the basis filter */
static const int64_t low[6] = {513, (int64_t)1 << 24, -39844936, 8388576, -6117, (int64_t)1 << 31};
static const int64_t high[6] = {1022, ((int64_t)1 << 25) - 1, 40763392, 16777152, 388534, (int64_t)1 << 32};
static const char *names[6] = {"r0", "a", "e1", "r1", "e2", "r2"};

/* 2^32.2, the bound on |x r2 - 2^64| that a relative error of 2^-31.8 gives */
#define MISS_LIMIT 4933621867ull

int main(void)
{
  int64_t seen_low[6], seen_high[6];
  uint64_t worst = 0, worst_x = 0, failures = 0;

  for (int n = 0; n < 6; n++) {
    seen_low[n] = INT64_MAX;
    seen_high[n] = INT64_MIN;
  }

  /* every product fits in 64 bits: a r0 < 2^35, r0 e1 < 2^36, x r1 < 2^57, r1 e2 < 2^43 */
  for (uint64_t x = 1ull << 32; x < 1ull << 33; x++) {
    int i = (int)(x >> 24 & 0xFF);
    int64_t v[6];
    __int128 miss;
    uint64_t size;

    v[0] = ((1 << 20) + 513 + 2 * i) / (2 * (513 + 2 * i));
    v[1] = (int64_t)(x >> 8);
    v[2] = ((int64_t)1 << 34) - v[1] * v[0];
    v[3] = v[0] * ((int64_t)1 << 14) + ((v[0] * v[2] + ((int64_t)1 << 19)) >> 20);
    v[4] = (((int64_t)1 << 56) - (int64_t)x * v[3]) >> 20;
    v[5] = v[3] * ((int64_t)1 << 8) + ((v[3] * v[4] + ((int64_t)1 << 27)) >> 28);

    for (int n = 0; n < 6; n++) {
      if (v[n] < seen_low[n])
        seen_low[n] = v[n];
      if (v[n] > seen_high[n])
        seen_high[n] = v[n];
      if (v[n] < low[n] || v[n] > high[n]) {
        if (failures++ < 10)
          printf("FAIL mantissa %llx: %s = %lld\n", (unsigned long long)x, names[n], (long long)v[n]);
      }
    }
    miss = (__int128)x * v[5] - ((__int128)1 << 64);
    size = (uint64_t)(miss < 0 ? -miss : miss);
    if (size > worst) {
      worst = size;
      worst_x = x;
    }
  }

  for (int n = 0; n < 6; n++)
    printf("%s: %lld to %lld\n", names[n], (long long)seen_low[n], (long long)seen_high[n]);
  printf("largest |x r2 - 2^64|: %llu at mantissa %llx, limit %llu\n", (unsigned long long)worst,
         (unsigned long long)worst_x, (unsigned long long)MISS_LIMIT);
  if (worst > MISS_LIMIT)
    failures++;
  printf("reciprocal: %s\n", failures ? "FAILED" : "passed");
  return failures ? 1 : 0;
}
