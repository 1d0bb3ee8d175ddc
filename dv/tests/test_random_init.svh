// random words in every memory of the block while it is held in reset: the banks, the
// reference store and the wrapper transparent engine's segment buffer; the wrappers' arrays
// belong to the peak detector model and keep their contents
task automatic fill_memories(input longint seed);
  int filled;
  for (int mem = 0; mem < 64; mem++) begin
    if (mem >= int'(pcs_pkg::MemIdWrapperBase) && mem < int'(pcs_pkg::MemIdWrapperBase) + 8) begin
      continue;
    end
    if (pcs_sram_fault_pkg::sram_exists(mem)) begin
      pcs_sram_fault_pkg::sram_fill_random(mem, seed + mem);
      filled++;
    end
  end
  $display("random_init: %0d memories filled with random words", filled);
  if (filled != NumBanks + 2) begin
    tb_error($sformatf("%0d memory cells found, expected %0d", filled, NumBanks + 2));
  end
endtask

task automatic test_random_init();
  longint data;
  int state;
  int waits;
  int unclean;

  init_roles();
  for (int round = 0; round < 2; round++) begin
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    fill_memories(64'h5eed_0000 + round * 1000);
    wait_cycles(2);
    rst_n = 1'b1;
    release_cycle = cycle;
    wait_init();
    check_initial_roles();

    // the reference store reads back cleared
    unclean = 0;
    for (int index = 0; index < 48; index++) begin
      int addr;
      addr = index < 8 ? index : (index < 16 ? RefWords - 1 - index : $urandom_range(RefWords - 1));
      ref_read(addr, data, state, waits);
      if (data != 0 || state != 0) begin
        unclean++;
      end
    end
    if (unclean != 0) begin
      tb_error($sformatf("%0d reference words not cleared by initialization", unclean));
    end

    // histograms, reference bins and word states in every packet come out clean
    configure_channels('1, round ? hdr("PCS_LENGTH_4096") : hdr("PCS_LENGTH_1024"));
    for (int channel = 0; channel < NumChannels; channel++) begin
      tdc.bin_limit[channel] = round ? 4096 : 1024;
      tdc.set_mode(channel, ModeBurst, 300);
    end
    begin_slots(cycle + 20, round ? 8000 : 6000, 1'b0, 0);
    wait_cycles(20_000);
    flush();
    check_counters();
    check_zero_counts(32'h0f);
    check_class_counts(32'h10f);
    tdc.stop_slots();
    wait_cycles(2000);
  end
endtask
