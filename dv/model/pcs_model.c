#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pcs_boot.h"
#include "pcs_model.h"
#include "pcs_secded.h"
#include "../../sw/pcs_regs.h"

#define MAX_CHANNELS 16
#define MAX_REF_ALIASES 8
#define BANK_WORDS 1024
#define REF_WORDS_PER_CHANNEL 1024
#define SEQ_MASK 0xFFFFu
#define TIMING_SLACK 3
#define FINE_TIME_BITS 3
#define INIT_MARGIN 32
#define BOOT_WINDOW 4
#define DEFAULT_DROP_SLACK 64
#define MAX_PRINTED_ERRORS 20
/* bin map registers and fields */
#define MAP_BIN_BASE PCS_CH_BIN_MAP_BASE
#define MAP_ACTIVE_BASE PCS_CH_ACTIVE_MAP_BASE
#define MAP_STRIDE PCS_CH_BIN_MAP_STRIDE
#define MAP_COARSE_SHIFT PCS_BIN_MAP_COARSE_SHIFT
#define MAP_ZOOM_SHIFT PCS_BIN_MAP_ZOOM_SHIFT
#define MAP_FINE_SHIFT PCS_BIN_MAP_FINE_SHIFT
#define MAP_WINDOW_SHIFT PCS_BIN_MAP_WINDOW_SHIFT
#define MAP_WINDOW_WIDTH PCS_BIN_MAP_WINDOW_WIDTH
#define MAP_MASK PCS_BIN_MAP_MASK
#define MAP_ACTIVE_LATENCY 3
#define TIME_TICKS 32768
#define COARSE_BINS 4096
#define TUSER_MAP_SHIFT PCS_TUSER_COARSE_SHIFT
#define TUSER_WIDTH PCS_TUSER_WIDTH
/* who expects a report: the block model, the power judge, a test, or the power judge and a test */
#define REPORT_BLOCK 0
#define REPORT_POWER 1
#define REPORT_TEST 2
#define REPORT_MERGED 3

typedef struct slot {
  int channel;
  unsigned seq;
  long long start;
  long long end;
  int enabled;
  unsigned words;
  long long total;
  long long in_range;
  long long poison_hits;
  uint64_t *image;
  int read_flip_word;
  uint64_t read_flip_mask;
  int write_flip_word;
  uint64_t write_flip_mask;
  int dropped;
  int dead;
  int observed;
  int bank;
  long long done;
  unsigned reports_bank_ce;
  unsigned reports_bank_ue;
  unsigned reports_ref_ce;
  unsigned reports_ref_ue;
  unsigned map;
  long long fine_events;
  long long coarse_zoomed;
  long long cover[MODEL_COVER_POINTS];
} slot_t;

typedef struct {
  int error_class;
  int memory;
  int addr;
  int syndrome;
  slot_t *slot;
  int optional;
  int origin;
} report_t;

typedef struct {
  long long cycle;
  int addr;
  uint64_t before;
  uint64_t after;
} ref_change_t;

typedef struct {
  int addr;
  uint64_t mask;
  int armed;
} ref_flip_t;

typedef struct {
  unsigned shadow_cfg;
  unsigned active_cfg;
  int pending;
  long long pending_cycle;
  long long pending_changed;
  long long last_boundary;
  unsigned next_seq;
  slot_t *open;
  long long no_slot_events;
  long long offered;
  unsigned bin_map;
  unsigned bin_map_before;
  long long bin_map_cycle;
  unsigned last_map;
} channel_t;

typedef struct {
  int channels;
  int spares;
  long long drop_slack;
  int verbose;

  long long last_reset;
  long long reset_first;
  long long release;
  int in_reset;

  channel_t channel[MAX_CHANNELS];

  unsigned test_ctrl;
  unsigned scrub_interval;
  unsigned march_ctrl;
  unsigned tte_ctrl;
  unsigned march_elem[PCS_ELEMENTS];
  unsigned tte_elem[PCS_ELEMENTS];
  unsigned active_test_ctrl;
  unsigned active_march_ctrl;
  unsigned active_march_elem[PCS_ELEMENTS];
  unsigned pwr_ctrl;
  unsigned pwr_pace;
  unsigned pwr_timeout;
  long long active_changed;
  int global_pending;
  int global_channel;
  long long global_cycle;
  long long global_changed;

  unsigned ref_addr;
  unsigned ref_wdata0;
  unsigned ref_wdata1;
  unsigned ref_rdata0;
  unsigned ref_rdata1;
  unsigned ref_rstatus;
  unsigned rw[0x1000 / 4];

  uint64_t *ref;
  ref_change_t *ref_changes;
  size_t ref_change_count;
  size_t ref_change_capacity;
  ref_flip_t ref_read_flip;
  ref_flip_t ref_write_flip;
  unsigned apb_ref_ce;
  unsigned apb_ref_ue;

  slot_t **slots;
  size_t slot_count;
  size_t slot_capacity;
  slot_t **queue;
  size_t queue_head;
  size_t queue_count;
  size_t queue_capacity;

  slot_t *packet;
  unsigned beat;
  int invalid;
  long long beats;
  long long fine_beats;
  long long two_read_beats;
  long long no_read_beats;
  long long map_changes;

  report_t *reports;
  size_t report_count;
  size_t report_capacity;

  long long skipped_checks;
  long long ignored_starts;
  long long boot_done;
  long long last_ignored;

  long long extra_class_count[PCS_ERR_CLASSES];
  int tte_seen;
  int scrub_seen;
  int cam_open;
  int ref_aliases;
  int ref_alias_addr[MAX_REF_ALIASES];
  int ref_alias_partner[MAX_REF_ALIASES];
} model_t;

static model_t model;
static int boot_tracking;
static model_wrap_hooks_t wrap_hooks;
static int init_finished(long long cycle);
static void rotation_reset(void);
static void rotation_enable(int enabled, long long cycle);
static void power_setup(int banks);
static void power_reset(void);
static void power_advance(long long now);
static void power_commit(long long cycle);
static void power_boundary(int channel, long long cycle);
static void power_boot_done(long long cycle);
static void power_finalize(void);
static void power_observe_read(int reg, unsigned index, unsigned value, long long cycle);
static int power_packet_suspect(const slot_t *slot, long long cycle);
static void power_judge_snapshot(const unsigned *last, const unsigned *now, long long first_cycle, long long cycle);
static unsigned power_active_ctrl(void);
static int cam_free_bounds(long long cycle, int *least, int *most);
static int power_cam_touched(void);
static int error_count;
static char first_error[512];

void pcs_model_fail(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  if (error_count == 0) {
    snprintf(first_error, sizeof(first_error), "%s", text);
  }
  error_count++;
  if (error_count <= MAX_PRINTED_ERRORS && model.verbose >= 0) {
    printf("ERROR model: %s\n", text);
    fflush(stdout);
  }
}

int pcs_model_errors(void) { return error_count; }

void pcs_model_clear_errors(void) {
  error_count = 0;
  first_error[0] = 0;
}

const char *pcs_model_first_error(void) { return error_count ? first_error : ""; }

void pcs_model_set_verbose(int level) { model.verbose = level; }

static void *grow(void *array, size_t *capacity, size_t needed, size_t element) {
  if (needed <= *capacity) {
    return array;
  }
  *capacity = needed < 64 ? 64 : needed * 2;
  array = realloc(array, *capacity * element);
  if (array == NULL) {
    fprintf(stderr, "model: out of memory\n");
    exit(2);
  }
  return array;
}

static unsigned field(unsigned value, unsigned shift, unsigned width) {
  return (value >> shift) & ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u));
}

/* code wrappers for the testbench */

long long pcs_model_encode(long long data, int addr) {
  return (long long)secded_encode((uint64_t)data, (unsigned)addr);
}

long long pcs_model_poison(long long data, int addr) {
  return (long long)secded_poison((uint64_t)data, (unsigned)addr);
}

int pcs_model_decode_state(long long word, int addr) {
  return (int)secded_decode((uint64_t)word, (unsigned)addr).state;
}

int pcs_model_decode_syndrome(long long word, int addr) {
  return (int)secded_decode((uint64_t)word, (unsigned)addr).syndrome;
}

long long pcs_model_decode_data(long long word, int addr) {
  return (long long)secded_decode((uint64_t)word, (unsigned)addr).data;
}

/* reports */

static void add_report(int error_class, int memory, int addr, int syndrome, slot_t *slot) {
  report_t *report;
  model.reports =
      (report_t *)grow(model.reports, &model.report_capacity, model.report_count + 1, sizeof(report_t));
  report = &model.reports[model.report_count++];
  report->error_class = error_class;
  report->memory = memory;
  report->addr = addr;
  report->syndrome = syndrome;
  report->slot = slot;
  report->optional = 0;
  report->origin = REPORT_BLOCK;
}

static int report_fits(int expected, int value) { return expected < 0 || value < 0 || expected == value; }

/* a report of the power judge and the same report expected by a test are one report, whichever
   comes first */
static int report_merge(int from, int error_class, int memory, int addr, int syndrome) {
  size_t index;
  for (index = 0; index < model.report_count; index++) {
    report_t *report = &model.reports[index];
    if (report->origin == from && !report->optional && report->error_class == error_class &&
        report_fits(report->memory, memory) && report_fits(report->addr, addr) &&
        report_fits(report->syndrome, syndrome)) {
      report->origin = REPORT_MERGED;
      return 1;
    }
  }
  return 0;
}

static void power_report(int error_class, int memory, int addr, int syndrome) {
  if (report_merge(REPORT_TEST, error_class, memory, addr, syndrome)) {
    return;
  }
  add_report(error_class, memory, addr, syndrome, NULL);
  model.reports[model.report_count - 1].origin = REPORT_POWER;
  model.extra_class_count[error_class]++;
}

/* a report the block may or may not log, matched only when nothing else matches */
static void optional_report(int error_class, int memory, int addr, int syndrome) {
  add_report(error_class, memory, addr, syndrome, NULL);
  model.reports[model.report_count - 1].optional = 1;
}

void pcs_model_expect_report(int error_class, int memory, int addr, int syndrome) {
  if (report_merge(REPORT_POWER, error_class, memory, addr, syndrome)) {
    return;
  }
  if (error_class >= 0 && error_class < (int)PCS_ERR_CLASSES) {
    model.extra_class_count[error_class]++;
  }
  add_report(error_class, memory, addr, syndrome, NULL);
  model.reports[model.report_count - 1].origin = REPORT_TEST;
}

void pcs_model_expect_optional_report(int error_class, int memory, int addr, int syndrome) {
  optional_report(error_class, memory, addr, syndrome);
}

void pcs_model_report_add(int error_class, int memory, int addr, int syndrome) {
  add_report(error_class, memory, addr, syndrome, NULL);
}

static int report_live(const report_t *report) {
  return report->slot == NULL || report->slot->dropped != 1;
}

static int report_counted(const report_t *report) { return report_live(report) && !report->optional; }

static int report_memory(const report_t *report) {
  if (report->memory == -2) {
    return report->slot ? report->slot->bank : -1;
  }
  return report->memory;
}

int pcs_model_report_count(void) {
  size_t index;
  int count = 0;
  for (index = 0; index < model.report_count; index++) {
    count += report_counted(&model.reports[index]);
  }
  return count;
}

int pcs_model_report_take(int error_class, int memory, int addr, int syndrome) {
  size_t index;
  size_t pass;
  for (pass = 0; pass < 2; pass++)
  for (index = 0; index < model.report_count; index++) {
    report_t *report = &model.reports[index];
    int expected_memory = report_memory(report);
    if (!report_live(report) || report->error_class != error_class || report->optional != (int)pass) {
      continue;
    }
    if (report->addr >= 0 && report->addr != addr) {
      continue;
    }
    if (report->syndrome >= 0 && report->syndrome != syndrome) {
      continue;
    }
    if (expected_memory >= 0 && expected_memory != memory) {
      continue;
    }
    model.reports[index] = model.reports[model.report_count - 1];
    model.report_count--;
    return 1;
  }
  return 0;
}

void pcs_model_report_clear(void) { model.report_count = 0; }

void pcs_model_report_dump(void) {
  size_t index;
  for (index = 0; index < model.report_count; index++) {
    report_t *report = &model.reports[index];
    if (report_live(report)) {
      printf("  expected report: class %d memory %d addr %d syndrome 0x%02x%s\n", report->error_class,
             report_memory(report), report->addr, report->syndrome, report->optional ? " (optional)" : "");
    }
  }
  fflush(stdout);
}

/* reference store */

static unsigned ref_words(void) { return (unsigned)model.channels * REF_WORDS_PER_CHANNEL; }

static void ref_set(int addr, uint64_t word, long long cycle) {
  ref_change_t *change;
  model.ref_changes = (ref_change_t *)grow(model.ref_changes, &model.ref_change_capacity,
                                           model.ref_change_count + 1, sizeof(ref_change_t));
  change = &model.ref_changes[model.ref_change_count++];
  change->cycle = cycle;
  change->addr = addr;
  change->before = model.ref[addr];
  change->after = word & SECDED_WORD_MASK;
  model.ref[addr] = word & SECDED_WORD_MASK;
}

/* value of a reference word as it stood at the end of a cycle */
static uint64_t ref_at(int addr, long long cycle) {
  uint64_t value = model.ref[addr];
  size_t index = model.ref_change_count;
  while (index > 0) {
    index--;
    if (model.ref_changes[index].cycle <= cycle) {
      break;
    }
    if (model.ref_changes[index].addr == addr) {
      value = model.ref_changes[index].before;
    }
  }
  return value;
}

static uint64_t ref_read_delivered(int addr, uint64_t word) {
  if (model.ref_read_flip.armed && model.ref_read_flip.addr == addr) {
    model.ref_read_flip.armed = 0;
    return word ^ model.ref_read_flip.mask;
  }
  return word;
}

long long pcs_model_tte_pattern(int background, int inverse) {
  if (background < 0 || background >= (int)PCS_TTE_CTRL_BG_MASK_WIDTH) {
    pcs_model_fail("transparent pattern of background %d", background);
    return 0;
  }
  return (long long)secded_tte_pattern((unsigned)background, inverse);
}

/* decoder faults in the store: reads and writes of addr reach the cell of partner; a negative
   partner removes them all */
void pcs_model_ref_alias(int addr, int partner) {
  if (partner < 0) {
    model.ref_aliases = 0;
    return;
  }
  if (addr < 0 || (unsigned)addr >= ref_words() || (unsigned)partner >= ref_words() || addr == partner ||
      model.ref_aliases >= MAX_REF_ALIASES) {
    pcs_model_fail("reference alias of %d onto %d", addr, partner);
    return;
  }
  model.ref_alias_addr[model.ref_aliases] = addr;
  model.ref_alias_partner[model.ref_aliases] = partner;
  model.ref_aliases++;
}

/* the cell that a read or write of addr reaches */
static int ref_cell(int addr) {
  int index;
  for (index = 0; index < model.ref_aliases; index++) {
    if (model.ref_alias_addr[index] == addr) {
      return model.ref_alias_partner[index];
    }
  }
  return addr;
}

static int ref_aliased(int addr) { return ref_cell(addr) != addr; }

/* slots */

static void free_image(slot_t *slot) {
  free(slot->image);
  slot->image = NULL;
}

static slot_t *new_slot(int channel, long long cycle) {
  channel_t *state = &model.channel[channel];
  slot_t *slot = (slot_t *)calloc(1, sizeof(slot_t));
  unsigned length = field(state->active_cfg, PCS_CH_CFG_LENGTH_SHIFT, PCS_CH_CFG_LENGTH_WIDTH);
  if (slot == NULL) {
    fprintf(stderr, "model: out of memory\n");
    exit(2);
  }
  slot->channel = channel;
  slot->seq = state->next_seq;
  state->next_seq = (state->next_seq + 1u) & SEQ_MASK;
  slot->start = cycle;
  slot->end = -1;
  slot->enabled = (int)field(state->active_cfg, PCS_CH_CFG_ENABLE_SHIFT, 1);
  slot->words = 256u << length;
  slot->read_flip_word = -1;
  slot->write_flip_word = -1;
  slot->dropped = slot->enabled ? -1 : 0;
  /* a channel that boot left without banks rejects every event of an enabled slot as having no bank */
  if (slot->enabled && model.boot_done >= 0 && !pcs_boot_live(channel)) {
    slot->dropped = 1;
    slot->dead = 1;
  }
  slot->observed = -1;
  slot->bank = -1;
  slot->done = -1;
  if (slot->enabled) {
    slot->image = (uint64_t *)calloc(BANK_WORDS, sizeof(uint64_t));
  }
  model.slots = (slot_t **)grow(model.slots, &model.slot_capacity, model.slot_count + 1, sizeof(slot_t *));
  model.slots[model.slot_count++] = slot;
  return slot;
}

static void queue_push(slot_t *slot) {
  model.queue = (slot_t **)grow(model.queue, &model.queue_capacity, model.queue_count + 1, sizeof(slot_t *));
  model.queue[model.queue_count++] = slot;
}

/* a slot may be dropped only while an older slot of its channel still holds the readout bank */
static void mark_dropped(slot_t *slot, const char *why) {
  size_t index;
  int plausible = 0;
  if (slot->observed == 1) {
    pcs_model_fail("channel %d slot %u had an accumulate bank but sent no packet (%s)", slot->channel,
                   slot->seq, why);
  }
  for (index = 0; index < model.slot_count; index++) {
    slot_t *older = model.slots[index];
    if (older->channel != slot->channel || older == slot || !older->enabled || older->dropped != 0) {
      continue;
    }
    /* the bank is read out and cleared about 1024 - L/4 cycles after its last beat */
    if (older->end >= 0 && older->end < slot->start &&
        (older->done < 0 || older->done + (BANK_WORDS - (long long)older->words) + model.drop_slack >= slot->start)) {
      plausible = 1;
    }
  }
  if (!plausible) {
    pcs_model_fail("channel %d slot %u (start %lld) dropped although every older packet had been sent "
                   "and cleared, with %lld cycles of slack, before its boundary (%s)",
                   slot->channel, slot->seq, slot->start, model.drop_slack, why);
  }
  slot->dropped = 1;
  free_image(slot);
  add_report(PCS_CLASS_OVERRUN, -1, slot->channel, -1, NULL);
  if (model.verbose > 0) {
    printf("model: channel %d slot %u (start %lld) dropped: %s\n", slot->channel, slot->seq, slot->start, why);
  }
}

static void free_all(void) {
  size_t index;
  for (index = 0; index < model.slot_count; index++) {
    free_image(model.slots[index]);
    free(model.slots[index]);
  }
  free(model.slots);
  free(model.queue);
  free(model.reports);
  free(model.ref_changes);
  free(model.ref);
}

static void reset_registers(void) {
  int index;
  model.test_ctrl = PCS_TEST_CTRL_RESET;
  model.scrub_interval = PCS_SCRUB_INTERVAL_RESET;
  model.march_ctrl = PCS_MARCH_CTRL_RESET;
  model.tte_ctrl = PCS_TTE_CTRL_RESET;
  model.active_test_ctrl = PCS_ACTIVE_TEST_CTRL_RESET;
  model.active_march_ctrl = PCS_ACTIVE_MARCH_CTRL_RESET;
  for (index = 0; index < (int)PCS_ELEMENTS; index++) {
    model.march_elem[index] = PCS_MARCH_ELEM_RESET_UNUSED;
    model.tte_elem[index] = PCS_TTE_ELEM_RESET_UNUSED;
  }
  model.march_elem[0] = PCS_MARCH_ELEM_RESET_0;
  model.march_elem[1] = PCS_MARCH_ELEM_RESET_1;
  model.march_elem[2] = PCS_MARCH_ELEM_RESET_2;
  model.march_elem[3] = PCS_MARCH_ELEM_RESET_3;
  model.march_elem[4] = PCS_MARCH_ELEM_RESET_4;
  model.march_elem[5] = PCS_MARCH_ELEM_RESET_5;
  model.march_elem[6] = PCS_MARCH_ELEM_RESET_6;
  model.march_elem[7] = PCS_MARCH_ELEM_RESET_7;
  model.tte_elem[0] = PCS_TTE_ELEM_RESET_0;
  model.tte_elem[1] = PCS_TTE_ELEM_RESET_1;
  model.tte_elem[2] = PCS_TTE_ELEM_RESET_2;
  model.tte_elem[3] = PCS_TTE_ELEM_RESET_3;
  model.tte_elem[4] = PCS_TTE_ELEM_RESET_4;
  model.tte_elem[5] = PCS_TTE_ELEM_RESET_5;
  model.tte_elem[6] = PCS_TTE_ELEM_RESET_6;
  memcpy(model.active_march_elem, model.march_elem, sizeof(model.active_march_elem));
  model.pwr_ctrl = PCS_PWR_CTRL_RESET;
  model.pwr_pace = PCS_PWR_PACE_RESET;
  model.pwr_timeout = PCS_PWR_TIMEOUT_RESET;
  memset(model.rw, 0, sizeof(model.rw));
  model.rw[PCS_ALARM_ENABLE_OFFSET / 4] = PCS_ALARM_ENABLE_RESET;
  model.ref_addr = 0;
  model.ref_wdata0 = 0;
  model.ref_wdata1 = 0;
  model.ref_rdata0 = 0;
  model.ref_rdata1 = 0;
  model.ref_rstatus = 0;
  model.global_pending = 0;
  model.global_channel = -1;
}

static void reset_state(void) {
  int channels = model.channels;
  int spares = model.spares;
  long long slack = model.drop_slack;
  int verbose = model.verbose;
  unsigned addr;
  int index;

  free_all();
  memset(&model, 0, sizeof(model));
  model.channels = channels;
  model.spares = spares;
  model.drop_slack = slack;
  model.verbose = verbose;
  model.last_reset = -1;
  model.release = 0;
  model.boot_done = -1;
  model.last_ignored = -1;
  model.active_changed = -100;
  model.global_changed = -100;
  for (index = 0; index < MAX_CHANNELS; index++) {
    model.channel[index].shadow_cfg = PCS_CH_CFG_RESET;
    model.channel[index].active_cfg = PCS_CH_CFG_RESET;
    model.channel[index].last_boundary = -100;
    model.channel[index].pending_changed = -100;
    model.channel[index].bin_map_cycle = -100;
  }
  reset_registers();
  rotation_reset();
  power_reset();
  model.ref = (uint64_t *)calloc(ref_words() ? ref_words() : 1, sizeof(uint64_t));
  for (addr = 0; addr < ref_words(); addr++) {
    model.ref[addr] = secded_encode(0, addr);
  }
}

void pcs_model_configure(int channels, int spares, int drop_slack) {
  if (channels < 1 || channels > MAX_CHANNELS) {
    pcs_model_fail("model configured with %d channels", channels);
    channels = channels < 1 ? 1 : MAX_CHANNELS;
  }
  model.channels = channels;
  model.spares = spares;
  model.drop_slack = drop_slack > 0 ? drop_slack : DEFAULT_DROP_SLACK;
  pcs_boot_configure(channels, spares);
  power_setup(2 * channels + spares);
  reset_state();
}

void pcs_model_reset(long long cycle) {
  if (wrap_hooks.reset != NULL) {
    wrap_hooks.reset(cycle);
  }
  if (!model.in_reset) {
    reset_state();
    model.in_reset = 1;
    model.reset_first = cycle;
  }
  model.last_reset = cycle;
  model.release = cycle + 1;
}

static void leave_reset(long long cycle) {
  (void)cycle;
  model.in_reset = 0;
}

/* events and boundaries */

void pcs_model_boundary(int channel, long long cycle) {
  channel_t *state;
  slot_t *ending;
  leave_reset(cycle);
  if (channel < 0 || channel >= model.channels) {
    pcs_model_fail("boundary on channel %d", channel);
    return;
  }
  state = &model.channel[channel];
  power_advance(cycle);
  if (init_finished(cycle) == 0) {
    model.ignored_starts++;
    model.last_ignored = cycle;
    return;
  }
  if (init_finished(cycle) < 0) {
    pcs_model_fail("testbench drove a slot start on channel %d at %lld, too close to the end of boot",
                   channel, cycle);
  }
  if (cycle - state->last_boundary < 64) {
    pcs_model_fail("testbench drove slot starts on channel %d only %lld cycles apart", channel,
                   cycle - state->last_boundary);
  }
  ending = state->open;
  if (ending != NULL) {
    ending->end = cycle;
    if (ending->enabled && ending->dropped != 1) {
      queue_push(ending);
    } else {
      free_image(ending);
    }
  }

  /* configuration seen by this boundary */
  if (state->pending && state->pending_cycle < cycle) {
    state->active_cfg = state->shadow_cfg;
    state->pending = 0;
    state->pending_changed = cycle;
  }
  if (model.global_pending && model.global_channel == channel && model.global_cycle < cycle) {
    model.active_test_ctrl = model.test_ctrl;
    rotation_enable((int)((model.active_test_ctrl >> PCS_TEST_CTRL_ROTATION_SHIFT) & 1u), cycle);
    model.tte_seen |= (model.active_test_ctrl >> PCS_TEST_CTRL_TRANSPARENT_SHIFT) & 1u;
    model.scrub_seen |= (model.active_test_ctrl >> PCS_TEST_CTRL_SCRUB_SHIFT) & 1u;
    model.active_march_ctrl = model.march_ctrl;
    memcpy(model.active_march_elem, model.march_elem, sizeof(model.active_march_elem));
    power_commit(cycle);
    if (wrap_hooks.commit != NULL) {
      wrap_hooks.commit(cycle, model.march_elem, model.march_ctrl, model.tte_elem, model.tte_ctrl);
    }
    model.global_pending = 0;
    model.global_changed = cycle;
    model.active_changed = cycle;
  }

  state->open = new_slot(channel, cycle);
  state->open->map = state->bin_map_cycle < cycle ? state->bin_map : state->bin_map_before;
  if (state->open->map != state->last_map) {
    model.map_changes++;
  }
  state->last_map = state->open->map;
  state->last_boundary = cycle;
  power_boundary(channel, cycle);
  if (model.verbose > 1) {
    printf("model: %lld boundary ch %d seq %u enable %d words %u\n", cycle, channel, state->open->seq,
           state->open->enabled, state->open->words);
  }
}

static uint64_t hist_read(slot_t *slot, int word) {
  uint64_t raw = slot->image[word];
  if (slot->read_flip_word == word) {
    raw ^= slot->read_flip_mask;
    slot->read_flip_word = -1;
  }
  return raw;
}

/* bin maps */

static unsigned map_coarse(unsigned map) { return field(map, MAP_COARSE_SHIFT, 2); }

static unsigned map_zoom(unsigned map) { return field(map, MAP_ZOOM_SHIFT, 1); }

static unsigned map_fine(unsigned map) { return field(map, MAP_FINE_SHIFT, 2); }

/* the window start with its low f bits taken as zero */
static unsigned map_window(unsigned map) {
  return field(map, MAP_WINDOW_SHIFT, MAP_WINDOW_WIDTH) & ~((1u << map_fine(map)) - 1u);
}

static unsigned map_stored(unsigned value) {
  unsigned map = value & MAP_MASK;
  return (map & ~(((1u << MAP_WINDOW_WIDTH) - 1u) << MAP_WINDOW_SHIFT)) | (map_window(map) << MAP_WINDOW_SHIFT);
}

static unsigned map_coarse_bins(unsigned map) { return (unsigned)COARSE_BINS >> map_coarse(map); }

static unsigned map_fine_bins(unsigned map, unsigned length) {
  unsigned coarse = map_coarse_bins(map);
  return map_zoom(map) && length > coarse ? length - coarse : 0u;
}

/* the bin of a time under a map, before the range check */
static unsigned map_bin(unsigned map, unsigned length, unsigned time) {
  unsigned window = map_window(map);
  unsigned fine = map_fine_bins(map, length);
  if (fine > 0 && time >= window && ((time - window) >> map_fine(map)) < fine) {
    return map_coarse_bins(map) + ((time - window) >> map_fine(map));
  }
  return (time >> FINE_TIME_BITS) >> map_coarse(map);
}

static int map_in_fine(unsigned map, unsigned length, unsigned bin) {
  return map_fine_bins(map, length) > 0 && bin >= map_coarse_bins(map) && bin < length;
}

/* the coarse reference bin of a histogram bin, as reference word << 2 | lane, or -1 for a zero one */
static int map_ref_source(unsigned map, unsigned length, unsigned bin) {
  unsigned start;
  if (bin >= length) {
    return -1;
  }
  if (!map_in_fine(map, length, bin)) {
    return (int)bin;
  }
  start = map_window(map) + ((bin - map_coarse_bins(map)) << map_fine(map));
  if (start >= (unsigned)TIME_TICKS) {
    return -1;
  }
  return (int)(start >> (map_coarse(map) + FINE_TIME_BITS));
}

static unsigned map_length(int length_code) { return (unsigned)BANK_WORDS << (length_code & 3); }

