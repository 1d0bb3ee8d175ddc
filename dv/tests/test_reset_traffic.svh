// every readable register against its reset value, through the model's read checks
task automatic check_reset_values();
  int unsigned data;
  int unsigned addr;
  for (addr = 0; addr < 32'h1000; addr += 4) begin
    int unsigned rdata;
    bit slverr;
    apb.read(addr, rdata, slverr);
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    string names[8] = '{
        "ACCEPTED",
        "REJ_NOSLOT",
        "REJ_DISABLED",
        "REJ_NOBANK",
        "REJ_RANGE",
        "POISON_HITS",
        "OVERRUNS",
        "STATE"
    };
    foreach (names[index]) begin
      rd(ch_reg(names[index], channel), data);
      // the initial accumulate bank may show in CH_STATE or not, so bits 13:4 are not judged
      if (index == 7) begin
        data &= ~32'h0000_3ff0;
      end
      if (data != (index == 1 ? pcs_model_expect(channel, ModelRejNoSlot) : 0)) begin
        tb_error($sformatf("channel %0d CH_%s is 0x%08x after reset", channel, names[index], data));
      end
    end
  end
  for (int error_class = 0; error_class < 16; error_class++) begin
    rd(err_count_reg(error_class), data);
    if (data != 0) begin
      tb_error($sformatf("ERR_COUNT[%0d] is %0d after reset", error_class, data));
    end
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) tb_error($sformatf("ALARM_STATUS 0x%0x after reset", data));
  rd(hdr("PCS_IRQ_STATUS_OFFSET"), data);
  if (data != 0) tb_error($sformatf("IRQ_STATUS 0x%0x after reset", data));
  rd(hdr("PCS_FIFO_STATUS_OFFSET"), data);
  if (data != hdr("PCS_FIFO_STATUS_RESET"))
    tb_error($sformatf("FIFO_STATUS 0x%0x after reset", data));
  rd(hdr("PCS_FIFO_LOST_OFFSET"), data);
  if (data != 0) tb_error($sformatf("FIFO_LOST %0d after reset", data));
  rd(hdr("PCS_FIFO_HEAD_OFFSET"), data);
  if (data != 0) tb_error($sformatf("FIFO_HEAD 0x%0x after reset", data));
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  if (get_field(
          data, "PCS_ROT_STATUS_TESTS_DONE"
      ) != 0 || get_field(
          data, "PCS_ROT_STATUS_NO_SPARE", 1
      )) begin
    tb_error($sformatf("ROT_STATUS 0x%0x after reset", data));
  end
  rd(hdr("PCS_FI_BANK_ARM_OFFSET"), data);
  if (data != 0) tb_error($sformatf("FI_BANK_ARM 0x%0x after reset", data));
  rd(hdr("PCS_FI_REF_ARM_OFFSET"), data);
  if (data != 0) tb_error($sformatf("FI_REF_ARM 0x%0x after reset", data));
  check_initial_roles();
endtask

// traffic, readout, APB and a reset in the middle of them
task automatic reset_in_traffic(input int round);
  int unsigned data;
  int unsigned rdata;
  bit slverr;
  longint release_at;

  configure_channels('1, round % 2 ? hdr("PCS_LENGTH_4096") : hdr("PCS_LENGTH_1024"));
  wr(hdr("PCS_ALARM_ENABLE_OFFSET"), 32'h15);
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 32'h1f);
  wr(hdr("PCS_ERR_THRESH_BASE"), 5);
  wr(hdr("PCS_FI_REF_SEL_OFFSET"), 1234);
  wr(march_elem_reg(7), 32'h0000_0090);
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), 77);
  ref_write(5, 48'h0000_dead_beef);
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 0);
  axis.ready_percent = 60;
  start_sampler(100);

  // reset while a packet is on the stream and an APB read is in its access phase
  wait_cycles(12_000 + 997 * round);
  while (!axis.in_packet) begin
    wait_cycles(1);
  end
  fork
    begin
      apb.read(hdr("PCS_STATUS_OFFSET"), rdata, slverr);
    end
    begin
      wait_cycles(2);
      rst_n = 1'b0;
    end
  join
  sampler_on = 1'b0;
  tdc.all_off();
  tdc.stop_slots();
  wait_cycles(2 + round);

  // an event, tready and an APB access in the first cycle after reset
  release_at = cycle + 1;
  tdc.schedule_event(release_at, 0, 17);
  axis.always_ready();
  fork
    begin
      apb.read(hdr("PCS_ID_OFFSET"), rdata, slverr);
      if (rdata != hdr("PCS_ID_RESET") || slverr) begin
        tb_error($sformatf("ID reads 0x%08x right after reset", rdata));
      end
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
      release_cycle = cycle;
    end
  join
  $display("reset_traffic round %0d: reset released at %0d, first APB access completed at %0d",
           round, release_at, apb.last_done);
  if (apb.last_done != release_at + 2) begin
    tb_error($sformatf(
             "the APB access started in the first cycle completed at %0d, expected %0d",
             apb.last_done,
             release_at + 2
             ));
  end
  if (!safety.shows_fault()) begin
    tb_error("fault_o shows no fault during initialization");
  end
  wr(hdr("PCS_REF_ADDR_OFFSET"), 5);
  wr_refused(hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_READ_SHIFT"));
  wr_refused(hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_WRITE_SHIFT"));

  // a slot start during initialization is ignored, and its events find no slot
  tdc.schedule_slot(cycle + 30, 1);
  for (int index = 0; index < 5; index++) begin
    tdc.schedule_event(cycle + 30 + index, 1, 10 * index);
  end
  wait_cycles(40);
  wait_init();
  check_reset_values();
endtask

task automatic test_reset_traffic();
  int unsigned data;
  init_roles();
  reset_and_init();
  check_reset_values();
  for (int round = 0; round < 2; round++) begin
    reset_in_traffic(round);
    rd(ch_reg("REJ_NOSLOT", 0), data);
    if (data != 1) begin
      tb_error($sformatf("the event in the first cycle after reset gave CH_REJ_NOSLOT %0d", data));
    end
  end

  // the block works normally afterwards
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeBurst, 400);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 0);
  axis.ready_percent = 80;
  wait_cycles(15_000);
  flush();
  check_counters();
  check_class_counts(32'h10f);
endtask
