// slot i of channel c runs combination i * NumChannels + c of length, k, f and zoom
function automatic int unsigned zoom_map_combo(input int combo, output int length_code);
  int windows[8] = '{0, 1, 32767, 32000, 5, 4099, 16383, 12345};
  int window;
  length_code = combo % 3;
  window = windows[(combo/3)%8];
  if ((combo / 24) % 2 == 1) begin
    window = $urandom_range(TimeTicks - 1);
  end
  return bin_map_value((combo / 3) % 4, (combo / 12) % 2, (combo / 24) % 4, window);
endfunction

int zoom_active_checked;
int zoom_active_open;

// CH_ACTIVE_MAP read by a read that completes at done: the new map from three cycles after the
// slot start, the old one before it, either in between
task automatic check_active_map(input int channel, input longint boundary,
                                input int unsigned old_map, input int unsigned new_map);
  int unsigned data;
  longint done;
  rd(active_map_reg(channel), data);
  done = apb.last_done;
  if (done >= boundary + 3 && data != new_map || done < boundary && data != old_map ||
      done >= boundary && done < boundary + 3 && data != new_map && data != old_map) begin
    tb_error($sformatf(
             "CH_ACTIVE_MAP[%0d] reads 0x%08x at %0d, slot start at %0d, maps 0x%08x before and 0x%08x after",
             channel,
             data,
             done,
             boundary,
             old_map,
             new_map
             ));
  end
  if (done >= boundary && done < boundary + 3) begin
    zoom_active_open++;
  end else begin
    zoom_active_checked++;
  end
endtask

task automatic zoom_map_channel(input int channel, input longint first, input int period,
                                input int slots);
  int unsigned old_map = 0;
  for (int slot = 0; slot < slots; slot++) begin
    longint boundary = first + longint'(slot) * period;
    int length_code;
    int unsigned map = zoom_map_combo(slot * NumChannels + channel, length_code);
    int times[$];
    int span;

    // shadow length with its commit, and the map without one, both for this boundary
    wait_until(boundary - period / 2);
    wr(ch_cfg_reg(channel), cfg_value(1'b1, length_code));
    wr(hdr("PCS_COMMIT_OFFSET"), 1 << channel);
    write_map(channel, map);
    check_map_register(channel);
    span = map_fine_bins(map, length_code) << map_fine(map);
    zoom_targets(channel, map_start(map) + span / 2, span / 2 + 16, 0, 600);

    // the probe times, one per cycle from the boundary cycle on, and one in the cycle before
    probe_times(map, length_code, times);
    tdc.schedule_time(boundary - 1, channel, times[$urandom_range(times.size()-1)]);
    tdc.schedule_time(boundary, channel, times[slot%times.size()]);
    count_driven_probe(map, length_code, times[slot%times.size()]);
    foreach (times[index]) begin
      tdc.schedule_time(boundary + 2 + 2 * index, channel, times[index]);
      count_driven_probe(map, length_code, times[index]);
    end
    tdc.schedule_slot(boundary, channel);
    count_driven_slot(map, length_code);

    // map in force around the boundary
    wait_until(boundary - 14);
    check_active_map(channel, boundary, old_map, map_stored(map));
    wait_until(boundary - 1);
    check_active_map(channel, boundary, old_map, map_stored(map));
    wait_until(boundary + 60);
    check_active_map(channel, boundary, old_map, map_stored(map));
    old_map = map_stored(map);
  end
endtask

task automatic test_zoom_map();
  int compared;
  int differ;
  int period = 5000;
  int slots = (96 + NumChannels - 1) / NumChannels;
  longint first;
  int unsigned data;

  init_roles();
  reset_and_init();
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(bin_map_reg(channel), data);
    if (data != 0) tb_error($sformatf("CH_BIN_MAP[%0d] is 0x%08x after reset", channel, data));
    rd(active_map_reg(channel), data);
    if (data != 0) tb_error($sformatf("CH_ACTIVE_MAP[%0d] is 0x%08x after reset", channel, data));
  end

  check_model_mapping(compared, differ);
  $display(
      "zoom_map: %0d mappings and reference choices of the model against the specification, %0d differ",
      compared, differ);

  // background traffic around each window at a low rate, the probes on top
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.burst_min[channel] = 1;
    tdc.burst_max[channel] = 3;
    tdc.set_mode(channel, ModeTarget, 40);
  end
  axis.always_ready();
  axis.keep_packets = 1'b1;
  first = cycle + period;
  fork
    begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        automatic int index = channel;
        fork
          zoom_map_channel(index, first + index * (period / NumChannels), period, slots);
        join_none
      end
      wait fork;
    end
  join
  flush();
  zoom_final_checks("zoom_map");
  zoom_cover_report("zoom_map");
  $display(
      "zoom_map: %0d slots per channel, CH_ACTIVE_MAP judged %0d times, %0d reads in the open cycles",
      slots, zoom_active_checked, zoom_active_open);
  zoom_require("zoom_map", ZoomFineEvents, 1000);
  zoom_require("zoom_map", ZoomCoarseEvents, 1000);
  zoom_require("zoom_map", ZoomMappedSlots, 90);
  zoom_require("zoom_map", ZoomMappedRangeRejects, 10);
  zoom_require("zoom_map", ZoomMapChanges, 90);
  zoom_require("zoom_map", ZoomFineBeats, 1000);
  zoom_require("zoom_map", ZoomNoReadBeats, 1);
  zoom_require("zoom_map", ZoomTwoReadBeats, 1);
endtask