int pcs_model_map_bin(int map_reg, int length_code, int time) {
  unsigned map = map_stored((unsigned)map_reg);
  unsigned length = map_length(length_code);
  unsigned bin;
  if (length_code < 0 || length_code > 2 || time < 0 || time >= TIME_TICKS) {
    pcs_model_fail("map_bin of length code %d and time %d", length_code, time);
    return -1;
  }
  bin = map_bin(map, length, (unsigned)time);
  return bin < length ? (int)bin : -1;
}

int pcs_model_ref_source(int map_reg, int length_code, int bin) {
  if (length_code < 0 || length_code > 2 || bin < 0) {
    pcs_model_fail("ref_source of length code %d and bin %d", length_code, bin);
    return -1;
  }
  return map_ref_source(map_stored((unsigned)map_reg), map_length(length_code), (unsigned)bin);
}

int pcs_model_map_next(int channel) {
  if (channel < 0 || channel >= model.channels) {
    pcs_model_fail("map_next of channel %d", channel);
    return 0;
  }
  return (int)model.channel[channel].bin_map;
}

/* the bin map register format as it travels in tuser: {W, f, z, k} */
static unsigned map_user(unsigned map) {
  return map_coarse(map) | (map_zoom(map) << 2) | (map_fine(map) << 3) | (map_window(map) << 5);
}

long long pcs_model_zoom_stat(int which) {
  size_t index;
  long long total = 0;
  switch (which) {
    case MODEL_ZOOM_FINE_BEATS: return model.fine_beats;
    case MODEL_ZOOM_TWO_READ_BEATS: return model.two_read_beats;
    case MODEL_ZOOM_NO_READ_BEATS: return model.no_read_beats;
    case MODEL_ZOOM_MAP_CHANGES: return model.map_changes;
    default: break;
  }
  for (index = 0; index < model.slot_count; index++) {
    const slot_t *slot = model.slots[index];
    int counted = slot->enabled && slot->dropped != 1;
    switch (which) {
      case MODEL_ZOOM_FINE_EVENTS:
        total += counted ? slot->fine_events : 0;
        break;
      case MODEL_ZOOM_COARSE_ZOOMED:
        total += counted ? slot->coarse_zoomed : 0;
        break;
      case MODEL_ZOOM_MAPPED_SLOTS:
        total += slot->map != 0;
        break;
      case MODEL_ZOOM_RANGE_ZOOMED:
        total += counted && slot->map != 0 ? slot->total - slot->in_range : 0;
        break;
      default:
        return -1;
    }
  }
  return total;
}

long long pcs_model_zoom_cover(int which) {
  size_t index;
  long long total = 0;
  if (which < 0 || which >= MODEL_COVER_POINTS) {
    pcs_model_fail("zoom cover point %d", which);
    return -1;
  }
  for (index = 0; index < model.slot_count; index++) {
    const slot_t *slot = model.slots[index];
    if (slot->done <= 0 || slot->map == 0) {
      continue;
    }
    if (which == MODEL_COVER_NO_FINE) {
      total += map_zoom(slot->map) && map_fine_bins(slot->map, slot->words * 4u) == 0;
    } else {
      total += slot->cover[which];
    }
  }
  return total;
}

/* the cover points of an accepted event */
static void zoom_cover_event(slot_t *slot, unsigned time, unsigned bin) {
  unsigned length = slot->words * 4u;
  unsigned fine = map_fine_bins(slot->map, length);
  unsigned start = map_window(slot->map);
  unsigned end = start + (fine << map_fine(slot->map));
  slot->cover[MODEL_COVER_COARSE + map_coarse(slot->map)]++;
  if (map_in_fine(slot->map, length, bin)) {
    slot->cover[MODEL_COVER_FINE + map_fine(slot->map)]++;
  }
  slot->cover[map_zoom(slot->map) ? MODEL_COVER_ZOOM_ON : MODEL_COVER_ZOOM_OFF]++;
  if (fine == 0) {
    return;
  }
  slot->cover[MODEL_COVER_EDGE + 0] += time + 1u == start;
  slot->cover[MODEL_COVER_EDGE + 1] += time == start;
  slot->cover[MODEL_COVER_EDGE + 2] += time + 1u == end;
  slot->cover[MODEL_COVER_EDGE + 3] += time == end;
}

void pcs_model_event(int channel, int bin, long long cycle) {
  if (bin < 0 || bin >= COARSE_BINS) {
    pcs_model_fail("event on channel %d with bin %d", channel, bin);
    return;
  }
  pcs_model_event_time(channel, bin << FINE_TIME_BITS, cycle);
}

void pcs_model_event_time(int channel, int time, long long cycle) {
  channel_t *state;
  slot_t *slot;
  int word;
  int lane;
  unsigned bin;
  uint64_t read;
  uint64_t written;
  secded_result_t decoded;

  leave_reset(cycle);
  power_advance(cycle);
  if (channel < 0 || channel >= model.channels || time < 0 || time >= TIME_TICKS) {
    pcs_model_fail("event on channel %d at time %d", channel, time);
    return;
  }
  state = &model.channel[channel];
  state->offered++;
  slot = state->open;
  if (slot == NULL) {
    state->no_slot_events++;
    return;
  }
  slot->total++;
  if (!slot->enabled || slot->dropped == 1) {
    return;
  }
  bin = map_bin(slot->map, slot->words * 4u, (unsigned)time);
  if (bin >= slot->words * 4u) {
    return;
  }
  slot->in_range++;
  zoom_cover_event(slot, (unsigned)time, bin);
  if (map_in_fine(slot->map, slot->words * 4u, bin)) {
    slot->fine_events++;
  } else if (map_zoom(slot->map)) {
    slot->coarse_zoomed++;
  }
  word = bin >> 2;
  lane = bin & 3;
  read = hist_read(slot, word);
  decoded = secded_decode(read, 0);
  switch (decoded.state) {
    case PCS_STATE_CLEAN:
    case PCS_STATE_CORRECTED: {
      uint64_t data = decoded.data;
      unsigned value = (unsigned)((data >> (12 * lane)) & 0xFFFu);
      if (value < 0xFFFu) {
        data += 1ull << (12 * lane);
      }
      written = secded_encode(data, 0);
      if (decoded.state == PCS_STATE_CORRECTED) {
        slot->reports_bank_ce++;
        add_report(PCS_CLASS_BANK_CE, -2, word, (int)decoded.syndrome, slot);
      }
      break;
    }
    case PCS_STATE_UNCORRECTABLE:
      written = secded_poison(decoded.data, 0);
      slot->poison_hits++;
      slot->reports_bank_ue++;
      add_report(PCS_CLASS_BANK_UE, -2, word, (int)decoded.syndrome, slot);
      break;
    default:
      written = secded_poison(decoded.data, 0);
      slot->poison_hits++;
      break;
  }
  if (slot->write_flip_word == word) {
    written ^= slot->write_flip_mask;
    slot->write_flip_word = -1;
  }
  slot->image[word] = written;
}

/* corruption applied by the testbench */

static slot_t *open_enabled(int channel, const char *what) {
  slot_t *slot;
  if (channel < 0 || channel >= model.channels || model.channel[channel].open == NULL) {
    pcs_model_fail("%s: channel %d has no open slot", what, channel);
    return NULL;
  }
  slot = model.channel[channel].open;
  if (!slot->enabled || slot->image == NULL) {
    pcs_model_fail("%s: channel %d slot %u is not accumulating", what, channel, slot->seq);
    return NULL;
  }
  return slot;
}

int pcs_model_hist_flip(int channel, int word, long long mask, long long cycle) {
  slot_t *slot = open_enabled(channel, "flip");
  (void)cycle;
  if (slot == NULL || word < 0 || word >= BANK_WORDS) {
    return 0;
  }
  slot->image[word] ^= (uint64_t)mask & SECDED_WORD_MASK;
  return 1;
}

int pcs_model_hist_inject(int channel, int word, long long mask, int read, long long cycle) {
  slot_t *slot = open_enabled(channel, "inject");
  (void)cycle;
  if (slot == NULL || word < 0 || word >= BANK_WORDS) {
    return 0;
  }
  if (read) {
    slot->read_flip_word = word;
    slot->read_flip_mask = (uint64_t)mask & SECDED_WORD_MASK;
  } else {
    slot->write_flip_word = word;
    slot->write_flip_mask = (uint64_t)mask & SECDED_WORD_MASK;
  }
  return 1;
}

int pcs_model_ref_flip(int addr, long long mask, long long cycle) {
  if (addr < 0 || (unsigned)addr >= ref_words()) {
    pcs_model_fail("reference flip at %d", addr);
    return 0;
  }
  ref_set(addr, model.ref[addr] ^ ((uint64_t)mask & SECDED_WORD_MASK), cycle);
  return 1;
}

int pcs_model_ref_poke(int addr, long long word, long long cycle) {
  if (addr < 0 || (unsigned)addr >= ref_words()) {
    pcs_model_fail("reference poke at %d", addr);
    return 0;
  }
  ref_set(addr, (uint64_t)word, cycle);
  return 1;
}

void pcs_model_cam_open(int open) { model.cam_open = open; }

void pcs_model_slot_bank(int channel, int bank) {
  if (channel >= 0 && channel < model.channels && model.channel[channel].open != NULL) {
    model.channel[channel].open->bank = bank;
  }
}

/* views */

long long pcs_model_hist_word(int channel, int word) {
  slot_t *slot = open_enabled(channel, "view");
  if (slot == NULL || word < 0 || word >= BANK_WORDS) {
    return 0;
  }
  return (long long)slot->image[word];
}

long long pcs_model_ref_word(int addr) {
  if (addr < 0 || (unsigned)addr >= ref_words()) {
    return 0;
  }
  return (long long)model.ref[addr];
}

int pcs_model_open_seq(int channel) {
  if (channel < 0 || channel >= model.channels || model.channel[channel].open == NULL) {
    return -1;
  }
  return (int)model.channel[channel].open->seq;
}

int pcs_model_open_enabled(int channel) {
  if (channel < 0 || channel >= model.channels || model.channel[channel].open == NULL) {
    return 0;
  }
  return model.channel[channel].open->enabled;
}

int pcs_model_open_length(int channel) {
  if (channel < 0 || channel >= model.channels || model.channel[channel].open == NULL) {
    return 0;
  }
  return (int)model.channel[channel].open->words * 4;
}

int pcs_model_outstanding(void) {
  return (int)(model.queue_count - model.queue_head) + (model.packet != NULL);
}

int pcs_model_in_packet(void) { return model.packet != NULL; }

void pcs_model_observe_bank(int channel, int has_bank, long long cycle) {
  slot_t *slot;
  if (channel < 0 || channel >= model.channels) {
    return;
  }
  slot = model.channel[channel].open;
  if (slot == NULL || !slot->enabled || cycle - model.channel[channel].last_boundary <= TIMING_SLACK) {
    model.skipped_checks++;
    return;
  }
  if (slot->dead && has_bank) {
    pcs_model_fail("channel %d slot %u: an accumulate bank on a channel that boot left without banks", channel,
                   slot->seq);
  }
  if (slot->observed >= 0 && slot->observed != has_bank) {
    pcs_model_fail("channel %d slot %u: accumulate bank seen %s after it was seen %s", channel, slot->seq,
                   has_bank ? "present" : "missing", slot->observed ? "present" : "missing");
  }
  slot->observed = has_bank;
  if (!has_bank && slot->dropped != 1) {
    mark_dropped(slot, "no accumulate bank in CH_STATE");
  }
}

void pcs_model_finalize(void) {
  int channel;
  power_finalize();
  while (model.queue_head < model.queue_count) {
    slot_t *slot = model.queue[model.queue_head++];
    if (slot->dropped != 1) {
      mark_dropped(slot, "no packet by the end of the test");
    }
  }
  for (channel = 0; channel < model.channels; channel++) {
    slot_t *slot = model.channel[channel].open;
    if (slot != NULL && slot->enabled && slot->dropped == -1) {
      if (slot->observed < 0) {
        pcs_model_fail("channel %d: open slot %u never observed through CH_STATE", channel, slot->seq);
      }
      slot->dropped = slot->observed == 0;
    }
  }
}

long long pcs_model_expect(int channel, int counter) {
  size_t index;
  long long total = 0;
  if (channel < 0 || channel >= model.channels) {
    return -1;
  }
  if (counter == MODEL_REJ_NOSLOT) {
    return model.channel[channel].no_slot_events;
  }
  for (index = 0; index < model.slot_count; index++) {
    slot_t *slot = model.slots[index];
    if (slot->channel != channel) {
      continue;
    }
    switch (counter) {
      case MODEL_ACCEPTED:
        if (slot->enabled && slot->dropped != 1) total += slot->in_range;
        break;
      case MODEL_REJ_DISABLED:
        if (!slot->enabled) total += slot->total;
        break;
      case MODEL_REJ_NOBANK:
        if (slot->enabled && slot->dropped == 1) total += slot->total;
        break;
      case MODEL_REJ_RANGE:
        if (slot->enabled && slot->dropped != 1) total += slot->total - slot->in_range;
        break;
      case MODEL_POISON_HITS:
        if (slot->enabled && slot->dropped != 1) total += slot->poison_hits;
        break;
      case MODEL_OVERRUNS:
        if (slot->enabled && slot->dropped == 1 && !slot->dead) total += 1;
        break;
      default:
        return -1;
    }
  }
  return total;
}

long long pcs_model_stat(int channel, int which) {
  size_t index;
  long long total = 0;
  if (which == MODEL_STAT_BEATS) {
    return model.beats;
  }
  if (which == MODEL_STAT_SKIPPED_CHECKS) {
    return model.skipped_checks;
  }
  if (channel < 0 || channel >= model.channels) {
    return -1;
  }
  if (which == MODEL_STAT_OFFERED) {
    return model.channel[channel].offered;
  }
  for (index = 0; index < model.slot_count; index++) {
    slot_t *slot = model.slots[index];
    if (slot->channel != channel) {
      continue;
    }
    switch (which) {
      case MODEL_STAT_SLOTS:
        total++;
        break;
      case MODEL_STAT_PACKETS:
        total += slot->done >= 0;
        break;
      case MODEL_STAT_DROPPED:
        total += slot->enabled && slot->dropped == 1 && !slot->dead;
        break;
      case MODEL_STAT_DISABLED_SLOTS:
        total += !slot->enabled;
        break;
      default:
        return -1;
    }
  }
  return total;
}

long long pcs_model_class_count(int error_class) {
  size_t index;
  long long total = 0;
  for (index = 0; index < model.slot_count; index++) {
    slot_t *slot = model.slots[index];
    if (!slot->enabled || slot->dropped == 1) {
      if (error_class == (int)PCS_CLASS_OVERRUN && slot->enabled && slot->dropped == 1 && !slot->dead) total++;
      continue;
    }
    if (error_class == (int)PCS_CLASS_BANK_CE) total += slot->reports_bank_ce;
    if (error_class == (int)PCS_CLASS_BANK_UE) total += slot->reports_bank_ue;
    if (error_class == (int)PCS_CLASS_REF_CE) total += slot->reports_ref_ce;
    if (error_class == (int)PCS_CLASS_REF_UE) total += slot->reports_ref_ue;
  }
  if (error_class == (int)PCS_CLASS_REF_CE) total += model.apb_ref_ce;
  if (error_class == (int)PCS_CLASS_REF_UE) total += model.apb_ref_ue;
  if (error_class >= 0 && error_class < (int)PCS_ERR_CLASSES) total += model.extra_class_count[error_class];
  return total;
}

long long pcs_model_max_beat_gap(void) { return 0; }

/* readout stream */

static int ref_candidate_match(int addr, long long from, long long to, unsigned bins_lo, unsigned bins_hi,
                               unsigned state, secded_result_t *matched) {
  uint64_t candidates[16];
  int count = 0;
  int index;
  size_t change;
  uint64_t flip;
  uint64_t bins = (uint64_t)bins_lo | ((uint64_t)bins_hi << 32);

  candidates[count++] = ref_at(addr, from);
  /* changes are kept in cycle order, so the scan starts at the first one after from */
  change = model.ref_change_count;
  while (change > 0 && model.ref_changes[change - 1].cycle > from) {
    change--;
  }
  for (; change < model.ref_change_count && count < 16; change++) {
    if (model.ref_changes[change].addr == addr && model.ref_changes[change].cycle > from &&
        model.ref_changes[change].cycle <= to) {
      candidates[count++] = model.ref_changes[change].after;
    }
  }
  flip = ref_read_delivered(addr, 0);
  for (index = 0; index < count; index++) {
    secded_result_t decoded = secded_decode(candidates[index] ^ flip, (unsigned)addr);
    if (index == 0) {
      *matched = decoded;
    }
    if (decoded.data == bins && decoded.state == state) {
      *matched = decoded;
      return 1;
    }
  }
  return 0;
}

/* a read through the alias reaches the partner's cell, which holds its word or, under the
   transparent test, the word XOR a test pattern */
static int ref_alias_match(int addr, long long from, long long to, unsigned bins_lo, unsigned bins_hi,
                           unsigned state, secded_result_t *matched) {
  uint64_t bins = (uint64_t)bins_lo | ((uint64_t)bins_hi << 32);
  int partner = ref_cell(addr);
  uint64_t words[16];
  int count = 0;
  int index;
  int background;
  int inverse;
  size_t change;
  words[count++] = ref_at(partner, from);
  for (change = 0; change < model.ref_change_count && count < 16; change++) {
    if (model.ref_changes[change].addr == partner && model.ref_changes[change].cycle > from &&
        model.ref_changes[change].cycle <= to) {
      words[count++] = model.ref_changes[change].after;
    }
  }
  *matched = secded_decode(words[0], (unsigned)addr);
  for (index = 0; index < count; index++) {
    for (background = 0; background < (int)PCS_TTE_CTRL_BG_MASK_WIDTH; background++) {
      for (inverse = 0; inverse < 2; inverse++) {
        uint64_t pattern = (uint64_t)pcs_model_tte_pattern(background, inverse);
        secded_result_t decoded = secded_decode(words[index] ^ pattern, (unsigned)addr);
        if (decoded.data == bins && decoded.state == state) {
          *matched = decoded;
          return 1;
        }
      }
    }
  }
  return 0;
}

/* reference bins of packets: beats checked, wrong, and wrong in the way a transparent test state
   reads */
static long long ref_beats_checked;
static long long ref_beats_wrong;
static long long ref_beats_inverted;

static int test_state_match(uint64_t word, int addr, uint64_t bins) {
  int background;
  int inverse;
  for (background = 0; background < (int)PCS_TTE_CTRL_BG_MASK_WIDTH; background++) {
    for (inverse = 0; inverse < 2; inverse++) {
      uint64_t state = word ^ (uint64_t)pcs_model_tte_pattern(background, inverse);
      if ((background != 0 || inverse) &&
          (secded_decode(state, (unsigned)addr).data == bins || (state & SECDED_DATA_MASK) == bins)) {
        return 1;
      }
    }
  }
  return 0;
}

static int ref_inverted_match(int addr, long long from, long long to, unsigned bins_lo, unsigned bins_hi) {
  uint64_t bins = (uint64_t)bins_lo | ((uint64_t)bins_hi << 32);
  size_t change;
  if (test_state_match(ref_at(addr, from), addr, bins)) {
    return 1;
  }
  for (change = 0; change < model.ref_change_count; change++) {
    if (model.ref_changes[change].addr == addr && model.ref_changes[change].cycle > from &&
        model.ref_changes[change].cycle <= to && test_state_match(model.ref_changes[change].after, addr, bins)) {
      return 1;
    }
  }
  return 0;
}

long long pcs_model_ref_beat_stat(int which) {
  switch (which) {
    case 0: return ref_beats_checked;
    case 1: return ref_beats_wrong;
    case 2: return ref_beats_inverted;
    default: return -1;
  }
}

/* the decoded values that a read of a reference word may return between two cycles, with a read
   injection applied */
static int ref_candidates(int addr, long long from, long long to, secded_result_t *decoded, int limit) {
  uint64_t words[16];
  int count = 0;
  int index;
  size_t change;
  uint64_t flip;
  words[count++] = ref_at(addr, from);
  change = model.ref_change_count;
  while (change > 0 && model.ref_changes[change - 1].cycle > from) {
    change--;
  }
  for (; change < model.ref_change_count && count < 16 && count < limit; change++) {
    if (model.ref_changes[change].addr == addr && model.ref_changes[change].cycle <= to) {
      words[count++] = model.ref_changes[change].after;
    }
  }
  flip = ref_read_delivered(addr, 0);
  for (index = 0; index < count; index++) {
    decoded[index] = secded_decode(words[index] ^ flip, (unsigned)addr);
  }
  return count;
}

/* a beat of the fine region: each fine bin carries the coarse reference bin that holds its start, from one
   or two reference words, and the beat's state is the highest state of the words read */
static void fine_beat_check(slot_t *slot, unsigned word, uint64_t ref_bins, unsigned ref_state, long long cycle) {
  unsigned length = slot->words * 4u;
  int source[4];
  int addr[2];
  int reads = 0;
  int lane;
  int read;
  secded_result_t candidates[2][16];
  int counts[2] = {1, 1};
  int pick[2] = {0, 0};
  int first;
  int second;
  int found = 0;
  int aliased = 0;
  uint64_t expected = 0;
  unsigned expected_state = PCS_STATE_CLEAN;

  for (lane = 0; lane < 4; lane++) {
    source[lane] = map_ref_source(slot->map, length, 4u * word + (unsigned)lane);
    if (source[lane] >= 0) {
      int ref_addr = slot->channel * REF_WORDS_PER_CHANNEL + (source[lane] >> 2);
      if (reads == 0 || addr[reads - 1] != ref_addr) {
        if (reads == 2) {
          pcs_model_fail("channel %d seq %u word %u: fine bins over more than two reference words", slot->channel,
                         slot->seq, word);
          return;
        }
        addr[reads++] = ref_addr;
      }
    }
  }
  model.fine_beats++;
  model.two_read_beats += reads == 2;
  model.no_read_beats += reads == 0;
  for (read = 0; read < reads; read++) {
    counts[read] = ref_candidates(addr[read], slot->end, cycle, candidates[read], 16);
    aliased |= ref_aliased(addr[read]);
  }

  /* one candidate of each word read must give the beat */
  for (first = 0; first < counts[0] && !found; first++) {
    for (second = 0; second < counts[1] && !found; second++) {
      uint64_t bins = 0;
      unsigned state = PCS_STATE_CLEAN;
      pick[0] = first;
      pick[1] = second;
      for (read = 0; read < reads; read++) {
        unsigned read_state = ref_aliased(addr[read]) ? PCS_STATE_UNCORRECTABLE : candidates[read][pick[read]].state;
        state = read_state > state ? read_state : state;
      }
      for (lane = 0; lane < 4; lane++) {
        if (source[lane] >= 0) {
          int which = reads == 2 && addr[1] == slot->channel * REF_WORDS_PER_CHANNEL + (source[lane] >> 2);
          uint64_t value = (candidates[which][pick[which]].data >> (12 * (source[lane] & 3))) & 0xFFFu;
          if (ref_aliased(addr[which])) {
            value = (ref_bins >> (12 * lane)) & 0xFFFu;
          }
          bins |= value << (12 * lane);
        }
      }
      if (first == 0 && second == 0) {
        expected = bins;
        expected_state = state;
      }
      found = bins == ref_bins && (aliased ? state <= ref_state : state == ref_state);
    }
  }
  if (!found) {
    pick[0] = 0;
    pick[1] = 0;
    ref_beats_wrong++;
    pcs_model_fail("%lld: channel %d seq %u word %u (fine): reference %012llx state %u, expected %012llx state %u "
                   "from %d reference word%s",
                   cycle, slot->channel, slot->seq, word, (unsigned long long)ref_bins, ref_state,
                   (unsigned long long)expected, expected_state, reads, reads == 1 ? "" : "s");
  }

  /* every word read is decoded and logged; a read through a decoder fault is expected by the test */
  for (read = 0; read < reads; read++) {
    const secded_result_t *decoded = &candidates[read][pick[read]];
    if (ref_aliased(addr[read])) {
      model.invalid = 1;
    } else if (decoded->state == PCS_STATE_CORRECTED) {
      slot->reports_ref_ce++;
      add_report(PCS_CLASS_REF_CE, (int)PCS_MEMORY_REF, addr[read], (int)decoded->syndrome, slot);
    } else if (decoded->state >= PCS_STATE_UNCORRECTABLE) {
      slot->reports_ref_ue++;
      add_report(PCS_CLASS_REF_UE, (int)PCS_MEMORY_REF, addr[read], (int)decoded->syndrome, slot);
      model.invalid = 1;
    }
  }
}

int pcs_model_beat(int tid, long long tuser, int tlast, int data0, int data1, int data2, int data3,
                   long long cycle) {
  slot_t *slot;
  unsigned d0 = (unsigned)data0, d1 = (unsigned)data1, d2 = (unsigned)data2, d3 = (unsigned)data3;
  uint64_t bins = (uint64_t)d0 | ((uint64_t)(d1 & 0xFFFFu) << 32);
  unsigned ref_lo = (d1 >> 16) | (d2 << 16);
  unsigned ref_hi = d2 >> 16;
  unsigned hist_state = d3 & 3u;
  unsigned ref_state = (d3 >> 2) & 3u;
  unsigned word = (d3 >> 4) & 0x3FFu;
  unsigned zero = d3 >> 14;
  unsigned seq = (unsigned)tuser & SEQ_MASK;
  unsigned invalid = (unsigned)(tuser >> 16) & 1u;
  unsigned user_map = (unsigned)(tuser >> TUSER_MAP_SHIFT) & ((1u << (TUSER_WIDTH - TUSER_MAP_SHIFT)) - 1u);
  unsigned expected_word;
  int errors_before = error_count;
  secded_result_t hist = {0, 0, 0};
  secded_result_t ref = {0, 0, 0};
  int ref_addr;

  int suspect;

  leave_reset(cycle);
  power_advance(cycle);
  model.beats++;
  if (model.packet == NULL) {
    size_t index;
    for (index = model.queue_head; index < model.queue_count; index++) {
      if (model.queue[index]->channel == tid && model.queue[index]->seq == seq) {
        break;
      }
    }
    if (index == model.queue_count) {
      pcs_model_fail("%lld: packet for channel %d sequence %u that no ended slot expects", cycle, tid, seq);
      return 1;
    }
    while (model.queue_head < index) {
      slot_t *skipped = model.queue[model.queue_head++];
      if (skipped->dropped != 1) {
        mark_dropped(skipped, "a later packet arrived first");
      }
    }
    model.packet = model.queue[model.queue_head++];
    if (model.packet->dropped == 1) {
      pcs_model_fail("%lld: packet for channel %d sequence %u, a slot without accumulate bank", cycle, tid,
                     seq);
    }
    model.packet->dropped = 0;
    model.beat = 0;
    model.invalid = 0;
  }
  slot = model.packet;
  expected_word = model.beat;
  /* a bank whose power was lost in service holds nothing to compare */
  suspect = power_packet_suspect(slot, cycle);

  if (tid != slot->channel || seq != slot->seq) {
    pcs_model_fail("%lld: beat %u of channel %d sequence %u shows tid %d sequence %u", cycle, expected_word,
                   slot->channel, slot->seq, tid, seq);
  }
  if (word != expected_word) {
    pcs_model_fail("%lld: channel %d seq %u beat %u carries word index %u", cycle, slot->channel, slot->seq,
                   expected_word, word);
  }
  if (zero != 0) {
    pcs_model_fail("%lld: channel %d seq %u word %u: bits 127:110 are 0x%x", cycle, slot->channel, slot->seq,
                   expected_word, zero);
  }
  if (user_map != map_user(slot->map) || (tuser >> TUSER_WIDTH) != 0) {
    pcs_model_fail("%lld: channel %d seq %u word %u: tuser 0x%010llx carries map 0x%05x, expected 0x%05x (register "
                   "0x%08x)",
                   cycle, slot->channel, slot->seq, expected_word, (unsigned long long)tuser, user_map,
                   map_user(slot->map), slot->map);
  }

  if (slot->image != NULL && expected_word < BANK_WORDS && suspect == 0) {
    hist = secded_decode(hist_read(slot, (int)expected_word), 0);
    if (hist.data != bins || hist.state != hist_state) {
      pcs_model_fail("%lld: channel %d seq %u word %u: bins %012llx state %u, expected %012llx state %u",
                     cycle, slot->channel, slot->seq, expected_word, (unsigned long long)bins, hist_state,
                     (unsigned long long)hist.data, hist.state);
    }
    if (hist.state == PCS_STATE_CORRECTED) {
      slot->reports_bank_ce++;
      add_report(PCS_CLASS_BANK_CE, -2, (int)expected_word, (int)hist.syndrome, slot);
    } else if (hist.state == PCS_STATE_UNCORRECTABLE) {
      slot->reports_bank_ue++;
      add_report(PCS_CLASS_BANK_UE, -2, (int)expected_word, (int)hist.syndrome, slot);
    }
    model.invalid |= hist.state >= PCS_STATE_UNCORRECTABLE;
  }

  ref_addr = slot->channel * REF_WORDS_PER_CHANNEL + (int)expected_word;
  ref_beats_checked++;
  if (expected_word < slot->words && map_in_fine(slot->map, slot->words * 4u, 4u * expected_word)) {
    fine_beat_check(slot, expected_word, (uint64_t)ref_lo | ((uint64_t)ref_hi << 32), ref_state, cycle);
  } else if (ref_aliased(ref_addr)) {
    /* every read through a one-bit decoder fault decodes uncorrectable; the testbench expects
       the report of each read of the address at the memory */
    if (!ref_alias_match(ref_addr, slot->end, cycle, ref_lo, ref_hi, ref_state, &ref)) {
      ref_beats_wrong++;
      pcs_model_fail("%lld: channel %d seq %u word %u: reference %04x%08x state %u through the decoder fault onto word %d, neither its word nor a test state",
                     cycle, slot->channel, slot->seq, expected_word, ref_hi, ref_lo, ref_state,
                     ref_cell(ref_addr));
    }
    if (ref_state != PCS_STATE_UNCORRECTABLE) {
      pcs_model_fail("%lld: channel %d seq %u word %u: read through the decoder fault onto word %d has state %u, not uncorrectable",
                     cycle, slot->channel, slot->seq, expected_word, ref_cell(ref_addr), ref_state);
    }
    model.invalid = 1;
  } else if (!ref_candidate_match(ref_addr, slot->end, cycle, ref_lo, ref_hi, ref_state, &ref)) {
    ref_beats_wrong++;
    ref_beats_inverted += ref_inverted_match(ref_addr, slot->end, cycle, ref_lo, ref_hi);
    pcs_model_fail("%lld: channel %d seq %u word %u: reference %04x%08x state %u, expected %012llx state %u",
                   cycle, slot->channel, slot->seq, expected_word, ref_hi, ref_lo, ref_state,
                   (unsigned long long)ref.data, ref.state);
  }
  /* reference words are never poisoned by the design, so a poisoned one is an uncorrectable report */
  if (ref_aliased(ref_addr) || map_in_fine(slot->map, slot->words * 4u, 4u * expected_word)) {
  } else if (ref.state == PCS_STATE_CORRECTED) {
    slot->reports_ref_ce++;
    add_report(PCS_CLASS_REF_CE, (int)PCS_MEMORY_REF, ref_addr, (int)ref.syndrome, slot);
  } else if (ref.state >= PCS_STATE_UNCORRECTABLE) {
    slot->reports_ref_ue++;
    add_report(PCS_CLASS_REF_UE, (int)PCS_MEMORY_REF, ref_addr, (int)ref.syndrome, slot);
  }
  model.invalid |= !ref_aliased(ref_addr) && !map_in_fine(slot->map, slot->words * 4u, 4u * expected_word) &&
                   ref.state >= PCS_STATE_UNCORRECTABLE;

  if ((unsigned)tlast != (expected_word + 1 == slot->words)) {
    pcs_model_fail("%lld: channel %d seq %u word %u of %u: tlast %d", cycle, slot->channel, slot->seq,
                   expected_word, slot->words, tlast);
  }
  if (expected_word + 1 == slot->words && suspect == 1) {
    model.invalid = 1;
  }
  if (expected_word + 1 == slot->words && suspect == 2 && !model.invalid) {
  } else if (invalid != ((expected_word + 1 == slot->words) ? (unsigned)model.invalid : 0u)) {
    pcs_model_fail("%lld: channel %d seq %u word %u: invalid flag %u, expected %u", cycle, slot->channel,
                   slot->seq, expected_word, invalid,
                   (expected_word + 1 == slot->words) ? (unsigned)model.invalid : 0u);
  }

  model.beat++;
  if (tlast || model.beat >= slot->words) {
    if (model.beat != slot->words) {
      pcs_model_fail("%lld: channel %d seq %u ended after %u of %u beats", cycle, slot->channel, slot->seq,
                     model.beat, slot->words);
    }
    if (slot->write_flip_word >= 0) {
      pcs_model_fail("channel %d seq %u: write injection on word %d was never used", slot->channel, slot->seq,
                     slot->write_flip_word);
    }
    if (slot->observed == 0) {
      pcs_model_fail("channel %d seq %u: packet for a slot seen without accumulate bank", slot->channel,
                     slot->seq);
    }
    slot->done = cycle;
    free_image(slot);
    model.packet = NULL;
    if (model.verbose > 0) {
      printf("model: %lld packet ch %d seq %u checked\n", cycle, slot->channel, slot->seq);
    }
  }
  return error_count != errors_before;
}

