localparam longint WordMask55 = (longint'(1) << 55) - 1;
localparam int SegmentWords = 64;
localparam int Segments = RefWords / SegmentWords;

typedef struct {
  longint done;
  int addr;
  longint data;
} ref_write_record_t;

function automatic longint random_data48();
  return {16'($urandom()), 32'($urandom())};
endfunction

function automatic longint ref_peek(int addr);
  return longint'(pcs_sram_fault_pkg::sram_peek(MemRef, addr)) & WordMask55;
endfunction

// the whole store from a seed, through the backdoor, told to the model
task automatic fill_ref_store();
  for (int addr = 0; addr < RefWords; addr++) begin
    longint word = pcs_model_encode(random_data48(), addr);
    pcs_sram_fault_pkg::sram_poke(MemRef, addr, pcs_sram_fault_pkg::sram_word_t'(word));
    void'(pcs_model_ref_poke(addr, word, cycle));
  end
endtask

task automatic tte_status(output int segment, output bit locked, output int sweeps);
  int unsigned data;
  rd(hdr("PCS_TTE_STATUS_OFFSET"), data);
  segment = get_field(data, "PCS_TTE_STATUS_SEGMENT");
  locked  = get_field(data, "PCS_TTE_STATUS_LOCKED", 1);
  sweeps  = get_field(data, "PCS_TTE_STATUS_SWEEPS");
endtask

// absolute position: segments since reset
task automatic tte_position(output int position, output bit locked);
  int segment;
  int sweeps;
  tte_status(segment, locked, sweeps);
  position = sweeps * Segments + segment;
endtask

// poll until the engine has the given segment locked; 0 if it was missed or never came
task automatic tte_wait_locked(input int position, input longint limit, output bit seen);
  int now;
  bit locked;
  longint deadline = cycle + limit;
  seen = 1'b0;
  do begin
    tte_position(now, locked);
    if (now == position && locked) begin
      seen = 1'b1;
      return;
    end
  end while (now <= position && cycle < deadline);
endtask

task automatic tte_wait_past(input int position, input longint limit, output bit seen);
  int now;
  bit locked;
  longint deadline = cycle + limit;
  do begin
    tte_position(now, locked);
    if (now <= position) begin
      wait_cycles(16);
    end
  end while (now <= position && cycle < deadline);
  seen = now > position;
endtask

task automatic ref_write_logged(input int addr, input longint data,
                                inout ref_write_record_t log[$]);
  ref_write_record_t record;
  ref_write(addr, data);
  record.done = apb.last_done;
  record.addr = addr;
  record.data = data;
  log.push_back(record);
endtask

// a read through REF_CMD returns the last value written, clean
task automatic ref_check(input int addr, input string phase);
  longint data;
  int state;
  int waits;
  longint expected = pcs_model_decode_data(pcs_model_ref_word(addr), addr);
  ref_read(addr, data, state, waits);
  if (data != expected || state != hdr("PCS_STATE_CLEAN")) begin
    tb_error($sformatf(
             "%s: reference word %0d reads 0x%012x state %0d, expected 0x%012x clean",
             phase,
             addr,
             data,
             state,
             expected
             ));
  end
endtask

function automatic int trace_writes_from(int low, int high, longint after);
  int count = 0;
  foreach (trace[index]) begin
    if (trace[index].write && trace[index].at > after && trace[index].addr >= low &&
        trace[index].addr <= high) begin
      count++;
    end
  end
  return count;
endfunction

// reads of the range since its last write, or -1 before any write
function automatic int trace_reads_since_write(int low, int high);
  int count = 0;
  for (int index = trace.size() - 1; index >= 0; index--) begin
    if (trace[index].addr >= low && trace[index].addr <= high) begin
      if (trace[index].write) begin
        return count;
      end
      count++;
    end
  end
  return -1;
endfunction

function automatic bit is_apb_write(trace_entry_t entry, ref_write_record_t log[$]);
  foreach (log[index]) begin
    if (log[index].addr == entry.addr && entry.at <= log[index].done &&
        entry.at >= log[index].done - 8) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// segment phases from the memory trace: copy reads, first test write, write-back of every word
task automatic segment_phases(input int segment, input ref_write_record_t log[$],
                              output longint lock_start, output longint copy_read[SegmentWords],
                              output longint test_start, output longint restore_start,
                              output longint restore_write[SegmentWords],
                              output longint restore_end, output longint last_test_read);
  int base = segment * SegmentWords;
  int distinct;
  bit seen[SegmentWords];
  longint first_write = -1;
  lock_start = trace.size() > 0 ? trace[0].at - 1 : 0;
  foreach (trace[index]) begin
    if (trace[index].write && trace[index].addr >= base) begin
      first_write = trace[index].at;
      break;
    end
  end
  foreach (trace[index]) begin
    if (trace[index].write && trace[index].addr < base &&
        (first_write < 0 || trace[index].at < first_write)) begin
      lock_start = trace[index].at;
    end
  end
  for (int word = 0; word < SegmentWords; word++) begin
    copy_read[word] = -1;
    restore_write[word] = -1;
    seen[word] = 1'b0;
  end
  test_start = -1;
  foreach (trace[index]) begin
    int word = trace[index].addr - base;
    if (word < 0 || trace[index].at <= lock_start) begin
      continue;
    end
    if (!trace[index].write && copy_read[word] < 0) begin
      copy_read[word] = trace[index].at;
    end
    if (trace[index].write && test_start < 0 && !is_apb_write(trace[index], log)) begin
      test_start = trace[index].at;
    end
  end
  distinct = 0;
  restore_start = -1;
  restore_end = -1;
  for (int index = trace.size() - 1; index >= 0 && distinct < SegmentWords; index--) begin
    int word = trace[index].addr - base;
    if (word < 0 || !trace[index].write || trace[index].at <= lock_start || is_apb_write(
            trace[index], log
        )) begin
      continue;
    end
    if (restore_end < 0) begin
      restore_end = trace[index].at;
    end
    if (!seen[word]) begin
      seen[word] = 1'b1;
      restore_write[word] = trace[index].at;
      distinct++;
    end
    restore_start = trace[index].at;
  end
  if (distinct < SegmentWords) begin
    restore_start = -1;
  end
  last_test_read = -1;
  foreach (trace[index]) begin
    if (!trace[index].write && trace[index].addr >= base && trace[index].at < restore_start) begin
      last_test_read = trace[index].at;
    end
  end
endtask

task automatic test_tte();
  int episodes_limit = 6;
  string phase_name[6] = '{
      "before the lock",
      "locked, before the word's copy",
      "during the test",
      "write-back, before the word's",
      "write-back, after the word's",
      "after the unlock"
  };
  int phase_count[6];
  longint snapshot[];
  ref_write_record_t writes_log[$];
  int position;
  int start_position;
  bit locked;
  bit seen;
  int episodes_done;
  int overlaps;
  int unsigned data;
  int mismatches;
  int popped;
  int error_segment;
  int fault_segment;
  int error_word[3];
  longint error_mask[3];
  longint error_clean[3];
  int fault_word;
  int fault_bit;
  longint latency;
  pcs_sram_fault_pkg::sram_fault_t fault;

  init_roles();
  reset_and_init();

  // known contents, checked through APB
  fill_ref_store();
  for (int sample = 0; sample < 12; sample ++) begin
    ref_check($urandom_range(RefWords - 1), "backdoor fill");
  end

  // readout of 256 reference words per channel, channel 0 slots placed by the test
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")));
  program_short_march();
  // segments timed for the APB episodes, so a program without the retention pause
  program_tte_pause_free();
  snapshot = new[RefWords];
  for (int addr = 0; addr < RefWords; addr++) begin
    snapshot[addr] = ref_peek(addr);
    if (snapshot[addr] != pcs_model_ref_word(addr)) begin
      tb_error($sformatf("reference word %0d changed before the test started", addr));
    end
  end
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeUniform, 150);
  end
  begin_slots(cycle + 20, 7000, 1'b0, 200);
  tdc.next_slot[0] = -1;
  tdc.schedule_slot(cycle + 30, 0);
  axis.always_ready();

  // the engine starts
  tte_position(start_position, locked);
  for (int count = 0; count < 400 && start_position == 0 && !locked; count++) begin
    wait_cycles(50);
    tte_position(start_position, locked);
  end
  $display("tte: TTE_STATUS shows segment %0d locked %0d at %0d", start_position, locked, cycle);
  if (start_position == 0 && !locked) begin
    tb_error("transparent test never started: TTE_STATUS stays 0 for 20,000 cycles");
    return;
  end

  // DR-3: APB writes and reads around one locked segment, readout streaming it
  position = start_position + 1;
  while (episodes_done < episodes_limit && errors == 0) begin
    int segment;
    int base;
    longint lock_seen;
    longint packet_from;
    longint lock_start;
    longint copy_read[SegmentWords];
    longint test_start;
    longint restore_start;
    longint restore_write[SegmentWords];
    longint restore_end;
    longint last_test_read;
    longint deadline;
    int episode_writes;
    int covered;
    int now;

    // a segment read by channel 0's packets, whose lock is still ahead
    tte_position(now, locked);
    if (position <= now) begin
      position = now + 1;
    end
    while ((position % Segments) % 16 >= 4 || position % Segments == 0) begin
      position++;
    end
    segment = position % Segments;
    base = segment * SegmentWords;
    trace_start(MemRef, base - SegmentWords, base + SegmentWords - 1);
    tte_wait_locked(position, 60_000, seen);
    lock_seen = cycle;
    if (!seen) begin
      tb_error($sformatf("segment %0d (position %0d) never seen locked", segment, position));
      break;
    end
    episode_writes = writes_log.size();

    // before the copy reaches the word
    ref_write_logged(base + 56 + episodes_done % 8, random_data48(), writes_log);
    ref_check(base + 56 + episodes_done % 8, "written before its copy");
    ref_check(base + 50, "unwritten word while locked");

    // during the test pass, with channel 0 streaming the segment's reference words
    deadline = cycle + 30_000;
    while (trace_writes_from(
        base, base + SegmentWords - 1, lock_seen - 64
    ) == 0 && cycle < deadline) begin
      wait_cycles(1);
    end
    packet_from = -1;
    if (cycle - tdc.last_slot[0] > 3000) begin
      tdc.schedule_slot(cycle + 2, 0);
      packet_from = cycle + 2;
    end
    ref_write_logged(base + 8 + episodes_done, random_data48(), writes_log);
    ref_check(base + 8 + episodes_done, "written during the test");
    for (int sample = 0; sample < 4; sample ++) begin
      ref_check(base + 20 + 7 * sample, "unwritten word during the test");
    end

    // in the last read element, then through the write-back
    while (trace_reads_since_write(
        base, base + SegmentWords - 1
    ) < 40 + 6 * (episodes_done % 4) && cycle < deadline) begin
      wait_cycles(1);
    end
    ref_write_logged(base + 63 - episodes_done, random_data48(), writes_log);
    ref_write_logged(base + 2 + episodes_done, random_data48(), writes_log);
    ref_write_logged(base + 40 - episodes_done, random_data48(), writes_log);
    ref_check(base + 63 - episodes_done, "written near the write-back");
    ref_check(base + 2 + episodes_done, "written near the write-back");
    ref_check(base + 40 - episodes_done, "written near the write-back");
    tte_wait_past(position, 30_000, seen);
    wait_cycles(20);
    trace_stop();
    if (!seen) begin
      tb_error($sformatf("segment %0d never unlocked", segment));
      break;
    end

    // classify the writes by the phases seen at the memory
    segment_phases(segment, writes_log, lock_start, copy_read, test_start, restore_start,
                   restore_write, restore_end, last_test_read);
    $display(
        "tte: segment %0d locked from %0d, copy %0d..%0d, test writes from %0d, write-back %0d..%0d, last test read %0d, %0d cycles",
        segment, lock_start, copy_read[0], copy_read[SegmentWords-1], test_start, restore_start,
        restore_end, last_test_read, restore_end - lock_start);
    if (test_start < 0 || restore_start < 0) begin
      tb_error($sformatf(
               "segment %0d: no test writes or no write-back of all 64 words seen", segment));
      break;
    end
    for (int index = episode_writes; index < writes_log.size(); index++) begin
      int word = writes_log[index].addr - base;
      longint done = writes_log[index].done;
      int phase;
      if (done <= lock_start) phase = 0;
      else if (copy_read[word] < 0 || done < copy_read[word]) phase = 1;
      else if (done < restore_start) phase = 2;
      else if (done < restore_write[word]) phase = 3;
      else if (done <= restore_end + 2) phase = 4;
      else phase = 5;
      phase_count[phase]++;
      $display("tte: APB write of word %0d done at %0d: %s", writes_log[index].addr, done,
               phase_name[phase]);
    end
    if (packet_from >= 0) begin
      longint first_beat = packet_from + base;
      longint last_beat = packet_from + base + SegmentWords + 64;
      $display("tte: channel 0 boundary at %0d, its packet streams the segment about %0d..%0d",
               packet_from, first_beat, last_beat);
      if (first_beat < restore_start && last_beat > test_start) begin
        overlaps++;
      end
    end
    episodes_done++;
    position++;
    covered = 0;
    for (int phase = 1; phase <= 4; phase++) begin
      covered += phase_count[phase] > 0;
    end
    if (covered == 4 && episodes_done >= 3 && overlaps > 0) begin
      break;
    end
  end
  for (int phase = 0; phase < 6; phase++) begin
    $display("tte: APB writes %s: %0d", phase_name[phase], phase_count[phase]);
  end
  for (int phase = 1; phase <= 4; phase++) begin
    if (phase_count[phase] == 0) begin
      tb_error($sformatf("no APB write landed %s", phase_name[phase]));
    end
  end
  $display("tte: %0d episodes, %0d with channel 0 streaming the segment during its test",
           episodes_done, overlaps);
  if (errors != 0) begin
    return;
  end

  // a clean store gives no signature report
  rd(err_count_reg(hdr("PCS_CLASS_SIGNATURE")), data);
  tte_position(position, locked);
  $display("tte: %0d signature reports after %0d segments", data, position - start_position);
  if (data != 0) begin
    tb_error($sformatf("%0d signature reports on a clean store", data));
  end

  // single-bit errors ahead of the engine, a stuck-at cell in a later segment
  error_segment = position % Segments + 2;
  while (error_segment % 16 < 4) error_segment++;
  fault_segment = error_segment + 2;
  while (fault_segment % 16 < 4) fault_segment++;
  if (fault_segment >= Segments) begin
    tb_error("the store is too small for the error segments");
    return;
  end
  clear_alarms();
  error_word[0] = error_segment * SegmentWords + 7;
  error_word[1] = error_segment * SegmentWords + 40;
  error_word[2] = error_segment * SegmentWords + 51;
  error_mask[0] = longint'(1) << 5;
  error_mask[1] = longint'(1) << 50;
  error_mask[2] = (longint'(1) << 30) | (longint'(1) << 31);
  for (int index = 0; index < 3; index++) begin
    longint bad;
    error_clean[index] = ref_peek(error_word[index]);
    bad = error_clean[index] ^ error_mask[index];
    pcs_sram_fault_pkg::sram_flip(MemRef, error_word[index],
                                  pcs_sram_fault_pkg::sram_word_t'(error_mask[index]));
    void'(pcs_model_ref_flip(error_word[index], error_mask[index], cycle));
    pcs_model_expect_report(index < 2 ? hdr("PCS_CLASS_REF_CE") : hdr("PCS_CLASS_REF_UE"), MemRef,
                            error_word[index], pcs_model_decode_syndrome(bad, error_word[index]));
  end
  fault_word = fault_segment * SegmentWords + 21;
  fault_bit = 13;
  fault = pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultStuckAt, fault_word, fault_bit);
  fault.value = ref_peek(fault_word) >> fault_bit;
  if (!pcs_sram_fault_pkg::sram_add_fault(MemRef, fault)) begin
    tb_error("stuck-at fault refused");
  end
  pcs_model_expect_report(hdr("PCS_CLASS_SIGNATURE"), MemRef, fault_segment * SegmentWords, -1);
  $display(
      "tte: single-bit errors in words %0d and %0d, a double-bit error in word %0d, stuck-at-%0d on word %0d bit %0d",
      error_word[0], error_word[1], error_word[2], fault.value, fault_word, fault_bit);

  trace_start(MemRef, error_segment * SegmentWords,
              fault_segment * SegmentWords + SegmentWords - 1);
  tte_wait_past(position - position % Segments + error_segment, 60_000, seen);
  begin
    longint read_at = -1;
    foreach (trace[index]) begin
      if (!trace[index].write && trace[index].addr == error_word[2] && read_at < 0) begin
        read_at = trace[index].at;
      end
    end
    if (read_at < 0) begin
      tb_error("the transparent test never read the uncorrectable word");
    end else begin
      measure_alarm(read_at + 1, "uncorrectable word read by the transparent test", 16, latency);
    end
  end
  if (ref_peek(error_word[2]) != (error_clean[2] ^ error_mask[2])) begin
    tb_error($sformatf(
             "uncorrectable word %0d not written back as it was read: 0x%014x",
             error_word[2],
             ref_peek(
                 error_word[2]
             )
             ));
  end
  clear_alarms();
  for (int index = 0; index < 2; index++) begin
    longint now = ref_peek(error_word[index]);
    $display("tte: word %0d after its segment: 0x%014x (clean 0x%014x)", error_word[index], now,
             error_clean[index]);
    if (now != error_clean[index]) begin
      tb_error($sformatf("word %0d not written back corrected", error_word[index]));
    end
    void'(pcs_model_ref_poke(error_word[index], now, cycle));
  end
  tte_wait_past(position - position % Segments + fault_segment, 60_000, seen);
  wait_cycles(40);
  trace_stop();
  begin
    longint lock_start;
    longint copy_read[SegmentWords];
    longint test_start;
    longint restore_start;
    longint restore_write[SegmentWords];
    longint restore_end;
    longint last_test_read;
    ref_write_record_t none[$];
    segment_phases(fault_segment, none, lock_start, copy_read, test_start, restore_start,
                   restore_write, restore_end, last_test_read);
    $display("tte: faulty segment %0d locked from %0d, last test read %0d, write-back %0d..%0d",
             fault_segment, lock_start, last_test_read, restore_start, restore_end);
    if (last_test_read < 0) begin
      tb_error("the faulty segment's test reads were not seen");
    end else begin
      measure_alarm(last_test_read + 1, "signature mismatch", 16, latency);
    end
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("tte: ALARM_STATUS 0x%02x after the faulty segment", data);
  if (!data[hdr("PCS_ALARM_SIGNATURE")]) begin
    tb_error("no signature alarm for a stuck-at cell");
  end
  pcs_sram_fault_pkg::sram_clear_faults(MemRef);

  // engine off, then the store against the snapshot and the APB writes
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  if (cycle - tdc.last_slot[0] < 3000) begin
    wait_until(tdc.last_slot[0] + 3000);
  end
  tdc.schedule_slot(cycle + 4, 0);
  wait_cycles(4000);
  begin
    int parked;
    bit locked_before;
    tte_position(parked, locked_before);
    wait_cycles(4000);
    tte_position(position, locked);
    $display("tte: engine off, TTE_STATUS position %0d then %0d, locked %0d", parked, position,
             locked);
    if (locked || position != parked) begin
      tb_error("the transparent test engine still runs after it was turned off");
    end
  end
  for (int addr = 0; addr < RefWords; addr++) begin
    longint expected = pcs_model_ref_word(addr);
    if (ref_peek(addr) != expected) begin
      mismatches++;
      if (mismatches <= 8) begin
        tb_error($sformatf(
                 "reference word %0d holds 0x%014x, expected 0x%014x (before 0x%014x)",
                 addr,
                 ref_peek(
                     addr
                 ),
                 expected,
                 snapshot[addr]
                 ));
      end
    end
  end
  $display("tte: store compared, %0d of %0d words differ, %0d APB writes applied", mismatches,
           RefWords, writes_log.size());

  flush();
  check_counters();
  check_class_counts(32'h18f);
  ref_write(error_word[2], 48'h0bad_0000_0bad);
  drain_fifo(popped);
  $display("tte: %0d fifo reports matched the model", popped);
endtask
