longint latch_lock_at[int];

// poll until the segment at this position is locked; -1 if it was missed
task automatic latch_wait_locked(input int target, input longint limit, output longint seen_at);
  int position;
  bit locked;
  longint deadline = cycle + limit;
  seen_at = -1;
  do begin
    tte_position(position, locked);
    if (locked && !latch_lock_at.exists(position)) begin
      latch_lock_at[position] = apb.last_done;
    end
    if (locked && position == target) begin
      seen_at = apb.last_done;
      return;
    end
    wait_cycles(4);
  end while (position <= target && cycle < deadline);
endtask

task automatic latch_signatures(output int count);
  int unsigned data;
  rd(err_count_reg(hdr("PCS_CLASS_SIGNATURE")), data);
  count = data;
endtask

// a program change while the segment is under test, checked still under test after the boundary
task automatic latch_commit_during(input int segment, input string what);
  longint seen_at;
  int position;
  bit locked;
  latch_wait_locked(segment, 60_000, seen_at);
  if (seen_at < 0) begin
    tb_error($sformatf("segment %0d never seen locked", segment));
    return;
  end
  commit_on_channel0();
  tte_position(position, locked);
  $display("tte_latch: %s committed at channel 0's boundary %0d, segment %0d locked from about %0d, still locked %0d",
           what, tdc.last_slot[0], segment, seen_at, locked && position == segment);
  if (!locked || position != segment) begin
    tb_error($sformatf("the commit did not land while segment %0d was under test", segment));
  end
endtask

task automatic test_tte_latch();
  localparam int unsigned ReadOnly = 32'h0000_0010;
  int segments[4] = '{3, 4, 8, 9};
  int fault_word[4];
  longint seen_at;
  int count;
  int popped;
  int mismatches;

  quiet_channel0_setup();

  // a stuck-at cell holding its value in each segment: found by a write of the inverse only,
  // which leaves check bit 1 as it is
  for (int index = 0; index < 4; index++) begin
    pcs_sram_fault_pkg::sram_fault_t fault;
    longint inverse = pcs_model_tte_pattern(0, 1);
    int bit_index = $urandom_range(54);
    while (!inverse[bit_index]) begin
      bit_index = $urandom_range(54);
    end
    fault_word[index] = segments[index] * SegmentWords + $urandom_range(SegmentWords - 1);
    fault = pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultStuckAt, fault_word[index],
                                           bit_index);
    fault.value = ref_peek(fault_word[index]) >> bit_index;
    if (!pcs_sram_fault_pkg::sram_add_fault(MemRef, fault)) begin
      tb_error("stuck-at fault refused");
    end
  end
  pcs_model_expect_report(hdr("PCS_CLASS_SIGNATURE"), MemRef, segments[0] * SegmentWords, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_SIGNATURE"), MemRef, segments[3] * SegmentWords, -1);
  $display("tte_latch: stuck-at cells in words %0d, %0d, %0d and %0d", fault_word[0],
           fault_word[1], fault_word[2], fault_word[3]);

  // a program without the retention pause in force, the read-only program in the shadow registers
  program_tte_pause_free();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")));
  commit_on_channel0();
  wr(hdr("PCS_TTE_ELEM_BASE"), ReadOnly);
  wr(hdr("PCS_TTE_CTRL_OFFSET"), 1 << hdr("PCS_TTE_CTRL_BG_MASK_SHIFT"));

  // read-only program committed while the first segment is under test
  latch_commit_during(segments[0], "read-only program");
  latch_wait_locked(segments[1], 30_000, seen_at);
  latch_signatures(count);
  $display("tte_latch: %0d signature reports when segment %0d starts", count, segments[1]);
  if (count != 1) begin
    tb_error($sformatf("segment %0d, under test at the commit, gave %0d signature reports, 1 expected",
                       segments[0], count));
  end
  latch_wait_locked(segments[1] + 1, 30_000, seen_at);
  latch_signatures(count);
  $display("tte_latch: %0d signature reports after segment %0d", count, segments[1]);
  if (count != 1) begin
    tb_error($sformatf("segment %0d, the first after the commit, gave a signature report",
                       segments[1]));
  end

  // the first program again, committed while the third segment is under test
  program_tte_pause_free();
  latch_commit_during(segments[2], "program with writes");
  latch_wait_locked(segments[3], 30_000, seen_at);
  latch_signatures(count);
  $display("tte_latch: %0d signature reports when segment %0d starts", count, segments[3]);
  if (count != 1) begin
    tb_error($sformatf("segment %0d, under test at the commit, gave a signature report",
                       segments[2]));
  end
  latch_wait_locked(segments[3] + 1, 30_000, seen_at);
  latch_signatures(count);
  $display("tte_latch: %0d signature reports after segment %0d", count, segments[3]);
  if (count != 2) begin
    tb_error($sformatf("segment %0d, the first after the commit, gave no signature report",
                       segments[3]));
  end
  for (int position = segments[0] - 1; position <= segments[3]; position++) begin
    if (latch_lock_at.exists(position) && latch_lock_at.exists(position + 1)) begin
      $display("tte_latch: segment %0d took about %0d cycles from lock to lock", position,
               latch_lock_at[position+1] - latch_lock_at[position]);
    end
  end

  // engine off, faults removed, the store unchanged
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  commit_on_channel0();
  wait_cycles(4000);
  pcs_sram_fault_pkg::sram_clear_faults(MemRef);
  for (int addr = 0; addr < RefWords; addr++) begin
    if (ref_peek(addr) != pcs_model_ref_word(addr)) begin
      mismatches++;
      if (mismatches <= 8) begin
        tb_error($sformatf("reference word %0d holds 0x%014x, expected 0x%014x", addr, ref_peek(
                           addr), pcs_model_ref_word(addr)));
      end
    end
  end
  for (int index = 0; index < 4; index++) begin
    ref_check(fault_word[index], "after the test");
  end
  $display("tte_latch: store compared, %0d of %0d words differ", mismatches, RefWords);
  clear_alarms();
  flush(4'he);
  check_counters();
  check_class_counts(32'h18f);
  drain_fifo(popped);
  $display("tte_latch: %0d fifo reports matched the model", popped);
endtask
