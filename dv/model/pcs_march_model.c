#include <stdint.h>
#include <string.h>

#include "pcs_model.h"
#include "pcs_secded.h"
#include "../../sw/pcs_regs.h"

#define MARCH_WORDS 1024
#define MARCH_COLUMNS 32
#define MARCH_BACKGROUNDS 7
#define MARCH_WIDTH 55
#define MARCH_TILE_WORDS 128
#define MARCH_MAX_FAULTS 64
#define MARCH_LOG_SIZE 16

typedef struct {
  int kind;
  int addr;
  int bit_index;
  int partner_addr;
  int partner_bit;
  int trigger;
  int value;
  long long cycles;
} march_fault_t;

static unsigned program[PCS_ELEMENTS];
static int program_last = 5;
static int program_backgrounds = 0x7F;
static march_fault_t faults[MARCH_MAX_FAULTS];
static int fault_count;

/* outcome of the last run */
static long long operations;
static int fail_total;
static int fail_list[MARCH_WORDS];
static unsigned char fail_seen[MARCH_WORDS];

/* memory with faults */
static uint64_t cells[MARCH_WORDS];
static long long written_at[MARCH_WORDS];

void pcs_march_element(int index, int element) {
  if (index >= 0 && index < (int)PCS_ELEMENTS) {
    program[index] = (unsigned)element;
  }
}

void pcs_march_control(int last, int background_mask) {
  program_last = last & 0xF;
  program_backgrounds = background_mask & 0x7F;
}

void pcs_march_clear_faults(void) { fault_count = 0; }

static int neighbour_words(int first, int second) {
  return (first + 1 == second || second + 1 == first) &&
         first / MARCH_TILE_WORDS == second / MARCH_TILE_WORDS;
}

static int neighbour_bits(int first, int second) { return first + 1 == second || second + 1 == first; }

static int one_bit_apart(int first, int second) {
  unsigned difference = (unsigned)(first ^ second);
  return difference != 0 && (difference & (difference - 1)) == 0;
}

/* the partner rules of the memory model */
static int fault_valid(const march_fault_t *fault) {
  if (fault->addr < 0 || fault->addr >= MARCH_WORDS || fault->bit_index < 0 ||
      fault->bit_index >= MARCH_WIDTH) {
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
      return fault->partner_addr >= 0 && fault->partner_addr < MARCH_WORDS &&
             one_bit_apart(fault->addr, fault->partner_addr);
    case MARCH_FAULT_COUPLING_INVERSION:
    case MARCH_FAULT_COUPLING_IDEMPOTENT:
    case MARCH_FAULT_COUPLING_STATE:
      if (fault->partner_addr == fault->addr) {
        return fault->partner_bit >= 0 && fault->partner_bit < MARCH_WIDTH &&
               neighbour_bits(fault->bit_index, fault->partner_bit);
      }
      return fault->partner_addr >= 0 && fault->partner_addr < MARCH_WORDS &&
             fault->partner_bit == fault->bit_index && neighbour_words(fault->addr, fault->partner_addr);
    default:
      return 0;
  }
}

int pcs_march_add_fault(int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                        int value, long long cycles) {
  march_fault_t fault;
  fault.kind = kind;
  fault.addr = addr;
  fault.bit_index = bit_index;
  fault.partner_addr = partner_addr;
  fault.partner_bit = partner_bit;
  fault.trigger = trigger & 1;
  fault.value = value & 1;
  fault.cycles = cycles;
  if (fault_count >= MARCH_MAX_FAULTS || !fault_valid(&fault)) {
    pcs_model_fail("march model cannot take fault kind %d addr %d bit %d partner %d bit %d", kind, addr,
                   bit_index, partner_addr, partner_bit);
    return 0;
  }
  faults[fault_count++] = fault;
  return 1;
}

static uint64_t bit_of(int bit_index) { return 1ull << bit_index; }

static uint64_t force_stuck(int addr, uint64_t word) {
  int index;
  for (index = 0; index < fault_count; index++) {
    if (faults[index].kind == MARCH_FAULT_STUCK_AT && faults[index].addr == addr) {
      uint64_t bit = bit_of(faults[index].bit_index);
      word = faults[index].value ? (word | bit) : (word & ~bit);
    }
  }
  return word;
}

