#include <stdint.h>
#include <string.h>

#include "pcs_march.h"
#include "pcs_model.h"
#include "pcs_secded.h"
#include "../../sw/pcs_regs.h"

#define MARCH_BACKGROUNDS 7
#define MARCH_WIDTH 55
#define MARCH_TILE_WORDS 64
/* the bank's memory before its first boot test was cleared long ago, so every leaky cell has leaked */
#define MARCH_LONG_AGO (-(1ll << 40))
/* an unwritable row keeps its power-up contents through the clear: random data, which equals no
   background or inverse */
#define MARCH_POWER_UP 0x2C3A5F1E9B4D71ull

static const unsigned reset_program[8] = {PCS_MARCH_ELEM_RESET_0, PCS_MARCH_ELEM_RESET_1, PCS_MARCH_ELEM_RESET_2,
                                          PCS_MARCH_ELEM_RESET_3, PCS_MARCH_ELEM_RESET_4, PCS_MARCH_ELEM_RESET_5,
                                          PCS_MARCH_ELEM_RESET_6, PCS_MARCH_ELEM_RESET_7};

static unsigned program[PCS_ELEMENTS];
static int program_last = 5;
static int program_backgrounds = 0x7F;

/* the bank of the pcs_march_* calls */
static march_bank_t single;

void pcs_march_element(int index, int element) {
  if (index >= 0 && index < (int)PCS_ELEMENTS) {
    program[index] = (unsigned)element;
  }
}

void pcs_march_control(int last, int background_mask) {
  program_last = last & 0xF;
  program_backgrounds = background_mask & 0x7F;
}

static int neighbour_words(int first, int second) {
  return (first + 1 == second || second + 1 == first) &&
         first / MARCH_TILE_WORDS == second / MARCH_TILE_WORDS;
}

static int neighbour_bits(int first, int second) { return first + 1 == second || second + 1 == first; }

static int one_bit_apart(int first, int second) {
  unsigned difference = (unsigned)(first ^ second);
  return difference != 0 && (difference & (difference - 1)) == 0;
}

/* the partner rules of the memory model, on physical words */
static int fault_valid(const march_fault_t *fault) {
  if (fault->addr < 0 || fault->addr >= MARCH_PHYS_WORDS || fault->bit_index < 0 ||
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
    case MARCH_FAULT_ROW_STUCK:
    case MARCH_FAULT_ROW_UNWRITABLE:
      return fault->addr % MARCH_COLUMNS == 0 && fault->addr + MARCH_COLUMNS <= MARCH_PHYS_WORDS;
    case MARCH_FAULT_ADDR_OTHER_CELL:
    case MARCH_FAULT_ADDR_MULTI_CELL:
      return fault->partner_addr >= 0 && fault->partner_addr < MARCH_PHYS_WORDS &&
             one_bit_apart(fault->addr, fault->partner_addr);
    case MARCH_FAULT_COUPLING_INVERSION:
    case MARCH_FAULT_COUPLING_IDEMPOTENT:
    case MARCH_FAULT_COUPLING_STATE:
      if (fault->partner_addr == fault->addr) {
        return fault->partner_bit >= 0 && fault->partner_bit < MARCH_WIDTH &&
               neighbour_bits(fault->bit_index, fault->partner_bit);
      }
      return fault->partner_addr >= 0 && fault->partner_addr < MARCH_PHYS_WORDS &&
             fault->partner_bit == fault->bit_index && neighbour_words(fault->addr, fault->partner_addr);
    default:
      return 0;
  }
}

void march_bank_init(march_bank_t *bank) { memset(bank, 0, sizeof(*bank)); }

int march_bank_add_fault(march_bank_t *bank, const march_fault_t *fault) {
  if (bank->fault_count >= MARCH_MAX_FAULTS || !fault_valid(fault)) {
    pcs_model_fail("march model cannot take fault kind %d addr %d bit %d partner %d bit %d", fault->kind,
                   fault->addr, fault->bit_index, fault->partner_addr, fault->partner_bit);
    return 0;
  }
  bank->faults[bank->fault_count++] = *fault;
  return 1;
}

