// zoom histogram tests, dispatched from tb_top

function automatic int unsigned bin_map_reg(int channel);
  return hdr("PCS_CH_BIN_MAP_BASE") + hdr("PCS_CH_BIN_MAP_STRIDE") * channel;
endfunction

function automatic int unsigned active_map_reg(int channel);
  return hdr("PCS_CH_ACTIVE_MAP_BASE") + hdr("PCS_CH_ACTIVE_MAP_STRIDE") * channel;
endfunction

// last value written to each CH_BIN_MAP, as it reads back
int unsigned zoom_written[NumChannels];
longint zoom_map_writes;

task automatic write_map(input int channel, input int unsigned map);
  wr(bin_map_reg(channel), map);
  zoom_written[channel] = map_stored(map);
  zoom_map_writes++;
endtask

// CH_BIN_MAP reads back as stored, and the model's next map agrees
task automatic check_map_register(input int channel);
  int unsigned data;
  rd(bin_map_reg(channel), data);
  if (data != zoom_written[channel]) begin
    tb_error($sformatf(
             "CH_BIN_MAP[%0d] reads 0x%08x, written 0x%08x stored as 0x%08x",
             channel,
             data,
             zoom_written[channel],
             map_stored(
                 zoom_written[channel]
             )
             ));
  end
  if (int'(zoom_written[channel]) != pcs_model_map_next(channel)) begin
    tb_error($sformatf(
             "model's next map of channel %0d is 0x%08x, CH_BIN_MAP holds 0x%08x",
             channel,
             pcs_model_map_next(
                 channel
             ),
             zoom_written[channel]
             ));
  end
endtask

function automatic int unsigned random_map(bit zoom_on);
  return
      bin_map_value($urandom_range(3), zoom_on, $urandom_range(3), $urandom_range(TimeTicks - 1));
endfunction

// times worth probing under a map: both ends of the range, the window's edges and coarse edges
function automatic void probe_times(input int unsigned map, input int length_code,
                                    output int times[$]);
  int start = map_start(map);
  int span = map_fine_bins(map, length_code) << map_fine(map);
  int coarse_edge = 8 << map_coarse(map);
  int candidates[$];
  candidates = '{
      0,
      1,
      7,
      8,
      TimeTicks - 1,
      TimeTicks - 8,
      start - 1,
      start,
      start + 1,
      int'(map[30:16]),
      int'(map[30:16]) - 1,
      start + span - 1,
      start + span,
      start + span + 1,
      start - coarse_edge,
      (start / coarse_edge) * coarse_edge,
      ((1024 << length_code) << (map_coarse(map) + 3)) - 1,
      (1024 << length_code) << (map_coarse(map) + 3),
      $urandom_range(TimeTicks - 1),
      $urandom_range(TimeTicks - 1)
  };
  times.delete();
  foreach (candidates[index]) begin
    if (candidates[index] >= 0 && candidates[index] < TimeTicks) begin
      times.push_back(candidates[index]);
    end
  end
endfunction

