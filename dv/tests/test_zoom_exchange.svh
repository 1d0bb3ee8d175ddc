// map and length each channel's slots were given, by channel and slot sequence number
int unsigned zoom_slot_map[int];
int zoom_slot_words[int];
bit zoom_changer_on;

// a new map and length for every slot of a channel, written in the middle of the slot before
task automatic zoom_change_every_slot(input int channel, input int slot_length);
  longint seen = tdc.slots[channel];
  while (zoom_changer_on) begin
    int length_code;
    int unsigned map;
    wait_cycles(16);
    if (tdc.slots[channel] == seen) begin
      continue;
    end
    seen = tdc.slots[channel];
    wait_cycles(slot_length / 3);
    length_code = $urandom_range(2);
    map = random_map($urandom_range(3) != 0);
    wr(ch_cfg_reg(channel), cfg_value(1'b1, length_code));
    wr(hdr("PCS_COMMIT_OFFSET"), 1 << channel);
    write_map(channel, map);
    // the next slot start gets sequence number seen, counted from 0 after initialization
    zoom_slot_map[channel*65536+int'(seen)]   = map_stored(map);
    zoom_slot_words[channel*65536+int'(seen)] = 256 << length_code;
    zoom_targets(channel, map_start(map) + 200, 100, 0, 500);
  end
endtask

// every packet with the map and length its slot was given
task automatic zoom_check_packet_maps(input string name, output int checked);
  checked = 0;
  foreach (axis.packets_seen[index]) begin
    packet_t record = axis.packets_seen[index];
    int key = record.channel * 65536 + record.seq;
    if (!zoom_slot_map.exists(key)) begin
      continue;
    end
    checked++;
    if (record.map != zoom_slot_map[key] || record.words != zoom_slot_words[key]) begin
      tb_error($sformatf(
               "%s: packet of channel %0d slot %0d carries map 0x%08x in %0d beats, its slot had 0x%08x and %0d words",
               name,
               record.channel,
               record.seq,
               record.map,
               record.words,
               zoom_slot_map[key],
               zoom_slot_words[key]
               ));
    end
  end
endtask

task automatic test_zoom_exchange();
  int slot_length = 5000;
  int checked;
  longint overruns;
  longint stop_at;

  init_roles();
  reset_and_init();
  program_short_march();
  wr(hdr("PCS_TEST_CTRL_OFFSET"), 1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT"));
  configure_channels('1, hdr("PCS_LENGTH_2048"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 8;
    zoom_targets(channel, 16000, 100, 0, 500);
    tdc.set_mode(channel, ModeTarget, 500);
  end
  axis.always_ready();
  axis.keep_packets = 1'b1;
  begin_slots(cycle + 20, slot_length, 1'b0, 200);
  start_sampler(300);
  zoom_changer_on = 1'b1;
  for (int channel = 0; channel < NumChannels; channel++) begin
    automatic int index = channel;
    fork
      zoom_change_every_slot(index, slot_length);
    join_none
  end

  // the spares' first tests run the default program, so banks rotate only after them
  pwr_wait_tests(2, 300_000);

  // maps change at every boundary while banks are exchanged
  stop_at = cycle + 30 * slot_length;
  while (cycle < stop_at && exchanges_seen < 4) begin
    wait_cycles(slot_length);
  end

  // a long stall makes every channel overrun, with map and length still changing per slot
  axis.hold_low(3 * slot_length);
  wait_cycles(5 * slot_length);
  zoom_changer_on = 1'b0;
  wait_cycles(32);
  stop_sampler();
  flush();
  zoom_final_checks("zoom_exchange");
  zoom_check_packet_maps("zoom_exchange", checked);
  for (int channel = 0; channel < NumChannels; channel++) begin
    overruns += pcs_model_expect(channel, ModelOverruns);
  end
  $display(
      "zoom_exchange: %0d exchanges seen, %0d overruns, %0d packets checked against their slot's map",
      exchanges_seen, overruns, checked);
  if (exchanges_seen < 2) begin
    tb_error($sformatf("only %0d exchanges during the map changes", exchanges_seen));
  end
  if (overruns < NumChannels) begin
    tb_error($sformatf("only %0d overruns during the stall", overruns));
  end
  if (checked < 10 * NumChannels) begin
    tb_error($sformatf("only %0d packets matched to their slot's map", checked));
  end
endtask