static uint64_t bit_of(int bit_index) { return 1ull << bit_index; }

static int in_row(const march_fault_t *fault, int addr) { return addr / MARCH_COLUMNS == fault->addr / MARCH_COLUMNS; }

static uint64_t force_stuck(const march_bank_t *bank, int addr, uint64_t word) {
  int index;
  for (index = 0; index < bank->fault_count; index++) {
    const march_fault_t *fault = &bank->faults[index];
    if (fault->kind == MARCH_FAULT_STUCK_AT && fault->addr == addr) {
      uint64_t bit = bit_of(fault->bit_index);
      word = fault->value ? (word | bit) : (word & ~bit);
    } else if (fault->kind == MARCH_FAULT_ROW_STUCK && in_row(fault, addr)) {
      word = fault->value ? SECDED_WORD_MASK : 0;
    }
  }
  return word;
}

/* writes through the ports to an unwritable row change nothing */
static int unwritable(const march_bank_t *bank, int addr) {
  int index;
  for (index = 0; index < bank->fault_count; index++) {
    if (bank->faults[index].kind == MARCH_FAULT_ROW_UNWRITABLE && in_row(&bank->faults[index], addr)) {
      return 1;
    }
  }
  return 0;
}

/* a leaky cell is brought up to date whenever its word is touched */
static void decay(march_bank_t *bank, int addr) {
  int index;
  for (index = 0; index < bank->fault_count; index++) {
    const march_fault_t *fault = &bank->faults[index];
    uint64_t bit = bit_of(fault->bit_index);
    if (fault->kind == MARCH_FAULT_RETENTION && fault->addr == addr &&
        bank->now - bank->written_at[addr] > fault->cycles &&
        ((bank->cells[addr] & bit) != 0) == (fault->value != 0)) {
      bank->cells[addr] = force_stuck(bank, addr, bank->cells[addr] ^ bit);
    }
  }
}

static uint64_t load(march_bank_t *bank, int addr) {
  decay(bank, addr);
  return bank->cells[addr];
}

static void disturb(march_bank_t *bank, int addr, int bit_index, int value) {
  uint64_t bit = bit_of(bit_index);
  decay(bank, addr);
  bank->cells[addr] = force_stuck(bank, addr, value ? (bank->cells[addr] | bit) : (bank->cells[addr] & ~bit));
}

static void store(march_bank_t *bank, int addr, uint64_t word) {
  uint64_t old_word;
  int index;

  decay(bank, addr);
  if (unwritable(bank, addr)) {
    return;
  }
  old_word = bank->cells[addr];
  word &= SECDED_WORD_MASK;
  for (index = 0; index < bank->fault_count; index++) {
    const march_fault_t *fault = &bank->faults[index];
    uint64_t bit = bit_of(fault->bit_index);
    if (fault->kind == MARCH_FAULT_TRANSITION && fault->addr == addr &&
        ((old_word & bit) != 0) != (fault->value != 0) && ((word & bit) != 0) == (fault->value != 0)) {
      word = (word & ~bit) | (old_word & bit);
    }
  }
  bank->cells[addr] = force_stuck(bank, addr, word);
  bank->written_at[addr] = bank->now;

  /* coupling, after the write, in the order the faults were added */
  for (index = 0; index < bank->fault_count; index++) {
    const march_fault_t *fault = &bank->faults[index];
    uint64_t bit = bit_of(fault->bit_index);
    int aggressor = (bank->cells[fault->addr] & bit) != 0;
    int aggressor_changed = fault->addr == addr && aggressor != ((old_word & bit) != 0);
    if (fault->kind == MARCH_FAULT_COUPLING_INVERSION && aggressor_changed && aggressor == fault->trigger) {
      int victim = (load(bank, fault->partner_addr) & bit_of(fault->partner_bit)) != 0;
      disturb(bank, fault->partner_addr, fault->partner_bit, !victim);
    } else if (fault->kind == MARCH_FAULT_COUPLING_IDEMPOTENT && aggressor_changed &&
               aggressor == fault->trigger) {
      disturb(bank, fault->partner_addr, fault->partner_bit, fault->value);
    } else if (fault->kind == MARCH_FAULT_COUPLING_STATE &&
               (fault->addr == addr || fault->partner_addr == addr) &&
               ((load(bank, fault->addr) & bit) != 0) == (fault->trigger != 0)) {
      disturb(bank, fault->partner_addr, fault->partner_bit, fault->value);
    }
  }
}

