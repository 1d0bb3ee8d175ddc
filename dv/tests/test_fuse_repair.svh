// a fused row repair and the fault on the physical row it replaces: 0 row stuck at 0, 1 stuck at 1,
// 2 unwritable
typedef struct {
  int bank;
  int spare;
  int row;
  int fault;
} fused_row_t;

// fused row repairs in several banks, every mapped physical row faulty, histograms through them
task automatic test_fuse_repair();
  fused_row_t repairs[$] = '{
      '{0, 0, 3, 1},
      '{0, 1, 31, 2},
      '{1, 1, 0, 0},
      '{3, 0, 12, 1},
      '{4, 0, 7, 2},
      '{4, 1, 8, 1},
      '{6, 1, 20, 0},
      '{NumBanks - 2, 0, 5, 1},
      '{NumBanks - 1, 1, 30, 2}
  };
  int peak[4] = '{3 * 32 + 16, 12 * 32 + 10, 8 * 32, -1};
  fuse_outcome_t outcome;
  int physical_watch[$];
  int spare_watch[$];
  int done;
  int popped;
  int unsigned data;
  logic [7:0] expected[NumBanks][2];

  init_roles();
  @(negedge clk);
  fuse_defaults();
  foreach (repairs[index]) begin
    pcs_sram_fault_pkg::sram_fault_t fault;
    fuse_map(repairs[index].bank, repairs[index].spare, repairs[index].row);
    fault = pcs_sram_fault_pkg::sram_row_fault(
        repairs[index].fault == 2 ? pcs_sram_fault_pkg::FaultRowUnwritable :
        pcs_sram_fault_pkg::FaultRowStuck, repairs[index].row, repairs[index].fault == 1);
    if (!pcs_sram_fault_pkg::sram_add_fault(repairs[index].bank, fault)) begin
      tb_error($sformatf("row fault refused on bank %0d row %0d", repairs[index].bank,
                         repairs[index].row));
    end
  end

  // stray acknowledges while the request is low carry records the block must not take
  fuse.stray_acks = 1'b1;
  boot_with_fuses(outcome);
  $display("fuse_repair: %0d acknowledges while fuse_req_o was low", fuse.strays);
  if (fuse.strays < 2 * NumBanks) begin
    tb_error($sformatf("only %0d stray acknowledges", fuse.strays));
  end
  if (outcome.loaded != repairs.size() || outcome.refused != 0) begin
    tb_error($sformatf("fuse prediction: %0d loaded, %0d refused", outcome.loaded, outcome.refused));
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    expected[bank][0] = '0;
    expected[bank][1] = '0;
  end
  foreach (repairs[index]) begin
    expected[repairs[index].bank][repairs[index].spare] = row_entry(1'b1, 1'b0, 1'b0,
                                                                    repairs[index].row);
  end
  foreach (expected[bank]) begin
    for (int spare = 0; spare < 2; spare++) begin
      if (expected[bank][spare] !== outcome.entry[bank][spare]) begin
        tb_error($sformatf("fuse prediction: bank %0d entry %0d 0x%02x, expected 0x%02x", bank,
                           spare, outcome.entry[bank][spare], expected[bank][spare]));
      end
    end
  end
  check_row_map(expected, "fuse_repair after boot");
  check_boot_registers(repairs.size(), 0, 1'b0, "fuse_repair");
  rd(BootRepairOffset, data);
  if (data != 0) begin
    tb_error($sformatf("BOOT_REPAIR 0x%08x without the boot test", data));
  end
  check_initial_roles();
  if (safety.shows_fault()) begin
    tb_error("fault_o shows fault after boot");
  end

  // the faulty physical rows are never touched again, their spare rows are
  foreach (repairs[index]) begin
    int column = $urandom_range(31);
    physical_watch.push_back(watch_word(repairs[index].bank, 32 * repairs[index].row + column,
                                        cycle, 1'b0));
    physical_watch.push_back(watch_word(repairs[index].bank, 32 * repairs[index].row + column,
                                        cycle, 1'b1));
    spare_watch.push_back(watch_word(repairs[index].bank, 1024 + 32 * repairs[index].spare +
                                     column, cycle, 1'b1));
  end

  // every channel an event every cycle with same-word bursts, peaks on mapped rows, and rotation
  // with a short march so that the spare banks with mapped rows enter service
  program_short_march();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 12;
    tdc.peak_word[channel] = peak[channel%4];
    tdc.peak_spread[channel] = 24;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, 12_000, 1'b0, 500);
  start_sampler(400);

  // the first spare tests run the reset program with its pauses; exchanges follow them
  done = 0;
  while (done < NumSpares && cycle < init_cycle + 260_000) begin
    wait_cycles(5000);
    tests_done(done);
  end
  $display("fuse_repair: first spare tests passed by %0d cycles after boot", cycle - init_cycle);
  wait_cycles(60_000);
  stop_sampler();
  tests_done(done);
  flush();
  check_counters();
  check_zero_counts(32'h0eff);
  check_class_counts(32'h10f);
  drain_fifo(popped, 1'b1);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("ALARM_STATUS 0x%08x after traffic through repaired rows", data));
  end
  check_row_map(expected, "fuse_repair after traffic");

  foreach (physical_watch[index]) begin
    longint hit = watch_result(physical_watch[index]);
    if (hit >= 0) begin
      tb_error($sformatf("bank %0d, faulty physical row %0d accessed at %0d after boot",
                         repairs[index/2].bank, repairs[index/2].row, hit));
    end
  end
  foreach (spare_watch[index]) begin
    if (watch_result(spare_watch[index]) < 0) begin
      tb_error($sformatf("bank %0d spare row %0d never written after boot", repairs[index].bank,
                         repairs[index].spare));
    end
  end
  tests_done(done);
  $display("fuse_repair: %0d tests done, %0d exchanges, spare banks back in service %0d %0d", done,
           exchanges_seen, back_in_service[NumBanks-2], back_in_service[NumBanks-1]);
  if (!back_in_service[NumBanks-2] && !back_in_service[NumBanks-1]) begin
    tb_error("no spare bank with a mapped row entered service");
  end
endtask
