// writes to the segments under watch, classified by the test state they leave in memory
bit default_watch_on;
int default_writes[string];
int default_odd_writes;
int default_background1_writes[4];

function automatic string default_write_kind(longint stored, longint content);
  if (stored == content) return "content";
  if (stored == (content ^ pcs_model_tte_pattern(0, 1))) return "inverse";
  if (stored == (content ^ pcs_model_tte_pattern(1, 0))) return "background 1";
  if (stored == (content ^ pcs_model_tte_pattern(1, 1))) return "background 1 inverse";
  return "other";
endfunction

task automatic default_watch_writes(input int skip[$]);
  default_watch_on = 1'b1;
  fork
    begin
      int seen_entries = 0;
      while (default_watch_on) begin
        @(negedge clk);
        while (seen_entries < trace.size()) begin
          if (trace[seen_entries].write && !(trace[seen_entries].addr inside {skip})) begin
            int addr = trace[seen_entries].addr;
            string kind = default_write_kind(ref_peek(addr), pcs_model_ref_word(addr));
            default_writes[kind]++;
            if (kind == "background 1" || kind == "background 1 inverse") begin
              default_background1_writes[addr/SegmentWords]++;
            end
            if (kind == "other") begin
              default_odd_writes++;
              if (default_odd_writes <= 4) begin
                tb_error($sformatf("test write of word %0d at %0d left 0x%014x, content 0x%014x",
                                   addr, trace[seen_entries].at, ref_peek(addr),
                                   pcs_model_ref_word(addr)));
              end
            end
          end
          seen_entries++;
        end
      end
    end
  join_none
endtask

// longest stretch in which every word of the segment held its inverse state in memory
task automatic default_inverse_hold(input int segment, input longint limit,
                                       output longint longest);
  longint since = -1;
  longint deadline = cycle + limit;
  int position;
  bit locked;
  longest = 0;
  do begin
    bit all_held = 1'b1;
    for (int word = 0; word < SegmentWords; word++) begin
      int addr = segment * SegmentWords + word;
      if (ref_peek(addr) != (pcs_model_ref_word(addr) ^ pcs_model_tte_pattern(0, 1))) begin
        all_held = 1'b0;
        break;
      end
    end
    if (all_held && since < 0) begin
      since = cycle;
    end else if (!all_held && since >= 0) begin
      if (cycle - since > longest) begin
        longest = cycle - since;
      end
      since = -1;
    end
    wait_cycles(50);
    if (cycle % 500 < 50) begin
      tte_position(position, locked);
    end
  end while (!(position > segment) && cycle < deadline);
endtask

// an intra-word coupling fault that the content and its inverse never sensitize: the
// stored aggressor and victim bits satisfy aggressor XOR victim = trigger XOR value
function automatic pcs_sram_fault_pkg::sram_fault_t default_masked_coupling(
    pcs_sram_fault_pkg::sram_fault_kind_e kind, int addr, int aggressor);
  pcs_sram_fault_pkg::sram_fault_t fault;
  longint word = ref_peek(addr);
  fault = pcs_sram_fault_pkg::sram_fault(kind, addr, aggressor);
  fault.partner_addr = addr;
  fault.partner_bit = aggressor + 1;
  fault.trigger = $urandom_range(1);
  fault.value = word[aggressor] ^ word[aggressor+1] ^ fault.trigger;
  return fault;
endfunction

