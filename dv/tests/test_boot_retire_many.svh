// more banks retired at boot than there are spares: the highest channel gets no bank and rejects
// its events as having no bank, the no-spare alarm is raised, and the other channels histogram
task automatic test_boot_retire_many();
  int retired[3] = '{1, 4, 8};
  int peak[NumChannels];
  int popped;
  int unsigned data;
  int dead = NumChannels - 1;

  init_roles();
  @(negedge clk);
  fuse_defaults();
  foreach (retired[index]) begin
    for (int row = 0; row < 3; row++) begin
      boot_row_stuck(retired[index], 10 * row + index, row % 2);
    end
  end
  boot_with_strap(1'b1, "boot_retire_many");
  pcs_boot_expect_reports();
  if (pcs_boot_value(
          BootRetiredBanks
      ) != 3 || pcs_boot_value(
          BootLive
      ) != NumChannels - 1 || !pcs_boot_value(
          BootNoSpare
      )) begin
    tb_error($sformatf(
             "model: %0d retired, %0d channels live",
             pcs_boot_value(
                 BootRetiredBanks
             ),
             pcs_boot_value(
                 BootLive
             )
             ));
  end
  wait_cycles(300);
  check_boot_outcome("boot_retire_many");
  rd(hdr("PCS_STATUS_OFFSET"), data);
  $display("boot_retire_many: STATUS 0x%08x", data);
  rd(ch_reg("STATE", dead), data);
  if (get_field(data, "PCS_CH_STATE_HAS_BANK", 1)) begin
    tb_error(
        $sformatf(
        "channel %0d has accumulate bank %0d after boot", dead, get_field(data, "PCS_CH_STATE_BANK")
        ));
  end

  // every channel enabled with events; the channel without banks rejects all of them as no bank
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = -1;
  end
  boot_traffic(50_000, peak);
  rd(ch_reg("REJ_NOBANK", dead), data);
  $display("boot_retire_many: channel %0d rejected %0d events as no bank, %0d offered", dead, data,
           pcs_model_stat(dead, StatOffered));
  if (data == 0 || pcs_model_stat(dead, StatPackets) != 0) begin
    tb_error($sformatf(
             "channel %0d: %0d no-bank rejects, %0d packets",
             dead,
             data,
             pcs_model_stat(
                 dead, StatPackets
             )
             ));
  end
  rd(ch_reg("OVERRUNS", dead), data);
  if (data != 0) begin
    tb_error($sformatf("channel %0d without banks counted %0d overruns", dead, data));
  end
  for (int channel = 0; channel < dead; channel++) begin
    if (pcs_model_stat(channel, StatPackets) < 3) begin
      tb_error($sformatf(
               "channel %0d sent %0d packets", channel, pcs_model_stat(channel, StatPackets)));
    end
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (!data[hdr("PCS_ALARM_NO_SPARE")]) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x without the no-spare alarm", data));
  end
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_retire_many: %0d fifo reports matched the model", popped);
endtask
