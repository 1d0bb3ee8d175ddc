#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "pcs_boot.h"
#include "pcs_march.h"
#include "pcs_model.h"
#include "../../sw/pcs_regs.h"

#define BOOT_MAX_BANKS 34
#define BOOT_FUSE_WORDS (2 * BOOT_MAX_BANKS)
#define BOOT_ENGINES 2
#define BOOT_CAM_ENTRIES 16
#define BOOT_MAX_REPORTS 256
#define BOOT_CLEAR_CYCLES 1088
#define BOOT_POWER_CYCLES 1024
#define BOOT_FUSE_TIMEOUT 256
#define BOOT_NO_ANSWER (-1)

/* fuse record fields */
#define FUSE_KIND_BLANK 0u
#define FUSE_KIND_UNUSED 1u
#define FUSE_KIND_MAP 2u
#define FUSE_KIND_BAD 3u
#define FUSE_ERR_CHECK 1
#define FUSE_ERR_DUPLICATE 2
#define FUSE_ERR_TIMEOUT 3

/* the specification gives no latency for starting a test or taking its verdict, only "a few cycles",
   so the boot time is judged against the sum of the operations with this much per test */
#define BOOT_STEP_CYCLES 8
#define BOOT_STEP_SLACK 64
#define BOOT_FUSE_SLACK 8
#define BOOT_BASE_SLACK 128
/* verdicts this close together may reach soft repair in either order */
#define BOOT_VERDICT_WINDOW 64
#define BOOT_MAX_VERDICTS (2 * BOOT_MAX_BANKS)

typedef struct {
  int error_class;
  int memory;
  int addr;
  int syndrome;
} boot_report_t;

/* a failing verdict as it reaches soft repair */
typedef struct {
  int bank;
  int engine;
  int stage;
  long long cycle;
  long long start;
  int first_failure;
} boot_verdict_t;

typedef struct {
  int banks;
  int channels;
  unsigned fuse[BOOT_FUSE_WORDS];
  int latency[BOOT_FUSE_WORDS];
  int strap;
  march_bank_t bank[BOOT_MAX_BANKS];
  int dead[BOOT_MAX_BANKS];
  long long power_cycles;
  long long power_slack;

  /* outcome */
  int valid;
  unsigned entry[BOOT_MAX_BANKS][MARCH_SPARES];
  int retired[BOOT_MAX_BANKS];
  int passed[BOOT_MAX_BANKS];
  int role[BOOT_MAX_BANKS];
  int owner[BOOT_MAX_BANKS];
  int live;
  int values[BOOT_VALUES];
  int cam_bank[BOOT_CAM_ENTRIES];
  int cam_word[BOOT_CAM_ENTRIES];
  int cam_valid[BOOT_CAM_ENTRIES];
  int cam_taken;
  long long fuse_cycles;
  long long test_cycles;
  boot_report_t reports[BOOT_MAX_REPORTS];
  int report_count;
  boot_verdict_t verdicts[BOOT_MAX_VERDICTS];
  int verdict_count;
} boot_t;

static boot_t boot;

static void report(int error_class, int memory, int addr, int syndrome) {
  if (boot.report_count >= BOOT_MAX_REPORTS) {
    pcs_model_fail("boot model: more than %d reports", BOOT_MAX_REPORTS);
    return;
  }
  boot.reports[boot.report_count].error_class = error_class;
  boot.reports[boot.report_count].memory = memory;
  boot.reports[boot.report_count].addr = addr;
  boot.reports[boot.report_count].syndrome = syndrome;
  boot.report_count++;
}

static int parity(unsigned value) {
  int result = 0;
  while (value) {
    result ^= (int)(value & 1u);
    value >>= 1;
  }
  return result;
}

int pcs_boot_fuse_record(int word, int kind, int row) {
  unsigned payload = ((unsigned)(row & 0x1F) << 2) | ((unsigned)kind & 3u);
  unsigned check = ((unsigned)parity(payload) << 8) | ((unsigned)!parity(payload) << 7) |
                   ((payload ^ (unsigned)word) & 0x7Fu);
  return (int)((check << 7) | payload);
}

