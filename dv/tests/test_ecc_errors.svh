function automatic longint bit_mask(int low, int high);
  return longint'(1) << $urandom_range(high, low);
endfunction

task automatic end_slot_zero(inout longint boundary);
  longint packets = pcs_model_stat(0, StatPackets);
  wait_until(tdc.last_slot[0] + 5000);
  boundary = cycle + 10;
  tdc.schedule_slot(boundary, 0);
  for (int count = 0; count < 100 && pcs_model_stat(0, StatPackets) == packets; count++) begin
    wait_cycles(50);
  end
  if (pcs_model_stat(0, StatPackets) == packets) begin
    tb_error("the packet of channel 0 did not arrive");
  end
endtask

task automatic inject_bank(input int bank, input int word, input longint mask, input bit read);
  wr(hdr("PCS_FI_BANK_SEL_OFFSET"), bank | (word << hdr("PCS_FI_BANK_SEL_WORD_SHIFT")));
  wr(hdr("PCS_FI_BANK_MASK0_OFFSET"), mask[31:0]);
  wr(hdr("PCS_FI_BANK_MASK1_OFFSET"), mask[54:32]);
  wr(hdr("PCS_FI_BANK_ARM_OFFSET"), 1 << (read ? hdr("PCS_FI_ARM_READ_SHIFT") : hdr(
     "PCS_FI_ARM_WRITE_SHIFT")));
  void'(pcs_model_hist_inject(0, word, mask, int'(read), cycle));
  wait_cycles(6);
endtask

task automatic inject_ref(input int addr, input longint mask, input bit read);
  wr(hdr("PCS_FI_REF_SEL_OFFSET"), addr);
  wr(hdr("PCS_FI_REF_MASK0_OFFSET"), mask[31:0]);
  wr(hdr("PCS_FI_REF_MASK1_OFFSET"), mask[54:32]);
  wr(hdr("PCS_FI_REF_ARM_OFFSET"), 1 << (read ? hdr("PCS_FI_ARM_READ_SHIFT") : hdr(
     "PCS_FI_ARM_WRITE_SHIFT")));
  wait_cycles(6);
endtask

