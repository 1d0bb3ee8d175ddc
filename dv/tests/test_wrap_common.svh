// memory wrapper tests, dispatched from tb_top

localparam int WrapBuffers = 4;
localparam int WrapWordsOf[WrapBuffers] = '{1024, 256, 4096, 64};
localparam int WrapWidthOf[WrapBuffers] = '{64, 32, 16, 48};
localparam int WrapRowWordsOf[WrapBuffers] = '{32, 16, 64, 8};
localparam int WrapModeOff = 0;
localparam int WrapModeMarch = 1;
localparam int WrapModeTransparent = 2;
localparam int WrapAlarmLimit = 16;
localparam longint WrapSlotCycles = 3000;

function automatic int unsigned wrap_reg(string name, int wrapper);
  return hdr({"PCS_WRAP_", name, "_BASE"}) + wrapper * hdr("PCS_WRAP_STRIDE");
endfunction

function automatic pcs_pkg::mem_id_t wrap_mem(int wrapper);
  return pcs_pkg::MemIdWrapperBase + pcs_pkg::mem_id_t'(wrapper);
endfunction

// user models of the four buffers
function automatic void wrap_traffic(int wrapper, int read_percent, int write_percent);
  case (wrapper)
    0: begin
      wrap_bus.user0.read_percent  = read_percent;
      wrap_bus.user0.write_percent = write_percent;
    end
    1: begin
      wrap_bus.user1.read_percent  = read_percent;
      wrap_bus.user1.write_percent = write_percent;
    end
    2: begin
      wrap_bus.user2.read_percent  = read_percent;
      wrap_bus.user2.write_percent = write_percent;
    end
    default: begin
      wrap_bus.user3.read_percent  = read_percent;
      wrap_bus.user3.write_percent = write_percent;
    end
  endcase
endfunction

function automatic void wrap_grant_delay(int wrapper, int low, int high);
  case (wrapper)
    0: begin
      wrap_bus.user0.ack_delay_min = low;
      wrap_bus.user0.ack_delay_max = high;
    end
    1: begin
      wrap_bus.user1.ack_delay_min = low;
      wrap_bus.user1.ack_delay_max = high;
    end
    2: begin
      wrap_bus.user2.ack_delay_min = low;
      wrap_bus.user2.ack_delay_max = high;
    end
    default: begin
      wrap_bus.user3.ack_delay_min = low;
      wrap_bus.user3.ack_delay_max = high;
    end
  endcase
endfunction

function automatic void wrap_refuse(int wrapper, int percent, bit never);
  case (wrapper)
    0: begin
      wrap_bus.user0.refuse_percent = percent;
      wrap_bus.user0.never_ack = never;
    end
    1: begin
      wrap_bus.user1.refuse_percent = percent;
      wrap_bus.user1.never_ack = never;
    end
    2: begin
      wrap_bus.user2.refuse_percent = percent;
      wrap_bus.user2.never_ack = never;
    end
    default: begin
      wrap_bus.user3.refuse_percent = percent;
      wrap_bus.user3.never_ack = never;
    end
  endcase
endfunction

// drop the acknowledge after cycles of ownership, in percent of the grants
function automatic void wrap_drop(int wrapper, int after, int percent);
  case (wrapper)
    0: begin
      wrap_bus.user0.drop_after   = after;
      wrap_bus.user0.drop_percent = percent;
    end
    1: begin
      wrap_bus.user1.drop_after   = after;
      wrap_bus.user1.drop_percent = percent;
    end
    2: begin
      wrap_bus.user2.drop_after   = after;
      wrap_bus.user2.drop_percent = percent;
    end
    default: begin
      wrap_bus.user3.drop_after   = after;
      wrap_bus.user3.drop_percent = percent;
    end
  endcase
endfunction

function automatic void wrap_owned_access(int wrapper, int after);
  case (wrapper)
    0: wrap_bus.user0.owned_access_after = after;
    1: wrap_bus.user1.owned_access_after = after;
    2: wrap_bus.user2.owned_access_after = after;
    default: wrap_bus.user3.owned_access_after = after;
  endcase
endfunction

function automatic void wrap_reset_alone(int wrapper, int cycles);
  case (wrapper)
    0: wrap_bus.user0.reset_now(cycles);
    1: wrap_bus.user1.reset_now(cycles);
    2: wrap_bus.user2.reset_now(cycles);
    default: wrap_bus.user3.reset_now(cycles);
  endcase
