// stress: every engine of the block at once
bit stress_apb_on;
bit stress_apb_done;
longint stress_planted[int];
int stress_ref_reads;
int stress_ref_writes;
int stress_read_wait_max;
int stress_write_wait_max;
int stress_read_mismatches;
int stress_apb_gap = 250;
longint stress_inverted_served;
bit stress_beat_watch;

// beats whose reference word the memory held in a transparent test state at the time
task automatic stress_watch_beats();
  stress_beat_watch = 1'b1;
  fork
    while (stress_beat_watch) begin
      @(posedge clk);
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        int addr = int'(m_axis_tid) * 1024 + int'(m_axis_tdata[109:100]);
        if (ref_peek(addr) == (pcs_model_ref_word(addr) ^ pcs_model_tte_pattern(0, 1))) begin
          stress_inverted_served++;
        end
      end
    end
  join_none
endtask

function automatic int stress_length_code(int channel);
  case (channel % 4)
    0: return hdr("PCS_LENGTH_4096");
    1: return hdr("PCS_LENGTH_2048");
    default: return hdr("PCS_LENGTH_1024");
  endcase
endfunction

// words that only the planted errors use: second half of the channels with 1,024-bin slots
function automatic bit stress_plant_word(int addr);
  return (addr / 1024) % 4 >= 2 && addr % 1024 >= 512;
endfunction

function automatic int stress_apb_word();
  int addr;
  do begin
    addr = $urandom_range(RefWords - 1);
  end while (stress_plant_word(addr));
  return addr;
endfunction

// REF_CMD with the wait states it took
task automatic stress_ref_command(input bit write, output int waits);
  int unsigned rdata;
  bit slverr;
  apb.transfer(1'b1, hdr("PCS_REF_CMD_OFFSET"), 1 << hdr(
               write ? "PCS_REF_CMD_WRITE_SHIFT" : "PCS_REF_CMD_READ_SHIFT"), 4'hf, rdata, slverr,
               waits);
  if (slverr) begin
    tb_error($sformatf("REF_CMD %s ended with pslverr", write ? "write" : "read"));
  end
endtask

