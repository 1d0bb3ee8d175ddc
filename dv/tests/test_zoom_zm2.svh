// APB reference reads until the flag clears, with their longest wait
bit zoom_apb_reads_on;
int zoom_apb_reads;
int zoom_apb_wait_max;

task automatic zoom_apb_reads_start();
  zoom_apb_reads_on = 1'b1;
  fork
    while (zoom_apb_reads_on) begin
      longint data;
      int state;
      int waits;
      ref_read($urandom_range(RefWords - 1), data, state, waits);
      zoom_apb_reads++;
      if (waits > zoom_apb_wait_max) begin
        zoom_apb_wait_max = waits;
      end
      wait_cycles($urandom_range(40));
    end
  join_none
endtask

task automatic test_zoom_zm2();
  int limit = pcs_pkg::RefReadWaitMax + pcs_pkg::RefReadLatency + 1;
  int slot_length = 7000;
  int zoom_judged = 0;
  int zoom_followed = 0;

  init_roles();
  reset_and_init();
  fill_ref_store();
  configure_channels('1, hdr("PCS_LENGTH_4096"));

  // a drifting target per channel; the host moves each window onto the last packet's peak, with
  // unaligned writes, so every slot has a new window
  for (int channel = 0; channel < NumChannels; channel++) begin
    int start = $urandom_range(24000, 4000);
    write_map(channel, bin_map_value(1 + channel % 3, 1'b1, channel % 4, start));
    zoom_targets(channel, start + 300, 40, (channel % 2 ? 1 : -1) * $urandom_range(400, 90), 500);
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 6;
    tdc.set_mode(channel, ModeTarget, 300);
    axis.follow[channel] = 1'b1;
  end
  zoom_host_unaligned = 1'b1;
  zoom_host_start();
  axis.keep_packets = 1'b1;
  axis.ready_percent = 75;
  axis.stall_per_mille = 1;
  axis.stall_max = 300;
  begin_slots(cycle + 20, slot_length, 1'b0, 300);
  zoom_apb_reads_start();
  wait_cycles(12 * slot_length);
  zoom_apb_reads_on = 1'b0;
  zoom_host_stop();

  // the window follows the target: each zoomed packet's coarse peak lies inside its window
  foreach (axis.packets_seen[index]) begin
    packet_t record = axis.packets_seen[index];
    int span = map_fine_bins(record.map, axis.length_code(record.words)) << map_fine(record.map);
    int peak = record.peak_bin << (map_coarse(record.map) + 3);
    if (span == 0 || record.peak_bin < 0) begin
      continue;
    end
    zoom_judged++;
    zoom_followed += peak + (8 << map_coarse(
        record.map
    )) > map_start(
        record.map
    ) && peak < map_start(
        record.map
    ) + span;
  end
  flush();
  zoom_final_checks("zoom_zm2");
  $display("zoom_zm2: %0d window writes by the host, %0d packets", zoom_host_writes,
           axis.packets_seen.size());
  $display(
      "zoom_zm2: longest APB reference read wait %0d cycles over %0d reads, longest readout wait inside a packet with tready high %0d cycles (limit %0d)",
      zoom_apb_wait_max, zoom_apb_reads, axis.max_ready_run, limit);
  if (zoom_apb_wait_max > limit) begin
    tb_error($sformatf("an APB reference read waited %0d cycles", zoom_apb_wait_max));
  end
  if (axis.max_ready_run > limit) begin
    tb_error($sformatf("the readout waited %0d cycles inside a packet", axis.max_ready_run));
  end
  $display("zoom_zm2: %0d of %0d zoomed packets have their coarse peak inside their window",
           zoom_followed, zoom_judged);
  if (zoom_judged < 8 * NumChannels || zoom_followed < zoom_judged * 9 / 10) begin
    tb_error($sformatf(
             "the window followed the target in %0d of %0d packets", zoom_followed, zoom_judged));
  end
  if (zoom_host_writes < 8 * NumChannels) begin
    tb_error($sformatf("the host moved the windows only %0d times", zoom_host_writes));
  end
  zoom_require("zoom_zm2", ZoomFineBeats, 8 * NumChannels * 256);
  zoom_require("zoom_zm2", ZoomTwoReadBeats, 100);
  zoom_require("zoom_zm2", ZoomMapChanges, 8 * NumChannels);
endtask
