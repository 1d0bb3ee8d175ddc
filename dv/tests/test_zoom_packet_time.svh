// zoomed 4,096-bin packets with tready high: the cycles from first to last beat, and the
// reference reads of one slot of every channel
task automatic test_zoom_packet_time();
  int unsigned map;
  longint reads_before;
  longint reads_slot;
  // two-read beats before the measured slot, then in it
  longint fine_two_before;
  longint boundary;
  int longest = 0;
  int shortest = 1 << 30;
  int packets = 0;
  // at most one read per coarse word and two per fine word
  int bound;

  init_roles();
  reset_and_init();
  fill_ref_store();
  configure_channels('1, hdr("PCS_LENGTH_4096"));

  // k = 1 and f = 3: a fine word spans 32 ticks and a reference word 64, so with W at 8 modulo 32
  // every fine word straddles a reference word edge or sits inside one, half each
  map   = bin_map_value(1, 1'b1, 3, 4104);
  bound = 512 + 2 * 512;
  for (int channel = 0; channel < NumChannels; channel++) begin
    write_map(channel, map);
    zoom_targets(channel, 4104 + 4000, 2000, 0, 700);
    tdc.set_mode(channel, ModeTarget, 400);
  end
  axis.always_ready();
  axis.keep_packets = 1'b1;

  // one slot on every channel, then the slot whose packets are measured, with slots long enough
  // for every packet and clear to end inside it
  boundary = cycle + 20;
  for (int slot = 0; slot < 3; slot++) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      tdc.schedule_slot(boundary, channel);
    end
    if (slot == 1) begin
      reads_before = reads[MemRef];
      fine_two_before = pcs_model_zoom_stat(ZoomTwoReadBeats);
    end
    if (slot == 2) begin
      reads_slot = reads[MemRef] - reads_before;
      fine_two_before = pcs_model_zoom_stat(ZoomTwoReadBeats) - fine_two_before;
    end
    wait_until(boundary + 1);
    boundary += 1400 * NumChannels + 2000;
    if (slot < 2) begin
      wait_until(boundary - 10);
    end
  end
  flush();
  zoom_final_checks("zoom_packet_time");
  foreach (axis.packets_seen[index]) begin
    packet_t record = axis.packets_seen[index];
    int length = int'(record.last_beat - record.first_beat + 1);
    if (record.map != map || record.words != 1024) begin
      continue;
    end
    packets++;
    if (length > longest) longest = length;
    if (length < shortest) shortest = length;
  end
  $display(
      "zoom_packet_time: zoomed 4,096-bin packets (k 1, f 3, W 4104) take %0d to %0d cycles from first to last beat over %0d packets, 1,024 beats each",
      shortest, longest, packets);
  $display(
      "zoom_packet_time: one slot of %0d channels at 4,096 bins read %0d reference words (%0d per channel, at most %0d), %0d fine beats with two reads",
      NumChannels, reads_slot, reads_slot / NumChannels, bound, fine_two_before);
  if (packets < 2 * NumChannels) begin
    tb_error($sformatf("only %0d zoomed 4,096-bin packets measured", packets));
  end
  if (longest > 1024 + 512 || shortest < 1024) begin
    tb_error($sformatf(
             "a zoomed packet took %0d to %0d cycles, 1,024 to 1,536 expected", shortest, longest));
  end
  if (reads_slot > longint'(bound) * NumChannels || reads_slot < 1024 * NumChannels) begin
    tb_error($sformatf("%0d reference reads in one slot of %0d channels", reads_slot, NumChannels));
  end
endtask
