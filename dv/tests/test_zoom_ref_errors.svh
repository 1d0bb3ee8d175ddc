// reads of one reference word by the beats of a packet, from the specification's reference rule
function automatic int reads_of_ref_word(int unsigned map, int length_code, int channel, int addr);
  int reads = 0;
  for (int word = 0; word < (256 << length_code); word++) begin
    bit reads_it = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      int source = spec_ref_source(map, length_code, 4 * word + lane);
      if (source >= 0 && 1024 * channel + (source >> 2) == addr) begin
        reads_it = 1'b1;
      end
    end
    reads += reads_it;
  end
  return reads;
endfunction

function automatic int two_read_beats_of(int unsigned map, int length_code, int channel, int addr);
  int beats = 0;
  for (int word = map_coarse_bins(map) / 4; word < (256 << length_code); word++) begin
    int first = spec_ref_source(map, length_code, 4 * word);
    int last = spec_ref_source(map, length_code, 4 * word + 3);
    if (first >= 0 && last >= 0 && first >> 2 != last >> 2 &&
        (1024 * channel + (first >> 2) == addr || 1024 * channel + (last >> 2) == addr)) begin
      beats++;
    end
  end
  return beats;
endfunction

task automatic read_ref_counts(output int unsigned corrected, output int unsigned uncorrectable);
  rd(err_count_reg(hdr("PCS_CLASS_REF_CE")), corrected);
  rd(err_count_reg(hdr("PCS_CLASS_REF_UE")), uncorrectable);
endtask