/* registers */

enum {
  REG_NONE,
  REG_ID,
  REG_BUILD,
  REG_STATUS,
  REG_TEST_CTRL,
  REG_COMMIT,
  REG_COMMIT_PENDING,
  REG_SCRUB_INTERVAL,
  REG_MARCH_CTRL,
  REG_TTE_CTRL,
  REG_ACTIVE_TEST_CTRL,
  REG_ACTIVE_MARCH_CTRL,
  REG_CH_CFG,
  REG_MARCH_ELEM,
  REG_TTE_ELEM,
  REG_REF_ADDR,
  REG_REF_WDATA0,
  REG_REF_WDATA1,
  REG_REF_CMD,
  REG_REF_RDATA0,
  REG_REF_RDATA1,
  REG_REF_RSTATUS,
  REG_BANK_STATE,
  REG_ROT_STATUS,
  REG_CH_COUNTER,
  REG_CH_STATE,
  REG_ALARM_STATUS,
  REG_ALARM_ENABLE,
  REG_IRQ_STATUS,
  REG_IRQ_ENABLE,
  REG_FAULT_FORCE,
  REG_FIFO_STATUS,
  REG_FIFO_LOST,
  REG_FIFO_HEAD,
  REG_FIFO_POP,
  REG_COUNT_CLEAR,
  REG_ERR_COUNT,
  REG_ERR_THRESH,
  REG_FI_BANK_SEL,
  REG_FI_BANK_MASK0,
  REG_FI_BANK_MASK1,
  REG_FI_BANK_ARM,
  REG_FI_REF_SEL,
  REG_FI_REF_MASK0,
  REG_FI_REF_MASK1,
  REG_FI_REF_ARM,
  REG_CAM_ENTRY,
  REG_CAM_STATUS,
  REG_TTE_STATUS,
  REG_SCRUB_STATUS,
  REG_BOOT_STATUS,
  REG_BOOT_FUSE,
  REG_BOOT_REPAIR,
  REG_BOOT_CYCLES,
  REG_BOOT_RETIRED0,
  REG_BOOT_RETIRED1,
  REG_ROW_MAP,
  REG_PWR_CTRL,
  REG_PWR_PACE,
  REG_PWR_TIMEOUT,
  REG_ACTIVE_PWR_CTRL,
  REG_PACE_STATUS,
  REG_PACE_SLOT,
  REG_PWR_GATINGS,
  REG_PWR_WAKES,
  REG_PWR_WAKE_FAILS,
  REG_PWR_ERRORS,
  REG_BANK_POWER,
  REG_CH_BIN_MAP,
  REG_CH_ACTIVE_MAP,
  REG_WRAP_RW,
  REG_WRAP_RO
};

void pcs_model_wrap_hooks(const model_wrap_hooks_t *hooks) {
  if (hooks != NULL) {
    wrap_hooks = *hooks;
  } else {
    memset(&wrap_hooks, 0, sizeof(wrap_hooks));
  }
}

enum { ACCESS_RO, ACCESS_RW, ACCESS_WO, ACCESS_W1C };

static int decode_register(unsigned addr, unsigned *index) {
  unsigned banks = 2u * (unsigned)model.channels + (unsigned)model.spares;
  *index = 0;
  switch (addr) {
    case PCS_ID_OFFSET: return REG_ID;
    case PCS_BUILD_OFFSET: return REG_BUILD;
    case PCS_STATUS_OFFSET: return REG_STATUS;
    case PCS_TEST_CTRL_OFFSET: return REG_TEST_CTRL;
    case PCS_COMMIT_OFFSET: return REG_COMMIT;
    case PCS_COMMIT_PENDING_OFFSET: return REG_COMMIT_PENDING;
    case PCS_SCRUB_INTERVAL_OFFSET: return REG_SCRUB_INTERVAL;
    case PCS_MARCH_CTRL_OFFSET: return REG_MARCH_CTRL;
    case PCS_TTE_CTRL_OFFSET: return REG_TTE_CTRL;
    case PCS_ACTIVE_TEST_CTRL_OFFSET: return REG_ACTIVE_TEST_CTRL;
    case PCS_ACTIVE_MARCH_CTRL_OFFSET: return REG_ACTIVE_MARCH_CTRL;
    case PCS_REF_ADDR_OFFSET: return REG_REF_ADDR;
    case PCS_REF_WDATA0_OFFSET: return REG_REF_WDATA0;
    case PCS_REF_WDATA1_OFFSET: return REG_REF_WDATA1;
    case PCS_REF_CMD_OFFSET: return REG_REF_CMD;
    case PCS_REF_RDATA0_OFFSET: return REG_REF_RDATA0;
    case PCS_REF_RDATA1_OFFSET: return REG_REF_RDATA1;
    case PCS_REF_RSTATUS_OFFSET: return REG_REF_RSTATUS;
    case PCS_ROT_STATUS_OFFSET: return REG_ROT_STATUS;
    case PCS_ALARM_STATUS_OFFSET: return REG_ALARM_STATUS;
    case PCS_ALARM_ENABLE_OFFSET: return REG_ALARM_ENABLE;
    case PCS_IRQ_STATUS_OFFSET: return REG_IRQ_STATUS;
    case PCS_IRQ_ENABLE_OFFSET: return REG_IRQ_ENABLE;
    case PCS_FAULT_FORCE_OFFSET: return REG_FAULT_FORCE;
    case PCS_FIFO_STATUS_OFFSET: return REG_FIFO_STATUS;
    case PCS_FIFO_LOST_OFFSET: return REG_FIFO_LOST;
    case PCS_FIFO_HEAD_OFFSET: return REG_FIFO_HEAD;
    case PCS_FIFO_POP_OFFSET: return REG_FIFO_POP;
    case PCS_COUNT_CLEAR_OFFSET: return REG_COUNT_CLEAR;
    case PCS_FI_BANK_SEL_OFFSET: return REG_FI_BANK_SEL;
    case PCS_FI_BANK_MASK0_OFFSET: return REG_FI_BANK_MASK0;
    case PCS_FI_BANK_MASK1_OFFSET: return REG_FI_BANK_MASK1;
    case PCS_FI_BANK_ARM_OFFSET: return REG_FI_BANK_ARM;
    case PCS_FI_REF_SEL_OFFSET: return REG_FI_REF_SEL;
    case PCS_FI_REF_MASK0_OFFSET: return REG_FI_REF_MASK0;
    case PCS_FI_REF_MASK1_OFFSET: return REG_FI_REF_MASK1;
    case PCS_FI_REF_ARM_OFFSET: return REG_FI_REF_ARM;
    case PCS_CAM_STATUS_OFFSET: return REG_CAM_STATUS;
    case PCS_TTE_STATUS_OFFSET: return REG_TTE_STATUS;
    case PCS_SCRUB_STATUS_OFFSET: return REG_SCRUB_STATUS;
    case PCS_BOOT_STATUS_OFFSET: return REG_BOOT_STATUS;
    case PCS_BOOT_FUSE_OFFSET: return REG_BOOT_FUSE;
    case PCS_BOOT_REPAIR_OFFSET: return REG_BOOT_REPAIR;
    case PCS_BOOT_CYCLES_OFFSET: return REG_BOOT_CYCLES;
    case PCS_BOOT_RETIRED0_OFFSET: return REG_BOOT_RETIRED0;
    case PCS_BOOT_RETIRED1_OFFSET: return REG_BOOT_RETIRED1;
    case PCS_PWR_CTRL_OFFSET: return REG_PWR_CTRL;
    case PCS_PWR_PACE_OFFSET: return REG_PWR_PACE;
    case PCS_PWR_TIMEOUT_OFFSET: return REG_PWR_TIMEOUT;
    case PCS_ACTIVE_PWR_CTRL_OFFSET: return REG_ACTIVE_PWR_CTRL;
    case PCS_PACE_STATUS_OFFSET: return REG_PACE_STATUS;
    case PCS_PACE_SLOT_OFFSET: return REG_PACE_SLOT;
    case PCS_PWR_GATINGS_OFFSET: return REG_PWR_GATINGS;
    case PCS_PWR_WAKES_OFFSET: return REG_PWR_WAKES;
    case PCS_PWR_WAKE_FAILS_OFFSET: return REG_PWR_WAKE_FAILS;
    case PCS_PWR_ERRORS_OFFSET: return REG_PWR_ERRORS;
    default: break;
  }
  if (addr >= PCS_BANK_POWER_BASE && addr < PCS_BANK_POWER_BASE + PCS_BANK_POWER_STRIDE * banks) {
    *index = (addr - PCS_BANK_POWER_BASE) / PCS_BANK_POWER_STRIDE;
    return REG_BANK_POWER;
  }
  if (addr >= PCS_ROW_MAP_BASE && addr < PCS_ROW_MAP_BASE + PCS_ROW_MAP_STRIDE * ((banks + 1u) / 2u)) {
    *index = (addr - PCS_ROW_MAP_BASE) / PCS_ROW_MAP_STRIDE;
    return REG_ROW_MAP;
  }
  if (addr >= MAP_BIN_BASE && addr < MAP_BIN_BASE + MAP_STRIDE * (unsigned)model.channels) {
    *index = (addr - MAP_BIN_BASE) / MAP_STRIDE;
    return REG_CH_BIN_MAP;
  }
  if (addr >= MAP_ACTIVE_BASE && addr < MAP_ACTIVE_BASE + MAP_STRIDE * (unsigned)model.channels) {
    *index = (addr - MAP_ACTIVE_BASE) / MAP_STRIDE;
    return REG_CH_ACTIVE_MAP;
  }
  if (addr >= PCS_CH_CFG_BASE && addr < PCS_CH_CFG_BASE + PCS_CH_CFG_STRIDE * (unsigned)model.channels) {
    *index = (addr - PCS_CH_CFG_BASE) / PCS_CH_CFG_STRIDE;
    return REG_CH_CFG;
  }
  if (addr >= PCS_MARCH_ELEM_BASE && addr < PCS_MARCH_ELEM_BASE + PCS_MARCH_ELEM_STRIDE * PCS_ELEMENTS) {
    *index = (addr - PCS_MARCH_ELEM_BASE) / PCS_MARCH_ELEM_STRIDE;
    return REG_MARCH_ELEM;
  }
  if (addr >= PCS_TTE_ELEM_BASE && addr < PCS_TTE_ELEM_BASE + PCS_TTE_ELEM_STRIDE * PCS_ELEMENTS) {
    *index = (addr - PCS_TTE_ELEM_BASE) / PCS_TTE_ELEM_STRIDE;
    return REG_TTE_ELEM;
  }
  if (addr >= PCS_BANK_STATE_BASE && addr < PCS_BANK_STATE_BASE + PCS_BANK_STATE_STRIDE * banks) {
    *index = (addr - PCS_BANK_STATE_BASE) / PCS_BANK_STATE_STRIDE;
    return REG_BANK_STATE;
  }
  if (addr >= PCS_CH_COUNTERS_BASE &&
      addr < PCS_CH_COUNTERS_BASE + PCS_CH_COUNTERS_STRIDE * (unsigned)model.channels) {
    *index = (addr - PCS_CH_COUNTERS_BASE) / PCS_CH_COUNTERS_STRIDE;
    return (addr - PCS_CH_COUNTERS_BASE) % PCS_CH_COUNTERS_STRIDE == PCS_CH_STATE_BASE - PCS_CH_COUNTERS_BASE
               ? REG_CH_STATE
               : REG_CH_COUNTER;
  }
  if (addr >= PCS_ERR_COUNT_BASE && addr < PCS_ERR_COUNT_BASE + PCS_ERR_COUNT_STRIDE * PCS_ERR_CLASSES) {
    *index = (addr - PCS_ERR_COUNT_BASE) / PCS_ERR_COUNT_STRIDE;
    return REG_ERR_COUNT;
  }
  if (addr >= PCS_ERR_THRESH_BASE && addr < PCS_ERR_THRESH_BASE + PCS_ERR_THRESH_STRIDE * PCS_ERR_CLASSES) {
    *index = (addr - PCS_ERR_THRESH_BASE) / PCS_ERR_THRESH_STRIDE;
    return REG_ERR_THRESH;
  }
  if (addr >= PCS_CAM_ENTRY_BASE && addr < PCS_CAM_ENTRY_BASE + PCS_CAM_ENTRY_STRIDE * PCS_CAM_ENTRIES) {
    *index = (addr - PCS_CAM_ENTRY_BASE) / PCS_CAM_ENTRY_STRIDE;
    return REG_CAM_ENTRY;
  }
  if (wrap_hooks.decode != NULL) {
    int kind = wrap_hooks.decode(addr);
    if (kind != 0) {
      return kind == 1 ? REG_WRAP_RW : REG_WRAP_RO;
    }
  }
  return REG_NONE;
}

static int register_access(int reg) {
  switch (reg) {
    case REG_COMMIT:
    case REG_REF_CMD:
    case REG_FIFO_POP:
    case REG_COUNT_CLEAR:
      return ACCESS_WO;
    case REG_ALARM_STATUS:
    case REG_IRQ_STATUS:
      return ACCESS_W1C;
    case REG_TEST_CTRL:
    case REG_SCRUB_INTERVAL:
    case REG_MARCH_CTRL:
    case REG_TTE_CTRL:
    case REG_CH_CFG:
    case REG_CH_BIN_MAP:
    case REG_MARCH_ELEM:
    case REG_TTE_ELEM:
    case REG_PWR_CTRL:
    case REG_PWR_PACE:
    case REG_PWR_TIMEOUT:
    case REG_REF_ADDR:
    case REG_REF_WDATA0:
    case REG_REF_WDATA1:
    case REG_ALARM_ENABLE:
    case REG_IRQ_ENABLE:
    case REG_FAULT_FORCE:
    case REG_ERR_THRESH:
    case REG_FI_BANK_SEL:
    case REG_FI_BANK_MASK0:
    case REG_FI_BANK_MASK1:
    case REG_FI_BANK_ARM:
    case REG_FI_REF_SEL:
    case REG_FI_REF_MASK0:
    case REG_FI_REF_MASK1:
    case REG_FI_REF_ARM:
    case REG_WRAP_RW:
      return ACCESS_RW;
    default:
      return ACCESS_RO;
  }
}

static unsigned register_mask(int reg) {
  switch (reg) {
    case REG_TEST_CTRL: return 0x7u;
    case REG_SCRUB_INTERVAL: return 0xFFFFFFu;
    case REG_MARCH_CTRL: return 0x7F0Fu;
    case REG_TTE_CTRL: return 0x7F0Fu;
    case REG_CH_CFG: return 0x7u;
    case REG_CH_BIN_MAP: return MAP_MASK;
    case REG_PWR_CTRL:
      return (1u << PCS_PWR_CTRL_GATE_SPARES_SHIFT) | (1u << PCS_PWR_CTRL_GATE_RETIRED_SHIFT);
    case REG_PWR_PACE: return (1u << PCS_PWR_PACE_WIDTH) - 1u;
    case REG_PWR_TIMEOUT: return (1u << PCS_PWR_TIMEOUT_WIDTH) - 1u;
    case REG_REF_ADDR: return 0x3FFFu;
    case REG_REF_WDATA1: return 0xFFFFu;
    case REG_ALARM_ENABLE: return (1u << PCS_ALARM_BITS) - 1u;
    case REG_IRQ_ENABLE: return 0x1Fu;
    case REG_FAULT_FORCE: return 0x1u;
    case REG_ERR_THRESH: return 0xFFFFu;
    case REG_FI_BANK_SEL: return 0x03FF003Fu;
    case REG_FI_BANK_MASK1: return 0x7FFFFFu;
    case REG_FI_REF_SEL: return 0x3FFFu;
    case REG_FI_REF_MASK1: return 0x7FFFFFu;
    case REG_FI_BANK_ARM: return 0x3u;
    case REG_FI_REF_ARM: return 0x3u;
    default: return 0xFFFFFFFFu;
  }
}

/* bits of an element that a read must return */
static unsigned element_read_mask(unsigned element) {
  unsigned count;
  if ((element >> PCS_ELEM_PAUSE_SHIFT) & 1u) {
    return 0xFFFFFFFFu;
  }
  count = field(element, PCS_ELEM_OP_COUNT_SHIFT, PCS_ELEM_OP_COUNT_WIDTH);
  if (count > PCS_ELEM_MAX_OPS) {
    count = PCS_ELEM_MAX_OPS;
  }
  return 0x7Fu | (((1u << (2u * count)) - 1u) << PCS_ELEM_OP_WRITE_SHIFT0);
}

static unsigned *register_store(int reg, unsigned index, unsigned addr) {
  switch (reg) {
    case REG_TEST_CTRL: return &model.test_ctrl;
    case REG_SCRUB_INTERVAL: return &model.scrub_interval;
    case REG_MARCH_CTRL: return &model.march_ctrl;
    case REG_TTE_CTRL: return &model.tte_ctrl;
    case REG_CH_CFG: return &model.channel[index].shadow_cfg;
    case REG_CH_BIN_MAP: return &model.channel[index].bin_map;
    case REG_MARCH_ELEM: return &model.march_elem[index];
    case REG_TTE_ELEM: return &model.tte_elem[index];
    case REG_PWR_CTRL: return &model.pwr_ctrl;
    case REG_PWR_PACE: return &model.pwr_pace;
    case REG_PWR_TIMEOUT: return &model.pwr_timeout;
    case REG_REF_ADDR: return &model.ref_addr;
    case REG_REF_WDATA0: return &model.ref_wdata0;
    case REG_REF_WDATA1: return &model.ref_wdata1;
    case REG_WRAP_RW: return wrap_hooks.store(addr);
    default: return &model.rw[(addr & 0xFFFu) / 4u];
  }
}

static unsigned strobe_mask(int strb) {
  unsigned mask = 0;
  int lane;
  for (lane = 0; lane < 4; lane++) {
    if ((strb >> lane) & 1) {
      mask |= 0xFFu << (8 * lane);
    }
  }
  return mask;
}

/* 1: the reference clear certainly finished, 0: certainly not, -1: either */
static int ref_clear_finished(long long cycle) {
  long long earliest = model.release + (long long)ref_words() - TIMING_SLACK;
  long long latest = model.release + (long long)ref_words() + INIT_MARGIN + TIMING_SLACK;
  if (cycle < earliest) return 0;
  if (cycle > latest) return 1;
  return -1;
}

/* boot done, from the boot_done_o rise that the testbench reports when it tracks boot, and from
   the reference clear otherwise: 1 certainly, 0 certainly not, -1 either. A slot start within
   BOOT_WINDOW cycles of the rise may or may not be taken. Until the rise is reported boot is taken
   as running, and a slot start that turns out to lie in the window is flagged with the report */
static int init_finished(long long cycle) {
  if (!boot_tracking) return ref_clear_finished(cycle);
  if (model.boot_done < 0) return 0;
  if (cycle < model.boot_done - BOOT_WINDOW) return 0;
  if (cycle > model.boot_done + BOOT_WINDOW) return 1;
  return -1;
}

void pcs_model_track_boot(int enable) { boot_tracking = enable; }

void pcs_model_boot_done(long long cycle) {
  if (model.boot_done >= 0) return;
  model.boot_done = cycle;
  power_boot_done(cycle);
  if (model.last_ignored >= cycle - BOOT_WINDOW) {
    pcs_model_fail("testbench drove a slot start at %lld, too close to the boot_done_o rise at %lld",
                   model.last_ignored, cycle);
  }
}

/* without the boot test, boot ends at most 32 cycles after the later of the reference clear and
   the fuse load */
static long long boot_bound(void) {
  long long fuse_end = pcs_boot_fuse_end();
  return (fuse_end > (long long)ref_words() ? fuse_end : (long long)ref_words()) + INIT_MARGIN;
}

/* the boot time against the prediction, once the testbench has given the model the fuse block and
   the strap of this boot */
int pcs_model_boot_check(void) {
  int errors_before = error_count;
  long long cycles = model.boot_done - model.release;
  long long estimate;
  long long tolerance;
  if (model.boot_done < 0) {
    pcs_model_fail("boot time judged before boot_done_o rose");
    return 1;
  }
  estimate = pcs_boot_cycles_estimate((long long)ref_words());
  tolerance = pcs_boot_cycles_tolerance();
  if (cycles < (long long)ref_words()) {
    pcs_model_fail("%lld: boot_done_o rose %lld cycles after reset, before the reference clear of %u cycles ended",
                   model.boot_done, cycles, ref_words());
  }
  if (pcs_boot_value(BOOT_TEST_RUN)) {
    if (cycles < estimate - tolerance || cycles > estimate + tolerance) {
      pcs_model_fail("%lld: boot_done_o rose %lld cycles after reset, the model expects %lld +- %lld",
                     model.boot_done, cycles, estimate, tolerance);
    }
  } else if (cycles > boot_bound()) {
    pcs_model_fail("%lld: boot_done_o rose %lld cycles after reset, more than %lld without the boot test",
                   model.boot_done, cycles, boot_bound());
  }
  if (model.verbose > 0) {
    printf("model: %lld boot done after %lld cycles, expected about %lld\n", model.boot_done, cycles, estimate);
    pcs_boot_print();
  }
  return error_count != errors_before;
}

long long pcs_model_boot_cycles(void) { return model.boot_done >= 0 ? model.boot_done - model.release : -1; }

static int recent(long long change, long long cycle) { return cycle - change <= TIMING_SLACK; }

static void ref_command(unsigned command, long long cycle) {
  unsigned addr = model.ref_addr;
  unsigned cell = (unsigned)ref_cell((int)addr);
  if (command & (1u << PCS_REF_CMD_WRITE_SHIFT)) {
    uint64_t data = (uint64_t)model.ref_wdata0 | ((uint64_t)(model.ref_wdata1 & 0xFFFFu) << 32);
    uint64_t word = secded_encode(data, addr);
    if (model.ref_write_flip.armed && model.ref_write_flip.addr == (int)addr) {
      word ^= model.ref_write_flip.mask;
      model.ref_write_flip.armed = 0;
    }
    ref_set((int)cell, word, cycle);
  } else {
    uint64_t raw = ref_read_delivered((int)addr, model.ref[cell]);
    secded_result_t decoded = secded_decode(raw, addr);
    model.ref_rdata0 = (unsigned)decoded.data;
    model.ref_rdata1 = (unsigned)(decoded.data >> 32) | ((unsigned)(raw >> 48) << PCS_REF_RDATA1_CHECK_SHIFT);
    model.ref_rstatus = decoded.state | (decoded.syndrome << PCS_REF_RSTATUS_SYNDROME_SHIFT);
    if (decoded.state == PCS_STATE_CORRECTED) {
      model.apb_ref_ce++;
      add_report(PCS_CLASS_REF_CE, (int)PCS_MEMORY_REF, (int)addr, (int)decoded.syndrome, NULL);
    } else if (decoded.state >= PCS_STATE_UNCORRECTABLE) {
      model.apb_ref_ue++;
      add_report(PCS_CLASS_REF_UE, (int)PCS_MEMORY_REF, (int)addr, (int)decoded.syndrome, NULL);
    }
  }
}

static void apply_write(int reg, unsigned index, unsigned addr, unsigned value, unsigned written_bits,
                        long long cycle) {
  unsigned *store;
  int channel;
  switch (reg) {
    case REG_COMMIT: {
      unsigned mask = value & ((1u << model.channels) - 1u);
      for (channel = 0; channel < model.channels; channel++) {
        if (((mask >> channel) & 1u) && !model.channel[channel].pending) {
          model.channel[channel].pending = 1;
          model.channel[channel].pending_cycle = cycle;
          model.channel[channel].pending_changed = cycle;
        }
      }
      if (mask != 0 && !model.global_pending) {
        for (channel = 0; !((mask >> channel) & 1u); channel++) {
        }
        model.global_pending = 1;
        model.global_channel = channel;
        model.global_cycle = cycle;
        model.global_changed = cycle;
      }
      return;
    }
    case REG_REF_CMD:
      ref_command(value, cycle);
      return;
    case REG_FIFO_POP:
    case REG_COUNT_CLEAR:
    case REG_ALARM_STATUS:
    case REG_IRQ_STATUS:
      return;
    default:
      break;
  }
  store = register_store(reg, index, addr);
  if (reg == REG_WRAP_RW) {
    *store = ((*store & ~written_bits) | (value & written_bits)) & wrap_hooks.mask(addr);
    return;
  }
  if (reg == REG_CH_BIN_MAP) {
    model.channel[index].bin_map_before = *store;
    model.channel[index].bin_map_cycle = cycle;
  }
  *store = ((*store & ~written_bits) | (value & written_bits)) & register_mask(reg);
  if (reg == REG_CH_BIN_MAP) {
    *store = map_stored(*store);
  }
  if (reg == REG_FI_REF_ARM) {
    uint64_t mask = (uint64_t)model.rw[PCS_FI_REF_MASK0_OFFSET / 4] |
                    ((uint64_t)(model.rw[PCS_FI_REF_MASK1_OFFSET / 4] & 0x7FFFFFu) << 32);
    int word = (int)(model.rw[PCS_FI_REF_SEL_OFFSET / 4] & 0x3FFFu);
    if ((*store >> PCS_FI_ARM_WRITE_SHIFT) & 1u) {
      model.ref_write_flip.armed = 1;
      model.ref_write_flip.addr = word;
      model.ref_write_flip.mask = mask;
    }
    if ((*store >> PCS_FI_ARM_READ_SHIFT) & 1u) {
      model.ref_read_flip.armed = 1;
      model.ref_read_flip.addr = word;
      model.ref_read_flip.mask = mask;
    }
  }
}

