// two-bit mask over the 55 bits of a word
function automatic longint two_bit_mask();
  int first = $urandom_range(54);
  int second = (first + 1 + $urandom_range(53)) % 55;
  return (longint'(1) << first) | (longint'(1) << second);
endfunction

task automatic test_dr5_poison();
  int bank[NumChannels];
  longint boundary;
  longint latency;
  longint worst;
  int reports;
  int bursts;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 1; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeBurst, 200);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 0);
  tdc.bin_limit[0] = 1024;
  tdc.next_slot[0] = -1;
  boundary = cycle + 40;
  tdc.schedule_slot(boundary, 0);

  // one slot per burst length on channel 0, a double-bit error under a same-word burst
  for (int hits = 2; hits <= 10; hits++) begin
    int word;
    longint mask;
    longint start;
    int watch;
    longint read_at;

    word = 16 * hits + $urandom_range(7);
    wait_until(boundary + 8);
    observe_channels(bank);
    if (bank[0] < 0) begin
      tb_error($sformatf("channel 0 slot at %0d has no accumulate bank", boundary));
      boundary = cycle + 6000;
      tdc.schedule_slot(boundary, 0);
      continue;
    end
    tdc.avoid_word[0] = word;
    tdc.set_mode(0, ModeBurst, 150);

    // a few clean hits first, so the word holds data
    for (int index = 0; index < 3; index++) begin
      tdc.schedule_event(cycle + 5 + 7 * index, 0, 4 * word + $urandom_range(3));
    end
    wait_cycles(60);
    clear_alarms();
    mask = two_bit_mask();
    pcs_sram_fault_pkg::sram_flip(bank[0], word, pcs_sram_fault_pkg::sram_word_t'(mask));
    void'(pcs_model_hist_flip(0, word, mask, cycle));

    start = cycle + 6;
    watch = watch_word(bank[0], word, cycle);
    for (int index = 0; index < hits; index++) begin
      tdc.schedule_event(start + index, 0, 4 * word + $urandom_range(3));
    end
    wait_cycles(hits + 60);
    read_at = watch_result(watch);
    if (read_at < 0) begin
      tb_error($sformatf("word %0d of bank %0d was never read", word, bank[0]));
    end else begin
      measure_alarm(read_at + 1, $sformatf("uncorrectable word under %0d hits", hits), 16, latency);
      if (latency > worst) worst = latency;
    end
    bursts++;

    // the poisoned word goes out with the slot
    boundary = tdc.last_slot[0] + 6000;
    tdc.schedule_slot(boundary, 0);
    wait_until(boundary - 200);
    tdc.set_mode(0, ModeOff);
    tdc.avoid_word[0] = -1;
    clear_alarms();
  end
  wait_until(boundary + 8);
  flush();
  check_counters();
  check_class_counts(32'h10f);
  drain_fifo(reports);
  $display(
      "dr5_poison: %0d bursts of 2 to 10 hits on a double-bit error, %0d poisoned hits, %0d fifo reports, worst alarm latency %0d",
      bursts, pcs_model_expect(0, ModelPoisonHits), reports, worst);
endtask
