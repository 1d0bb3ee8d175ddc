#include <stdint.h>
#include <stdio.h>

#include "pcs_march.h"
#include "pcs_model.h"
#include "pcs_wrap.h"
#include "pcs_secded.h"
#include "../../sw/pcs_regs.h"

static int failures;
static int checks;

#define EXPECT(condition, ...)        \
  do {                                \
    checks++;                         \
    if (!(condition)) {               \
      failures++;                     \
      printf("selftest: ");           \
      printf(__VA_ARGS__);            \
      printf("\n");                   \
    }                                 \
  } while (0)

static int weight(unsigned value) {
  int count = 0;
  while (value) {
    count += value & 1u;
    value >>= 1;
  }
  return count;
}

static uint64_t next_random(uint64_t *state) {
  *state ^= *state >> 12;
  *state ^= *state << 25;
  *state ^= *state >> 27;
  return *state * 0x2545F4914F6CDD1Dull;
}

static void check_code(void) {
  static const int row_ones[7] = {25, 25, 24, 24, 24, 24, 24};
  int rows[7] = {0};
  int bit;
  int other;
  int row;
  uint64_t state = 0x1234567ull;
  int sample;

  /* matrix properties stated by the ECC document */
  for (bit = 0; bit < SECDED_DATA_BITS; bit++) {
    unsigned column = secded_data_column[bit];
    EXPECT(weight(column) == 3 || weight(column) == 5, "data column %d has weight %d", bit, weight(column));
    EXPECT(bit >= 35 ? weight(column) == 5 : weight(column) == 3, "data column %d out of order", bit);
    for (other = 0; other < bit; other++) {
      EXPECT(secded_data_column[other] != column, "data columns %d and %d equal", other, bit);
    }
    for (row = 0; row < 7; row++) {
      rows[row] += (column >> row) & 1u;
    }
  }
  for (row = 0; row < 7; row++) {
    EXPECT(rows[row] == row_ones[row], "row %d carries %d ones", row, rows[row]);
  }
  for (bit = 0; bit < SECDED_ADDR_BITS; bit++) {
    EXPECT(weight(secded_addr_column[bit]) % 2 == 0, "address column %d has odd weight", bit);
  }

  /* clean, single and double errors over random data */
  for (sample = 0; sample < 200; sample++) {
    uint64_t data = next_random(&state) & SECDED_DATA_MASK;
    unsigned addr = sample < 100 ? 0u : (unsigned)(next_random(&state) & 0x3FFFu);
    uint64_t word = secded_encode(data, addr);
    secded_result_t result = secded_decode(word, addr);
    EXPECT(result.state == PCS_STATE_CLEAN && result.data == data && result.syndrome == 0,
           "clean word decodes with state %u", result.state);
    for (bit = 0; bit < 55; bit++) {
      result = secded_decode(word ^ (1ull << bit), addr);
      EXPECT(result.state == PCS_STATE_CORRECTED && result.data == data,
             "single error at bit %d: state %u data %012llx", bit, result.state,
             (unsigned long long)result.data);
      EXPECT(result.syndrome == (bit < 48 ? secded_data_column[bit] : 1u << (bit - 48)),
             "single error at bit %d: syndrome 0x%02x", bit, result.syndrome);
      for (other = bit + 1; other < 55; other += 7) {
        result = secded_decode(word ^ (1ull << bit) ^ (1ull << other), addr);
        EXPECT(result.state == PCS_STATE_UNCORRECTABLE, "double error %d,%d: state %u", bit, other,
               result.state);
      }
    }
    result = secded_decode(secded_poison(data, addr), addr);
    EXPECT(result.state == PCS_STATE_POISONED && result.data == data && result.syndrome == 0x7F,
           "poison decodes with state %u", result.state);
    result = secded_decode(secded_poison(data, addr) ^ (1ull << (sample % 55)), addr);
    EXPECT(result.state == PCS_STATE_UNCORRECTABLE, "single error on poison: state %u", result.state);
  }

  /* cleared words and the address fold */
  EXPECT(secded_encode(0, 0) == 0, "cleared bank word is not zero");
  EXPECT(secded_encode(0, 5) == ((uint64_t)(0x09 ^ 0x21) << 48), "fold of address 5");
  for (sample = 0; sample < 500; sample++) {
    unsigned addr = (unsigned)(next_random(&state) & 0x3FFFu);
    unsigned first = (unsigned)(next_random(&state) % 14);
    unsigned second = (unsigned)(next_random(&state) % 14);
    unsigned third = (unsigned)(next_random(&state) % 14);
    unsigned other_addr = addr ^ (1u << first);
    uint64_t word = secded_encode(next_random(&state) & SECDED_DATA_MASK, addr);
    EXPECT(secded_decode(word, other_addr).state == PCS_STATE_UNCORRECTABLE, "fold, one address bit");
    if (second != first) {
      other_addr ^= 1u << second;
      EXPECT(secded_decode(word, other_addr).state == PCS_STATE_UNCORRECTABLE, "fold, two address bits");
      if (third != first && third != second) {
        other_addr ^= 1u << third;
        EXPECT(secded_decode(word, other_addr).state == PCS_STATE_UNCORRECTABLE,
               "fold, three address bits");
      }
    }
  }
  EXPECT(secded_decode(secded_encode(0x123, 0), 0x33).state == PCS_STATE_CLEAN,
         "addresses differing in bits 0, 1, 4 and 5 alias");
}

static void beat(int channel, unsigned seq, int word, uint64_t bins, unsigned state, uint64_t ref_bins,
                 unsigned ref_state, int last, int invalid, long long cycle) {
  unsigned d0 = (unsigned)bins;
  unsigned d1 = (unsigned)((bins >> 32) & 0xFFFFu) | (unsigned)((ref_bins & 0xFFFFu) << 16);
  unsigned d2 = (unsigned)(ref_bins >> 16);
  unsigned d3 = state | (ref_state << 2) | ((unsigned)word << 4);
  pcs_model_beat(channel, (long long)(seq | ((unsigned)invalid << 16)), last, (int)d0, (int)d1, (int)d2, (int)d3,
                 cycle);
}

static void apb_write(int addr, unsigned data, long long cycle) {
  pcs_model_apb(1, addr, (int)data, 0xF, 0, 0, cycle);
}

/* bin maps in the CH_BIN_MAP format */
#define MAP_REG(k, z, f, w) ((unsigned)(k) | (unsigned)(z) << 4 | (unsigned)(f) << 8 | (unsigned)(w) << 16)
#define LENGTH_CODE_1024 0
#define LENGTH_CODE_2048 1
#define LENGTH_CODE_4096 2
#define BIN_MAP_ADDR(c) (0x900 + 4 * (c))
#define ACTIVE_MAP_ADDR(c) (0x940 + 4 * (c))

typedef struct {
  unsigned map;
  int length_code;
  int time;
  int bin;
} map_case_t;

typedef struct {
  unsigned map;
  int length_code;
  int bin;
  int source;
} source_case_t;

/* bins worked out from the definition: B = 4096 >> k, F = L - B with zoom on, W with its low f bits zero */
static const map_case_t map_cases[] = {
    /* L 4,096, k 1, f 0, W 1000: 2,048 bins of 1 ns and 2,048 of 62.5 ps from W */
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 0, 0},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 999, 62},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 1000, 2048},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 3047, 4095},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 3048, 190},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 32767, 2047},
    /* L 1,024, k 2, zoom off: 1,024 bins of 2 ns, whatever f and W */
    {MAP_REG(2, 0, 3, 0x1234), LENGTH_CODE_1024, 0, 0},
    {MAP_REG(2, 0, 3, 0x1234), LENGTH_CODE_1024, 31, 0},
    {MAP_REG(2, 0, 3, 0x1234), LENGTH_CODE_1024, 32, 1},
    {MAP_REG(2, 0, 3, 0x1234), LENGTH_CODE_1024, 0x1234, 145},
    {MAP_REG(2, 0, 3, 0x1234), LENGTH_CODE_1024, 32767, 1023},
    /* L 1,024, k 0, zoom on: B = 4,096 >= L, no fine region, range reject from bin 1,024 */
    {MAP_REG(0, 1, 0, 0), LENGTH_CODE_1024, 0, 0},
    {MAP_REG(0, 1, 2, 0), LENGTH_CODE_1024, 8191, 1023},
    {MAP_REG(0, 1, 2, 0), LENGTH_CODE_1024, 8192, -1},
    {MAP_REG(0, 1, 0, 9000), LENGTH_CODE_1024, 9000, -1},
    /* F = 0 with B = L: zoom has no effect */
    {MAP_REG(1, 1, 0, 100), LENGTH_CODE_2048, 100, 6},
    {MAP_REG(1, 1, 0, 100), LENGTH_CODE_2048, 32767, 2047},
    {MAP_REG(2, 1, 0, 0), LENGTH_CODE_1024, 0, 0},
    {MAP_REG(2, 1, 0, 0), LENGTH_CODE_1024, 32767, 1023},
    /* F < 0 (B > L): coarse bins only, range reject past L */
    {MAP_REG(1, 1, 0, 0), LENGTH_CODE_1024, 0, 0},
    {MAP_REG(1, 1, 0, 0), LENGTH_CODE_1024, 16383, 1023},
    {MAP_REG(1, 1, 0, 0), LENGTH_CODE_1024, 16384, -1},
    /* L 2,048, k 2, f 0, W 0: fine bins from t = 0 */
    {MAP_REG(2, 1, 0, 0), LENGTH_CODE_2048, 0, 1024},
    {MAP_REG(2, 1, 0, 0), LENGTH_CODE_2048, 1023, 2047},
    {MAP_REG(2, 1, 0, 0), LENGTH_CODE_2048, 1024, 32},
    /* k 0 at L 4,096 has no fine region */
    {MAP_REG(0, 1, 0, 4661), LENGTH_CODE_4096, 4661, 582},
    {MAP_REG(0, 1, 3, 4661), LENGTH_CODE_4096, 32767, 4095},
    /* every k from 1 and every f, W 4,661 written unaligned (4,661, 4,660, 4,660, 4,656 in force):
       W - 1, W, the last tick of the window and one past it */
    {MAP_REG(1, 1, 0, 4661), LENGTH_CODE_4096, 4660, 291},
    {MAP_REG(1, 1, 0, 4661), LENGTH_CODE_4096, 4661, 2048},
    {MAP_REG(1, 1, 0, 4661), LENGTH_CODE_4096, 6708, 4095},
    {MAP_REG(1, 1, 0, 4661), LENGTH_CODE_4096, 6709, 419},
    {MAP_REG(1, 1, 1, 4661), LENGTH_CODE_4096, 4659, 291},
    {MAP_REG(1, 1, 1, 4661), LENGTH_CODE_4096, 4660, 2048},
    {MAP_REG(1, 1, 1, 4661), LENGTH_CODE_4096, 4661, 2048},
    {MAP_REG(1, 1, 1, 4661), LENGTH_CODE_4096, 8755, 4095},
    {MAP_REG(1, 1, 1, 4661), LENGTH_CODE_4096, 8756, 547},
    {MAP_REG(1, 1, 2, 4661), LENGTH_CODE_4096, 4659, 291},
    {MAP_REG(1, 1, 2, 4661), LENGTH_CODE_4096, 4660, 2048},
    {MAP_REG(1, 1, 2, 4661), LENGTH_CODE_4096, 4665, 2049},
    {MAP_REG(1, 1, 2, 4661), LENGTH_CODE_4096, 12851, 4095},
    {MAP_REG(1, 1, 2, 4661), LENGTH_CODE_4096, 12852, 803},
    {MAP_REG(1, 1, 3, 4661), LENGTH_CODE_4096, 4655, 290},
    {MAP_REG(1, 1, 3, 4661), LENGTH_CODE_4096, 4656, 2048},
    {MAP_REG(1, 1, 3, 4661), LENGTH_CODE_4096, 21039, 4095},
    {MAP_REG(1, 1, 3, 4661), LENGTH_CODE_4096, 21040, 1315},
    {MAP_REG(2, 1, 0, 4661), LENGTH_CODE_4096, 4660, 145},
    {MAP_REG(2, 1, 0, 4661), LENGTH_CODE_4096, 4661, 1024},
    {MAP_REG(2, 1, 0, 4661), LENGTH_CODE_4096, 7732, 4095},
    {MAP_REG(2, 1, 0, 4661), LENGTH_CODE_4096, 7733, 241},
    {MAP_REG(2, 1, 1, 4661), LENGTH_CODE_4096, 4659, 145},
    {MAP_REG(2, 1, 1, 4661), LENGTH_CODE_4096, 4660, 1024},
    {MAP_REG(2, 1, 1, 4661), LENGTH_CODE_4096, 10803, 4095},
    {MAP_REG(2, 1, 1, 4661), LENGTH_CODE_4096, 10804, 337},
    {MAP_REG(2, 1, 2, 4661), LENGTH_CODE_4096, 4659, 145},
    {MAP_REG(2, 1, 2, 4661), LENGTH_CODE_4096, 4660, 1024},
    {MAP_REG(2, 1, 2, 4661), LENGTH_CODE_4096, 16947, 4095},
    {MAP_REG(2, 1, 2, 4661), LENGTH_CODE_4096, 16948, 529},
    {MAP_REG(2, 1, 3, 4661), LENGTH_CODE_4096, 4655, 145},
    {MAP_REG(2, 1, 3, 4661), LENGTH_CODE_4096, 4656, 1024},
    {MAP_REG(2, 1, 3, 4661), LENGTH_CODE_4096, 4673, 1026},
    {MAP_REG(2, 1, 3, 4661), LENGTH_CODE_4096, 29231, 4095},
    {MAP_REG(2, 1, 3, 4661), LENGTH_CODE_4096, 29232, 913},
    {MAP_REG(3, 1, 0, 4661), LENGTH_CODE_4096, 4660, 72},
    {MAP_REG(3, 1, 0, 4661), LENGTH_CODE_4096, 4661, 512},
    {MAP_REG(3, 1, 0, 4661), LENGTH_CODE_4096, 8244, 4095},
    {MAP_REG(3, 1, 0, 4661), LENGTH_CODE_4096, 8245, 128},
    {MAP_REG(3, 1, 1, 4661), LENGTH_CODE_4096, 4659, 72},
    {MAP_REG(3, 1, 1, 4661), LENGTH_CODE_4096, 4660, 512},
    {MAP_REG(3, 1, 1, 4661), LENGTH_CODE_4096, 11827, 4095},
    {MAP_REG(3, 1, 1, 4661), LENGTH_CODE_4096, 11828, 184},
    {MAP_REG(3, 1, 2, 4661), LENGTH_CODE_4096, 4659, 72},
    {MAP_REG(3, 1, 2, 4661), LENGTH_CODE_4096, 4660, 512},
    {MAP_REG(3, 1, 2, 4661), LENGTH_CODE_4096, 18995, 4095},
    {MAP_REG(3, 1, 2, 4661), LENGTH_CODE_4096, 18996, 296},
    /* k 3, f 3: the window reaches past t = 32,767, the last tick lands in fine bin 3,513 */
    {MAP_REG(3, 1, 3, 4661), LENGTH_CODE_4096, 4655, 72},
    {MAP_REG(3, 1, 3, 4661), LENGTH_CODE_4096, 4656, 512},
    {MAP_REG(3, 1, 3, 4661), LENGTH_CODE_4096, 32767, 4025},
    /* a window at the end of the range with zoom off and on */
    {MAP_REG(3, 0, 3, 32767), LENGTH_CODE_4096, 32767, 511},
    {MAP_REG(3, 1, 0, 32767), LENGTH_CODE_4096, 32766, 511},
    {MAP_REG(3, 1, 0, 32767), LENGTH_CODE_4096, 32767, 512},
    {MAP_REG(3, 1, 3, 32767), LENGTH_CODE_4096, 32759, 511},
    {MAP_REG(3, 1, 3, 32767), LENGTH_CODE_4096, 32760, 512},
};