void pcs_boot_configure(int channels, int spares) {
  int word;
  int bank;
  memset(&boot, 0, sizeof(boot));
  boot.channels = channels;
  boot.banks = 2 * channels + spares;
  if (boot.banks > BOOT_MAX_BANKS) {
    pcs_model_fail("boot model: %d banks", boot.banks);
    boot.banks = BOOT_MAX_BANKS;
  }
  for (word = 0; word < BOOT_FUSE_WORDS; word++) {
    boot.fuse[word] = (unsigned)pcs_boot_fuse_record(word, FUSE_KIND_UNUSED, 0);
    boot.latency[word] = 1;
  }
  for (bank = 0; bank < BOOT_MAX_BANKS; bank++) {
    march_bank_init(&boot.bank[bank]);
  }
  boot.power_cycles = BOOT_POWER_CYCLES;
}

void pcs_boot_strap(int boot_test) {
  if (boot.strap != (boot_test != 0)) {
    boot.strap = boot_test != 0;
    boot.valid = 0;
  }
}

void pcs_boot_fuse(int word, int data, int latency) {
  if (word < 0 || word >= 2 * boot.banks) {
    pcs_model_fail("boot model: fuse word %d", word);
    return;
  }
  if (boot.fuse[word] != ((unsigned)data & 0xFFFFu) || boot.latency[word] != latency) {
    boot.fuse[word] = (unsigned)data & 0xFFFFu;
    boot.latency[word] = latency;
    boot.valid = 0;
  }
}

int pcs_boot_fault(int bank, int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                   int value, long long cycles) {
  march_fault_t fault;
  if (bank < 0 || bank >= boot.banks) {
    pcs_model_fail("boot model: fault in bank %d", bank);
    return 0;
  }
  fault.kind = kind;
  fault.addr = addr;
  fault.bit_index = bit_index;
  fault.partner_addr = partner_addr;
  fault.partner_bit = partner_bit;
  fault.trigger = trigger & 1;
  fault.value = value & 1;
  fault.cycles = cycles;
  boot.valid = 0;
  return march_bank_add_fault(&boot.bank[bank], &fault);
}

int pcs_boot_row_fault(int bank, int row, int bit_index, int value) {
  int column;
  int ok = 1;
  for (column = 0; column < MARCH_COLUMNS; column++) {
    ok &= pcs_boot_fault(bank, MARCH_FAULT_STUCK_AT, row * MARCH_COLUMNS + column, bit_index,
                         row * MARCH_COLUMNS + column, bit_index, 0, value, 0);
  }
  return ok;
}

void pcs_boot_clear_faults(void) {
  int bank;
  for (bank = 0; bank < BOOT_MAX_BANKS; bank++) {
    boot.bank[bank].fault_count = 0;
  }
  boot.valid = 0;
}

/* fuse load: records in word order until the first word that is not answered */
static void load_fuses(void) {
  int word;
  boot.fuse_cycles = 0;
  for (word = 0; word < 2 * boot.banks; word++) {
    int bank = word / 2;
    int spare = word % 2;
    unsigned data = boot.fuse[word];
    unsigned kind = data & 3u;
    unsigned row = (data >> 2) & 0x1Fu;
    if (boot.latency[word] == BOOT_NO_ANSWER || boot.latency[word] >= BOOT_FUSE_TIMEOUT) {
      boot.fuse_cycles += BOOT_FUSE_TIMEOUT + 2;
      boot.values[BOOT_FUSE_ERRORS]++;
      report(BOOT_CLASS_FUSE, bank, word, FUSE_ERR_TIMEOUT);
      return;
    }
    boot.fuse_cycles += boot.latency[word] + 2;
    if (data != (unsigned)pcs_boot_fuse_record(word, (int)kind, (int)row) || kind == FUSE_KIND_BLANK) {
      boot.values[BOOT_FUSE_ERRORS]++;
      boot.values[BOOT_FUSE_REFUSED]++;
      report(BOOT_CLASS_FUSE, bank, word, FUSE_ERR_CHECK);
    } else if (kind == FUSE_KIND_BAD) {
      boot.entry[bank][spare] = ROW_ENTRY_BAD;
      boot.values[BOOT_FUSE_LOADED]++;
    } else if (kind == FUSE_KIND_MAP) {
      unsigned other = boot.entry[bank][0];
      if (spare == 1 && (other & ROW_ENTRY_VALID) && (other & ROW_ENTRY_ROW_MASK) == row) {
        boot.values[BOOT_FUSE_ERRORS]++;
        boot.values[BOOT_FUSE_REFUSED]++;
        report(BOOT_CLASS_FUSE, bank, word, FUSE_ERR_DUPLICATE);
      } else {
        boot.entry[bank][spare] = ROW_ENTRY_VALID | row;
        boot.values[BOOT_FUSE_LOADED]++;
      }
    }
  }
}

