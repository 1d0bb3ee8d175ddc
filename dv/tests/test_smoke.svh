// pslverr cases and strobes of the register table; the model checks every response and read
task automatic check_access_rules();
  int unsigned data;
  bit slverr;
  wr_refused(hdr("PCS_ID_OFFSET"), 32'h1234);
  wr_refused(hdr("PCS_STATUS_OFFSET"), 1);
  wr_refused(bank_state_reg(0), 0);
  wr_refused(ch_reg("ACCEPTED", 0), 0);
  wr_refused(32'h02c, 0);
  wr_refused(32'h7fc, 0);
  wr_refused(ch_cfg_reg(0), cfg_value(1'b1, 3));
  wr_refused(march_elem_reg(9), 32'h0000_0000);
  wr_refused(march_elem_reg(9), 32'h0000_0070);
  wr(march_elem_reg(9), 32'h0000_0404);
  wr(march_elem_reg(9), 32'h0000_0000 | (3 << 4) | (1 << 7));
  wr_refused(hdr("PCS_TTE_ELEM_BASE") + 4 * 9, 32'h0000_0070);
  wr_refused(hdr("PCS_REF_CMD_OFFSET"), 3);
  wr_refused(hdr("PCS_REF_CMD_OFFSET"), 0);
  wr(hdr("PCS_REF_ADDR_OFFSET"), RefWords);
  wr_refused(hdr("PCS_REF_CMD_OFFSET"), 2);
  wr(hdr("PCS_REF_ADDR_OFFSET"), 0);
  if (NumChannels < 16) begin
    wr_refused(ch_cfg_reg(NumChannels), 1);
    apb.read(ch_reg("ACCEPTED", NumChannels), data, slverr);
    if (!slverr) tb_error("a counter of a channel beyond the build answered without pslverr");
    apb.read(bank_state_reg(NumBanks), data, slverr);
    if (!slverr) tb_error("BANK_STATE of a bank beyond the build answered without pslverr");
  end

  // unselected bytes keep their value, and count as zero for a command
  apb.write_strobed(hdr("PCS_REF_WDATA0_OFFSET"), 32'h1122_3344, 4'b0101, slverr);
  apb.write_strobed(hdr("PCS_REF_WDATA0_OFFSET"), 32'haabb_ccdd, 4'b1010, slverr);
  rd(hdr("PCS_REF_WDATA0_OFFSET"), data);
  if (data != 32'haa22_cc44)
    tb_error($sformatf("REF_WDATA0 reads 0x%08x after strobed writes", data));
  apb.write_strobed(ch_cfg_reg(0), 32'h0, 4'b0000, slverr);
  apb.write_strobed(hdr("PCS_REF_CMD_OFFSET"), 32'h0000_0100, 4'b0010, slverr);
  if (!slverr) tb_error("REF_CMD with its command bits in an unselected byte was accepted");
  rd(hdr("PCS_FIFO_STATUS_OFFSET"), data);
  rd(hdr("PCS_CAM_STATUS_OFFSET"), data);
  rd(hdr("PCS_ACTIVE_MARCH_CTRL_OFFSET"), data);
  rd(hdr("PCS_ACTIVE_TEST_CTRL_OFFSET"), data);
  rd(march_elem_reg(0), data);
  rd(hdr("PCS_TTE_ELEM_BASE"), data);
endtask

task automatic test_smoke();
  int unsigned data;
  int bank[NumChannels];
  longint start;
  int bin_list[$] = '{9, 5, 5, 6, 100, 1023, 1024, 7, 7, 7, 512, 4095};

  init_roles();
  reset_and_init();
  if (safety.shows_fault()) begin
    tb_error("fault_o shows fault after initialization");
  end

  rd(hdr("PCS_ID_OFFSET"), data);
  $display("ID 0x%08x", data);
  if (data != hdr("PCS_ID_RESET")) begin
    tb_error($sformatf("ID reads 0x%08x", data));
  end
  rd(hdr("PCS_BUILD_OFFSET"), data);
  $display("BUILD 0x%08x: %0d channels, %0d banks, %0d spares, version %0d", data, get_field(
           data, "PCS_BUILD_CHANNELS"), get_field(data, "PCS_BUILD_BANKS"), get_field(
           data, "PCS_BUILD_SPARES"), get_field(data, "PCS_BUILD_VERSION"));
  if (get_field(
          data, "PCS_BUILD_CHANNELS"
      ) != NumChannels || get_field(
          data, "PCS_BUILD_BANKS"
      ) != NumBanks || get_field(
          data, "PCS_BUILD_SPARES"
      ) != NumSpares || get_field(
          data, "PCS_BUILD_VERSION"
      ) != hdr(
          "PCS_BUILD_VERSION"
      )) begin
    tb_error($sformatf("BUILD reads 0x%08x", data));
  end
  check_initial_roles();
  rd(hdr("PCS_STATUS_OFFSET"), data);
  check_access_rules();
  $display("STATUS 0x%08x", data);

  // channel 0 alone at 1,024 bins
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(channel == 0, hdr("PCS_LENGTH_1024")));
  end
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  rd(hdr("PCS_COMMIT_PENDING_OFFSET"), data);

  // the event in the boundary cycle belongs to the new slot; 1,024 is out of range
  start = cycle + 10;
  tdc.schedule_slot(start, 0);
  foreach (bin_list[index]) begin
    tdc.schedule_event(start + (index == 0 ? 0 : 4 + index + (index % 3)), 0, bin_list[index]);
  end
  tdc.schedule_slot(start + 2000, 0);
  wait_until(start + 20);
  observe_channels(bank);
  $display("slot 0 of channel 0 accumulates in bank %0d", bank[0]);
  rd(hdr("PCS_COMMIT_PENDING_OFFSET"), data);
  wait_until(start + 2010);
  for (int count = 0; count < 100 && axis.packets == 0; count++) begin
    wait_cycles(100);
  end
  if (axis.packets != 1) begin
    tb_error($sformatf("%0d packets after the first slot, expected 1", axis.packets));
  end
  // 4,300 events on bin 0 in the second slot saturate it at 4,095
  tdc.bin_limit[0] = 1;
  tdc.set_mode(0, ModeFull);
  wait_cycles(4300);
  tdc.set_mode(0, ModeOff);
  flush(1);
  check_counters();
  check_class_counts(32'h10f);
  if (pcs_model_stat(0, StatPackets) != 2) begin
    tb_error($sformatf("%0d packets checked, expected 2", pcs_model_stat(0, StatPackets)));
  end
  $display("smoke: %0d packets, %0d beats checked", axis.packets, axis.beats);
endtask