/* reference bins as coarse bin index (word << 2 | lane), or -1 for a fine bin starting at or past
   t = 32,768 */
static const source_case_t source_cases[] = {
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 100, 100},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 2047, 2047},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 2048, 62},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 4095, 190},
    {MAP_REG(1, 1, 0, 1000), LENGTH_CODE_4096, 4096, -1},
    /* a fine word across two reference words: s = 1,022 to 1,025 */
    {MAP_REG(1, 1, 0, 1022), LENGTH_CODE_4096, 2048, 63},
    {MAP_REG(1, 1, 0, 1022), LENGTH_CODE_4096, 2049, 63},
    {MAP_REG(1, 1, 0, 1022), LENGTH_CODE_4096, 2050, 64},
    {MAP_REG(1, 1, 0, 1022), LENGTH_CODE_4096, 2051, 64},
    /* W written unaligned: f 2 takes 4,660, so bin 1,034 starts at 4,700 */
    {MAP_REG(2, 1, 2, 4661), LENGTH_CODE_4096, 1034, 146},
    {MAP_REG(2, 1, 2, 4661), LENGTH_CODE_4096, 1023, 1023},
    /* past the end of the range */
    {MAP_REG(3, 1, 3, 4661), LENGTH_CODE_4096, 4025, 511},
    {MAP_REG(3, 1, 3, 4661), LENGTH_CODE_4096, 4026, -1},
    {MAP_REG(3, 1, 3, 4661), LENGTH_CODE_4096, 4095, -1},
    {MAP_REG(2, 1, 1, 32000), LENGTH_CODE_2048, 1407, 1023},
    {MAP_REG(2, 1, 1, 32000), LENGTH_CODE_2048, 1408, -1},
    /* no fine region: every bin is its own reference bin */
    {MAP_REG(0, 1, 0, 4661), LENGTH_CODE_4096, 1234, 1234},
    {MAP_REG(2, 0, 3, 100), LENGTH_CODE_1024, 1023, 1023},
    {MAP_REG(1, 1, 0, 0), LENGTH_CODE_2048, 2047, 2047},
};

/* the beat of a zoomed slot from the rule of the specification, over a reference store in which coarse
   reference bin c of channel 0 holds c: each fine bin carries the coarse bin that holds its start */
typedef struct {
  uint64_t ref_bins;
  int reads;
  int words[4];
} zoom_beat_t;

static zoom_beat_t zoom_beat(int k, int z, int f, int window, int length, int word) {
  zoom_beat_t result = {0, 0, {0, 0, 0, 0}};
  int coarse = 4096 >> k;
  int fine = z && length > coarse ? length - coarse : 0;
  int start_window = window & ~((1 << f) - 1);
  int lane;
  if (fine == 0 || 4 * word < coarse) {
    for (lane = 0; lane < 4; lane++) {
      result.ref_bins |= (uint64_t)(4 * word + lane) << (12 * lane);
    }
    result.reads = 1;
    result.words[0] = word;
    return result;
  }
  for (lane = 0; lane < 4; lane++) {
    int start = start_window + ((4 * word + lane - coarse) << f);
    if (start < 32768) {
      result.ref_bins |= (uint64_t)(start >> (k + 3)) << (12 * lane);
      if (result.reads == 0 || result.words[result.reads - 1] != start >> (k + 5)) {
        result.words[result.reads++] = start >> (k + 5);
      }
    }
  }
  return result;
}

static long long zoom_beat_send(unsigned seq, unsigned user_map, int word, int words, uint64_t bins,
                                zoom_beat_t expected, int corrupt_word, long long cycle) {
  unsigned ref_state = 0;
  int read;
  unsigned d0 = (unsigned)bins;
  unsigned d1;
  unsigned d2;
  unsigned d3;
  for (read = 0; read < expected.reads; read++) {
    ref_state |= expected.words[read] == corrupt_word ? PCS_STATE_CORRECTED : 0u;
  }
  d1 = (unsigned)((bins >> 32) & 0xFFFFu) | (unsigned)((expected.ref_bins & 0xFFFFu) << 16);
  d2 = (unsigned)(expected.ref_bins >> 16);
  d3 = (ref_state << 2) | ((unsigned)word << 4);
  pcs_model_beat(0, (long long)seq | (long long)user_map << 17, word == words - 1, (int)d0, (int)d1, (int)d2,
                 (int)d3, cycle);
  return cycle + 1;
}

