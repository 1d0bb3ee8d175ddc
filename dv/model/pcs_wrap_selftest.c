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
  check_judge();
  pcs_wrap_configure(4);
  pcs_model_wrap_hooks(NULL);
  printf("wrapper model selftest: %d checks, %d failures\n", checks, failures);
  return failures;
}
