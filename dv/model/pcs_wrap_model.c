#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcs_march.h"
#include "pcs_model.h"
#include "pcs_wrap.h"
#include "../../sw/pcs_regs.h"

typedef unsigned __int128 wword_t;

/* one bus operation of a predicted test */
typedef struct {
  int write;
  int addr;
  wword_t value;
} wrap_step_t;

#define WRAP_BACKGROUNDS 7
#define WRAP_TILE_WORDS 64
#define WRAP_MAX_READS 256
/* cycles of tolerance on the block's timers, counted from what the pins show */
#define WRAP_SLACK 4
/* a register read this close to a change of the wrapper's counters is not judged */
#define WRAP_READ_SLACK 8
#define WRAP_GRANT_TIMEOUT_RESET 1024u
#define WRAP_OVERDUE_UNIT 1024ll
#define WRAP_MERGE_WINDOW 8
#define WRAP_COMMIT_RACE 16

enum { PHASE_IDLE, PHASE_REQUEST, PHASE_OWNED, PHASE_RELEASED };

typedef struct {
  /* geometry and the array */
  int words_log2;
  int width;
  int row_log2;
  march_fault_t faults[WRAP_MAX_FAULTS];
  int fault_count;
  wword_t cells[WRAP_MAX_WORDS];
  long long written_at[WRAP_MAX_WORDS];
  long long now;

  /* outcome of the last run */
  long long operations;
  int first_fail;
  int fail_total;
  int fail_list[WRAP_MAX_WORDS];
  unsigned char fail_seen[WRAP_MAX_WORDS];
  int pass;
  int keep;
  int copy_fails;
  int mismatch;
  int segment;

  /* registers */
  unsigned mode_reg;
  unsigned deadline_reg;
  unsigned active_mode;
  unsigned active_deadline;
  unsigned previous_mode;
  long long mode_changed;
  long long mode_on_since;

  /* pins as the block sees them */
  int own;
  int ack;
  long long own_rise;
  long long own_fall;
  long long ack_fall;
  int phase;
  int grant_mode;
  int grant_skip;
  int ops;
  int descriptor_done;
  int errors_in_grant;
  int errors_before_release;
  int test_writes;
  int release_keep;
  long long release_cycle;
  long long read_issue[WRAP_MAX_READS];
  int read_descriptor[WRAP_MAX_READS];
  int read_head;
  int read_count;
  int first_segment_seen;
  int quiet;
  int segment_uncertain;
  int segment_restart;
  unsigned latched;
  long long deadline_restart;
  int overdue;
  long long last_report[2];

  /* operations of the predicted march test, in bus order, and the next one expected */
  wrap_step_t *steps;
  size_t step_count;
  size_t step_capacity;
  size_t step_next;
  int recording;
  int steps_wrong;

  /* expectations */
  long long value[WRAP_VALUES];
} wrap_t;

static struct {
  int count;
  int configured;
  int tracking;
  wrap_t wrapper[WRAP_MAX];
  unsigned program[2][PCS_ELEMENTS];
  unsigned program_ctrl[2];
  unsigned active_program[2][PCS_ELEMENTS];
  unsigned active_ctrl[2];
  long long program_changed;
  unsigned grant_timeout_reg;
  unsigned active_grant_timeout;
  long long reset_release;
  int last_served;
  int owned;
  int alarms;
  long long class_min[3];
  long long class_max[3];
  int read_error;
} wraps;

/* defaults of the block: wrappers 0 to 3 of the testbench, the others 64 x 8 */
static const int default_words_log2[WRAP_MAX] = {10, 8, 12, 6, 6, 6, 6, 6};
static const int default_width[WRAP_MAX] = {64, 32, 16, 48, 8, 8, 8, 8};
static const int default_row_log2[WRAP_MAX] = {5, 4, 6, 3, 3, 3, 3, 3};

static int words_of(const wrap_t *wrap) { return 1 << wrap->words_log2; }

static wword_t stored_mask(const wrap_t *wrap) { return (((wword_t)1) << (wrap->width + 1)) - 1; }

static wword_t data_mask(const wrap_t *wrap) { return (((wword_t)1) << wrap->width) - 1; }

static wword_t bit_of(int bit_index) { return ((wword_t)1) << bit_index; }

static int parity(wword_t value) {
  uint64_t folded = (uint64_t)value ^ (uint64_t)(value >> 64);
  return __builtin_parityll(folded);
}

/* check bit of a functional write: data parity XOR address parity */
static wword_t with_check(const wrap_t *wrap, wword_t data, int addr) {
  data &= data_mask(wrap);
  return data | ((wword_t)(parity(data) ^ __builtin_parity((unsigned)addr)) << wrap->width);
}

static int check_fails(const wrap_t *wrap, wword_t word, int addr) {
  return ((int)(word >> wrap->width) & 1) != (parity(word & data_mask(wrap)) ^ __builtin_parity((unsigned)addr));
}

static wword_t join(long long low, long long high) {
  return (wword_t)(uint64_t)low | ((wword_t)(uint64_t)high << 64);
}

static wrap_t *wrapper_at(int wrapper, const char *what) {
  if (wrapper < 0 || wrapper >= WRAP_MAX || (wraps.configured && wrapper >= wraps.count)) {
    pcs_model_fail("wrapper model: %s of wrapper %d", what, wrapper);
    return NULL;
  }
  return &wraps.wrapper[wrapper];
}

/* cells and faults, as the memory model treats them */

static int neighbour_words(int first, int second) {
  return (first + 1 == second || second + 1 == first) && first / WRAP_TILE_WORDS == second / WRAP_TILE_WORDS;
}

static int neighbour_bits(int first, int second) { return first + 1 == second || second + 1 == first; }

static int fault_valid(const wrap_t *wrap, const march_fault_t *fault) {
  int words = words_of(wrap);
  int bits = wrap->width + 1;
  if (fault->addr < 0 || fault->addr >= words || fault->bit_index < 0 || fault->bit_index >= bits) {
    return 0;
  }
  switch (fault->kind) {
    case MARCH_FAULT_STUCK_AT:
    case MARCH_FAULT_TRANSITION:
    case MARCH_FAULT_ADDR_NO_CELL:
      return 1;
    case MARCH_FAULT_RETENTION:
      return fault->cycles >= 0;
    case MARCH_FAULT_ADDR_OTHER_CELL:
    case MARCH_FAULT_ADDR_MULTI_CELL:
      return fault->partner_addr >= 0 && fault->partner_addr < words &&
             __builtin_popcount((unsigned)(fault->addr ^ fault->partner_addr)) == 1;
    case MARCH_FAULT_COUPLING_INVERSION:
    case MARCH_FAULT_COUPLING_IDEMPOTENT:
    case MARCH_FAULT_COUPLING_STATE:
      if (fault->partner_addr == fault->addr) {
        return fault->partner_bit >= 0 && fault->partner_bit < bits &&
               neighbour_bits(fault->bit_index, fault->partner_bit);
      }
      /* a wrapper array also couples the same bit of the words one row above and below */
      return fault->partner_addr >= 0 && fault->partner_addr < words && fault->partner_bit == fault->bit_index &&
             (neighbour_words(fault->addr, fault->partner_addr) ||
              fault->addr - fault->partner_addr == (1 << wrap->row_log2) ||
              fault->partner_addr - fault->addr == (1 << wrap->row_log2));
    default:
      return 0;
  }
}

static wword_t force_stuck(const wrap_t *wrap, int addr, wword_t word) {
  int index;
  for (index = 0; index < wrap->fault_count; index++) {
    const march_fault_t *fault = &wrap->faults[index];
    if (fault->kind == MARCH_FAULT_STUCK_AT && fault->addr == addr) {
      word = fault->value ? (word | bit_of(fault->bit_index)) : (word & ~bit_of(fault->bit_index));
    }
  }
  return word;
}

static void decay(wrap_t *wrap, int addr) {
  int index;
  for (index = 0; index < wrap->fault_count; index++) {
    const march_fault_t *fault = &wrap->faults[index];
    wword_t bit = bit_of(fault->bit_index);
    if (fault->kind == MARCH_FAULT_RETENTION && fault->addr == addr &&
        wrap->now - wrap->written_at[addr] > fault->cycles &&
        ((wrap->cells[addr] & bit) != 0) == (fault->value != 0)) {
      wrap->cells[addr] = force_stuck(wrap, addr, wrap->cells[addr] ^ bit);
    }
  }
}

static wword_t load(wrap_t *wrap, int addr) {
  decay(wrap, addr);
  return wrap->cells[addr];
}