static void check_zoom_slots(void) {
  long long cycle = 2000;
  long long start;
  int word;
  int lane;
  int taken;
  int errors;
  zoom_beat_t expected;
  /* {W 1022, f 1, zoom, k 1} as it travels in tuser */
  unsigned user_map = 1u | 1u << 2 | 1u << 3 | 1022u << 5;
  unsigned user_far = 3u | 1u << 2 | 3u << 3 | 4656u << 5;
  uint64_t hist[1024] = {0};
  uint64_t flipped;

  pcs_model_configure(1, 2, 1200);
  pcs_model_set_verbose(-1);
  pcs_model_reset(0);
  pcs_model_reset(1);
  pcs_model_report_clear();

  /* coarse reference bin c holds c */
  for (word = 0; word < 1024; word++) {
    uint64_t data = 0;
    for (lane = 0; lane < 4; lane++) {
      data |= (uint64_t)(4 * word + lane) << (12 * lane);
    }
    pcs_model_ref_poke(word, pcs_model_encode((long long)data, word), 1500);
  }
  apb_write((int)PCS_CH_CFG_OFFSET(0), PCS_LENGTH_4096 << 1 | 1, cycle++);
  apb_write((int)PCS_COMMIT_OFFSET, 1, cycle++);

  /* a map written in the cycle of the slot start is not in force for that slot */
  pcs_model_boundary(0, cycle);
  apb_write(BIN_MAP_ADDR(0), MAP_REG(1, 1, 1, 1023), cycle);
  start = cycle;
  pcs_model_apb(0, ACTIVE_MAP_ADDR(0), 0, 0, 0, 0, start + 3);
  EXPECT(pcs_model_errors() == 0, "map written in the boundary cycle: %s", pcs_model_first_error());
  pcs_model_apb(0, BIN_MAP_ADDR(0), 0, 0, (int)MAP_REG(1, 1, 1, 1022), 0, start + 10);
  EXPECT(pcs_model_errors() == 0, "low f bits of W stored: %s", pcs_model_first_error());
  pcs_model_apb(0, BIN_MAP_ADDR(0), 0, 0, (int)MAP_REG(1, 1, 1, 1023), 0, start + 13);
  EXPECT(pcs_model_errors() == 1, "map read with its low W bit set accepted");
  pcs_model_clear_errors();

  /* byte strobes: byte 0 alone sets k 2 and zoom off, and a write to the read-only view is an error */
  pcs_model_apb(1, BIN_MAP_ADDR(0), 0x2, 0x1, 0, 0, start + 20);
  pcs_model_apb(0, BIN_MAP_ADDR(0), 0, 0, (int)MAP_REG(2, 0, 1, 1022), 0, start + 23);
  EXPECT(pcs_model_map_next(0) == (int)MAP_REG(2, 0, 1, 1022), "map for the next boundary 0x%08x",
         (unsigned)pcs_model_map_next(0));
  pcs_model_apb(1, ACTIVE_MAP_ADDR(0), 0, 0xF, 0, 1, start + 26);
  EXPECT(pcs_model_errors() == 0, "map strobes or read-only view: %s", pcs_model_first_error());
  apb_write(BIN_MAP_ADDR(0), MAP_REG(1, 1, 1, 1023), start + 30);
  EXPECT(pcs_model_map_next(0) == (int)MAP_REG(1, 1, 1, 1022), "map for the next boundary 0x%08x",
         (unsigned)pcs_model_map_next(0));

  /* slot 1 takes the map; the view may lag by two cycles */
  cycle = start + 100;
  pcs_model_boundary(0, cycle);
  pcs_model_apb(0, ACTIVE_MAP_ADDR(0), 0, 0, 0, 0, cycle + 2);
  pcs_model_apb(0, ACTIVE_MAP_ADDR(0), 0, 0, (int)MAP_REG(1, 1, 1, 1022), 0, cycle + 2);
  pcs_model_apb(0, ACTIVE_MAP_ADDR(0), 0, 0, (int)MAP_REG(1, 1, 1, 1022), 0, cycle + 3);
  EXPECT(pcs_model_errors() == 0, "map in force: %s", pcs_model_first_error());
  pcs_model_apb(0, ACTIVE_MAP_ADDR(0), 0, 0, 0, 0, cycle + 3);
  EXPECT(pcs_model_errors() == 1, "old map in force shown three cycles after the slot start");
  pcs_model_clear_errors();

  /* events under k 1, f 1 and W 1022: W - 1, W, W + 1, W + 2, the last tick, one past, the last time */
  pcs_model_event_time(0, 1021, cycle + 10);
  pcs_model_event_time(0, 1022, cycle + 11);
  pcs_model_event_time(0, 1023, cycle + 12);
  pcs_model_event_time(0, 1024, cycle + 13);
  pcs_model_event_time(0, 1022 + 4095, cycle + 14);
  pcs_model_event_time(0, 1022 + 4096, cycle + 15);
  pcs_model_event_time(0, 32767, cycle + 16);
  hist[15] = 1ull << 36;
  hist[512] = 2ull | 1ull << 12;
  hist[1023] = 1ull << 36;
  hist[79] = 1ull << 36;
  hist[511] = 1ull << 36;

  /* the packet of slot 0, unmapped, sent while slot 1 accumulates */
  for (word = 0; word < 1024; word++) {
    expected = zoom_beat(0, 0, 0, 0, 4096, word);
    zoom_beat_send(0, 0, word, 1024, 0, expected, -1, cycle + 100 + word);
  }
  EXPECT(pcs_model_errors() == 0, "unmapped packet: %s", pcs_model_first_error());

  /* a corrected reference word 20, read by the coarse beat of word 20 and by nine fine beats */
  flipped = (uint64_t)pcs_model_ref_word(20) ^ (1ull << 5);
  pcs_model_ref_poke(20, (long long)flipped, cycle + 1500);
  cycle += 2000;
  pcs_model_boundary(0, cycle);
  expected = zoom_beat(1, 1, 1, 1023, 4096, 544);
  EXPECT(expected.reads == 2 && expected.words[0] == 19 && expected.words[1] == 20 &&
             expected.ref_bins == (79ull | 80ull << 12 | 80ull << 24 | 80ull << 36),
         "fine word 544 worked out as reference words 19 and 20");
  expected = zoom_beat(1, 1, 1, 1023, 4096, 512);
  EXPECT(expected.reads == 2 && expected.ref_bins == (63ull | 64ull << 12 | 64ull << 24 | 64ull << 36),
         "fine word 512 worked out as reference bins 63, 64, 64, 64");
  for (word = 0; word < 1024; word++) {
    expected = zoom_beat(1, 1, 1, 1023, 4096, word);
    zoom_beat_send(1, user_map, word, 1024, hist[word], expected, 20, cycle + 10 + word);
  }
  EXPECT(pcs_model_errors() == 0, "zoomed packet: %s", pcs_model_first_error());
  EXPECT(pcs_model_zoom_stat(MODEL_ZOOM_FINE_BEATS) == 512 && pcs_model_zoom_stat(MODEL_ZOOM_TWO_READ_BEATS) == 64 &&
             pcs_model_zoom_stat(MODEL_ZOOM_NO_READ_BEATS) == 0,
         "fine beats %lld, two reads %lld, none %lld", pcs_model_zoom_stat(MODEL_ZOOM_FINE_BEATS),
         pcs_model_zoom_stat(MODEL_ZOOM_TWO_READ_BEATS), pcs_model_zoom_stat(MODEL_ZOOM_NO_READ_BEATS));
  EXPECT(pcs_model_zoom_stat(MODEL_ZOOM_FINE_EVENTS) == 4 && pcs_model_zoom_stat(MODEL_ZOOM_COARSE_ZOOMED) == 3 &&
             pcs_model_zoom_stat(MODEL_ZOOM_RANGE_ZOOMED) == 0,
         "fine events %lld, coarse events %lld, range rejects %lld", pcs_model_zoom_stat(MODEL_ZOOM_FINE_EVENTS),
         pcs_model_zoom_stat(MODEL_ZOOM_COARSE_ZOOMED), pcs_model_zoom_stat(MODEL_ZOOM_RANGE_ZOOMED));
  for (taken = 0; pcs_model_report_take((int)PCS_CLASS_REF_CE, (int)PCS_MEMORY_REF, 20,
                                        pcs_model_decode_syndrome((long long)flipped, 20));
       taken++) {
  }
  EXPECT(taken == 10 && pcs_model_class_count((int)PCS_CLASS_REF_CE) == 10,
         "reference word 20 read by ten beats gave %d reports, %lld counted", taken,
         pcs_model_class_count((int)PCS_CLASS_REF_CE));

  /* slot 2 keeps the map: a beat with the wrong map and a fine beat with a wrong reference bin are caught */
  pcs_model_ref_poke(20, pcs_model_encode((long long)pcs_model_decode_data((long long)flipped, 20), 20), cycle + 1100);
  apb_write(BIN_MAP_ADDR(0), MAP_REG(3, 1, 3, 4661), cycle + 1200);
  cycle += 2000;
  pcs_model_boundary(0, cycle);
  for (word = 0; word < 1024; word++) {
    expected = zoom_beat(1, 1, 1, 1023, 4096, word);
    if (word == 700) {
      expected.ref_bins ^= 1ull << 40;
    }
    zoom_beat_send(2, word == 3 ? user_map ^ 1u : user_map, word, 1024, 0, expected, -1, cycle + 10 + word);
  }
  errors = pcs_model_errors();
  EXPECT(errors == 2, "wrong map and wrong fine reference bin gave %d errors", errors);
  pcs_model_clear_errors();

  /* slot 3: k 3, f 3, W 4,656, a window past the end of the range */
  cycle += 2000;
  pcs_model_boundary(0, cycle);
  expected = zoom_beat(3, 1, 3, 4661, 4096, 1006);
  EXPECT(expected.reads == 1 && expected.ref_bins == (511ull | 511ull << 12), "word 1006 worked out as 511, 511, 0, 0");
  expected = zoom_beat(3, 1, 3, 4661, 4096, 1007);
  EXPECT(expected.reads == 0 && expected.ref_bins == 0, "word 1007 worked out with no reads");
  for (word = 0; word < 1024; word++) {
    expected = zoom_beat(3, 1, 3, 4661, 4096, word);
    zoom_beat_send(3, user_far, word, 1024, 0, expected, -1, cycle + 10 + word);
  }
  EXPECT(pcs_model_errors() == 0, "packet with a window past the range: %s", pcs_model_first_error());
  EXPECT(pcs_model_zoom_stat(MODEL_ZOOM_FINE_BEATS) == 512 * 2 + 896 &&
             pcs_model_zoom_stat(MODEL_ZOOM_TWO_READ_BEATS) == 64 * 2 + 109 &&
             pcs_model_zoom_stat(MODEL_ZOOM_NO_READ_BEATS) == 17,
         "fine beats %lld, two reads %lld, none %lld", pcs_model_zoom_stat(MODEL_ZOOM_FINE_BEATS),
         pcs_model_zoom_stat(MODEL_ZOOM_TWO_READ_BEATS), pcs_model_zoom_stat(MODEL_ZOOM_NO_READ_BEATS));

  /* slots 1 to 5 mapped, with three changes of map; a range reject in a mapped slot */
  apb_write((int)PCS_CH_CFG_OFFSET(0), PCS_LENGTH_1024 << 1 | 1, cycle + 1100);
  apb_write((int)PCS_COMMIT_OFFSET, 1, cycle + 1103);
  apb_write(BIN_MAP_ADDR(0), MAP_REG(0, 1, 0, 0), cycle + 1106);
  cycle += 2000;
  pcs_model_boundary(0, cycle);
  pcs_model_event_time(0, 8191, cycle + 1);
  pcs_model_event_time(0, 8192, cycle + 2);
  pcs_model_event_time(0, 0, cycle + 3);
  EXPECT(pcs_model_zoom_stat(MODEL_ZOOM_MAPPED_SLOTS) == 5 && pcs_model_zoom_stat(MODEL_ZOOM_MAP_CHANGES) == 3 &&
             pcs_model_zoom_stat(MODEL_ZOOM_RANGE_ZOOMED) == 1 && pcs_model_zoom_stat(MODEL_ZOOM_COARSE_ZOOMED) == 5,
         "mapped slots %lld, changes %lld, range rejects %lld, coarse events %lld",
         pcs_model_zoom_stat(MODEL_ZOOM_MAPPED_SLOTS), pcs_model_zoom_stat(MODEL_ZOOM_MAP_CHANGES),
         pcs_model_zoom_stat(MODEL_ZOOM_RANGE_ZOOMED), pcs_model_zoom_stat(MODEL_ZOOM_COARSE_ZOOMED));

  /* reset clears the map and the view */
  pcs_model_reset(cycle + 100);
  pcs_model_reset(cycle + 101);
  pcs_model_apb(0, BIN_MAP_ADDR(0), 0, 0, 0, 0, cycle + 200);
  pcs_model_apb(0, ACTIVE_MAP_ADDR(0), 0, 0, 0, 0, cycle + 203);
  EXPECT(pcs_model_errors() == 0 && pcs_model_map_next(0) == 0, "map after reset: %s", pcs_model_first_error());
  pcs_model_clear_errors();
  pcs_model_report_clear();
}

static void check_map_definition(void) {
  size_t index;
  for (index = 0; index < sizeof(map_cases) / sizeof(map_cases[0]); index++) {
    const map_case_t *item = &map_cases[index];
    int bin = pcs_model_map_bin((int)item->map, item->length_code, item->time);
    EXPECT(bin == item->bin, "map 0x%08x length code %d time %d: bin %d, worked out %d", item->map,
           item->length_code, item->time, bin, item->bin);
  }
  for (index = 0; index < sizeof(source_cases) / sizeof(source_cases[0]); index++) {
    const source_case_t *item = &source_cases[index];
    int source = pcs_model_ref_source((int)item->map, item->length_code, item->bin);
    EXPECT(source == item->source, "map 0x%08x length code %d bin %d: reference bin %d, worked out %d", item->map,
           item->length_code, item->bin, source, item->source);
  }
}