/* a leaky cell is brought up to date whenever its word is touched */
static void decay(int addr, long long now) {
  int index;
  for (index = 0; index < fault_count; index++) {
    const march_fault_t *fault = &faults[index];
    uint64_t bit = bit_of(fault->bit_index);
    if (fault->kind == MARCH_FAULT_RETENTION && fault->addr == addr && now - written_at[addr] > fault->cycles &&
        ((cells[addr] & bit) != 0) == (fault->value != 0)) {
      cells[addr] = force_stuck(addr, cells[addr] ^ bit);
    }
  }
}

static uint64_t load(int addr, long long now) {
  decay(addr, now);
  return cells[addr];
}

static void disturb(int addr, int bit_index, int value, long long now) {
  uint64_t bit = bit_of(bit_index);
  decay(addr, now);
  cells[addr] = force_stuck(addr, value ? (cells[addr] | bit) : (cells[addr] & ~bit));
}

static void store(int addr, uint64_t word, long long now) {
  uint64_t old_word;
  int index;

  decay(addr, now);
  old_word = cells[addr];
  word &= SECDED_WORD_MASK;
  for (index = 0; index < fault_count; index++) {
    const march_fault_t *fault = &faults[index];
    uint64_t bit = bit_of(fault->bit_index);
    if (fault->kind == MARCH_FAULT_TRANSITION && fault->addr == addr &&
        ((old_word & bit) != 0) != (fault->value != 0) && ((word & bit) != 0) == (fault->value != 0)) {
      word = (word & ~bit) | (old_word & bit);
    }
  }
  cells[addr] = force_stuck(addr, word);
  written_at[addr] = now;

  /* coupling, after the write, in the order the faults were added */
  for (index = 0; index < fault_count; index++) {
    const march_fault_t *fault = &faults[index];
    uint64_t bit = bit_of(fault->bit_index);
    int aggressor = (cells[fault->addr] & bit) != 0;
    int aggressor_changed = fault->addr == addr && aggressor != ((old_word & bit) != 0);
    if (fault->kind == MARCH_FAULT_COUPLING_INVERSION && aggressor_changed && aggressor == fault->trigger) {
      int victim = (load(fault->partner_addr, now) & bit_of(fault->partner_bit)) != 0;
      disturb(fault->partner_addr, fault->partner_bit, !victim, now);
    } else if (fault->kind == MARCH_FAULT_COUPLING_IDEMPOTENT && aggressor_changed &&
               aggressor == fault->trigger) {
      disturb(fault->partner_addr, fault->partner_bit, fault->value, now);
    } else if (fault->kind == MARCH_FAULT_COUPLING_STATE &&
               (fault->addr == addr || fault->partner_addr == addr) &&
               ((load(fault->addr, now) & bit) != 0) == (fault->trigger != 0)) {
      disturb(fault->partner_addr, fault->partner_bit, fault->value, now);
    }
  }
}

static int decoder_fault(int addr) {
  int index;
  for (index = 0; index < fault_count; index++) {
    int kind = faults[index].kind;
    if (faults[index].addr == addr && (kind == MARCH_FAULT_ADDR_NO_CELL || kind == MARCH_FAULT_ADDR_OTHER_CELL ||
                                       kind == MARCH_FAULT_ADDR_MULTI_CELL)) {
      return index;
    }
  }
  return -1;
}

static uint64_t memory_read(int addr, long long now) {
  int index = decoder_fault(addr);
  if (index < 0) {
    return load(addr, now);
  }
  switch (faults[index].kind) {
    case MARCH_FAULT_ADDR_NO_CELL:
      return faults[index].value ? SECDED_WORD_MASK : 0;
    case MARCH_FAULT_ADDR_OTHER_CELL:
      return load(faults[index].partner_addr, now);
    default:
      if (faults[index].value) {
        return load(addr, now) | load(faults[index].partner_addr, now);
      }
      return load(addr, now) & load(faults[index].partner_addr, now);
  }
}

