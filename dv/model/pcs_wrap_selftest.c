#include <stdint.h>
#include <stdio.h>

#include "pcs_model.h"
#include "pcs_wrap.h"
#include "../../sw/pcs_regs.h"

static int failures;
static int checks;

static void expect(int condition, const char *what, long long seen, long long wanted) {
  checks++;
  if (!condition) {
    failures++;
    printf("wrapper selftest: %s: %lld, expected %lld\n", what, seen, wanted);
  }
}

#define EXPECT_EQ(what, seen, wanted)                                         \
  do {                                                                        \
    long long seen_value = (long long)(seen);                                 \
    long long wanted_value = (long long)(wanted);                             \
    expect(seen_value == wanted_value, what, seen_value, wanted_value);       \
  } while (0)

static const int words_log2[4] = {10, 8, 12, 6};
static const int widths[4] = {64, 32, 16, 48};
static const int rows_log2[4] = {5, 4, 6, 3};

static unsigned long long state = 0x1234567ull;

static long long next_random(void) {
  state ^= state >> 12;
  state ^= state << 25;
  state ^= state >> 27;
  return (long long)(state * 0x2545F4914F6CDD1Dull);
}

static void fill(int wrapper, long long cycle) {
  int addr;
  for (addr = 0; addr < (1 << words_log2[wrapper]); addr++) {
    pcs_wrap_user_write(wrapper, addr, next_random(), cycle);
  }
}

static void check_descriptors(void) {
  int wrapper;
  for (wrapper = 0; wrapper < 4; wrapper++) {
    long long expected = words_log2[wrapper] | (widths[wrapper] << 4) | (rows_log2[wrapper] << 11) |
                         (wrapper << 15) | (1 << 18);
    EXPECT_EQ("descriptor", pcs_wrap_descriptor(wrapper), expected);
  }
  EXPECT_EQ("descriptor of wrapper 0", pcs_wrap_descriptor(0), 0x42C0Aull);
}

/* the default program: ten operations per word and background, seven backgrounds, the clear, and
   two pauses of 42,500 cycles in the first background */
static void check_march(void) {
  int wrapper;
  for (wrapper = 0; wrapper < 4; wrapper++) {
    long long words = 1ll << words_log2[wrapper];
    int skip;
    for (skip = 0; skip < 2; skip++) {
      pcs_wrap_clear_faults(wrapper);
      fill(wrapper, 0);
      EXPECT_EQ("clean march passes", pcs_wrap_march_run(wrapper, skip, 0), 1);
      EXPECT_EQ("march operations", pcs_wrap_outcome(wrapper, WRAP_OUT_OPERATIONS),
                71 * words + (skip ? 0 : 85000));
      EXPECT_EQ("march leaves raw zero", pcs_wrap_peek(wrapper, (int)words - 1, 0), 0);
    }
  }
  EXPECT_EQ("1,024-word march without pauses", pcs_wrap_outcome(3, WRAP_OUT_OPERATIONS), 71 * 64);

  /* stuck-at in data and in the check bit, coupling across a row, decoder faults */
  pcs_wrap_clear_faults(1);
  pcs_wrap_add_fault(1, MARCH_FAULT_STUCK_AT, 5, 3, 5, 3, 0, 1, 0);
  EXPECT_EQ("stuck-at fails", pcs_wrap_march_run(1, 1, 0), 0);
  EXPECT_EQ("stuck-at first fail", pcs_wrap_outcome(1, WRAP_OUT_FIRST_FAIL), 5);
  EXPECT_EQ("stuck-at fail total", pcs_wrap_outcome(1, WRAP_OUT_FAIL_TOTAL), 1);
  pcs_wrap_clear_faults(1);
  pcs_wrap_add_fault(1, MARCH_FAULT_STUCK_AT, 77, 32, 77, 32, 0, 0, 0);
  EXPECT_EQ("check bit stuck-at fails", pcs_wrap_march_run(1, 1, 0), 0);
  EXPECT_EQ("check bit stuck-at word", pcs_wrap_fail_word(1, 0), 77);
  pcs_wrap_clear_faults(0);
  EXPECT_EQ("coupling one row away is valid",
            pcs_wrap_add_fault(0, MARCH_FAULT_COUPLING_INVERSION, 40, 9, 72, 9, 1, 0, 0), 1);
  EXPECT_EQ("row coupling fails", pcs_wrap_march_run(0, 1, 0), 0);
  pcs_wrap_clear_faults(0);
  pcs_wrap_add_fault(0, MARCH_FAULT_ADDR_OTHER_CELL, 300, 0, 301, 0, 0, 0, 0);
  EXPECT_EQ("decoder fault fails", pcs_wrap_march_run(0, 1, 0), 0);
  pcs_wrap_clear_faults(0);

  /* retention: lost after 20,000 idle cycles, so only the pauses find it */
  pcs_wrap_clear_faults(3);
  pcs_wrap_add_fault(3, MARCH_FAULT_RETENTION, 9, 4, 9, 4, 0, 1, 20000);
  EXPECT_EQ("retention, pauses skipped", pcs_wrap_march_run(3, 1, 100000), 1);
  EXPECT_EQ("retention, with pauses", pcs_wrap_march_run(3, 0, 300000), 0);
  EXPECT_EQ("retention word", pcs_wrap_outcome(3, WRAP_OUT_FIRST_FAIL), 9);
  pcs_wrap_clear_faults(3);
}