/* transparent test patterns against the table of the interface specification */
static void check_tte_patterns(void) {
  static const uint64_t background[7] = {0x00000000000000ull, 0x6AAAAAAAAAAAAAull, 0x0CCCCCCCCCCCCCull,
                                         0x30F0F0F0F0F0F0ull, 0x00FF00FF00FF00ull, 0x3F0000FFFF0000ull,
                                         0x3FFFFF00000000ull};
  static const uint64_t inverse[7] = {0x7DFFFFFFFFFFFFull, 0x11555555555555ull, 0x7B333333333333ull,
                                      0x5F0F0F0F0F0F0Full, 0x5F00FF00FF00FFull, 0x00FFFF0000FFFFull,
                                      0x410000FFFFFFFFull};
  static const unsigned background_syndrome[7] = {0x00, 0x4E, 0x3C, 0x74, 0x72, 0x71, 0x03};
  static const unsigned inverse_syndrome[7] = {0x7E, 0x36, 0x48, 0x18, 0x2E, 0x4D, 0x7E};
  uint64_t state = 0x5eed7e57ull;
  int index;
  int sample;
  int bit;
  for (index = 0; index < 7; index++) {
    uint64_t patterns[2];
    unsigned syndromes[2];
    int kind;
    patterns[0] = (uint64_t)pcs_model_tte_pattern(index, 0);
    patterns[1] = (uint64_t)pcs_model_tte_pattern(index, 1);
    syndromes[0] = background_syndrome[index];
    syndromes[1] = inverse_syndrome[index];
    EXPECT(patterns[0] == background[index], "transparent background %d is %014llx", index,
           (unsigned long long)patterns[0]);
    EXPECT(patterns[1] == inverse[index], "transparent inverse %d is %014llx", index,
           (unsigned long long)patterns[1]);
    for (kind = 0; kind < 2; kind++) {
      if (index == 0 && kind == 0) {
        continue;
      }
      /* a test state of a clean word, at its own address and through one wrong address bit */
      for (sample = 0; sample < 64; sample++) {
        uint64_t data = next_random(&state) & SECDED_DATA_MASK;
        unsigned addr = (unsigned)next_random(&state) & 0x3FFFu;
        uint64_t word = secded_encode(data, addr) ^ patterns[kind];
        EXPECT(secded_decode(word, addr).syndrome == syndromes[kind],
               "pattern %d.%d gives syndrome 0x%02x", index, kind, secded_decode(word, addr).syndrome);
        EXPECT(secded_decode(word, addr).state == PCS_STATE_UNCORRECTABLE, "pattern %d.%d at its own address",
               index, kind);
        for (bit = 0; bit < SECDED_ADDR_BITS; bit++) {
          EXPECT(secded_decode(word, addr ^ (1u << bit)).state == PCS_STATE_UNCORRECTABLE,
                 "pattern %d.%d through address bit %d", index, kind, bit);
        }
      }
    }
  }
}

static void check_histograms(void) {
  long long cycle = 2000;
  int event;
  int word;
  uint64_t expected[256] = {0};
  int errors;

  pcs_model_configure(1, 2, 1200);
  pcs_model_set_verbose(-1);
  pcs_model_reset(0);
  pcs_model_reset(1);

  /* events before the first boundary, then 1,024 bins from the first slot on */
  pcs_model_event(0, 3, cycle++);
  apb_write((int)PCS_CH_CFG_OFFSET(0), PCS_LENGTH_1024 << 1 | 1, cycle++);
  apb_write((int)PCS_COMMIT_OFFSET, 1, cycle++);
  pcs_model_boundary(0, cycle);
  EXPECT(pcs_model_open_seq(0) == 0, "first slot has sequence %d", pcs_model_open_seq(0));

  /* saturation, range and a poisoned burst */
  for (event = 0; event < 4100; event++) {
    pcs_model_event(0, 5, cycle++);
  }
  expected[1] = 0xFFFull << 12;
  pcs_model_event(0, 1023, cycle++);
  expected[255] = 1ull << 36;
  pcs_model_event(0, 1024, cycle++);
  pcs_model_event(0, 4095, cycle++);
  pcs_model_event(0, 40, cycle++);
  pcs_model_event(0, 41, cycle++);
  expected[10] = 1ull | (1ull << 12);
  pcs_model_hist_flip(0, 10, (1ull << 3) | (1ull << 50), cycle);
  expected[10] ^= 1ull << 3;
  for (event = 0; event < 4; event++) {
    pcs_model_event(0, 42, cycle++);
  }
  pcs_model_hist_flip(0, 20, 1ull << 7, cycle);
  expected[20] = 0;
  cycle += 100;
  pcs_model_boundary(0, cycle);
  EXPECT(pcs_model_outstanding() == 1, "one packet outstanding, model says %d", pcs_model_outstanding());

  for (word = 0; word < 256; word++) {
    unsigned state = word == 10 ? PCS_STATE_POISONED : (word == 20 ? PCS_STATE_CORRECTED : PCS_STATE_CLEAN);
    beat(0, 0, word, expected[word], state, 0, 0, word == 255, word == 255, cycle + 10 + word);
  }
  EXPECT(pcs_model_errors() == 0, "expected packet flagged: %s", pcs_model_first_error());
  EXPECT(pcs_model_outstanding() == 0, "packet still outstanding");
  EXPECT(pcs_model_expect(0, MODEL_ACCEPTED) == 4100 + 1 + 2 + 4, "accepted %lld",
         pcs_model_expect(0, MODEL_ACCEPTED));
  EXPECT(pcs_model_expect(0, MODEL_REJ_RANGE) == 2, "range rejects %lld", pcs_model_expect(0, MODEL_REJ_RANGE));
  EXPECT(pcs_model_expect(0, MODEL_REJ_NOSLOT) == 1, "no-slot rejects");
  EXPECT(pcs_model_expect(0, MODEL_POISON_HITS) == 4, "poisoned hits %lld",
         pcs_model_expect(0, MODEL_POISON_HITS));
  EXPECT(pcs_model_class_count(PCS_CLASS_BANK_UE) == 1, "one bank_ue report");
  EXPECT(pcs_model_class_count(PCS_CLASS_BANK_CE) == 1, "one bank_ce report");

  /* a wrong bin is caught */
  cycle += 1000;
  pcs_model_event(0, 0, cycle++);
  pcs_model_boundary(0, cycle);
  for (word = 0; word < 256; word++) {
    beat(0, 1, word, word == 0 ? 2 : 0, 0, 0, 0, word == 255, 0, cycle + 10 + word);
  }
  errors = pcs_model_errors();
  EXPECT(errors == 1, "a wrong bin gave %d errors", errors);
  pcs_model_clear_errors();

  /* commit seen only from the cycle after the write */
  cycle += 1000;
  apb_write((int)PCS_CH_CFG_OFFSET(0), PCS_LENGTH_2048 << 1 | 1, cycle);
  apb_write((int)PCS_COMMIT_OFFSET, 1, cycle + 2);
  pcs_model_boundary(0, cycle + 2);
  EXPECT(pcs_model_open_length(0) == 1024, "commit seen in its own cycle");
  pcs_model_boundary(0, cycle + 100);
  EXPECT(pcs_model_open_length(0) == 2048, "commit not seen in the next slot");
  pcs_model_event(0, 2047, cycle + 101);
  pcs_model_event(0, 2048, cycle + 102);
  EXPECT(pcs_model_expect(0, MODEL_REJ_RANGE) == 3, "bin 2048 accepted at length 2048");

  /* a skipped slot is dropped, and its events are no-bank rejects */
  pcs_model_boundary(0, cycle + 200);
  pcs_model_event(0, 1, cycle + 201);
  pcs_model_boundary(0, cycle + 300);
  for (word = 0; word < 256; word++) {
    beat(0, 2, word, 0, 0, 0, 0, word == 255, 0, cycle + 310 + word);
  }
  pcs_model_observe_bank(0, 1, cycle + 590);
  for (word = 0; word < 512; word++) {
    beat(0, 4, word, word == 511 ? 1ull << 36 : 0, 0, 0, 0, word == 511, 0, cycle + 600 + word);
  }
  EXPECT(pcs_model_errors() == 0, "skipped slot flagged: %s", pcs_model_first_error());
  pcs_model_observe_bank(0, 1, cycle + 1200);
  pcs_model_finalize();
  EXPECT(pcs_model_expect(0, MODEL_REJ_NOBANK) == 1, "no-bank rejects %lld",
         pcs_model_expect(0, MODEL_REJ_NOBANK));
  EXPECT(pcs_model_expect(0, MODEL_OVERRUNS) == 2, "overruns %lld", pcs_model_expect(0, MODEL_OVERRUNS));
  EXPECT(pcs_model_errors() == 0, "finalize flagged: %s", pcs_model_first_error());
  pcs_model_clear_errors();

  /* register checks */
  pcs_model_apb(1, (int)PCS_CH_CFG_OFFSET(0), 7, 0xF, 0, 0, cycle + 400);
  EXPECT(pcs_model_errors() == 1, "length code 3 accepted without pslverr");
  pcs_model_clear_errors();
  pcs_model_apb(0, (int)PCS_ID_OFFSET, 0, 0, (int)PCS_ID_RESET, 0, cycle + 401);
  pcs_model_apb(0, 0x0FC, 0, 0, 0, 1, cycle + 402);
  pcs_model_apb(0, (int)PCS_TTE_STATUS_OFFSET, 0, 0, 0, 0, cycle + 402);
  pcs_model_apb(1, (int)PCS_STATUS_OFFSET, 0, 0xF, 0, 1, cycle + 403);
  EXPECT(pcs_model_errors() == 0, "register reads flagged: %s", pcs_model_first_error());
  pcs_model_clear_errors();
}

static void default_program(int background_mask) {
  pcs_march_element(0, (int)PCS_MARCH_ELEM_RESET_0);
  pcs_march_element(1, (int)PCS_MARCH_ELEM_RESET_1);
  pcs_march_element(2, (int)PCS_MARCH_ELEM_RESET_2);
  pcs_march_element(3, (int)PCS_MARCH_ELEM_RESET_3);
  pcs_march_element(4, (int)PCS_MARCH_ELEM_RESET_4);
  pcs_march_element(5, (int)PCS_MARCH_ELEM_RESET_5);
  pcs_march_element(6, (int)PCS_MARCH_ELEM_RESET_6);
  pcs_march_element(7, (int)PCS_MARCH_ELEM_RESET_7);
  pcs_march_control((int)(PCS_MARCH_CTRL_RESET & 0xFu), background_mask);
}

static void one_fault(int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger, int value,
                      long long cycles) {
  pcs_march_clear_faults();
  EXPECT(pcs_march_add_fault(kind, addr, bit_index, partner_addr, partner_bit, trigger, value, cycles) == 1,
         "fault kind %d at word %d refused", kind, addr);
}

