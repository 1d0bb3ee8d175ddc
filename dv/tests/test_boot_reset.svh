// a reset in each boot phase, with an APB access and an event in the first cycle after it ends;
// boot starts again from the clear and the last boot, with the boot test, ends as the model says
task automatic boot_reset_pulse(input string phase);
  int unsigned rdata;
  bit slverr;
  longint release_at;
  longint asserted;
  longint done_at;
  @(negedge clk);
  done_at = boot_done_cycle;
  rst_n = 1'b0;
  asserted = cycle;
  tdc.all_off();
  tdc.stop_slots();
  wait_cycles(3);
  release_at = cycle + 1;
  tdc.schedule_event(release_at, 0, 17);
  fork
    begin
      apb.read(BootStatusOffset, rdata, slverr);
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
      release_cycle = cycle;
    end
  join
  $display("boot_reset: reset in the %s phase at %0d (boot_done_o high from %0d), released at %0d",
           phase, asserted, done_at, release_at);
  $display("boot_reset: BOOT_STATUS 0x%02x read in the first cycle after reset, done at %0d",
           rdata, apb.last_done);
  if (slverr || apb.last_done != release_at + 2) begin
    tb_error($sformatf(
             "%s: the APB access of the first cycle after reset completed at %0d%s",
             phase,
             apb.last_done,
             slverr ? " with pslverr" : ""
             ));
  end
  if (rdata[2:0] != BootPhasePower || rdata[4]) begin
    tb_error($sformatf("%s: BOOT_STATUS 0x%02x in the first cycle after reset", phase, rdata));
  end
  if (!safety.shows_fault()) begin
    tb_error($sformatf("%s: fault_o shows no fault after reset", phase));
  end
endtask

task automatic wait_boot_phase(input int phase, input longint after, input longint limit);
  int now;
  bit test_run;
  bit done;
  longint deadline = cycle + limit;
  do begin
    read_boot_status(now, test_run, done);
  end while ((now != phase || cycle < after) && cycle < deadline);
  if (now != phase) begin
    tb_error($sformatf("BOOT_STATUS never showed phase %0d, shows %0d", phase, now));
  end
endtask

task automatic test_boot_reset();
  int bank = 1;
  int row = 5;
  int peak[NumChannels];
  int popped;
  int unsigned data;
  logic [7:0] entry[2];

  init_roles();
  @(negedge clk);
  fuse_defaults();
  // a slow macro, so that the fuse load lasts some 600 cycles
  fuse.latency_min = 20;
  fuse.latency_max = 30;
  boot_row_stuck(bank, row, 1'b1);

  // strap low: the clear, the fuse load, and just after boot_done_o
  boot_test = 1'b0;
  apply_reset(4);
  wait_boot_phase(BootPhaseClear, release_cycle + 400, 2000);
  boot_reset_pulse("clear");
  wait_boot_phase(BootPhaseFuse, release_cycle, 4000);
  while (fuse.reads.size() < 5 && cycle < release_cycle + 6000) begin
    wait_cycles(1);
  end
  boot_reset_pulse("fuse");
  while (boot_done_cycle < 0 && cycle < release_cycle + 2 * RefWords) begin
    @(negedge clk);
  end
  if (boot_done_cycle < 0) begin
    tb_error("no boot_done_o after the reset in the fuse load");
  end
  // in the cycle after boot_done_o rises
  boot_reset_pulse("done");

  // strap high: the boot test, after bank 1 has been soft-repaired and is in its retest
  boot_test = 1'b1;
  wait_boot_phase(BootPhaseTest, release_cycle + 100_000, 120_000);
  read_row_map(bank, entry);
  $display("boot_reset: bank %0d ROW_MAP entries 0x%02x 0x%02x before the reset in the boot test",
           bank, entry[0], entry[1]);
  if (!entry[0][6]) begin
    tb_error($sformatf(
             "bank %0d not yet soft-repaired %0d cycles into boot", bank, cycle - release_cycle));
  end
  boot_reset_pulse("test");
  rd(RowMapOffset, data);
  if (data != 0) begin
    tb_error($sformatf("ROW_MAP[0] 0x%08x after the reset in the boot test", data));
  end

  // the last boot runs to its end with the boot test
  wait_init(pcs_boot_cycles_estimate(RefWords) + pcs_boot_cycles_tolerance());
  pcs_boot_print();
  pcs_boot_expect_reports();
  wait_cycles(300);
  check_boot_outcome("boot_reset");
  rd(ch_reg("REJ_NOSLOT", 0), data);
  if (data != 1) begin
    tb_error($sformatf("the event in the first cycle after reset gave CH_REJ_NOSLOT %0d", data));
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = channel == 0 ? 32 * row + 16 : -1;
  end
  boot_traffic(30_000, peak);
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_reset: %0d fifo reports matched the model", popped);
endtask