static void check_transparent(void) {
  long long before[64];
  int addr;
  int changed = 0;

  /* a clean segment keeps the contents */
  pcs_wrap_clear_faults(0);
  fill(0, 0);
  for (addr = 0; addr < 64; addr++) before[addr] = pcs_wrap_user_read(0, 64 + addr, 10);
  EXPECT_EQ("clean segment passes", pcs_wrap_segment_run(0, 1, 1, 20), 1);
  EXPECT_EQ("clean segment keeps", pcs_wrap_outcome(0, WRAP_OUT_KEEP), 1);
  for (addr = 0; addr < 64; addr++) changed += pcs_wrap_user_read(0, 64 + addr, 10000) != before[addr];
  EXPECT_EQ("words changed by a clean segment", changed, 0);
  EXPECT_EQ("no read error after a clean segment", pcs_wrap_user_read_error(), 0);
  EXPECT_EQ("clean segment operations", pcs_wrap_outcome(0, WRAP_OUT_OPERATIONS), 64 * 22);

  /* a stuck cell inside the segment fails it and the release does not keep */
  pcs_wrap_add_fault(0, MARCH_FAULT_STUCK_AT, 70, 11, 70, 11, 0, 1, 0);
  EXPECT_EQ("stuck-at segment fails", pcs_wrap_segment_run(0, 1, 1, 20000), 0);
  EXPECT_EQ("stuck-at segment does not keep", pcs_wrap_outcome(0, WRAP_OUT_KEEP), 0);
  pcs_wrap_clear_faults(0);

  /* a transition fault against the user's value: the restore cannot write it back (WR-3) */
  pcs_wrap_user_write(0, 130, 0, 30000);
  pcs_wrap_add_fault(0, MARCH_FAULT_TRANSITION, 130, 2, 130, 2, 0, 0, 0);
  EXPECT_EQ("transition segment fails", pcs_wrap_segment_run(0, 2, 1, 30010), 0);
  EXPECT_EQ("transition segment does not keep", pcs_wrap_outcome(0, WRAP_OUT_KEEP), 0);
  pcs_wrap_clear_faults(0);

  /* coupling from segment 1 onto segment 2, row above: the segment of the aggressor passes, and
     the check bit catches the victim at the next read (WR-1) */
  fill(0, 40000);
  pcs_wrap_user_write(0, 100, 0, 40001);
  pcs_wrap_user_write(0, 132, 0, 40002);
  pcs_wrap_add_fault(0, MARCH_FAULT_COUPLING_INVERSION, 100, 5, 132, 5, 1, 0, 0);
  EXPECT_EQ("aggressor segment passes", pcs_wrap_segment_run(0, 1, 1, 40010), 1);
  pcs_wrap_user_read(0, 132, 50000);
  EXPECT_EQ("victim read error", pcs_wrap_user_read_error(), 1);
  EXPECT_EQ("victim segment fails by its copy read", pcs_wrap_segment_run(0, 2, 1, 50010), 0);
  EXPECT_EQ("victim segment copy fails", pcs_wrap_outcome(0, WRAP_OUT_COPY_FAILS), 1);
  EXPECT_EQ("victim first fail", pcs_wrap_outcome(0, WRAP_OUT_FIRST_FAIL), 132);
  pcs_wrap_clear_faults(0);

  /* a decayed cell fails the check bit of a functional read */
  pcs_wrap_clear_faults(3);
  pcs_wrap_user_write(3, 7, 0x0000FFFF0000ll, 1000000);
  pcs_wrap_add_fault(3, MARCH_FAULT_RETENTION, 7, 20, 7, 20, 0, 1, 5000);
  pcs_wrap_user_read(3, 7, 1001000);
  EXPECT_EQ("fresh word reads clean", pcs_wrap_user_read_error(), 0);
  EXPECT_EQ("decayed word", pcs_wrap_user_read(3, 7, 1010000), 0x0000FFEF0000ll);
  EXPECT_EQ("decayed word read error", pcs_wrap_user_read_error(), 1);
  pcs_wrap_clear_faults(3);

  /* a one-bit decoder fault: a write through it lands one address bit away, which the check bit
     flags at the partner */
  pcs_wrap_clear_faults(2);
  pcs_wrap_add_fault(2, MARCH_FAULT_ADDR_OTHER_CELL, 200, 0, 216, 0, 0, 0, 0);
  pcs_wrap_user_write(2, 200, 0x1234, 80000);
  pcs_wrap_user_read(2, 216, 80010);
  EXPECT_EQ("decoder partner read error", pcs_wrap_user_read_error(), 1);
  pcs_wrap_clear_faults(2);
}