static int cam_free(void) {
  int index;
  int free = 0;
  for (index = 0; index < BOOT_CAM_ENTRIES; index++) {
    free += !boot.cam_valid[index];
  }
  return free;
}

static void cam_release(int bank) {
  int index;
  for (index = 0; index < BOOT_CAM_ENTRIES; index++) {
    if (boot.cam_valid[index] && boot.cam_bank[index] == bank) {
      boot.cam_valid[index] = 0;
    }
  }
}

static void retire(int bank) {
  boot.retired[bank] = 1;
  boot.values[BOOT_RETIRED_BANKS]++;
  report((int)PCS_CLASS_RETIRE, bank, 0, -1);
}

/* soft repair of a failed first test; returns 1 when the bank is retested */
static int soft_repair(int bank, int *used_cam) {
  march_bank_t *memory = &boot.bank[bank];
  uint64_t failing = memory->fail_rows;
  unsigned rows = (unsigned)(failing & 0xFFFFFFFFull);
  int free_spares[MARCH_SPARES];
  int free_count = 0;
  int row_count = 0;
  int spare;
  int row;

  /* a failing logical row on a spare in use is that spare row's failure, and the row stays failing;
     a failing test row 32+s is the replaced physical row while entry s is in use, and ignored */
  *used_cam = 0;
  for (spare = 0; spare < MARCH_SPARES; spare++) {
    unsigned entry = boot.entry[bank][spare];
    int in_use = (entry & ROW_ENTRY_VALID) && !(entry & ROW_ENTRY_BAD);
    int logical_failed = in_use && ((rows >> (entry & ROW_ENTRY_ROW_MASK)) & 1u);
    int test_row_failed = (failing >> (MARCH_ROWS + spare)) & 1u;
    if (logical_failed || (!in_use && test_row_failed)) {
      boot.entry[bank][spare] = (entry | ROW_ENTRY_BAD) & ~ROW_ENTRY_VALID;
    }
  }
  for (spare = 0; spare < MARCH_SPARES; spare++) {
    unsigned entry = boot.entry[bank][spare];
    if (!(entry & (ROW_ENTRY_VALID | ROW_ENTRY_BAD))) {
      free_spares[free_count++] = spare;
    }
  }
  for (row = 0; row < MARCH_ROWS; row++) {
    row_count += (rows >> row) & 1u;
  }

  if (row_count <= free_count) {
    int next = 0;
    for (row = 0; row < MARCH_ROWS; row++) {
      if (!((rows >> row) & 1u)) {
        continue;
      }
      for (spare = 0; spare < MARCH_SPARES; spare++) {
        unsigned entry = boot.entry[bank][spare];
        if ((entry & ROW_ENTRY_VALID) && !(entry & ROW_ENTRY_BAD) && (int)(entry & ROW_ENTRY_ROW_MASK) == row) {
          /* the bad marks above leave no failing row on a spare in use; a duplicate mapping would
             follow otherwise */
          boot.values[BOOT_UNDEFINED]++;
        }
      }
      boot.entry[bank][free_spares[next++]] = ROW_ENTRY_VALID | ROW_ENTRY_SOFT | (unsigned)row;
      boot.values[BOOT_SOFT_ROWS]++;
      report((int)PCS_CLASS_REPAIR, bank, MARCH_WORDS + row, 0);
    }
    return 1;
  }

  /* the word log to the allocator */
  if (memory->fail_total > MARCH_LOG_SIZE || memory->fail_total > cam_free()) {
    retire(bank);
    return 0;
  }
  for (row = 0; row < memory->fail_total; row++) {
    int index;
    for (index = 0; boot.cam_valid[index]; index++) {
    }
    boot.cam_valid[index] = 1;
    boot.cam_bank[index] = bank;
    boot.cam_word[index] = memory->fail_list[row];
    boot.cam_taken = 1;
    memory->cam[memory->fail_list[row]] = 1;
    report((int)PCS_CLASS_REPAIR, bank, memory->fail_list[row], -1);
  }
  boot.values[BOOT_CAM_BANKS]++;
  *used_cam = 1;
  return 1;
}

