// no invalid packet, no error report and no alarm after a phase of clean traffic
task automatic zoom_clean_phase(input string name, input int packets_before);
  int unsigned data;
  int invalid = 0;
  for (int index = packets_before; index < axis.packets_seen.size(); index++) begin
    invalid += axis.packets_seen[index].invalid;
  end
  if (invalid != 0) begin
    tb_error($sformatf("%s: %0d packets flagged invalid", name, invalid));
  end
  check_zero_counts(32'h00f);
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (data != 0) begin
    tb_error($sformatf("%s: ALARM_STATUS 0x%03x", name, data));
  end
  $display("%s: %0d packets, %0d flagged invalid", name, axis.packets_seen.size() - packets_before,
           invalid);
endtask

task automatic test_zoom_zm1();
  longint drained_before;
  longint drained;
  int packets_before;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  axis.always_ready();
  axis.keep_packets = 1'b1;

  // reset map: one event per cycle, same-word bursts, full-rate bursts on one word in the last
  // ten cycles of every slot
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.burst_min[channel] = 2;
    tdc.burst_max[channel] = 12;
    tdc.peak_word[channel] = $urandom_range(900, 100);
    tdc.peak_spread[channel] = 2;
    tdc.drain_window[channel] = 10;
    tdc.set_mode(channel, ModeFullBurst);
  end
  begin_slots(cycle + 20, 5000, 1'b0, 200);
  wait_cycles(6 * 5000);
  zoom_clean_phase("zoom_zm1 reset map", 0);
  for (int channel = 0; channel < NumChannels; channel++) begin
    drained_before += tdc.drain_events[channel];
  end

  // zoom on: the bursts fall in the fine region, so the last reads of each slot hit fine words
  packets_before = axis.packets_seen.size();
  for (int channel = 0; channel < NumChannels; channel++) begin
    int start = $urandom_range(28000, 2000);
    write_map(channel, bin_map_value(1, 1'b1, channel % 4, start));
    zoom_targets(channel, map_start(zoom_written[channel]) + 200, 150, 0, 900);
    tdc.burst_min[channel] = 2;
    tdc.burst_max[channel] = 12;
    tdc.set_mode(channel, ModeTarget, 1000);
  end
  wait_cycles(7 * 5000);
  for (int channel = 0; channel < NumChannels; channel++) begin
    drained += tdc.drain_events[channel];
  end
  flush();
  zoom_clean_phase("zoom_zm1 zoom on", packets_before);
  zoom_final_checks("zoom_zm1");
  $display(
      "zoom_zm1: %0d events in the last 10 cycles before boundaries with the reset map, %0d with zoom on",
      drained_before, drained - drained_before);
  zoom_require("zoom_zm1", ZoomFineEvents, 50_000);
  zoom_require("zoom_zm1", ZoomMappedSlots, 4 * NumChannels);
endtask