task automatic test_ecc_errors();
  int bank[NumChannels];
  longint boundary;
  longint mask;
  longint latency;
  longint data;
  int state;
  int waits;
  int watch;
  int popped;
  int unsigned value;
  longint read_at;
  longint word_now;
  int unsigned lost;
  longint write_done;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 1; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeBurst, 100);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 0);
  tdc.next_slot[0] = -1;
  boundary = cycle + 40;
  tdc.schedule_slot(boundary, 0);
  wait_until(boundary + 8);
  observe_channels(bank);
  if (bank[0] < 0) begin
    tb_error("channel 0 has no accumulate bank");
    return;
  end

  // single-bit error under a burst: corrected in line and written back clean
  tdc.schedule_event(cycle + 4, 0, 44);
  tdc.schedule_event(cycle + 9, 0, 45);
  wait_cycles(40);
  mask = bit_mask(0, 47);
  pcs_sram_fault_pkg::sram_flip(bank[0], 11, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_hist_flip(0, 11, mask, cycle));
  for (int index = 0; index < 3; index++) begin
    tdc.schedule_event(cycle + 5 + index, 0, 46);
  end
  wait_cycles(40);
  word_now = longint'(pcs_sram_fault_pkg::sram_peek(bank[0], 11));
  $display("ecc: word 11 after the burst 0x%014x, model 0x%014x", word_now, pcs_model_hist_word(
           0, 11));
  if (word_now != pcs_model_hist_word(0, 11) || pcs_model_decode_state(word_now, 0) != 0) begin
    tb_error("corrected word not written back clean");
  end

  // a corrected check bit and a double-bit error seen by the readout alone, a corrected reference word
  tdc.schedule_event(cycle + 4, 0, 88);
  wait_cycles(30);
  mask = bit_mask(48, 54);
  pcs_sram_fault_pkg::sram_flip(bank[0], 22, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_hist_flip(0, 22, mask, cycle));
  mask = two_bit_mask();
  pcs_sram_fault_pkg::sram_flip(bank[0], 33, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_hist_flip(0, 33, mask, cycle));
  mask = bit_mask(0, 54);
  pcs_sram_fault_pkg::sram_flip(MemRef, 44, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_ref_flip(44, mask, cycle));
  clear_alarms();
  watch = watch_word(bank[0], 33, cycle);
  end_slot_zero(boundary);
  read_at = watch_result(watch);
  measure_alarm(read_at + 1, "uncorrectable histogram word at readout", 16, latency);

  // an uncorrectable reference word at readout
  wait_until(boundary + 8);
  observe_channels(bank);
  if (bank[0] < 0) begin
    tb_error("channel 0 has no accumulate bank");
    return;
  end
  clear_alarms();
  mask = two_bit_mask();
  pcs_sram_fault_pkg::sram_flip(MemRef, 55, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_ref_flip(55, mask, cycle));
  watch = watch_word(MemRef, 55, cycle);
  end_slot_zero(boundary);
  read_at = watch_result(watch);
  measure_alarm(read_at + 1, "uncorrectable reference word at readout", 16, latency);
  ref_write(44, 48'h1234_5678_9abc);
  ref_write(55, 48'h0fed_cba9_8765);
  wait_until(boundary + 8);
  observe_channels(bank);
  if (bank[0] < 0) begin
    tb_error("channel 0 has no accumulate bank");
    return;
  end
  clear_alarms();

  // fault-injection registers on the bank: a write and a read injection
  inject_bank(bank[0], 66, bit_mask(0, 47), 1'b0);
  tdc.schedule_event(cycle + 4, 0, 264);
  wait_cycles(20);
  tdc.schedule_event(cycle + 4, 0, 265);
  wait_cycles(20);
  rd(hdr("PCS_FI_BANK_ARM_OFFSET"), value);
  if (value != 0) begin
    tb_error($sformatf("FI_BANK_ARM reads 0x%0x after the write injection", value));
  end
  mask = two_bit_mask() & 48'hffff_ffff_ffff;
  if (mask == 0 || $countones(mask) != 2) begin
    mask = 3;
  end
  inject_bank(bank[0], 77, mask, 1'b1);
  watch = watch_word(bank[0], 77, cycle);
  tdc.schedule_event(cycle + 4, 0, 308);
  wait_cycles(40);
  read_at = watch_result(watch);
  measure_alarm(read_at + 1, "read injection on a bank word", 16, latency);
  clear_alarms();
  end_slot_zero(boundary);

  // the forced fault is set every cycle while FAULT_FORCE is 1
  wr(hdr("PCS_FAULT_FORCE_OFFSET"), 1);
  measure_alarm(apb.last_done, "FAULT_FORCE", 16, latency);
  wr(hdr("PCS_ALARM_STATUS_OFFSET"), 1 << hdr("PCS_ALARM_FORCED"));
  wait_cycles(6);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), value);
  if (!value[hdr("PCS_ALARM_FORCED")] || !safety.shows_fault()) begin
    tb_error($sformatf("forced alarm cleared while FAULT_FORCE is 1, ALARM_STATUS 0x%02x", value));
  end
  wr(hdr("PCS_FAULT_FORCE_OFFSET"), 0);
  clear_alarms();

  // an alarm bit that is not enabled is recorded but leaves fault_o alone
  wait_until(boundary + 8);
  observe_channels(bank);
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), 32'hff & ~(1 << hdr("PCS_ALARM_BANK_UE")));
  inject_bank(bank[0], 99, 48'h0000_0000_0101, 1'b1);
  tdc.schedule_event(cycle + 4, 0, 396);
  wait_cycles(40);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), value);
  if (!value[hdr("PCS_ALARM_BANK_UE")] || safety.shows_fault()) begin
    tb_error($sformatf("masked bank_ue alarm: ALARM_STATUS 0x%02x, fault_o %b", value, fault));
  end
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), 32'hff);
  measure_alarm(apb.last_done, "bank_ue alarm once enabled", 16, latency);
  clear_alarms();
  end_slot_zero(boundary);

  // fault-injection registers on the reference store, on words no packet reads
  inject_ref(1024 + 900, bit_mask(0, 54), 1'b0);
  ref_write(1024 + 900, 48'h0123_4567_89ab);
  ref_read(1024 + 900, data, state, waits);
  if (state != hdr("PCS_STATE_CORRECTED")) begin
    tb_error($sformatf("reference word written with one flipped bit reads in state %0d", state));
  end
  mask = two_bit_mask();
  inject_ref(2048 + 777, mask, 1'b1);
  watch = watch_word(MemRef, 2048 + 777, cycle);
  ref_read(2048 + 777, data, state, waits);
  read_at = watch_result(watch);
  if (state != hdr("PCS_STATE_UNCORRECTABLE")) begin
    tb_error($sformatf("read injection of two bits gives state %0d", state));
  end
  measure_alarm(read_at + 1, "read injection on a reference word", 16, latency);
  ref_read(2048 + 777, data, state, waits);
  if (state != hdr("PCS_STATE_CLEAN")) begin
    tb_error($sformatf("read injection changed the stored word, state %0d", state));
  end
  clear_alarms();

  // fifo contents and counters
  wait_cycles(100);
  check_class_counts(32'h0f);
  drain_fifo(popped);
  $display("ecc: %0d fifo reports matched the model", popped);
  rd(hdr("PCS_FIFO_STATUS_OFFSET"), value);
  if (value != hdr("PCS_FIFO_STATUS_RESET")) begin
    tb_error($sformatf("FIFO_STATUS 0x%03x after draining", value));
  end

  // overflow: 40 corrected reads into a 32-entry fifo
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), (1 << hdr("PCS_IRQ_LOST")) | (1 << hdr("PCS_IRQ_THRESHOLD")));
  mask = bit_mask(0, 54);
  pcs_sram_fault_pkg::sram_flip(MemRef, 3072 + 600, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_ref_flip(3072 + 600, mask, cycle));
  for (int index = 0; index < 40; index++) begin
    ref_read(3072 + 600, data, state, waits);
  end
  wait_cycles(20);
  rd(hdr("PCS_FIFO_STATUS_OFFSET"), value);
  rd(hdr("PCS_FIFO_LOST_OFFSET"), lost);
  $display("ecc: after 40 reports FIFO_STATUS 0x%03x, FIFO_LOST %0d, irq_o %0d", value, lost, irq);
  if (get_field(
          value, "PCS_FIFO_STATUS_ENTRIES"
      ) != 32 || !get_field(
          value, "PCS_FIFO_STATUS_FULL", 1
      ) || lost != 8 || irq !== 1'b1) begin
    tb_error("fifo overflow not reported as 32 entries, full, 8 lost and the lost interrupt");
  end
  check_class_counts(32'h0f);

  // a pop is seen by the next access
  rd(hdr("PCS_FIFO_HEAD_OFFSET"), value);
  wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
  write_done = apb.last_done;
  wait_cycles(1);
  rd(hdr("PCS_FIFO_STATUS_OFFSET"), value);
  $display("ecc: FIFO_STATUS 0x%03x right after one pop of a full fifo", value);
  if (get_field(value, "PCS_FIFO_STATUS_ENTRIES") != 31) begin
    tb_error($sformatf(
             "FIFO_STATUS read completing %0d cycles after a pop of a full fifo shows %0d entries",
             apb.last_done - write_done,
             get_field(
                 value, "PCS_FIFO_STATUS_ENTRIES"
             )
             ));
    for (
        int count = 0; count < 10 && get_field(value, "PCS_FIFO_STATUS_ENTRIES") != 31; count++
    ) begin
      rd(hdr("PCS_FIFO_STATUS_OFFSET"), value);
    end
    $display(
        "ecc: the pop completed at %0d shows in the FIFO_STATUS read completed at %0d (%0d entries)",
        write_done, apb.last_done, get_field(value, "PCS_FIFO_STATUS_ENTRIES"));
  end
  wait_cycles(8);
  void'(pcs_model_report_take(
      hdr("PCS_CLASS_REF_CE"), MemRef, 3072 + 600, pcs_model_decode_syndrome(mask, 0)
  ));
  drain_fifo(popped, 1'b0);
  popped++;
  if (popped != 32 || pcs_model_report_count() != 8) begin
    tb_error($sformatf(
             "%0d entries drained and %0d reports left, expected 32 and 8",
             popped,
             pcs_model_report_count()
             ));
  end
  pcs_model_report_clear();
  wr(hdr("PCS_IRQ_STATUS_OFFSET"), 32'hffff_ffff);
  wait_cycles(4);
  if (irq !== 1'b0) begin
    tb_error("irq_o still high after IRQ_STATUS was cleared");
  end

  // counter clear, then a threshold of 3
  wr(hdr("PCS_COUNT_CLEAR_OFFSET"), 32'h0000_000f);
  write_done = apb.last_done;
  // the clear takes effect within two cycles, so the first read starts three cycles after the write
  wait_cycles(1);
  for (int error_class = 0; error_class < 4; error_class++) begin
    rd(err_count_reg(error_class), value);
    if (value != 0) begin
      tb_error($sformatf(
               "ERR_COUNT[%0d] is %0d in the read completing %0d cycles after COUNT_CLEAR",
               error_class,
               value,
               apb.last_done - write_done
               ));
    end
  end
  rd(err_count_reg(0), value);
  $display("ecc: ERR_COUNT[0] %0d a few cycles after COUNT_CLEAR", value);
  wr(hdr("PCS_ERR_THRESH_BASE") + 4 * hdr("PCS_CLASS_REF_CE"), 3);
  for (int index = 0; index < 3; index++) begin
    ref_read(3072 + 600, data, state, waits);
  end
  wait_cycles(10);
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), value);
  $display("ecc: IRQ_STATUS 0x%02x after the ref_ce counter reached its threshold", value);
  if (!value[hdr("PCS_IRQ_THRESHOLD")] || irq !== 1'b1) begin
    tb_error("threshold interrupt missing");
  end
  ref_write(3072 + 600, 0);
  drain_fifo(popped, 1'b0);
  pcs_model_report_clear();

  tdc.set_mode(0, ModeBurst, 100);
  tdc.start_slots(0, cycle + 200, 6000);
  wait_cycles(7000);
  flush();
  check_counters();
endtask
