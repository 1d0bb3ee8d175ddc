// wrapper model
import "DPI-C" function void pcs_wrap_configure(input int count);
import "DPI-C" function void pcs_wrap_geometry(
  input int wrapper,
  input int words_log2,
  input int width,
  input int row_log2
);
import "DPI-C" function longint pcs_wrap_descriptor(input int wrapper);
import "DPI-C" function void pcs_wrap_clear_faults(input int wrapper);
import "DPI-C" function int pcs_wrap_add_fault(
  input int wrapper,
  input int kind,
  input int addr,
  input int bit_index,
  input int partner_addr,
  input int partner_bit,
  input int trigger,
  input int value,
  input longint cycles
);
import "DPI-C" function void pcs_wrap_program(
  input int transparent,
  input int index,
  input int element
);
import "DPI-C" function void pcs_wrap_program_control(
  input int transparent,
  input int last,
  input int background_mask
);
import "DPI-C" function void pcs_wrap_poke(
  input int wrapper,
  input int addr,
  input longint low,
  input longint high,
  input longint cycle
);
import "DPI-C" function void pcs_wrap_user_write(
  input int wrapper,
  input int addr,
  input longint data,
  input longint cycle
);
import "DPI-C" function longint pcs_wrap_user_read(
  input int wrapper,
  input int addr,
  input longint cycle
);
import "DPI-C" function int pcs_wrap_user_read_error();
import "DPI-C" function longint pcs_wrap_peek(
  input int wrapper,
  input int addr,
  input int half
);
import "DPI-C" function int pcs_wrap_check_bit(
  input int wrapper,
  input int addr,
  input longint data
);
import "DPI-C" function int pcs_wrap_march_run(
  input int wrapper,
  input int skip_pause,
  input longint cycle
);
import "DPI-C" function int pcs_wrap_segment_run(
  input int wrapper,
  input int segment,
  input int skip_pause,
  input longint cycle
);
import "DPI-C" function longint pcs_wrap_outcome(
  input int wrapper,
  input int which
);
import "DPI-C" function int pcs_wrap_fail_word(
  input int wrapper,
  input int index
);
import "DPI-C" function void pcs_wrap_block_reset(input longint cycle);
import "DPI-C" function void pcs_wrap_op(
  input int id,
  input int op,
  input int addr,
  input longint wdata_low,
  input longint wdata_high,
  input int keep,
  input longint cycle
);
import "DPI-C" function void pcs_wrap_rdata(
  input int wrapper,
  input longint low,
  input longint high,
  input longint cycle
);
import "DPI-C" function void pcs_wrap_pins(
  input int own,
  input int ack,
  input int rvalid,
  input int err,
  input longint cycle
);
import "DPI-C" function void pcs_wrap_advance(input longint cycle);
import "DPI-C" function void pcs_wrap_set_mode(
  input int wrapper,
  input int mode,
  input int deadline,
  input longint cycle
);
import "DPI-C" function void pcs_wrap_track(input int enable);
import "DPI-C" function void pcs_wrap_expect_quiet(
  input int wrapper,
  input int quiet
);
import "DPI-C" function longint pcs_wrap_value(
  input int wrapper,
  input int which
);
import "DPI-C" function int pcs_wrap_alarms();
import "DPI-C" function void pcs_wrap_clear_alarms();
import "DPI-C" function longint pcs_wrap_class(
  input int error_class,
  input int bound
);
import "DPI-C" function void pcs_model_expect_optional_report(
  input int error_class,
  input int memory,
  input int addr,
  input int syndrome
);

// selectors, as in the model's header
localparam int WrapTests = 0;
localparam int WrapPassed = 1;
localparam int WrapFailed = 2;
localparam int WrapSegments = 3;
localparam int WrapSweeps = 4;
localparam int WrapReadErrors = 5;
localparam int WrapGrantTimeouts = 6;
localparam int WrapProtocolMin = 7;
localparam int WrapProtocolMax = 8;
localparam int WrapLastReason = 9;
localparam int WrapLastFailed = 10;
localparam int WrapLastKept = 11;
localparam int WrapNextSegment = 12;
localparam int WrapGrants = 13;
localparam int WrapReleases = 14;
localparam int WrapChanged = 15;
localparam int WrapLastFailWord = 16;
localparam int WrapOperations = 17;
localparam int WrapActiveMode = 18;
localparam int WrapOverdueDue = 19;
localparam int WrapAborts = 20;
localparam int WrapLastGrantEnd = 21;
localparam int WrapViolations = 22;
localparam int WrapStrays = 23;
localparam int WrapLastErrorCycle = 24;
localparam int WrapOverdueCycle = 25;
localparam int WrapOutPass = 0;
localparam int WrapOutKeep = 1;
localparam int WrapOutFailTotal = 2;
localparam int WrapOutFirstFail = 3;
localparam int WrapOutCopyFails = 4;
localparam int WrapOutMismatch = 5;
localparam int WrapOutOperations = 6;
localparam int WrapOutSegment = 7;
