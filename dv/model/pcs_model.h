#ifndef PCS_MODEL_H
#define PCS_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* expected counter selectors */
#define MODEL_ACCEPTED 0
#define MODEL_REJ_NOSLOT 1
#define MODEL_REJ_DISABLED 2
#define MODEL_REJ_NOBANK 3
#define MODEL_REJ_RANGE 4
#define MODEL_POISON_HITS 5
#define MODEL_OVERRUNS 6

/* statistics selectors */
#define MODEL_STAT_OFFERED 0
#define MODEL_STAT_SLOTS 1
#define MODEL_STAT_PACKETS 2
#define MODEL_STAT_DROPPED 3
#define MODEL_STAT_BEATS 4
#define MODEL_STAT_DISABLED_SLOTS 5
#define MODEL_STAT_SKIPPED_CHECKS 6

/* march fault kinds, numbered as the memory model's fault kinds */
#define MARCH_FAULT_STUCK_AT 0
#define MARCH_FAULT_TRANSITION 1
#define MARCH_FAULT_ADDR_NO_CELL 2
#define MARCH_FAULT_ADDR_OTHER_CELL 3
#define MARCH_FAULT_ADDR_MULTI_CELL 4
#define MARCH_FAULT_COUPLING_INVERSION 5
#define MARCH_FAULT_COUPLING_IDEMPOTENT 6
#define MARCH_FAULT_COUPLING_STATE 7
#define MARCH_FAULT_RETENTION 8
#define MARCH_FAULT_ROW_STUCK 9
#define MARCH_FAULT_ROW_UNWRITABLE 10

/* diagnostics */
void pcs_model_fail(const char *format, ...);
int pcs_model_errors(void);
void pcs_model_clear_errors(void);
const char *pcs_model_first_error(void);
void pcs_model_set_verbose(int level);

/* register header */
int pcs_hdr(const char *name);

/* code */
long long pcs_model_encode(long long data, int addr);
long long pcs_model_poison(long long data, int addr);
int pcs_model_decode_state(long long word, int addr);
int pcs_model_decode_syndrome(long long word, int addr);
long long pcs_model_decode_data(long long word, int addr);
long long pcs_model_tte_pattern(int background, int inverse);

/* block model, inputs in cycle order */
void pcs_model_configure(int channels, int spares, int drop_slack);
void pcs_model_reset(long long cycle);
void pcs_model_track_boot(int enable);
void pcs_model_boot_done(long long cycle);
void pcs_model_boundary(int channel, long long cycle);
void pcs_model_event(int channel, int bin, long long cycle);
void pcs_model_event_time(int channel, int time, long long cycle);
int pcs_model_apb(int write, int addr, int wdata, int strb, int rdata, int slverr, long long cycle);
int pcs_model_beat(int tid, long long tuser, int tlast, int data0, int data1, int data2, int data3,
                   long long cycle);

/* bin maps, in the CH_BIN_MAP format ([1:0] k, [4] zoom, [9:8] f, [30:16] W) */
#define MODEL_ZOOM_FINE_EVENTS 0
#define MODEL_ZOOM_COARSE_ZOOMED 1
#define MODEL_ZOOM_FINE_BEATS 2
#define MODEL_ZOOM_TWO_READ_BEATS 3
#define MODEL_ZOOM_NO_READ_BEATS 4
#define MODEL_ZOOM_MAPPED_SLOTS 5
#define MODEL_ZOOM_RANGE_ZOOMED 6
#define MODEL_ZOOM_MAP_CHANGES 7
long long pcs_model_zoom_stat(int which);
int pcs_model_map_bin(int map_reg, int length_code, int time);
int pcs_model_ref_source(int map_reg, int length_code, int bin);
int pcs_model_map_next(int channel);
/* zoom cover points, counted over the slots with a map other than the reset value whose packets were
   checked: accepted events per coarse width k and per fine width f (fine region), with zoom off and on,
   slots with zoom on and no fine region (B >= L), and accepted events at the window's edges (W - 1, W,
   the last tick W + (F << f) - 1 and one past it) in slots with a fine region */