task automatic test_tte_default();
  localparam int Slot = 6000;
  int coupled_word[3];
  pcs_sram_fault_pkg::sram_fault_t fault[4];
  int skip[$];
  int count;
  int popped;
  int mismatches;
  int position;
  bit locked;
  bit seen;
  longint lock_at[5];
  longint hold;
  int unsigned data;
  longint reads;

  init_roles();
  reset_and_init();
  fill_ref_store();

  // the reset program in force
  rd(hdr("PCS_TTE_CTRL_OFFSET"), data);
  if (data != hdr("PCS_TTE_CTRL_RESET")) begin
    tb_error($sformatf("TTE_CTRL 0x%08x after reset", data));
  end
  for (int element = 0; element < 7; element++) begin
    rd(hdr("PCS_TTE_ELEM_BASE") + element * hdr("PCS_TTE_ELEM_STRIDE"), data);
    if (data != hdr($sformatf("PCS_TTE_ELEM_RESET_%0d", element))) begin
      tb_error($sformatf("TTE_ELEM[%0d] 0x%08x after reset", element, data));
    end
  end

  // masked coupling faults: state in segment 1, idempotent in segment 2, both in segment 3
  coupled_word[0] = 1 * SegmentWords + 37;
  coupled_word[1] = 2 * SegmentWords + 11;
  coupled_word[2] = 3 * SegmentWords + 50;
  fault[0] = default_masked_coupling(pcs_sram_fault_pkg::FaultCouplingState, coupled_word[0], 18);
  fault[1] = default_masked_coupling(pcs_sram_fault_pkg::FaultCouplingIdempotent, coupled_word[1],
                                     33);
  fault[2] = default_masked_coupling(pcs_sram_fault_pkg::FaultCouplingState, coupled_word[2], 6);
  fault[3] = default_masked_coupling(pcs_sram_fault_pkg::FaultCouplingIdempotent, coupled_word[2],
                                     41);
  for (int index = 0; index < 4; index++) begin
    if (!pcs_sram_fault_pkg::sram_add_fault(MemRef, fault[index])) begin
      tb_error("coupling fault refused");
    end
    $display("tte_default: %s", pcs_sram_fault_pkg::sram_describe(fault[index]));
  end
  for (int index = 0; index < 3; index++) begin
    skip.push_back(coupled_word[index]);
  end
  pcs_model_expect_report(hdr("PCS_CLASS_SIGNATURE"), MemRef, 1 * SegmentWords, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_SIGNATURE"), MemRef, 2 * SegmentWords, -1);

  // transparent test on with the reset program; channel 0's packets stream segments 0 to 3
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")));
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeUniform, 150);
  end
  begin_slots(cycle + 20, Slot, 1'b0, 0);
  axis.always_ready();
  trace_start(MemRef, 0, 4 * SegmentWords - 1);
  default_watch_writes(skip);

  // segment 0: the inverse state held through the pause, APB reads of the locked words
  tte_wait_locked(0, 20_000, seen);
  lock_at[0] = apb.last_done;
  if (!seen) begin
    tb_error("segment 0 never seen locked");
    return;
  end
  fork
    default_inverse_hold(0, 120_000, hold);
    begin
      for (int sample = 0; sample < 40; sample++) begin
        wait_cycles(1000);
        ref_check($urandom_range(SegmentWords - 1), "segment 0 under the default program");
        reads++;
      end
    end
  join
  $display("tte_default: every word of segment 0 held its inverse state for at least %0d cycles (pause %0d)",
           hold, hdr("PCS_MARCH_RETENTION_PAUSE"));
  if (hold < hdr("PCS_MARCH_RETENTION_PAUSE") - 100) begin
    tb_error($sformatf("segment 0 held its inverse state for %0d cycles, the pause is %0d", hold,
                       hdr("PCS_MARCH_RETENTION_PAUSE")));
  end

  // segments 1 and 2 find their faults, segment 3 is tested with background 0 alone
  for (int segment = 1; segment <= 3; segment++) begin
    tte_wait_locked(segment, 120_000, seen);
    lock_at[segment] = apb.last_done;
    if (!seen) begin
      tb_error($sformatf("segment %0d never seen locked", segment));
      return;
    end
    latch_signatures(count);
    $display("tte_default: segment %0d locked at about %0d, %0d cycles after the previous one, %0d signature reports",
             segment, lock_at[segment], lock_at[segment] - lock_at[segment-1], count);
    if (count != segment - 1) begin
      tb_error($sformatf("%0d signature reports when segment %0d starts, %0d expected", count,
                         segment, segment - 1));
    end
    if (lock_at[segment] - lock_at[segment-1] < hdr("PCS_MARCH_RETENTION_PAUSE")) begin
      tb_error($sformatf("segment %0d took %0d cycles, shorter than its pause", segment - 1,
                         lock_at[segment] - lock_at[segment-1]));
    end
    if (segment == 2) begin
      wr(hdr("PCS_TTE_CTRL_OFFSET"), hdr("PCS_TTE_CTRL_RESET") & ~(32'h2 << hdr(
         "PCS_TTE_CTRL_BG_MASK_SHIFT")));
      wr(hdr("PCS_COMMIT_OFFSET"), 1);
      wait_cycles(Slot + 200);
      tte_position(position, locked);
      if (position != 2 || !locked) begin
        tb_error("the background-0 program was not committed while segment 2 was under test");
      end
    end
    for (int sample = 0; sample < 10; sample++) begin
      ref_check(segment * SegmentWords + $urandom_range(SegmentWords - 1), "locked segment");
      reads++;
      wait_cycles(2000);
    end
  end
  tte_wait_past(3, 120_000, seen);
  lock_at[4] = cycle;
  latch_signatures(count);
  $display("tte_default: %0d signature reports after segment 3 (background 0 alone)", count);
  if (!seen || count != 2) begin
    tb_error($sformatf("%0d signature reports after segment 3, 2 expected", count));
  end

  // engine off; the segment in progress runs to its end, pause included
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  wait_cycles(Slot + 200);
  do begin
    wait_cycles(500);
    tte_position(position, locked);
  end while (locked && cycle < lock_at[4] + 120_000);
  wait_cycles(100);
  $display("tte_default: engine off, parked before segment %0d at about %0d", position, cycle);
  if (locked) begin
    tb_error("the transparent test did not finish its segment after it was turned off");
  end
  default_watch_on = 1'b0;
  trace_stop();
  foreach (default_writes[kind]) begin
    $display("tte_default: %0d test writes left the %s", default_writes[kind], kind);
  end
  if (!default_writes.exists("background 1") || !default_writes.exists("background 1 inverse") ||
      !default_writes.exists("inverse")) begin
    tb_error("no write of background 1, its inverse or the inverse of background 0 seen");
  end
  $display("tte_default: background 1 writes in segments 0 to 3: %0d %0d %0d %0d",
           default_background1_writes[0], default_background1_writes[1],
           default_background1_writes[2], default_background1_writes[3]);
  if (default_background1_writes[0] == 0 || default_background1_writes[3] != 0) begin
    tb_error("background 1 written where the mask leaves it out, or not where it is in");
  end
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
  $display("tte_default: store compared, %0d of %0d words differ, %0d APB reads of locked words",
           mismatches, RefWords, reads);
  $display("tte_default: reference bins checked %0d beats, wrong %0d, in a test state %0d",
           pcs_model_ref_beat_stat(RefBeatsChecked), pcs_model_ref_beat_stat(RefBeatsWrong),
           pcs_model_ref_beat_stat(RefBeatsInverted));
  if (pcs_model_ref_beat_stat(RefBeatsWrong) != 0 || pcs_model_ref_beat_stat(RefBeatsChecked) == 0
      ) begin
    tb_error("reference bins in packets differ from the stored words");
  end
  clear_alarms();
  flush();
  check_counters();
  check_class_counts(32'h18f);
  drain_fifo(popped);
  $display("tte_default: %0d fifo reports matched the model", popped);
endtask