/* transparent patterns over n = width + 1 stored bits, worked out by hand from the rule */
typedef struct {
  int width;
  int background;
  int inverse;
  unsigned long long low;
  unsigned long long high;
} pattern_case_t;

static const pattern_case_t pattern_cases[] = {
    {64, 0, 0, 0x0000000000000000ull, 1}, {64, 0, 1, 0xFFFFFFFFFFFFFFFFull, 1},
    {64, 1, 0, 0xAAAAAAAAAAAAAAAAull, 1}, {64, 1, 1, 0xD555555555555555ull, 0},
    {64, 6, 0, 0xFFFFFFFF00000000ull, 1}, {64, 6, 1, 0x04000000FFFFFFFFull, 0},
    {48, 1, 0, 0x1AAAAAAAAAAAAull, 0},    {48, 1, 1, 0x0D55555555555ull, 0},
    {8, 3, 0, 0x1F0ull, 0},               {8, 3, 1, 0x02Full, 0},
    {33, 0, 0, 0x200000000ull, 0},        {33, 0, 1, 0x1FFFFFFFFull, 0},
    {33, 1, 0, 0x2AAAAAAAAull, 0},        {33, 1, 1, 0x155555555ull, 0},
    {33, 2, 0, 0x2CCCCCCCCull, 0},        {33, 2, 1, 0x133333333ull, 0},
};