static void disturb(wrap_t *wrap, int addr, int bit_index, int value) {
  wword_t bit = bit_of(bit_index);
  decay(wrap, addr);
  wrap->cells[addr] = force_stuck(wrap, addr, value ? (wrap->cells[addr] | bit) : (wrap->cells[addr] & ~bit));
}

static void store(wrap_t *wrap, int addr, wword_t word) {
  wword_t old_word;
  int index;
  decay(wrap, addr);
  old_word = wrap->cells[addr];
  word &= stored_mask(wrap);
  for (index = 0; index < wrap->fault_count; index++) {
    const march_fault_t *fault = &wrap->faults[index];
    wword_t bit = bit_of(fault->bit_index);
    if (fault->kind == MARCH_FAULT_TRANSITION && fault->addr == addr &&
        ((old_word & bit) != 0) != (fault->value != 0) && ((word & bit) != 0) == (fault->value != 0)) {
      word = (word & ~bit) | (old_word & bit);
    }
  }
  wrap->cells[addr] = force_stuck(wrap, addr, word);
  wrap->written_at[addr] = wrap->now;
  for (index = 0; index < wrap->fault_count; index++) {
    const march_fault_t *fault = &wrap->faults[index];
    wword_t bit = bit_of(fault->bit_index);
    int aggressor = (wrap->cells[fault->addr] & bit) != 0;
    int aggressor_changed = fault->addr == addr && aggressor != ((old_word & bit) != 0);
    if (fault->kind == MARCH_FAULT_COUPLING_INVERSION && aggressor_changed && aggressor == fault->trigger) {
      int victim = (load(wrap, fault->partner_addr) & bit_of(fault->partner_bit)) != 0;
      disturb(wrap, fault->partner_addr, fault->partner_bit, !victim);
    } else if (fault->kind == MARCH_FAULT_COUPLING_IDEMPOTENT && aggressor_changed && aggressor == fault->trigger) {
      disturb(wrap, fault->partner_addr, fault->partner_bit, fault->value);
    } else if (fault->kind == MARCH_FAULT_COUPLING_STATE && (fault->addr == addr || fault->partner_addr == addr) &&
               ((load(wrap, fault->addr) & bit) != 0) == (fault->trigger != 0)) {
      disturb(wrap, fault->partner_addr, fault->partner_bit, fault->value);
    }
  }
}

static int decoder_fault(const wrap_t *wrap, int addr) {
  int index;
  for (index = 0; index < wrap->fault_count; index++) {
    int kind = wrap->faults[index].kind;
    if (wrap->faults[index].addr == addr && (kind == MARCH_FAULT_ADDR_NO_CELL ||
                                             kind == MARCH_FAULT_ADDR_OTHER_CELL ||
                                             kind == MARCH_FAULT_ADDR_MULTI_CELL)) {
      return index;
    }
  }
  return -1;
}

static wword_t array_read(wrap_t *wrap, int addr) {
  int index = decoder_fault(wrap, addr);
  const march_fault_t *fault;
  if (index < 0) {
    return load(wrap, addr);
  }
  fault = &wrap->faults[index];
  switch (fault->kind) {
    case MARCH_FAULT_ADDR_NO_CELL:
      return fault->value ? stored_mask(wrap) : 0;
    case MARCH_FAULT_ADDR_OTHER_CELL:
      return load(wrap, fault->partner_addr);
    default:
      return fault->value ? (load(wrap, addr) | load(wrap, fault->partner_addr))
                          : (load(wrap, addr) & load(wrap, fault->partner_addr));
  }
}

static void array_write(wrap_t *wrap, int addr, wword_t word) {
  int index = decoder_fault(wrap, addr);
  if (index < 0) {
    store(wrap, addr, word);
  } else if (wrap->faults[index].kind == MARCH_FAULT_ADDR_OTHER_CELL) {
    store(wrap, wrap->faults[index].partner_addr, word);
  } else if (wrap->faults[index].kind == MARCH_FAULT_ADDR_MULTI_CELL) {
    store(wrap, addr, word);
    store(wrap, wrap->faults[index].partner_addr, word);
  }
}

/* march backgrounds over width + 1 bits: background k has bit i equal to bit k-1 of i, the inverse
   every stored bit inverted */
static wword_t background(const wrap_t *wrap, int index) {
  wword_t pattern = 0;
  int bit_index;
  for (bit_index = 0; bit_index <= wrap->width; bit_index++) {
    if (index != 0 && ((bit_index >> (index - 1)) & 1)) {
      pattern |= bit_of(bit_index);
    }
  }
  return pattern;
}

/* transparent patterns, every one of odd weight over the n = width + 1 stored bits */
static wword_t transparent_background(const wrap_t *wrap, int index) {
  wword_t pattern = background(wrap, index);
  if (!parity(pattern)) {
    pattern ^= bit_of(wrap->width);
  }
  return pattern;
}

/* with n odd, bit width - k keeps the background's value */
static wword_t transparent_inverse(const wrap_t *wrap, int index) {
  wword_t flipped = stored_mask(wrap);
  if (((wrap->width + 1) & 1) != 0) {
    flipped &= ~bit_of(wrap->width - index);
  }
  return transparent_background(wrap, index) ^ flipped;
}

/* fast column counts the column (low address bits) fastest, fast row the row */
static int wrap_address(const wrap_t *wrap, unsigned element, int step) {
  int words = words_of(wrap);
  int row_words = 1 << wrap->row_log2;
  int rows = words / row_words;
  int position = ((element >> PCS_ELEM_DOWN_SHIFT) & 1u) ? words - 1 - step : step;
  if ((element >> PCS_ELEM_FAST_ROW_SHIFT) & 1u) {
    return (position % rows) * row_words + position / rows;
  }
  return position;
}

static void record_fail(wrap_t *wrap, int addr) {
  if (wrap->first_fail < 0) {
    wrap->first_fail = addr;
  }
  if (!wrap->fail_seen[addr]) {
    wrap->fail_seen[addr] = 1;
    wrap->fail_list[wrap->fail_total++] = addr;
  }
}

static void step_add(wrap_t *wrap, int write, int addr, wword_t value) {
  if (!wrap->recording) return;
  if (wrap->step_count == wrap->step_capacity) {
    wrap->step_capacity = wrap->step_capacity ? 2 * wrap->step_capacity : 4096;
    wrap->steps = (wrap_step_t *)realloc(wrap->steps, wrap->step_capacity * sizeof(wrap_step_t));
  }
  wrap->steps[wrap->step_count].write = write;
  wrap->steps[wrap->step_count].addr = addr;
  wrap->steps[wrap->step_count].value = value;
  wrap->step_count++;
}

static void outcome_clear(wrap_t *wrap) {
  wrap->first_fail = -1;
  wrap->fail_total = 0;
  wrap->copy_fails = 0;
  wrap->mismatch = 0;
  wrap->pass = 1;
  wrap->keep = 0;
  wrap->segment = -1;
  memset(wrap->fail_seen, 0, sizeof(wrap->fail_seen));
}

/* a whole march test from the given cycle: one operation per cycle, pauses unless skipped, then the
   clear of every word to zero */
