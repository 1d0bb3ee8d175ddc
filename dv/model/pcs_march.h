#ifndef PCS_MARCH_H
#define PCS_MARCH_H

#include <stdint.h>

/* bank geometry: 32 logical rows and two spare rows of 32 words */
#define MARCH_WORDS 1024
#define MARCH_COLUMNS 32
#define MARCH_ROWS 32
#define MARCH_PHYS_ROWS 34
#define MARCH_PHYS_WORDS (MARCH_PHYS_ROWS * MARCH_COLUMNS)
#define MARCH_SPARES 2
#define MARCH_MAX_FAULTS 128
#define MARCH_LOG_SIZE 16

/* row-repair table entry as ROW_MAP shows it */
#define ROW_ENTRY_ROW_MASK 0x1Fu
#define ROW_ENTRY_SOFT 0x20u
#define ROW_ENTRY_VALID 0x40u
#define ROW_ENTRY_BAD 0x80u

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

/* one bank: its faults, row table, CAM words and memory */
typedef struct {
  march_fault_t faults[MARCH_MAX_FAULTS];
  int fault_count;
  unsigned entry[MARCH_SPARES];
  unsigned char cam[MARCH_WORDS];
  uint64_t cells[MARCH_PHYS_WORDS];
  long long written_at[MARCH_PHYS_WORDS];
  uint64_t cam_cells[MARCH_WORDS];
  long long now;

  /* outcome of the last run */
  long long operations;
  int first_fail;
  int fail_total;
  int fail_list[MARCH_WORDS];
  unsigned char fail_seen[MARCH_WORDS];
  uint64_t fail_rows;
} march_bank_t;

void march_bank_init(march_bank_t *bank);
int march_bank_add_fault(march_bank_t *bank, const march_fault_t *fault);
/* memory as left by the initialization clear, long before the test */
void march_bank_clear(march_bank_t *bank);
/* runs a test on the bank's memory as it stands: boot selects the reset program without its pauses,
   spare_rows the 34-row address space; returns 1 on a pass */
int march_bank_run(march_bank_t *bank, int boot, int spare_rows);
int march_translate(const march_bank_t *bank, int test_addr);
/* the same with a program of the given elements, last element and background mask */
int march_bank_run_program(march_bank_t *bank, const unsigned *elements, int last, int backgrounds, int boot,
                           int spare_rows);
/* reads of the logical words against the cleared word after a retention of idle cycles with the given
   cell flips; returns 1 on a pass, and leaves the failures in the fail fields */
int march_bank_wake_check(march_bank_t *bank, long long idle, const int *flip_words, const uint64_t *flip_masks,
                          int flips);

#endif
