// APB during boot: registers read and write, shadow writes and a commit take effect at the first
// boundary, REF_CMD is refused until the reference clear ends and works before boot ends, and
// slot starts and events before boot_done_o find no slot
task automatic test_boot_apb();
  fuse_outcome_t outcome;
  int unsigned data;
  int unsigned elements[$];
  longint accepted_at = -1;
  longint refused_last = -1;
  longint ref_data;
  int state;
  int waits;
  int unsigned status;
  bit slverr;
  int unsigned channel_cfg[NumChannels];
  int unsigned threshold_reg;
  int loaded;
  int refused;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  // a slow macro makes the fuse load end well after the reference clear
  fuse.latency_min = 200;
  fuse.latency_max = 250;
  apply_reset(4);
  predict_fuse_load(outcome, 1'b1);
  fork
    poll_boot_status(8);
  join_none

  // plain reads in the clear phase
  rd(hdr("PCS_ID_OFFSET"), data);
  if (data != hdr("PCS_ID_RESET")) begin
    tb_error($sformatf("ID reads 0x%08x during boot", data));
  end
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (get_field(data, "PCS_STATUS_INIT_DONE", 1)) begin
    tb_error("STATUS.init_done set in the first cycles after reset");
  end
  read_boot_fuse(loaded, refused);
  if (loaded != 0 || refused != 0) begin
    tb_error("BOOT_FUSE not zero in the clear phase");
  end

  // events from the first cycle on, and slot starts during boot, find no slot
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 2048;
    tdc.set_mode(channel, ModeUniform, 300);
    tdc.schedule_slot(release_cycle + 100 + channel, channel);
    tdc.schedule_slot(release_cycle + 2000 + channel, channel);
    tdc.schedule_slot(release_cycle + RefWords + 300 + channel, channel);
  end

  // shadow registers, a commit, enables and a threshold
  for (int channel = 0; channel < NumChannels; channel++) begin
    channel_cfg[channel] = cfg_value(channel != 1, hdr("PCS_LENGTH_2048"));
    wr(ch_cfg_reg(channel), channel_cfg[channel]);
  end
  elements.push_back(32'h0000_00a0);
  program_march(elements, 1);
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);
  wr(hdr("PCS_IRQ_ENABLE_OFFSET"), 32'h1f);
  threshold_reg = hdr("PCS_ERR_THRESH_BASE") + ClassFuse * hdr("PCS_ERR_THRESH_STRIDE");
  wr(threshold_reg, 3);
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(ch_cfg_reg(channel), data);
    if (data != channel_cfg[channel]) begin
      tb_error($sformatf("CH_CFG[%0d] reads 0x%08x during boot, written 0x%08x", channel, data,
                         channel_cfg[channel]));
    end
  end
  rd(hdr("PCS_COMMIT_PENDING_OFFSET"), data);
  rd(hdr("PCS_IRQ_ENABLE_OFFSET"), data);
  rd(threshold_reg, data);
  if (data != 3) begin
    tb_error($sformatf("ERR_THRESH[%0d] reads %0d during boot", ClassFuse, data));
  end
  $display("boot_apb: registers written and read back by %0d cycles after reset",
           cycle - release_cycle);

  // the reference window: refused during the reference clear, taken from its end on
  wr(hdr("PCS_REF_ADDR_OFFSET"), 77);
  wr(hdr("PCS_REF_WDATA0_OFFSET"), 32'h1234_5678);
  wr(hdr("PCS_REF_WDATA1_OFFSET"), 32'h9abc);
  wr_refused(hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_READ_SHIFT"));
  wait_until(release_cycle + RefWords - 40);
  while (accepted_at < 0 && cycle < release_cycle + RefWords + 200) begin
    longint started = cycle;
    apb.transfer(1'b1, hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_WRITE_SHIFT"), 4'hf, data,
                 slverr, waits);
    if (slverr) begin
      refused_last = started;
    end else begin
      accepted_at = apb.last_done;
    end
  end
  $display("boot_apb: REF_CMD refused until %0d, taken at %0d cycles after reset, reference clear %0d cycles",
           refused_last - release_cycle, accepted_at - release_cycle, RefWords);
  if (accepted_at < 0) begin
    tb_error("REF_CMD still refused 200 cycles after the reference clear");
  end else if (accepted_at - release_cycle > RefWords + 32) begin
    tb_error($sformatf("REF_CMD first taken %0d cycles after reset", accepted_at - release_cycle));
  end
  if (boot_done_cycle >= 0) begin
    tb_error($sformatf("boot ended at %0d, before the reference window opened; the test missed its case",
                       boot_done_cycle - release_cycle));
  end
  ref_read(77, ref_data, state, waits);
  if (ref_data != 48'h9abc_1234_5678 || state != 0) begin
    tb_error($sformatf("reference word 77 reads 0x%012x state %0d during boot", ref_data, state));
  end
  if (boot_done_cycle >= 0) begin
    tb_error("boot ended before the reference read during boot completed");
  end
  rd(hdr("PCS_STATUS_OFFSET"), status);
  if (boot_done_cycle < 0 && get_field(status, "PCS_STATUS_INIT_DONE", 1)) begin
    tb_error("STATUS.init_done set before boot_done_o");
  end

  wait_init();
  wait fork;
  check_boot_phases();
  check_fuse_port(outcome);
  check_boot_registers(0, 0, 1'b0, "boot_apb");

  // no slot yet on any channel, every event so far rejected as no slot
  tdc.all_off();
  wait_cycles(16);
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(ch_reg("STATE", channel), data);
    rd(ch_reg("REJ_NOSLOT", channel), data);
    if (data == 0) begin
      tb_error($sformatf("channel %0d rejected no event during boot", channel));
    end
  end
  check_counters();

  // the committed configuration applies at each channel's first boundary
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.set_mode(channel, ModeUniform, 300);
  end
  begin_slots(cycle + 20, 6000, 1'b0, 0);
  wait_cycles(20_000);
  check_active_program();
  flush();
  check_counters();
  check_class_counts(32'h10f);
  check_zero_counts(32'h0eff);
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (pcs_model_stat(channel, StatPackets) == 0 && channel != 1) begin
      tb_error($sformatf("channel %0d sent no packet after boot", channel));
    end
  end
endtask