static void check_patterns(void) {
  int index;
  int width;
  for (index = 0; index < (int)(sizeof(pattern_cases) / sizeof(pattern_cases[0])); index++) {
    const pattern_case_t *entry = &pattern_cases[index];
    pcs_wrap_geometry(3, 6, entry->width, 3);
    EXPECT_EQ("pattern, bits 63:0", pcs_wrap_pattern(3, entry->background, entry->inverse, 0), entry->low);
    EXPECT_EQ("pattern, bit 64", pcs_wrap_pattern(3, entry->background, entry->inverse, 1), entry->high);
  }

  /* every test state fails the check bit, and the inverse differs from the background in every
     stored bit but width - k when n is odd */
  for (width = 8; width <= 64; width++) {
    int background;
    pcs_wrap_geometry(3, 6, width, 3);
    for (background = 0; background < 7; background++) {
      unsigned long long low = (unsigned long long)pcs_wrap_pattern(3, background, 0, 0);
      unsigned long long high = (unsigned long long)pcs_wrap_pattern(3, background, 0, 1);
      unsigned long long inverse_low = (unsigned long long)pcs_wrap_pattern(3, background, 1, 0);
      unsigned long long inverse_high = (unsigned long long)pcs_wrap_pattern(3, background, 1, 1);
      unsigned long long kept_low = ~(low ^ inverse_low);
      unsigned long long kept_high = ~(high ^ inverse_high) & 1ull;
      int kept = width & 1 ? -1 : width - background;
      unsigned long long data = width == 64 ? low : low & ((1ull << width) - 1);
      int check = (int)((width == 64 ? high : low >> width) & 1ull);
      int march_bit;
      int bit;
      if (width < 63) kept_low &= (1ull << (width + 1)) - 1;
      if (width < 64) kept_high = 0;
      EXPECT_EQ("odd weight of the background", __builtin_parityll(low) ^ __builtin_parityll(high), 1);
      EXPECT_EQ("odd weight of the inverse", __builtin_parityll(inverse_low) ^ __builtin_parityll(inverse_high), 1);
      EXPECT_EQ("bits the inverse keeps", __builtin_popcountll(kept_low) + __builtin_popcountll(kept_high),
                kept < 0 ? 0 : 1);
      if (kept >= 0) {
        long long kept_bit = kept == 64 ? (long long)kept_high : (long long)((kept_low >> kept) & 1);
        EXPECT_EQ("bit the inverse keeps", kept_bit, 1);
      }
      for (bit = 0; bit < width; bit++) {
        march_bit = background != 0 && ((bit >> (background - 1)) & 1);
        EXPECT_EQ("data bit of the march background", (long long)((low >> bit) & 1ull), march_bit);
      }
      march_bit = background != 0 && ((width >> (background - 1)) & 1);
      EXPECT_EQ("check bit fixed by the weight", check,
                march_bit ^ !(__builtin_parityll(data) ^ march_bit));
    }
  }
  pcs_wrap_geometry(3, 6, 48, 3);
}