static void check_march(void) {
  pcs_march_clear_faults();
  pcs_march_element(0, 0x90);
  pcs_march_element(1, 0x10);
  pcs_march_control(1, 0x01);
  EXPECT(pcs_march_run() == 1, "fault-free bank fails");
  EXPECT(pcs_march_operations() == 2048, "write then read takes %lld operations", pcs_march_operations());
  one_fault(MARCH_FAULT_STUCK_AT, 100, 3, 100, 3, 0, 0, 0);
  EXPECT(pcs_march_run() == 1, "stuck-at-0 seen under solid zero");
  pcs_march_control(1, 0x03);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 100, "stuck-at-0 missed under background 1");
  one_fault(MARCH_FAULT_STUCK_AT, 700, 54, 700, 54, 0, 1, 0);
  pcs_march_control(1, 0x01);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 700, "stuck-at-1 missed");
  pcs_march_element(0, 0x80);
  pcs_march_control(0, 0x01);
  EXPECT(pcs_march_run() == 1, "a write-only element cannot fail");

  /* default March C- over all backgrounds, two pauses of 42,500 cycles in the first */
  pcs_march_clear_faults();
  default_program((int)((PCS_MARCH_CTRL_RESET >> 8) & 0x7Fu));
  EXPECT((PCS_MARCH_CTRL_RESET & 0xFu) == 7 && ((PCS_MARCH_CTRL_RESET >> 8) & 0x7Fu) == 0x7F,
         "MARCH_CTRL reset value 0x%x", (unsigned)PCS_MARCH_CTRL_RESET);
  EXPECT(PCS_MARCH_ELEM_RESET_1 == 0x0053020Cu && PCS_MARCH_ELEM_RESET_3 == 0x0053020Cu,
         "default pauses 0x%08x and 0x%08x", (unsigned)PCS_MARCH_ELEM_RESET_1, (unsigned)PCS_MARCH_ELEM_RESET_3);
  EXPECT(pcs_march_run() == 1, "default program fails a good bank");
  EXPECT(pcs_march_operations() == 71680 + 2 * 42500, "default program takes %lld cycles", pcs_march_operations());
  one_fault(MARCH_FAULT_TRANSITION, 513, 20, 513, 20, 0, 1, 0);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 513 && pcs_march_fail_total() == 1,
         "transition fault missed");

  /* retention: word a holds 0 for 43,524 + a cycles across the first pause, and
     every word holds 1 for 44,547 cycles across the second */
  one_fault(MARCH_FAULT_RETENTION, 10, 0, 10, 0, 0, 0, 43533);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 10, "retention of 0 within the hold missed");
  one_fault(MARCH_FAULT_RETENTION, 10, 0, 10, 0, 0, 0, 43534);
  EXPECT(pcs_march_run() == 1, "retention of 0 beyond the hold detected");
  one_fault(MARCH_FAULT_RETENTION, 900, 33, 900, 33, 0, 1, 44546);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 900, "retention of 1 within the hold missed");
  one_fault(MARCH_FAULT_RETENTION, 900, 33, 900, 33, 0, 1, 44547);
  EXPECT(pcs_march_run() == 1, "retention of 1 beyond the hold detected");

  /* decoder and coupling faults under the solid background alone */
  default_program(0x01);
  one_fault(MARCH_FAULT_ADDR_OTHER_CELL, 12, 0, 28, 0, 0, 0, 0);
  EXPECT(pcs_march_run() == 0 && pcs_march_fail_total() == 2 && pcs_march_fail_word(0) == 28 &&
             pcs_march_fail_word(1) == 12,
         "decoder fault 12 to 28 gives %d words, first %d", pcs_march_fail_total(), pcs_march_fail_word(0));
  one_fault(MARCH_FAULT_COUPLING_INVERSION, 300, 7, 301, 7, 1, 0, 0);
  EXPECT(pcs_march_run() == 0 && pcs_march_fail_total() == 1 && pcs_march_first_fail() == 301,
         "inversion coupling 300 to 301 gives %d words, first %d", pcs_march_fail_total(), pcs_march_first_fail());
  one_fault(MARCH_FAULT_COUPLING_IDEMPOTENT, 77, 30, 77, 31, 0, 1, 0);
  EXPECT(pcs_march_run() == 0 && pcs_march_fail_total() == 1 && pcs_march_first_fail() == 77,
         "idempotent coupling in word 77 missed");
  one_fault(MARCH_FAULT_COUPLING_STATE, 5, 10, 5, 11, 1, 0, 0);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 5, "state coupling in word 5 missed");
  one_fault(MARCH_FAULT_COUPLING_IDEMPOTENT, 77, 30, 77, 31, 1, 1, 0);
  EXPECT(pcs_march_run() == 1, "idempotent coupling that solid data cannot sensitize detected");
  default_program(0x03);
  EXPECT(pcs_march_run() == 0 && pcs_march_first_fail() == 77, "idempotent coupling missed under background 1");

  /* partner rules */
  pcs_march_clear_faults();
  pcs_model_set_verbose(-1);
  EXPECT(pcs_march_add_fault(MARCH_FAULT_COUPLING_INVERSION, 127, 4, 128, 4, 1, 0, 0) == 0,
         "coupling across a tile boundary accepted");
  EXPECT(pcs_march_add_fault(MARCH_FAULT_ADDR_OTHER_CELL, 12, 0, 15, 0, 0, 0, 0) == 0,
         "decoder partner two bits away accepted");
  EXPECT(pcs_model_errors() == 2, "refused faults flagged %d times", pcs_model_errors());
  pcs_model_clear_errors();
  pcs_model_set_verbose(0);
}


/* boot outcomes at four channels and two spares, worked by hand from the specification */

#define ROLE(bank) pcs_boot_role(bank)

static int fuse_map(int word, int row) { return pcs_boot_fuse_record(word, 2, row); }

static void row_fault(int bank, int row) { pcs_boot_row_fault(bank, row, 3, 1); }

static void word_fault(int bank, int addr, int bit_index) {
  pcs_boot_fault(bank, MARCH_FAULT_STUCK_AT, addr, bit_index, addr, bit_index, 0, 1, 0);
}

static void check_boot_fuses(void) {
  /* payload 1, parity 1: check 1,0,0000001 */
  EXPECT(pcs_boot_fuse_record(0, 1, 0) == 0x8081, "unused record at word 0 is 0x%04x",
         pcs_boot_fuse_record(0, 1, 0));
  /* payload 0001110, parity 1, payload xor 5 = 0001011 */
  EXPECT(fuse_map(5, 3) == 0x858E, "map record of row 3 at word 5 is 0x%04x", fuse_map(5, 3));

  pcs_boot_configure(4, 2);
  pcs_boot_strap(0);
  pcs_boot_fuse(0, fuse_map(0, 5), 3);
  pcs_boot_fuse(1, fuse_map(1, 5), 0);
  pcs_boot_fuse(2, pcs_boot_fuse_record(2, 3, 0), 7);
  pcs_boot_fuse(3, pcs_boot_fuse_record(2, 3, 0), 1);
  pcs_boot_fuse(4, 0x0000, 1);
  pcs_boot_fuse(5, pcs_boot_fuse_record(5, 0, 0), 1);
  pcs_boot_fuse(7, fuse_map(7, 5), 1);
  pcs_boot_fuse(8, fuse_map(8, 1), BOOT_FUSE_SILENT);
  pcs_boot_fuse(9, fuse_map(9, 2), 1);
  EXPECT(pcs_boot_predict() == 1, "fuse case not predicted");
  EXPECT(pcs_boot_value(BOOT_FUSE_LOADED) == 3 && pcs_boot_value(BOOT_FUSE_REFUSED) == 4,
         "fuse load gives %d loaded, %d refused", pcs_boot_value(BOOT_FUSE_LOADED), pcs_boot_value(BOOT_FUSE_REFUSED));
  EXPECT(pcs_boot_value(BOOT_FUSE_ERRORS) == 5, "%d fuse errors", pcs_boot_value(BOOT_FUSE_ERRORS));
  EXPECT(pcs_boot_value(BOOT_FUSE_REG) == 0x0403, "BOOT_FUSE 0x%x", pcs_boot_value(BOOT_FUSE_REG));
  EXPECT((unsigned)pcs_boot_row_map(0) == 0x00800045u, "ROW_MAP[0] 0x%08x", (unsigned)pcs_boot_row_map(0));
  EXPECT((unsigned)pcs_boot_row_map(1) == 0x45000000u, "ROW_MAP[1] 0x%08x", (unsigned)pcs_boot_row_map(1));
  EXPECT(pcs_boot_row_map(4) == 0, "word 9 after the timeout loaded");
  EXPECT(pcs_boot_value(BOOT_ALARMS) == 0x80, "fuse case alarms 0x%x", pcs_boot_value(BOOT_ALARMS));
  EXPECT(pcs_boot_value(BOOT_REPAIR_REG) == 0 && pcs_boot_value(BOOT_STATUS_REG) == 0x14,
         "BOOT_REPAIR 0x%x BOOT_STATUS 0x%x", pcs_boot_value(BOOT_REPAIR_REG), pcs_boot_value(BOOT_STATUS_REG));
  EXPECT(ROLE(0) == 0 && ROLE(1) == 1 && pcs_boot_owner(7) == 3 && ROLE(8) == 2 && ROLE(9) == 2,
         "strap low does not give the reset roles");
  EXPECT(pcs_boot_live(3) && !pcs_boot_live(4), "live channels without retirements");
  /* power phase 1,024, clear 1,088, words 0 to 7 at latencies 3, 0, 7, 1, 1, 1, 1, 1 plus two each, the
     timeout, a step */
  EXPECT(pcs_boot_cycles_estimate(4096) == 4096 && pcs_boot_cycles_estimate(0) == 1024 + 1088 + 31 + 258 + 8,
         "boot without the test estimated at %lld", pcs_boot_cycles_estimate(0));
}

static void check_boot_repair(void) {
  /* bank 2: row 7 stuck; bank 4: three single words in rows 3, 10 and 20; bank 5: three rows */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  row_fault(2, 7);
  word_fault(4, 97, 0);
  word_fault(4, 322, 20);
  word_fault(4, 671, 54);
  row_fault(5, 1);
  row_fault(5, 2);
  row_fault(5, 30);
  EXPECT(pcs_boot_predict() == 1, "repair case not predicted");
  EXPECT(pcs_boot_entry(2, 0) == 0x67 && pcs_boot_entry(2, 1) == 0, "bank 2 entries 0x%02x 0x%02x",
         pcs_boot_entry(2, 0), pcs_boot_entry(2, 1));
  EXPECT(pcs_boot_entry(4, 0) == 0 && pcs_boot_entry(5, 0) == 0, "rows mapped in banks 4 or 5");
  EXPECT(pcs_boot_value(BOOT_SOFT_ROWS) == 1 && pcs_boot_value(BOOT_CAM_BANKS) == 1 &&
             pcs_boot_value(BOOT_RETIRED_BANKS) == 1,
         "soft rows %d, cam banks %d, retired %d", pcs_boot_value(BOOT_SOFT_ROWS), pcs_boot_value(BOOT_CAM_BANKS),
         pcs_boot_value(BOOT_RETIRED_BANKS));
  EXPECT(pcs_boot_value(BOOT_REPAIR_REG) == 0x010101, "BOOT_REPAIR 0x%x", pcs_boot_value(BOOT_REPAIR_REG));
  EXPECT(pcs_boot_value(BOOT_TESTS) == 10 && pcs_boot_value(BOOT_RETESTS) == 2, "%d tests, %d retests",
         pcs_boot_value(BOOT_TESTS), pcs_boot_value(BOOT_RETESTS));
  EXPECT(pcs_boot_value(BOOT_CAM_USED) == 3 && pcs_boot_cam(0) == 4 * 1024 + 97 && pcs_boot_cam(2) == 4 * 1024 + 671,
         "CAM holds %d entries, first %d", pcs_boot_value(BOOT_CAM_USED), pcs_boot_cam(0));
  EXPECT(pcs_boot_retired(5) && !pcs_boot_retired(4) && pcs_boot_value(BOOT_RETIRED0_REG) == 0x20,
         "bank 5 not alone retired");
  /* nine passing banks: four channels and one ready spare, no no_spare report */
  EXPECT(pcs_boot_value(BOOT_LIVE) == 4 && ROLE(5) == 4 && ROLE(6) == 1 && pcs_boot_owner(6) == 2 && ROLE(8) == 1 &&
             pcs_boot_owner(8) == 3 && ROLE(9) == 3,
         "roles around the retired bank");
  EXPECT(pcs_boot_value(BOOT_ALARMS) == 0x0C, "repair case alarms 0x%x", pcs_boot_value(BOOT_ALARMS));
  EXPECT(pcs_boot_value(BOOT_AMBIGUOUS) == 0, "repair case verdicts ambiguous");

  /* a fault-free bank: 70 operations a word over 1,088 words and the clear, five banks per engine */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  EXPECT(pcs_boot_cycles_estimate(0) == 1024 + 1088 + 20 * 3 + 5 * (8 + 76160 + 1088) + 8,
         "boot with the test estimated at %lld", pcs_boot_cycles_estimate(0));
  EXPECT(pcs_boot_value(BOOT_RETESTS) == 0 && pcs_boot_value(BOOT_ALARMS) == 0, "fault-free boot repairs");
}