static int expected_slverr(int write, int reg, unsigned index, unsigned addr, unsigned merged,
                           unsigned command, long long cycle) {
  int access = register_access(reg);
  (void)addr;
  if (reg == REG_NONE) return 1;
  if (!write) return 0;
  if (access == ACCESS_RO) return 1;
  if (reg == REG_REF_CMD) {
    int done = ref_clear_finished(cycle);
    int bad = (command & 3u) == 0 || (command & 3u) == 3 || model.ref_addr >= ref_words();
    if (bad) return 1;
    return done == 1 ? 0 : (done == 0 ? 1 : -1);
  }
  if (reg == REG_CH_CFG) {
    return field(merged, PCS_CH_CFG_LENGTH_SHIFT, PCS_CH_CFG_LENGTH_WIDTH) == PCS_LENGTH_INVALID;
  }
  if (reg == REG_MARCH_ELEM || reg == REG_TTE_ELEM) {
    unsigned count = field(merged, PCS_ELEM_OP_COUNT_SHIFT, PCS_ELEM_OP_COUNT_WIDTH);
    return !((merged >> PCS_ELEM_PAUSE_SHIFT) & 1u) && (count == 0 || count == 7);
  }
  (void)index;
  return 0;
}

/* expected read value; returns the mask of bits that are checked */
static unsigned expected_read(int reg, unsigned index, unsigned addr, long long cycle, unsigned *value) {
  unsigned banks = 2u * (unsigned)model.channels + (unsigned)model.spares;
  int channel;
  *value = 0;
  switch (reg) {
    case REG_ID:
      *value = PCS_ID_RESET;
      return 0xFFFFFFFFu;
    case REG_BUILD:
      *value = ((unsigned)model.channels << PCS_BUILD_CHANNELS_SHIFT) | (banks << PCS_BUILD_BANKS_SHIFT) |
               ((unsigned)model.spares << PCS_BUILD_SPARES_SHIFT) |
               (PCS_BUILD_VERSION << PCS_BUILD_VERSION_SHIFT);
      return 0xFFFFFFFFu;
    case REG_STATUS: {
      unsigned mask = 0;
      int done = init_finished(cycle);
      /* the rise is reported at the edge that samples it, maybe after this read */
      if (boot_tracking && model.boot_done < 0 && ref_clear_finished(cycle) != 0) done = -1;
      if (done >= 0) {
        mask |= 1u << PCS_STATUS_INIT_DONE_SHIFT;
        *value |= (unsigned)done << PCS_STATUS_INIT_DONE_SHIFT;
      }
      if (!recent(model.global_changed, cycle)) {
        mask |= 1u << PCS_STATUS_GLOBAL_PENDING_SHIFT;
        *value |= (unsigned)model.global_pending << PCS_STATUS_GLOBAL_PENDING_SHIFT;
      }
      return mask;
    }
    case REG_COMMIT_PENDING: {
      unsigned mask = 0;
      for (channel = 0; channel < model.channels; channel++) {
        if (!recent(model.channel[channel].pending_changed, cycle)) {
          mask |= 1u << channel;
          *value |= (unsigned)model.channel[channel].pending << channel;
        }
      }
      return mask | ~((1u << model.channels) - 1u);
    }
    case REG_ACTIVE_TEST_CTRL:
      *value = model.active_test_ctrl;
      return recent(model.active_changed, cycle) ? 0u : 0xFFFFFFFFu;
    case REG_ACTIVE_MARCH_CTRL:
      *value = model.active_march_ctrl;
      return recent(model.active_changed, cycle) ? 0u : 0xFFFFFFFFu;
    case REG_ACTIVE_PWR_CTRL:
      *value = power_active_ctrl();
      return recent(model.active_changed, cycle) ? 0u : 0xFFFFFFFFu;
    case REG_PWR_CTRL:
    case REG_PWR_PACE:
    case REG_PWR_TIMEOUT:
    case REG_TEST_CTRL:
    case REG_SCRUB_INTERVAL:
    case REG_MARCH_CTRL:
    case REG_TTE_CTRL:
    case REG_CH_CFG:
    case REG_CH_BIN_MAP:
    case REG_REF_ADDR:
    case REG_REF_WDATA0:
    case REG_REF_WDATA1:
    case REG_ALARM_ENABLE:
    case REG_IRQ_ENABLE:
    case REG_FAULT_FORCE:
    case REG_ERR_THRESH:
    case REG_FI_BANK_SEL:
    case REG_FI_BANK_MASK0:
    case REG_FI_BANK_MASK1:
    case REG_FI_REF_SEL:
    case REG_FI_REF_MASK0:
    case REG_FI_REF_MASK1:
      *value = *register_store(reg, index, addr) & register_mask(reg);
      return 0xFFFFFFFFu;
    case REG_MARCH_ELEM:
      *value = model.march_elem[index];
      return element_read_mask(*value);
    case REG_TTE_ELEM:
      *value = model.tte_elem[index];
      return element_read_mask(*value);
    case REG_COMMIT:
    case REG_REF_CMD:
    case REG_FIFO_POP:
    case REG_COUNT_CLEAR:
      return 0xFFFFFFFFu;
    case REG_REF_RDATA0:
      *value = model.ref_rdata0;
      return 0xFFFFFFFFu;
    case REG_REF_RDATA1:
      *value = model.ref_rdata1;
      return 0xFFFFFFFFu;
    case REG_REF_RSTATUS:
      *value = model.ref_rstatus;
      return 0xFFFFFFFFu;
    case REG_CH_STATE: {
      slot_t *slot = model.channel[index].open;
      if (recent(model.channel[index].last_boundary, cycle)) {
        model.skipped_checks++;
        return 0;
      }
      if (slot == NULL) {
        return 1u << PCS_CH_STATE_IN_SLOT_SHIFT;
      }
      *value = (1u << PCS_CH_STATE_IN_SLOT_SHIFT) | ((unsigned)slot->enabled << PCS_CH_STATE_ENABLE_SHIFT) |
               (field(model.channel[index].active_cfg, PCS_CH_CFG_LENGTH_SHIFT, PCS_CH_CFG_LENGTH_WIDTH)
                << PCS_CH_STATE_LENGTH_SHIFT) |
               (slot->seq << PCS_CH_STATE_SEQ_SHIFT);
      return (1u << PCS_CH_STATE_IN_SLOT_SHIFT) | (1u << PCS_CH_STATE_ENABLE_SHIFT) |
             (3u << PCS_CH_STATE_LENGTH_SHIFT) | (0xFFFFu << PCS_CH_STATE_SEQ_SHIFT);
    }
    case REG_CH_ACTIVE_MAP:
      return 0u;
    case REG_WRAP_RW:
    case REG_WRAP_RO:
      return wrap_hooks.expected(addr, cycle, value);
    /* boot can leave entries in the CAM, in an order the specification leaves free */
    case REG_CAM_ENTRY:
      *value = PCS_CAM_ENTRY_RESET;
      return model.cam_open || pcs_boot_cam_touched() || power_cam_touched() ? 0u : 0xFFFFFFFFu;
    /* a retirement frees the bank's entries, so the count is a range until the retirement is seen */
    case REG_CAM_STATUS: {
      int least;
      int most;
      if (model.cam_open || (pcs_boot_cam_touched() && init_finished(cycle) != 1)) {
        *value = 0;
        return 0u;
      }
      cam_free_bounds(cycle, &least, &most);
      *value = (unsigned)least;
      return least == most ? 0xFFFFFFFFu : 0u;
    }
    /* the boot registers hold their final values from boot done on */
    case REG_BOOT_STATUS:
      if (init_finished(cycle) == 1) {
        *value = (unsigned)pcs_boot_value(BOOT_STATUS_REG);
        return 0xFFFFFFFFu;
      }
      return init_finished(cycle) == 0 ? 1u << 4 : 0u;
    case REG_BOOT_FUSE:
      *value = (unsigned)pcs_boot_value(BOOT_FUSE_REG);
      return init_finished(cycle) == 1 ? 0xFFFFFFFFu : 0u;
    case REG_BOOT_REPAIR:
      *value = (unsigned)pcs_boot_value(BOOT_REPAIR_REG);
      return init_finished(cycle) == 1 ? 0xFFFFFFFFu : 0u;
    case REG_BOOT_CYCLES:
      *value = (unsigned)pcs_model_boot_cycles();
      return init_finished(cycle) == 1 && model.boot_done >= 0 ? 0xFFFFFFFFu : 0u;
    case REG_BOOT_RETIRED0:
      *value = (unsigned)pcs_boot_value(BOOT_RETIRED0_REG);
      return init_finished(cycle) == 1 ? 0xFFFFFFFFu : 0u;
    case REG_BOOT_RETIRED1:
      *value = (unsigned)pcs_boot_value(BOOT_RETIRED1_REG);
      return init_finished(cycle) == 1 ? 0xFFFFFFFFu : 0u;
    case REG_ROW_MAP:
      *value = (unsigned)pcs_boot_row_map((int)index);
      return init_finished(cycle) == 1 ? 0xFFFFFFFFu : 0u;
    /* progress of the engines is checked by the tests, only the idle value here */
    case REG_TTE_STATUS:
      *value = PCS_TTE_STATUS_RESET;
      return model.tte_seen || recent(model.active_changed, cycle) ? 0u : 0xFFFFFFFFu;
    case REG_SCRUB_STATUS:
      *value = PCS_SCRUB_STATUS_RESET;
      return model.scrub_seen || recent(model.active_changed, cycle) ? 0u : 0xFFFFFFFFu;
    default:
      return 0;
  }
}

static const char *register_name(int reg) {
  static const char *names[] = {
      "unmapped",      "ID",           "BUILD",        "STATUS",         "TEST_CTRL",
      "COMMIT",        "COMMIT_PENDING", "SCRUB_INTERVAL", "MARCH_CTRL",   "TTE_CTRL",
      "ACTIVE_TEST_CTRL", "ACTIVE_MARCH_CTRL", "CH_CFG", "MARCH_ELEM",    "TTE_ELEM",
      "REF_ADDR",      "REF_WDATA0",   "REF_WDATA1",   "REF_CMD",        "REF_RDATA0",
      "REF_RDATA1",    "REF_RSTATUS",  "BANK_STATE",   "ROT_STATUS",     "CH_COUNTER",
      "CH_STATE",      "ALARM_STATUS", "ALARM_ENABLE", "IRQ_STATUS",     "IRQ_ENABLE",
      "FAULT_FORCE",   "FIFO_STATUS",  "FIFO_LOST",    "FIFO_HEAD",      "FIFO_POP",
      "COUNT_CLEAR",   "ERR_COUNT",    "ERR_THRESH",   "FI_BANK_SEL",    "FI_BANK_MASK0",
      "FI_BANK_MASK1", "FI_BANK_ARM",  "FI_REF_SEL",   "FI_REF_MASK0",   "FI_REF_MASK1",
      "FI_REF_ARM",    "CAM_ENTRY",    "CAM_STATUS",   "TTE_STATUS",     "SCRUB_STATUS",
      "BOOT_STATUS",   "BOOT_FUSE",    "BOOT_REPAIR",  "BOOT_CYCLES",    "BOOT_RETIRED0",
      "BOOT_RETIRED1", "ROW_MAP",      "PWR_CTRL",     "PWR_PACE",       "PWR_TIMEOUT",
      "ACTIVE_PWR_CTRL", "PACE_STATUS", "PACE_SLOT",   "PWR_GATINGS",    "PWR_WAKES",
      "PWR_WAKE_FAILS", "PWR_ERRORS",  "BANK_POWER",   "CH_BIN_MAP",     "CH_ACTIVE_MAP",
      "WRAP",          "WRAP_STATUS"};
  return names[reg];
}

/* a read that completes in cycle r shows the map of the latest slot that started in r - 3 or earlier, or
   of one that started since */
static void active_map_check(int channel, unsigned value, long long cycle) {
  size_t index = model.slot_count;
  unsigned shown = 0;
  int allowed = 0;
  while (index > 0) {
    const slot_t *slot = model.slots[--index];
    if (slot->channel != channel) {
      continue;
    }
    if (slot->start > cycle - MAP_ACTIVE_LATENCY) {
      allowed |= slot->map == value;
      continue;
    }
    shown = slot->map;
    break;
  }
  if (!allowed && value != shown) {
    pcs_model_fail("%lld: APB read of CH_ACTIVE_MAP[%d] returned 0x%08x, expected 0x%08x", cycle, channel, value,
                   shown);
  }
}

int pcs_model_apb(int write, int addr, int wdata, int strb, int rdata, int slverr, long long cycle) {
  unsigned address = (unsigned)addr & 0xFFCu;
  unsigned index;
  int reg;
  int errors_before = error_count;
  int expected;
  unsigned written_bits = strobe_mask(strb);
  unsigned merged = 0;
  unsigned command = (unsigned)wdata & written_bits;

  leave_reset(cycle);
  power_advance(cycle);
  reg = decode_register(address, &index);
  if (write && register_access(reg) == ACCESS_RW) {
    merged = (*register_store(reg, index, address) & ~written_bits) | ((unsigned)wdata & written_bits);
  }
  expected = expected_slverr(write, reg, index, address, merged, command, cycle);
  if (expected >= 0 && expected != slverr) {
    pcs_model_fail("%lld: APB %s of %s at 0x%03x data 0x%08x strobes 0x%x: pslverr %d, expected %d", cycle,
                   write ? "write" : "read", register_name(reg), address, (unsigned)wdata, (unsigned)strb,
                   slverr, expected);
  }
  if (write) {
    if (!slverr) {
      apply_write(reg, index, address, register_access(reg) == ACCESS_RW ? (unsigned)wdata : command,
                  written_bits, cycle);
    }
  } else if (!slverr) {
    unsigned value;
    unsigned mask = expected_read(reg, index, address, cycle, &value);
    if (((unsigned)rdata & mask) != (value & mask)) {
      pcs_model_fail("%lld: APB read of %s at 0x%03x returned 0x%08x, expected 0x%08x (checked bits 0x%08x)",
                     cycle, register_name(reg), address, (unsigned)rdata, value & mask, mask);
    }
    if (reg == REG_CH_ACTIVE_MAP) {
      active_map_check((int)index, (unsigned)rdata, cycle);
    }
    if (reg == REG_CAM_STATUS && mask == 0u && !model.cam_open &&
        !(pcs_boot_cam_touched() && init_finished(cycle) != 1)) {
      int least;
      int most;
      cam_free_bounds(cycle, &least, &most);
      if ((unsigned)rdata > (unsigned)most || (unsigned)rdata < (unsigned)least) {
        pcs_model_fail("%lld: APB read of CAM_STATUS returned 0x%08x, expected %d to %d free entries", cycle,
                       (unsigned)rdata, least, most);
      }
    }
    if (reg == REG_CH_STATE) {
      slot_t *open = model.channel[index].open;
      int has_bank = (int)(((unsigned)rdata >> PCS_CH_STATE_HAS_BANK_SHIFT) & 1u);
      pcs_model_observe_bank((int)index, has_bank, cycle);
      if (open != NULL && open->bank < 0 && has_bank && !recent(model.channel[index].last_boundary, cycle)) {
        open->bank = (int)field((unsigned)rdata, PCS_CH_STATE_BANK_SHIFT, PCS_CH_STATE_BANK_WIDTH);
      }
    }
    power_observe_read(reg, index, (unsigned)rdata, cycle);
  }
  return error_count != errors_before;
}

/* bank rotation, judged from stable BANK_STATE snapshots */

#define ROT_MAX_BANKS 64
#define ROT_ENGINES 2
#define ROT_RESET_INDEX (-50)
/* the specification gives no latency for a free engine to take the head of the queue, and a wait
   is timed only between snapshots a few hundred cycles apart. The bound of two bank clears sits
   well above that spacing and far below the length of any test */
#define ROT_START_LIMIT 2048
/* a change of TEST_CTRL.rotation in force is judged from this many cycles after its boundary, as the
   controller works on roles up to four cycles old */
#define ROT_ENABLE_SLACK 16
/* no test is shorter than the clear of 1,024 words, so no engine starts and ends a test in this gap */
#define ROT_SHORT_GAP 1000
/* the reset program runs for over 150,000 cycles, so the first tests are still running this long */
#define ROT_RESET_GAP 100000

typedef struct {
  int channels;
  int spares;
  int banks;
  unsigned pending[ROT_MAX_BANKS];
  uint64_t pending_mask;
  unsigned last[ROT_MAX_BANKS];
  long long out_index[ROT_MAX_BANKS];
  long long in_index[ROT_MAX_BANKS];
  long long start_before[ROT_MAX_BANKS];
  long long start_seen[ROT_MAX_BANKS];
  int start_engine[ROT_MAX_BANKS];
  long long snapshots;
  long long last_cycle;
  int from_reset;
  int last_under;
  long long wait_since;
  unsigned long long wait_key;
  int wait_reported;
  long long stats[MODEL_ROT_STATS];
  int selftest;
  long long release;
  int violations;
  long long last_first;
  int enabled;
  long long enable_changed;
} rotation_t;

static rotation_t rotation;

static unsigned rot_role(unsigned state) {
  return field(state, PCS_BANK_STATE_ROLE_SHIFT, PCS_BANK_STATE_ROLE_WIDTH);
}

static int rot_under(unsigned state) { return (int)((state >> PCS_BANK_STATE_UNDER_TEST_SHIFT) & 1u); }

static int rot_engine(unsigned state) { return (int)((state >> PCS_BANK_STATE_ENGINE_SHIFT) & 1u); }

static unsigned rot_seq(unsigned state) {
  return field(state, PCS_BANK_STATE_TEST_SEQ_SHIFT, PCS_BANK_STATE_TEST_SEQ_WIDTH);
}

static void rotation_fail(const char *format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  rotation.violations++;
  if (!rotation.selftest) {
    pcs_model_fail("%s", text);
  } else if (model.verbose > 1) {
    printf("model rotation selftest: %s\n", text);
  }
}

static void rotation_setup(int channels, int spares) {
  int selftest = rotation.selftest;
  int bank;
  memset(&rotation, 0, sizeof(rotation));
  rotation.selftest = selftest;
  rotation.channels = channels;
  rotation.spares = spares;
  rotation.banks = 2 * channels + spares;
  if (rotation.banks > ROT_MAX_BANKS) {
    rotation.banks = ROT_MAX_BANKS;
  }
  for (bank = 0; bank < rotation.banks; bank++) {
    rotation.start_before[bank] = -1;
    rotation.start_seen[bank] = -1;
    rotation.start_engine[bank] = -1;
    if (bank < 2 * channels) {
      rotation.last[bank] = ((unsigned)(bank % 2) << PCS_BANK_STATE_ROLE_SHIFT) |
                            ((unsigned)(bank / 2) << PCS_BANK_STATE_OWNER_SHIFT);
      rotation.out_index[bank] = ROT_RESET_INDEX;
      rotation.in_index[bank] = -1;
    } else {
      /* the spares queue at reset in increasing bank number, ahead of every later entry */
      rotation.last[bank] = PCS_ROLE_TESTING << PCS_BANK_STATE_ROLE_SHIFT;
      rotation.in_index[bank] = ROT_RESET_INDEX - 40 + 2 * (bank - 2 * channels);
      rotation.out_index[bank] = rotation.in_index[bank] - 1;
    }
  }
  rotation.from_reset = 1;
  rotation.wait_since = -1;
  rotation.enabled = (PCS_ACTIVE_TEST_CTRL_RESET >> PCS_TEST_CTRL_ROTATION_SHIFT) & 1u;
  rotation.enable_changed = -1;
}

static void rotation_enable(int enabled, long long cycle) {
  if (enabled != rotation.enabled) {
    rotation.enabled = enabled;
    rotation.enable_changed = cycle;
  }
}

/* rotation in force with the given value since before from */
static int rotation_held(int enabled, long long from) {
  return rotation.enabled == enabled && rotation.enable_changed + ROT_ENABLE_SLACK < from;
}

static void rotation_reset(void) { rotation_setup(model.channels, model.spares); }

void pcs_model_bank_state(int bank, int value) {
  if (bank < 0 || bank >= rotation.banks) {
    pcs_model_fail("BANK_STATE snapshot of bank %d", bank);
    return;
  }
  rotation.pending[bank] = (unsigned)value;
  rotation.pending_mask |= 1ull << bank;
}

/* which of two banks certainly entered testing first, or -1 */
static int rotation_first(int a, int b) {
  if (rotation.in_index[a] <= rotation.out_index[b]) return a;
  if (rotation.in_index[b] <= rotation.out_index[a]) return b;
  return -1;
}

int pcs_model_roles_check(long long first_cycle, long long cycle) {
  uint64_t all = rotation.banks >= 64 ? ~0ull : ((1ull << rotation.banks) - 1ull);
  long long release = rotation.selftest ? rotation.release : model.release;
  long long index = rotation.snapshots;
  long long previous = rotation.from_reset ? ROT_RESET_INDEX : index - 1;
  long long previous_cycle = rotation.from_reset ? release : rotation.last_cycle;
  long long previous_first = rotation.from_reset ? release : rotation.last_first;
  long long gap_limit = rotation.from_reset ? ROT_RESET_GAP : ROT_SHORT_GAP;
  int held_off = rotation_held(0, previous_first);
  int held_on = rotation_held(1, previous_first);
  int off_in_sweep = rotation_held(0, first_cycle);
  int before = rotation.violations;
  int on_engine[ROT_ENGINES] = {-1, -1};
  int started[ROT_MAX_BANKS];
  int started_count = 0;
  int under_count = 0;
  int waiting_count = 0;
  int head = -1;
  unsigned long long key = 0;
  int bank;
  int other;

  if (rotation.pending_mask != all) {
    pcs_model_fail("%lld: BANK_STATE snapshot without every bank", cycle);
    rotation.pending_mask = 0;
    return 1;
  }
  rotation.pending_mask = 0;
  if (first_cycle < release || (!rotation.selftest && model.in_reset)) {
    rotation.stats[MODEL_ROT_SKIPPED]++;
    return 0;
  }

  for (bank = 0; bank < rotation.banks; bank++) {
    unsigned now = rotation.pending[bank];
    unsigned was = rotation.last[bank];
    unsigned role = rot_role(now);
    unsigned was_role = rot_role(was);
    int under = rot_under(now);
    int engine = rot_engine(now);
    int was_under = rot_under(was) && was_role == PCS_ROLE_TESTING;
    int same_stay = role == PCS_ROLE_TESTING && was_role == PCS_ROLE_TESTING && rot_seq(now) == rot_seq(was);

    if (was_role == PCS_ROLE_RETIRED && role != PCS_ROLE_RETIRED) {
      rotation_fail("%lld: retired bank %d shows role %u", cycle, bank, role);
    }
    if (under && role != PCS_ROLE_TESTING) {
      rotation_fail("%lld: bank %d is under test in role %u", cycle, bank, role);
      under = 0;
    }

    /* rotation off: no arming, no exchange and no test start */
    if (off_in_sweep && ((now >> PCS_BANK_STATE_ARMED_SHIFT) & 1u)) {
      rotation_fail("%lld: bank %d armed while rotation is off", cycle, bank);
    }
    if (held_off && role == PCS_ROLE_TESTING && was_role != PCS_ROLE_TESTING) {
      rotation_fail("%lld: bank %d entered testing from role %u while rotation was off", cycle, bank, was_role);
    }

    /* stays in testing and positions in the queue */
    if (role == PCS_ROLE_TESTING && !same_stay) {
      rotation.in_index[bank] = index;
      rotation.out_index[bank] = previous;
    } else if (role != PCS_ROLE_TESTING) {
      rotation.out_index[bank] = index;
    }

    /* a test keeps its engine until the bank passes or is retired, also through a retest */
    if (was_under && same_stay) {
      if (!under) {
        rotation_fail("%lld: bank %d left engine %d while still in testing with test_seq %u", cycle, bank,
                      rot_engine(was), rot_seq(now));
      } else if (engine != rot_engine(was)) {
        rotation_fail("%lld: bank %d moved from engine %d to engine %d during its test", cycle, bank,
                      rot_engine(was), engine);
      }
    }

    if (under) {
      under_count++;
      key = (key * 131u + (unsigned long long)(2 * bank + engine + 1)) * 65537u + rot_seq(now);
      if (on_engine[engine] >= 0) {
        rotation_fail("%lld: banks %d and %d are both under test on engine %d", cycle, on_engine[engine], bank,
                      engine);
      } else {
        on_engine[engine] = bank;
      }
      if (!(was_under && same_stay)) {
        if (held_off && was_role == PCS_ROLE_TESTING) {
          rotation_fail("%lld: bank %d started on engine %d while rotation was off", cycle, bank, engine);
        }
        started[started_count++] = bank;
        rotation.start_before[bank] = previous_cycle;
        rotation.start_seen[bank] = cycle;
        rotation.start_engine[bank] = engine;
        rotation.stats[engine ? MODEL_ROT_STARTS_ENGINE1 : MODEL_ROT_STARTS_ENGINE0]++;
      }
    } else if (role == PCS_ROLE_TESTING) {
      waiting_count++;
      if (head < 0 || rotation_first(bank, head) == bank) {
        head = bank;
      }
    }
  }

  /* tests start in the order in which their banks entered testing */
  for (bank = 0; bank < rotation.banks; bank++) {
    unsigned now = rotation.pending[bank];
    if (rot_role(now) != PCS_ROLE_TESTING || rot_under(now)) {
      continue;
    }
    for (other = 0; other < rotation.banks; other++) {
      unsigned running = rotation.pending[other];
      if (rot_role(running) == PCS_ROLE_TESTING && rot_under(running) &&
          rotation.in_index[bank] <= rotation.out_index[other]) {
        rotation_fail("%lld: bank %d is under test on engine %d while bank %d, in testing before it, still waits",
                      cycle, other, rot_engine(running), bank);
        break;
      }
    }
  }

  /* engine 0 takes the head when both engines are free */
  if (rotation.last_under == 0 && started_count > 0 && cycle - previous_cycle <= gap_limit) {
    if (started_count == 1 && rot_engine(rotation.pending[started[0]]) != 0) {
      rotation_fail("%lld: bank %d started on engine 1 while both engines were free", cycle, started[0]);
    } else if (started_count == 2) {
      int first = rotation_first(started[0], started[1]);
      if (first >= 0 && rot_engine(rotation.pending[first]) != 0) {
        rotation_fail("%lld: bank %d, ahead in the queue, started on engine 1 while both engines were free",
                      cycle, first);
      }
    }
  }

  /* a free engine takes the head of the queue while rotation is on; a wait is timed over
     snapshots close enough that no test can start and end between them */
  if (waiting_count > 0 && under_count < ROT_ENGINES && held_on) {
    if (rotation.wait_since < 0 || key != rotation.wait_key || cycle - previous_cycle > ROT_SHORT_GAP) {
      rotation.wait_since = cycle;
      rotation.wait_key = key;
      rotation.wait_reported = 0;
    } else {
      long long waited = cycle - rotation.wait_since;
      if (waited > rotation.stats[MODEL_ROT_LONGEST_WAIT]) {
        rotation.stats[MODEL_ROT_LONGEST_WAIT] = waited;
      }
      if (waited > ROT_START_LIMIT && !rotation.wait_reported) {
        rotation_fail("%lld: bank %d has waited in testing since %lld with %d of %d engines busy", cycle, head,
                      rotation.wait_since, under_count, ROT_ENGINES);
        rotation.wait_reported = 1;
      }
    }
  } else {
    rotation.wait_since = -1;
  }

  /* every pass takes a new tests_done value */
  for (bank = 0; bank < rotation.banks; bank++) {
    unsigned seq = rot_seq(rotation.pending[bank]);
    for (other = bank + 1; seq != 0 && other < rotation.banks; other++) {
      if (rot_seq(rotation.pending[other]) == seq) {
        rotation_fail("%lld: banks %d and %d both have test_seq %u", cycle, bank, other, seq);
        bank = rotation.banks;
        break;
      }
    }
  }

  rotation.stats[MODEL_ROT_SNAPSHOTS]++;
  if (under_count >= 2) {
    rotation.stats[MODEL_ROT_TWO_UNDER_TEST]++;
  }
  power_judge_snapshot(rotation.last, rotation.pending, first_cycle, cycle);
  memcpy(rotation.last, rotation.pending, sizeof(rotation.last));
  rotation.last_cycle = cycle;
  rotation.last_first = first_cycle;
  rotation.last_under = under_count;
  rotation.from_reset = 0;
  rotation.snapshots++;
  return rotation.violations - before;
}