// one reference word through APB against the model: raw word, or -1 when it differs
task automatic stress_ref_compare(input int addr, output bit differs, output int waits);
  int unsigned low;
  int unsigned high;
  int unsigned status;
  longint raw;
  longint expected = pcs_model_ref_word(addr);
  wr(hdr("PCS_REF_ADDR_OFFSET"), addr);
  stress_ref_command(1'b0, waits);
  rd(hdr("PCS_REF_RDATA0_OFFSET"), low);
  rd(hdr("PCS_REF_RDATA1_OFFSET"), high);
  rd(hdr("PCS_REF_RSTATUS_OFFSET"), status);
  raw = {9'h0, 7'(high >> hdr("PCS_REF_RDATA1_CHECK_SHIFT")), high[15:0], low};
  differs = get_field(status, "PCS_REF_RSTATUS_STATE") != pcs_model_decode_state(expected, addr) ||
      {high[15:0], low} != 48'(pcs_model_decode_data(expected, addr)) ||
      (get_field(status, "PCS_REF_RSTATUS_STATE") == hdr("PCS_STATE_CLEAN") && raw != expected);
  if (differs) begin
    tb_error($sformatf(
             "reference word %0d reads 0x%014x state %0d, the model holds 0x%014x",
             addr,
             raw,
             get_field(
                 status, "PCS_REF_RSTATUS_STATE"
             ),
             expected
             ));
  end
endtask

// APB reference traffic until stress_apb_on clears
task automatic stress_apb_traffic();
  stress_apb_on   = 1'b1;
  stress_apb_done = 1'b0;
  fork
    begin
      while (stress_apb_on) begin
        int addr = stress_apb_word();
        int waits;
        if ($urandom_range(99) < 40) begin
          longint data = random_data48();
          wr(hdr("PCS_REF_ADDR_OFFSET"), addr);
          wr(hdr("PCS_REF_WDATA0_OFFSET"), data[31:0]);
          wr(hdr("PCS_REF_WDATA1_OFFSET"), data[47:32]);
          stress_ref_command(1'b1, waits);
          stress_ref_writes++;
          if (waits > stress_write_wait_max) begin
            stress_write_wait_max = waits;
          end
        end else begin
          bit differs;
          stress_ref_compare(addr, differs, waits);
          stress_read_mismatches += differs;
          stress_ref_reads++;
          if (waits > stress_read_wait_max) begin
            stress_read_wait_max = waits;
          end
        end
        wait_cycles($urandom_range(stress_apb_gap));
      end
      stress_apb_done = 1'b1;
    end
  join_none
endtask

// a correctable error a little ahead of the scrubber, where neither readout nor the
// transparent test reaches it first; 0 when the engines stand too close this time
task automatic stress_plant(output bit planted);
  int next;
  int fixes;
  int segment;
  bit locked;
  int sweeps;
  int addr;
  int ahead;
  int tte_ahead;
  longint clean;
  longint mask;
  planted = 1'b0;
  scrub_status(next, fixes);
  tte_status(segment, locked, sweeps);
  addr = (next + 40) % RefWords;
  for (ahead = 40; ahead < 600 && !stress_plant_word(addr); ahead++) begin
    addr = (addr + 1) % RefWords;
  end
  tte_ahead = (segment * SegmentWords - next + RefWords) % RefWords;
  if (ahead >= 600 || stress_planted.exists(addr) ||
      tte_ahead < ahead + 2 * SegmentWords || tte_ahead > RefWords - 2 * SegmentWords) begin
    return;
  end
  clean = pcs_model_ref_word(addr);
  if (ref_peek(addr) != clean) begin
    tb_error($sformatf("reference word %0d holds 0x%014x before the error, the model 0x%014x",
                       addr, ref_peek(addr), clean));
  end
  mask = longint'(1) << $urandom_range(54);
  pcs_sram_fault_pkg::sram_flip(MemRef, addr, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_ref_flip(addr, mask, cycle));
  pcs_model_expect_report(hdr("PCS_CLASS_REF_CE"), MemRef, addr, pcs_model_decode_syndrome(
                          clean ^ mask, addr));
  pcs_model_expect_report(hdr("PCS_CLASS_SCRUB_FIX"), MemRef, addr, -1);
  stress_planted[addr] = clean;
  planted = 1'b1;
  $display("stress: %0d: error planted in reference word %0d, scrubber at %0d, segment %0d", cycle,
           addr, next, segment);
endtask

task automatic test_stress();
  longint run_cycles;
  longint stop_at;
  longint chunk_end;
  int chunk;
  int idle_wait;
  int done_before;
  int done_after;
  int tte_first;
  int tte_last;
  bit locked;
  int scrub_last;
  longint scrub_words;
  int fixes;
  int next;
  int unsigned data;
  longint offered;
  longint accepted;
  longint counter_errors;
  longint lost_cycles;
  longint overruns;
  int store_mismatches;
  int popped;
  int bank[NumChannels];

  if (!$value$plusargs("run_cycles=%d", run_cycles)) begin
    run_cycles = 1_000_000;
  end
  init_roles();
  reset_and_init();
  fill_ref_store();

  // APB reference read time with the store idle
  idle_wait = 1000;
  for (int sample = 0; sample < 8; sample++) begin
    bit differs;
    int waits;
    stress_ref_compare(stress_apb_word(), differs, waits);
    if (waits < idle_wait) begin
      idle_wait = waits;
    end
  end

  // default march program, every engine on, the scrubber at its shortest interval
  rd(hdr("PCS_ACTIVE_MARCH_CTRL_OFFSET"), data);
  if (data != hdr("PCS_MARCH_CTRL_RESET")) begin
    tb_error($sformatf("ACTIVE_MARCH_CTRL 0x%08x, not the default program", data));
  end
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), hdr("PCS_SCRUB_INTERVAL_MIN"));
  // a transparent program without the retention pause, so that a sweep fits in the run
  program_tte_pause_free();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")) | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT")));
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(1'b1, stress_length_code(channel)));
  end
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);

  // one event per cycle on every channel, same-word bursts, bins past the length now and then
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = (1024 << stress_length_code(channel)) + 16;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    tdc.peak_word[channel] = channel % 2 ? -1 : $urandom_range(200, 20);
    tdc.peak_spread[channel] = 6;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, 26_000, 1'b0, 500);
  axis.always_ready();
  axis.stall_max = 400;
  tests_done(done_before);
  wait_cycles(30_000);
  check_active_program();
  rd(hdr("PCS_ACTIVE_TEST_CTRL_OFFSET"), data);
  if (data != 7) begin
    tb_error($sformatf("ACTIVE_TEST_CTRL 0x%08x after the commit, 0x7 expected", data));
  end

  start_sampler(2000);
  stress_apb_traffic();
  stress_watch_beats();
  tte_position(tte_first, locked);
  scrub_status(scrub_last, fixes);
  stop_at = cycle + run_cycles;
  chunk = 0;
  while (cycle < stop_at) begin
    bit planted;

    // APB reference accesses back to back in one chunk of four
    stress_apb_gap = chunk % 4 == 3 ? 2 : 250;

    // backpressure: long stalls now and then, or random ready
    if (chunk % 2 == 0) begin
      axis.ready_percent   = 100;
      axis.stall_per_mille = 1;
    end else begin
      axis.ready_percent   = 80;
      axis.stall_per_mille = 0;
    end
    if (cycle < stop_at - run_cycles / 3 && stress_planted.size() < 8) begin
      stress_plant(planted);
    end
    chunk_end = cycle + 20_000;
    wait_until(chunk_end);
    scrub_status(next, fixes);
    scrub_words += (next - scrub_last + RefWords) % RefWords;
    scrub_last = next;
    chunk++;
  end
  axis.always_ready();
  stress_beat_watch = 1'b0;
  stress_apb_on = 1'b0;
  while (!stress_apb_done) begin
    wait_cycles(10);
  end
  stop_sampler();
  tests_done(done_after);
  tte_position(tte_last, locked);

  // engines off at channel 0's next boundary, then the transparent test finishes its segment
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  do begin
    wait_cycles(500);
    rd(hdr("PCS_STATUS_OFFSET"), data);
  end while (get_field(
      data, "PCS_STATUS_GLOBAL_PENDING", 1
  ) && cycle < stop_at + 60_000);
  begin
    int parked;
    int position;
    wait_cycles(4000);
    tte_position(parked, locked);
    wait_cycles(4000);
    tte_position(position, locked);
    if (locked || position != parked) begin
      tb_error("the transparent test still runs after it was turned off");
    end
  end
  flush();
  observe_channels(bank);

  // counters and histograms
  check_counters();
  for (int channel = 0; channel < NumChannels; channel++) begin
    int unsigned value;
    offered += pcs_model_stat(channel, StatOffered);
    accepted += pcs_model_expect(channel, ModelAccepted);
    overruns += pcs_model_expect(channel, ModelOverruns);
    rd(ch_reg("ACCEPTED", channel), value);
    lost_cycles += pcs_model_expect(channel, ModelAccepted) - value;
    counter_errors += longint'(value) != pcs_model_expect(channel, ModelAccepted);
    rd(ch_reg("POISON_HITS", channel), value);
    counter_errors += longint'(value) != pcs_model_expect(channel, ModelPoisonHits);
  end

  // planted errors written back by the scrubber
  scrub_status(next, fixes);
  foreach (stress_planted[addr]) begin
    void'(pcs_model_ref_poke(addr, stress_planted[addr], cycle));
  end
  if (fixes != stress_planted.size()) begin
    tb_error($sformatf("SCRUB_STATUS shows %0d write-backs, %0d errors were planted", fixes,
                       stress_planted.size()));
  end

  // the whole store through APB
  for (int addr = 0; addr < RefWords; addr++) begin
    bit differs;
    int waits;
    stress_ref_compare(addr, differs, waits);
    store_mismatches += differs;
  end
  check_class_counts(32'h7ff);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x after a run without uncorrectable errors", data));
  end
  drain_fifo(popped);

  // figures
  $display("stress: %0d cycles of traffic on %0d channels, %0d packets, %0d beats, %0d stalled",
           run_cycles, NumChannels, axis.packets, axis.beats, axis.stall_cycles);
  $display("stress: events offered %0d, accepted %0d, lost or miscounted %0d (counter mismatches %0d, beats against the model %0d)",
           offered, accepted, lost_cycles + axis.beat_errors, counter_errors, axis.beat_errors);
  $display("stress: lost accept cycles %0d, overruns %0d, bank tests %0d, exchanges seen %0d",
           lost_cycles, overruns, done_after - done_before, exchanges_seen);
  $display("stress: longest APB reference read wait %0d cycles (%0d idle, so %0d waiting for the store; limit 64 plus 10), %0d reads, %0d writes (longest write wait %0d)",
           stress_read_wait_max, idle_wait, stress_read_wait_max - idle_wait, stress_ref_reads,
           stress_ref_writes, stress_write_wait_max);
  $display("stress: longest readout wait inside a packet with tready high %0d cycles (limit 64), scrubber and transparent test waits not visible at the ports",
           axis.max_ready_run);
  $display("stress: reference bins checked %0d beats, wrong %0d, in a test state %0d; %0d beats read a word that the memory held in its inverse state",
           pcs_model_ref_beat_stat(RefBeatsChecked), pcs_model_ref_beat_stat(RefBeatsWrong),
           pcs_model_ref_beat_stat(RefBeatsInverted), stress_inverted_served);
  $display("stress: transparent test %0d segments (%0d sweeps of %0d), scrubber %0d words, %0d errors planted, %0d write-backs",
           tte_last - tte_first, (tte_last - tte_first) / Segments, Segments, scrub_words,
           stress_planted.size(), fixes);
  $display("stress: store compared through APB, %0d of %0d words differ from the model",
           store_mismatches, RefWords);

  // targets
  if (lost_cycles != 0 || counter_errors != 0 || axis.beat_errors != 0) begin
    tb_error("events lost or miscounted");
  end
  if (stress_read_wait_max > 64 + 10) begin
    tb_error($sformatf("an APB reference read waited %0d cycles", stress_read_wait_max));
  end
  if (axis.max_ready_run > 64) begin
    tb_error($sformatf("the readout stalled %0d cycles inside a packet with tready high",
                       axis.max_ready_run));
  end
  if (pcs_model_ref_beat_stat(RefBeatsWrong) != 0 || pcs_model_ref_beat_stat(RefBeatsChecked) == 0
      ) begin
    tb_error("reference bins in packets differ from the stored words");
  end
  if (stress_inverted_served == 0) begin
    tb_error("no packet read a reference word while the transparent test held it in memory");
  end
  if (tte_last - tte_first < Segments) begin
    tb_error($sformatf("the transparent test covered only %0d segments during traffic",
                       tte_last - tte_first));
  end
  if (stress_planted.size() < 3) begin
    tb_error($sformatf("only %0d errors planted for the scrubber", stress_planted.size()));
  end
  if (done_after - done_before < 4 || exchanges_seen < 2) begin
    tb_error($sformatf("rotation completed %0d tests and %0d exchanges during traffic",
                       done_after - done_before, exchanges_seen));
  end
endtask