static void check_boot_spares(void) {
  static march_bank_t table;

  /* translation of the 34 test rows: row 2 on spare 0, spare 1 unused */
  march_bank_init(&table);
  table.entry[0] = 0x42;
  EXPECT(march_translate(&table, 2 * 32 + 5) == 32 * 32 + 5 && march_translate(&table, 32 * 32 + 5) == 2 * 32 + 5 &&
             march_translate(&table, 33 * 32 + 7) == 33 * 32 + 7 && march_translate(&table, 3 * 32) == 3 * 32,
         "test rows 2, 32, 33 and 3 reach physical rows %d, %d, %d and %d", march_translate(&table, 2 * 32 + 5) / 32,
         march_translate(&table, 32 * 32 + 5) / 32, march_translate(&table, 33 * 32 + 7) / 32,
         march_translate(&table, 3 * 32) / 32);
  /* a bad entry is not in use: both rows direct */
  table.entry[0] = 0x82;
  table.entry[1] = 0x75;
  EXPECT(march_translate(&table, 2 * 32 + 5) == 2 * 32 + 5 && march_translate(&table, 32 * 32 + 5) == 32 * 32 + 5 &&
             march_translate(&table, 21 * 32 + 1) == 33 * 32 + 1 && march_translate(&table, 33 * 32 + 1) == 21 * 32 + 1,
         "bad spare 0 and soft row 21 on spare 1 mistranslated");

  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  /* bank 5: row 30 fused to a good spare 1 over a good physical row: passes its first test */
  pcs_boot_fuse(11, fuse_map(11, 30), 1);
  /* bank 6: fused row 9 on a spare row 0 with a stuck cell, physical row 9 faulty as well: test row 9
     fails, so spare 0 is marked bad and row 9 moves to spare 1; test row 32 (physical row 9) is
     stepped over */
  pcs_boot_fuse(12, fuse_map(12, 9), 1);
  word_fault(6, 32 * 32 + 4, 0);
  row_fault(6, 9);
  /* bank 7: a stuck cell in its unused spare row 1, which is marked bad; the retest clears the bank */
  word_fault(7, 33 * 32 + 30, 40);
  /* bank 8: fused row 2 on a good spare 0, physical row 2 faulty: test row 32 is stepped over, so the
     bank passes its first test and the row stays fused */
  pcs_boot_fuse(16, fuse_map(16, 2), 1);
  row_fault(8, 2);
  /* bank 9: rows 4 and 21 fused to good spares 0 and 1, both physical rows faulty: as bank 8, passes
     and keeps both */
  pcs_boot_fuse(18, fuse_map(18, 4), 1);
  pcs_boot_fuse(19, fuse_map(19, 21), 1);
  row_fault(9, 4);
  row_fault(9, 21);
  EXPECT(pcs_boot_predict() == 1, "spare case not predicted");
  EXPECT(pcs_boot_entry(6, 0) == 0x89 && pcs_boot_entry(6, 1) == 0x69, "bank 6 entries 0x%02x 0x%02x",
         pcs_boot_entry(6, 0), pcs_boot_entry(6, 1));
  EXPECT(pcs_boot_entry(7, 0) == 0 && pcs_boot_entry(7, 1) == 0x80, "bank 7 entries 0x%02x 0x%02x",
         pcs_boot_entry(7, 0), pcs_boot_entry(7, 1));
  EXPECT(pcs_boot_entry(5, 0) == 0 && pcs_boot_entry(5, 1) == 0x5E, "bank 5 entries 0x%02x 0x%02x",
         pcs_boot_entry(5, 0), pcs_boot_entry(5, 1));
  EXPECT(pcs_boot_entry(8, 0) == 0x42 && pcs_boot_entry(8, 1) == 0, "bank 8 entries 0x%02x 0x%02x",
         pcs_boot_entry(8, 0), pcs_boot_entry(8, 1));
  EXPECT(pcs_boot_entry(9, 0) == 0x44 && pcs_boot_entry(9, 1) == 0x55, "bank 9 entries 0x%02x 0x%02x",
         pcs_boot_entry(9, 0), pcs_boot_entry(9, 1));
  EXPECT((unsigned)pcs_boot_row_map(3) == 0x80006989u, "ROW_MAP[3] 0x%08x", (unsigned)pcs_boot_row_map(3));
  EXPECT((unsigned)pcs_boot_row_map(4) == 0x55440042u, "ROW_MAP[4] 0x%08x", (unsigned)pcs_boot_row_map(4));
  /* first tests fail in banks 6 and 7, each is retested once */
  EXPECT(pcs_boot_value(BOOT_SOFT_ROWS) == 1 && pcs_boot_value(BOOT_RETESTS) == 2 &&
             pcs_boot_value(BOOT_MARCH_FAILS) == 2 && pcs_boot_value(BOOT_RETIRED_BANKS) == 0 &&
             pcs_boot_value(BOOT_FUSE_LOADED) == 5 && pcs_boot_value(BOOT_TESTS) == 10 &&
             pcs_boot_value(BOOT_CAM_BANKS) == 0,
         "spare case: soft rows %d, retests %d, march fails %d, retired %d, loaded %d, cam banks %d",
         pcs_boot_value(BOOT_SOFT_ROWS), pcs_boot_value(BOOT_RETESTS), pcs_boot_value(BOOT_MARCH_FAILS),
         pcs_boot_value(BOOT_RETIRED_BANKS), pcs_boot_value(BOOT_FUSE_LOADED), pcs_boot_value(BOOT_CAM_BANKS));
  EXPECT(pcs_boot_value(BOOT_REPAIR_REG) == 0x000001 && pcs_boot_value(BOOT_FUSE_REG) == 0x0005 &&
             pcs_boot_value(BOOT_ALARMS) == (1 << PCS_ALARM_MARCH_FAIL),
         "spare case: BOOT_REPAIR 0x%x, BOOT_FUSE 0x%x, alarms 0x%x", pcs_boot_value(BOOT_REPAIR_REG),
         pcs_boot_value(BOOT_FUSE_REG), pcs_boot_value(BOOT_ALARMS));
  EXPECT(!pcs_boot_retired(8) && !pcs_boot_retired(9) && ROLE(8) == 3 && ROLE(9) == 3 && ROLE(7) == 1 &&
             pcs_boot_owner(7) == 3,
         "spare case: roles of banks 7 to 9 are %d %d %d", ROLE(7), ROLE(8), ROLE(9));
  EXPECT(pcs_boot_value(BOOT_AMBIGUOUS) == 0, "spare case verdicts ambiguous");

  /* one bank, row 2 on a good spare 0: the spare row is reached once, through row 2, so the first test passes */
  pcs_march_clear_faults();
  pcs_march_clear_repairs();
  pcs_march_row_entry(0, 0x42);
  EXPECT(pcs_march_run_mode(1, 1) == 1 && pcs_march_operations() == 70 * 1088,
         "a good fused spare row fails first at %d after %lld operations", pcs_march_first_fail(),
         pcs_march_operations());
  EXPECT(pcs_march_run_mode(1, 0) == 1 && pcs_march_operations() == 70 * 1024, "logical rows through the spare");
  /* physical row 2 stuck at 0 would be test row 32, which is stepped over while spare 0 is in use, so
     the first test passes and takes as many operations as without the fault */
  EXPECT(pcs_march_add_fault(MARCH_FAULT_ROW_STUCK, 2 * 32, 0, 2 * 32, 0, 0, 0, 0) == 1, "row fault refused");
  EXPECT(pcs_march_run_mode(1, 1) == 1 && pcs_march_first_fail() == -1 && !pcs_march_fail_row(32) &&
             !pcs_march_fail_row(2) && !pcs_march_fail_row(33) && pcs_march_fail_total() == 0 &&
             pcs_march_operations() == 70 * 1088,
         "replaced row 2 stuck at 0: first fail %d, %d words", pcs_march_first_fail(), pcs_march_fail_total());
  EXPECT(pcs_march_run_mode(1, 0) == 1, "the replaced row seen by the logical rows");
  /* a stuck-at-1 cell in spare row 0, column 4: row 2 fails at that column under solid zero */
  pcs_march_clear_faults();
  EXPECT(pcs_march_add_fault(MARCH_FAULT_STUCK_AT, 32 * 32 + 4, 0, 32 * 32 + 4, 0, 0, 1, 0) == 1,
         "spare cell fault refused");
  EXPECT(pcs_march_run_mode(1, 1) == 0 && pcs_march_first_fail() == 2 * 32 + 4 && pcs_march_fail_row(2) &&
             !pcs_march_fail_row(32) && pcs_march_fail_total() == 1 && pcs_march_fail_word(0) == 68,
         "faulty fused spare: first fail %d, %d words", pcs_march_first_fail(), pcs_march_fail_total());
  pcs_march_clear_faults();
  pcs_march_row_entry(0, 0);

  /* a leaky cell in spare row 0, column 0, loses 0 after 3,500 cycles: the first test holds it for
     at most 3,073 cycles (written in element 6, read in element 7 at index 1,024), the retest of row 0
     on that spare holds it for 4,093 (element 4 writes index 0 first, element 5 reads it last) */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  row_fault(0, 0);
  pcs_boot_fault(0, MARCH_FAULT_RETENTION, 32 * 32, 0, 32 * 32, 0, 0, 0, 3500);
  EXPECT(pcs_boot_predict() == 1, "retest case not predicted");
  EXPECT(pcs_boot_entry(0, 0) == 0x60 && pcs_boot_retired(0) && pcs_boot_value(BOOT_SOFT_ROWS) == 1,
         "bank 0 entry 0x%02x, retired %d", pcs_boot_entry(0, 0), pcs_boot_retired(0));
  EXPECT(pcs_boot_value(BOOT_MARCH_FAILS) == 2 && pcs_boot_value(BOOT_REPAIR_REG) == 0x010001,
         "retest case: %d march fails, BOOT_REPAIR 0x%x", pcs_boot_value(BOOT_MARCH_FAILS),
         pcs_boot_value(BOOT_REPAIR_REG));
}

