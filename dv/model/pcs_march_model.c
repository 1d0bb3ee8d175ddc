#include <stdint.h>
#include <string.h>

#include "pcs_model.h"
#include "pcs_secded.h"
#include "../../sw/pcs_regs.h"

#define MARCH_WORDS 1024
#define MARCH_COLUMNS 32
#define MARCH_BACKGROUNDS 7
#define MARCH_MAX_FAULTS 64

typedef struct {
  int kind;
  int addr;
  int bit_index;
  int value;
} march_fault_t;

static unsigned program[PCS_ELEMENTS];
static int program_last = 5;
static int program_backgrounds = 0x7F;
static march_fault_t faults[MARCH_MAX_FAULTS];
static int fault_count;
static int first_fail = -1;
static long long operations;
static uint64_t cells[MARCH_WORDS];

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

int pcs_march_add_fault(int kind, int addr, int bit_index, int value) {
  if (fault_count >= MARCH_MAX_FAULTS || addr < 0 || addr >= MARCH_WORDS || bit_index < 0 ||
      bit_index >= 55 || (kind != MARCH_FAULT_STUCK_AT && kind != MARCH_FAULT_TRANSITION)) {
    pcs_model_fail("march model cannot take fault kind %d addr %d bit %d", kind, addr, bit_index);
    return 0;
  }
  faults[fault_count].kind = kind;
  faults[fault_count].addr = addr;
  faults[fault_count].bit_index = bit_index;
  faults[fault_count].value = value & 1;
  fault_count++;
  return 1;
}

static uint64_t force_stuck(int addr, uint64_t word) {
  int index;
  for (index = 0; index < fault_count; index++) {
    if (faults[index].kind == MARCH_FAULT_STUCK_AT && faults[index].addr == addr) {
      uint64_t bit = 1ull << faults[index].bit_index;
      word = faults[index].value ? (word | bit) : (word & ~bit);
    }
  }
  return word;
}

static void store(int addr, uint64_t word) {
  int index;
  for (index = 0; index < fault_count; index++) {
    if (faults[index].kind == MARCH_FAULT_TRANSITION && faults[index].addr == addr) {
      uint64_t bit = 1ull << faults[index].bit_index;
      int old_value = (cells[addr] & bit) != 0;
      int new_value = (word & bit) != 0;
      if (old_value != faults[index].value && new_value == faults[index].value) {
        word = (word & ~bit) | (cells[addr] & bit);
      }
    }
  }
  cells[addr] = force_stuck(addr, word);
}

static uint64_t background(int index) {
  uint64_t pattern = 0;
  int bit_index;
  for (bit_index = 0; bit_index < 55; bit_index++) {
    if (index != 0 && ((bit_index >> (index - 1)) & 1)) {
      pattern |= 1ull << bit_index;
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

/* returns 1 when the bank passes; the bank starts cleared, as an exchanged bank does */
int pcs_march_run(void) {
  int first_background = -1;
  int bg;
  int addr;
  int passed = 1;

  first_fail = -1;
  operations = 0;
  for (addr = 0; addr < MARCH_WORDS; addr++) {
    cells[addr] = force_stuck(addr, 0);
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
        operations += element >> PCS_ELEM_PAUSE_LENGTH_SHIFT;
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
          operations++;
          if (write) {
            store(addr, value);
          } else if (cells[addr] != value) {
            if (first_fail < 0) {
              first_fail = addr;
            }
            passed = 0;
          }
        }
      }
    }
  }
  return passed;
}

int pcs_march_first_fail(void) { return first_fail; }

long long pcs_march_operations(void) { return operations; }