/* both engines take the banks in order; verdicts reach soft repair one at a time */
static void run_boot_test(void) {
  int engine_bank[BOOT_ENGINES];
  int engine_stage[BOOT_ENGINES];
  int engine_cam[BOOT_ENGINES];
  int engine_failed[BOOT_ENGINES];
  long long engine_start[BOOT_ENGINES];
  long long engine_end[BOOT_ENGINES];
  const boot_verdict_t *last = NULL;
  long long end = 0;
  int next = 0;
  int engine;

  for (engine = 0; engine < BOOT_ENGINES; engine++) {
    engine_bank[engine] = -1;
    engine_cam[engine] = 0;
    engine_end[engine] = 0;
    engine_stage[engine] = 0;
    engine_failed[engine] = 0;
    engine_start[engine] = 0;
  }
  for (;;) {
    int chosen = -1;
    long long now;
    int bank;
    int pass;
    march_bank_t *memory;

    /* idle engines take the next bank that came up, engine 0 first */
    for (engine = 0; engine < BOOT_ENGINES; engine++) {
      while (next < boot.banks && boot.dead[next]) {
        next++;
      }
      if (engine_bank[engine] < 0 && next < boot.banks) {
        bank = next++;
        memory = &boot.bank[bank];
        memcpy(memory->entry, boot.entry[bank], sizeof(memory->entry));
        memset(memory->cam, 0, sizeof(memory->cam));
        march_bank_clear(memory);
        pass = march_bank_run(memory, 1, 1);
        engine_bank[engine] = bank;
        engine_stage[engine] = 1;
        engine_start[engine] = engine_end[engine];
        engine_end[engine] += BOOT_STEP_CYCLES + memory->operations + (pass ? MARCH_PHYS_WORDS : 0);
        boot.values[BOOT_TESTS]++;
      }
    }
    for (engine = 0; engine < BOOT_ENGINES; engine++) {
      if (engine_bank[engine] >= 0 && (chosen < 0 || engine_end[engine] < engine_end[chosen])) {
        chosen = engine;
      }
    }
    if (chosen < 0) {
      break;
    }

    now = engine_end[chosen];
    if (now > end) {
      end = now;
    }
    bank = engine_bank[chosen];
    memory = &boot.bank[bank];
    engine_bank[chosen] = -1;
    if (memory->fail_rows == 0) {
      boot.passed[bank] = 1;
      continue;
    }
    report((int)PCS_CLASS_MARCH_FAIL, bank, memory->first_fail, -1);
    boot.values[BOOT_MARCH_FAILS]++;
    if (boot.verdict_count < BOOT_MAX_VERDICTS) {
      boot_verdict_t *verdict = &boot.verdicts[boot.verdict_count++];
      verdict->bank = bank;
      verdict->engine = chosen;
      verdict->stage = engine_stage[chosen];
      verdict->cycle = now;
      verdict->start = engine_start[chosen];
      verdict->first_failure = engine_stage[chosen] == 1 && !engine_failed[chosen];

      /* a tie is certain only for two first tests started together after passes alone, because
         every other history holds latencies of the allocator that the model does not know */
      if (last != NULL && now - last->cycle < BOOT_VERDICT_WINDOW &&
          !(now == last->cycle && verdict->first_failure && last->first_failure && verdict->start == last->start)) {
        boot.values[BOOT_AMBIGUOUS]++;
      }
      last = verdict;
    } else {
      pcs_model_fail("boot model: more than %d failing verdicts", BOOT_MAX_VERDICTS);
    }
    engine_failed[chosen] = 1;
    if (engine_stage[chosen] == 2) {
      if (engine_cam[chosen]) {
        cam_release(bank);
      }
      retire(bank);
      continue;
    }
    if (!soft_repair(bank, &engine_cam[chosen])) {
      continue;
    }

    /* retest on the same engine, logical rows through the table and the CAM */
    memcpy(memory->entry, boot.entry[bank], sizeof(memory->entry));
    pass = march_bank_run(memory, 1, 0);
    engine_bank[chosen] = bank;
    engine_stage[chosen] = 2;
    engine_start[chosen] = now;
    engine_end[chosen] = now + BOOT_STEP_CYCLES + memory->operations + (pass ? MARCH_WORDS : 0);
    boot.values[BOOT_RETESTS]++;
  }
  boot.test_cycles = end;
}