/* the default transparent program on one segment of wrapper 3, with the pause held */
static void check_transparent_patterns(void) {
  int check;

  /* n odd: the inverse of background 0 held through the pause inverts the check bit */
  pcs_wrap_clear_faults(3);
  pcs_wrap_geometry(3, 6, 48, 3);
  fill(3, 2990000);
  pcs_wrap_user_write(3, 9, 0x123456789ABCll, 3000000);
  check = pcs_wrap_check_bit(3, 9, 0x123456789ABCll);
  pcs_wrap_add_fault(3, MARCH_FAULT_RETENTION, 9, 48, 9, 48, 0, !check, 20000);
  EXPECT_EQ("check bit retention through the pause, n odd", pcs_wrap_segment_run(3, 0, 0, 3000010), 0);
  EXPECT_EQ("check bit retention, signature", pcs_wrap_outcome(3, WRAP_OUT_MISMATCH), 1);
  EXPECT_EQ("check bit retention, copy read clean", pcs_wrap_outcome(3, WRAP_OUT_COPY_FAILS), 0);
  pcs_wrap_user_write(3, 9, 0x123456789ABCll, 3100000);
  EXPECT_EQ("check bit retention, pause skipped", pcs_wrap_segment_run(3, 0, 1, 3100010), 1);
  pcs_wrap_clear_faults(3);

  /* n even: the check bit keeps the user's value through the pause, so a cell that loses that
     value is found and one that loses the other is not; a full inverse would find the other */
  pcs_wrap_geometry(3, 6, 47, 3);
  fill(3, 3190000);
  pcs_wrap_user_write(3, 9, 0x123456789ABCll, 3200000);
  check = pcs_wrap_check_bit(3, 9, 0x123456789ABCll);
  pcs_wrap_add_fault(3, MARCH_FAULT_RETENTION, 9, 47, 9, 47, 0, check, 20000);
  EXPECT_EQ("check bit retention of the user's value, n even", pcs_wrap_segment_run(3, 0, 0, 3200010), 0);
  EXPECT_EQ("retention of the user's value, copy read clean", pcs_wrap_outcome(3, WRAP_OUT_COPY_FAILS), 0);
  pcs_wrap_clear_faults(3);
  pcs_wrap_user_write(3, 9, 0x123456789ABCll, 3300000);
  pcs_wrap_add_fault(3, MARCH_FAULT_RETENTION, 9, 47, 9, 47, 0, !check, 20000);
  EXPECT_EQ("check bit retention of the inverse, n even", pcs_wrap_segment_run(3, 0, 0, 3300010), 1);
  pcs_wrap_clear_faults(3);
  pcs_wrap_geometry(3, 6, 48, 3);
  fill(3, 3400000);

  /* idempotent coupling from data bit 62 rising onto bit 63, both 0 in the word: bit 63 is the
     bit that the inverse of background 1 keeps, so no write moves bit 62 up with bit 63 at 0, and
     the segment passes where a full inverse would fail it */
  pcs_wrap_clear_faults(0);
  fill(0, 3990000);
  pcs_wrap_user_write(0, 20, 0x0123456789ABCDEFll & ~(3ll << 62), 4000000);
  pcs_wrap_add_fault(0, MARCH_FAULT_COUPLING_IDEMPOTENT, 20, 62, 20, 63, 1, 1, 0);
  EXPECT_EQ("coupling onto the kept bit", pcs_wrap_segment_run(0, 0, 1, 4000010), 1);
  EXPECT_EQ("coupling onto the kept bit leaves the word",
            pcs_wrap_user_read(0, 20, 4100000), 0x0123456789ABCDEFll & ~(3ll << 62));
  pcs_wrap_clear_faults(0);

  /* the same coupling with bit 63 at 1 is found in background 0 */
  pcs_wrap_user_write(0, 20, (0x0123456789ABCDEFll & ~(3ll << 62)) | (1ll << 63), 4200000);
  pcs_wrap_add_fault(0, MARCH_FAULT_COUPLING_IDEMPOTENT, 20, 62, 20, 63, 1, 1, 0);
  EXPECT_EQ("coupling with bit 63 at 1", pcs_wrap_segment_run(0, 0, 1, 4200010), 0);
  pcs_wrap_clear_faults(0);

  /* a word whose copy read fails is left out of the test: a stuck cell in it adds no mismatch */
  pcs_wrap_user_write(0, 30, 0x55ll, 4300000);
  pcs_wrap_poke(0, 30, 0x55ll ^ 1ll, pcs_wrap_check_bit(0, 30, 0x55ll), 4300001);
  pcs_wrap_add_fault(0, MARCH_FAULT_STUCK_AT, 30, 40, 30, 40, 0, 0, 0);
  EXPECT_EQ("failed copy read fails the segment", pcs_wrap_segment_run(0, 0, 1, 4300010), 0);
  EXPECT_EQ("failed copy read counted", pcs_wrap_outcome(0, WRAP_OUT_COPY_FAILS), 1);
  EXPECT_EQ("failed word left out of the test", pcs_wrap_outcome(0, WRAP_OUT_MISMATCH), 0);
  EXPECT_EQ("failed word restored as read", pcs_wrap_peek(0, 30, 0), 0x55ll ^ 1ll);
  pcs_wrap_clear_faults(0);
}

/* the bus judge on a short grant of wrapper 3 in march mode */
static void pins(int own, int ack, int rvalid, int err, long long cycle) { pcs_wrap_pins(own, ack, rvalid, err, cycle); }