static void check_boot_retire(void) {
  int bank;
  int row;

  /* banks 1, 3 and 5 retired: seven passing banks, three channels live and one spare */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  for (bank = 1; bank <= 5; bank += 2) {
    for (row = 4; row < 7; row++) {
      row_fault(bank, row);
    }
  }
  EXPECT(pcs_boot_predict() == 1, "retire case not predicted");
  EXPECT(pcs_boot_value(BOOT_RETIRED0_REG) == 0x2A && pcs_boot_value(BOOT_LIVE) == 3 &&
             pcs_boot_value(BOOT_NO_SPARE) == 1,
         "retire case: BOOT_RETIRED0 0x%x, %d live", pcs_boot_value(BOOT_RETIRED0_REG), pcs_boot_value(BOOT_LIVE));
  EXPECT(ROLE(0) == 0 && ROLE(2) == 1 && pcs_boot_owner(2) == 0 && ROLE(4) == 0 && pcs_boot_owner(4) == 1 &&
             ROLE(6) == 1 && ROLE(7) == 0 && pcs_boot_owner(7) == 2 && ROLE(8) == 1 && ROLE(9) == 3,
         "roles with three retired banks");
  EXPECT(pcs_boot_live(2) && !pcs_boot_live(3), "channel 3 live with three retired banks");
  EXPECT(pcs_boot_value(BOOT_ALARMS) == 0x1C, "retire case alarms 0x%x", pcs_boot_value(BOOT_ALARMS));

  /* ten failing words in each of banks 0 and 1: their verdicts tie, engine 0 first takes ten entries,
     and bank 1 does not fit in the six left */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  for (row = 0; row < 10; row++) {
    word_fault(0, row * 64 + 3, row);
    word_fault(1, row * 96 + 5, row + 10);
  }
  EXPECT(pcs_boot_predict() == 1, "CAM case not predicted");
  EXPECT(pcs_boot_value(BOOT_CAM_USED) == 10 && !pcs_boot_retired(0) && pcs_boot_retired(1) &&
             pcs_boot_value(BOOT_CAM_BANKS) == 1 && pcs_boot_value(BOOT_AMBIGUOUS) == 0,
         "CAM case: %d entries, retired 0x%x", pcs_boot_value(BOOT_CAM_USED), pcs_boot_value(BOOT_RETIRED0_REG));
  /* one spare left, so four channels stay live and no no_spare report */
  EXPECT(pcs_boot_value(BOOT_LIVE) == 4 && pcs_boot_value(BOOT_NO_SPARE) == 0, "CAM case live %d",
         pcs_boot_value(BOOT_LIVE));

  /* row faults of the memory model: a row stuck at 0 fails at its first word when element 4 reads
     the inverse, an unwritable row keeps its power-up data and fails at the first read */
  pcs_march_clear_faults();
  pcs_march_clear_repairs();
  EXPECT(pcs_march_add_fault(MARCH_FAULT_ROW_STUCK, 5 * 32, 0, 5 * 32, 0, 0, 0, 0) == 1, "row fault refused");
  EXPECT(pcs_march_run_mode(1, 0) == 0 && pcs_march_first_fail() == 160 && pcs_march_fail_total() == 32 &&
             pcs_march_fail_row(5) && !pcs_march_fail_row(4),
         "row stuck at 0: first fail %d, %d words", pcs_march_first_fail(), pcs_march_fail_total());
  pcs_march_clear_faults();
  EXPECT(pcs_march_add_fault(MARCH_FAULT_ROW_UNWRITABLE, 33 * 32, 0, 33 * 32, 0, 0, 0, 0) == 1,
         "unwritable spare row refused");
  EXPECT(pcs_march_run_mode(1, 0) == 1, "unwritable spare row seen by the logical rows");
  EXPECT(pcs_march_run_mode(1, 1) == 0 && pcs_march_first_fail() == 1056 && pcs_march_fail_row(33) &&
             pcs_march_fail_total() == 0,
         "unwritable spare row: first fail %d", pcs_march_first_fail());
  pcs_model_set_verbose(-1);
  EXPECT(pcs_march_add_fault(MARCH_FAULT_ROW_STUCK, 5 * 32 + 1, 0, 5 * 32 + 1, 0, 0, 0, 0) == 0,
         "row fault off the row start accepted");
  pcs_model_clear_errors();
  pcs_model_set_verbose(0);
  pcs_march_clear_faults();
  pcs_boot_configure(4, 2);
}

/* banks competing for the CAM at boot, in the order their failing verdicts reach soft repair */
static void check_boot_cam_order(void) {
  int index;
  int bank2_words = 0;

  /* bank 0: row 13 fused to spare 0, which has a stuck cell, over a stuck physical row 13, and three
     more words: spare 0 is marked bad, four rows do not fit the one spare left, so the four words
     go to the CAM and the retest fails on physical row 13, which frees them */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  pcs_boot_fuse(0, fuse_map(0, 13), 1);
  word_fault(0, 32 * 32 + 6, 11);
  pcs_boot_row_fault(0, 13, 0, 0);
  word_fault(0, 81, 3);
  word_fault(0, 641, 30);
  word_fault(0, 894, 50);
  /* bank 1: fourteen words, which fit the empty CAM but not the twelve entries bank 0 leaves; bank
     2: thirteen words, which fit only once bank 0 has freed its four; bank 3: six words against the
     three entries bank 2 leaves */
  for (index = 0; index < 14; index++) {
    word_fault(1, (2 + 2 * index) * 32 + (7 * index) % 32, (4 * index) % 55);
  }
  for (index = 0; index < 13; index++) {
    word_fault(2, (1 + 2 * index) * 32 + (5 * index + 3) % 32, (3 * index + 1) % 55);
  }
  for (index = 0; index < 6; index++) {
    word_fault(3, (4 + 5 * index) * 32 + (9 * index + 2) % 32, (8 * index + 5) % 55);
  }
  EXPECT(pcs_boot_predict() == 1, "CAM order case not predicted");

  /* first tests of 76,168 cycles on both engines tie, engine 0 first; the retest of bank 0 ends
     71,688 cycles later, and bank 2 on engine 1 one first test after the tie */
  EXPECT(pcs_boot_verdict(0, BOOT_VERDICT_BANK) == 0 && pcs_boot_verdict(0, BOOT_VERDICT_ENGINE) == 0 &&
             pcs_boot_verdict(0, BOOT_VERDICT_CYCLE) == 76168 && pcs_boot_verdict(1, BOOT_VERDICT_BANK) == 1 &&
             pcs_boot_verdict(1, BOOT_VERDICT_ENGINE) == 1 && pcs_boot_verdict(1, BOOT_VERDICT_CYCLE) == 76168,
         "CAM order case: first verdicts bank %lld at %lld, bank %lld at %lld", pcs_boot_verdict(0, BOOT_VERDICT_BANK),
         pcs_boot_verdict(0, BOOT_VERDICT_CYCLE), pcs_boot_verdict(1, BOOT_VERDICT_BANK),
         pcs_boot_verdict(1, BOOT_VERDICT_CYCLE));
  EXPECT(pcs_boot_verdict(2, BOOT_VERDICT_BANK) == 0 && pcs_boot_verdict(2, BOOT_VERDICT_STAGE) == 2 &&
             pcs_boot_verdict(2, BOOT_VERDICT_CYCLE) == 147856 && pcs_boot_verdict(3, BOOT_VERDICT_BANK) == 2 &&
             pcs_boot_verdict(3, BOOT_VERDICT_ENGINE) == 1 && pcs_boot_verdict(3, BOOT_VERDICT_CYCLE) == 152336 &&
             pcs_boot_verdict(4, BOOT_VERDICT_BANK) == 3 && pcs_boot_verdict(4, BOOT_VERDICT_ENGINE) == 0 &&
             pcs_boot_verdict(4, BOOT_VERDICT_CYCLE) == 224024 && pcs_boot_verdict(5, BOOT_VERDICT_BANK) == -1,
         "CAM order case: later verdicts bank %lld at %lld, bank %lld at %lld, bank %lld at %lld",
         pcs_boot_verdict(2, BOOT_VERDICT_BANK), pcs_boot_verdict(2, BOOT_VERDICT_CYCLE),
         pcs_boot_verdict(3, BOOT_VERDICT_BANK), pcs_boot_verdict(3, BOOT_VERDICT_CYCLE),
         pcs_boot_verdict(4, BOOT_VERDICT_BANK), pcs_boot_verdict(4, BOOT_VERDICT_CYCLE));
  EXPECT(pcs_boot_value(BOOT_AMBIGUOUS) == 0, "CAM order case verdicts ambiguous");

  for (index = 0; pcs_boot_cam(index) >= 0; index++) {
    bank2_words += pcs_boot_cam(index) / 1024 == 2;
  }
  EXPECT(pcs_boot_value(BOOT_CAM_USED) == 13 && bank2_words == 13 && pcs_boot_cam_touched(),
         "CAM order case: %d entries, %d of bank 2", pcs_boot_value(BOOT_CAM_USED), bank2_words);
  EXPECT(pcs_boot_entry(0, 0) == 0x8D && pcs_boot_entry(0, 1) == 0, "bank 0 entries 0x%02x 0x%02x",
         pcs_boot_entry(0, 0), pcs_boot_entry(0, 1));
  EXPECT(pcs_boot_value(BOOT_RETIRED0_REG) == 0x0B && pcs_boot_value(BOOT_REPAIR_REG) == 0x030200 &&
             pcs_boot_value(BOOT_RETESTS) == 2 && pcs_boot_value(BOOT_MARCH_FAILS) == 5,
         "CAM order case: BOOT_RETIRED0 0x%x, BOOT_REPAIR 0x%x, %d retests, %d march fails",
         pcs_boot_value(BOOT_RETIRED0_REG), pcs_boot_value(BOOT_REPAIR_REG), pcs_boot_value(BOOT_RETESTS),
         pcs_boot_value(BOOT_MARCH_FAILS));
  EXPECT(pcs_boot_value(BOOT_LIVE) == 3 && ROLE(2) == 0 && ROLE(4) == 1 && pcs_boot_owner(4) == 0 && ROLE(9) == 3 &&
             pcs_boot_value(BOOT_ALARMS) == 0x1C,
         "CAM order case: %d live, alarms 0x%x", pcs_boot_value(BOOT_LIVE), pcs_boot_value(BOOT_ALARMS));

  /* engine 0 fails bank 0 and passes bank 2, engine 1 passes bank 1 and fails bank 3, so banks 4
     and 5 start in the same cycle of the model after different histories: their tie is uncertain */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  for (index = 0; index < 3; index++) {
    row_fault(0, 2 + index);
    row_fault(3, 5 + index);
    row_fault(4, 8 + index);
    row_fault(5, 11 + index);
  }
  EXPECT(pcs_boot_predict() == 1, "uncertain tie not predicted");
  EXPECT(pcs_boot_verdict(2, BOOT_VERDICT_CYCLE) == pcs_boot_verdict(3, BOOT_VERDICT_CYCLE) &&
             pcs_boot_verdict(2, BOOT_VERDICT_BANK) == 4 && pcs_boot_value(BOOT_AMBIGUOUS) == 1,
         "tie after different histories: verdicts at %lld and %lld, %d ambiguous",
         pcs_boot_verdict(2, BOOT_VERDICT_CYCLE), pcs_boot_verdict(3, BOOT_VERDICT_CYCLE),
         pcs_boot_value(BOOT_AMBIGUOUS));
}