static void assign_roles(void) {
  int passing = 0;
  int bank;
  int rank = 0;
  int spares;
  for (bank = 0; bank < boot.banks; bank++) {
    passing += !boot.retired[bank];
  }
  boot.live = passing / 2 < boot.channels ? passing / 2 : boot.channels;
  spares = passing - 2 * boot.live;
  for (bank = 0; bank < boot.banks; bank++) {
    boot.owner[bank] = 0;
    if (boot.retired[bank]) {
      boot.role[bank] = (int)PCS_ROLE_RETIRED;
      continue;
    }
    if (rank < 2 * boot.live) {
      boot.role[bank] = rank % 2 ? (int)PCS_ROLE_READOUT : (int)PCS_ROLE_ACCUMULATE;
      boot.owner[bank] = rank / 2;
    } else {
      boot.role[bank] = boot.strap ? (int)PCS_ROLE_READY : (int)PCS_ROLE_TESTING;
    }
    rank++;
  }
  if (boot.live < boot.channels || spares == 0) {
    report((int)PCS_CLASS_NO_SPARE, 0, 0, -1);
    boot.values[BOOT_NO_SPARE] = 1;
  }
}

int pcs_boot_predict(void) {
  int bank;
  int strap = boot.strap;
  int index;
  if (boot.valid) {
    return boot.values[BOOT_UNDEFINED] == 0;
  }
  memset(boot.entry, 0, sizeof(boot.entry));
  memset(boot.retired, 0, sizeof(boot.retired));
  memset(boot.passed, 0, sizeof(boot.passed));
  memset(boot.values, 0, sizeof(boot.values));
  memset(boot.cam_valid, 0, sizeof(boot.cam_valid));
  boot.cam_taken = 0;
  boot.report_count = 0;
  boot.verdict_count = 0;
  boot.test_cycles = 0;

  /* a bank that did not come up in the power phase is logged there and retired at role assignment */
  for (bank = 0; bank < boot.banks; bank++) {
    if (boot.dead[bank]) {
      report((int)PCS_CLASS_POWER, bank, 0, (int)PCS_POWER_ERR_BOOT);
      boot.values[BOOT_POWER_DEAD]++;
    }
  }
  load_fuses();
  if (strap) {
    run_boot_test();
  } else {
    for (bank = 0; bank < boot.banks; bank++) {
      boot.passed[bank] = !boot.dead[bank];
    }
  }
  for (bank = 0; bank < boot.banks; bank++) {
    if (boot.dead[bank]) {
      retire(bank);
    }
  }
  assign_roles();

  boot.values[BOOT_TEST_RUN] = strap;
  for (index = 0; index < BOOT_CAM_ENTRIES; index++) {
    boot.values[BOOT_CAM_USED] += boot.cam_valid[index];
  }
  boot.values[BOOT_ALARMS] = (boot.values[BOOT_POWER_DEAD] ? 1 << PCS_ALARM_POWER : 0) |
                             (boot.values[BOOT_FUSE_ERRORS] ? 1 << BOOT_ALARM_FUSE : 0) |
                             (boot.values[BOOT_MARCH_FAILS] ? 1 << PCS_ALARM_MARCH_FAIL : 0) |
                             (boot.values[BOOT_RETIRED_BANKS] ? 1 << PCS_ALARM_RETIRE : 0) |
                             (boot.values[BOOT_NO_SPARE] ? 1 << PCS_ALARM_NO_SPARE : 0);
  boot.values[BOOT_LIVE] = boot.live;
  boot.values[BOOT_PASSING] = 0;
  for (bank = 0; bank < boot.banks; bank++) {
    boot.values[BOOT_PASSING] += !boot.retired[bank];
  }
  boot.values[BOOT_FUSE_REG] = (boot.values[BOOT_FUSE_LOADED] & 0xFF) | ((boot.values[BOOT_FUSE_REFUSED] & 0xFF) << 8);
  boot.values[BOOT_REPAIR_REG] = (boot.values[BOOT_SOFT_ROWS] & 0xFF) | ((boot.values[BOOT_CAM_BANKS] & 0xFF) << 8) |
                                 ((boot.values[BOOT_RETIRED_BANKS] & 0xFF) << 16);
  boot.values[BOOT_STATUS_REG] = (int)BOOT_PHASE_DONE | (strap << 3) | (1 << 4);
  boot.values[BOOT_RETIRED0_REG] = 0;
  boot.values[BOOT_RETIRED1_REG] = 0;
  for (bank = 0; bank < boot.banks; bank++) {
    if (boot.retired[bank]) {
      if (bank < 32) {
        boot.values[BOOT_RETIRED0_REG] |= (int)(1u << bank);
      } else {
        boot.values[BOOT_RETIRED1_REG] |= 1 << (bank - 32);
      }
    }
  }
  boot.valid = 1;
  if (boot.values[BOOT_UNDEFINED]) {
    pcs_model_fail("boot model: a failing row still mapped to a spare in use after the bad marks");
  }
  return boot.values[BOOT_UNDEFINED] == 0;
}