endfunction

function automatic void wrap_write_word(int wrapper, int addr, logic [63:0] data);
  case (wrapper)
    0: wrap_bus.user0.write_word(addr, data);
    1: wrap_bus.user1.write_word(addr, data);
    2: wrap_bus.user2.write_word(addr, data);
    default: wrap_bus.user3.write_word(addr, data);
  endcase
endfunction

function automatic void wrap_read_word(int wrapper, int addr);
  case (wrapper)
    0: wrap_bus.user0.read_word(addr);
    1: wrap_bus.user1.read_word(addr);
    2: wrap_bus.user2.read_word(addr);
    default: wrap_bus.user3.read_word(addr);
  endcase
endfunction

function automatic int wrap_directed_left(int wrapper);
  case (wrapper)
    0: return wrap_bus.user0.directed.size();
    1: return wrap_bus.user1.directed.size();
    2: return wrap_bus.user2.directed.size();
    default: return wrap_bus.user3.directed.size();
  endcase
endfunction

function automatic void wrap_fill(int wrapper);
  case (wrapper)
    0: wrap_bus.user0.fill(0);
    1: wrap_bus.user1.fill(0);
    2: wrap_bus.user2.fill(0);
    default: wrap_bus.user3.fill(0);
  endcase
endfunction

// user figures: reads checked, reads unchecked, read errors, writes, early writes, lost seen,
// grants, refusals, drops, accesses while owned, resets
function automatic longint wrap_user_stat(int wrapper, int which);
  case (wrapper)
    0:
    return wrap_user_stat_of(
        which,
        wrap_bus.user0.reads_checked,
        wrap_bus.user0.reads_unchecked,
        wrap_bus.user0.read_errors,
        wrap_bus.user0.writes_done,
        wrap_bus.user0.writes_early,
        wrap_bus.user0.lost_seen,
        wrap_bus.user0.grants,
        wrap_bus.user0.drops,
        wrap_bus.user0.owned_accesses,
        wrap_bus.user0.directed_reads_checked
    );
    1:
    return wrap_user_stat_of(
        which,
        wrap_bus.user1.reads_checked,
        wrap_bus.user1.reads_unchecked,
        wrap_bus.user1.read_errors,
        wrap_bus.user1.writes_done,
        wrap_bus.user1.writes_early,
        wrap_bus.user1.lost_seen,
        wrap_bus.user1.grants,
        wrap_bus.user1.drops,
        wrap_bus.user1.owned_accesses,
        wrap_bus.user1.directed_reads_checked
    );
    2:
    return wrap_user_stat_of(
        which,
        wrap_bus.user2.reads_checked,
        wrap_bus.user2.reads_unchecked,
        wrap_bus.user2.read_errors,
        wrap_bus.user2.writes_done,
        wrap_bus.user2.writes_early,
        wrap_bus.user2.lost_seen,
        wrap_bus.user2.grants,
        wrap_bus.user2.drops,
        wrap_bus.user2.owned_accesses,
        wrap_bus.user2.directed_reads_checked
    );
    default:
    return wrap_user_stat_of(
        which,
        wrap_bus.user3.reads_checked,
        wrap_bus.user3.reads_unchecked,
        wrap_bus.user3.read_errors,
        wrap_bus.user3.writes_done,
        wrap_bus.user3.writes_early,
        wrap_bus.user3.lost_seen,
        wrap_bus.user3.grants,
        wrap_bus.user3.drops,
        wrap_bus.user3.owned_accesses,
        wrap_bus.user3.directed_reads_checked
    );
  endcase
endfunction

localparam int UserChecked = 0;
localparam int UserUnchecked = 1;
localparam int UserReadErrors = 2;
localparam int UserWrites = 3;
localparam int UserEarlyWrites = 4;
localparam int UserLost = 5;
localparam int UserGrants = 6;
localparam int UserDrops = 7;
localparam int UserOwnedAccesses = 8;
localparam int UserDirectedReads = 9;

function automatic longint wrap_user_stat_of(
    int which, longint checked, longint unchecked, longint read_errors, longint writes,
    longint early, longint lost, longint grants, longint drops, longint owned, longint directed);
  case (which)
    UserChecked: return checked;
    UserUnchecked: return unchecked;
    UserReadErrors: return read_errors;
    UserWrites: return writes;
    UserEarlyWrites: return early;
    UserLost: return lost;
    UserGrants: return grants;
    UserDrops: return drops;
    UserOwnedAccesses: return owned;
    default: return directed;
  endcase
