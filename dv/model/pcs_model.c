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
#define INIT_MARGIN 32
#define BOOT_WINDOW 4
#define DEFAULT_DROP_SLACK 64
#define MAX_PRINTED_ERRORS 20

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
} slot_t;

typedef struct {
  int error_class;
  int memory;
  int addr;
  int syndrome;
  slot_t *slot;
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
} channel_t;

typedef struct {
  int channels;
  int spares;
  long long drop_slack;
  int verbose;

  long long last_reset;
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
static int init_finished(long long cycle);
static void rotation_reset(void);
static void rotation_enable(int enabled, long long cycle);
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
}

void pcs_model_expect_report(int error_class, int memory, int addr, int syndrome) {
  if (error_class >= 0 && error_class < (int)PCS_ERR_CLASSES) {
    model.extra_class_count[error_class]++;
  }
  add_report(error_class, memory, addr, syndrome, NULL);
}

void pcs_model_report_add(int error_class, int memory, int addr, int syndrome) {
  add_report(error_class, memory, addr, syndrome, NULL);
}

static int report_live(const report_t *report) {
  return report->slot == NULL || report->slot->dropped != 1;
}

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
    count += report_live(&model.reports[index]);
  }
  return count;
}

int pcs_model_report_take(int error_class, int memory, int addr, int syndrome) {
  size_t index;
  for (index = 0; index < model.report_count; index++) {
    report_t *report = &model.reports[index];
    int expected_memory = report_memory(report);
    if (!report_live(report) || report->error_class != error_class) {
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
      printf("  expected report: class %d memory %d addr %d syndrome 0x%02x\n", report->error_class,
             report_memory(report), report->addr, report->syndrome);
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
  }
  reset_registers();
  rotation_reset();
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
  reset_state();
}

void pcs_model_reset(long long cycle) {
  if (!model.in_reset) {
    reset_state();
    model.in_reset = 1;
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
    model.global_pending = 0;
    model.global_changed = cycle;
    model.active_changed = cycle;
  }

  state->open = new_slot(channel, cycle);
  state->last_boundary = cycle;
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

void pcs_model_event(int channel, int bin, long long cycle) {
  channel_t *state;
  slot_t *slot;
  int word;
  int lane;
  uint64_t read;
  uint64_t written;
  secded_result_t decoded;

  leave_reset(cycle);
  if (channel < 0 || channel >= model.channels) {
    pcs_model_fail("event on channel %d", channel);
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
  if (!slot->enabled || slot->dropped == 1 || bin < 0 || (unsigned)bin >= slot->words * 4u) {
    return;
  }
  slot->in_range++;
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

int pcs_model_beat(int tid, int tuser, int tlast, int data0, int data1, int data2, int data3,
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
  unsigned invalid = ((unsigned)tuser >> 16) & 1u;
  unsigned expected_word;
  int errors_before = error_count;
  secded_result_t hist = {0, 0, 0};
  secded_result_t ref = {0, 0, 0};
  int ref_addr;

  leave_reset(cycle);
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

  if (slot->image != NULL && expected_word < BANK_WORDS) {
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
  if (ref_aliased(ref_addr)) {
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
  if (ref_aliased(ref_addr)) {
  } else if (ref.state == PCS_STATE_CORRECTED) {
    slot->reports_ref_ce++;
    add_report(PCS_CLASS_REF_CE, (int)PCS_MEMORY_REF, ref_addr, (int)ref.syndrome, slot);
  } else if (ref.state >= PCS_STATE_UNCORRECTABLE) {
    slot->reports_ref_ue++;
    add_report(PCS_CLASS_REF_UE, (int)PCS_MEMORY_REF, ref_addr, (int)ref.syndrome, slot);
  }
  model.invalid |= !ref_aliased(ref_addr) && ref.state >= PCS_STATE_UNCORRECTABLE;

  if ((unsigned)tlast != (expected_word + 1 == slot->words)) {
    pcs_model_fail("%lld: channel %d seq %u word %u of %u: tlast %d", cycle, slot->channel, slot->seq,
                   expected_word, slot->words, tlast);
  }
  if (invalid != ((expected_word + 1 == slot->words) ? (unsigned)model.invalid : 0u)) {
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
  REG_ROW_MAP
};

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
    default: break;
  }
  if (addr >= PCS_ROW_MAP_BASE && addr < PCS_ROW_MAP_BASE + PCS_ROW_MAP_STRIDE * ((banks + 1u) / 2u)) {
    *index = (addr - PCS_ROW_MAP_BASE) / PCS_ROW_MAP_STRIDE;
    return REG_ROW_MAP;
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
    case REG_MARCH_ELEM:
    case REG_TTE_ELEM:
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
    case REG_MARCH_ELEM: return &model.march_elem[index];
    case REG_TTE_ELEM: return &model.tte_elem[index];
    case REG_REF_ADDR: return &model.ref_addr;
    case REG_REF_WDATA0: return &model.ref_wdata0;
    case REG_REF_WDATA1: return &model.ref_wdata1;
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
  *store = ((*store & ~written_bits) | (value & written_bits)) & register_mask(reg);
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
    case REG_TEST_CTRL:
    case REG_SCRUB_INTERVAL:
    case REG_MARCH_CTRL:
    case REG_TTE_CTRL:
    case REG_CH_CFG:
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
    /* boot can leave entries in the CAM, in an order the specification leaves free */
    case REG_CAM_ENTRY:
      *value = PCS_CAM_ENTRY_RESET;
      return model.cam_open || pcs_boot_cam_touched() ? 0u : 0xFFFFFFFFu;
    case REG_CAM_STATUS:
      *value = PCS_CAM_ENTRIES - (unsigned)pcs_boot_value(BOOT_CAM_USED);
      if (model.cam_open || (pcs_boot_cam_touched() && init_finished(cycle) != 1)) {
        return 0u;
      }
      return 0xFFFFFFFFu;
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
      "BOOT_RETIRED1", "ROW_MAP"};
  return names[reg];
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
    if (reg == REG_CH_STATE) {
      pcs_model_observe_bank((int)index, ((unsigned)rdata >> PCS_CH_STATE_HAS_BANK_SHIFT) & 1u, cycle);
    }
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
