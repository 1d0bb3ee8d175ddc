task automatic test_zoom_reset();
  int unsigned data;
  int unsigned rdata;
  bit slverr;
  longint release_at;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    int start = $urandom_range(20000, 4000);
    write_map(channel, bin_map_value(1, 1'b1, channel % 4, start));
    zoom_targets(channel, start + 100, 60, 0, 800);
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 8;
    tdc.set_mode(channel, ModeTarget, 1000);
  end
  axis.ready_percent = 70;
  begin_slots(cycle + 20, 5000, 1'b0, 0);

  // reset while a zoomed packet is on the stream and a map write is in its access phase
  wait_cycles(12_000);
  while (!axis.in_packet) begin
    wait_cycles(1);
  end
  fork
    begin
      apb.write(bin_map_reg(0), bin_map_value(2, 1'b1, 3, 999), slverr);
    end
    begin
      wait_cycles(2);
      rst_n = 1'b0;
    end
  join
  tdc.all_off();
  tdc.stop_slots();
  for (int channel = 0; channel < NumChannels; channel++) begin
    zoom_written[channel] = 0;
  end
  wait_cycles(3);

  // an event, tready and an APB access in the first cycle after reset
  release_at = cycle + 1;
  tdc.schedule_time(release_at, 0, 12345);
  axis.always_ready();
  fork
    begin
      apb.read(active_map_reg(0), rdata, slverr);
      if (rdata != 0 || slverr) begin
        tb_error($sformatf("CH_ACTIVE_MAP[0] reads 0x%08x right after reset", rdata));
      end
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
      release_cycle = cycle;
    end
  join
  $display("zoom_reset: reset released at %0d, first APB access completed at %0d", release_at,
           apb.last_done);
  if (apb.last_done != release_at + 2) begin
    tb_error($sformatf(
             "the APB access started in the first cycle completed at %0d, expected %0d",
             apb.last_done,
             release_at + 2
             ));
  end
  wait_init();
  rd(ch_reg("REJ_NOSLOT", 0), data);
  if (data != 1) begin
    tb_error($sformatf("the event in the first cycle after reset gave CH_REJ_NOSLOT %0d", data));
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(bin_map_reg(channel), data);
    if (data != 0) tb_error($sformatf("CH_BIN_MAP[%0d] is 0x%08x after reset", channel, data));
    rd(active_map_reg(channel), data);
    if (data != 0) tb_error($sformatf("CH_ACTIVE_MAP[%0d] is 0x%08x after reset", channel, data));
    check_map_register(channel);
  end

  // zoom works again from a map written after the reset
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    int start = $urandom_range(20000, 4000);
    write_map(channel, bin_map_value(2, 1'b1, 1, start));
    zoom_targets(channel, start + 100, 60, 0, 800);
    tdc.set_mode(channel, ModeTarget, 600);
  end
  begin_slots(cycle + 20, 5000, 1'b0, 0);
  axis.ready_percent = 80;
  wait_cycles(16_000);
  flush();
  zoom_final_checks("zoom_reset");
  zoom_require("zoom_reset", ZoomFineEvents, 5000);
endtask
