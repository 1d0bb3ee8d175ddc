#include <stdio.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned long long u64;

enum { DATA_BITS = 48, CHECK_BITS = 7, ADDR_BITS = 14 };
enum { CLEAN = 0, CORRECTED = 1, UNCORRECTABLE = 2, POISONED = 3 };

/* columns as listed in the ECC chapter, check bit 0 in the lsb */
static const unsigned data_column[DATA_BITS] = {
    0x07, 0x0b, 0x13, 0x23, 0x43, 0x0d, 0x15, 0x25, 0x45, 0x19, 0x29, 0x49,
    0x31, 0x51, 0x61, 0x0e, 0x16, 0x26, 0x46, 0x1a, 0x2a, 0x4a, 0x32, 0x52,
    0x62, 0x1c, 0x2c, 0x4c, 0x34, 0x54, 0x64, 0x38, 0x58, 0x68, 0x70, 0x1f,
    0x2f, 0x4f, 0x37, 0x57, 0x67, 0x3b, 0x5b, 0x6d, 0x79, 0x76, 0x7a, 0x7c};

static const unsigned addr_column[ADDR_BITS] = {
    0x09, 0x11, 0x21, 0x41, 0x0a, 0x12, 0x22, 0x42, 0x0c, 0x14, 0x24, 0x44,
    0x78, 0x0f};

static u64 rng_state = 1;

void ref_seed(u64 seed) {
  rng_state = seed ? seed : 1;
}

/* splitmix64 */
u64 ref_random(void) {
  u64 z;
  rng_state += 0x9e3779b97f4a7c15ULL;
  z = rng_state;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static unsigned check_bits(u64 data, unsigned addr) {
  unsigned check = 0;
  int row;
  int bit;
  for (row = 0; row < CHECK_BITS; row++) {
    unsigned parity = 0;
    for (bit = 0; bit < DATA_BITS; bit++) {
      if (((data >> bit) & 1) && ((data_column[bit] >> row) & 1)) {
        parity ^= 1;
      }
    }
    for (bit = 0; bit < ADDR_BITS; bit++) {
      if (((addr >> bit) & 1) && ((addr_column[bit] >> row) & 1)) {
        parity ^= 1;
      }
    }
    check |= parity << row;
  }
  return check;
}

u64 ref_encode(u64 data, unsigned addr, int poison) {
  u64 mask = (1ULL << DATA_BITS) - 1;
  unsigned check = check_bits(data & mask, addr);
  if (poison) {
    check ^= 0x7f;
  }
  return (data & mask) | ((u64)check << DATA_BITS);
}

int ref_syndrome(u64 word, unsigned addr) {
  u64 data = word & ((1ULL << DATA_BITS) - 1);
  unsigned stored = (unsigned)(word >> DATA_BITS) & 0x7f;
  return (int)(stored ^ check_bits(data, addr));
}

int ref_decode(u64 word, unsigned addr, u64 *data) {
  unsigned syndrome = (unsigned)ref_syndrome(word, addr);
  int bit;
  *data = word & ((1ULL << DATA_BITS) - 1);
  if (syndrome == 0) {
    return CLEAN;
  }
  for (bit = 0; bit < DATA_BITS; bit++) {
    if (syndrome == data_column[bit]) {
      *data ^= 1ULL << bit;
      return CORRECTED;
    }
  }
  for (bit = 0; bit < CHECK_BITS; bit++) {
    if (syndrome == (1u << bit)) {
      return CORRECTED;
    }
  }
  if (syndrome == 0x7f) {
    return POISONED;
  }
  return UNCORRECTABLE;
}

static int weight(unsigned value) {
  int count = 0;
  while (value) {
    count += value & 1;
    value >>= 1;
  }
  return count;
}

/* zero sums among 1, 2, 3 and 4 fold columns, and column sanity */
int ref_fold_check(void) {
  int failures = 0;
  int zero[5] = {0, 0, 0, 0, 0};
  int i, j, k, l;
  for (i = 0; i < ADDR_BITS; i++) {
    if (addr_column[i] == 0 || weight(addr_column[i]) % 2 != 0) {
      printf("fold column %d (%02x) is zero or odd\n", i, addr_column[i]);
      failures++;
    }
    for (j = i + 1; j < ADDR_BITS; j++) {
      if ((addr_column[i] ^ addr_column[j]) == 0) {
        zero[2]++;
      }
      for (k = j + 1; k < ADDR_BITS; k++) {
        if ((addr_column[i] ^ addr_column[j] ^ addr_column[k]) == 0) {
          zero[3]++;
        }
        for (l = k + 1; l < ADDR_BITS; l++) {
          if ((addr_column[i] ^ addr_column[j] ^ addr_column[k] ^ addr_column[l]) == 0) {
            zero[4]++;
          }
        }
      }
    }
  }
  printf("fold columns: zero sums of 2: %d, of 3: %d, of 4: %d\n", zero[2], zero[3], zero[4]);
  return failures + zero[2] + zero[3];
}

/* addresses per fold value; returns the number of values whose count is not 256 */
int ref_fold_alias(void) {
  int count[128] = {0};
  unsigned addr;
  int value;
  int used = 0;
  int uneven = 0;
  for (addr = 0; addr < (1u << ADDR_BITS); addr++) {
    count[check_bits(0, addr)]++;
  }
  printf("addresses per fold value (value:count), unused values omitted\n");
  for (value = 0; value < 128; value++) {
    if (count[value] == 0) {
      continue;
    }
    if (weight((unsigned)value) % 2 != 0) {
      uneven++;
    }
    printf("  %02x:%d%s", value, count[value], (used % 8 == 7) ? "\n" : "");
    used++;
    if (count[value] != 256) {
      uneven++;
    }
  }
  printf("fold values used: %d of 128, odd or unequal: %d\n", used, uneven);
  return uneven + (used != 64);
}

#ifdef __cplusplus
}
#endif