// the model's mapping and reference choice against the specification's definitions, for every
// k, f, zoom and length and a set of window starts, aligned and not
task automatic check_model_mapping(output int compared, output int differ);
  int windows[$];
  compared = 0;
  differ   = 0;
  windows  = '{0, 1, 2, 3, 5, 7, 8, 100, 1001, 16384, 20000, 30000, 32760, 32767, 32766};
  for (int length_code = 0; length_code < 3; length_code++) begin
    for (int coarse = 0; coarse < 4; coarse++) begin
      for (int fine = 0; fine < 4; fine++) begin
        for (int zoom = 0; zoom < 2; zoom++) begin
          foreach (windows[index]) begin
            int unsigned map = bin_map_value(coarse, zoom, fine, windows[index]);
            int times[$];
            probe_times(map, length_code, times);
            foreach (times[point]) begin
              int expected = spec_map_bin(map, length_code, times[point]);
              int seen = pcs_model_map_bin(int'(map), length_code, times[point]);
              compared++;
              if (seen != expected) begin
                differ++;
                if (differ <= 10) begin
                  tb_error($sformatf(
                           "model maps time %0d under map 0x%08x, length code %0d, to bin %0d, the specification to %0d",
                           times[point],
                           map,
                           length_code,
                           seen,
                           expected
                           ));
                end
              end
              if (expected >= 0) begin
                int source = pcs_model_ref_source(int'(map), length_code, expected);
                compared++;
                if (source != spec_ref_source(map, length_code, expected)) begin
                  differ++;
                  if (differ <= 10) begin
                    tb_error($sformatf(
                             "model takes the reference of bin %0d under map 0x%08x, length code %0d, from %0d, the specification from %0d",
                             expected,
                             map,
                             length_code,
                             source,
                             spec_ref_source(
                                 map, length_code, expected
                             )
                             ));
                  end
                end
              end
            end
          end
        end
      end
    end
  end
endtask

// a window start half a fine word past a multiple of the fine word, so that wherever a reference
// word ends inside the fine region one fine word reads two reference words
function automatic int straddling_start(int start, int fine, int span);
  int word_ticks = 4 << fine;
  start = (start & ~(word_ticks - 1)) + word_ticks / 2;
  if (start + span > TimeTicks) begin
    start -= word_ticks;
  end
  return start;
endfunction

// host side of the peak detector: each packet's coarse peak sets the channel's next window,
// centred on it, with a random offset below the fine width when unaligned is set
bit zoom_host_on;
bit zoom_host_unaligned;
bit zoom_host_straddle;
longint zoom_host_writes;
longint zoom_host_latest;

function automatic int unsigned window_from_peak(int unsigned map, int words, int peak_bin);
  int length_code = axis.length_code(words);
  int span = map_fine_bins(map, length_code) << map_fine(map);
  int centre = (peak_bin << (map_coarse(map) + 3)) + (4 << map_coarse(map));
  int start = centre - span / 2;
  if (start + span > TimeTicks) begin
    start = TimeTicks - span;
  end
  if (start < 0) begin
    start = 0;
  end
  start &= ~((1 << map_fine(map)) - 1);
  if (zoom_host_straddle) begin
    start = straddling_start(start, map_fine(map), span);
  end
  if (zoom_host_unaligned) begin
    start |= $urandom_range((1 << map_fine(map)) - 1);
  end
  return bin_map_value(map_coarse(map), map_zoom(map), map_fine(map), start);
endfunction

task automatic zoom_host_start();
  zoom_host_on = 1'b1;
  axis.find_peaks = 1'b1;
  fork
    while (zoom_host_on) begin
      if (axis.peak_queue.size() == 0) begin
        wait_cycles(8);
      end else begin
        packet_t record = axis.peak_queue.pop_front();
        if (record.peak_bin >= 0 && map_zoom(record.map)) begin
          write_map(record.channel, window_from_peak(record.map, record.words, record.peak_bin));
          zoom_host_writes++;
          zoom_host_latest = apb.last_done;
        end
      end
    end
  join_none
endtask

task automatic zoom_host_stop();
  zoom_host_on = 1'b0;
  wait_cycles(40);
  axis.find_peaks = 1'b0;
  for (int channel = 0; channel < 16; channel++) begin
    axis.follow[channel] = 1'b0;
  end
endtask

// a target per channel around which the window starts, and a uniform background
function automatic void zoom_targets(input int channel, input int at, input int spread,
                                     input int drift, input int share = 700);
  tdc.targets[channel] = 0;
  tdc.set_target(channel, 0, at, spread, drift);
  tdc.target_share[channel] = share;
  tdc.time_limit[channel]   = TimeTicks;
endfunction

task automatic zoom_report(input string name);
  $display(
      "%s: fine-region events %0d, coarse-region events of zoomed slots %0d, mapped slots %0d, range rejects in mapped slots %0d, map changes at boundaries %0d",
      name, pcs_model_zoom_stat(ZoomFineEvents), pcs_model_zoom_stat(ZoomCoarseEvents),
      pcs_model_zoom_stat(ZoomMappedSlots), pcs_model_zoom_stat(ZoomMappedRangeRejects),
      pcs_model_zoom_stat(ZoomMapChanges));
  $display(
      "%s: fine beats checked %0d (two reference reads %0d, %0d by the maps of the packets received, none %0d), reference beats checked %0d, wrong %0d, map writes %0d, packets %0d, %0d with a fine region (longest %0d cycles)",
      name, pcs_model_zoom_stat(ZoomFineBeats), pcs_model_zoom_stat(ZoomTwoReadBeats),
      axis.two_read_beats, pcs_model_zoom_stat(ZoomNoReadBeats), pcs_model_ref_beat_stat(
      RefBeatsChecked), pcs_model_ref_beat_stat(RefBeatsWrong), zoom_map_writes, axis.packets,
      axis.zoomed_packets, axis.longest_zoomed_packet);
endtask

// floors on what a run must have exercised, so that a test cannot pass on no traffic
task automatic zoom_require(input string name, input int which, input longint least);
  string names[8] = '{
      "fine-region events",
      "coarse-region events of zoomed slots",
      "fine beats",
      "fine beats with two reference reads",
      "fine beats with no reference read",
      "mapped slots",
      "range rejects in mapped slots",
      "map changes at boundaries"
  };
  if (pcs_model_zoom_stat(which) < least) begin
    tb_error(
        $sformatf(
        "%s: %0d %s, expected at least %0d", name, pcs_model_zoom_stat(which), names[which], least
        ));
  end
endtask

// probes driven into slots with a fine region at the window's edges (W - 1, W, the last tick and
// one past it), and slots driven with zoom on and no fine region
longint zoom_edges_driven[4];
longint zoom_no_fine_driven;

function automatic void count_driven_probe(int unsigned map, int length_code, int time_value);
  int start = map_start(map);
  int span = map_fine_bins(map, length_code) << map_fine(map);
  if (span == 0) begin
    return;
  end
  zoom_edges_driven[0] += time_value == start - 1;
  zoom_edges_driven[1] += time_value == start;
  zoom_edges_driven[2] += time_value == start + span - 1;
  zoom_edges_driven[3] += time_value == start + span;
endfunction

function automatic void count_driven_slot(int unsigned map, int length_code);
  zoom_no_fine_driven += map_zoom(map) && map_fine_bins(map, length_code) == 0;
endfunction

// one line per group of cover points, counted by the model over the mapped slots whose packets it
// checked; a point without a count fails the test
task automatic zoom_cover_line(input string name, input string what, input longint counts[$],
                               input string driven = "");
  string  values = "";
  longint least = counts[0];
  foreach (counts[index]) begin
    values = {values, $sformatf(" %0d", counts[index])};
    if (counts[index] < least) begin
      least = counts[index];
    end
  end
  $display("%s cover: %s:%s%s, least %0d", name, what, values, driven, least);
  if (least == 0) begin
    tb_error($sformatf("%s: cover point not hit, %s:%s", name, what, values));
  end
endtask

task automatic zoom_cover_report(input string name);
  longint counts[$];
  counts.delete();
  for (int coarse = 0; coarse < 4; coarse++) begin
    counts.push_back(pcs_model_zoom_cover(CoverCoarse + coarse));
  end
  zoom_cover_line(name, "accepted events by coarse width k 0 to 3", counts);
  counts.delete();
  for (int fine = 0; fine < 4; fine++) begin
    counts.push_back(pcs_model_zoom_cover(CoverFine + fine));
  end
  zoom_cover_line(name, "accepted fine-region events by fine width f 0 to 3", counts);
  counts = '{pcs_model_zoom_cover(CoverZoomOff), pcs_model_zoom_cover(CoverZoomOn)};
  zoom_cover_line(name, "accepted events with zoom off and on", counts);
  counts = '{pcs_model_zoom_cover(CoverNoFine)};
  zoom_cover_line(name, "slots with zoom on and no fine region", counts, $sformatf(
                  " (%0d driven)", zoom_no_fine_driven));
  counts.delete();
  for (int edge_kind = 0; edge_kind < 4; edge_kind++) begin
    counts.push_back(pcs_model_zoom_cover(CoverEdge + edge_kind));
  end
  zoom_cover_line(name, "accepted events at W - 1, W, the last tick and one past it", counts,
                  $sformatf(
                  " (probes driven %0d %0d %0d %0d)",
                  zoom_edges_driven[0],
                  zoom_edges_driven[1],
                  zoom_edges_driven[2],
                  zoom_edges_driven[3]
                  ));
  counts = '{pcs_model_zoom_stat(ZoomTwoReadBeats)};
  zoom_cover_line(name, "fine beats with two reference reads", counts);

  // every probe the test drove is counted, with the background on top
  for (int edge_kind = 0; edge_kind < 4; edge_kind++) begin
    if (pcs_model_zoom_cover(CoverEdge + edge_kind) < zoom_edges_driven[edge_kind]) begin
      tb_error($sformatf(
               "%s: %0d accepted events at window edge %0d, %0d probes driven there",
               name,
               pcs_model_zoom_cover(
                   CoverEdge + edge_kind
               ),
               edge_kind,
               zoom_edges_driven[edge_kind]
               ));
    end
  end
  if (pcs_model_zoom_cover(CoverNoFine) < zoom_no_fine_driven) begin
    tb_error($sformatf(
             "%s: %0d slots with zoom on and no fine region checked, %0d driven",
             name,
             pcs_model_zoom_cover(
                 CoverNoFine
             ),
             zoom_no_fine_driven
             ));
  end
endtask

// the model's fine beats with two reference reads against the count from the maps of the packets
// that the peak detector received, both since the last reset
task automatic zoom_check_two_reads(input string name);
  longint seen = pcs_model_zoom_stat(ZoomTwoReadBeats);
  if (seen != axis.two_read_beats) begin
    tb_error($sformatf(
             "%s: %0d fine beats checked with two reference reads, the received packets' maps give %0d",
             name,
             seen,
             axis.two_read_beats
             ));
  end
endtask

task automatic zoom_final_checks(input string name);
  check_counters();
  check_class_counts(32'h10f);
  if (axis.beat_errors != 0 || axis.map_errors != 0) begin
    tb_error($sformatf(
             "%s: %0d beats differ from the model, %0d carry a wrong map",
             name,
             axis.beat_errors,
             axis.map_errors
             ));
  end
  if (pcs_model_ref_beat_stat(RefBeatsWrong) != 0) begin
    tb_error($sformatf(
             "%s: %0d beats with wrong reference bins", name, pcs_model_ref_beat_stat(RefBeatsWrong)
             ));
  end
  zoom_check_two_reads(name);
  zoom_report(name);
endtask

`include "../tests/test_zoom_map.svh"
`include "../tests/test_zoom_zm1.svh"
`include "../tests/test_zoom_zm2.svh"
`include "../tests/test_zoom_zm3.svh"
`include "../tests/test_zoom_exchange.svh"
`include "../tests/test_zoom_stress.svh"
`include "../tests/test_zoom_reset.svh"
`include "../tests/test_zoom_packet_time.svh"
`include "../tests/test_zoom_ref_errors.svh"

function automatic bit zoom_test_known(string name);
  return name inside {"zoom_map", "zoom_zm1", "zoom_zm2", "zoom_zm3", "zoom_exchange",
                        "zoom_stress", "zoom_reset", "zoom_packet_time", "zoom_ref_errors"};
endfunction

// one process per test, as in tb_top
task automatic run_zoom_test(string name);
  fork
    if (name == "zoom_map") test_zoom_map();
    if (name == "zoom_zm1") test_zoom_zm1();
    if (name == "zoom_zm2") test_zoom_zm2();
    if (name == "zoom_zm3") test_zoom_zm3();
    if (name == "zoom_exchange") test_zoom_exchange();
    if (name == "zoom_stress") test_zoom_stress();
    if (name == "zoom_reset") test_zoom_reset();
    if (name == "zoom_packet_time") test_zoom_packet_time();
    if (name == "zoom_ref_errors") test_zoom_ref_errors();
  join
endtask