/* banks that did not come up in the power phase: left out of the boot test and retired at boot */
static void check_boot_power(void) {
  pcs_boot_configure(4, 2);
  pcs_boot_strap(1);
  pcs_boot_power_dead(3, 1);
  row_fault(6, 9);
  EXPECT(pcs_boot_predict() == 1, "power case not predicted");
  EXPECT(pcs_boot_value(BOOT_TESTS) == 9 && pcs_boot_value(BOOT_RETESTS) == 1 && pcs_boot_value(BOOT_POWER_DEAD) == 1,
         "power case: %d tests, %d retests", pcs_boot_value(BOOT_TESTS), pcs_boot_value(BOOT_RETESTS));
  EXPECT(pcs_boot_value(BOOT_REPAIR_REG) == 0x010001 && pcs_boot_value(BOOT_RETIRED0_REG) == 0x08 &&
             pcs_boot_retired(3) && !pcs_boot_retired(6),
         "power case: BOOT_REPAIR 0x%x, BOOT_RETIRED0 0x%x", pcs_boot_value(BOOT_REPAIR_REG),
         pcs_boot_value(BOOT_RETIRED0_REG));
  EXPECT(ROLE(2) == 0 && ROLE(3) == 4 && ROLE(4) == 1 && pcs_boot_owner(4) == 1 && ROLE(8) == 1 &&
             pcs_boot_owner(8) == 3 && ROLE(9) == 3 && pcs_boot_value(BOOT_NO_SPARE) == 0,
         "power case: roles around the bank that did not come up");
  EXPECT(pcs_boot_value(BOOT_ALARMS) == 0x10C, "power case alarms 0x%x", pcs_boot_value(BOOT_ALARMS));
  /* engine 1 fails bank 6 at 230,680 and retests it to 303,392; engine 0 ends bank 9 at 386,280 */
  EXPECT(pcs_boot_cycles_estimate(0) == 1024 + 1088 + 60 + 386280 + 8,
         "power case: boot estimated at %lld", pcs_boot_cycles_estimate(0));
  pcs_boot_power_phase(3000, 6);
  EXPECT(pcs_boot_cycles_estimate(0) == 3000 + 1088 + 60 + 386280 + 8 && pcs_boot_cycles_tolerance() == 128 + 6 + 160 + 64 * 10,
         "power case: a late acknowledge gives %lld +- %lld", pcs_boot_cycles_estimate(0), pcs_boot_cycles_tolerance());
  pcs_model_report_clear();
  pcs_boot_expect_reports();
  EXPECT(pcs_model_report_take((int)PCS_CLASS_POWER, 3, 0, (int)PCS_POWER_ERR_BOOT) &&
             pcs_model_report_take((int)PCS_CLASS_RETIRE, 3, 0, 0) &&
             pcs_model_report_take((int)PCS_CLASS_REPAIR, 6, 1024 + 9, 0) && pcs_model_report_count() == 1,
         "power case: reports not as worked out, %d left", pcs_model_report_count());
  pcs_model_report_clear();

  /* strap low, banks 0 and 9 down: eight banks for four channels and no spare */
  pcs_boot_configure(4, 2);
  pcs_boot_strap(0);
  pcs_boot_power_dead(0, 1);
  pcs_boot_power_dead(9, 1);
  EXPECT(pcs_boot_predict() == 1, "power case without the test not predicted");
  EXPECT(ROLE(1) == 0 && pcs_boot_owner(1) == 0 && ROLE(2) == 1 && ROLE(8) == 1 && pcs_boot_owner(8) == 3 &&
             ROLE(0) == 4 && ROLE(9) == 4 && pcs_boot_value(BOOT_LIVE) == 4 && pcs_boot_value(BOOT_NO_SPARE) == 1,
         "power case without the test: roles");
  EXPECT(pcs_boot_value(BOOT_ALARMS) == 0x118 && pcs_boot_value(BOOT_REPAIR_REG) == 0x020000 &&
             pcs_boot_value(BOOT_RETIRED0_REG) == 0x201,
         "power case without the test: alarms 0x%x, BOOT_REPAIR 0x%x", pcs_boot_value(BOOT_ALARMS),
         pcs_boot_value(BOOT_REPAIR_REG));
  pcs_boot_configure(4, 2);
}

/* a fuse load that times out at word 5 with the strap high: the boot test runs on the records
   loaded before it, and the banks whose words were never read get soft repair alone */
static void check_boot_timeout(void) {
  int word;

  pcs_model_configure(4, 2, 0);
  pcs_boot_strap(1);
  /* bank 0: row 12 fused to spare 0, which has a stuck cell, and spare 1 fused bad: spare 0 is marked
     bad, row 12 finds no free spare, so its one failing word goes to the CAM and the retest passes */
  pcs_boot_fuse(0, fuse_map(0, 12), 2);
  word_fault(0, 32 * 32 + 9, 7);
  pcs_boot_fuse(1, pcs_boot_fuse_record(1, 3, 0), 2);
  /* bank 1 spare 0 refused for its check; bank 2 spare 0 loaded just before the timeout */
  pcs_boot_fuse(2, fuse_map(2, 3) ^ 0x0100, 2);
  pcs_boot_fuse(4, fuse_map(4, 20), 2);
  /* words 5 on never answered; bank 3 holds records for its stuck row 7 that are never read */
  for (word = 5; word < 20; word++) {
    pcs_boot_fuse(word, fuse_map(word, 7), BOOT_FUSE_SILENT);
  }
  row_fault(3, 7);
  EXPECT(pcs_boot_predict() == 1, "timeout case not predicted");
  EXPECT(pcs_boot_value(BOOT_FUSE_REG) == 0x0103 && pcs_boot_value(BOOT_FUSE_ERRORS) == 2,
         "timeout case: BOOT_FUSE 0x%x, %d fuse errors", pcs_boot_value(BOOT_FUSE_REG),
         pcs_boot_value(BOOT_FUSE_ERRORS));
  EXPECT(pcs_boot_entry(0, 0) == 0x8C && pcs_boot_entry(0, 1) == 0x80 && pcs_boot_entry(1, 0) == 0 &&
             pcs_boot_entry(2, 0) == 0x54 && pcs_boot_entry(2, 1) == 0 && pcs_boot_entry(3, 0) == 0x67 &&
             pcs_boot_entry(3, 1) == 0,
         "timeout case entries: bank 0 0x%02x 0x%02x, bank 2 0x%02x, bank 3 0x%02x 0x%02x", pcs_boot_entry(0, 0),
         pcs_boot_entry(0, 1), pcs_boot_entry(2, 0), pcs_boot_entry(3, 0), pcs_boot_entry(3, 1));
  EXPECT((unsigned)pcs_boot_row_map(0) == 0x0000808Cu && (unsigned)pcs_boot_row_map(1) == 0x00670054u,
         "timeout case: ROW_MAP[0] 0x%08x, ROW_MAP[1] 0x%08x", (unsigned)pcs_boot_row_map(0),
         (unsigned)pcs_boot_row_map(1));
  EXPECT(pcs_boot_value(BOOT_CAM_USED) == 1 && pcs_boot_cam(0) == 12 * 32 + 9 &&
             pcs_boot_value(BOOT_REPAIR_REG) == 0x000101 && pcs_boot_value(BOOT_RETIRED0_REG) == 0,
         "timeout case: CAM %d entries, first %d, BOOT_REPAIR 0x%x", pcs_boot_value(BOOT_CAM_USED), pcs_boot_cam(0),
         pcs_boot_value(BOOT_REPAIR_REG));
  EXPECT(pcs_boot_value(BOOT_STATUS_REG) == 0x1C && pcs_boot_value(BOOT_ALARMS) == 0x84 &&
             pcs_boot_value(BOOT_LIVE) == 4 && ROLE(8) == 3 && ROLE(9) == 3,
         "timeout case: BOOT_STATUS 0x%x, alarms 0x%x, %d live", pcs_boot_value(BOOT_STATUS_REG),
         pcs_boot_value(BOOT_ALARMS), pcs_boot_value(BOOT_LIVE));

  /* engine 0 fails bank 0 after 76,168 cycles and retests it for 72,712; engine 1 passes banks 1 and
     2 in 77,256 each; bank 3 fails on engine 0 at 225,048, and engine 1 ends the last bank at 463,536 */
  EXPECT(pcs_boot_verdict(0, BOOT_VERDICT_BANK) == 0 && pcs_boot_verdict(0, BOOT_VERDICT_CYCLE) == 76168 &&
             pcs_boot_verdict(1, BOOT_VERDICT_BANK) == 3 && pcs_boot_verdict(1, BOOT_VERDICT_ENGINE) == 0 &&
             pcs_boot_verdict(1, BOOT_VERDICT_CYCLE) == 225048 && pcs_boot_verdict(2, BOOT_VERDICT_BANK) == -1 &&
             pcs_boot_value(BOOT_AMBIGUOUS) == 0,
         "timeout case verdicts: bank %lld at %lld, bank %lld at %lld", pcs_boot_verdict(0, BOOT_VERDICT_BANK),
         pcs_boot_verdict(0, BOOT_VERDICT_CYCLE), pcs_boot_verdict(1, BOOT_VERDICT_BANK),
         pcs_boot_verdict(1, BOOT_VERDICT_CYCLE));
  /* power phase, clear, words 0 to 4 at latencies 2, 2, 2, 1, 2 plus two each, the timeout of word 5,
     the test */
  EXPECT(pcs_boot_cycles_estimate(0) == 1024 + 1088 + 19 + 258 + 463536 + 8 &&
             pcs_boot_fuse_end() == 1024 + 1088 + 19 + 258 + 8 * 20,
         "timeout case: boot estimated at %lld, fuse end %lld", pcs_boot_cycles_estimate(0), pcs_boot_fuse_end());

  /* the refused word, the timeout at word 5 of bank 2, and the repairs of both banks */
  pcs_model_report_clear();
  pcs_boot_expect_reports();
  EXPECT(pcs_model_report_count() == 6, "timeout case: %d reports", pcs_model_report_count());
  EXPECT(pcs_model_report_take((int)PCS_CLASS_FUSE, 1, 2, 1) &&
             pcs_model_report_take((int)PCS_CLASS_FUSE, 2, 5, 3) &&
             pcs_model_report_take((int)PCS_CLASS_REPAIR, 0, 12 * 32 + 9, 0) &&
             pcs_model_report_take((int)PCS_CLASS_REPAIR, 3, 1024 + 7, 0) && pcs_model_report_count() == 2,
         "timeout case: fuse and repair reports not as worked out");
  EXPECT(pcs_model_report_take((int)PCS_CLASS_MARCH_FAIL, 0, 12 * 32 + 9, 0) && pcs_model_report_count() == 1,
         "timeout case: march failure of bank 0 not at word %d", 12 * 32 + 9);
  pcs_model_report_clear();
  pcs_model_configure(4, 2, 0);
}

int pcs_model_selftest(void) {
  failures = 0;
  checks = 0;
  pcs_model_clear_errors();
  check_code();
  check_tte_patterns();
  check_histograms();
  check_map_definition();
  check_zoom_slots();
  check_march();
  check_boot_fuses();
  check_boot_repair();
  check_boot_spares();
  check_boot_retire();
  check_boot_cam_order();
  check_boot_timeout();
  check_boot_power();
  failures += pcs_wrap_selftest();
  failures += pcs_model_rotation_selftest();
  failures += pcs_model_power_selftest();
  pcs_model_set_verbose(0);
  failures += pcs_model_errors();
  printf("model selftest: %d checks, %d failures\n", checks, failures);
  fflush(stdout);
  pcs_model_clear_errors();
  return failures;
}