int pcs_boot_value(int which) {
  pcs_boot_predict();
  if (which < 0 || which >= BOOT_VALUES) {
    return -1;
  }
  return boot.values[which];
}

int pcs_boot_entry(int bank, int spare) {
  pcs_boot_predict();
  if (bank < 0 || bank >= boot.banks || spare < 0 || spare >= MARCH_SPARES) {
    return -1;
  }
  return (int)boot.entry[bank][spare];
}

int pcs_boot_row_map(int index) {
  unsigned value = 0;
  int half;
  pcs_boot_predict();
  for (half = 0; half < 2; half++) {
    int bank = 2 * index + half;
    if (bank < boot.banks) {
      value |= (boot.entry[bank][0] | (boot.entry[bank][1] << 8)) << (16 * half);
    }
  }
  return (int)value;
}

int pcs_boot_retired(int bank) {
  pcs_boot_predict();
  return bank >= 0 && bank < boot.banks && boot.retired[bank];
}

int pcs_boot_role(int bank) {
  pcs_boot_predict();
  if (bank < 0 || bank >= boot.banks) {
    return -1;
  }
  return boot.role[bank];
}

int pcs_boot_owner(int bank) {
  pcs_boot_predict();
  if (bank < 0 || bank >= boot.banks) {
    return -1;
  }
  return boot.owner[bank];
}

int pcs_boot_live(int channel) {
  pcs_boot_predict();
  return channel >= 0 && channel < boot.live;
}

/* valid CAM entries left by boot, as bank * 1024 + word in allocation order */
int pcs_boot_cam(int index) {
  int entry;
  int count = 0;
  pcs_boot_predict();
  for (entry = 0; entry < BOOT_CAM_ENTRIES; entry++) {
    if (boot.cam_valid[entry] && count++ == index) {
      return boot.cam_bank[entry] * MARCH_WORDS + boot.cam_word[entry];
    }
  }
  return -1;
}

/* failing verdicts in the order they reach soft repair: bank, engine, stage (1 first test, 2
   retest) or cycle from the start of the boot test; -1 past the last */
long long pcs_boot_verdict(int index, int field) {
  const boot_verdict_t *verdict;
  pcs_boot_predict();
  if (index < 0 || index >= boot.verdict_count) {
    return -1;
  }
  verdict = &boot.verdicts[index];
  switch (field) {
    case BOOT_VERDICT_BANK:
      return verdict->bank;
    case BOOT_VERDICT_ENGINE:
      return verdict->engine;
    case BOOT_VERDICT_STAGE:
      return verdict->stage;
    case BOOT_VERDICT_CYCLE:
      return verdict->cycle;
    default:
      return -1;
  }
}

int pcs_boot_cam_touched(void) {
  pcs_boot_predict();
  return boot.cam_taken;
}

long long pcs_boot_cycles_estimate(long long ref_words) {
  long long done;
  pcs_boot_predict();
  done = boot.power_cycles + BOOT_CLEAR_CYCLES + boot.fuse_cycles + boot.test_cycles + BOOT_STEP_CYCLES;
  return done > ref_words ? done : ref_words;
}

