#ifndef PCS_WRAP_H
#define PCS_WRAP_H

#ifdef __cplusplus
extern "C" {
#endif

/* memory test bus and wrapper registers */
#define WRAP_MAX 8
#define WRAP_MAX_WORDS 4096
#define WRAP_MAX_FAULTS 64
#define WRAP_LOG_SIZE 16
#define WRAP_SEGMENT_WORDS 64
#define WRAP_DRAIN_CYCLES 32
#define WRAP_RESPONSE_LIMIT 32
#define WRAP_ACK_FALL_LIMIT 32
#define WRAP_MEM_BASE 0x30
#define WRAP_GRANT_TIMEOUT_OFFSET 0x9F0u
#define WRAP_INFO_OFFSET 0x9F4u
#define WRAP_BASE 0xA00u
#define WRAP_STRIDE 0x20u
#define WRAP_MODE_REG 0x00u
#define WRAP_DEADLINE_REG 0x04u
#define WRAP_STATUS_REG 0x08u
#define WRAP_DONE_REG 0x0Cu
#define WRAP_FAILS_REG 0x10u
#define WRAP_LAST_FAIL_REG 0x14u
#define WRAP_ERRORS_REG 0x18u
#define WRAP_ACTIVE_REG 0x1Cu
#define WRAP_CLASS_READ 13
#define WRAP_CLASS_PROTOCOL 14
#define WRAP_CLASS_OVERDUE 15
#define WRAP_ALARM_WRAPPER 9
#define WRAP_ALARM_OVERDUE 10

/* bus operations and modes */
#define WRAP_OP_READ 0
#define WRAP_OP_WRITE 1
#define WRAP_OP_DESCRIPTOR 2
#define WRAP_OP_RELEASE 3
#define WRAP_MODE_OFF 0
#define WRAP_MODE_MARCH 1
#define WRAP_MODE_TRANSPARENT 2

/* protocol error reasons */
#define WRAP_ERR_TIMEOUT 1
#define WRAP_ERR_STRAY 2
#define WRAP_ERR_DESCRIPTOR 3
#define WRAP_ERR_ACK_EARLY 4
#define WRAP_ERR_ACK_LATE 5
#define WRAP_ERR_OWNED_ACCESS 6

/* expected values of one wrapper, pcs_wrap_value */
#define WRAP_TESTS 0
#define WRAP_PASSED 1
#define WRAP_FAILED 2
#define WRAP_SEGMENTS 3
#define WRAP_SWEEPS 4
#define WRAP_READ_ERRORS 5
#define WRAP_GRANT_TIMEOUTS 6
#define WRAP_PROTOCOL_MIN 7
#define WRAP_PROTOCOL_MAX 8
#define WRAP_LAST_REASON 9
#define WRAP_LAST_FAILED 10
#define WRAP_LAST_KEPT 11
#define WRAP_NEXT_SEGMENT 12
#define WRAP_GRANTS 13
#define WRAP_RELEASES 14
#define WRAP_CHANGED 15
#define WRAP_LAST_FAIL_WORD 16
#define WRAP_OPERATIONS 17
#define WRAP_ACTIVE_MODE 18
#define WRAP_OVERDUE_DUE 19
#define WRAP_ABORTS 20
#define WRAP_LAST_GRANT_END 21
#define WRAP_VIOLATIONS 22
#define WRAP_STRAYS 23
#define WRAP_LAST_ERROR_CYCLE 24
#define WRAP_OVERDUE_CYCLE 25
#define WRAP_VALUES 26

/* verdict of the last prediction, pcs_wrap_outcome */
#define WRAP_OUT_PASS 0
#define WRAP_OUT_KEEP 1
#define WRAP_OUT_FAIL_TOTAL 2
#define WRAP_OUT_FIRST_FAIL 3
#define WRAP_OUT_COPY_FAILS 4
#define WRAP_OUT_MISMATCH 5
#define WRAP_OUT_OPERATIONS 6
#define WRAP_OUT_SEGMENT 7

/* geometry and faults */
void pcs_wrap_configure(int count);
void pcs_wrap_geometry(int wrapper, int words_log2, int width, int row_log2);
long long pcs_wrap_descriptor(int wrapper);
void pcs_wrap_clear_faults(int wrapper);
int pcs_wrap_add_fault(int wrapper, int kind, int addr, int bit_index, int partner_addr, int partner_bit, int trigger,
                       int value, long long cycles);

/* programs for the stand-alone runs; the bus judge takes the committed ones */
void pcs_wrap_program(int transparent, int index, int element);
void pcs_wrap_program_control(int transparent, int last, int background_mask);

/* the array as the user leaves it; data in two halves, bits 63:0 and 64 up */
void pcs_wrap_poke(int wrapper, int addr, long long low, long long high, long long cycle);
void pcs_wrap_user_write(int wrapper, int addr, long long data, long long cycle);
/* expected user read: data (bits 63:0) and the read error flag */
long long pcs_wrap_user_read(int wrapper, int addr, long long cycle);
int pcs_wrap_user_read_error(void);
long long pcs_wrap_peek(int wrapper, int addr, int half);
int pcs_wrap_check_bit(int wrapper, int addr, long long data);

/* stand-alone runs: a whole march test, and one transparent segment */
int pcs_wrap_march_run(int wrapper, int skip_pause, long long cycle);
int pcs_wrap_segment_run(int wrapper, int segment, int skip_pause, long long cycle);
long long pcs_wrap_outcome(int wrapper, int which);
/* transparent background k or its inverse over the stored bits, in two halves as above */
long long pcs_wrap_pattern(int wrapper, int background, int inverse, int half);
int pcs_wrap_fail_word(int wrapper, int index);

/* bus judge at the block's pins: operations issued, read data, then the pins, once per cycle */
void pcs_wrap_block_reset(long long cycle);
void pcs_wrap_op(int id, int op, int addr, long long wdata_low, long long wdata_high, int keep, long long cycle);
void pcs_wrap_rdata(int wrapper, long long low, long long high, long long cycle);
void pcs_wrap_pins(int own, int ack, int rvalid, int err, long long cycle);
void pcs_wrap_advance(long long cycle);
void pcs_wrap_set_mode(int wrapper, int mode, int deadline, long long cycle);
void pcs_wrap_track(int enable);
void pcs_wrap_expect_quiet(int wrapper, int quiet);
long long pcs_wrap_value(int wrapper, int which);
/* expected alarm bits 9 and 10 raised since the last clear */
int pcs_wrap_alarms(void);
void pcs_wrap_clear_alarms(void);
long long pcs_wrap_class(int error_class, int bound);
int pcs_wrap_selftest(void);

#ifdef __cplusplus
}
#endif

#endif