#define MODEL_COVER_COARSE 0
#define MODEL_COVER_FINE 4
#define MODEL_COVER_ZOOM_OFF 8
#define MODEL_COVER_ZOOM_ON 9
#define MODEL_COVER_NO_FINE 10
#define MODEL_COVER_EDGE 11
#define MODEL_COVER_POINTS 15
long long pcs_model_zoom_cover(int which);

/* corruption applied by the testbench */
int pcs_model_hist_flip(int channel, int word, long long mask, long long cycle);
int pcs_model_hist_inject(int channel, int word, long long mask, int read, long long cycle);
int pcs_model_ref_flip(int addr, long long mask, long long cycle);
int pcs_model_ref_poke(int addr, long long word, long long cycle);
void pcs_model_ref_alias(int addr, int partner);
void pcs_model_slot_bank(int channel, int bank);
void pcs_model_cam_open(int open);

/* views */
long long pcs_model_hist_word(int channel, int word);
long long pcs_model_ref_word(int addr);
int pcs_model_open_seq(int channel);
int pcs_model_open_enabled(int channel);
int pcs_model_open_length(int channel);
int pcs_model_outstanding(void);
int pcs_model_in_packet(void);
void pcs_model_observe_bank(int channel, int has_bank, long long cycle);
void pcs_model_finalize(void);
long long pcs_model_expect(int channel, int counter);
long long pcs_model_stat(int channel, int which);
long long pcs_model_class_count(int error_class);
long long pcs_model_max_beat_gap(void);
long long pcs_model_ref_beat_stat(int which);

/* expected error reports, matched against the fail-address fifo */
int pcs_model_report_count(void);
int pcs_model_report_take(int error_class, int memory, int addr, int syndrome);
void pcs_model_report_add(int error_class, int memory, int addr, int syndrome);
void pcs_model_expect_report(int error_class, int memory, int addr, int syndrome);
void pcs_model_report_dump(void);
void pcs_model_report_clear(void);

/* march outcome for a fault map */
void pcs_march_element(int index, int element);
void pcs_march_control(int last, int background_mask);
void pcs_march_clear_faults(void);
int pcs_march_add_fault(int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                        int value, long long cycles);
int pcs_march_run(void);
int pcs_march_first_fail(void);
int pcs_march_fail_total(void);
int pcs_march_fail_count(void);
int pcs_march_fail_overflow(void);
int pcs_march_fail_word(int index);
long long pcs_march_operations(void);

/* march outcome with the row table and the CAM, over 1,088 physical words */
void pcs_march_row_entry(int spare, int entry);
void pcs_march_cam_word(int word, int present);
void pcs_march_clear_repairs(void);
int pcs_march_run_mode(int boot, int spare_rows);
int pcs_march_fail_row(int row);

/* boot outcome from the fuse records, the strap and the fault map */
#define BOOT_FUSE_LOADED 0
#define BOOT_FUSE_REFUSED 1
#define BOOT_FUSE_ERRORS 2
#define BOOT_SOFT_ROWS 3
#define BOOT_CAM_BANKS 4
#define BOOT_RETIRED_BANKS 5
#define BOOT_TESTS 6
#define BOOT_RETESTS 7
#define BOOT_MARCH_FAILS 8
#define BOOT_NO_SPARE 9
#define BOOT_LIVE 10
#define BOOT_PASSING 11
#define BOOT_CAM_USED 12
#define BOOT_ALARMS 13
#define BOOT_TEST_RUN 14
#define BOOT_STATUS_REG 15
#define BOOT_FUSE_REG 16
#define BOOT_REPAIR_REG 17
#define BOOT_RETIRED0_REG 18
#define BOOT_RETIRED1_REG 19
#define BOOT_AMBIGUOUS 20
#define BOOT_UNDEFINED 21
#define BOOT_POWER_DEAD 22
#define BOOT_VALUES 23
#define BOOT_VERDICT_BANK 0
#define BOOT_VERDICT_ENGINE 1
#define BOOT_VERDICT_STAGE 2
#define BOOT_VERDICT_CYCLE 3
/* fuse word that is never answered */
#define BOOT_FUSE_SILENT (-1)

