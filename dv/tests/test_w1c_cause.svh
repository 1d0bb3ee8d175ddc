// one W1C sweep: an uncorrectable bank word hit by an event at offsets around a W1C clear of the
// bit it raises; irq_line 0 clears the bank_ue alarm bit and watches fault_o, 1 clears the fifo
// interrupt bit and watches irq_o
task automatic w1c_sweep(input int bank, input bit irq_line, inout int word, output int kept_count,
                         output int cleared_count);
  localparam int First = -16;
  localparam int Last = 6;
  string what = irq_line ? "IRQ_STATUS fifo bit" : "ALARM_STATUS bank_ue bit";
  int unsigned status_reg = irq_line ? hdr("PCS_IRQ_STATUS_OFFSET") : hdr("PCS_ALARM_STATUS_OFFSET");
  int unsigned status_bit = irq_line ? hdr("PCS_IRQ_FIFO") : hdr("PCS_ALARM_BANK_UE");
  bit kept[$];
  longint stretch[$];
  int offsets[$];
  int first_kept = -1;
  kept_count = 0;
  cleared_count = 0;

  for (int offset = First; offset <= Last; offset++) begin
    longint mask = two_bit_mask();
    longint anchor;
    longint clear_setup;
    longint read_at;
    longint start;
    longint length;
    int watch;
    int unsigned data;
    int popped;

    clear_alarms();
    drain_fifo(popped);
    pcs_sram_fault_pkg::sram_flip(bank, word, pcs_sram_fault_pkg::sram_word_t'(mask));
    void'(pcs_model_hist_flip(0, word, mask, cycle));
    watch = watch_word(bank, word, cycle);

    // the clear's setup phase is fixed, the event moves one cycle a step
    wait_cycles(2);
    anchor = cycle;
    clear_setup = anchor + 31;
    tdc.schedule_event(anchor + 30 + offset, 0, word * 4 + $urandom_range(3));
    wait_until(clear_setup - 1);
    wr(status_reg, 1 << status_bit);
    wait_cycles(60);
    rd(status_reg, data);
    read_at = watch_result(watch);
    if (read_at < 0) begin
      tb_error($sformatf("%s: the event at offset %0d never read word %0d", what, offset, word));
      word++;
      continue;
    end
    safety.stretch_after(read_at + 1, irq_line, start, length);
    offsets.push_back(offset);
    kept.push_back(data[status_bit]);
    stretch.push_back(length);
    $display("w1c_cause: %s, event %0d cycles from the clear's setup, corrupt read at %0d: bit %s, %s from %0d for %0d cycles",
             what, offset - 1, read_at - clear_setup, data[status_bit] ? "kept" : "cleared",
             irq_line ? "irq_o" : "fault_o", start - clear_setup, length);

    // the cause always reaches the output, and the bit ends as the output shows it
    if (start < 0 || start - (read_at + 1) > 16) begin
      tb_error($sformatf("%s: a cause %0d cycles from the clear's setup never reached %s",
                         what, offset - 1, irq_line ? "irq_o" : "fault_o"));
    end
    if (data[status_bit] != (start >= 0 && length < 0)) begin
      tb_error($sformatf("%s reads %0d, but %s %s", what, data[status_bit],
                         irq_line ? "irq_o" : "fault_o",
                         length < 0 ? "still shows it" : "went back"));
    end
    word++;
  end

  // as the cause moves later it is first cleared, after ever shorter stretches down to one
  // cycle, then kept from the cycle of the clear on
  foreach (kept[index]) begin
    if (kept[index]) begin
      kept_count++;
      if (first_kept < 0) begin
        first_kept = index;
      end
    end else begin
      cleared_count++;
      if (first_kept >= 0) begin
        tb_error($sformatf("%s: a cause at offset %0d cleared after one at offset %0d was kept",
                           what, offsets[index], offsets[first_kept]));
      end
    end
  end
  $display("w1c_cause: %s: %0d causes cleared, %0d kept", what, cleared_count, kept_count);
  if (kept_count == 0 || cleared_count == 0) begin
    tb_error($sformatf("%s: the sweep does not straddle the clear", what));
    return;
  end
  if (first_kept > 0 && stretch[first_kept-1] != 1) begin
    tb_error($sformatf("%s: the last cause cleared lasted %0d cycles at the output, the next was kept; a cause in the cycle of the clear was lost",
                       what, stretch[first_kept-1]));
  end else if (first_kept > 0) begin
    $display("w1c_cause: %s: same-cycle cases 1, at offset %0d", what, offsets[first_kept]);
  end
  for (int index = 1; index < first_kept; index++) begin
    if (stretch[index] != stretch[index-1] - 1) begin
      tb_error($sformatf("%s: stretches of %0d and %0d cycles for causes one cycle apart", what,
                         stretch[index-1], stretch[index]));
    end
  end
endtask

task automatic test_w1c_cause();
  int bank[NumChannels];
  int word = 4;
  int kept;
  int cleared;
  int popped;

  init_roles();
  reset_and_init();
  configure_channels(1, hdr("PCS_LENGTH_1024"));
  tdc.schedule_slot(cycle + 40, 0);
  wait_cycles(60);
  observe_channels(bank);
  if (bank[0] < 0) begin
    tb_error("channel 0 has no accumulate bank");
    return;
  end
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 1 << hdr("PCS_IRQ_FIFO"));

  w1c_sweep(bank[0], 1'b0, word, kept, cleared);
  w1c_sweep(bank[0], 1'b1, word, kept, cleared);

  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 0);
  clear_alarms();
  flush(1);
  check_counters();
  check_class_counts(32'h18f);
  drain_fifo(popped);
  $display("w1c_cause: %0d words poisoned, %0d fifo reports left matched the model", word - 4,
           popped);
endtask