long long pcs_model_rotation_stat(int which) {
  if (which < 0 || which >= MODEL_ROT_STATS) {
    return -1;
  }
  return rotation.stats[which];
}

long long pcs_model_rotation_start(int bank, int late) {
  if (bank < 0 || bank >= rotation.banks) {
    return -1;
  }
  return late ? rotation.start_seen[bank] : rotation.start_before[bank];
}

int pcs_model_rotation_engine(int bank) {
  if (bank < 0 || bank >= rotation.banks) {
    return -1;
  }
  return rotation.start_engine[bank];
}

int pcs_model_bank_field(int value, int which) {
  return which ? rot_engine((unsigned)value) : rot_under((unsigned)value);
}

/* hand-worked snapshots at four channels and two spares */

static unsigned rot_state(unsigned role, unsigned owner, int under, int engine, unsigned seq) {
  return (role << PCS_BANK_STATE_ROLE_SHIFT) | (owner << PCS_BANK_STATE_OWNER_SHIFT) |
         ((unsigned)under << PCS_BANK_STATE_UNDER_TEST_SHIFT) | ((unsigned)engine << PCS_BANK_STATE_ENGINE_SHIFT) |
         (seq << PCS_BANK_STATE_TEST_SEQ_SHIFT);
}

static void rot_initial(unsigned *states) {
  int bank;
  for (bank = 0; bank < 8; bank++) {
    states[bank] = rot_state((unsigned)(bank % 2), (unsigned)(bank / 2), 0, 0, 0);
  }
  states[8] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  states[9] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
}

static int rot_snapshot(const unsigned *states, long long cycle) {
  int bank;
  for (bank = 0; bank < 10; bank++) {
    pcs_model_bank_state(bank, (int)states[bank]);
  }
  return pcs_model_roles_check(cycle - 60, cycle);
}

static int rot_expect(const char *name, int found, int expected) {
  if (found != expected) {
    printf("model rotation selftest: %s: %d violations, expected %d\n", name, found, expected);
    return 1;
  }
  return 0;
}

static void rot_start(void) {
  rotation_setup(4, 2);
  rotation.release = 100;
}

int pcs_model_rotation_selftest(void) {
  rotation_t saved = rotation;
  unsigned states[10];
  int failures = 0;
  int found;

  rotation.selftest = 1;

  /* the spares on engines 0 and 1, a pass, a retest and an exchange */
  rot_start();
  rot_initial(states);
  found = rot_snapshot(states, 5000);
  found += rot_snapshot(states, 5300);
  states[8] = rot_state(PCS_ROLE_READY, 0, 0, 0, 1);
  found += rot_snapshot(states, 160000);
  states[8] = rot_state(PCS_ROLE_READOUT, 0, 0, 0, 1);
  states[1] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  found += rot_snapshot(states, 160300);
  states[9] = rot_state(PCS_ROLE_READY, 0, 0, 0, 2);
  found += rot_snapshot(states, 320000);
  states[9] = rot_state(PCS_ROLE_READOUT, 2, 0, 0, 2);
  states[5] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
  found += rot_snapshot(states, 320300);
  failures += rot_expect("legal sequence", found, 0);

  /* the head of the queue on engine 1 */
  rot_start();
  rot_initial(states);
  states[8] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
  states[9] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  failures += rot_expect("spares on swapped engines", rot_snapshot(states, 5000), 1);

  /* one start from two free engines on engine 1 */
  rot_start();
  rot_initial(states);
  states[8] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
  states[9] = rot_state(PCS_ROLE_TESTING, 0, 0, 0, 0);
  failures += rot_expect("single start on engine 1", rot_snapshot(states, 5000), 1);

  /* tests moving between engines */
  rot_start();
  rot_initial(states);
  found = rot_snapshot(states, 5000);
  states[8] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
  states[9] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  failures += rot_expect("engines swapped in mid-test", found + rot_snapshot(states, 5300), 2);

  /* a test dropped from its engine, leaving the head behind the other */
  rot_start();
  rot_initial(states);
  found = rot_snapshot(states, 5000);
  states[8] = rot_state(PCS_ROLE_TESTING, 0, 0, 0, 0);
  failures += rot_expect("test dropped in mid-test", found + rot_snapshot(states, 5300), 2);

  /* under test outside testing */
  rot_start();
  rot_initial(states);
  states[3] = rot_state(PCS_ROLE_READOUT, 1, 1, 0, 0);
  failures += rot_expect("readout bank under test", rot_snapshot(states, 5000), 1);

  /* a later entry started before the head */
  rot_start();
  rot_initial(states);
  found = rot_snapshot(states, 5000);
  states[8] = rot_state(PCS_ROLE_READY, 0, 0, 0, 1);
  states[1] = rot_state(PCS_ROLE_TESTING, 0, 0, 0, 0);
  found += rot_snapshot(states, 160000);
  states[8] = rot_state(PCS_ROLE_READOUT, 0, 0, 0, 1);
  states[3] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  failures += rot_expect("queue order", found + rot_snapshot(states, 160300), 1);

  /* a free engine leaving the head waiting */
  rot_start();
  rot_initial(states);
  found = rot_snapshot(states, 5000);
  states[8] = rot_state(PCS_ROLE_READY, 0, 0, 0, 1);
  states[1] = rot_state(PCS_ROLE_TESTING, 0, 0, 0, 0);
  found += rot_snapshot(states, 160000);
  found += rot_snapshot(states, 161000);
  found += rot_snapshot(states, 162000);
  failures += rot_expect("short wait", found, 0);
  found = rot_snapshot(states, 162500);
  found += rot_snapshot(states, 163000);
  failures += rot_expect("free engine", found, 1);
  found = rot_snapshot(states, 170000);
  found += rot_snapshot(states, 172500);
  failures += rot_expect("wait across a gap in the snapshots", found, 0);

  /* rotation off: a bank left waiting, then started, armed or exchanged */
  rot_start();
  rot_initial(states);
  found = rot_snapshot(states, 5000);
  states[8] = rot_state(PCS_ROLE_READY, 0, 0, 0, 1);
  found += rot_snapshot(states, 160000);
  states[8] = rot_state(PCS_ROLE_READOUT, 0, 0, 0, 1);
  states[1] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  found += rot_snapshot(states, 160300);
  states[9] = rot_state(PCS_ROLE_READY, 0, 0, 0, 2);
  found += rot_snapshot(states, 320000);
  states[9] = rot_state(PCS_ROLE_READOUT, 2, 0, 0, 2);
  states[5] = rot_state(PCS_ROLE_TESTING, 0, 0, 0, 0);
  found += rot_snapshot(states, 320300);
  rotation_enable(0, 320400);
  found += rot_snapshot(states, 321000);
  found += rot_snapshot(states, 321500);
  found += rot_snapshot(states, 322000);
  found += rot_snapshot(states, 323000);
  found += rot_snapshot(states, 324000);
  failures += rot_expect("wait while rotation is off", found, 0);
  states[3] = rot_state(PCS_ROLE_READOUT, 1, 0, 0, 0) | (1u << PCS_BANK_STATE_ARMED_SHIFT);
  failures += rot_expect("armed while rotation is off", rot_snapshot(states, 324300), 1);
  states[3] = rot_state(PCS_ROLE_READOUT, 1, 0, 0, 0);
  states[5] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
  failures += rot_expect("start while rotation is off", rot_snapshot(states, 324600), 1);
  states[1] = rot_state(PCS_ROLE_READY, 0, 0, 0, 3);
  found = rot_snapshot(states, 480000);
  states[1] = rot_state(PCS_ROLE_ACCUMULATE, 3, 0, 0, 3);
  states[6] = rot_state(PCS_ROLE_TESTING, 0, 0, 0, 0);
  failures += rot_expect("exchange while rotation is off", found + rot_snapshot(states, 480300), 1);
  rotation_enable(1, 480400);
  states[6] = rot_state(PCS_ROLE_TESTING, 0, 1, 0, 0);
  failures += rot_expect("start once rotation is on", rot_snapshot(states, 480700), 0);

  /* one test_seq on two banks, and a retired bank back in use */
  rot_start();
  rot_initial(states);
  states[0] = rot_state(PCS_ROLE_ACCUMULATE, 0, 0, 0, 3);
  states[2] = rot_state(PCS_ROLE_ACCUMULATE, 1, 0, 0, 3);
  failures += rot_expect("duplicate test_seq", rot_snapshot(states, 5000), 1);
  rot_start();
  rot_initial(states);
  states[9] = rot_state(PCS_ROLE_RETIRED, 0, 0, 0, 0);
  found = rot_snapshot(states, 5000);
  states[9] = rot_state(PCS_ROLE_READY, 0, 0, 0, 0);
  failures += rot_expect("retired bank in use", found + rot_snapshot(states, 5300), 1);

  /* a snapshot that began before the reset is not judged */
  rot_start();
  rot_initial(states);
  states[8] = rot_state(PCS_ROLE_TESTING, 0, 1, 1, 0);
  for (found = 0; found < 10; found++) {
    pcs_model_bank_state(found, (int)states[found]);
  }
  found = pcs_model_roles_check(50, 5000);
  failures += rot_expect("snapshot across reset", found + (int)rotation.stats[MODEL_ROT_SNAPSHOTS], 0);

  rotation = saved;
  return failures;
}

/* bank power, judged from the pins, the register reads and the role snapshots */

#define PWR_MAX_BANKS ROT_MAX_BANKS
#define PWR_LONG_AGO (-(1ll << 60))
#define PWR_SYNC_MIN 2
#define PWR_SYNC_MAX 3
#define PWR_PHASE_LOW 1024
/* the block may settle a threshold this many cycles either way: two or three synchronizer cycles and a
   counter that starts a cycle late */
#define PWR_SLACK 4
/* a register shows a change this many cycles after its cause */
#define PWR_READ_SLACK 8
/* a power error reaches BANK_POWER, PWR_ERRORS and the logger this many cycles after its cause */
#define PWR_ERROR_LATENCY 20
/* a retired bank is switched off within four cycles of settling and a decision, judged with room for the
   snapshot that showed it retired */
#define PWR_OFF_LIMIT 48
/* a chosen spare in retention is woken within this many cycles of the choice being seen */
#define PWR_WAKE_LIMIT 16
/* a woken spare stays chosen at least through its check of about 1,030 cycles */
#define PWR_CHOICE_HOLD 900
#define PWR_PACE_SLACK 8
/* an arming is due this long after the pace has expired with a spare ready */
#define PWR_ARMING_SLACK 64
/* the wake check waits for a march engine, which may run a whole test of about 160,000 cycles first */
#define PWR_CHECK_LATE 200000
#define PWR_CHECK_MIN 1000
#define PWR_MAX_FLIPS 64
#define PWR_MAX_FAULTS 32
#define PWR_MAX_CHOICES 64
#define PWR_UNTRACKED_SLACK 8

typedef struct {
  long long cycle;
  unsigned char req;
  unsigned char ret;
  unsigned char ack;
} pin_state_t;

typedef struct {
  long long cycle;
  int certain;
} power_event_t;

typedef struct {
  pin_state_t *pins;
  size_t pin_count;
  size_t pin_capacity;

  /* handshake as the block runs it since its reset */
  long long edge;
  long long edge_timeout_min;
  long long edge_timeout_max;
  int edge_open;
  int error;
  long long error_cycle;
  int error_reason;
  int error_role;
  int error_boot;
  size_t error_event;
  long long spurious_at;
  int spurious_value;

  /* boot power phase, in cycles of the synchronized acknowledge */
  long long phase_high_since;
  long long phase_low_since;
  int phase_rises;
  int dead;
  long long dead_cycle;

  /* roles and fields as last seen */
  int role;
  int owner;
  long long role_seen;
  long long out_of_service_seen;
  long long ready_from;
  long long not_ready_seen;
  unsigned test_seq;
  int suspect_seen;
  long long not_armed_seen;
  int retire_expected;
  long long retired_seen;
  long long retired_read;

  /* gating and wake */
  long long gated;
  long long wake;
  unsigned wake_seq;
  int wake_outcome;
  int wake_first_fail;
  int wake_judged;
  long long wake_due;
  long long off_due;
  long long switched_off;
  int flip_word[PWR_MAX_FLIPS];
  uint64_t flip_mask[PWR_MAX_FLIPS];
  int flips;
  march_fault_t faults[PWR_MAX_FAULTS];
  int fault_count;
  unsigned char repaired[MARCH_WORDS];
  int repairs;
  int cam_taken;
} power_bank_t;

typedef struct {
  int bank;
  long long lo;
  long long hi;
  long long last_seen;
  long long ended;
  int suspect;
  int pending_pace;
  long long pace_timer;
  long long pace_min;
  int chosen;
  long long chosen_first;
  long long chosen_last;
  int inferred;
} arming_t;

typedef struct {
  long long cycle;
  int spare;
  size_t arming;
} choice_t;

typedef struct {
  long long cycle;
  long long least;
  long long largest;
} pace_change_t;

typedef struct {
  int tracking;
  int selftest;
  int violations;
  int banks;
  long long now;
  power_bank_t bank[PWR_MAX_BANKS];

  /* configuration in force, with the values before the last commit */
  unsigned active_ctrl;
  unsigned active_pace;
  unsigned active_timeout;
  unsigned old_ctrl;
  unsigned old_timeout;
  long long config_changed;

  /* events since reset */
  power_event_t *gatings;
  size_t gating_count;
  size_t gating_capacity;
  power_event_t *wakes;
  size_t wake_count;
  size_t wake_capacity;
  power_event_t *errors;
  size_t error_count;
  size_t error_capacity;
  power_event_t *wake_fails;
  size_t wake_fail_count;
  size_t wake_fail_capacity;

  /* slot length and pace in force */
  int measure_channel;
  long long measure_start;
  long long measured;
  int measured_valid;
  long long measure_changed;
  int measure_uncertain;
  long long alternative;
  int alternative_measured;
  int alternative_valid;
  pace_change_t *paces;
  size_t pace_count;
  size_t pace_capacity;

  /* boot power phase */
  int phase_started;
  long long phase_start;
  long long phase_end;
  long long phase_latest;
  int phase_ambiguous;
  long long boot_done;
  long long early_edge;
  int early_bank;

  /* armings and choices */
  arming_t *armings;
  size_t arming_count;
  size_t arming_capacity;
  long long none_seen;
  long long none_seen_before;
  long long arming_missed;
  choice_t choices[PWR_MAX_CHOICES];
  int choice_count;
  unsigned tests_done;
  int no_spare_expected;
  long long snapshot_first;
  long long snapshot_cycle;
  unsigned snapshot_power[PWR_MAX_BANKS];
  uint64_t snapshot_power_mask;
  long long stats[MODEL_PWR_VALUES];
} power_t;

static power_t power;

static void power_fail(const char *format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  power.violations++;
  if (!power.selftest) {
    pcs_model_fail("%s", text);
  } else if (model.verbose > 1) {
    printf("model power selftest: %s\n", text);
  }
}

static void power_log(power_event_t **events, size_t *count, size_t *capacity, long long cycle, int certain) {
  *events = (power_event_t *)grow(*events, capacity, *count + 1, sizeof(power_event_t));
  (*events)[*count].cycle = cycle;
  (*events)[*count].certain = certain;
  (*count)++;
}

/* events up to a cycle: certain ones, or all */
static long long power_count(const power_event_t *events, size_t count, long long cycle, int all) {
  size_t index;
  long long total = 0;
  for (index = 0; index < count; index++) {
    if (events[index].cycle <= cycle && (all || events[index].certain)) {
      total++;
    }
  }
  return total;
}

static const pin_state_t *pin_at(int bank, long long cycle) {
  const power_bank_t *state = &power.bank[bank];
  size_t index = state->pin_count;
  while (index > 1 && state->pins[index - 1].cycle > cycle) {
    index--;
  }
  return &state->pins[index - 1];
}

static const pin_state_t *pin_now(int bank) { return &power.bank[bank].pins[power.bank[bank].pin_count - 1]; }

/* the request held at one value over a window of cycles */
static int req_held(int bank, int value, long long from, long long to) {
  const power_bank_t *state = &power.bank[bank];
  size_t index;
  if (pin_at(bank, from)->req != value) {
    return 0;
  }
  for (index = 1; index < state->pin_count; index++) {
    if (state->pins[index].cycle > from && state->pins[index].cycle <= to && state->pins[index].req != value) {
      return 0;
    }
  }
  return 1;
}

static int power_in_reset(long long cycle) { return model.in_reset && cycle <= model.last_reset + 1; }

static int gate_spares(unsigned ctrl) { return (int)((ctrl >> PCS_PWR_CTRL_GATE_SPARES_SHIFT) & 1u); }

static int gate_retired(unsigned ctrl) { return (int)((ctrl >> PCS_PWR_CTRL_GATE_RETIRED_SHIFT) & 1u); }

/* a control bit in force over a window, also allowing for the commit landing a few cycles late */
static int ctrl_held(int retired, int value, long long from) {
  int now = retired ? gate_retired(power.active_ctrl) : gate_spares(power.active_ctrl);
  int before = retired ? gate_retired(power.old_ctrl) : gate_spares(power.old_ctrl);
  if (now != value) {
    return 0;
  }
  return before == value || power.config_changed + PWR_READ_SLACK < from;
}

static int ctrl_possible(int retired, int value, long long from) {
  int now = retired ? gate_retired(power.active_ctrl) : gate_spares(power.active_ctrl);
  int before = retired ? gate_retired(power.old_ctrl) : gate_spares(power.old_ctrl);
  return now == value || (before == value && power.config_changed + PWR_READ_SLACK >= from);
}

static long long timeout_cycles(unsigned value) { return value < PCS_PWR_TIMEOUT_MIN ? PCS_PWR_TIMEOUT_MIN : value; }

/* pace in force */

static long long pace_of(long long measured, int valid) {
  long long pace = (long long)power.active_pace * PCS_PWR_PACE_UNIT;
  if (pace == 0) {
    return 0;
  }
  return valid && measured < pace ? measured : pace;
}

/* the pace the block may have in force now: with an uncertain measure, either of two */
static long long pace_value(int largest) {
  long long first = pace_of(power.measured, power.measured_valid);
  long long second = power.alternative_valid ? pace_of(power.alternative, power.alternative_measured) : first;
  if (largest) {
    return first > second ? first : second;
  }
  return first < second ? first : second;
}

static void pace_update(long long cycle) {
  long long least = pace_value(0);
  long long largest = pace_value(1);
  pace_change_t *last = power.pace_count ? &power.paces[power.pace_count - 1] : NULL;
  if (last != NULL && last->least == least && last->largest == largest) {
    return;
  }
  power.paces = (pace_change_t *)grow(power.paces, &power.pace_capacity, power.pace_count + 1, sizeof(pace_change_t));
  power.paces[power.pace_count].cycle = cycle;
  power.paces[power.pace_count].least = least;
  power.paces[power.pace_count].largest = largest;
  power.pace_count++;
}

/* least or largest pace in force over a window, with room for the block applying a change late */
static long long pace_bound(long long from, long long to, int largest) {
  long long result = -1;
  size_t index;
  for (index = 0; index < power.pace_count; index++) {
    long long start = power.paces[index].cycle;
    long long end = index + 1 < power.pace_count ? power.paces[index + 1].cycle + PWR_READ_SLACK : (1ll << 62);
    long long pace = largest ? power.paces[index].largest : power.paces[index].least;
    if (end < from || start > to) {
      continue;
    }
    if (result < 0 || (largest ? pace > result : pace < result)) {
      result = pace;
    }
  }
  return result < 0 ? 0 : result;
}

/* the slot length, on the lowest channel whose current slot is enabled. Whether the boundary that
   makes a channel the lowest starts its measure is left open, so the first length after it may be taken
   one boundary later, and until then either value may be in force */
static void power_boundary(int channel, long long cycle) {
  int lowest = -1;
  int index;
  for (index = 0; index < model.channels; index++) {
    if (model.channel[index].open != NULL && model.channel[index].open->enabled) {
      lowest = index;
      break;
    }
  }
  if (lowest != power.measure_channel) {
    power.measure_channel = lowest;
    power.measure_start = lowest == channel ? cycle : -1;
    power.measure_uncertain = lowest == channel;
    return;
  }
  if (channel != lowest) {
    return;
  }
  if (power.measure_start >= 0) {
    long long length = cycle - power.measure_start;
    long long limit = (1ll << PCS_PACE_SLOT_CYCLES_WIDTH) - 1;
    if (power.measure_uncertain) {
      power.alternative = power.measured;
      power.alternative_measured = power.measured_valid;
      power.alternative_valid = 1;
      power.measure_uncertain = 0;
    } else {
      power.alternative_valid = 0;
    }
    power.measured = length > limit ? limit : length;
    power.measured_valid = 1;
    power.measure_changed = cycle;
    pace_update(cycle);
  }
  power.measure_start = cycle;
}

static void power_commit(long long cycle) {
  power.old_ctrl = power.active_ctrl;
  power.old_timeout = power.active_timeout;
  power.active_ctrl = model.pwr_ctrl;
  power.active_pace = model.pwr_pace;
  power.active_timeout = model.pwr_timeout;
  power.config_changed = cycle;
  pace_update(cycle);
}
/* errors */

/* a bank reports one power error until reset: a certain error after a possible one is the same report,
   with either reason */
static void power_error(int bank, int reason, long long cause, int certain) {
  power_bank_t *state = &power.bank[bank];
  size_t index;
  if (state->error == 1 || (state->error == 2 && !certain)) {
    return;
  }
  if (state->error == 2) {
    state->error = 1;
    power.errors[state->error_event].certain = 1;
    for (index = 0; index < model.report_count; index++) {
      report_t *report = &model.reports[index];
      if (report->optional && report->error_class == (int)PCS_CLASS_POWER && report->memory == bank) {
        report->optional = 0;
        report->syndrome = -1;
        model.extra_class_count[PCS_CLASS_POWER]++;
        break;
      }
    }
    return;
  }
  state->error = certain ? 1 : 2;
  state->error_event = power.error_count;
  state->error_cycle = cause;
  state->error_reason = reason;
  state->error_role = state->role_seen >= 0 && state->role_seen <= cause ? state->role : -1;
  state->error_boot = power.boot_done < 0 || cause < power.boot_done;
  state->edge_open = 0;
  state->wake_due = -1;
  state->off_due = -1;
  power_log(&power.errors, &power.error_count, &power.error_capacity, cause, certain);
  /* what the block does with an error in the middle of boot is left open, so its report is optional */
  if (certain && !state->error_boot) {
    power_report((int)PCS_CLASS_POWER, bank, 0, reason);
  } else {
    optional_report((int)PCS_CLASS_POWER, bank, 0, reason);
  }
  if (model.verbose > 0) {
    printf("model: %lld power error on bank %d, reason %d, %s\n", cause, bank, reason,
           certain ? "certain" : "possible");
  }
}

/* the boot power phase: every bank that came up low for 1,024 cycles of the synchronized acknowledge */

static void phase_start(void) {
  int bank;
  power.phase_started = 1;
  power.phase_start = model.release;
  power.phase_end = -1;
  power.phase_ambiguous = 0;
  for (bank = 0; bank < power.banks; bank++) {
    power_bank_t *state = &power.bank[bank];
    int high = pin_at(bank, model.release - PWR_SYNC_MIN)->ack;
    state->phase_high_since = high ? model.release : -1;
    state->phase_low_since = high ? -1 : model.release;
    state->phase_rises = high;
    state->dead = 0;
    state->dead_cycle = -1;
    pcs_boot_power_dead(bank, 0);
  }
  pcs_boot_power_phase(PWR_PHASE_LOW, power.tracking ? 2 * PWR_SLACK : PWR_UNTRACKED_SLACK);
}

static void phase_dead(int bank, long long cycle, int certain) {
  power_bank_t *state = &power.bank[bank];
  if (state->dead) {
    return;
  }
  state->dead = certain ? 1 : 2;
  state->dead_cycle = cycle;
  state->error = 1;
  state->error_cycle = cycle;
  state->error_reason = (int)PCS_POWER_ERR_BOOT;
  state->error_boot = 1;
  state->error_event = power.error_count;
  power_log(&power.errors, &power.error_count, &power.error_capacity, cycle, certain);
  if (!certain) {
    power.phase_ambiguous++;
  }
  pcs_boot_power_dead(bank, 1);
  if (model.verbose > 0) {
    printf("model: %lld bank %d did not come up in the boot power phase%s\n", cycle, bank,
           certain ? "" : " (within the tolerance)");
  }
}

/* an acknowledge change at the pin in the phase, seen by the block two cycles later */
static void phase_ack(int bank, int value, long long cycle) {
  power_bank_t *state = &power.bank[bank];
  long long seen = cycle + PWR_SYNC_MIN;
  if (state->dead) {
    return;
  }
  if (value) {
    state->phase_rises++;
    state->phase_high_since = seen;
    state->phase_low_since = -1;
    if (state->phase_rises >= 2) {
      phase_dead(bank, seen, 1);
    }
  } else {
    long long high = seen - state->phase_high_since;
    if (high >= PWR_PHASE_LOW - PWR_SLACK) {
      phase_dead(bank, state->phase_high_since + PWR_PHASE_LOW, high >= PWR_PHASE_LOW + PWR_SLACK);
      return;
    }
    state->phase_high_since = -1;
    state->phase_low_since = seen;
  }
}

/* the phase ends once every bank that came up has been low for 1,024 cycles; pins are final up to
   the cycle before now. Whether the count restarts when a failing bank is dropped is left open, so a
   bank that does not come up may also end the phase 1,024 cycles after it fails */
static void phase_advance(long long now) {
  long long end = power.phase_start + PWR_PHASE_LOW - 1;
  long long latest;
  long long least;
  long long most;
  int bank;
  if (!power.phase_started || power.phase_end >= 0) {
    return;
  }
  for (bank = 0; bank < power.banks; bank++) {
    power_bank_t *state = &power.bank[bank];
    if (!state->dead && state->phase_high_since >= 0 &&
        now - 1 + PWR_SYNC_MIN > state->phase_high_since + PWR_PHASE_LOW + PWR_SLACK) {
      phase_dead(bank, state->phase_high_since + PWR_PHASE_LOW, 1);
    }
    if (state->dead) {
      if (state->dead_cycle > end) {
        end = state->dead_cycle;
      }
    } else if (state->phase_high_since >= 0) {
      return;
    } else if (state->phase_low_since + PWR_PHASE_LOW - 1 > end) {
      end = state->phase_low_since + PWR_PHASE_LOW - 1;
    }
  }
  latest = end;
  for (bank = 0; bank < power.banks; bank++) {
    if (power.bank[bank].dead && power.bank[bank].dead_cycle + PWR_PHASE_LOW - 1 > latest) {
      latest = power.bank[bank].dead_cycle + PWR_PHASE_LOW - 1;
    }
  }
  if (now - 1 + PWR_SYNC_MIN <= latest) {
    return;
  }
  power.phase_end = end;
  power.phase_latest = latest;
  least = end - power.phase_start + 1;
  most = latest - power.phase_start + 1;
  pcs_boot_power_phase((least + most) / 2,
                       (most - least + 1) / 2 + (power.tracking ? 2 * PWR_SLACK : PWR_UNTRACKED_SLACK));
  if (model.verbose > 0) {
    printf("model: boot power phase ends at %lld to %lld, %lld to %lld cycles\n", end, latest, least, most);
  }
}

static int in_phase(long long cycle) {
  return power.phase_started && (power.phase_end < 0 || cycle + PWR_SYNC_MIN <= power.phase_latest);
}