static void memory_write(int addr, uint64_t word, long long now) {
  int index = decoder_fault(addr);
  if (index < 0) {
    store(addr, word, now);
  } else if (faults[index].kind == MARCH_FAULT_ADDR_OTHER_CELL) {
    store(faults[index].partner_addr, word, now);
  } else if (faults[index].kind == MARCH_FAULT_ADDR_MULTI_CELL) {
    store(addr, word, now);
    store(faults[index].partner_addr, word, now);
  }
}

static uint64_t background(int index) {
  uint64_t pattern = 0;
  int bit_index;
  for (bit_index = 0; bit_index < MARCH_WIDTH; bit_index++) {
    if (index != 0 && ((bit_index >> (index - 1)) & 1)) {
      pattern |= bit_of(bit_index);
    }
  }
  return pattern;
}

static int march_address(unsigned element, int step) {
  int position = ((element >> PCS_ELEM_DOWN_SHIFT) & 1u) ? MARCH_WORDS - 1 - step : step;
  if ((element >> PCS_ELEM_FAST_ROW_SHIFT) & 1u) {
    return (position % MARCH_COLUMNS) * MARCH_COLUMNS + position / MARCH_COLUMNS;
  }
  return position;
}

static void record_fail(int addr) {
  if (!fail_seen[addr]) {
    fail_seen[addr] = 1;
    fail_list[fail_total++] = addr;
  }
}

/*
 * Runs the program over the faulty bank and returns 1 when it passes. Operation k
 * of the program takes place in cycle k of the test plus the pauses before it,
 * and the bank is taken as cleared in cycle 0.
 */
int pcs_march_run(void) {
  int first_background = -1;
  int bg;
  int addr;
  long long now = 0;

  fail_total = 0;
  memset(fail_seen, 0, sizeof(fail_seen));
  for (addr = 0; addr < MARCH_WORDS; addr++) {
    cells[addr] = force_stuck(addr, 0);
    written_at[addr] = 0;
  }
  for (bg = 0; bg < MARCH_BACKGROUNDS; bg++) {
    uint64_t pattern;
    int element_index;
    if (!((program_backgrounds >> bg) & 1)) {
      continue;
    }
    if (first_background < 0) {
      first_background = bg;
    }
    pattern = background(bg);
    for (element_index = 0; element_index <= program_last; element_index++) {
      unsigned element = program[element_index];
      unsigned count;
      int step;
      if (((element >> PCS_ELEM_FIRST_BG_SHIFT) & 1u) && bg != first_background) {
        continue;
      }
      if ((element >> PCS_ELEM_PAUSE_SHIFT) & 1u) {
        now += element >> PCS_ELEM_PAUSE_LENGTH_SHIFT;
        continue;
      }
      count = (element >> PCS_ELEM_OP_COUNT_SHIFT) & 7u;
      for (step = 0; step < MARCH_WORDS; step++) {
        unsigned op;
        addr = march_address(element, step);
        for (op = 0; op < count; op++) {
          int write = (element >> (PCS_ELEM_OP_WRITE_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          int invert = (element >> (PCS_ELEM_OP_INVERT_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          uint64_t value = invert ? (~pattern & SECDED_WORD_MASK) : pattern;
          if (write) {
            memory_write(addr, value, now);
          } else if (memory_read(addr, now) != value) {
            record_fail(addr);
          }
          now++;
        }
      }
    }
  }
  operations = now;
  return fail_total == 0;
}

int pcs_march_first_fail(void) { return fail_total > 0 ? fail_list[0] : -1; }

int pcs_march_fail_total(void) { return fail_total; }

int pcs_march_fail_count(void) { return fail_total > MARCH_LOG_SIZE ? MARCH_LOG_SIZE : fail_total; }

int pcs_march_fail_overflow(void) { return fail_total > MARCH_LOG_SIZE; }

int pcs_march_fail_word(int index) { return (index >= 0 && index < fail_total) ? fail_list[index] : -1; }

long long pcs_march_operations(void) { return operations; }