/* latest end of the clear and the fuse load */
long long pcs_boot_fuse_end(void) {
  pcs_boot_predict();
  return boot.power_cycles + boot.power_slack + BOOT_CLEAR_CYCLES + boot.fuse_cycles +
         (long long)BOOT_FUSE_SLACK * 2 * boot.banks;
}

long long pcs_boot_cycles_tolerance(void) {
  pcs_boot_predict();
  return BOOT_BASE_SLACK + boot.power_slack + (long long)BOOT_FUSE_SLACK * 2 * boot.banks +
         (long long)BOOT_STEP_SLACK * (boot.values[BOOT_TESTS] + boot.values[BOOT_RETESTS]);
}

/* the power phase as the pins show it: its length from the first cycle after reset, how far the
   block may be off it, and the banks that did not come up */
void pcs_boot_power_phase(long long cycles, long long slack) {
  if (boot.power_cycles != cycles || boot.power_slack != slack) {
    boot.power_cycles = cycles;
    boot.power_slack = slack;
  }
}

void pcs_boot_power_dead(int bank, int dead) {
  if (bank < 0 || bank >= boot.banks) {
    pcs_model_fail("boot model: power state of bank %d", bank);
    return;
  }
  if (boot.dead[bank] != (dead != 0)) {
    boot.dead[bank] = dead != 0;
    boot.valid = 0;
  }
}

int pcs_boot_dead(int bank) { return bank >= 0 && bank < boot.banks && boot.dead[bank]; }

long long pcs_boot_power_cycles(void) { return boot.power_cycles; }

const march_bank_t *pcs_boot_bank(int bank) {
  pcs_boot_predict();
  return bank >= 0 && bank < boot.banks ? &boot.bank[bank] : NULL;
}

/* the expected reports of the boot, handed to the report list */
void pcs_boot_expect_reports(void) {
  int index;
  pcs_boot_predict();
  for (index = 0; index < boot.report_count; index++) {
    const boot_report_t *entry = &boot.reports[index];
    pcs_model_expect_report(entry->error_class, entry->memory, entry->addr, entry->syndrome);
  }
}

void pcs_boot_print(void) {
  int bank;
  pcs_boot_predict();
  printf("boot model: strap %d, fuse loaded %d refused %d errors %d, tests %d retests %d, march fails %d, "
         "soft rows %d, cam banks %d (%d entries), retired %d, live channels %d, boot test %lld cycles, "
         "power phase %lld cycles, %d banks down\n",
         boot.strap, boot.values[BOOT_FUSE_LOADED], boot.values[BOOT_FUSE_REFUSED], boot.values[BOOT_FUSE_ERRORS],
         boot.values[BOOT_TESTS], boot.values[BOOT_RETESTS], boot.values[BOOT_MARCH_FAILS],
         boot.values[BOOT_SOFT_ROWS], boot.values[BOOT_CAM_BANKS], boot.values[BOOT_CAM_USED],
         boot.values[BOOT_RETIRED_BANKS], boot.live, boot.test_cycles, boot.power_cycles,
         boot.values[BOOT_POWER_DEAD]);
  for (bank = 0; bank < boot.banks; bank++) {
    if (boot.entry[bank][0] || boot.entry[bank][1] || boot.retired[bank] || boot.bank[bank].fault_count) {
      printf("boot model:   bank %d: entries 0x%02x 0x%02x, %s, role %d owner %d, %d faults\n", bank,
             boot.entry[bank][0], boot.entry[bank][1],
             boot.dead[bank] ? "down" : (boot.retired[bank] ? "retired" : "passes"), boot.role[bank],
             boot.owner[bank], boot.bank[bank].fault_count);
    }
  }
  for (bank = 0; bank < boot.report_count; bank++) {
    printf("boot model:   report class %d memory %d addr %d syndrome %d\n", boot.reports[bank].error_class,
           boot.reports[bank].memory, boot.reports[bank].addr, boot.reports[bank].syndrome);
  }
  if (boot.values[BOOT_AMBIGUOUS]) {
    printf("boot model: %d failing verdicts came within %d cycles of another, or tied after other histories, "
           "so their order is uncertain\n",
           boot.values[BOOT_AMBIGUOUS], BOOT_VERDICT_WINDOW);
  }
  fflush(stdout);
}