// one slot of channel 0 with a flip in a reference word that its fine beats read; the slot ends
// at the next boundary and its packet is judged once it has been read
task automatic zoom_ref_error_slot(input string what, input int unsigned map, input int length_code,
                                   input int addr, input longint mask, input bit expect_invalid,
                                   inout longint boundary);
  int reads = reads_of_ref_word(map, length_code, 0, addr);
  int straddling = two_read_beats_of(map, length_code, 0, addr);
  int seq;
  int unsigned corrected_before;
  int unsigned uncorrectable_before;
  int unsigned corrected_after;
  int unsigned uncorrectable_after;
  longint model_corrected;
  longint model_uncorrectable;
  int expected_corrected = $countones(mask) == 1 ? reads : 0;
  int expected_uncorrectable = $countones(mask) == 1 ? 0 : reads;
  longint corrected_reports;
  longint uncorrectable_reports;
  int popped;
  int watch;
  longint latency;
  longint read_at;
  bit found = 1'b0;

  wait_until(boundary + 8);
  read_ref_counts(corrected_before, uncorrectable_before);
  model_corrected = pcs_model_class_count(hdr("PCS_CLASS_REF_CE"));
  model_uncorrectable = pcs_model_class_count(hdr("PCS_CLASS_REF_UE"));
  seq = pcs_model_open_seq(0);
  pcs_sram_fault_pkg::sram_flip(MemRef, addr, pcs_sram_fault_pkg::sram_word_t'(mask));
  void'(pcs_model_ref_flip(addr, mask, cycle));
  watch = watch_word(MemRef, addr, cycle);

  // end the slot, then wait for its packet and the clear behind it
  wait_until(boundary + 5000);
  boundary = cycle + 10;
  tdc.schedule_slot(boundary, 0);
  for (int count = 0; count < 200 && !found; count++) begin
    wait_cycles(50);
    foreach (axis.packets_seen[index]) begin
      found |= axis.packets_seen[index].channel == 0 && axis.packets_seen[index].seq == seq;
    end
  end
  if (!found) begin
    tb_error($sformatf("%s: the packet of channel 0 sequence %0d did not arrive", what, seq));
    return;
  end
  wait_cycles(20);
  read_at = watch_result(watch);
  if (expect_invalid) begin
    measure_alarm(read_at + 1, "uncorrectable reference word under fine beats", 16, latency);
  end

  // one report per read of the word, each in the fifo
  read_ref_counts(corrected_after, uncorrectable_after);
  corrected_reports = pcs_model_class_count(hdr("PCS_CLASS_REF_CE")) - model_corrected;
  uncorrectable_reports = pcs_model_class_count(hdr("PCS_CLASS_REF_UE")) - model_uncorrectable;
  $display(
      "zoom_ref_errors: %s in reference word %0d, read by %0d beats of the packet (%0d with two reads): ERR_COUNT ref_ce +%0d, ref_ue +%0d, model +%0d and +%0d",
      what, addr, reads, straddling, corrected_after - corrected_before,
      uncorrectable_after - uncorrectable_before, corrected_reports, uncorrectable_reports);
  if (reads < 3 || straddling < 1) begin
    tb_error($sformatf(
             "%s: reference word %0d is read by %0d beats, %0d of them with two reads",
             what,
             addr,
             reads,
             straddling
             ));
  end
  if (corrected_after - corrected_before != expected_corrected ||
      uncorrectable_after - uncorrectable_before != expected_uncorrectable) begin
    tb_error($sformatf(
             "%s: ERR_COUNT ref_ce +%0d and ref_ue +%0d, expected +%0d and +%0d",
             what,
             corrected_after - corrected_before,
             uncorrectable_after - uncorrectable_before,
             expected_corrected,
             expected_uncorrectable
             ));
  end
  if (corrected_reports != expected_corrected || uncorrectable_reports != expected_uncorrectable)
      begin
    tb_error($sformatf(
             "%s: the model expects %0d ref_ce and %0d ref_ue reports, %0d reads",
             what,
             corrected_reports,
             uncorrectable_reports,
             reads
             ));
  end
  check_class_counts(32'h0f);
  drain_fifo(popped);
  if (popped != reads) begin
    tb_error($sformatf("%s: %0d fifo entries, %0d expected", what, popped, reads));
  end

  // the flag of the last beat, as the peak detector saw it
  foreach (axis.packets_seen[index]) begin
    packet_t record = axis.packets_seen[index];
    if (record.channel == 0 && record.seq == seq) begin
      $display("zoom_ref_errors: %s: packet %0d of %0d beats, invalid-point flag %0d", what, seq,
               record.words, record.invalid);
      if (record.invalid != expect_invalid || record.map != map_stored(map)) begin
        tb_error($sformatf(
                 "%s: packet %0d has invalid-point flag %0d and map 0x%08x",
                 what,
                 seq,
                 record.invalid,
                 record.map
                 ));
      end
    end
  end

  // the word written back clean over APB for the next slot
  ref_write(addr, pcs_model_decode_data(pcs_model_ref_word(addr), addr));
  clear_alarms();
endtask

task automatic test_zoom_ref_errors();
  int length_code = hdr("PCS_LENGTH_4096");
  // k of 1 and f of 0: 64 fine bins per reference word, and a window start two ticks past a
  // lane edge, so that the beats at both ends of each word read two words
  int window = 9410;
  int unsigned map = bin_map_value(1, 1'b1, 0, window);
  int corrected_word = 150;
  int uncorrectable_word = 171;
  longint boundary;
  longint one_bit;
  longint two_bits;

  init_roles();
  reset_and_init();
  fill_ref_store();
  configure_channels('1, length_code);
  write_map(0, map);
  write_map(2, bin_map_value(2, 1'b1, 3, 20000));

  // channel 0 on directed boundaries with events around the window, the others periodic
  zoom_targets(0, window + 1024, 900, 0, 800);
  tdc.set_mode(0, ModeTarget, 300);
  zoom_targets(2, 20500, 400, 0, 600);
  tdc.set_mode(2, ModeTarget, 200);
  for (int channel = 1; channel < NumChannels; channel += 2) begin
    tdc.bin_limit[channel] = 4096;
    tdc.set_mode(channel, ModeUniform, 200);
  end
  axis.always_ready();
  axis.keep_packets = 1'b1;
  begin_slots(cycle + 20, 6000, 1'b0, 300);
  tdc.next_slot[0] = -1;
  boundary = cycle + 40;
  tdc.schedule_slot(boundary, 0);

  one_bit  = longint'(1) << $urandom_range(54);
  two_bits = two_bit_mask();
  clear_alarms();
  zoom_ref_error_slot("one flipped bit", map, length_code, corrected_word, one_bit, 1'b0, boundary);
  zoom_ref_error_slot("two flipped bits", map, length_code, uncorrectable_word, two_bits, 1'b1,
                      boundary);

  flush();
  zoom_final_checks("zoom_ref_errors");
  zoom_require("zoom_ref_errors", ZoomTwoReadBeats, 2);
endtask