endfunction

// results of the directed reads, in order: {read error, data}
function automatic bit wrap_read_result(int wrapper, output logic [63:0] data, output bit error);
  logic [64:0] result;
  int size;
  case (wrapper)
    0: size = wrap_bus.user0.directed_results.size();
    1: size = wrap_bus.user1.directed_results.size();
    2: size = wrap_bus.user2.directed_results.size();
    default: size = wrap_bus.user3.directed_results.size();
  endcase
  if (size == 0) begin
    data  = '0;
    error = 1'b0;
    return 1'b0;
  end
  case (wrapper)
    0: result = wrap_bus.user0.directed_results.pop_front();
    1: result = wrap_bus.user1.directed_results.pop_front();
    2: result = wrap_bus.user2.directed_results.pop_front();
    default: result = wrap_bus.user3.directed_results.pop_front();
  endcase
  error = result[64];
  data  = result[63:0];
  return 1'b1;
endfunction

// directed accesses done, and their read results waiting
task automatic wrap_wait_directed(input int wrapper, input longint limit = 20_000);
  longint deadline = cycle + limit;
  while (wrap_directed_left(
      wrapper
  ) > 0 && cycle < deadline) begin
    wait_cycles(8);
  end
  wait_cycles(4);
  if (wrap_directed_left(wrapper) > 0) begin
    tb_error($sformatf(
             "wrapper %0d: %0d directed accesses not done after %0d cycles",
             wrapper,
             wrap_directed_left(
                 wrapper
             ),
             limit
             ));
  end
endtask

function automatic logic [63:0] wrap_last_read(int wrapper, output bit error);
  case (wrapper)
    0: begin
      error = wrap_bus.user0.last_directed_error;
      return 64'(wrap_bus.user0.last_directed_data);
    end
    1: begin
      error = wrap_bus.user1.last_directed_error;
      return 64'(wrap_bus.user1.last_directed_data);
    end
    2: begin
      error = wrap_bus.user2.last_directed_error;
      return 64'(wrap_bus.user2.last_directed_data);
    end
    default: begin
      error = wrap_bus.user3.last_directed_error;
      return 64'(wrap_bus.user3.last_directed_data);
    end
  endcase
endfunction

// a fault in the array of a wrapper, in the memory model and in the C model
task automatic wrap_fault(input int wrapper, input pcs_sram_fault_pkg::sram_fault_t fault);
  if (!pcs_sram_fault_pkg::sram_exists(wrap_mem(wrapper))) begin
    tb_error($sformatf("wrapper %0d has no memory cell, so its array takes no fault", wrapper));
    return;
  end
  void'(pcs_sram_fault_pkg::sram_add_fault(wrap_mem(wrapper), fault));
  void'(pcs_wrap_add_fault(
      wrapper,
      int'(fault.kind),
      int'(fault.addr),
      int'(fault.bit_index),
      int'(fault.partner_addr),
      int'(fault.partner_bit),
      int'(fault.trigger),
      int'(fault.value),
      longint'(fault.cycles)
  ));
  $display("wrapper %0d: fault %s", wrapper, pcs_sram_fault_pkg::sram_describe(fault));
endtask

task automatic wrap_clear_faults(input int wrapper);
  if (pcs_sram_fault_pkg::sram_exists(wrap_mem(wrapper))) begin
    pcs_sram_fault_pkg::sram_clear_faults(wrap_mem(wrapper));
  end
  pcs_wrap_clear_faults(wrapper);
endtask