/* deadlines, judged once the pins are final up to the cycle before now */
static void power_advance(long long now) {
  int bank;
  if (now <= power.now) {
    return;
  }
  power.now = now;
  if (power_in_reset(now)) {
    return;
  }
  if (!power.phase_started && now > model.release && model.release > 0) {
    phase_start();
  }
  if (!power.tracking) {
    return;
  }
  phase_advance(now);
  for (bank = 0; bank < power.banks; bank++) {
    power_bank_t *state = &power.bank[bank];
    const pin_state_t *pins = pin_now(bank);

    /* no acknowledge within the timeout: any acknowledge from now on comes too late */
    if (state->edge_open && state->error != 1 &&
        now + PWR_SYNC_MIN > state->edge + state->edge_timeout_max + PWR_SLACK) {
      power_error(bank, pins->req ? (int)PCS_POWER_ERR_TIMEOUT_ENTER : (int)PCS_POWER_ERR_TIMEOUT_LEAVE,
                  state->edge + state->edge_timeout_max, 1);
    }

    /* a spurious change is certain unless the request moved to it within the synchronizer's delay */
    if (state->spurious_at >= 0 && now > state->spurious_at + PWR_SYNC_MAX) {
      int followed = 0;
      long long cycle;
      for (cycle = state->spurious_at + 1; cycle <= state->spurious_at + PWR_SYNC_MAX; cycle++) {
        followed |= pin_at(bank, cycle)->req == state->spurious_value;
      }
      power_error(bank, state->spurious_value ? (int)PCS_POWER_ERR_RISE_ON : (int)PCS_POWER_ERR_FALL_OFF,
                  state->spurious_at + PWR_SYNC_MIN, !followed);
      state->spurious_at = -1;
    }

    if (state->wake_due >= 0 && now > state->wake_due) {
      if (pins->req && state->error == 0 && ctrl_held(0, 1, state->wake_due) && rotation_held(1, state->wake_due)) {
        power_fail("%lld: bank %d was chosen in retention and is still not woken", state->wake_due, bank);
      }
      state->wake_due = -1;
    }
    if (state->off_due >= 0 && now > state->off_due) {
      if (!pins->req && state->error == 0 && ctrl_held(1, 1, state->off_due - PWR_OFF_LIMIT)) {
        power_fail("%lld: retired bank %d is not switched off", state->off_due, bank);
      }
      state->off_due = -1;
    }
  }
}
/* the last arming, open or ended */
static arming_t *arming_last(void) { return power.arming_count ? &power.armings[power.arming_count - 1] : NULL; }

static arming_t *arming_open(void) {
  arming_t *last = arming_last();
  return last != NULL && last->ended < 0 ? last : NULL;
}

/* wake check of a bank as it stands, for an idle time of its cleared words */
static march_bank_t power_scratch;

static int wake_check_run(int bank, long long idle) {
  const march_bank_t *booted = pcs_boot_bank(bank);
  power_bank_t *state = &power.bank[bank];
  int index;
  march_bank_init(&power_scratch);
  if (booted != NULL) {
    memcpy(power_scratch.faults, booted->faults, sizeof(power_scratch.faults));
    power_scratch.fault_count = booted->fault_count;
  }
  for (index = 0; index < state->fault_count && power_scratch.fault_count < MARCH_MAX_FAULTS; index++) {
    power_scratch.faults[power_scratch.fault_count++] = state->faults[index];
  }
  power_scratch.entry[0] = (unsigned)pcs_boot_entry(bank, 0);
  power_scratch.entry[1] = (unsigned)pcs_boot_entry(bank, 1);
  for (index = 0; pcs_boot_cam(index) >= 0; index++) {
    if (pcs_boot_cam(index) / MARCH_WORDS == bank) {
      power_scratch.cam[pcs_boot_cam(index) % MARCH_WORDS] = 1;
    }
  }
  for (index = 0; index < MARCH_WORDS; index++) {
    power_scratch.cam[index] |= state->repaired[index];
  }
  return march_bank_wake_check(&power_scratch, idle, state->flip_word, state->flip_mask, state->flips);
}

/* 1 pass, 0 fail, -1 either, over the idle times the bank may have had */
/* 1 pass, 0 fail, -1 either, over the idle times the bank may have had; a failure is certain only when
   both ends fail at the same words, because the allocator takes the words */
static int wake_predict(int bank, long long least_idle, long long most_idle, int *first_fail) {
  static int fail_list[MARCH_WORDS];
  int first = wake_check_run(bank, least_idle);
  int fail_word = power_scratch.first_fail;
  int fail_total = power_scratch.fail_total;
  int second;
  memcpy(fail_list, power_scratch.fail_list, sizeof(int) * (size_t)fail_total);
  second = wake_check_run(bank, most_idle);
  *first_fail = first ? power_scratch.first_fail : fail_word;
  if (first != second) {
    return -1;
  }
  if (!first && (fail_total != power_scratch.fail_total ||
                 memcmp(fail_list, power_scratch.fail_list, sizeof(int) * (size_t)fail_total) != 0)) {
    return -1;
  }
  return first;
}

/* entries a bank holds: those that boot left for it and those of its wake checks */
static int cam_held(int bank) {
  int count = power.bank[bank].repairs;
  int index;
  for (index = 0; pcs_boot_cam(index) >= 0; index++) {
    count += pcs_boot_cam(index) / MARCH_WORDS == bank;
  }
  return count;
}

/* every retirement frees the bank's entries, a retirement for a power error too, within four cycles of
   its report: 1 freed, 0 held, -1 either. A bank with a power error or an expected retirement may be
   retired before a snapshot shows it */
static int cam_freed(int bank, long long cycle) {
  const power_bank_t *state = &power.bank[bank];
  long long seen = state->retired_seen;
  if (state->retired_read >= 0 && (seen < 0 || state->retired_read < seen)) {
    seen = state->retired_read;
  }
  if (seen >= 0 && cycle > seen + PWR_READ_SLACK) {
    return 1;
  }
  if (seen >= 0 || state->error != 0 || state->retire_expected) {
    return -1;
  }
  return 0;
}

static int cam_free_bounds(long long cycle, int *least, int *most) {
  int bank;
  *least = (int)PCS_CAM_ENTRIES;
  *most = (int)PCS_CAM_ENTRIES;
  for (bank = 0; bank < power.banks; bank++) {
    int held = cam_held(bank);
    int freed = cam_freed(bank, cycle);
    if (freed != 1) {
      *least -= held;
    }
    if (freed == 0) {
      *most -= held;
    }
  }
  return *least == *most;
}

static int power_cam_touched(void) {
  int bank;
  for (bank = 0; bank < power.banks; bank++) {
    if (power.bank[bank].repairs > 0 || power.bank[bank].cam_taken) {
      return 1;
    }
  }
  return 0;
}

static int cam_free_entries(void) {
  int least;
  int most;
  cam_free_bounds(power.now, &least, &most);
  return least;
}

/* a failed wake check goes to the allocator: its words to the CAM and a retest with the program in
   force, or retirement */
static void wake_failed(int bank, long long cycle, int certain) {
  power_bank_t *state = &power.bank[bank];
  int total = power_scratch.fail_total;
  int words[MARCH_WORDS];
  int index;
  int pass;
  memcpy(words, power_scratch.fail_list, sizeof(int) * (size_t)total);
  power_log(&power.wake_fails, &power.wake_fail_count, &power.wake_fail_capacity, cycle, certain);
  if (!certain) {
    optional_report((int)PCS_CLASS_MARCH_FAIL, bank, state->wake_first_fail, -1);
    return;
  }
  power_report((int)PCS_CLASS_MARCH_FAIL, bank, state->wake_first_fail, -1);
  if (model.cam_open) {
    return;
  }
  if (total > MARCH_LOG_SIZE || total > cam_free_entries()) {
    power_report((int)PCS_CLASS_RETIRE, bank, 0, -1);
    state->retire_expected = 1;
    state->wake_outcome = 2;
    return;
  }
  state->cam_taken = 1;
  for (index = 0; index < total; index++) {
    state->repaired[words[index]] = 1;
    state->repairs++;
    power_report((int)PCS_CLASS_REPAIR, bank, words[index], -1);
  }

  /* the retest runs the program in force over the bank with its repairs */
  wake_check_run(bank, 0);
  pass = march_bank_run_program(&power_scratch, model.active_march_elem,
                                (int)field(model.active_march_ctrl, PCS_MARCH_CTRL_LAST_SHIFT, PCS_MARCH_CTRL_LAST_WIDTH),
                                (int)field(model.active_march_ctrl, PCS_MARCH_CTRL_BG_MASK_SHIFT,
                                           PCS_MARCH_CTRL_BG_MASK_WIDTH),
                                0, 0);
  if (!pass) {
    power_report((int)PCS_CLASS_MARCH_FAIL, bank, power_scratch.first_fail, -1);
    power_report((int)PCS_CLASS_RETIRE, bank, 0, -1);
    memset(state->repaired, 0, sizeof(state->repaired));
    state->repairs = 0;
    state->retire_expected = 1;
    state->wake_outcome = 2;
  }
}

/* a retained spare woken: its check is predicted from the fault map and the flips of its retention */
static void power_woken(int bank, long long cycle) {
  power_bank_t *state = &power.bank[bank];
  long long least = cycle - (state->gated >= 0 ? state->gated : cycle);
  long long start = state->not_ready_seen >= 0 ? state->not_ready_seen : power.boot_done;
  long long most = cycle + PWR_CHECK_LATE - (start >= 0 ? start : 0);
  int outcome;

  state->wake = cycle;
  state->wake_due = -1;
  state->wake_seq = state->test_seq;
  state->wake_judged = 0;
  state->ready_from = -1;
  if (state->error) {
    state->wake_outcome = -2;
    return;
  }
  power.stats[MODEL_PWR_WAKE_CHECKS]++;
  outcome = wake_predict(bank, least, most < least ? least : most, &state->wake_first_fail);
  state->wake_outcome = outcome;
  state->flips = 0;
  if (model.verbose > 0) {
    printf("model: %lld bank %d woken, wake check %s (first failing word %d)\n", cycle, bank,
           outcome == 1 ? "passes" : (outcome == 0 ? "fails" : "may fail"), state->wake_first_fail);
  }
  if (outcome != 1) {
    wake_failed(bank, cycle, outcome == 0);
  }
}

/* a spare put into retention */
static void power_gated(int bank, long long cycle) {
  power_bank_t *state = &power.bank[bank];
  arming_t *open = arming_open();
  state->gated = cycle;
  if (!ctrl_possible(0, 1, cycle)) {
    power_fail("%lld: bank %d put into retention while gating of spares is off", cycle, bank);
  }
  if (pace_bound(cycle - PWR_READ_SLACK, cycle, 1) == 0) {
    power_fail("%lld: bank %d put into retention while no pace is in force", cycle, bank);
  }
  if (open != NULL && open->chosen == bank && open->chosen_last >= cycle - PWR_SLACK) {
    power_fail("%lld: bank %d put into retention while it is the chosen spare", cycle, bank);
  }
}

void pcs_model_power_pin(int bank, int req, int ret, int ack, long long cycle) {
  power_bank_t *state;
  pin_state_t before;
  pin_state_t *after;
  int reset;

  if (bank < 0 || bank >= power.banks) {
    pcs_model_fail("power pins of bank %d", bank);
    return;
  }
  power_advance(cycle);
  state = &power.bank[bank];
  before = *pin_now(bank);
  req = req != 0;
  ret = ret != 0;
  ack = ack != 0;
  if (before.req == req && before.ret == ret && before.ack == ack) {
    return;
  }
  if (cycle < before.cycle) {
    pcs_model_fail("power pins of bank %d at %lld, after pins at %lld", bank, cycle, before.cycle);
    return;
  }
  state->pins = (pin_state_t *)grow(state->pins, &state->pin_capacity, state->pin_count + 1, sizeof(pin_state_t));
  after = &state->pins[state->pin_count++];
  after->cycle = cycle;
  after->req = (unsigned char)req;
  after->ret = (unsigned char)ret;
  after->ack = (unsigned char)ack;
  if (!power.tracking) {
    return;
  }

  /* reset drops every request and mode at its first edge */
  reset = power_in_reset(cycle);
  if (reset) {
    if ((req || ret) && model.in_reset && cycle > model.reset_first) {
      power_fail("%lld: bank %d request %d mode %d in reset", cycle, bank, req, ret);
    }
    return;
  }

  if (ret != before.ret && !(req && !before.req)) {
    /* the mode holds while the request or the acknowledge is high */
    if (before.req || req || pin_at(bank, cycle - PWR_SYNC_MIN)->ack || pin_at(bank, cycle - PWR_SYNC_MAX)->ack) {
      power_fail("%lld: bank %d mode changed to %d with request %d and acknowledge high or request high", cycle,
                 bank, ret, req);
    }
  }

  if (req != before.req) {
    /* the request changes only when the synchronized acknowledge equals it */
    if (pin_at(bank, cycle - PWR_SYNC_MAX)->ack != before.req && pin_at(bank, cycle - PWR_SYNC_MAX - 1)->ack != before.req) {
      power_fail("%lld: bank %d request went to %d while the acknowledge was still %d", cycle, bank, req,
                 pin_at(bank, cycle - PWR_SYNC_MAX)->ack);
    }
    if (state->error == 1 && state->error_cycle + PWR_SLACK < cycle) {
      power_fail("%lld: bank %d request went to %d after its power error at %lld", cycle, bank, req,
                 state->error_cycle);
    }
    if (power.boot_done < 0 && power.early_edge < 0) {
      power.early_edge = cycle;
      power.early_bank = bank;
    } else if (power.boot_done >= 0 && cycle < power.boot_done - PWR_OFF_LIMIT) {
      power_fail("%lld: bank %d request went to %d before the roles were assigned", cycle, bank, req);
    }
    state->edge = cycle;
    state->edge_open = pin_at(bank, cycle - PWR_SYNC_MIN)->ack != req;
    state->edge_timeout_max = timeout_cycles(power.active_timeout);
    state->edge_timeout_min = state->edge_timeout_max;
    if (power.config_changed + PWR_READ_SLACK >= cycle) {
      long long old = timeout_cycles(power.old_timeout);
      if (old < state->edge_timeout_min) state->edge_timeout_min = old;
      if (old > state->edge_timeout_max) state->edge_timeout_max = old;
    }
    if (req) {
      power_log(&power.gatings, &power.gating_count, &power.gating_capacity, cycle, 1);
      if (ret) {
        power_gated(bank, cycle);
      } else {
        state->off_due = -1;
        state->switched_off = cycle;
        if (!ctrl_possible(1, 1, cycle)) {
          power_fail("%lld: bank %d switched off while gating of retired banks is off", cycle, bank);
        }
        if (state->dead) {
          power_fail("%lld: bank %d, which did not come up at boot, switched off", cycle, bank);
        }
      }
    } else {
      power_log(&power.wakes, &power.wake_count, &power.wake_capacity, cycle, 1);
      if (before.ret) {
        power_woken(bank, cycle);
      } else {
        state->switched_off = -1;
        if (!ctrl_possible(1, 0, cycle)) {
          power_fail("%lld: retired bank %d switched on while gating of retired banks is on", cycle, bank);
        }
      }
    }
  }

  if (ack != before.ack) {
    if (!power.phase_started || in_phase(cycle)) {
      /* the phase takes the state at its start, and follows the changes after it */
      if (power.phase_started) {
        phase_ack(bank, ack, cycle);
      }
    } else if (state->error == 1 || state->dead) {
      /* a bank with an error keeps its request and reports nothing more */
      power.stats[MODEL_PWR_LATER_CHANGES]++;
    } else if (ack == req) {
      if (state->edge_open) {
        /* the answer against the timeout, seen two or three cycles after the pin */
        if (cycle + PWR_SYNC_MIN > state->edge + state->edge_timeout_max + PWR_SLACK) {
          power_error(bank, req ? (int)PCS_POWER_ERR_TIMEOUT_ENTER : (int)PCS_POWER_ERR_TIMEOUT_LEAVE,
                      state->edge + state->edge_timeout_max, 1);
        } else if (cycle + PWR_SYNC_MAX >= state->edge + state->edge_timeout_min - PWR_SLACK) {
          power_error(bank, req ? (int)PCS_POWER_ERR_TIMEOUT_ENTER : (int)PCS_POWER_ERR_TIMEOUT_LEAVE,
                      state->edge + state->edge_timeout_min, 0);
        }
        state->edge_open = 0;
      }
    } else {
      state->spurious_at = cycle;
      state->spurious_value = ack;
    }
  }
}
/* armings, from ROT_STATUS and BANK_STATE reads and from the exchanges of the snapshots */

static int ue_known(int bank) {
  size_t index;
  for (index = 0; index < model.slot_count; index++) {
    const slot_t *slot = model.slots[index];
    if (slot->reports_bank_ue > 0 && (slot->bank < 0 || slot->bank == bank)) {
      return 1;
    }
  }
  return 0;
}

/* the armed bank may have been suspect: an uncorrectable error or a power error in service */
static int suspect_possible(int bank) {
  const power_bank_t *state = &power.bank[bank];
  return state->suspect_seen || ue_known(bank) ||
         (state->error && !state->error_boot && state->error_reason == (int)PCS_POWER_ERR_RISE_ON);
}

static void pace_judge(arming_t *next) {
  arming_t *previous = next > power.armings ? next - 1 : NULL;
  long long start = previous != NULL ? previous->lo + 1 : power.boot_done;
  long long timer;
  long long pace;
  if (start < 0) {
    return;
  }
  /* the timer runs from the previous arming and meets the pace in force at this one */
  timer = next->hi - start;
  pace = pace_bound(next->lo, next->hi, 0);
  if (model.verbose > 0) {
    printf("model: arming of bank %d after %lld and by %lld%s, at most %lld cycles after the previous one, pace %lld\n",
           next->bank, next->lo, next->hi, next->inferred ? " (from its exchange)" : "", timer, pace);
  }
  if (pace == 0) {
    return;
  }
  power.stats[MODEL_PWR_PACE_CHECKS]++;
  if (timer >= pace - PWR_PACE_SLACK) {
    return;
  }
  if (suspect_possible(next->bank)) {
    next->suspect = 1;
    return;
  }
  next->pending_pace = 1;
  next->pace_timer = timer;
  next->pace_min = pace;
}

/* an early arming is a fault once the armed bank is known not to have been suspect */
static void pace_resolve(int bank, int suspect, long long cycle) {
  size_t index;
  for (index = 0; index < power.arming_count; index++) {
    arming_t *arming = &power.armings[index];
    if (!arming->pending_pace || arming->bank != bank || cycle < arming->hi - PWR_PACE_SLACK) {
      continue;
    }
    arming->pending_pace = 0;
    if (suspect) {
      arming->suspect = 1;
    } else {
      power_fail("%lld: bank %d armed at most %lld cycles after the previous arming, with a pace of %lld and "
                 "the bank not suspect",
                 arming->hi, bank, arming->pace_timer, arming->pace_min);
    }
  }
}

static arming_t *arming_new(int bank, long long lo, long long hi, int inferred) {
  arming_t *next;
  power.armings = (arming_t *)grow(power.armings, &power.arming_capacity, power.arming_count + 1, sizeof(arming_t));
  next = &power.armings[power.arming_count++];
  memset(next, 0, sizeof(*next));
  next->bank = bank;
  next->lo = lo;
  next->hi = hi;
  next->last_seen = hi;
  next->ended = -1;
  next->chosen = -1;
  next->chosen_first = -1;
  next->chosen_last = -1;
  next->inferred = inferred;
  power.stats[MODEL_PWR_ARMINGS]++;
  pace_judge(next);
  return next;
}

/* the last cycle seen without this arming; an arming found from an exchange takes only what was seen
   before the snapshot ahead of it, because later reads may already follow the exchange */
static long long arming_floor(int bank, int inferred) {
  arming_t *last = arming_last();
  long long lo = inferred ? power.none_seen_before : power.none_seen;
  if (power.bank[bank].not_armed_seen > lo) lo = power.bank[bank].not_armed_seen;
  if (last != NULL && last->last_seen > lo) lo = last->last_seen;
  if (power.boot_done > lo) lo = power.boot_done;
  return lo;
}

static void arming_seen(int bank, long long cycle) {
  arming_t *open = arming_open();
  if (open != NULL && open->bank == bank) {
    open->last_seen = cycle;
    return;
  }
  if (open != NULL) {
    open->ended = cycle;
  }
  arming_new(bank, arming_floor(bank, 0), cycle, 0);
}

/* a woken spare stays chosen through its check; judged on each view of the choice */
static void wake_choice(int chosen, long long cycle) {
  int bank;
  for (bank = 0; bank < power.banks; bank++) {
    power_bank_t *state = &power.bank[bank];
    if (state->wake < 0 || cycle - state->wake < PWR_WAKE_LIMIT || cycle - state->wake > PWR_CHOICE_HOLD ||
        state->wake_judged & 2) {
      continue;
    }
    state->wake_judged |= 2;
    if (chosen != bank && state->error == 0 && ctrl_held(0, 1, state->wake - PWR_SLACK) &&
        rotation_held(1, state->wake - PWR_SLACK)) {
      if (chosen < 0) {
        power_fail("%lld: bank %d woken at %lld with no bank armed", cycle, bank, state->wake);
      } else {
        power_fail("%lld: bank %d woken at %lld, while bank %d is chosen", cycle, bank, state->wake, chosen);
      }
    }
  }
}

static void arming_none(long long cycle) {
  arming_t *open = arming_open();
  if (open != NULL) {
    open->ended = cycle;
  }
  power.none_seen = cycle;
  wake_choice(-1, cycle);
}

static void arming_not(int bank, long long cycle) {
  arming_t *open = arming_open();
  if (open != NULL && open->bank == bank && cycle > open->last_seen) {
    open->ended = cycle;
  }
  power.bank[bank].not_armed_seen = cycle;
}

static void choice_seen(int spare, long long cycle) {
  arming_t *open = arming_open();
  power_bank_t *state;
  const pin_state_t *pins;
  if (open == NULL || spare < 0 || spare >= power.banks) {
    return;
  }
  state = &power.bank[spare];
  if (open->chosen != spare) {
    open->chosen = spare;
    open->chosen_first = cycle;
  }
  open->chosen_last = cycle;
  if (state->gated >= open->chosen_first && state->gated <= cycle) {
    power_fail("%lld: bank %d put into retention while it was the chosen spare, seen chosen at %lld and %lld",
               state->gated, spare, open->chosen_first, cycle);
    state->gated = -1;
  }
  if (power.choice_count < PWR_MAX_CHOICES) {
    power.choices[power.choice_count].cycle = cycle;
    power.choices[power.choice_count].spare = spare;
    power.choices[power.choice_count].arming = (size_t)(open - power.armings);
    power.choice_count++;
  }
  pins = pin_now(spare);
  if (power.tracking && pins->req && pins->ack && state->error == 0 && state->wake_due < 0) {
    long long ready = pins->cycle + PWR_SYNC_MAX;
    state->wake_due = (ready > cycle ? ready : cycle) + PWR_WAKE_LIMIT;
  }
  wake_choice(spare, cycle);
}

/* register reads */

static void power_read_rot_status(unsigned value, long long cycle) {
  int armed = (int)((value >> PCS_ROT_STATUS_ARMED_SHIFT) & 1u);
  int bank = (int)field(value, PCS_ROT_STATUS_ARMED_BANK_SHIFT, PCS_ROT_STATUS_ARMED_BANK_WIDTH);
  int chosen = (int)((value >> PCS_ROT_STATUS_CHOSEN_SHIFT) & 1u);
  int spare = (int)field(value, PCS_ROT_STATUS_CHOSEN_BANK_SHIFT, PCS_ROT_STATUS_CHOSEN_BANK_WIDTH);
  power.tests_done = field(value, PCS_ROT_STATUS_TESTS_DONE_SHIFT, PCS_ROT_STATUS_TESTS_DONE_WIDTH);
  if (!armed) {
    arming_none(cycle);
    return;
  }
  if (bank >= power.banks) {
    power_fail("%lld: ROT_STATUS shows bank %d armed", cycle, bank);
    return;
  }
  arming_seen(bank, cycle);
  if (!chosen) {
    /* a spare is chosen within four cycles of the arming when one is certainly ready */
    arming_t *open = arming_open();
    int other;
    if (open == NULL || open->chosen >= 0 || open->hi > cycle - 2 * PWR_SLACK) {
      return;
    }
    for (other = 0; other < power.banks; other++) {
      const power_bank_t *state = &power.bank[other];
      if (state->role == (int)PCS_ROLE_READY && state->ready_from >= 0 && state->ready_from <= open->lo &&
          state->error == 0 && state->wake < state->ready_from && other != bank) {
        power_fail("%lld: bank %d armed since %lld or earlier without a chosen spare, while spare %d is ready", cycle,
                   bank, open->hi, other);
        open->chosen = other;
        return;
      }
    }
  } else {
    if (spare >= power.banks || spare == bank) {
      power_fail("%lld: ROT_STATUS shows bank %d chosen for bank %d", cycle, spare, bank);
      return;
    }
    choice_seen(spare, cycle);
  }
}

static void power_read_bank_state(int bank, unsigned value, long long cycle) {
  int suspect = (int)((value >> PCS_BANK_STATE_SUSPECT_SHIFT) & 1u);
  unsigned role = rot_role(value);
  if (role == PCS_ROLE_RETIRED && power.bank[bank].retired_read < 0) {
    power.bank[bank].retired_read = cycle;
  }
  if ((value >> PCS_BANK_STATE_ARMED_SHIFT) & 1u) {
    arming_seen(bank, cycle);
  } else if (role <= PCS_ROLE_READOUT) {
    arming_not(bank, cycle);
  }
  if (role <= PCS_ROLE_READOUT) {
    power.bank[bank].suspect_seen |= suspect;
    pace_resolve(bank, suspect || (power.bank[bank].error && power.bank[bank].error_reason == (int)PCS_POWER_ERR_RISE_ON &&
                                   !power.bank[bank].error_boot),
                 cycle);
  }
}

/* one BANK_POWER value against the pins and the errors, read in the given cycle */
static void power_read_bank_power(int bank, unsigned value, long long cycle) {
  power_bank_t *state = &power.bank[bank];
  unsigned shown = field(value, PCS_BANK_POWER_STATE_SHIFT, PCS_BANK_POWER_STATE_WIDTH);
  int mode = (int)((value >> PCS_BANK_POWER_RET_SHIFT) & 1u);
  int fault = (int)((value >> PCS_BANK_POWER_FAULT_SHIFT) & 1u);
  int suspect = (int)((value >> PCS_BANK_POWER_SUSPECT_SHIFT) & 1u);
  int state_ok = 0;
  int mode_ok = 0;
  long long cycle_back;

  if ((value >> PCS_BANK_POWER_CHOSEN_SHIFT) & 1u) {
    choice_seen(bank, cycle);
  }
  if (suspect && state->role >= 0 && state->role <= (int)PCS_ROLE_READOUT) {
    state->suspect_seen = 1;
    pace_resolve(bank, 1, cycle);
  }
  if (!power.tracking || power_in_reset(cycle) || cycle < model.release + PWR_READ_SLACK) {
    return;
  }
  for (cycle_back = cycle - PWR_READ_SLACK; cycle_back <= cycle; cycle_back++) {
    const pin_state_t *pins = pin_at(bank, cycle_back);
    int sync;
    for (sync = PWR_SYNC_MIN; sync <= PWR_SYNC_MAX; sync++) {
      int ack = pin_at(bank, cycle_back - sync)->ack;
      unsigned expected = pins->req ? (ack ? PCS_POWER_OFF : PCS_POWER_ENTERING) : (ack ? PCS_POWER_LEAVING : PCS_POWER_ON);
      state_ok |= expected == shown;
    }
    mode_ok |= pins->ret == mode || (!pins->req && !pin_at(bank, cycle_back - PWR_SYNC_MIN)->ack);
  }
  if (!state_ok) {
    power_fail("%lld: BANK_POWER[%d] shows state %u, the pins give %s", cycle, bank, shown,
               pin_now(bank)->req ? (pin_now(bank)->ack ? "off" : "entering") : (pin_now(bank)->ack ? "leaving" : "on"));
  }
  if (!mode_ok) {
    power_fail("%lld: BANK_POWER[%d] shows mode %d, the pin is %d", cycle, bank, mode, pin_now(bank)->ret);
  }
  if (state->error == 1 && !fault && state->error_cycle + PWR_ERROR_LATENCY < cycle) {
    power_fail("%lld: BANK_POWER[%d] shows no fault after the power error at %lld (reason %d)", cycle, bank,
               state->error_cycle, state->error_reason);
  }
  if (state->error == 0 && state->spurious_at < 0 && fault &&
      !(state->edge_open && cycle + PWR_SYNC_MIN >= state->edge + state->edge_timeout_min - PWR_SLACK)) {
    power_fail("%lld: BANK_POWER[%d] shows a fault the pins do not explain", cycle, bank);
  }
  if (suspect && !(state->error && state->error_reason == (int)PCS_POWER_ERR_RISE_ON) && state->spurious_at < 0) {
    power_fail("%lld: BANK_POWER[%d] shows the bank suspect without an acknowledge rising in service", cycle, bank);
  }
}