void pcs_boot_configure(int channels, int spares);
void pcs_boot_strap(int boot_test);
int pcs_boot_fuse_record(int word, int kind, int row);
void pcs_boot_fuse(int word, int data, int latency);
int pcs_boot_fault(int bank, int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                   int value, long long cycles);
int pcs_boot_row_fault(int bank, int row, int bit_index, int value);
void pcs_boot_clear_faults(void);
int pcs_boot_predict(void);
int pcs_boot_value(int which);
int pcs_boot_entry(int bank, int spare);
int pcs_boot_row_map(int index);
int pcs_boot_retired(int bank);
int pcs_boot_role(int bank);
int pcs_boot_owner(int bank);
int pcs_boot_live(int channel);
int pcs_boot_cam(int index);
int pcs_boot_cam_touched(void);
long long pcs_boot_verdict(int index, int field);
long long pcs_boot_cycles_estimate(long long ref_words);
long long pcs_boot_cycles_tolerance(void);
long long pcs_boot_fuse_end(void);
void pcs_boot_expect_reports(void);
void pcs_boot_print(void);
void pcs_boot_power_phase(long long cycles, long long slack);
void pcs_boot_power_dead(int bank, int dead);
int pcs_boot_dead(int bank);
long long pcs_boot_power_cycles(void);

/* boot as seen by the block model */
int pcs_model_boot_check(void);
long long pcs_model_boot_cycles(void);

/* bank rotation, from stable BANK_STATE snapshots */
#define MODEL_ROT_SNAPSHOTS 0
#define MODEL_ROT_TWO_UNDER_TEST 1
#define MODEL_ROT_STARTS_ENGINE0 2
#define MODEL_ROT_STARTS_ENGINE1 3
#define MODEL_ROT_SKIPPED 4
#define MODEL_ROT_LONGEST_WAIT 5
#define MODEL_ROT_STATS 6
void pcs_model_bank_state(int bank, int value);
int pcs_model_roles_check(long long first_cycle, long long cycle);
long long pcs_model_rotation_stat(int which);
long long pcs_model_rotation_start(int bank, int late);
int pcs_model_rotation_engine(int bank);
int pcs_model_bank_field(int value, int which);
int pcs_model_rotation_selftest(void);

/* power gating of idle spares.
   The testbench reports the power pins of every bank with pcs_model_power_pin, at the rising edge that
   samples them and with the cycle counter of the other inputs, whenever one of the three changes (calls
   with unchanged values are ignored, so a call every cycle is fine); pcs_model_power_track(1) turns the
   judgement of the pins on. The model then judges the handshake (the request moves only when the
   acknowledge, two or three cycles earlier, equals it; the mode holds while the request or the
   acknowledge is high; nothing moves in reset or before role assignment), finds timeouts and spurious
   acknowledges, follows the boot power phase (its length and the banks that do not come up go to the
   boot model, so pcs_boot_cycles_estimate grows with a late acknowledge) and predicts each wake check from
   the fault map of the boot model, the faults of pcs_model_power_fault and the flips of
   pcs_model_power_retention_flip.
   Without further calls it also judges every APB read that pcs_model_apb sees: ROT_STATUS and BANK_STATE
   (armings against the pace, the choice of the spare, wakes and gatings against the choice), BANK_POWER
   (state, mode and fault against the pins), PACE_STATUS and PACE_SLOT (against the slot starts and the
   commits), and the PWR_* counters; and every snapshot of pcs_model_roles_check (exchanges with the
   chosen spare, roles of gated banks, retirements after power errors, wake check outcomes). A sweep that
   also reads BANK_POWER may hand each value to pcs_model_power_snapshot before pcs_model_roles_check.
   With the pins tracked the model adds these expected reports itself: power (class 12) for every
   timeout and spurious acknowledge after boot, retire for a bank retired after a power error, no_spare
   when that was the last spare, and march_fail, repair and retire for a failing wake check (only
   march_fail while pcs_model_cam_open is set). A test may expect the same reports with
   pcs_model_expect_report, before or after the model does: a report expected by both is one report.
   Reports that the block may or may not log are optional: they match a FIFO entry but are not counted
   by pcs_model_report_count. The boot power reports (reason 5) and the retirements at boot come from
   pcs_boot_expect_reports. The boot power phase counts 1,024 cycles per bank; whether a bank that
   does not come up restarts the count when it is dropped is left open, so its phase length is a
   range (MODEL_PWR_PHASE_CYCLES to MODEL_PWR_PHASE_LATEST). */
