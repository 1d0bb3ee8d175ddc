// decoder faults from words of segment 0 onto words of other segments, and an APB write to one
// word of each pair in a different phase of segment 0's test
typedef struct {
  int faulty;
  int partner;
  bit write_faulty;
  string phase;
  longint data;
  longint done;
} undo_pair_t;

bit undo_on;
longint undo_copy_read[int];
int undo_faulty_writes[int];

// the engine's copy reads of the faulty words reach their partners' cells and are reported
task automatic undo_monitor(input undo_pair_t pairs[$]);
  undo_on = 1'b1;
  fork
    begin
      int seen_entries = 0;
      longint held[int];
      foreach (pairs[index]) begin
        held[pairs[index].partner] = ref_peek(pairs[index].partner);
      end
      while (undo_on) begin
        @(negedge clk);
        while (seen_entries < trace.size()) begin
          trace_entry_t entry = trace[seen_entries];
          foreach (pairs[index]) begin
            if (entry.addr != pairs[index].faulty) continue;
            if (entry.write) begin
              undo_faulty_writes[entry.addr]++;
            end else begin
              longint word = held[pairs[index].partner];
              int state = pcs_model_decode_state(word, entry.addr);
              if (undo_copy_read.exists(entry.addr)) begin
                tb_error($sformatf("word %0d, passed over by the test, read again at %0d",
                                   entry.addr, entry.at));
              end
              undo_copy_read[entry.addr] = entry.at;
              if (state != hdr("PCS_STATE_UNCORRECTABLE")) begin
                tb_error($sformatf("copy read of word %0d at %0d through the decoder fault has state %0d",
                                   entry.addr, entry.at, state));
              end
              pcs_model_expect_report(hdr("PCS_CLASS_REF_UE"), MemRef, entry.addr,
                                      pcs_model_decode_syndrome(word, entry.addr));
            end
          end
          seen_entries++;
        end
        foreach (pairs[index]) begin
          held[pairs[index].partner] = ref_peek(pairs[index].partner);
        end
      end
    end
  join_none
endtask

task automatic undo_write(inout undo_pair_t pair);
  pair.data = random_data48();
  ref_write(pair.write_faulty ? pair.faulty : pair.partner, pair.data);
  pair.done = apb.last_done;
endtask