/* counters and pace registers; returns 1 when the value is wrong */
static int power_read_value(int reg, unsigned value, long long cycle) {
  long long least;
  long long most;
  size_t index;
  switch (reg) {
    case REG_PWR_GATINGS:
    case REG_PWR_WAKES: {
      const power_event_t *events = reg == REG_PWR_GATINGS ? power.gatings : power.wakes;
      size_t count = reg == REG_PWR_GATINGS ? power.gating_count : power.wake_count;
      if (!power.tracking) return 0;
      least = power_count(events, count, cycle - PWR_READ_SLACK, 1);
      most = power_count(events, count, cycle, 1);
      break;
    }
    case REG_PWR_ERRORS:
      if (!power.tracking) return 0;
      least = power_count(power.errors, power.error_count, cycle - PWR_ERROR_LATENCY, 0);
      most = power_count(power.errors, power.error_count, cycle, 1);
      break;
    case REG_PWR_WAKE_FAILS:
      if (!power.tracking) return 0;
      least = 0;
      most = power_count(power.wake_fails, power.wake_fail_count, cycle, 1);
      break;
    case REG_PACE_STATUS:
      for (index = 0; index < power.pace_count; index++) {
        long long end = index + 1 < power.pace_count ? power.paces[index + 1].cycle + PWR_READ_SLACK : (1ll << 62);
        if (end >= cycle && power.paces[index].cycle <= cycle &&
            ((long long)value == power.paces[index].least || (long long)value == power.paces[index].largest)) {
          return 0;
        }
      }
      return power.pace_count > 0 || value != 0;
    case REG_PACE_SLOT: {
      long long length = value & ((1u << PCS_PACE_SLOT_CYCLES_WIDTH) - 1u);
      int measured = (int)((value >> PCS_PACE_SLOT_MEASURED_SHIFT) & 1u);
      if (cycle - power.measure_changed <= PWR_READ_SLACK) return 0;
      if (measured == power.measured_valid && (!measured || length == power.measured)) return 0;
      return !(power.alternative_valid && measured == power.alternative_measured &&
               (!measured || length == power.alternative));
    }
    default:
      return 0;
  }
  return (long long)value < least || (long long)value > most;
}
/* judgements on a stable snapshot of the roles, before it becomes the last one */

static int older_spare(unsigned seq, unsigned other_seq, int bank, int other) {
  int difference = (int16_t)(uint16_t)(other_seq - seq);
  return difference > 0 || (difference == 0 && bank < other);
}

/* spares certainly ready, without a power error or a wake, from before a cycle to this snapshot */
static int definite_candidate(int bank, long long before, const unsigned *states) {
  const power_bank_t *state = &power.bank[bank];
  return rot_role(states[bank]) == PCS_ROLE_READY && state->ready_from >= 0 && state->ready_from <= before &&
         state->error == 0 && state->wake < state->ready_from;
}

static void judge_choice(int spare, long long before, const unsigned *states, long long cycle, const char *what) {
  int bank;
  for (bank = 0; bank < power.banks; bank++) {
    if (bank != spare && definite_candidate(bank, before, states) &&
        older_spare(rot_seq(states[bank]), rot_seq(states[spare]), bank, spare)) {
      power_fail("%lld: bank %d %s, while bank %d, ready since %lld with test_seq %u against %u, passed its test first",
                 cycle, spare, what, bank, power.bank[bank].ready_from, rot_seq(states[bank]), rot_seq(states[spare]));
      return;
    }
  }
}

static void power_judge_snapshot(const unsigned *last, const unsigned *now, long long first_cycle, long long cycle) {
  int ready_before = 0;
  int ready_after = 0;
  int newly_retired = 0;
  int bank;
  int other;
  int index;

  if (power.boot_done < 0 || first_cycle < power.boot_done) {
    return;
  }

  /* spares and the choices seen since the last snapshot */
  for (index = 0; index < power.choice_count; index++) {
    const choice_t *choice = &power.choices[index];
    const arming_t *arming = &power.armings[choice->arming];
    unsigned role = rot_role(now[choice->spare]);
    if (role == PCS_ROLE_READY || role <= PCS_ROLE_READOUT) {
      judge_choice(choice->spare, arming->lo, now, choice->cycle, "chosen");
      power.stats[MODEL_PWR_CHOICES]++;
    }
  }
  power.choice_count = 0;

  for (bank = 0; bank < power.banks; bank++) {
    power_bank_t *state = &power.bank[bank];
    unsigned role = rot_role(now[bank]);
    unsigned was = rot_role(last[bank]);
    unsigned seq = rot_seq(now[bank]);
    ready_before += was == PCS_ROLE_READY || was == PCS_ROLE_TESTING;
    ready_after += role == PCS_ROLE_READY || role == PCS_ROLE_TESTING;

    /* exchanges: a bank leaves service and a spare takes its role and owner */
    if (was <= PCS_ROLE_READOUT && role > PCS_ROLE_READOUT) {
      int spare = -1;
      arming_t *arming = NULL;
      size_t search;
      for (other = 0; other < power.banks; other++) {
        if (rot_role(now[other]) == was && rot_role(last[other]) > PCS_ROLE_READOUT &&
            field(now[other], PCS_BANK_STATE_OWNER_SHIFT, PCS_BANK_STATE_OWNER_WIDTH) ==
                field(last[bank], PCS_BANK_STATE_OWNER_SHIFT, PCS_BANK_STATE_OWNER_WIDTH)) {
          spare = other;
        }
      }
      /* the arming of this stay in service, also one seen before a boundary of its channel changed the
         bank between accumulate and readout */
      for (search = power.arming_count; search > 0; search--) {
        if (power.armings[search - 1].bank == bank && power.armings[search - 1].hi > state->out_of_service_seen) {
          arming = &power.armings[search - 1];
          break;
        }
      }
      if (arming == NULL) {
        arming_t *open = arming_open();
        if (open != NULL) {
          open->ended = cycle;
        }
        arming = arming_new(bank, arming_floor(bank, 1), cycle, 1);
      }
      if (arming->ended < 0) {
        arming->ended = cycle;
      }
      if (state->error == 1 && !state->error_boot && state->error_cycle + PWR_ERROR_LATENCY < rotation.last_first &&
          role == PCS_ROLE_TESTING) {
        power_fail("%lld: bank %d left service into testing after its power error at %lld; it must be retired", cycle,
                   bank, state->error_cycle);
      }
      if (spare >= 0) {
        power.stats[MODEL_PWR_EXCHANGES]++;
        if (arming->chosen >= 0 && arming->chosen != spare && power.bank[arming->chosen].error == 0 &&
            rot_role(now[arming->chosen]) == PCS_ROLE_READY && power.bank[arming->chosen].wake < arming->chosen_first) {
          power_fail("%lld: bank %d exchanged for spare %d, while spare %d was chosen", cycle, bank, spare, arming->chosen);
        } else {
          judge_choice(spare, arming->lo, now, cycle, "used in an exchange");
        }
      }
    }

    /* a bank with a power error */
    if (state->error == 1 && !state->error_boot && !state->dead) {
      if (role == PCS_ROLE_READY && state->error_role == (int)PCS_ROLE_READY &&
          state->error_cycle + PWR_ERROR_LATENCY < first_cycle) {
        power_fail("%lld: ready spare %d still ready after its power error at %lld", cycle, bank, state->error_cycle);
      }
      if (role == PCS_ROLE_RETIRED && !state->retire_expected && state->error_role != (int)PCS_ROLE_RETIRED &&
          !(state->retired_seen >= 0 && state->retired_seen < state->error_cycle)) {
        power_report((int)PCS_CLASS_RETIRE, bank, 0, -1);
        state->retire_expected = 1;
        newly_retired = 1;
      }
    }

    /* no access while the request is high: only spares and retired banks are gated */
    if (power.tracking && req_held(bank, 1, first_cycle - PWR_SYNC_MIN, cycle)) {
      const pin_state_t *pins = pin_now(bank);
      if (role <= PCS_ROLE_TESTING) {
        power_fail("%lld: bank %d in role %u with its power request high", cycle, bank, role);
      } else if (!pins->ret && role != PCS_ROLE_RETIRED) {
        power_fail("%lld: bank %d switched off in role %u", cycle, bank, role);
      } else if (pins->ret && role != PCS_ROLE_READY && !(role == PCS_ROLE_RETIRED && state->error)) {
        power_fail("%lld: bank %d in retention in role %u", cycle, bank, role);
      }
    }

    /* the outcome of a wake check */
    if (state->wake >= 0 && !(state->wake_judged & 1) && first_cycle > state->wake + PWR_CHECK_MIN &&
        state->error == 0 && state->wake_outcome >= 0) {
      int back = role == PCS_ROLE_READY || role <= PCS_ROLE_READOUT;
      if (state->wake_outcome == 1) {
        if (role == PCS_ROLE_RETIRED) {
          power_fail("%lld: bank %d retired after a wake check that the model expects to pass", cycle, bank);
          state->wake_judged |= 1;
        } else if (back) {
          if (seq != state->wake_seq) {
            power_fail("%lld: bank %d back with test_seq %u after a wake check that the model expects to pass, "
                       "test_seq was %u",
                       cycle, bank, seq, state->wake_seq);
          }
          state->wake_judged |= 1;
        }
      } else if (role == PCS_ROLE_RETIRED || (back && seq != state->wake_seq)) {
        state->wake_judged |= 1;
      } else if (back) {
        power_fail("%lld: bank %d passed its wake check, the model expects a failure at word %d", cycle, bank,
                   state->wake_first_fail);
        state->wake_judged |= 1;
      }
    }

    /* retired banks without an error are switched off */
    if (power.tracking && role == PCS_ROLE_RETIRED && state->error == 0 && !state->dead && state->off_due < 0 &&
        state->switched_off < 0 && ctrl_held(1, 1, first_cycle) && !pin_now(bank)->req) {
      state->off_due = cycle + PWR_OFF_LIMIT;
    }

    /* what the bank map asks, when the snapshot has BANK_POWER */
    if ((power.snapshot_power_mask >> bank) & 1ull) {
      unsigned want = field(power.snapshot_power[bank], PCS_BANK_POWER_WANT_SHIFT, PCS_BANK_POWER_WANT_WIDTH);
      if ((role <= PCS_ROLE_TESTING && want != PCS_WANT_ON) || (role == PCS_ROLE_READY && want == PCS_WANT_OFF) ||
          (role == PCS_ROLE_RETIRED && want == PCS_WANT_RETAIN) || want > PCS_WANT_OFF) {
        power_fail("%lld: BANK_POWER[%d] asks for %u in role %u", cycle, bank, want, role);
      }
      power_read_bank_power(bank, power.snapshot_power[bank], cycle);
    }

    /* the role as it stands */
    if (role == PCS_ROLE_READY) {
      if (was != PCS_ROLE_READY || state->ready_from < 0) {
        state->ready_from = cycle;
      }
    } else {
      state->ready_from = -1;
      state->not_ready_seen = cycle;
    }
    if (role == PCS_ROLE_RETIRED && state->retired_seen < 0) {
      state->retired_seen = cycle;
    }
    if (role > PCS_ROLE_READOUT) {
      state->suspect_seen = 0;
      state->out_of_service_seen = cycle;
    }
    if (role != was || state->role < 0) {
      state->role_seen = cycle;
      if (model.verbose > 1) {
        printf("model: %lld bank %d seen in role %u, was %u\n", cycle, bank, role, was);
      }
    }
    state->role = (int)role;
    state->owner = (int)field(now[bank], PCS_BANK_STATE_OWNER_SHIFT, PCS_BANK_STATE_OWNER_WIDTH);
    state->test_seq = seq;
  }
  /* one chosen spare at most */
  {
    int chosen = 0;
    for (bank = 0; bank < power.banks; bank++) {
      chosen += ((power.snapshot_power_mask >> bank) & 1ull) &&
                ((power.snapshot_power[bank] >> PCS_BANK_POWER_CHOSEN_SHIFT) & 1u);
    }
    if (chosen > 1) {
      power_fail("%lld: %d banks show BANK_POWER.chosen in one stable snapshot", cycle, chosen);
    }
  }
  power.snapshot_power_mask = 0;
  power.none_seen_before = power.none_seen;

  /* a ready spare and an expired pace make an arming, so two snapshots without one and without an
     exchange between them are a fault once the pace has long expired */
  {
    int armed = 0;
    int changed = 0;
    int in_service = 0;
    int spare = -1;
    arming_t *last_arming = arming_last();
    long long since = last_arming != NULL ? last_arming->hi : power.boot_done;
    long long previous = rotation.last_cycle;
    for (bank = 0; bank < power.banks; bank++) {
      armed |= (int)(((now[bank] | last[bank]) >> PCS_BANK_STATE_ARMED_SHIFT) & 1u);
      changed |= rot_role(now[bank]) != rot_role(last[bank]);
      in_service += rot_role(now[bank]) <= PCS_ROLE_READOUT;
      if (rot_role(now[bank]) == PCS_ROLE_READY && rot_role(last[bank]) == PCS_ROLE_READY && power.bank[bank].error == 0 &&
          power.bank[bank].ready_from >= 0 && power.bank[bank].ready_from <= previous &&
          power.bank[bank].wake < power.bank[bank].ready_from) {
        spare = bank;
      }
    }
    if (!armed && !changed && in_service > 0 && spare >= 0 && !rotation.from_reset && rotation_held(1, previous) &&
        since >= 0 && since + pace_bound(since, first_cycle, 1) + PWR_ARMING_SLACK < first_cycle &&
        previous + PWR_ARMING_SLACK < first_cycle && power.arming_missed != since) {
      power.arming_missed = since;
      power_fail("%lld: no bank armed while spare %d has been ready since %lld and the pace of at most %lld cycles "
                 "has run since %lld",
                 cycle, spare, power.bank[spare].ready_from, pace_bound(since, first_cycle, 1), since);
    }
  }

  /* the last spare lost to a power error stops rotation */
  if (newly_retired && ready_after == 0 && ready_before > 0 && !power.no_spare_expected) {
    power_report((int)PCS_CLASS_NO_SPARE, 0, 0, -1);
    power.no_spare_expected = 1;
  }
}

/* the invalid-point flag of a packet from a bank whose power was lost in service: 0 never suspect,
   1 certainly, 2 either */
static int power_packet_suspect(const slot_t *slot, long long cycle) {
  int result = 0;
  int bank;
  for (bank = 0; bank < power.banks; bank++) {
    const power_bank_t *state = &power.bank[bank];
    if (!state->error || state->error_boot || state->error_reason != (int)PCS_POWER_ERR_RISE_ON ||
        state->error_cycle > cycle) {
      continue;
    }
    if (slot->bank >= 0 ? slot->bank != bank : (state->role >= 0 && state->owner != slot->channel && state->role <= (int)PCS_ROLE_READOUT)) {
      continue;
    }
    if (slot->bank == bank && state->error == 1 && state->error_cycle + PWR_ERROR_LATENCY < cycle &&
        (state->error_role == (int)PCS_ROLE_ACCUMULATE || state->error_role == (int)PCS_ROLE_READOUT)) {
      return 1;
    }
    result = 2;
  }
  return result;
}
/* set-up, reset and the testbench's calls */

static void power_reset(void) {
  int banks = power.banks;
  int tracking = power.tracking;
  int selftest = power.selftest;
  int violations = power.violations;
  long long stats[MODEL_PWR_VALUES];
  static power_bank_t saved[PWR_MAX_BANKS];
  int bank;

  memcpy(stats, power.stats, sizeof(stats));
  memcpy(saved, power.bank, sizeof(saved));
  free(power.gatings);
  free(power.wakes);
  free(power.errors);
  free(power.wake_fails);
  free(power.paces);
  free(power.armings);
  memset(&power, 0, sizeof(power));
  power.banks = banks;
  power.tracking = tracking;
  power.selftest = selftest;
  power.violations = violations;
  memcpy(power.stats, stats, sizeof(stats));
  power.stats[MODEL_PWR_LATER_CHANGES] = 0;
  power.now = -1;
  power.active_ctrl = PCS_ACTIVE_PWR_CTRL_RESET;
  power.old_ctrl = PCS_ACTIVE_PWR_CTRL_RESET;
  power.active_pace = PCS_PWR_PACE_RESET;
  power.active_timeout = PCS_PWR_TIMEOUT_RESET;
  power.old_timeout = PCS_PWR_TIMEOUT_RESET;
  power.config_changed = PWR_LONG_AGO;
  power.measure_channel = -1;
  power.measure_start = -1;
  power.measure_changed = PWR_LONG_AGO;
  power.phase_end = -1;
  power.boot_done = -1;
  power.early_edge = -1;
  power.none_seen = -1;
  power.none_seen_before = -1;
  power.arming_missed = -1;
  pace_update(PWR_LONG_AGO);

  /* the pins and the faults of the memories outlive a reset of the block */
  for (bank = 0; bank < PWR_MAX_BANKS; bank++) {
    power_bank_t *state = &power.bank[bank];
    state->pins = saved[bank].pins;
    state->pin_count = saved[bank].pin_count;
    state->pin_capacity = saved[bank].pin_capacity;
    memcpy(state->faults, saved[bank].faults, sizeof(state->faults));
    state->fault_count = saved[bank].fault_count;
    memcpy(state->flip_word, saved[bank].flip_word, sizeof(state->flip_word));
    memcpy(state->flip_mask, saved[bank].flip_mask, sizeof(state->flip_mask));
    state->flips = saved[bank].flips;
    state->edge = -1;
    state->role = -1;
    state->role_seen = -1;
    state->out_of_service_seen = -1;
    state->ready_from = -1;
    state->not_ready_seen = -1;
    state->not_armed_seen = -1;
    state->retired_seen = -1;
    state->retired_read = -1;
    state->gated = -1;
    state->wake = -1;
    state->wake_outcome = -2;
    state->wake_first_fail = -1;
    state->wake_due = -1;
    state->off_due = -1;
    state->switched_off = -1;
    state->spurious_at = -1;
    state->error_cycle = -1;
    state->dead_cycle = -1;
    state->phase_high_since = -1;
    state->phase_low_since = -1;
  }
}

static void power_setup(int banks) {
  int bank;
  for (bank = 0; bank < PWR_MAX_BANKS; bank++) {
    free(power.bank[bank].pins);
    power.bank[bank].pins = NULL;
    power.bank[bank].pin_count = 0;
    power.bank[bank].pin_capacity = 0;
    power.bank[bank].fault_count = 0;
    power.bank[bank].flips = 0;
  }
  power.banks = banks > PWR_MAX_BANKS ? PWR_MAX_BANKS : banks;
  memset(power.stats, 0, sizeof(power.stats));
  power.violations = 0;
  power_reset();
  for (bank = 0; bank < PWR_MAX_BANKS; bank++) {
    power_bank_t *state = &power.bank[bank];
    state->pins = (pin_state_t *)grow(NULL, &state->pin_capacity, 1, sizeof(pin_state_t));
    state->pins[0].cycle = PWR_LONG_AGO;
    state->pins[0].req = 0;
    state->pins[0].ret = 0;
    state->pins[0].ack = 0;
    state->pin_count = 1;
  }
}

static void power_boot_done(long long cycle) {
  int bank;
  power.boot_done = cycle;
  power_advance(cycle);
  if (!power.tracking) {
    return;
  }
  if (power.early_edge >= 0 && power.early_edge < cycle - PWR_OFF_LIMIT) {
    power_fail("%lld: bank %d power request changed before the roles were assigned", power.early_edge,
               power.early_bank);
  }
  /* retired at boot, except the banks that did not come up: switched off after role assignment */
  for (bank = 0; bank < power.banks; bank++) {
    power_bank_t *state = &power.bank[bank];
    if (pcs_boot_retired(bank) && !state->dead && state->switched_off < 0 && gate_retired(power.active_ctrl)) {
      state->off_due = cycle + PWR_OFF_LIMIT;
    }
    if (state->dead && pin_now(bank)->req) {
      power_fail("%lld: bank %d did not come up at boot and its request is high", cycle, bank);
    }
  }
}

static void power_finalize(void) {
  size_t index;
  for (index = 0; index < power.arming_count; index++) {
    arming_t *arming = &power.armings[index];
    if (arming->pending_pace) {
      pace_resolve(arming->bank, suspect_possible(arming->bank), arming->hi);
    }
  }
}

void pcs_model_power_track(int enable) { power.tracking = enable != 0; }

void pcs_model_power_snapshot(int bank, int value) {
  if (bank < 0 || bank >= power.banks) {
    pcs_model_fail("BANK_POWER snapshot of bank %d", bank);
    return;
  }
  power.snapshot_power[bank] = (unsigned)value;
  power.snapshot_power_mask |= 1ull << bank;
}

int pcs_model_power_retention_flip(int bank, int word, long long mask) {
  power_bank_t *state;
  if (bank < 0 || bank >= power.banks || word < 0 || word >= MARCH_PHYS_WORDS) {
    pcs_model_fail("retention flip of bank %d word %d", bank, word);
    return 0;
  }
  state = &power.bank[bank];
  if (state->flips >= PWR_MAX_FLIPS) {
    pcs_model_fail("more than %d retention flips in bank %d", PWR_MAX_FLIPS, bank);
    return 0;
  }
  state->flip_word[state->flips] = word;
  state->flip_mask[state->flips] = (uint64_t)mask & SECDED_WORD_MASK;
  state->flips++;
  return 1;
}

int pcs_model_power_fault(int bank, int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                          int value, long long cycles) {
  power_bank_t *state;
  march_fault_t *fault;
  static march_bank_t check;
  if (bank < 0 || bank >= power.banks || power.bank[bank].fault_count >= PWR_MAX_FAULTS) {
    pcs_model_fail("runtime fault in bank %d refused", bank);
    return 0;
  }
  state = &power.bank[bank];
  fault = &state->faults[state->fault_count];
  fault->kind = kind;
  fault->addr = addr;
  fault->bit_index = bit_index;
  fault->partner_addr = partner_addr;
  fault->partner_bit = partner_bit;
  fault->trigger = trigger & 1;
  fault->value = value & 1;
  fault->cycles = cycles;
  march_bank_init(&check);
  if (!march_bank_add_fault(&check, fault)) {
    return 0;
  }
  state->fault_count++;
  return 1;
}

int pcs_model_power_expect_wake(int bank, long long idle) {
  int first_fail;
  if (bank < 0 || bank >= power.banks) {
    return -1;
  }
  return wake_predict(bank, idle, idle, &first_fail);
}

int pcs_model_power_wake_first_fail(int bank) {
  int first_fail = -1;
  if (bank < 0 || bank >= power.banks) {
    return -1;
  }
  if (power.bank[bank].wake_outcome >= -1) {
    return power.bank[bank].wake_first_fail;
  }
  wake_predict(bank, 0, 0, &first_fail);
  return first_fail;
}

int pcs_model_power_expect_choice(void) {
  int best = -1;
  int bank;
  for (bank = 0; bank < power.banks; bank++) {
    const power_bank_t *state = &power.bank[bank];
    if (state->role == (int)PCS_ROLE_READY && state->error == 0 &&
        (best < 0 || older_spare(state->test_seq, power.bank[best].test_seq, bank, best))) {
      best = bank;
    }
  }
  return best;
}

/* the power of every bank against its role in the last snapshot, for a block at rest */
int pcs_model_power_expect_rest(void) {
  int before = power.violations;
  long long now = power.now;
  arming_t *last = arming_last();
  arming_t *open = arming_open();
  long long since = last != NULL ? last->hi : power.boot_done;
  long long pace = pace_bound(now, now, 0);
  int running = pace > 0 && since >= 0 && now - since < pace - PWR_PACE_SLACK;
  int expired = pace == 0 || (since >= 0 && now - (last != NULL ? last->lo : since) > pace + PWR_PACE_SLACK);
  int bank;
  if (!power.tracking) {
    power_fail("power at rest judged without the pins");
    return 1;
  }
  for (bank = 0; bank < power.banks; bank++) {
    const power_bank_t *state = &power.bank[bank];
    const pin_state_t *pins = pin_now(bank);
    int role = state->role;
    int on = !pins->req && !pins->ack;
    int retained = pins->req && pins->ret && pins->ack;
    int off = pins->req && !pins->ret && pins->ack;
    if (state->error || state->dead || role < 0) {
      continue;
    }
    if (role <= (int)PCS_ROLE_TESTING && !on) {
      power_fail("at rest: bank %d in role %d is not on", bank, role);
    } else if (role == (int)PCS_ROLE_RETIRED && gate_retired(power.active_ctrl) && !off) {
      power_fail("at rest: retired bank %d is not switched off", bank);
    } else if (role == (int)PCS_ROLE_RETIRED && !gate_retired(power.active_ctrl) && !on) {
      power_fail("at rest: retired bank %d is not on with gating of retired banks off", bank);
    } else if (role == (int)PCS_ROLE_READY) {
      int chosen = open != NULL && open->chosen == bank;
      if ((chosen || !gate_spares(power.active_ctrl)) && !on) {
        power_fail("at rest: ready spare %d is not on, %s", bank, chosen ? "it is chosen" : "gating of spares is off");
      } else if (!chosen && gate_spares(power.active_ctrl) && running && !expired && !retained) {
        power_fail("at rest: ready spare %d is not in retention while the pace runs", bank);
      }
    }
  }
  return power.violations - before;
}

long long pcs_model_power_value(int which) {
  switch (which) {
    case MODEL_PWR_GATINGS: return (long long)power.gating_count;
    case MODEL_PWR_WAKES: return (long long)power.wake_count;
    case MODEL_PWR_ERRORS: return power_count(power.errors, power.error_count, 1ll << 62, 0);
    case MODEL_PWR_ERRORS_POSSIBLE: return power_count(power.errors, power.error_count, 1ll << 62, 1);
    case MODEL_PWR_WAKE_FAILS: return power_count(power.wake_fails, power.wake_fail_count, 1ll << 62, 0);
    case MODEL_PWR_WAKE_FAILS_POSSIBLE: return power_count(power.wake_fails, power.wake_fail_count, 1ll << 62, 1);
    case MODEL_PWR_PHASE_CYCLES: return power.phase_end >= 0 ? power.phase_end - power.phase_start + 1 : -1;
    case MODEL_PWR_PHASE_LATEST: return power.phase_end >= 0 ? power.phase_latest - power.phase_start + 1 : -1;
    case MODEL_PWR_PHASE_AMBIGUOUS: return power.phase_ambiguous;
    case MODEL_PWR_DEAD_MASK: {
      long long mask = 0;
      int bank;
      for (bank = 0; bank < power.banks; bank++) {
        mask |= (long long)(power.bank[bank].dead != 0) << bank;
      }
      return mask;
    }
    case MODEL_PWR_VIOLATIONS: return power.violations;
    case MODEL_PWR_PACE: return pace_value(0);
    case MODEL_PWR_MEASURED: return power.measured_valid ? power.measured : -1;
    default:
      if (which >= 0 && which < MODEL_PWR_VALUES) return power.stats[which];
      return -1;
  }
}

long long pcs_model_power_error_cycle(int bank) {
  if (bank < 0 || bank >= power.banks || !power.bank[bank].error) {
    return -1;
  }
  return power.bank[bank].error_cycle;
}

int pcs_model_power_error_reason(int bank) {
  if (bank < 0 || bank >= power.banks || !power.bank[bank].error) {
    return 0;
  }
  return power.bank[bank].error_reason;
}

static unsigned power_active_ctrl(void) { return power.active_ctrl; }

static void power_observe_read(int reg, unsigned index, unsigned value, long long cycle) {
  if (power_in_reset(cycle)) {
    return;
  }
  switch (reg) {
    case REG_ROT_STATUS:
      if (power.boot_done >= 0) power_read_rot_status(value, cycle);
      break;
    case REG_BANK_STATE:
      if (power.boot_done >= 0) power_read_bank_state((int)index, value, cycle);
      break;
    case REG_BANK_POWER:
      power_read_bank_power((int)index, value, cycle);
      break;
    case REG_PWR_GATINGS:
    case REG_PWR_WAKES:
    case REG_PWR_WAKE_FAILS:
    case REG_PWR_ERRORS:
    case REG_PACE_STATUS:
    case REG_PACE_SLOT:
      if (power_read_value(reg, value, cycle)) {
        power_fail("%lld: %s reads %u; the model has %lld gatings, %lld wakes, %lld to %lld errors, at most %lld "
                   "failed wake checks, a pace of %lld to %lld and a slot length of %lld",
                   cycle, register_name(reg), value, (long long)power.gating_count, (long long)power.wake_count,
                   power_count(power.errors, power.error_count, cycle, 0),
                   power_count(power.errors, power.error_count, cycle, 1),
                   power_count(power.wake_fails, power.wake_fail_count, cycle, 1), pace_value(0), pace_value(1),
                   power.measured_valid ? power.measured : -1);
      }
      break;
    default:
      break;
  }
}

/* hand-worked cases at four channels and two spares */

static const int pst_banks = 10;
static unsigned pst_states[10];

static unsigned pst_state(unsigned role, unsigned owner, unsigned seq) {
  return (role << PCS_BANK_STATE_ROLE_SHIFT) | (owner << PCS_BANK_STATE_OWNER_SHIFT) | (seq << PCS_BANK_STATE_TEST_SEQ_SHIFT);
}

static void pst_read(unsigned addr, unsigned value, long long cycle) { pcs_model_apb(0, (int)addr, 0, 0, (int)value, 0, cycle); }

static void pst_write(unsigned addr, unsigned value, long long cycle) { pcs_model_apb(1, (int)addr, (int)value, 0xF, 0, 0, cycle); }

/* a sweep of BANK_STATE reads, three cycles each, judged as one snapshot */
static long long pst_snapshot(long long cycle) {
  int bank;
  long long first = cycle;
  for (bank = 0; bank < pst_banks; bank++) {
    pst_read(PCS_BANK_STATE_OFFSET(bank), pst_states[bank], cycle);
    pcs_model_bank_state(bank, (int)pst_states[bank]);
    cycle += 3;
  }
  pcs_model_roles_check(first, cycle);
  return cycle + 3;
}