#define MODEL_PWR_GATINGS 0
#define MODEL_PWR_WAKES 1
#define MODEL_PWR_ERRORS 2
#define MODEL_PWR_ERRORS_POSSIBLE 3
#define MODEL_PWR_WAKE_FAILS 4
#define MODEL_PWR_WAKE_FAILS_POSSIBLE 5
#define MODEL_PWR_PHASE_CYCLES 6
#define MODEL_PWR_PHASE_AMBIGUOUS 7
#define MODEL_PWR_DEAD_MASK 8
#define MODEL_PWR_VIOLATIONS 9
#define MODEL_PWR_PACE 10
#define MODEL_PWR_MEASURED 11
#define MODEL_PWR_ARMINGS 12
#define MODEL_PWR_PACE_CHECKS 13
#define MODEL_PWR_CHOICES 14
#define MODEL_PWR_EXCHANGES 15
#define MODEL_PWR_WAKE_CHECKS 16
#define MODEL_PWR_LATER_CHANGES 17
#define MODEL_PWR_PHASE_LATEST 18
#define MODEL_PWR_VALUES 19
void pcs_model_power_track(int enable);
void pcs_model_power_pin(int bank, int req, int ret, int ack, long long cycle);
void pcs_model_power_snapshot(int bank, int value);
/* a cell flip of the memory model during a retention, at a physical word (0 to 1,087) */
int pcs_model_power_retention_flip(int bank, int word, long long mask);
/* a fault added after boot, known to the wake checks and not to the boot prediction */
int pcs_model_power_fault(int bank, int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                          int value, long long cycles);
/* the wake check of a bank after a retention of idle cycles: 1 pass, 0 fail; and the first failing word
   of its last wake check (or of a check without retention) */
int pcs_model_power_expect_wake(int bank, long long idle);
int pcs_model_power_wake_first_fail(int bank);
/* the spare the model would choose from the last snapshot, -1 none */
int pcs_model_power_expect_choice(void);
/* the pins of every bank against its role in the last snapshot, for a block at rest; returns the faults */
int pcs_model_power_expect_rest(void);
long long pcs_model_power_value(int which);
/* the cycle in which the block sees a bank's power error (for the alarm latency) and its reason */
long long pcs_model_power_error_cycle(int bank);
int pcs_model_power_error_reason(int bank);
int pcs_model_power_selftest(void);

/* wrapper registers, commit and reset, served by the wrapper model once it is configured */
typedef struct {
  /* 0 not a wrapper register, 1 read-write shadow, 2 read-only */
  int (*decode)(unsigned addr);
  unsigned *(*store)(unsigned addr);
  unsigned (*mask)(unsigned addr);
  /* expected read value; returns the checked bits */
  unsigned (*expected)(unsigned addr, long long cycle, unsigned *value);
  void (*commit)(long long cycle, const unsigned *march, unsigned march_ctrl, const unsigned *tte,
                 unsigned tte_ctrl);
  void (*reset)(long long cycle);
} model_wrap_hooks_t;
void pcs_model_wrap_hooks(const model_wrap_hooks_t *hooks);
/* a report the block may or may not log */
void pcs_model_expect_optional_report(int error_class, int memory, int addr, int syndrome);

/* self test */
int pcs_model_selftest(void);

#ifdef __cplusplus
}
#endif

#endif