task automatic test_tte_apb_undo();
  undo_pair_t pairs[$];
  undo_pair_t pair;
  pcs_sram_fault_pkg::sram_fault_t fault;
  longint lock_at;
  int position;
  bit locked;
  bit seen;
  int popped;
  int mismatches;
  int stale;
  int unsigned data;

  // partners one address bit away in segments 1 to 8
  pair.faulty = 10;
  pair.partner = 10 + 64;
  pair.write_faulty = 1'b0;
  pair.phase = "partner written in the retention pause";
  pairs.push_back(pair);
  pair.faulty = 63;
  pair.partner = 63 + 128;
  pair.phase = "partner written as the lock is seen";
  pairs.push_back(pair);
  pair.faulty = 30;
  pair.partner = 30 + 256;
  pair.phase = "partner written at the end of the test pass";
  pairs.push_back(pair);
  pair.faulty = 50;
  pair.partner = 50 + 128;
  pair.phase = "partner written after the unlock";
  pairs.push_back(pair);
  pair.faulty = 40;
  pair.partner = 40 + 512;
  pair.write_faulty = 1'b1;
  pair.phase = "faulty word written in the retention pause";
  pairs.push_back(pair);

  quiet_channel0_setup();
  foreach (pairs[index]) begin
    fault = pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultAddrOtherCell,
                                           pairs[index].faulty, 0);
    fault.partner_addr = pairs[index].partner;
    if (!pcs_sram_fault_pkg::sram_add_fault(MemRef, fault)) begin
      tb_error("decoder fault refused");
      return;
    end
    pcs_model_ref_alias(pairs[index].faulty, pairs[index].partner);
    $display("tte_apb_undo: %s", pcs_sram_fault_pkg::sram_describe(fault));
  end
  trace_start(MemRef, 0, 1023);
  undo_monitor(pairs);

  // the default program on segment 0, then the engine off at the end of the segment
  wr(hdr("PCS_TEST_CTRL_OFFSET"), (1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr(
     "PCS_TEST_CTRL_TRANSPARENT_SHIFT")));
  commit_on_channel0();
  tte_wait_locked(0, 20_000, seen);
  lock_at = apb.last_done;
  if (!seen) begin
    tb_error("segment 0 never seen locked");
    return;
  end
  undo_write(pairs[1]);
  wait_until(lock_at + 20_000);
  undo_write(pairs[0]);
  undo_write(pairs[4]);
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  commit_on_channel0();

  // late in the test pass: after the pause, while the segment still is locked
  wait_until(lock_at + 44_000);
  do begin
    wait_cycles(20);
    tte_position(position, locked);
  end while (trace_writes_from(0, SegmentWords - 1, lock_at + 43_000) == 0 && locked &&
             cycle < lock_at + 60_000);
  undo_write(pairs[2]);
  do begin
    wait_cycles(20);
    tte_position(position, locked);
  end while (locked && cycle < lock_at + 80_000);
  if (locked || position != 1) begin
    tb_error($sformatf("segment 0 did not end with the engine parked, TTE_STATUS at %0d locked %0d",
                       position, locked));
  end
  undo_write(pairs[3]);
  wait_cycles(200);
  undo_on = 1'b0;
  trace_stop();

  // every write against the segment's phases at the memory
  foreach (pairs[index]) begin
    int faulty = pairs[index].faulty;
    string when;
    if (!undo_copy_read.exists(faulty)) begin
      tb_error($sformatf("word %0d was never copied", faulty));
      when = "without a copy read";
    end else begin
      when = pairs[index].done < undo_copy_read[faulty] ? "before" : "after";
    end
    $display("tte_apb_undo: %s, word %0d written at %0d, %s the copy read of word %0d at %0d; word %0d written %0d times at the memory",
             pairs[index].phase, pairs[index].write_faulty ? faulty : pairs[index].partner,
             pairs[index].done, when, faulty,
             undo_copy_read.exists(faulty) ? undo_copy_read[faulty] : -1, faulty,
             undo_faulty_writes.exists(faulty) ? undo_faulty_writes[faulty] : 0);
    if (undo_faulty_writes.exists(faulty) && !pairs[index].write_faulty) begin
      tb_error($sformatf("word %0d, passed over by the test and not written by APB, was written back",
                         faulty));
    end
    if (pairs[index].write_faulty && undo_faulty_writes[faulty] != 1) begin
      tb_error($sformatf("word %0d, written by APB while locked, written %0d times at the memory",
                         faulty, undo_faulty_writes[faulty]));
    end
  end

  // a partner read later returns its written data, or through the fold of a faulty word written
  // back into its cell reports uncorrectable; its old content is never returned
  foreach (pairs[index]) begin
    int partner = pairs[index].partner;
    longint held = ref_peek(partner);
    longint written = pcs_model_encode(pairs[index].data, pairs[index].write_faulty ?
                                       pairs[index].faulty : partner);
    longint data_read;
    int state;
    int waits;
    if (pcs_model_decode_state(held, partner) == hdr("PCS_STATE_CLEAN") && held != written) begin
      stale++;
      tb_error($sformatf("%s: word %0d holds 0x%014x, which reads clean with data 0x%012x, written 0x%012x",
                         pairs[index].phase, partner, held, pcs_model_decode_data(held, partner),
                         pairs[index].data));
    end else if (held != written && pcs_model_decode_state(held, partner) ==
                 hdr("PCS_STATE_UNCORRECTABLE")) begin
      // the other outcome that the specification allows
      void'(pcs_model_ref_poke(partner, held, cycle));
    end
    ref_read(partner, data_read, state, waits);
    $display("tte_apb_undo: %s: word %0d reads 0x%012x state %0d, written 0x%012x", pairs[index].phase,
             partner, data_read, state, pairs[index].data);
    if (state inside {hdr("PCS_STATE_CLEAN"), hdr("PCS_STATE_CORRECTED")} && data_read !=
        pairs[index].data && !pairs[index].write_faulty) begin
      tb_error($sformatf("%s: word %0d reads 0x%012x with state %0d, written 0x%012x",
                         pairs[index].phase, partner, data_read, state, pairs[index].data));
    end
    if (pairs[index].write_faulty && state != hdr("PCS_STATE_UNCORRECTABLE")) begin
      tb_error($sformatf("%s: word %0d, which holds the written-back faulty word, reads with state %0d",
                         pairs[index].phase, partner, state));
    end
    ref_read(pairs[index].faulty, data_read, state, waits);
    $display("tte_apb_undo: %s: word %0d reads 0x%012x state %0d", pairs[index].phase,
             pairs[index].faulty, data_read, state);
    if (pairs[index].write_faulty && (state != hdr("PCS_STATE_CLEAN") || data_read !=
                                      pairs[index].data)) begin
      tb_error($sformatf("%s: word %0d reads 0x%012x with state %0d, written 0x%012x",
                         pairs[index].phase, pairs[index].faulty, data_read, state,
                         pairs[index].data));
    end
    if (!pairs[index].write_faulty && state != hdr("PCS_STATE_UNCORRECTABLE")) begin
      tb_error($sformatf("%s: word %0d, read through the decoder fault, has state %0d",
                         pairs[index].phase, pairs[index].faulty, state));
    end
  end
  $display("tte_apb_undo: %0d APB writes undone", stale);

  // the store against the model, the logger
  pcs_sram_fault_pkg::sram_clear_faults(MemRef);
  pcs_model_ref_alias(0, -1);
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
  $display("tte_apb_undo: store compared, %0d words differ; ALARM_STATUS 0x%02x", mismatches,
           data);
  clear_alarms();
  flush(4'he);
  check_counters();
  check_class_counts(32'h58f);
  drain_fifo(popped);
  $display("tte_apb_undo: %0d fifo reports matched the model", popped);
endtask