static int march_run(wrap_t *wrap, const unsigned *elements, unsigned ctrl, int skip_pause, long long cycle) {
  int last = (int)(ctrl & 0xFu);
  int backgrounds = (int)((ctrl >> PCS_MARCH_CTRL_BG_MASK_SHIFT) & 0x7Fu);
  int words = words_of(wrap);
  int first_background = -1;
  int bg;
  int addr;
  long long start;

  outcome_clear(wrap);
  if (cycle > wrap->now) {
    wrap->now = cycle;
  }
  start = wrap->now;
  for (bg = 0; bg < WRAP_BACKGROUNDS; bg++) {
    wword_t pattern;
    int element_index;
    if (!((backgrounds >> bg) & 1)) {
      continue;
    }
    if (first_background < 0) {
      first_background = bg;
    }
    pattern = background(wrap, bg);
    for (element_index = 0; element_index <= last; element_index++) {
      unsigned element = elements[element_index];
      unsigned count;
      int step;
      if (((element >> PCS_ELEM_FIRST_BG_SHIFT) & 1u) && bg != first_background) {
        continue;
      }
      if ((element >> PCS_ELEM_PAUSE_SHIFT) & 1u) {
        if (!skip_pause) {
          wrap->now += element >> PCS_ELEM_PAUSE_LENGTH_SHIFT;
        }
        continue;
      }
      count = (element >> PCS_ELEM_OP_COUNT_SHIFT) & 7u;
      for (step = 0; step < words; step++) {
        int test_addr = wrap_address(wrap, element, step);
        unsigned op;
        for (op = 0; op < count; op++) {
          int write = (element >> (PCS_ELEM_OP_WRITE_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          int invert = (element >> (PCS_ELEM_OP_INVERT_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          wword_t value = invert ? (~pattern & stored_mask(wrap)) : pattern;
          step_add(wrap, write, test_addr, value);
          if (write) {
            array_write(wrap, test_addr, value);
          } else if (array_read(wrap, test_addr) != value) {
            record_fail(wrap, test_addr);
          }
          wrap->now++;
        }
      }
    }
  }
  for (addr = 0; addr < words; addr++) {
    step_add(wrap, 1, addr, with_check(wrap, 0, addr));
    array_write(wrap, addr, with_check(wrap, 0, addr));
    wrap->now++;
  }
  wrap->operations = wrap->now - start;
  wrap->pass = wrap->fail_total == 0;
  wrap->keep = 0;
  return wrap->pass;
}

/* one transparent segment: copy reads with the check bit, the program on the test states of the
   words whose copy read passed, compare, and the restore of every word from the copy */
static int segment_run(wrap_t *wrap, const unsigned *elements, unsigned ctrl, int segment, int skip_pause,
                       long long cycle) {
  int last = (int)(ctrl & 0xFu);
  int backgrounds = (int)((ctrl >> PCS_TTE_CTRL_BG_MASK_SHIFT) & 0x7Fu);
  int words = words_of(wrap) < WRAP_SEGMENT_WORDS ? words_of(wrap) : WRAP_SEGMENT_WORDS;
  int base = segment * WRAP_SEGMENT_WORDS;
  wword_t copy[WRAP_SEGMENT_WORDS];
  int failed_copy[WRAP_SEGMENT_WORDS];
  int first_background = -1;
  int bg;
  int offset;
  long long start;

  outcome_clear(wrap);
  wrap->segment = segment;
  if (base >= words_of(wrap)) {
    pcs_model_fail("wrapper model: segment %d beyond %d words", segment, words_of(wrap));
    return 0;
  }
  if (cycle > wrap->now) {
    wrap->now = cycle;
  }
  start = wrap->now;
  for (offset = 0; offset < words; offset++) {
    copy[offset] = array_read(wrap, base + offset);
    failed_copy[offset] = check_fails(wrap, copy[offset], base + offset);
    if (failed_copy[offset]) {
      wrap->copy_fails++;
      record_fail(wrap, base + offset);
    }
    wrap->now++;
  }
  for (bg = 0; bg < WRAP_BACKGROUNDS; bg++) {
    wword_t pattern;
    wword_t inverse;
    int element_index;
    if (!((backgrounds >> bg) & 1)) {
      continue;
    }
    if (first_background < 0) {
      first_background = bg;
    }
    pattern = transparent_background(wrap, bg);
    inverse = transparent_inverse(wrap, bg);
    for (element_index = 0; element_index <= last; element_index++) {
      unsigned element = elements[element_index];
      unsigned count;
      int step;
      if (((element >> PCS_ELEM_FIRST_BG_SHIFT) & 1u) && bg != first_background) {
        continue;
      }
      if ((element >> PCS_ELEM_PAUSE_SHIFT) & 1u) {
        if (!skip_pause) {
          wrap->now += element >> PCS_ELEM_PAUSE_LENGTH_SHIFT;
        }
        continue;
      }
      count = (element >> PCS_ELEM_OP_COUNT_SHIFT) & 7u;
      for (step = 0; step < words; step++) {
        int position = ((element >> PCS_ELEM_DOWN_SHIFT) & 1u) ? words - 1 - step : step;
        unsigned op;
        for (op = 0; op < count; op++) {
          int write = (element >> (PCS_ELEM_OP_WRITE_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          int invert = (element >> (PCS_ELEM_OP_INVERT_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          wword_t state = copy[position] ^ (invert ? inverse : pattern);
          /* the cycle stays counted, so retention times do not depend on the copy reads */
          if (failed_copy[position]) {
            wrap->now++;
            continue;
          }
          if (write) {
            array_write(wrap, base + position, state);
          } else if (array_read(wrap, base + position) != state) {
            wrap->mismatch = 1;
          }
          wrap->now++;
        }
      }
    }
  }
  for (offset = 0; offset < words; offset++) {
    array_write(wrap, base + offset, copy[offset]);
    wrap->now++;
  }
  wrap->operations = wrap->now - start;
  wrap->pass = !wrap->mismatch && wrap->copy_fails == 0;
  wrap->keep = wrap->pass;
  return wrap->pass;
}

/* configuration */

static void wrap_reset_registers(void) {
  int index;
  for (index = 0; index < WRAP_MAX; index++) {
    wrap_t *wrap = &wraps.wrapper[index];
    wrap->mode_reg = 0;
    wrap->deadline_reg = 0;
    wrap->active_mode = 0;
    wrap->active_deadline = 0;
    wrap->previous_mode = 0;
    wrap->mode_changed = -1000;
    wrap->mode_on_since = -1;
  }
  wraps.grant_timeout_reg = WRAP_GRANT_TIMEOUT_RESET;
  wraps.active_grant_timeout = WRAP_GRANT_TIMEOUT_RESET;
  for (index = 0; index < (int)PCS_ELEMENTS; index++) {
    wraps.active_program[0][index] = index < 8 ? 0 : 0;
  }
  wraps.active_program[0][0] = PCS_MARCH_ELEM_RESET_0;
  wraps.active_program[0][1] = PCS_MARCH_ELEM_RESET_1;
  wraps.active_program[0][2] = PCS_MARCH_ELEM_RESET_2;
  wraps.active_program[0][3] = PCS_MARCH_ELEM_RESET_3;
  wraps.active_program[0][4] = PCS_MARCH_ELEM_RESET_4;
  wraps.active_program[0][5] = PCS_MARCH_ELEM_RESET_5;
  wraps.active_program[0][6] = PCS_MARCH_ELEM_RESET_6;
  wraps.active_program[0][7] = PCS_MARCH_ELEM_RESET_7;
  wraps.active_ctrl[0] = PCS_MARCH_CTRL_RESET;
  memset(wraps.active_program[1], 0, sizeof(wraps.active_program[1]));
  wraps.active_program[1][0] = PCS_TTE_ELEM_RESET_0;
  wraps.active_program[1][1] = PCS_TTE_ELEM_RESET_1;
  wraps.active_program[1][2] = PCS_TTE_ELEM_RESET_2;
  wraps.active_program[1][3] = PCS_TTE_ELEM_RESET_3;
  wraps.active_program[1][4] = PCS_TTE_ELEM_RESET_4;
  wraps.active_program[1][5] = PCS_TTE_ELEM_RESET_5;
  wraps.active_program[1][6] = PCS_TTE_ELEM_RESET_6;
  wraps.active_ctrl[1] = PCS_TTE_CTRL_RESET;
}

static void judge_reset(long long cycle) {
  int index;
  for (index = 0; index < WRAP_MAX; index++) {
    wrap_t *wrap = &wraps.wrapper[index];
    /* a grant cut by the reset ends without a verdict */
    if (wrap->phase != PHASE_IDLE || wrap->own) {
      wrap->value[WRAP_ABORTS]++;
      wrap->value[WRAP_LAST_GRANT_END] = cycle;
    }
    wrap->own = 0;
    wrap->ack = 0;
    wrap->phase = PHASE_IDLE;
    wrap->read_count = 0;
    wrap->read_head = 0;
    wrap->own_fall = cycle;
    memset(wrap->value, 0, sizeof(wrap->value));
    wrap->value[WRAP_LAST_GRANT_END] = cycle;
    wrap->deadline_restart = cycle;
    wrap->overdue = 0;
    wrap->latched = 0;
    wrap->segment_uncertain = 0;
    wrap->segment_restart = 0;
    wrap->last_report[0] = -1000;
    wrap->last_report[1] = -1000;
  }
  wraps.owned = -1;
  wraps.last_served = -1;
  wraps.reset_release = cycle + 1;
  wraps.alarms = 0;
  memset(wraps.class_min, 0, sizeof(wraps.class_min));
  memset(wraps.class_max, 0, sizeof(wraps.class_max));
}

static void hook_reset(long long cycle) {
  wrap_reset_registers();
  judge_reset(cycle);
}

static int hook_decode(unsigned addr) {
  if (addr == WRAP_GRANT_TIMEOUT_OFFSET) return 1;
  if (addr == WRAP_INFO_OFFSET) return 2;
  if (addr >= WRAP_BASE && addr < WRAP_BASE + WRAP_STRIDE * WRAP_MAX) {
    unsigned reg = (addr - WRAP_BASE) % WRAP_STRIDE;
    unsigned wrapper = (addr - WRAP_BASE) / WRAP_STRIDE;
    if ((int)wrapper < wraps.count && (reg == WRAP_MODE_REG || reg == WRAP_DEADLINE_REG)) return 1;
    return 2;
  }
  return 0;
}

static unsigned *hook_store(unsigned addr) {
  static unsigned scratch;
  if (addr == WRAP_GRANT_TIMEOUT_OFFSET) return &wraps.grant_timeout_reg;
  if (addr >= WRAP_BASE && addr < WRAP_BASE + WRAP_STRIDE * WRAP_MAX) {
    wrap_t *wrap = &wraps.wrapper[(addr - WRAP_BASE) / WRAP_STRIDE];
    unsigned reg = (addr - WRAP_BASE) % WRAP_STRIDE;
    if (reg == WRAP_MODE_REG) return &wrap->mode_reg;
    if (reg == WRAP_DEADLINE_REG) return &wrap->deadline_reg;
  }
  return &scratch;
}

static unsigned hook_mask(unsigned addr) {
  unsigned reg = (addr - WRAP_BASE) % WRAP_STRIDE;
  if (addr == WRAP_GRANT_TIMEOUT_OFFSET) return 0xFFFFu;
  return reg == WRAP_MODE_REG ? 0x7u : 0xFFFFu;
}

static long long *value_of(int wrapper, int which) { return &wraps.wrapper[wrapper].value[which]; }

/* the read-only registers are judged where the model is sure of them; the state field and the
   counters only away from a change */
static unsigned hook_expected(unsigned addr, long long cycle, unsigned *value) {
  wrap_t *wrap;
  unsigned reg;
  int wrapper;
  *value = 0;
  if (addr == WRAP_GRANT_TIMEOUT_OFFSET) {
    *value = wraps.grant_timeout_reg ? wraps.grant_timeout_reg : WRAP_GRANT_TIMEOUT_RESET;
    return 0xFFFFFFFFu;
  }
  if (addr == WRAP_INFO_OFFSET) {
    *value = (unsigned)wraps.count;
    return 0xFu;
  }
  wrapper = (int)((addr - WRAP_BASE) / WRAP_STRIDE);
  reg = (addr - WRAP_BASE) % WRAP_STRIDE;
  if (wrapper >= wraps.count) {
    return 0xFFFFFFFFu;
  }
  wrap = &wraps.wrapper[wrapper];
  if (reg == WRAP_MODE_REG) {
    *value = wrap->mode_reg;
    return 0xFFFFFFFFu;
  }
  if (reg == WRAP_DEADLINE_REG) {
    *value = wrap->deadline_reg;
    return 0xFFFFFFFFu;
  }
  if (!wraps.tracking || cycle - wrap->value[WRAP_CHANGED] <= WRAP_READ_SLACK || wrap->phase != PHASE_IDLE ||
      wrap->own) {
    return 0u;
  }
  switch (reg) {
    case WRAP_STATUS_REG: {
      unsigned mask = (1u << 4) | (1u << 5) | (wrap->segment_uncertain ? 0u : 0xFFu << 8) | (0xFu << 16);
      *value = ((unsigned)wrap->value[WRAP_LAST_FAILED] << 4) | ((unsigned)wrap->value[WRAP_LAST_KEPT] << 5) |
               ((unsigned)wrap->value[WRAP_NEXT_SEGMENT] << 8) | ((unsigned)wrap->value[WRAP_LAST_REASON] << 16);
      return mask;
    }
    case WRAP_ACTIVE_REG:
      *value = wrap->latched;
      return 0xFFFF0007u;
    case WRAP_LAST_FAIL_REG:
      if (wrap->value[WRAP_FAILED] == 0) {
        *value = 0;
        return 0xFFFFFFFFu;
      }
      *value = (1u << 31) | ((unsigned)wrap->value[WRAP_LAST_FAIL_WORD] & 0xFFFu);
      return wrap->value[WRAP_LAST_FAIL_WORD] < 0 ? (1u << 31) : 0xFFFFFFFFu;
    case WRAP_DONE_REG:
      *value = (unsigned)(wrap->value[WRAP_TESTS] + wrap->value[WRAP_SEGMENTS]) & 0xFFFFu;
      *value |= ((unsigned)(wrap->value[WRAP_SWEEPS] + wrap->value[WRAP_PASSED]) & 0xFFFFu) << 16;
      return wrap->segment_uncertain ? 0xFFFFu : 0xFFFFFFFFu;
    case WRAP_FAILS_REG:
      *value = (unsigned)wrap->value[WRAP_FAILED] & 0xFFFFu;
      *value |= ((unsigned)(wrap->value[WRAP_READ_ERRORS] > 0xFFFF ? 0xFFFF : wrap->value[WRAP_READ_ERRORS])) << 16;
      return 0xFFFFFFFFu;
    case WRAP_ERRORS_REG:
      *value = (unsigned)wrap->value[WRAP_GRANT_TIMEOUTS] & 0xFFFFu;
      if (wrap->value[WRAP_PROTOCOL_MIN] == wrap->value[WRAP_PROTOCOL_MAX]) {
        *value |= ((unsigned)wrap->value[WRAP_PROTOCOL_MIN] & 0xFFFFu) << 16;
        return 0xFFFFFFFFu;
      }
      return 0xFFFFu;
    default:
      return 0u;
  }
}

static void hook_commit(long long cycle, const unsigned *march, unsigned march_ctrl, const unsigned *tte,
                        unsigned tte_ctrl) {
  int index;
  memcpy(wraps.active_program[0], march, sizeof(wraps.active_program[0]));
  memcpy(wraps.active_program[1], tte, sizeof(wraps.active_program[1]));
  wraps.active_ctrl[0] = march_ctrl;
  wraps.active_ctrl[1] = tte_ctrl;
  wraps.program_changed = cycle;
  wraps.active_grant_timeout = wraps.grant_timeout_reg ? wraps.grant_timeout_reg : WRAP_GRANT_TIMEOUT_RESET;
  for (index = 0; index < WRAP_MAX; index++) {
    wrap_t *wrap = &wraps.wrapper[index];
    unsigned mode = wrap->mode_reg & 3u;
    if (mode == 3u) {
      mode = WRAP_MODE_OFF;
    }
    if ((wrap->active_mode & 3u) != mode || wrap->active_deadline != wrap->deadline_reg) {
      if (mode != WRAP_MODE_OFF && (wrap->active_mode & 3u) == WRAP_MODE_OFF) {
        wrap->mode_on_since = cycle;
      }
      if ((wrap->active_mode & 3u) != mode) {
        wrap->value[WRAP_LAST_GRANT_END] = cycle;
        /* a grant under way runs with its latched values, and the segment number restarts after it */
        if (wrap->phase == PHASE_IDLE && !wrap->own) {
          wrap->value[WRAP_NEXT_SEGMENT] = 0;
        } else {
          wrap->segment_restart = 1;
        }
        if (cycle - wrap->own_rise <= WRAP_COMMIT_RACE) {
          wrap->segment_uncertain = 1;
        }
        wrap->deadline_restart = cycle;
        wrap->overdue = 0;
      }
      wrap->previous_mode = wrap->active_mode;
      wrap->mode_changed = cycle;
    }
    wrap->active_mode = mode | (wrap->mode_reg & 4u);
    wrap->active_deadline = wrap->deadline_reg;
  }
}

static const model_wrap_hooks_t hooks = {hook_decode, hook_store, hook_mask, hook_expected, hook_commit,
                                         hook_reset};

void pcs_wrap_configure(int count) {
  int index;
  if (count < 0 || count > WRAP_MAX) {
    pcs_model_fail("wrapper model configured with %d wrappers", count);
    count = 0;
  }
  for (index = 0; index < WRAP_MAX; index++) {
    free(wraps.wrapper[index].steps);
  }
  memset(&wraps, 0, sizeof(wraps));
  wraps.count = count;
  wraps.configured = 1;
  for (index = 0; index < WRAP_MAX; index++) {
    wrap_t *wrap = &wraps.wrapper[index];
    wrap->words_log2 = default_words_log2[index];
    wrap->width = default_width[index];
    wrap->row_log2 = default_row_log2[index];
  }
  memcpy(wraps.program, wraps.active_program, sizeof(wraps.program));
  wrap_reset_registers();
  memcpy(wraps.program, wraps.active_program, sizeof(wraps.program));
  memcpy(wraps.program_ctrl, wraps.active_ctrl, sizeof(wraps.program_ctrl));
  judge_reset(0);
  pcs_model_wrap_hooks(&hooks);
}

void pcs_wrap_geometry(int wrapper, int words_log2, int width, int row_log2) {
  wrap_t *wrap;
  if (wrapper < 0 || wrapper >= WRAP_MAX || words_log2 < 6 || words_log2 > 12 || width < 8 || width > 64 ||
      row_log2 < 0 || row_log2 > words_log2) {
    pcs_model_fail("wrapper model: geometry %d: 2^%d x %d, 2^%d words per row", wrapper, words_log2, width,
                   row_log2);
    return;
  }
  wrap = &wraps.wrapper[wrapper];
  wrap->words_log2 = words_log2;
  wrap->width = width;
  wrap->row_log2 = row_log2;
}

long long pcs_wrap_descriptor(int wrapper) {
  const wrap_t *wrap = &wraps.wrapper[wrapper & 7];
  return (long long)((unsigned)wrap->words_log2 | ((unsigned)wrap->width << 4) | ((unsigned)wrap->row_log2 << 11) |
                     ((unsigned)(wrapper & 7) << 15) | (1u << 18));
}

void pcs_wrap_clear_faults(int wrapper) {
  wrap_t *wrap = wrapper_at(wrapper, "clear faults");
  if (wrap) wrap->fault_count = 0;
}

int pcs_wrap_add_fault(int wrapper, int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                       int value, long long cycles) {
  wrap_t *wrap = wrapper_at(wrapper, "fault");
  march_fault_t fault;
  if (wrap == NULL) return 0;
  fault.kind = kind;
  fault.addr = addr;
  fault.bit_index = bit_index;
  fault.partner_addr = partner_addr;
  fault.partner_bit = partner_bit;
  fault.trigger = trigger & 1;
  fault.value = value & 1;
  fault.cycles = cycles;
  if (wrap->fault_count >= WRAP_MAX_FAULTS || !fault_valid(wrap, &fault)) {
    pcs_model_fail("wrapper model %d cannot take fault kind %d addr %d bit %d partner %d bit %d", wrapper, kind,
                   addr, bit_index, partner_addr, partner_bit);
    return 0;
  }
  wrap->faults[wrap->fault_count++] = fault;
  if (kind == MARCH_FAULT_STUCK_AT) {
    wrap->cells[addr] = force_stuck(wrap, addr, wrap->cells[addr]);
  }
  return 1;
}

void pcs_wrap_program(int transparent, int index, int element) {
  if (index >= 0 && index < (int)PCS_ELEMENTS) {
    wraps.program[transparent != 0][index] = (unsigned)element;
  }
}

void pcs_wrap_program_control(int transparent, int last, int background_mask) {
  wraps.program_ctrl[transparent != 0] =
      ((unsigned)last & 0xFu) | (((unsigned)background_mask & 0x7Fu) << PCS_MARCH_CTRL_BG_MASK_SHIFT);
}

/* the array */

static void advance_to(wrap_t *wrap, long long cycle) {
  if (cycle > wrap->now) {
    wrap->now = cycle;
  }
}

void pcs_wrap_poke(int wrapper, int addr, long long low, long long high, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "poke");
  if (wrap == NULL || addr < 0 || addr >= words_of(wrap)) return;
  advance_to(wrap, cycle);
  wrap->cells[addr] = force_stuck(wrap, addr, join(low, high) & stored_mask(wrap));
  wrap->written_at[addr] = wrap->now;
}

void pcs_wrap_user_write(int wrapper, int addr, long long data, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "user write");
  if (wrap == NULL || addr < 0 || addr >= words_of(wrap)) return;
  advance_to(wrap, cycle);
  array_write(wrap, addr, with_check(wrap, (wword_t)(uint64_t)data, addr));
}

long long pcs_wrap_user_read(int wrapper, int addr, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "user read");
  wword_t word;
  if (wrap == NULL || addr < 0 || addr >= words_of(wrap)) return 0;
  advance_to(wrap, cycle);
  word = array_read(wrap, addr);
  wraps.read_error = check_fails(wrap, word, addr);
  return (long long)(uint64_t)(word & data_mask(wrap));
}

int pcs_wrap_user_read_error(void) { return wraps.read_error; }

long long pcs_wrap_peek(int wrapper, int addr, int half) {
  wrap_t *wrap = wrapper_at(wrapper, "peek");
  if (wrap == NULL || addr < 0 || addr >= words_of(wrap)) return 0;
  return (long long)(uint64_t)(half ? (wrap->cells[addr] >> 64) : wrap->cells[addr]);
}

int pcs_wrap_check_bit(int wrapper, int addr, long long data) {
  wrap_t *wrap = wrapper_at(wrapper, "check bit");
  if (wrap == NULL) return 0;
  return (int)(with_check(wrap, (wword_t)(uint64_t)data, addr) >> wrap->width) & 1;
}

int pcs_wrap_march_run(int wrapper, int skip_pause, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "march");
  if (wrap == NULL) return 0;
  return march_run(wrap, wraps.program[0], wraps.program_ctrl[0], skip_pause, cycle);
}

int pcs_wrap_segment_run(int wrapper, int segment, int skip_pause, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "segment");
  if (wrap == NULL) return 0;
  return segment_run(wrap, wraps.program[1], wraps.program_ctrl[1], segment, skip_pause, cycle);
}

long long pcs_wrap_pattern(int wrapper, int index, int inverse, int half) {
  wrap_t *wrap = wrapper_at(wrapper, "pattern");
  wword_t pattern;
  if (wrap == NULL || index < 0 || index >= WRAP_BACKGROUNDS) return 0;
  pattern = inverse ? transparent_inverse(wrap, index) : transparent_background(wrap, index);
  return (long long)(uint64_t)(half ? (pattern >> 64) : pattern);
}

long long pcs_wrap_outcome(int wrapper, int which) {
  wrap_t *wrap = wrapper_at(wrapper, "outcome");
  if (wrap == NULL) return -1;
  switch (which) {
    case WRAP_OUT_PASS: return wrap->pass;
    case WRAP_OUT_KEEP: return wrap->keep;
    case WRAP_OUT_FAIL_TOTAL: return wrap->fail_total;
    case WRAP_OUT_FIRST_FAIL: return wrap->first_fail;
    case WRAP_OUT_COPY_FAILS: return wrap->copy_fails;
    case WRAP_OUT_MISMATCH: return wrap->mismatch;
    case WRAP_OUT_OPERATIONS: return wrap->operations;
    case WRAP_OUT_SEGMENT: return wrap->segment;
    default: return -1;
  }
}

int pcs_wrap_fail_word(int wrapper, int index) {
  wrap_t *wrap = wrapper_at(wrapper, "fail word");
  if (wrap == NULL || index < 0 || index >= wrap->fail_total) return -1;
  return wrap->fail_list[index];
}

/* bus judge */

static void violation(wrap_t *wrap, int wrapper, long long cycle, const char *text) {
  wrap->value[WRAP_VIOLATIONS]++;
  pcs_model_fail("%lld: wrapper %d: %s", cycle, wrapper, text);
}

static int segments_of(const wrap_t *wrap) {
  int words = words_of(wrap);
  return words <= WRAP_SEGMENT_WORDS ? 1 : words / WRAP_SEGMENT_WORDS;
}

/* the mode that a grant starting now may run: the active one, or the one before it just after a
   commit, because the controller latches between grants */
static int mode_possible(const wrap_t *wrap, int mode, long long cycle) {
  if ((int)(wrap->active_mode & 3u) == mode) return 1;
  return cycle - wrap->mode_changed <= WRAP_SLACK && (int)(wrap->previous_mode & 3u) == mode;
}

static int mode_on(const wrap_t *wrap, long long cycle) {
  return !mode_possible(wrap, WRAP_MODE_OFF, cycle) || (wrap->active_mode & 3u) != WRAP_MODE_OFF;
}

static long long drain_end(const wrap_t *wrap) {
  long long from = wrap->own_fall > wraps.reset_release ? wrap->own_fall : wraps.reset_release;
  return from + WRAP_DRAIN_CYCLES;
}

/* a report of class 13 or 14 that meets one of the same wrapper and class not yet taken by the
   logger is merged into it, so reports close together may be one */
static void wrapper_report(wrap_t *wrap, int wrapper, int error_class, int syndrome, long long cycle) {
  long long *last = &wrap->last_report[error_class - WRAP_CLASS_READ];
  wraps.class_max[error_class - WRAP_CLASS_READ]++;
  if (cycle - *last <= WRAP_MERGE_WINDOW) {
    pcs_model_expect_optional_report(error_class, WRAP_MEM_BASE + wrapper, 0, syndrome);
  } else {
    wraps.class_min[error_class - WRAP_CLASS_READ]++;
    pcs_model_expect_report(error_class, WRAP_MEM_BASE + wrapper, 0, syndrome);
  }
  *last = cycle;
  wraps.alarms |= 1 << WRAP_ALARM_WRAPPER;
}

/* the block reports at most one of reasons 1 to 5 per grant, the first it detects, and every
   access-while-owned report */
static void protocol_error(wrap_t *wrap, int wrapper, int reason, long long cycle) {
  if (reason != WRAP_ERR_OWNED_ACCESS && wrap->phase != PHASE_IDLE) {
    if (wrap->errors_in_grant != 0) {
      return;
    }
  }
  if (wrap->phase != PHASE_IDLE) {
    wrap->errors_in_grant++;
  }
  if (wrap->phase == PHASE_REQUEST || wrap->phase == PHASE_OWNED) {
    wrap->errors_before_release++;
  }
  wrap->value[WRAP_PROTOCOL_MIN]++;
  wrap->value[WRAP_PROTOCOL_MAX]++;
  wrap->value[WRAP_LAST_REASON] = reason;
  wrap->value[WRAP_LAST_ERROR_CYCLE] = cycle;
  wrapper_report(wrap, wrapper, WRAP_CLASS_PROTOCOL, reason, cycle);
  wrap->value[WRAP_CHANGED] = cycle;
}

/* prediction of the test that the grant covers, made when the block sees the grant */
static void grant_predict(wrap_t *wrap, int wrapper, long long cycle) {
  int mode = wrap->grant_mode;
  wrap->step_count = 0;
  wrap->step_next = 0;
  wrap->steps_wrong = 0;
  if (mode == WRAP_MODE_MARCH) {
    wrap->recording = 1;
    march_run(wrap, wraps.active_program[0], wraps.active_ctrl[0], wrap->grant_skip, cycle);
    wrap->recording = 0;
  } else if (mode == WRAP_MODE_TRANSPARENT) {
    int segment = (int)wrap->value[WRAP_NEXT_SEGMENT];
    segment_run(wrap, wraps.active_program[1], wraps.active_ctrl[1], segment, wrap->grant_skip, cycle);
  }
  (void)wrapper;
}

static void grant_verdict(wrap_t *wrap, int wrapper, long long cycle) {
  int index;
  int mem = WRAP_MEM_BASE + wrapper;
  wrap->value[WRAP_CHANGED] = cycle;
  wrap->value[WRAP_LAST_GRANT_END] = cycle;
  if (wrap->errors_before_release != 0 || !wrap->descriptor_done) {
    wrap->value[WRAP_ABORTS]++;
    /* an aborted test reports nothing of its own verdict, except the copy reads already done */
    if (wrap->grant_mode == WRAP_MODE_TRANSPARENT) {
      for (index = 0; index < wrap->fail_total; index++) {
        pcs_model_expect_optional_report((int)PCS_CLASS_REF_UE, mem, wrap->fail_list[index], -1);
      }
    }
    return;
  }
  if (wrap->grant_mode == WRAP_MODE_MARCH) {
    wrap->value[WRAP_TESTS]++;
    if (wrap->pass) {
      wrap->value[WRAP_PASSED]++;
    } else {
      wrap->value[WRAP_FAILED]++;
      wrap->value[WRAP_LAST_FAIL_WORD] = wrap->fail_list[wrap->fail_total - 1 < WRAP_LOG_SIZE - 1
                                                             ? wrap->fail_total - 1
                                                             : WRAP_LOG_SIZE - 1];
      for (index = 0; index < wrap->fail_total && index < WRAP_LOG_SIZE; index++) {
        pcs_model_expect_report((int)PCS_CLASS_MARCH_FAIL, mem, wrap->fail_list[index], -1);
      }
    }
    wrap->value[WRAP_LAST_FAILED] = !wrap->pass;
    wrap->value[WRAP_LAST_KEPT] = 0;
    wrap->deadline_restart = cycle;
    wrap->overdue = 0;
  } else {
    wrap->value[WRAP_SEGMENTS]++;
    if (!wrap->pass) {
      wrap->value[WRAP_FAILED]++;
      wrap->value[WRAP_LAST_FAIL_WORD] =
          wrap->fail_total > 0 ? wrap->fail_list[wrap->fail_total - 1] : wrap->segment * WRAP_SEGMENT_WORDS;
      for (index = 0; index < wrap->fail_total; index++) {
        pcs_model_expect_report((int)PCS_CLASS_REF_UE, mem, wrap->fail_list[index], -1);
      }
      if (wrap->mismatch) {
        if (wrap->copy_fails == 0) {
          pcs_model_expect_report((int)PCS_CLASS_SIGNATURE, mem, wrap->segment * WRAP_SEGMENT_WORDS, -1);
        } else {
          wrap->value[WRAP_LAST_FAIL_WORD] = -1;
          pcs_model_expect_optional_report((int)PCS_CLASS_SIGNATURE, mem, wrap->segment * WRAP_SEGMENT_WORDS, -1);
        }
      }
    }
    wrap->value[WRAP_LAST_FAILED] = !wrap->pass;
    wrap->value[WRAP_LAST_KEPT] = wrap->keep;
    /* the block applies a commit a few cycles after the boundary that the model sees, so a segment
       that ends just after the model's mode change may have ended before the block's */
    if (cycle - wrap->mode_changed <= WRAP_COMMIT_RACE && wrap->mode_changed > wrap->own_rise) {
      wrap->segment_uncertain = 1;
    }
    wrap->value[WRAP_NEXT_SEGMENT] = (wrap->value[WRAP_NEXT_SEGMENT] + 1) % segments_of(wrap);
    if (wrap->value[WRAP_NEXT_SEGMENT] == 0) {
      wrap->value[WRAP_SWEEPS]++;
      wrap->deadline_restart = cycle;
      wrap->overdue = 0;
    }
  }
}

static void own_rise(wrap_t *wrap, int wrapper, long long cycle) {
  int candidate;
  int step;
  char text[160];
  if (wraps.owned >= 0 && wraps.owned != wrapper) {
    snprintf(text, sizeof(text), "request raised while wrapper %d is requested", wraps.owned);
    violation(wrap, wrapper, cycle, text);
  }
  if (!mode_on(wrap, cycle)) {
    violation(wrap, wrapper, cycle, "request raised with the mode off");
  }
  if (cycle < drain_end(wrap)) {
    snprintf(text, sizeof(text), "request raised in the drain window (ends %lld)", drain_end(wrap));
    violation(wrap, wrapper, cycle, text);
  }
  if (wrap->ack) {
    violation(wrap, wrapper, cycle, "request raised with the acknowledge high");
  }
  /* wrappers are served in turn: any wrapper skipped on the way must have been waiting out its drain
     window or its acknowledge */
  for (step = 1; step <= wraps.count; step++) {
    wrap_t *other;
    candidate = (wraps.last_served + step + WRAP_MAX) % wraps.count;
    if (wraps.last_served < 0) candidate = (step - 1) % wraps.count;
    if (candidate == wrapper) break;
    other = &wraps.wrapper[candidate];
    if (other->quiet || !mode_on(other, cycle) || (other->active_mode & 3u) == WRAP_MODE_OFF) continue;
    if (cycle >= drain_end(other) + WRAP_SLACK && !other->ack && cycle - other->mode_changed > WRAP_SLACK) {
      snprintf(text, sizeof(text), "served out of turn, wrapper %d was waiting since %lld", candidate,
               drain_end(other));
      violation(wrap, wrapper, cycle, text);
      break;
    }
  }
  wraps.owned = wrapper;
  wraps.last_served = wrapper;
  wrap->own_rise = cycle;
  wrap->phase = PHASE_REQUEST;
  wrap->ops = 0;
  wrap->descriptor_done = 0;
  wrap->errors_in_grant = 0;
  wrap->errors_before_release = 0;
  wrap->test_writes = 0;
  wrap->read_count = 0;
  wrap->read_head = 0;
  wrap->first_segment_seen = 0;
  wrap->grant_mode = (int)(wrap->active_mode & 3u);
  if (!mode_possible(wrap, wrap->grant_mode, cycle) || wrap->grant_mode == WRAP_MODE_OFF) {
    wrap->grant_mode = (int)(wrap->previous_mode & 3u);
  }
  wrap->grant_skip = (int)((wrap->active_mode >> 2) & 1u);
  wrap->latched = (unsigned)wrap->grant_mode | ((unsigned)wrap->grant_skip << 2) | (wrap->active_deadline << 16);
  wrap->value[WRAP_GRANTS]++;
  wrap->value[WRAP_CHANGED] = cycle;
}

static void own_fall(wrap_t *wrap, int wrapper, long long cycle) {
  char text[160];
  long long timeout = wraps.active_grant_timeout ? wraps.active_grant_timeout : WRAP_GRANT_TIMEOUT_RESET;
  if (wrap->phase == PHASE_RELEASED && wrap->ack && cycle - wrap->release_cycle >= WRAP_ACK_FALL_LIMIT - WRAP_SLACK &&
      cycle - wrap->release_cycle < 1000000) {
    protocol_error(wrap, wrapper, WRAP_ERR_ACK_LATE, wrap->release_cycle + WRAP_ACK_FALL_LIMIT);
  }
  /* an acknowledge seen up to two cycles after the grant timeout may lose to the withdrawal */
  if (wrap->phase == PHASE_OWNED && wrap->ops == 0 && cycle - wrap->own_rise + WRAP_SLACK >= timeout) {
    wrap->phase = PHASE_REQUEST;
  }
  if (wrap->phase == PHASE_REQUEST) {
    long long waited = cycle - wrap->own_rise;
    if (waited + WRAP_SLACK < timeout) {
      snprintf(text, sizeof(text), "request withdrawn after %lld cycles, grant timeout %lld", waited, timeout);
      violation(wrap, wrapper, cycle, text);
    }
    wrap->value[WRAP_GRANT_TIMEOUTS]++;
    wrap->value[WRAP_LAST_GRANT_END] = cycle;
  } else if (wrap->phase == PHASE_OWNED && wrap->errors_in_grant == 0) {
    violation(wrap, wrapper, cycle, "request dropped before the release");
  } else if (wrap->phase == PHASE_RELEASED && wrap->ack && wrap->errors_in_grant == 0) {
    violation(wrap, wrapper, cycle, "request dropped before the acknowledge fell");
  }
  if (wrap->phase == PHASE_OWNED || wrap->phase == PHASE_RELEASED) {
    grant_verdict(wrap, wrapper, cycle);
  }
  if (wrap->segment_restart) {
    wrap->value[WRAP_NEXT_SEGMENT] = 0;
    wrap->segment_restart = 0;
  }
  wrap->phase = PHASE_IDLE;
  wrap->own_fall = cycle;
  wrap->read_count = 0;
  if (wraps.owned == wrapper) wraps.owned = -1;
  wrap->value[WRAP_CHANGED] = cycle;
}

static void reads_expire(wrap_t *wrap, int wrapper, long long cycle) {
  while (wrap->read_count > 0 && cycle - wrap->read_issue[wrap->read_head] > WRAP_RESPONSE_LIMIT + WRAP_SLACK) {
    if (wrap->phase == PHASE_OWNED) {
      protocol_error(wrap, wrapper, WRAP_ERR_TIMEOUT, wrap->read_issue[wrap->read_head] + WRAP_RESPONSE_LIMIT);
    }
    wrap->read_head = (wrap->read_head + 1) % WRAP_MAX_READS;
    wrap->read_count--;
  }
}

/* deadlines and timers between the calls */
static void time_passes(long long cycle) {
  int wrapper;
  long long timeout = wraps.active_grant_timeout ? wraps.active_grant_timeout : WRAP_GRANT_TIMEOUT_RESET;
  for (wrapper = 0; wrapper < wraps.count; wrapper++) {
    wrap_t *wrap = &wraps.wrapper[wrapper];
    char text[160];
    reads_expire(wrap, wrapper, cycle);
    if (wrap->phase == PHASE_REQUEST && !wrap->ack && cycle - wrap->own_rise > timeout + WRAP_SLACK) {
      snprintf(text, sizeof(text), "request not withdrawn %lld cycles after its rise", cycle - wrap->own_rise);
      violation(wrap, wrapper, cycle, text);
      wrap->own_rise = cycle;
    }
    if ((wrap->active_mode & 3u) != WRAP_MODE_OFF && wrap->active_deadline != 0 && !wrap->overdue) {
      long long due = wrap->deadline_restart + (long long)wrap->active_deadline * WRAP_OVERDUE_UNIT;
      if (cycle > due + WRAP_SLACK) {
        wrap->overdue = 1;
        wraps.class_min[2]++;
        wraps.class_max[2]++;
        wraps.alarms |= 1 << WRAP_ALARM_OVERDUE;
        pcs_model_expect_report(WRAP_CLASS_OVERDUE, WRAP_MEM_BASE + wrapper, 0, 0);
        wrap->value[WRAP_OVERDUE_CYCLE] = cycle;
        wrap->value[WRAP_CHANGED] = cycle;
      }
    }
    if (wrap->phase == PHASE_RELEASED && wrap->ack &&
        cycle - wrap->release_cycle > WRAP_ACK_FALL_LIMIT + WRAP_SLACK) {
      protocol_error(wrap, wrapper, WRAP_ERR_ACK_LATE, wrap->release_cycle + WRAP_ACK_FALL_LIMIT);
      wrap->release_cycle = cycle + 1000000000ll;
    }
  }
}

/* shadow values committed at once with the stand-alone programs, for harnesses without the register
   block */
void pcs_wrap_set_mode(int wrapper, int mode, int deadline, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "mode");
  if (wrap == NULL) return;
  wrap->mode_reg = (unsigned)mode & 7u;
  wrap->deadline_reg = (unsigned)deadline & 0xFFFFu;
  hook_commit(cycle, wraps.program[0], wraps.program_ctrl[0], wraps.program[1], wraps.program_ctrl[1]);
}

void pcs_wrap_advance(long long cycle) { time_passes(cycle); }

void pcs_wrap_block_reset(long long cycle) { judge_reset(cycle); }

void pcs_wrap_track(int enable) { wraps.tracking = enable; }

void pcs_wrap_expect_quiet(int wrapper, int quiet) {
  wrap_t *wrap = wrapper_at(wrapper, "quiet");
  if (wrap) wrap->quiet = quiet;
}

void pcs_wrap_op(int id, int op, int addr, long long wdata_low, long long wdata_high, int keep, long long cycle) {
  wrap_t *wrap = wrapper_at(id, "operation");
  char text[320];
  if (wrap == NULL || !wraps.tracking) return;
  time_passes(cycle);
  if (!wrap->own || (wrap->phase != PHASE_OWNED && !(wrap->phase == PHASE_RELEASED && op == WRAP_OP_RELEASE))) {
    snprintf(text, sizeof(text), "operation %d at word %d without a grant (phase %d)", op, addr, wrap->phase);
    violation(wrap, id, cycle, text);
    return;
  }
  if (wrap->phase == PHASE_RELEASED) {
    violation(wrap, id, cycle, "second release");
    return;
  }
  if (wrap->ops == 0 && op != WRAP_OP_DESCRIPTOR) {
    violation(wrap, id, cycle, "first operation of the grant is not the descriptor read");
  }
  wrap->ops++;
  if (wrap->grant_mode == WRAP_MODE_MARCH && wrap->descriptor_done && !wrap->steps_wrong &&
      (op == WRAP_OP_READ || op == WRAP_OP_WRITE)) {
    const wrap_step_t *step = wrap->step_next < wrap->step_count ? &wrap->steps[wrap->step_next] : NULL;
    wword_t sent = join(wdata_low, wdata_high);
    if (step == NULL || step->write != (op == WRAP_OP_WRITE) || step->addr != addr ||
        (step->write && step->value != sent)) {
      snprintf(text, sizeof(text),
               "march operation %zu is a %s of word %d data 0x%llx%016llx, the program gives %s of word %d data 0x%llx%016llx",
               wrap->step_next, op == WRAP_OP_WRITE ? "write" : "read", addr, (unsigned long long)(sent >> 64),
               (unsigned long long)sent, step == NULL ? "no operation" : step->write ? "a write" : "a read",
               step ? step->addr : -1, step ? (unsigned long long)(step->value >> 64) : 0ull,
               step ? (unsigned long long)step->value : 0ull);
      violation(wrap, id, cycle, text);
      wrap->steps_wrong = 1;
    }
    wrap->step_next++;
  }
  switch (op) {
    case WRAP_OP_DESCRIPTOR:
    case WRAP_OP_READ:
      if (op == WRAP_OP_READ && !wrap->descriptor_done) {
        violation(wrap, id, cycle, "read before the descriptor was checked");
      }
      if (op == WRAP_OP_READ && (addr < 0 || addr >= words_of(wrap))) {
        violation(wrap, id, cycle, "read beyond the word count");
      }
      if (wrap->read_count < WRAP_MAX_READS) {
        int slot = (wrap->read_head + wrap->read_count) % WRAP_MAX_READS;
        wrap->read_issue[slot] = cycle;
        wrap->read_descriptor[slot] = op == WRAP_OP_DESCRIPTOR;
        wrap->read_count++;
      }
      break;
    case WRAP_OP_WRITE:
      if (!wrap->descriptor_done) {
        violation(wrap, id, cycle, "write before the descriptor was checked");
      }
      if (addr < 0 || addr >= words_of(wrap)) {
        violation(wrap, id, cycle, "write beyond the word count");
      }
      if (wrap->grant_mode == WRAP_MODE_TRANSPARENT && !wrap->first_segment_seen) {
        wrap->first_segment_seen = 1;
        if (addr / WRAP_SEGMENT_WORDS != wrap->segment) {
          snprintf(text, sizeof(text), "transparent write to word %d, segment %d expected", addr, wrap->segment);
          violation(wrap, id, cycle, text);
        }
      }
      wrap->test_writes++;
      break;
    default:
      while (wrap->read_count > 0 && cycle - wrap->read_issue[wrap->read_head] >= WRAP_RESPONSE_LIMIT - WRAP_SLACK) {
        protocol_error(wrap, id, WRAP_ERR_TIMEOUT, wrap->read_issue[wrap->read_head] + WRAP_RESPONSE_LIMIT);
        wrap->read_head = (wrap->read_head + 1) % WRAP_MAX_READS;
        wrap->read_count--;
      }
      if (wrap->grant_mode == WRAP_MODE_MARCH && wrap->descriptor_done && !wrap->steps_wrong &&
          wrap->errors_in_grant == 0 && wrap->step_next != wrap->step_count) {
        snprintf(text, sizeof(text), "march test released after %zu of its %zu operations", wrap->step_next,
                 wrap->step_count);
        violation(wrap, id, cycle, text);
      }
      wrap->phase = PHASE_RELEASED;
      wrap->release_keep = keep;
      wrap->release_cycle = cycle;
      if (wrap->errors_in_grant == 0 && wrap->descriptor_done && keep != wrap->keep) {
        snprintf(text, sizeof(text), "release with keep %d, model expects %d (%s)", keep, wrap->keep,
                 wrap->grant_mode == WRAP_MODE_MARCH ? "march" : "transparent segment");
        violation(wrap, id, cycle, text);
      } else if (wrap->errors_in_grant != 0 && keep) {
        violation(wrap, id, cycle, "release with keep after a protocol error");
      }
      if (!wrap->ack && wrap->errors_in_grant == 0) {
        /* the acknowledge fell before this release */
      }
      break;
  }
  wrap->value[WRAP_OPERATIONS]++;
}

void pcs_wrap_rdata(int wrapper, long long low, long long high, long long cycle) {
  wrap_t *wrap = wrapper_at(wrapper, "read data");
  char text[200];
  if (wrap == NULL || !wraps.tracking) return;
  time_passes(cycle);
  if (!(wrap->own && (wrap->phase == PHASE_OWNED || wrap->phase == PHASE_RELEASED))) {
    if (cycle >= drain_end(wrap) && !(wrap->own && wrap->phase == PHASE_REQUEST && wrap->read_count == 0)) {
      wrap->value[WRAP_STRAYS]++;
      protocol_error(wrap, wrapper, WRAP_ERR_STRAY, cycle);
    } else if (wrap->own && wrap->phase == PHASE_REQUEST) {
      wrap->value[WRAP_STRAYS]++;
      protocol_error(wrap, wrapper, WRAP_ERR_STRAY, cycle);
    }
    return;
  }
  if (wrap->phase == PHASE_RELEASED) {
    if (wrap->read_count > 0) {
      wrap->read_head = (wrap->read_head + 1) % WRAP_MAX_READS;
      wrap->read_count--;
    }
    return;
  }
  if (wrap->read_count == 0) {
    wrap->value[WRAP_STRAYS]++;
    protocol_error(wrap, wrapper, WRAP_ERR_STRAY, cycle);
    return;
  }
  if (wrap->read_descriptor[wrap->read_head]) {
    long long expected = pcs_wrap_descriptor(wrapper);
    if (low != expected || high != 0) {
      snprintf(text, sizeof(text), "descriptor 0x%llx, expected 0x%llx", (unsigned long long)low,
               (unsigned long long)expected);
      if (wrap->errors_in_grant == 0 && wraps.wrapper[wrapper].quiet == 0) {
        protocol_error(wrap, wrapper, WRAP_ERR_DESCRIPTOR, cycle);
      }
    } else if (wrap->errors_in_grant == 0) {
      wrap->descriptor_done = 1;
      grant_predict(wrap, wrapper, cycle);
    }
  }
  wrap->read_head = (wrap->read_head + 1) % WRAP_MAX_READS;
  wrap->read_count--;
}

void pcs_wrap_pins(int own, int ack, int rvalid, int err, long long cycle) {
  int wrapper;
  (void)rvalid;
  if (!wraps.tracking) return;
  time_passes(cycle);
  for (wrapper = 0; wrapper < wraps.count; wrapper++) {
    wrap_t *wrap = &wraps.wrapper[wrapper];
    int own_now = (own >> wrapper) & 1;
    int ack_now = (ack >> wrapper) & 1;
    int err_now = (err >> (2 * wrapper)) & 3;

    /* error reports are never discarded */
    if (err_now & 1) {
      protocol_error(wrap, wrapper, WRAP_ERR_OWNED_ACCESS, cycle);
    }
    if (err_now & 2) {
      wrap->value[WRAP_READ_ERRORS]++;
      wrap->value[WRAP_CHANGED] = cycle;
      wrapper_report(wrap, wrapper, WRAP_CLASS_READ, 0, cycle);
    }

    if (own_now && !wrap->own) {
      own_rise(wrap, wrapper, cycle);
    }
    if (ack_now != wrap->ack) {
      if (ack_now && wrap->own && wrap->phase == PHASE_REQUEST && cycle >= wrap->own_rise) {
        wrap->phase = PHASE_OWNED;
        wrap->value[WRAP_CHANGED] = cycle;
      } else if (!ack_now && wrap->own && wrap->phase == PHASE_OWNED) {
        protocol_error(wrap, wrapper, WRAP_ERR_ACK_EARLY, cycle);
      } else if (!ack_now && wrap->phase == PHASE_RELEASED) {
        wrap->ack_fall = cycle;
        wrap->release_cycle = cycle + 1000000000ll;
      }
      wrap->ack = ack_now;
    }
    if (!own_now && wrap->own) {
      own_fall(wrap, wrapper, cycle);
    }
    wrap->own = own_now;
  }
}

long long pcs_wrap_value(int wrapper, int which) {
  wrap_t *wrap = wrapper_at(wrapper, "value");
  if (wrap == NULL || which < 0 || which >= WRAP_VALUES) return -1;
  if (which == WRAP_ACTIVE_MODE) return wrap->active_mode;
  if (which == WRAP_OVERDUE_DUE) {
    long long since = wrap->value[WRAP_LAST_GRANT_END];
    if ((wrap->active_mode & 3u) == WRAP_MODE_OFF || wrap->active_deadline == 0) return -1;
    (void)since;
    return wrap->deadline_restart + (long long)wrap->active_deadline * WRAP_OVERDUE_UNIT;
  }
  return *value_of(wrapper, which);
}

int pcs_wrap_alarms(void) { return wraps.alarms; }

void pcs_wrap_clear_alarms(void) { wraps.alarms = 0; }

long long pcs_wrap_class(int error_class, int bound) {
  if (error_class < WRAP_CLASS_READ || error_class > WRAP_CLASS_OVERDUE) return -1;
  return bound ? wraps.class_max[error_class - WRAP_CLASS_READ] : wraps.class_min[error_class - WRAP_CLASS_READ];
}