static int decoder_fault(const march_bank_t *bank, int addr) {
  int index;
  for (index = 0; index < bank->fault_count; index++) {
    int kind = bank->faults[index].kind;
    if (bank->faults[index].addr == addr &&
        (kind == MARCH_FAULT_ADDR_NO_CELL || kind == MARCH_FAULT_ADDR_OTHER_CELL ||
         kind == MARCH_FAULT_ADDR_MULTI_CELL)) {
      return index;
    }
  }
  return -1;
}

static uint64_t memory_read(march_bank_t *bank, int addr) {
  int index = decoder_fault(bank, addr);
  const march_fault_t *fault;
  if (index < 0) {
    return load(bank, addr);
  }
  fault = &bank->faults[index];
  switch (fault->kind) {
    case MARCH_FAULT_ADDR_NO_CELL:
      return fault->value ? SECDED_WORD_MASK : 0;
    case MARCH_FAULT_ADDR_OTHER_CELL:
      return load(bank, fault->partner_addr);
    default:
      if (fault->value) {
        return load(bank, addr) | load(bank, fault->partner_addr);
      }
      return load(bank, addr) & load(bank, fault->partner_addr);
  }
}

static void memory_write(march_bank_t *bank, int addr, uint64_t word) {
  int index = decoder_fault(bank, addr);
  if (index < 0) {
    store(bank, addr, word);
  } else if (bank->faults[index].kind == MARCH_FAULT_ADDR_OTHER_CELL) {
    store(bank, bank->faults[index].partner_addr, word);
  } else if (bank->faults[index].kind == MARCH_FAULT_ADDR_MULTI_CELL) {
    store(bank, addr, word);
    store(bank, bank->faults[index].partner_addr, word);
  }
}

static int entry_in_use(unsigned entry) { return (entry & ROW_ENTRY_VALID) && !(entry & ROW_ENTRY_BAD); }

/* physical word of a test address: rows 0 to 31 through the table; test row 32+s reaches spare row s
   when entry s is not in use and the physical row that entry s replaces when it is, which the boot
   test steps over */
int march_translate(const march_bank_t *bank, int test_addr) {
  int row = test_addr / MARCH_COLUMNS;
  int column = test_addr % MARCH_COLUMNS;
  int spare;
  if (row >= MARCH_ROWS) {
    unsigned entry = bank->entry[row - MARCH_ROWS];
    if (entry_in_use(entry)) {
      return (int)(entry & ROW_ENTRY_ROW_MASK) * MARCH_COLUMNS + column;
    }
    return test_addr;
  }
  for (spare = 0; spare < MARCH_SPARES; spare++) {
    unsigned entry = bank->entry[spare];
    if (entry_in_use(entry) && (int)(entry & ROW_ENTRY_ROW_MASK) == row) {
      return (MARCH_ROWS + spare) * MARCH_COLUMNS + column;
    }
  }
  return test_addr;
}

/* the word-repair CAM takes precedence over both rows */
static uint64_t bank_read(march_bank_t *bank, int test_addr) {
  if (test_addr < MARCH_WORDS && bank->cam[test_addr]) {
    return bank->cam_cells[test_addr];
  }
  return memory_read(bank, march_translate(bank, test_addr));
}