static void check_judge(void) {
  int errors_before = pcs_model_errors();
  long long cycle = 100;
  int addr;
  pcs_model_reset(0);
  pcs_model_reset(1);
  pcs_wrap_track(1);
  /* a program of one element, write background 0, then the clear */
  pcs_wrap_program(0, 0, 0x90);
  pcs_wrap_program_control(0, 0, 1);
  pcs_wrap_set_mode(3, WRAP_MODE_MARCH | 4, 0, 10);

  /* a grant, the descriptor, a few operations, a release without keep */
  pins(1 << 3, 0, 0, 0, cycle);
  pins(1 << 3, 1 << 3, 0, 0, cycle + 5);
  pcs_wrap_op(3, WRAP_OP_DESCRIPTOR, 0, 0, 0, 0, cycle + 6);
  pcs_wrap_rdata(3, pcs_wrap_descriptor(3), 0, cycle + 9);
  pins(1 << 3, 1 << 3, 1 << 3, 0, cycle + 9);
  for (addr = 0; addr < 128; addr++) {
    int word = addr % 64;
    long long value = addr < 64 ? 0 : (long long)pcs_wrap_check_bit(3, word, 0) << 48;
    pcs_wrap_op(3, WRAP_OP_WRITE, word, value, 0, 0, cycle + 10 + addr);
    pins(1 << 3, 1 << 3, 0, 0, cycle + 10 + addr);
  }
  pcs_wrap_op(3, WRAP_OP_RELEASE, 0, 0, 0, 0, cycle + 140);
  pins(1 << 3, 0, 0, 0, cycle + 144);
  pins(0, 0, 0, 0, cycle + 146);
  EXPECT_EQ("judge: grants", pcs_wrap_value(3, WRAP_GRANTS), 1);
  EXPECT_EQ("judge: tests", pcs_wrap_value(3, WRAP_TESTS), 1);
  EXPECT_EQ("judge: no violation", pcs_model_errors() - errors_before, 0);

  /* an acknowledge that falls before the release is a protocol error of reason 4 */
  cycle = 600;
  pins(1 << 3, 0, 0, 0, cycle);
  pins(1 << 3, 1 << 3, 0, 0, cycle + 5);
  pcs_wrap_op(3, WRAP_OP_DESCRIPTOR, 0, 0, 0, 0, cycle + 6);
  pcs_wrap_rdata(3, pcs_wrap_descriptor(3), 0, cycle + 9);
  pins(1 << 3, 0, 0, 0, cycle + 12);
  pcs_wrap_op(3, WRAP_OP_RELEASE, 0, 0, 0, 0, cycle + 14);
  pins(0, 0, 0, 0, cycle + 16);
  EXPECT_EQ("judge: early acknowledge fall", pcs_wrap_value(3, WRAP_LAST_REASON), WRAP_ERR_ACK_EARLY);
  EXPECT_EQ("judge: protocol errors", pcs_wrap_value(3, WRAP_PROTOCOL_MIN), 1);
  EXPECT_EQ("judge: class 14", pcs_wrap_class(WRAP_CLASS_PROTOCOL, 0), 1);
  EXPECT_EQ("judge: aborted grant is no test", pcs_wrap_value(3, WRAP_TESTS), 1);

  /* read data in the drain window is discarded, and after it is a stray */
  pcs_wrap_rdata(3, 0, 0, cycle + 30);
  EXPECT_EQ("judge: drain discards", pcs_wrap_value(3, WRAP_PROTOCOL_MIN), 1);
  pcs_wrap_rdata(3, 0, 0, cycle + 60);
  EXPECT_EQ("judge: stray after drain", pcs_wrap_value(3, WRAP_LAST_REASON), WRAP_ERR_STRAY);
  EXPECT_EQ("judge: alarm 9", (pcs_wrap_alarms() >> WRAP_ALARM_WRAPPER) & 1, 1);

  /* a functional read check failure counts in class 13 */
  pins(0, 0, 0, 2 << 6, cycle + 70);
  EXPECT_EQ("judge: read check errors", pcs_wrap_value(3, WRAP_READ_ERRORS), 1);
  EXPECT_EQ("judge: class 13", pcs_wrap_class(WRAP_CLASS_READ, 0), 1);

  /* a request raised in the drain window is a violation */
  pins(1 << 3, 0, 0, 0, cycle + 72);
  EXPECT_EQ("judge: request after the drain window", pcs_wrap_value(3, WRAP_VIOLATIONS), 0);
  pins(0, 0, 0, 0, cycle + 72 + 1024);
  EXPECT_EQ("judge: withdrawal counted", pcs_wrap_value(3, WRAP_GRANT_TIMEOUTS), 1);

  pcs_wrap_track(0);
  pcs_model_report_clear();
  pcs_model_clear_errors();
}

int pcs_wrap_selftest(void) {
  failures = 0;
  checks = 0;
  pcs_wrap_configure(4);
  check_descriptors();
  check_march();
  check_transparent();
  check_patterns();
  check_transparent_patterns();
  check_judge();
  pcs_wrap_configure(4);
  pcs_model_wrap_hooks(NULL);
  printf("wrapper model selftest: %d checks, %d failures\n", checks, failures);
  return failures;
}
