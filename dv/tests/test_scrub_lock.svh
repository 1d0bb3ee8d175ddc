// global values in force at a boundary of channel 0 placed by the test
task automatic commit_on_channel0();
  longint at;
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  at = cycle + 2;
  if (at < tdc.last_slot[0] + 64) begin
    at = tdc.last_slot[0] + 64;
  end
  tdc.schedule_slot(at, 0);
  wait_until(at + 2);
endtask

// channel 0 disabled, so its reference words are read by no packet, and its boundaries are
// placed by the test; the other channels take light traffic
task automatic quiet_channel0_setup();
  init_roles();
  reset_and_init();
  fill_ref_store();
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(channel != 0, hdr("PCS_LENGTH_1024")));
  end
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);
  for (int channel = 1; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeUniform, 100);
  end
  begin_slots(cycle + 20, 5000, 1'b0, 100);
  tdc.next_slot[0] = -1;
  axis.always_ready();
  commit_on_channel0();
endtask

// a segment whose words no packet reads at 1,024 bins
function automatic bit unread_segment(int segment);
  return segment < 16 || segment % 16 >= 4;
endfunction

task automatic test_scrub_lock();
  localparam int Park = 24;
  localparam int Lead = 40;
  longint lock_at[int];
  longint period;
  real rate;
  longint rate_from;
  int next_from;
  longint start_at;
  longint seen_at;
  int target;
  int first;
  int last;
  int parked;
  int position;
  bit locked;
  int planted;
  longint clean[int];
  longint scrub_at[$];
  int scrub_next[$];
  longint tte_at[$];
  int tte_pos[$];
  bit tte_locked[$];
  int next;
  int fixes;
  int count_fix;
  int count_ce;
  int count_signature;
  int dropped;
  int sure_before;
  int sure_locked;
  int unsigned data;
  longint deadline;
  int unsigned both_on;

  quiet_channel0_setup();
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), hdr("PCS_SCRUB_INTERVAL_MIN"));
  both_on = (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr("PCS_TEST_CTRL_TRANSPARENT_SHIFT"
            )) | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT"));

  // both engines from the start of the store: segment period and scrubber rate; the
  // scrubber is timed against segments of a program without the retention pause
  program_tte_pause_free();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), both_on);
  commit_on_channel0();
  scrub_status(next_from, fixes);
  rate_from = apb.last_done;
  deadline  = cycle + 40_000;
  do begin
    tte_position(position, locked);
    if (locked && !lock_at.exists(position)) begin
      lock_at[position] = apb.last_done;
    end
    wait_cycles(8);
  end while (!lock_at.exists(6) && cycle < deadline);
  scrub_status(next, fixes);
  if (!lock_at.exists(2) || !lock_at.exists(6) || next <= next_from) begin
    tb_error("the transparent test or the scrubber did not start");
    return;
  end
  period = (lock_at[6] - lock_at[2]) / 4;
  rate = real'(apb.last_done - rate_from) / (next - next_from);

  // the scrubber is faster, so it is parked Park words before a segment ahead of the engine
  target = -1;
  for (int segment = 8; segment < 15 && target < 0; segment++) begin
    real arrive = cycle + (segment * SegmentWords - Park - next) * rate;
    if (segment * SegmentWords - Park > next + 16 &&
        arrive + 2000 < lock_at[6] + (segment - 7) * period) begin
      target = segment;
    end
  end
  $display("scrub_lock: segment period %0d cycles, scrubber %0.1f cycles a word, target segment %0d",
           period, rate, target);
  if (target < 0) begin
    tb_error("the scrubber cannot be parked ahead of the transparent test");
    return;
  end
  deadline = cycle + 40_000;
  do begin
    wait_cycles(4);
    scrub_status(next, fixes);
  end while (next < target * SegmentWords - Park - 2 && cycle < deadline);
  wr(hdr("PCS_TEST_CTRL_OFFSET"), both_on & ~(1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT")));
  commit_on_channel0();
  wait_cycles(200);
  scrub_status(parked, fixes);
  wait_cycles(200);
  scrub_status(next, fixes);
  tte_position(position, locked);
  $display("scrub_lock: scrubber parked at word %0d, transparent test at segment %0d", parked,
           position);
  if (next != parked || parked >= target * SegmentWords || position >= target - 1) begin
    tb_error("the scrubber did not park before the target segment");
    return;
  end

  // a correctable error in every word of the target segment and the next
  first = target * SegmentWords;
  last  = (target + 2) * SegmentWords - 1;
  for (int addr = first; addr <= last; addr++) begin
    longint mask = longint'(1) << $urandom_range(54);
    clean[addr] = pcs_model_ref_word(addr);
    pcs_sram_fault_pkg::sram_flip(MemRef, addr, pcs_sram_fault_pkg::sram_word_t'(mask));
    void'(pcs_model_ref_flip(addr, mask, cycle));
    planted++;
  end

  // restart timed from the lock of the segment before, to be Lead words in at the next lock
  wr(hdr("PCS_TEST_CTRL_OFFSET"), both_on);
  deadline = cycle + 30_000;
  do begin
    tte_position(position, locked);
    wait_cycles(2);
  end while (!(locked && position == target - 1) && position < target && cycle < deadline);
  if (position != target - 1) begin
    tb_error($sformatf("segment %0d never seen locked", target - 1));
    return;
  end
  seen_at  = apb.last_done;
  start_at = seen_at + period - longint'((target * SegmentWords + Lead - parked) * rate) - 10;
  $display("scrub_lock: segment %0d locked at about %0d, scrubber restart at %0d", target - 1,
           seen_at, start_at);
  if (start_at <= cycle + 8) begin
    tb_error("too late to restart the scrubber");
    return;
  end
  // scrubber on, then both engines polled until they are past the segments
  wait_until(start_at - 6);
  commit_on_channel0();
  deadline = cycle + 2 * longint'(hdr("PCS_SCRUB_INTERVAL_MIN")) * (last + SegmentWords) + 20_000;
  do begin
    int unsigned status;
    rd(hdr("PCS_SCRUB_STATUS_OFFSET"), status);
    next = get_field(status, "PCS_SCRUB_STATUS_NEXT");
    scrub_at.push_back(apb.last_done);
    scrub_next.push_back(next);
    tte_position(position, locked);
    tte_at.push_back(apb.last_done);
    tte_pos.push_back(position);
    tte_locked.push_back(locked);
  end while ((next <= last || position <= target + 1) && cycle < deadline);
  if (next <= last || position <= target + 1) begin
    tb_error($sformatf("the engines did not pass the segments: scrubber at %0d, segment %0d",
                       next, position));
    return;
  end

  // where the scrubber stood at each lock
  for (int segment = target; segment <= target + 1; segment++) begin
    foreach (tte_at[index]) begin
      if (tte_pos[index] == segment && tte_locked[index]) begin
        $display("scrub_lock: segment %0d locked at about %0d with the scrubber at word %0d (%0d into the segment)",
                 segment, tte_at[index], scrub_next[index], scrub_next[index] - segment * SegmentWords);
        break;
      end
    end
  end

  // each planted word: scrubber read before the lock of its segment, or under it
  for (int addr = first; addr <= last; addr++) begin
    int segment = addr / SegmentWords;
    longint read_low = -1;
    longint read_high = -1;
    longint lock_low = -1;
    longint lock_high = -1;
    longint lock_end = -1;
    foreach (scrub_at[index]) begin
      if (scrub_next[index] <= addr) begin
        read_low = scrub_at[index];
      end else if (read_high < 0) begin
        read_high = scrub_at[index];
      end
    end
    foreach (tte_at[index]) begin
      if (tte_pos[index] == segment && tte_locked[index]) begin
        if (lock_high < 0) begin
          lock_high = tte_at[index];
          lock_low  = index > 0 ? tte_at[index-1] : -1;
        end
        lock_end = tte_at[index];
      end
    end
    if (read_high < 0 || lock_high < 0) begin
      continue;
    end
    if (read_high + 32 < lock_low) begin
      sure_before++;
    end else if (read_low > lock_high + 2 && read_high + 32 < lock_end) begin
      sure_locked++;
    end
  end

  // engines off, then counts and the stored words
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  commit_on_channel0();
  wait_cycles(4000);
  scrub_status(next, fixes);
  rd(err_count_reg(hdr("PCS_CLASS_SCRUB_FIX")), data);
  count_fix = data;
  rd(err_count_reg(hdr("PCS_CLASS_REF_CE")), data);
  count_ce = data;
  rd(err_count_reg(hdr("PCS_CLASS_SIGNATURE")), data);
  count_signature = data;
  dropped = count_ce - planted;
  $display("scrub_lock: %0d words with an error, scrubber read %0d surely before the lock of their segment and %0d surely under it",
           planted, sure_before, sure_locked);
  $display("scrub_lock: SCRUB_STATUS write-backs %0d, ERR_COUNT scrub_fix %0d, ref_ce %0d, so %0d scrubber reads saw a corrected word and wrote nothing back",
           fixes, count_fix, count_ce, dropped);
  if (fixes != count_fix) begin
    tb_error("SCRUB_STATUS write-backs and the scrub_fix count differ");
  end
  if (fixes < sure_before || fixes > planted - sure_locked) begin
    tb_error($sformatf(
             "%0d write-backs, expected %0d to %0d: words read under the lock were written back",
             fixes, sure_before, planted - sure_locked));
  end
  if (dropped < 1 || sure_locked < 1) begin
    tb_error("no scrubber read of a corrected word under the lock was seen");
  end
  if (dropped + fixes > planted) begin
    tb_error($sformatf("%0d ref_ce reports for %0d corrected words and %0d write-backs", count_ce,
                       planted, fixes));
  end
  if (count_signature != 0) begin
    tb_error($sformatf("%0d signature reports on a store with correctable errors only",
                       count_signature));
  end
  for (int addr = first; addr <= last; addr++) begin
    if (ref_peek(addr) != clean[addr]) begin
      tb_error($sformatf("reference word %0d holds 0x%014x, corrected 0x%014x expected", addr,
                         ref_peek(addr), clean[addr]));
    end
    void'(pcs_model_ref_poke(addr, clean[addr], cycle));
  end
  for (int addr = first; addr <= last; addr += 7) begin
    ref_check(addr, "after the lock");
  end

  flush(4'he);
  check_counters();
  check_class_counts(32'h10b);
endtask