static void bank_write(march_bank_t *bank, int test_addr, uint64_t word) {
  if (test_addr < MARCH_WORDS && bank->cam[test_addr]) {
    bank->cam_cells[test_addr] = word & SECDED_WORD_MASK;
    return;
  }
  memory_write(bank, march_translate(bank, test_addr), word);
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

/* fast column counts the column fastest, fast row the row; down is the reverse of up */
static int march_address(unsigned element, int step, int rows) {
  int words = rows * MARCH_COLUMNS;
  int position = ((element >> PCS_ELEM_DOWN_SHIFT) & 1u) ? words - 1 - step : step;
  if ((element >> PCS_ELEM_FAST_ROW_SHIFT) & 1u) {
    return (position % rows) * MARCH_COLUMNS + position / rows;
  }
  return position;
}

static void record_fail(march_bank_t *bank, int test_addr) {
  if (bank->first_fail < 0) {
    bank->first_fail = test_addr;
  }
  bank->fail_rows |= 1ull << (test_addr / MARCH_COLUMNS);
  if (test_addr < MARCH_WORDS && !bank->fail_seen[test_addr]) {
    bank->fail_seen[test_addr] = 1;
    bank->fail_list[bank->fail_total++] = test_addr;
  }
}

static uint64_t cleared(const march_bank_t *bank, int addr) {
  return force_stuck(bank, addr, unwritable(bank, addr) ? MARCH_POWER_UP : 0);
}

void march_bank_clear(march_bank_t *bank) {
  int addr;
  for (addr = 0; addr < MARCH_PHYS_WORDS; addr++) {
    bank->cells[addr] = cleared(bank, addr);
    bank->written_at[addr] = MARCH_LONG_AGO;
  }
  memset(bank->cam_cells, 0, sizeof(bank->cam_cells));
  bank->now = 0;
}

/*
 * Runs a program over the bank's memory as it stands. Operation k of the run takes place k cycles
 * after its start plus the pauses before it; a boot test runs the reset program and skips every
 * pause element.
 */
int march_bank_run(march_bank_t *bank, int boot, int spare_rows) {
  if (boot) {
    return march_bank_run_program(bank, reset_program, (int)(PCS_MARCH_CTRL_RESET & 0xFu),
                                  (int)((PCS_MARCH_CTRL_RESET >> PCS_MARCH_CTRL_BG_MASK_SHIFT) & 0x7Fu), 1,
                                  spare_rows);
  }
  return march_bank_run_program(bank, program, program_last, program_backgrounds, 0, spare_rows);
}

int march_bank_run_program(march_bank_t *bank, const unsigned *elements, int last, int backgrounds, int boot,
                           int spare_rows) {
  int rows = spare_rows ? MARCH_PHYS_ROWS : MARCH_ROWS;
  long long start = bank->now;
  int first_background = -1;
  int bg;

  bank->first_fail = -1;
  bank->fail_total = 0;
  bank->fail_rows = 0;
  memset(bank->fail_seen, 0, sizeof(bank->fail_seen));
  for (bg = 0; bg < MARCH_BACKGROUNDS; bg++) {
    uint64_t pattern;
    int element_index;
    if (!((backgrounds >> bg) & 1)) {
      continue;
    }
    if (first_background < 0) {
      first_background = bg;
    }
    pattern = background(bg);
    for (element_index = 0; element_index <= last; element_index++) {
      unsigned element = element_index < 8 || !boot ? elements[element_index] : 0u;
      unsigned count;
      int step;
      if (((element >> PCS_ELEM_FIRST_BG_SHIFT) & 1u) && bg != first_background) {
        continue;
      }
      if ((element >> PCS_ELEM_PAUSE_SHIFT) & 1u) {
        if (!boot) {
          bank->now += element >> PCS_ELEM_PAUSE_LENGTH_SHIFT;
        }
        continue;
      }
      count = (element >> PCS_ELEM_OP_COUNT_SHIFT) & 7u;
      for (step = 0; step < rows * MARCH_COLUMNS; step++) {
        int test_addr = march_address(element, step, rows);
        unsigned op;
        /* the test row of a spare in use is stepped over: its cycles pass without an access */
        if (spare_rows && test_addr / MARCH_COLUMNS >= MARCH_ROWS &&
            entry_in_use(bank->entry[test_addr / MARCH_COLUMNS - MARCH_ROWS])) {
          bank->now += count;
          continue;
        }
        for (op = 0; op < count; op++) {
          int write = (element >> (PCS_ELEM_OP_WRITE_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          int invert = (element >> (PCS_ELEM_OP_INVERT_SHIFT0 + PCS_ELEM_OP_STRIDE * op)) & 1u;
          uint64_t value = invert ? (~pattern & SECDED_WORD_MASK) : pattern;
          if (write) {
            bank_write(bank, test_addr, value);
          } else if (bank_read(bank, test_addr) != value) {
            record_fail(bank, test_addr);
          }
          bank->now++;
        }
      }
    }
  }
  bank->operations = bank->now - start;
  return bank->fail_rows == 0;
}

/* the wake check after a retention: the bank as its last clear left it, idle for the given number of
   cycles, with the flips applied, read at its 1,024 logical words through the table and the CAM
   against the cleared word; returns 1 on a pass */
int march_bank_wake_check(march_bank_t *bank, long long idle, const int *flip_words, const uint64_t *flip_masks,
                          int flips) {
  int addr;
  int index;
  for (addr = 0; addr < MARCH_PHYS_WORDS; addr++) {
    bank->cells[addr] = cleared(bank, addr);
    bank->written_at[addr] = 0;
  }
  memset(bank->cam_cells, 0, sizeof(bank->cam_cells));
  bank->now = idle;
  for (index = 0; index < flips; index++) {
    if (flip_words[index] >= 0 && flip_words[index] < MARCH_PHYS_WORDS) {
      bank->cells[flip_words[index]] =
          force_stuck(bank, flip_words[index], bank->cells[flip_words[index]] ^ (flip_masks[index] & SECDED_WORD_MASK));
    }
  }
  bank->first_fail = -1;
  bank->fail_total = 0;
  bank->fail_rows = 0;
  memset(bank->fail_seen, 0, sizeof(bank->fail_seen));
  for (addr = 0; addr < MARCH_WORDS; addr++) {
    if (bank_read(bank, addr) != 0) {
      record_fail(bank, addr);
    }
    bank->now++;
  }
  bank->operations = MARCH_WORDS;
  return bank->fail_rows == 0;
}

/* the single bank of the tests: faults, table and CAM as set, memory cleared in cycle 0 */

void pcs_march_clear_faults(void) { single.fault_count = 0; }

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
  return march_bank_add_fault(&single, &fault);
}

void pcs_march_row_entry(int spare, int entry) {
  if (spare >= 0 && spare < MARCH_SPARES) {
    single.entry[spare] = (unsigned)entry & 0xFFu;
  }
}

void pcs_march_cam_word(int word, int present) {
  if (word >= 0 && word < MARCH_WORDS) {
    single.cam[word] = present != 0;
  }
}

void pcs_march_clear_repairs(void) {
  memset(single.entry, 0, sizeof(single.entry));
  memset(single.cam, 0, sizeof(single.cam));
}

int pcs_march_run_mode(int boot, int spare_rows) {
  int addr;
  for (addr = 0; addr < MARCH_PHYS_WORDS; addr++) {
    single.cells[addr] = cleared(&single, addr);
    single.written_at[addr] = 0;
  }
  memset(single.cam_cells, 0, sizeof(single.cam_cells));
  single.now = 0;
  return march_bank_run(&single, boot, spare_rows);
}

int pcs_march_run(void) { return pcs_march_run_mode(0, 0); }

int pcs_march_first_fail(void) { return single.first_fail; }

int pcs_march_fail_total(void) { return single.fail_total; }

int pcs_march_fail_count(void) { return single.fail_total > MARCH_LOG_SIZE ? MARCH_LOG_SIZE : single.fail_total; }

int pcs_march_fail_overflow(void) { return single.fail_total > MARCH_LOG_SIZE; }

int pcs_march_fail_word(int index) {
  return (index >= 0 && index < single.fail_total) ? single.fail_list[index] : -1;
}

int pcs_march_fail_row(int row) {
  return row >= 0 && row < MARCH_PHYS_ROWS && ((single.fail_rows >> row) & 1u);
}

long long pcs_march_operations(void) { return single.operations; }
