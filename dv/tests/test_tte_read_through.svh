// reads of the faulty address of a decoder fault, with the partner's cell as it was read
typedef struct {
  longint at;
  longint held;
  string  kind;
  bit     readout;
} through_read_t;

bit through_on;
int through_addr;
int through_partner;
through_read_t through_reads[$];
longint through_writes[$];
longint through_beats[$];
int through_beat_states[$];
int through_packets;
int through_flagged_packets;

// what a cell holds: its word, or its word XOR one of the transparent patterns
function automatic string through_kind(longint held, longint word);
  if (held == word) return "content";
  for (int background = 0; background < 7; background++) begin
    if (background != 0 && held == (word ^ pcs_model_tte_pattern(background, 0))) begin
      return $sformatf("background %0d state", background);
    end
    if (held == (word ^ pcs_model_tte_pattern(background, 1))) begin
      return $sformatf("background %0d inverse state", background);
    end
  end
  return "other";
endfunction

// every read of the faulty address at the memory expects one ref_ue report with the syndrome of
// the partner's cell read at that address; beats of that word are checked by the model
task automatic through_monitor();
  through_on = 1'b1;
  fork
    begin
      int seen_entries = 0;
      longint held = ref_peek(through_partner);
      while (through_on) begin
        @(negedge clk);
        while (seen_entries < trace.size()) begin
          trace_entry_t entry = trace[seen_entries];
          if (entry.addr == through_addr && entry.write) begin
            through_writes.push_back(entry.at);
          end else if (entry.addr == through_addr) begin
            through_read_t read;
            int state = pcs_model_decode_state(held, through_addr);
            read.at = entry.at;
            read.held = held;
            read.kind = through_kind(held, pcs_model_ref_word(through_partner));
            read.readout = 1'b0;
            through_reads.push_back(read);
            if (read.kind == "other") begin
              tb_error($sformatf("word %0d read at %0d reached cell %0d holding 0x%014x, neither its word nor a test state",
                                 through_addr, entry.at, through_partner, held));
            end
            if (state != hdr("PCS_STATE_UNCORRECTABLE")) begin
              tb_error($sformatf("word %0d read at %0d reached the %s of word %0d, which decodes with state %0d there",
                                 through_addr, entry.at, read.kind, through_partner, state));
            end
            pcs_model_expect_report(hdr("PCS_CLASS_REF_UE"), MemRef, through_addr,
                                    pcs_model_decode_syndrome(held, through_addr));
          end
          seen_entries++;
        end
        held = ref_peek(through_partner);
      end
    end
    // beats of the faulty word on the stream, and the invalid-point flag of every packet of
    // its channel, which reads it in every packet
    while (through_on) begin
      @(posedge clk);
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tid ==
          4'(through_addr / 1024)) begin
        if (int'(m_axis_tdata[109:100]) == through_addr % 1024) begin
          through_beats.push_back(cycle);
          through_beat_states.push_back(int'(m_axis_tdata[99:98]));
        end
        if (m_axis_tlast) begin
          through_packets++;
          through_flagged_packets += m_axis_tuser[16];
        end
      end
    end
  join_none
endtask

// the readout's read of each beat is the last read of the word before it
function automatic void through_mark_readout();
  foreach (through_beats[beat]) begin
    int last = -1;
    foreach (through_reads[index]) begin
      if (through_reads[index].at < through_beats[beat]) begin
        last = index;
      end
    end
    if (last < 0) begin
      tb_error($sformatf("beat of word %0d at %0d without a read of it", through_addr,
                         through_beats[beat]));
    end else begin
      through_reads[last].readout = 1'b1;
    end
  end
endfunction

task automatic test_tte_read_through();
  // word 261 (segment 4, in channel 0's packets at 2,048 bins) reaches the cell of word 5
  // (segment 0); through address bit 8 the complement of a word would decode as corrected
  localparam int Faulty = 261;
  localparam int Partner = 5;
  pcs_sram_fault_pkg::sram_fault_t fault;
  longint lock_at;
  longint scrub_from;
  longint scrub_to;
  longint off_at;
  longint read_at;
  longint latency;
  int watch;
  int fixes;
  int next;
  int popped;
  int position;
  bit locked;
  bit seen;
  int readout_test_reads;
  int scrub_test_reads;
  int copy_reads;
  int unsigned data;
  int unsigned test_ctrl;
  int mismatches;

  through_addr = Faulty;
  through_partner = Partner;
  init_roles();
  reset_and_init();
  fill_ref_store();
  fault = pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultAddrOtherCell, Faulty, 0);
  fault.partner_addr = Partner;
  if (!pcs_sram_fault_pkg::sram_add_fault(MemRef, fault)) begin
    tb_error("decoder fault refused");
    return;
  end
  pcs_model_ref_alias(Faulty, Partner);
  $display("tte_read_through: %s", pcs_sram_fault_pkg::sram_describe(fault));

  // channel 0 alone, its boundaries placed by the test; the default transparent program
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(channel == 0, hdr("PCS_LENGTH_2048")));
  end
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);
  tdc.bin_limit[0] = 2048;
  tdc.set_mode(0, ModeUniform, 200);
  axis.always_ready();
  trace_start(MemRef, 0, (Faulty / SegmentWords + 1) * SegmentWords - 1);
  through_monitor();
  test_ctrl = (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
      "PCS_TEST_CTRL_TRANSPARENT_SHIFT"));
  wr(hdr("PCS_TEST_CTRL_OFFSET"), test_ctrl);
  commit_on_channel0();
  tte_wait_locked(0, 20_000, seen);
  lock_at = apb.last_done;
  if (!seen) begin
    tb_error("segment 0 never seen locked");
    return;
  end

  // two packets stream the faulty word while its partner holds its inverse state
  wait_until(lock_at + 3000);
  clear_alarms();
  watch = watch_word(MemRef, Faulty, cycle);
  commit_on_channel0();
  wait_cycles(600);
  read_at = watch_result(watch);
  if (read_at < 0) begin
    tb_error("the packet did not read the faulty word");
  end else begin
    measure_alarm(read_at + 1, "read of a test state through the decoder fault by the readout",
                  16, latency);
  end
  wait_until(lock_at + 9000);
  commit_on_channel0();

  // the scrubber passes the faulty word while the partner's segment is still under test
  wait_until(lock_at + 15_000);
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), hdr("PCS_SCRUB_INTERVAL_MIN"));
  wr(hdr("PCS_TEST_CTRL_OFFSET"), test_ctrl | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT")));
  commit_on_channel0();
  scrub_from = cycle;
  wait_cycles(1000);
  clear_alarms();
  watch = watch_word(MemRef, Faulty, cycle);
  wait_cycles(5000);
  read_at = watch_result(watch);
  if (read_at < 0) begin
    tb_error("the scrubber did not read the faulty word");
  end else begin
    measure_alarm(read_at + 1, "read of a test state through the decoder fault by the scrubber",
                  16, latency);
  end
  wait_until(scrub_from + 7000);
  wr(hdr("PCS_TEST_CTRL_OFFSET"), test_ctrl);
  commit_on_channel0();
  scrub_to = cycle;
  scrub_status(next, fixes);
  tte_position(position, locked);
  $display("tte_read_through: scrubber stopped at word %0d with %0d write-backs, segment %0d locked %0d",
           next, fixes, position, locked);
  if (position != 0 || !locked) begin
    tb_error("the partner's segment was no longer under test when the scrubber stopped");
  end
  if (fixes != 0) begin
    tb_error($sformatf("the scrubber wrote back %0d words", fixes));
  end

  // the faulty word's own segment: its copy read reaches the partner's restored word
  tte_wait_past(Faulty / SegmentWords, 250_000, seen);
  if (!seen) begin
    tb_error("the faulty word's segment was not passed");
  end
  wait_cycles(100);
  if (ref_peek(Partner) != pcs_model_ref_word(Partner)) begin
    tb_error($sformatf("word %0d holds 0x%014x after both segments, expected 0x%014x", Partner,
                       ref_peek(Partner), pcs_model_ref_word(Partner)));
  end

  // engine off once the segment in progress ends, a last packet
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  commit_on_channel0();
  off_at = cycle;
  do begin
    wait_cycles(500);
    tte_position(position, locked);
  end while (locked && cycle < off_at + 100_000);
  if (locked) begin
    tb_error("the transparent test did not finish its segment after it was turned off");
  end
  flush(1);
  through_on = 1'b0;
  trace_stop();

  // every read of the faulty word, by reader
  through_mark_readout();
  foreach (through_reads[index]) begin
    through_read_t read = through_reads[index];
    string reader = read.readout ? "readout" : (read.at > scrub_from && read.at < scrub_to ?
                                                "scrubber" : "transparent test");
    $display("tte_read_through: read of word %0d at %0d by the %s reached the %s of word %0d",
             Faulty, read.at, reader, read.kind, Partner);
    if (read.kind != "content") begin
      if (read.readout) readout_test_reads++;
      else if (reader == "scrubber") scrub_test_reads++;
      else tb_error("the transparent test read the faulty word while its partner was under test");
    end else if (reader == "transparent test") begin
      copy_reads++;
    end
  end
  foreach (through_beat_states[index]) begin
    if (through_beat_states[index] != hdr("PCS_STATE_UNCORRECTABLE")) begin
      tb_error($sformatf("beat of word %0d at %0d has reference state %0d", Faulty,
                         through_beats[index], through_beat_states[index]));
    end
  end
  $display("tte_read_through: %0d reads of word %0d, %0d of a test state by the readout and %0d by the scrubber, %0d copy reads; %0d beats, %0d of %0d packets flagged invalid; %0d writes of word %0d",
           through_reads.size(), Faulty, readout_test_reads, scrub_test_reads, copy_reads,
           through_beats.size(), through_flagged_packets, through_packets, through_writes.size(),
           Faulty);
  if (readout_test_reads == 0 || scrub_test_reads == 0) begin
    tb_error("no read of a test state through the decoder fault by the readout or the scrubber");
  end
  if (copy_reads != 1) begin
    tb_error($sformatf("%0d copy reads of word %0d, 1 expected", copy_reads, Faulty));
  end
  if (through_beats.size() == 0 || through_flagged_packets != through_packets) begin
    tb_error("a packet with the faulty word was not flagged invalid");
  end
  if (through_writes.size() != 0) begin
    tb_error($sformatf("word %0d, passed over by the test, was written at %0d", Faulty,
                       through_writes[0]));
  end

  // the store as it was, the logger against the model
  pcs_sram_fault_pkg::sram_clear_faults(MemRef);
  pcs_model_ref_alias(Faulty, -1);
  for (int addr = 0; addr < RefWords; addr++) begin
    if (ref_peek(addr) != pcs_model_ref_word(addr)) begin
      mismatches++;
      if (mismatches <= 8) begin
        tb_error($sformatf("reference word %0d holds 0x%014x, expected 0x%014x", addr, ref_peek(
                           addr), pcs_model_ref_word(addr)));
      end
    end
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("tte_read_through: store compared, %0d words differ; ALARM_STATUS 0x%02x", mismatches,
           data);
  if (!data[hdr("PCS_ALARM_REF_UE")]) begin
    tb_error("no ref_ue alarm");
  end
  clear_alarms();
  check_counters();
  check_class_counts(32'h58f);
  drain_fifo(popped);
  $display("tte_read_through: %0d fifo reports matched the model", popped);
endtask