static unsigned pst_rot(int armed, int bank, int chosen, int spare) {
  return ((unsigned)armed << PCS_ROT_STATUS_ARMED_SHIFT) | (unsigned)bank | ((unsigned)chosen << PCS_ROT_STATUS_CHOSEN_SHIFT) |
         ((unsigned)spare << PCS_ROT_STATUS_CHOSEN_BANK_SHIFT) | (4u << PCS_ROT_STATUS_TESTS_DONE_SHIFT);
}

/* reset, a boot without the test ending at 3,000 with both spares ready and a pace of 100 units */
static void pst_start(int pace) {
  int bank;
  long long cycle;
  pcs_model_configure(4, 2, 0);
  pcs_model_track_boot(1);
  pcs_model_power_track(1);
  power.selftest = 1;
  rotation.selftest = 1;
  for (cycle = 0; cycle < 4; cycle++) {
    pcs_model_reset(cycle);
  }
  rotation.release = 4;
  pcs_model_boot_done(3000);
  for (bank = 0; bank < 8; bank++) {
    pst_states[bank] = pst_state((unsigned)(bank % 2), (unsigned)(bank / 2), 0);
  }
  pst_states[8] = pst_state(PCS_ROLE_READY, 0, 3);
  pst_states[9] = pst_state(PCS_ROLE_READY, 0, 1);
  pst_write(PCS_PWR_CTRL_OFFSET, 3, 3010);
  pst_write(PCS_PWR_PACE_OFFSET, (unsigned)pace, 3013);
  pst_write(PCS_COMMIT_OFFSET, 1, 3016);
  pcs_model_boundary(0, 3100);
  pst_snapshot(3200);
  power.violations = 0;
}

static int pst_check(int failed, int line) {
  if (failed) {
    printf("model power selftest: check at line %d failed\n", line);
  }
  return failed != 0;
}

static int pst_expect(const char *name, int expected) {
  if (power.violations != expected) {
    printf("model power selftest: %s: %d violations, expected %d\n", name, power.violations, expected);
    power.violations = 0;
    return 1;
  }
  power.violations = 0;
  return 0;
}

static void pst_pin(int bank, int req, int ret, int ack, long long cycle) { pcs_model_power_pin(bank, req, ret, ack, cycle); }

static int pst_handshake(void) {
  int failures = 0;

  /* a ready spare into retention and back, bank 9 chosen for the arming of bank 1 */
  pst_start(100);
  pst_pin(8, 1, 1, 0, 3300);
  pst_pin(8, 1, 1, 1, 3320);
  pst_read(PCS_BANK_POWER_OFFSET(8), PCS_POWER_OFF | 1u << PCS_BANK_POWER_RET_SHIFT, 3340);
  pst_read(PCS_PWR_GATINGS_OFFSET, 1, 3343);
  failures += pst_expect("retention of a ready spare", 0);
  pst_read(PCS_BANK_POWER_OFFSET(8), PCS_POWER_ON | 1u << PCS_BANK_POWER_RET_SHIFT, 3350);
  pst_read(PCS_PWR_GATINGS_OFFSET, 2, 3353);
  failures += pst_expect("BANK_POWER on and two gatings for one", 2);

  /* the request falls before the acknowledge has risen */
  pst_start(100);
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 0, 1, 0, 3310);
  failures += pst_expect("wake while entering before the acknowledge", 1);

  /* the mode changes while the bank is off */
  pst_start(100);
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 1, 1, 1, 3320);
  pst_pin(9, 1, 0, 1, 3400);
  failures += pst_expect("mode changed while off", 1);

  /* gating with gating of spares off in force */
  pst_start(100);
  pst_write(PCS_PWR_CTRL_OFFSET, 2, 3300);
  pst_write(PCS_COMMIT_OFFSET, 1, 3303);
  pcs_model_boundary(0, 3400);
  pst_pin(9, 1, 1, 0, 3500);
  failures += pst_expect("gating with gating of spares off", 1);

  /* the power request of a bank in service */
  pst_start(100);
  pst_pin(2, 1, 1, 0, 3300);
  pst_pin(2, 1, 1, 1, 3320);
  pst_snapshot(3400);
  failures += pst_expect("request high on an accumulate bank", 1);
  return failures;
}

static int pst_errors(void) {
  int failures = 0;
  long long cycle;

  /* no acknowledge within the 1,024 cycles of the timeout: a power report of reason 1 */
  pst_start(100);
  pcs_model_report_clear();
  pst_pin(9, 1, 1, 0, 3300);
  pst_read(PCS_PWR_ERRORS_OFFSET, 0, 4000);
  pst_read(PCS_PWR_ERRORS_OFFSET, 1, 4400);
  pst_read(PCS_BANK_POWER_OFFSET(9), PCS_POWER_ENTERING | 1u << PCS_BANK_POWER_RET_SHIFT | 1u << PCS_BANK_POWER_FAULT_SHIFT,
           4403);
  failures += pst_expect("timeout", 0);
  failures += pst_check(pcs_model_power_error_cycle(9) != 3300 + 1024 || pcs_model_power_error_reason(9) != 1 ||
              !pcs_model_report_take((int)PCS_CLASS_POWER, 9, 0, 1), __LINE__);
  /* the spare was ready: retired at once, with a retire report */
  pst_states[9] = pst_state(PCS_ROLE_RETIRED, 0, 1);
  pst_snapshot(4500);
  failures += pst_check(!pcs_model_report_take((int)PCS_CLASS_RETIRE, 9, 0, 0) || pcs_model_report_count() != 0, __LINE__);
  pst_pin(9, 0, 1, 0, 5000);
  failures += pst_expect("request moved after a timeout, with the acknowledge low", 2);

  /* a report that the test expects as well as the model is one report */
  pst_start(100);
  pcs_model_report_clear();
  pcs_model_expect_report((int)PCS_CLASS_POWER, 9, 0, 1);
  pst_pin(9, 1, 1, 0, 3300);
  pst_read(PCS_PWR_ERRORS_OFFSET, 1, 4400);
  failures += pst_check(pcs_model_report_count() != 1 || pcs_model_class_count((int)PCS_CLASS_POWER) != 1, __LINE__);
  pcs_model_expect_report((int)PCS_CLASS_RETIRE, 9, 0, -1);
  pst_states[9] = pst_state(PCS_ROLE_RETIRED, 0, 1);
  pst_snapshot(4500);
  failures += pst_check(pcs_model_report_count() != 2 || pcs_model_class_count((int)PCS_CLASS_RETIRE) != 1, __LINE__);
  failures += pst_expect("timeout expected by the test", 0);

  /* a late acknowledge within the tolerance is either */
  pst_start(100);
  pcs_model_report_clear();
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 1, 1, 1, 3300 + 1021);
  pst_read(PCS_PWR_ERRORS_OFFSET, 0, 4400);
  failures += pst_expect("acknowledge at the timeout", 0);
  failures += pst_check(pcs_model_report_count() != 0 || !pcs_model_report_take((int)PCS_CLASS_POWER, 9, 0, 1), __LINE__);

  /* an acknowledge rising on an accumulate bank: reason 3, suspect, and retired instead of tested */
  pst_start(100);
  pcs_model_report_clear();
  pst_pin(2, 0, 0, 1, 3300);
  pst_read(PCS_BANK_POWER_OFFSET(2), PCS_POWER_LEAVING, 3330);
  failures += pst_expect("spurious rise seen without the fault", 1);
  pst_read(PCS_BANK_POWER_OFFSET(2), PCS_POWER_LEAVING | 1u << PCS_BANK_POWER_FAULT_SHIFT | 1u << PCS_BANK_POWER_SUSPECT_SHIFT,
           3340);
  failures += pst_expect("spurious rise", 0);
  failures += pst_check(!pcs_model_report_take((int)PCS_CLASS_POWER, 2, 0, 3), __LINE__);
  pst_snapshot(3400);
  pst_states[2] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[9] = pst_state(PCS_ROLE_ACCUMULATE, 1, 1);
  pst_snapshot(3600);
  failures += pst_expect("suspect bank into testing", 1);

  /* a spurious fall on a retained spare retires it; the last spare lost raises no_spare */
  pst_start(100);
  pcs_model_report_clear();
  pst_pin(8, 1, 1, 0, 3300);
  pst_pin(8, 1, 1, 1, 3310);
  pst_pin(8, 1, 1, 0, 3500);
  pst_states[8] = pst_state(PCS_ROLE_RETIRED, 0, 3);
  pst_states[9] = pst_state(PCS_ROLE_RETIRED, 0, 1);
  cycle = pst_snapshot(3600);
  failures += pst_expect("spurious fall", 0);
  failures += pst_check(!pcs_model_report_take((int)PCS_CLASS_POWER, 8, 0, 4) || !pcs_model_report_take((int)PCS_CLASS_RETIRE, 8, 0, 0) ||
              !pcs_model_report_take((int)PCS_CLASS_NO_SPARE, 0, 0, 0) || pcs_model_report_count() != 0, __LINE__);
  (void)cycle;
  pcs_model_report_clear();
  return failures;
}

static int pst_boot(void) {
  int failures = 0;
  long long cycle;

  /* bank 4 finishes a handshake 500 cycles after reset, bank 6 stays up for 2,000 cycles */
  pcs_model_configure(4, 2, 0);
  pcs_model_track_boot(1);
  pcs_model_power_track(1);
  power.selftest = 1;
  pst_pin(4, 0, 0, 1, 1);
  pst_pin(6, 0, 0, 1, 1);
  for (cycle = 0; cycle < 4; cycle++) {
    pcs_model_reset(cycle);
  }
  pst_pin(4, 0, 0, 0, 500);
  pst_read(PCS_ID_OFFSET, PCS_ID_RESET, 1500);
  failures += pst_check(pcs_model_power_value(MODEL_PWR_PHASE_CYCLES) != -1, __LINE__);
  pst_read(PCS_ID_OFFSET, PCS_ID_RESET, 3100);
  failures += pst_check(!pcs_boot_dead(6) || pcs_boot_dead(4), __LINE__);
  /* bank 6 fails at 4 + 2 + 1,024, bank 4 is low from 502 */
  failures += pst_check(pcs_model_power_value(MODEL_PWR_PHASE_CYCLES) != 502 + 1023 - 4 + 1 ||
                            pcs_model_power_value(MODEL_PWR_PHASE_LATEST) != 1028 + 1023 - 4 + 1 ||
                            pcs_boot_power_cycles() != (1522 + 2048) / 2,
                        __LINE__);
  pcs_boot_predict();
  failures += pst_check(!pcs_boot_retired(6) || pcs_boot_value(BOOT_RETIRED0_REG) != 0x40, __LINE__);
  failures += pst_expect("late acknowledge at boot", 0);
  /* bank 6 did not come up and keeps its request low */
  pst_pin(6, 1, 0, 1, 5000);
  failures += pst_expect("request of a bank that did not come up", 3);

  /* an acknowledge that rises twice */
  pcs_model_configure(4, 2, 0);
  pcs_model_track_boot(1);
  pcs_model_power_track(1);
  power.selftest = 1;
  for (cycle = 0; cycle < 4; cycle++) {
    pcs_model_reset(cycle);
  }
  pst_pin(1, 0, 0, 1, 100);
  pst_pin(1, 0, 0, 0, 200);
  pst_pin(1, 0, 0, 1, 300);
  pst_read(PCS_ID_OFFSET, PCS_ID_RESET, 1500);
  failures += pst_check(!pcs_boot_dead(1) || pcs_model_power_value(MODEL_PWR_PHASE_CYCLES) != 1024, __LINE__);
  pcs_model_boot_done(2400);
  pst_pin(1, 1, 0, 1, 2600);
  failures += pst_expect("request of a bank that rose twice", 3);
  return failures;
}

static int pst_pace(void) {
  int failures = 0;
  long long armings;

  /* a pace of 102,400 cycles: bank 1, suspect, armed at 3,300 and exchanged, bank 3 armed 5,000 cycles
     later */
  pst_start(100);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 3290);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3300);
  pst_read(PCS_BANK_STATE_OFFSET(1),
           pst_state(PCS_ROLE_READOUT, 0, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT | 1u << PCS_BANK_STATE_SUSPECT_SHIFT, 3303);
  pst_states[1] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[9] = pst_state(PCS_ROLE_READOUT, 0, 1);
  pst_snapshot(5000);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 8000);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 3, 1, 8), 8300);
  failures += pst_expect("early arming, the bank not yet seen", 0);
  pst_read(PCS_BANK_STATE_OFFSET(3), pst_state(PCS_ROLE_READOUT, 1, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT, 8310);
  failures += pst_expect("arming before the pace, no suspect bank", 1);

  /* the same with both banks suspect */
  pst_start(100);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3300);
  pst_read(PCS_BANK_STATE_OFFSET(1),
           pst_state(PCS_ROLE_READOUT, 0, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT | 1u << PCS_BANK_STATE_SUSPECT_SHIFT, 3303);
  pst_states[1] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[9] = pst_state(PCS_ROLE_READOUT, 0, 1);
  pst_snapshot(5000);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 3, 1, 8), 8300);
  pst_read(PCS_BANK_STATE_OFFSET(3),
           pst_state(PCS_ROLE_READOUT, 1, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT | 1u << PCS_BANK_STATE_SUSPECT_SHIFT, 8310);
  power_finalize();
  failures += pst_expect("arming of a suspect bank before the pace", 0);

  /* after the pace: no fault; an early arming found only from its exchange is judged too */
  pst_start(100);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3300);
  pst_read(PCS_BANK_STATE_OFFSET(1),
           pst_state(PCS_ROLE_READOUT, 0, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT | 1u << PCS_BANK_STATE_SUSPECT_SHIFT, 3303);
  pst_states[1] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[9] = pst_state(PCS_ROLE_READOUT, 0, 1);
  pst_snapshot(5000);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 3, 1, 8), 3300 + 102400 + 10);
  pst_read(PCS_BANK_STATE_OFFSET(3), pst_state(PCS_ROLE_READOUT, 1, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT, 3300 + 102420);
  failures += pst_expect("arming after the pace", 0);
  pst_states[3] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[8] = pst_state(PCS_ROLE_READOUT, 1, 3);
  pst_snapshot(3300 + 103000);
  pst_states[5] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[1] = pst_state(PCS_ROLE_READOUT, 2, 5);
  pst_snapshot(3300 + 104000);
  power_finalize();
  failures += pst_expect("arming seen only from its exchange", 1);

  /* an accumulate bank armed after the pace stays armed across its boundary and is exchanged as a
     readout bank: one arming */
  pst_start(100);
  armings = pcs_model_power_value(MODEL_PWR_ARMINGS);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 3000 + 102400);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 0, 1, 9), 3000 + 102410);
  pst_states[0] = pst_state(PCS_ROLE_ACCUMULATE, 0, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT;
  pst_snapshot(3000 + 102420);
  pcs_model_boundary(0, 3000 + 102900);
  pst_states[0] = pst_state(PCS_ROLE_READOUT, 0, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT;
  pst_states[1] = pst_state(PCS_ROLE_ACCUMULATE, 0, 0);
  pst_snapshot(3000 + 103000);
  pst_states[0] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[9] = pst_state(PCS_ROLE_READOUT, 0, 1);
  pst_snapshot(3000 + 104000);
  power_finalize();
  failures += pst_expect("armed accumulate bank exchanged after its boundary", 0);
  failures += pst_check(pcs_model_power_value(MODEL_PWR_ARMINGS) - armings != 1, __LINE__);

  /* both spares ready and nothing armed long after the pace of 102,400 cycles has run */
  pst_start(100);
  pst_snapshot(50000);
  pst_snapshot(100000);
  failures += pst_expect("no arming before the pace expires", 0);
  pst_snapshot(106000);
  pst_snapshot(107000);
  failures += pst_expect("no arming after the pace expired", 1);

  /* the pace in force is the measured slot of 10,000 cycles, PACE_STATUS and PACE_SLOT show it */
  pst_start(100);
  pcs_model_boundary(0, 13100);
  pcs_model_boundary(0, 23100);
  pst_read(PCS_PACE_SLOT_OFFSET, 10000u | 1u << PCS_PACE_SLOT_MEASURED_SHIFT, 23200);
  pst_read(PCS_PACE_STATUS_OFFSET, 10000, 23203);
  failures += pst_expect("pace from the slot length", 0);
  pst_read(PCS_PACE_STATUS_OFFSET, 102400, 23206);
  failures += pst_expect("pace from the register alone", 1);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 23300);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 30000);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 3, 1, 8), 33350);
  pst_read(PCS_BANK_STATE_OFFSET(3), pst_state(PCS_ROLE_READOUT, 1, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT, 33353);
  failures += pst_expect("armings one measured slot apart", 0);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 35000);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 5, 1, 8), 36000);
  pst_read(PCS_BANK_STATE_OFFSET(5), pst_state(PCS_ROLE_READOUT, 2, 0) | 1u << PCS_BANK_STATE_ARMED_SHIFT, 36003);
  failures += pst_expect("armings 2,650 cycles apart with a measured slot of 10,000", 1);
  return failures;
}

static int pst_choice(void) {
  int failures = 0;
  const unsigned armed = 1u << PCS_BANK_STATE_ARMED_SHIFT;

  /* a pace of 1,024 cycles; spare 9 (test_seq 1) passed before spare 8 (test_seq 3), is chosen and used */
  pst_start(1);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 4300);
  pst_states[1] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[9] = pst_state(PCS_ROLE_READOUT, 0, 1);
  pst_snapshot(5000);
  failures += pst_expect("oldest spare chosen and used", 0);
  failures += pst_check(pcs_model_power_value(MODEL_PWR_CHOICES) < 1 || pcs_model_power_value(MODEL_PWR_EXCHANGES) < 1, __LINE__);

  /* no spare chosen well after the arming */
  pst_start(1);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 4290);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 4300);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 4400);
  failures += pst_expect("spare chosen at the arming", 0);
  pst_start(1);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 4290);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 0, 0), 4300);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 0, 0), 4400);
  failures += pst_expect("no spare chosen", 1);

  /* spare 8 chosen instead */
  pst_start(1);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(0, 0, 0, 0), 4290);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 8), 4300);
  pst_states[1] |= armed;
  pst_snapshot(4400);
  failures += pst_expect("younger spare chosen", 1);

  /* two chosen spares in one snapshot */
  pst_start(1);
  pcs_model_power_snapshot(8, 1 << PCS_BANK_POWER_CHOSEN_SHIFT);
  pcs_model_power_snapshot(9, 1 << PCS_BANK_POWER_CHOSEN_SHIFT);
  pst_snapshot(4000);
  failures += pst_expect("two chosen spares", 1);

  /* spare 9 chosen, spare 8 used */
  pst_start(1);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 4300);
  pst_states[1] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[8] = pst_state(PCS_ROLE_READOUT, 0, 3);
  pst_snapshot(5000);
  failures += pst_expect("exchange with a spare that is not chosen", 1);

  /* without a view of the choice, the exchange itself must use the oldest spare that was certainly
     ready at the arming: both were seen ready before bank 1 was seen in service unarmed */
  pst_start(1);
  pst_snapshot(4000);
  pst_states[1] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_states[8] = pst_state(PCS_ROLE_READOUT, 0, 3);
  pst_snapshot(5000);
  failures += pst_expect("exchange with the younger spare", 1);
  pst_states[1] = pst_state(PCS_ROLE_READY, 0, 4);
  pst_snapshot(6000);
  pst_states[9] = pst_state(PCS_ROLE_READOUT, 3, 1);
  pst_states[7] = pst_state(PCS_ROLE_TESTING, 0, 0);
  pst_snapshot(6000 + 102400);
  failures += pst_expect("exchange with the oldest spare", 0);
  return failures;
}

static int pst_gating(void) {
  int failures = 0;

  /* spare 8 gated while spare 9 is chosen; then spare 9 woken and checked */
  pst_start(100);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3300);
  pst_pin(8, 1, 1, 0, 3310);
  pst_pin(8, 1, 1, 1, 3330);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3350);
  failures += pst_expect("gating of the spare not chosen", 0);

  /* spare 9 gated while chosen */
  pst_start(100);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3300);
  pst_pin(9, 1, 1, 0, 3310);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3350);
  failures += pst_expect("gating of the chosen spare", 1);

  /* spare 9 retained, then chosen: woken within 16 cycles; spare 8 woken while 9 is chosen */
  pst_start(100);
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 1, 1, 1, 3320);
  pst_pin(8, 1, 1, 0, 3300);
  pst_pin(8, 1, 1, 1, 3320);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3400);
  pst_pin(9, 0, 1, 1, 3405);
  pst_pin(9, 0, 1, 0, 3420);
  failures += pst_expect("wake of the chosen spare", 0);
  failures += pst_check(pcs_model_power_value(MODEL_PWR_WAKE_CHECKS) != 1, __LINE__);
  pst_pin(8, 0, 1, 1, 3430);
  failures += pst_expect("wake of a spare that is not chosen, before the next view of the choice", 0);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3460);
  failures += pst_expect("wake of a spare that is not chosen", 1);

  /* spare 9, on, used by an exchange that no read saw, and spare 8 woken for the next arming */
  pst_start(1);
  pst_pin(8, 1, 1, 0, 3300);
  pst_pin(8, 1, 1, 1, 3320);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3400);
  pst_pin(8, 0, 1, 1, 4500);
  pst_pin(8, 0, 1, 0, 4520);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 3, 1, 8), 4600);
  failures += pst_expect("wake for an arming after an exchange no read saw", 0);

  /* the chosen spare left in retention */
  pst_start(100);
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 1, 1, 1, 3320);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 3400);
  pst_read(PCS_ID_OFFSET, PCS_ID_RESET, 3500);
  failures += pst_expect("chosen spare not woken", 1);

  /* a retired bank switched off, and one left on */
  pst_start(100);
  pst_states[8] = pst_state(PCS_ROLE_RETIRED, 0, 3);
  pst_states[9] = pst_state(PCS_ROLE_RETIRED, 0, 1);
  pst_snapshot(3400);
  pst_pin(8, 1, 0, 0, 3440);
  pst_pin(8, 1, 0, 1, 3460);
  pst_read(PCS_ID_OFFSET, PCS_ID_RESET, 3600);
  failures += pst_expect("retired bank left on", 1);
  return failures;
}

static int pst_wake(void) {
  int failures = 0;

  /* spare 9 retained for 20,000 cycles, with a pace of 10,240: a leaky cell at word 700 losing 0 after
     5,000 cycles fails its wake check */
  pst_start(10);
  pcs_model_report_clear();
  pcs_model_power_fault(9, MARCH_FAULT_RETENTION, 700, 3, 700, 3, 0, 0, 5000);
  failures += pst_check(pcs_model_power_expect_wake(9, 4000) != 1 || pcs_model_power_expect_wake(9, 6000) != 0, __LINE__);
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 1, 1, 1, 3320);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 23300);
  pst_pin(9, 0, 1, 1, 23305);
  pst_pin(9, 0, 1, 0, 23320);
  failures += pst_check(pcs_model_power_wake_first_fail(9) != 700 || pcs_model_power_value(MODEL_PWR_WAKE_FAILS) != 1, __LINE__);
  failures += pst_check(!pcs_model_report_take((int)PCS_CLASS_MARCH_FAIL, 9, 700, 0) ||
              !pcs_model_report_take((int)PCS_CLASS_REPAIR, 9, 700, 0) || pcs_model_report_count() != 0, __LINE__);
  /* the repaired bank back ready with the same test_seq: the retest that must follow is missing */
  pst_states[9] = pst_state(PCS_ROLE_READY, 0, 1);
  pst_snapshot(26000);
  failures += pst_expect("wake check passed, expected to fail", 1);

  /* the same repair, then a spurious rise on bank 9 under its retest: the retirement for the power
     error frees the entry, which is in use before, may be free until the retirement is seen, and is
     free after it */
  pst_start(10);
  pcs_model_report_clear();
  pcs_model_clear_errors();
  model.verbose = -1;
  pcs_model_power_fault(9, MARCH_FAULT_RETENTION, 700, 3, 700, 3, 0, 0, 5000);
  pst_pin(9, 1, 1, 0, 3300);
  pst_pin(9, 1, 1, 1, 3320);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 9), 23300);
  pst_pin(9, 0, 1, 1, 23305);
  pst_pin(9, 0, 1, 0, 23320);
  pst_read(PCS_CAM_STATUS_OFFSET, PCS_CAM_ENTRIES - 1, 23400);
  failures += pst_check(pcs_model_errors() != 0, __LINE__);
  pst_read(PCS_CAM_STATUS_OFFSET, PCS_CAM_ENTRIES, 23410);
  failures += pst_check(pcs_model_errors() != 1, __LINE__);
  pst_states[9] = pst_state(PCS_ROLE_TESTING, 0, 1) | 1u << PCS_BANK_STATE_UNDER_TEST_SHIFT;
  pst_snapshot(23500);
  pst_pin(9, 0, 1, 1, 24000);
  pst_read(PCS_CAM_STATUS_OFFSET, PCS_CAM_ENTRIES, 24100);
  pst_read(PCS_CAM_STATUS_OFFSET, PCS_CAM_ENTRIES - 1, 24110);
  failures += pst_check(pcs_model_errors() != 1, __LINE__);
  pst_states[9] = pst_state(PCS_ROLE_RETIRED, 0, 1);
  pst_snapshot(30000);
  pst_read(PCS_CAM_STATUS_OFFSET, PCS_CAM_ENTRIES, 30100);
  failures += pst_check(pcs_model_errors() != 1, __LINE__);
  pst_read(PCS_CAM_STATUS_OFFSET, PCS_CAM_ENTRIES - 1, 30110);
  failures += pst_check(pcs_model_errors() != 2, __LINE__);
  failures += pst_check(!pcs_model_report_take((int)PCS_CLASS_POWER, 9, 0, 3) ||
              !pcs_model_report_take((int)PCS_CLASS_RETIRE, 9, 0, 0), __LINE__);
  pcs_model_clear_errors();
  power.violations = 0;
  model.verbose = 0;

  /* a flip during retention of a word in spare row 0, which holds row 4 of bank 8 */
  pst_start(1);
  pcs_model_report_clear();
  pcs_model_power_retention_flip(8, 32 * 32 + 5, 1ll << 9);
  pst_pin(8, 1, 1, 0, 3300);
  pst_pin(8, 1, 1, 1, 3320);
  pst_read(PCS_ROT_STATUS_OFFSET, pst_rot(1, 1, 1, 8), 5000);
  pst_pin(8, 0, 1, 1, 5005);
  failures += pst_check(pcs_model_power_value(MODEL_PWR_WAKE_FAILS) != 0, __LINE__);
  pst_pin(8, 0, 1, 0, 5020);
  pst_states[8] = pst_state(PCS_ROLE_READY, 0, 3);
  pst_states[1] |= 1u << PCS_BANK_STATE_ARMED_SHIFT;
  pst_snapshot(7000);
  failures += pst_expect("flip in an unused spare row", 0);
  return failures;
}

/* the invalid-point flag of packets from a bank whose power was lost in service */
static int pst_packet(void) {
  int failures = 0;
  int word;
  int before;
  pst_start(100);
  pcs_model_report_clear();
  pcs_model_set_verbose(-1);
  pcs_model_boundary(0, 4000);
  pcs_model_slot_bank(0, 0);
  pcs_model_event(0, 8, 4010);
  pst_pin(0, 0, 0, 1, 4400);
  for (word = 0; word < 1024; word++) {
    pcs_model_beat(0, 0, word == 1023, 0, 0, 0, word << 4, 4500 + word);
  }
  pcs_model_boundary(0, 6000);
  pcs_model_slot_bank(0, 0);
  for (word = 0; word < 1024; word++) {
    pcs_model_beat(0, 1 | (word == 1023) << 16, word == 1023, 0, 0, 0, word << 4, 6100 + word);
  }
  failures += pst_check(pcs_model_errors() != 0, __LINE__);
  pcs_model_boundary(0, 8000);
  before = pcs_model_errors();
  for (word = 0; word < 1024; word++) {
    pcs_model_beat(0, 2, word == 1023, 0, 0, 0, word << 4, 8100 + word);
  }
  failures += pst_check(pcs_model_errors() != before + 1, __LINE__);
  pcs_model_clear_errors();
  pcs_model_set_verbose(0);
  pcs_model_report_clear();
  return failures;
}

int pcs_model_power_selftest(void) {
  int failures = 0;
  int verbose = model.verbose;
  failures += pst_handshake();
  failures += pst_errors();
  failures += pst_boot();
  failures += pst_pace();
  failures += pst_choice();
  failures += pst_gating();
  failures += pst_wake();
  failures += pst_packet();
  power.selftest = 0;
  rotation.selftest = 0;
  pcs_model_power_track(0);
  pcs_model_report_clear();
  pcs_model_configure(4, 2, 0);
  model.verbose = verbose;
  return failures;
}