// start: reset, channel 0 in short slots so that commits apply, the judge on
task automatic wrap_begin();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_traffic(wrapper, 30, 30);
  end
  init_roles();
  reset_and_init();
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(channel == 0, hdr("PCS_LENGTH_1024")));
  end
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  tdc.start_slots(0, cycle + 20, int'(WrapSlotCycles), 0);
  wait_cycles(WrapSlotCycles + 100);
  wrap_clear_alarms();
endtask

task automatic wrap_clear_alarms();
  clear_alarms();
  pcs_wrap_clear_alarms();
endtask

task automatic wrap_commit();
  bit applied;
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_global_applied(4 * WrapSlotCycles, applied);
endtask

task automatic wrap_mode(input int wrapper, input int mode, input bit skip_pause = 1'b1,
                         input int deadline = 0);
  wr(wrap_reg("MODE", wrapper), mode | (int'(skip_pause) << hdr("PCS_WRAP_MODE_SKIP_PAUSE_SHIFT")));
  wr(wrap_reg("DEADLINE", wrapper), deadline);
endtask

task automatic wrap_all_off();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_mode(wrapper, WrapModeOff);
  end
  wrap_commit();
endtask

// short march: up write, fast-row up read and write inverse, a pause in the first background,
// fast-row down read inverse and write, up read; backgrounds 0 and 6
task automatic wrap_short_march(input int pause = 2000, input int background_mask = 7'h41);
  int unsigned elements[$];
  elements.push_back(32'h0000_0090);
  elements.push_back(32'h0000_0622);
  elements.push_back(32'h0000_000c | (pause << 7));
  elements.push_back(32'h0000_0323);
  elements.push_back(32'h0000_0010);
  program_march(elements, background_mask);
endtask

// short transparent program: write background, read and write inverse, read inverse and write
// background, read background; background 0
task automatic wrap_short_tte(input int background_mask = 1);
  int unsigned elements[$] = '{32'h0000_0090, 32'h0000_0620, 32'h0000_0321, 32'h0000_0010};
  program_tte(elements, background_mask);
endtask

// the wrapper's DONE tests field, read through APB
task automatic wrap_done(input int wrapper, output int tests);
  int unsigned data;
  rd(wrap_reg("DONE", wrapper), data);
  tests = get_field(data, "PCS_WRAP_DONE_TESTS");
endtask

task automatic wrap_wait_done(input int wrapper, input int tests, input longint limit);
  longint deadline = cycle + limit;
  int done;
  do begin
    wait_cycles(500);
    wrap_done(wrapper, done);
  end while (done < tests && cycle < deadline);
  if (done < tests) begin
    tb_error($sformatf(
             "wrapper %0d completed %0d tests or segments in %0d cycles, %0d expected",
             wrapper,
             done,
             limit,
             tests
             ));
  end
endtask

// wait until no request is raised and every drain window has ended
task automatic wrap_wait_idle(input longint limit = 400_000);
  longint deadline = cycle + limit;
  int unsigned info;
  do begin
    wait_cycles(200);
    rd(hdr("PCS_WRAP_INFO_OFFSET"), info);
  end while (get_field(
      info, "PCS_WRAP_INFO_BUSY"
  ) && cycle < deadline);
  if (get_field(info, "PCS_WRAP_INFO_BUSY")) begin
    tb_error($sformatf("a wrapper request still raised after %0d cycles", limit));
  end
  wait_cycles(100);
endtask

// every wrapper register against the model, and the model's counters printed
task automatic wrap_check_registers(input string what);
  for (int wrapper = 0; wrapper < 8; wrapper++) begin
    int unsigned value[8];
    for (int offset = 0; offset < 8; offset++) begin
      rd(hdr("PCS_WRAP_BASE") + wrapper * hdr("PCS_WRAP_STRIDE") + 4 * offset, value[offset]);
    end
    if (wrapper < WrapBuffers) begin
      $display(
          "%s: wrapper %0d: STATUS 0x%05x DONE 0x%08x FAILS 0x%08x LAST_FAIL 0x%08x ERRORS 0x%08x ACTIVE 0x%08x; model tests %0d segments %0d sweeps %0d passed %0d failed %0d read errors %0d timeouts %0d protocol %0d-%0d grants %0d aborts %0d",
          what, wrapper, value[2], value[3], value[4], value[5], value[6], value[7],
          pcs_wrap_value(wrapper, WrapTests), pcs_wrap_value(wrapper, WrapSegments),
          pcs_wrap_value(wrapper, WrapSweeps), pcs_wrap_value(wrapper, WrapPassed), pcs_wrap_value(
          wrapper, WrapFailed), pcs_wrap_value(wrapper, WrapReadErrors), pcs_wrap_value(
          wrapper, WrapGrantTimeouts), pcs_wrap_value(wrapper, WrapProtocolMin), pcs_wrap_value(
          wrapper, WrapProtocolMax), pcs_wrap_value(wrapper, WrapGrants), pcs_wrap_value(
          wrapper, WrapAborts));
    end else if (value[2] != 0 || value[3] != 0 || value[4] != 0 || value[6] != 0) begin
      tb_error($sformatf("%s: registers of absent wrapper %0d read nonzero", what, wrapper));
    end
  end
endtask

// classes 13 to 15 within the model's range, the wrapper alarm bits as the model expects
task automatic wrap_check_logger(input string what);
  int unsigned status;
  int unsigned expected;
  pcs_wrap_advance(cycle);
  for (int error_class = 13; error_class <= 15; error_class++) begin
    int unsigned count;
    rd(err_count_reg(error_class), count);
    if (longint'(count) < pcs_wrap_class(
            error_class, 0
        ) || longint'(count) > pcs_wrap_class(
            error_class, 1
        )) begin
      tb_error($sformatf(
               "%s: ERR_COUNT[%0d] is %0d, model expects %0d to %0d",
               what,
               error_class,
               count,
               pcs_wrap_class(
                   error_class, 0
               ),
               pcs_wrap_class(
                   error_class, 1
               )
               ));
    end
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), status);
  expected = pcs_wrap_alarms();
  for (int alarm = hdr("PCS_ALARM_WRAPPER"); alarm <= hdr("PCS_ALARM_OVERDUE"); alarm++) begin
    if (status[alarm] != expected[alarm]) begin
      tb_error($sformatf(
               "%s: ALARM_STATUS bit %0d is %0b, model expects %0b",
               what,
               alarm,
               status[alarm],
               expected[alarm]
               ));
    end
  end
endtask

// end of a wrapper test: every report against the model, logger, registers and users
task automatic wrap_end(input string what);
  int popped;
  wrap_check_logger(what);
  drain_fifo(popped);
  wrap_check_registers(what);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    $display(
        "%s: buffer %0d: %0d reads checked against the copy, %0d unchecked, %0d read errors, %0d writes (%0d between request and acknowledge), contents lost %0d times, %0d grants, %0d acknowledges dropped, %0d accesses while owned, %0d bus answers, longest request %0d cycles",
        what, wrapper, wrap_user_stat(wrapper, UserChecked), wrap_user_stat(wrapper, UserUnchecked
        ), wrap_user_stat(wrapper, UserReadErrors), wrap_user_stat(wrapper, UserWrites),
        wrap_user_stat(wrapper, UserEarlyWrites), wrap_user_stat(wrapper, UserLost),
        wrap_user_stat(wrapper, UserGrants), wrap_user_stat(wrapper, UserDrops), wrap_user_stat(
        wrapper, UserOwnedAccesses), wrap_bus.answers[wrapper], wrap_bus.longest_grant[wrapper]);
  end
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (pcs_wrap_value(wrapper, WrapViolations) != 0) begin
      tb_error($sformatf(
               "%s: wrapper %0d: %0d violations of the bus rules",
               what,
               wrapper,
               pcs_wrap_value(
                   wrapper, WrapViolations
               )
               ));
    end
  end
endtask

// the alarm after a cause seen on the bus; fault_o must show it within the limit
task automatic wrap_alarm(input longint cause, input string what);
  longint latency;
  if (cause < 0) begin
    tb_error($sformatf("%s: the cause was never seen on the bus", what));
    return;
  end
  measure_alarm(cause, what, WrapAlarmLimit, latency);
endtask

`include "../tests/test_wrap_march.svh"
`include "../tests/test_wrap_transparent.svh"
`include "../tests/test_wrap_faults.svh"
`include "../tests/test_wrap_protocol.svh"
`include "../tests/test_wrap_reset.svh"
`include "../tests/test_wrap_stress.svh"

function automatic bit wrap_test_known(string name);
  return name inside {"wrap_march", "wrap_transparent", "wrap_faults", "wrap_check_bit",
                        "wrap_protocol", "wrap_drain", "wrap_reset", "wrap_user_early",
                        "wrap_stages", "wrap_overdue", "wrap_stress"};
endfunction

// one process per test, as in tb_top
task automatic run_wrap_test(string name);
  fork
    if (name == "wrap_march") test_wrap_march();
    if (name == "wrap_transparent") test_wrap_transparent();
    if (name == "wrap_faults") test_wrap_faults();
    if (name == "wrap_check_bit") test_wrap_check_bit();
    if (name == "wrap_protocol") test_wrap_protocol();
    if (name == "wrap_drain") test_wrap_drain();
    if (name == "wrap_reset") test_wrap_reset();
    if (name == "wrap_user_early") test_wrap_user_early();
    if (name == "wrap_stages") test_wrap_stages();
    if (name == "wrap_overdue") test_wrap_overdue();
    if (name == "wrap_stress") test_wrap_stress();
  join
endtask
