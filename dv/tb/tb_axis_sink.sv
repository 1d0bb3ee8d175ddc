module tb_axis_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         tvalid,
    output logic         tready,
    input  logic [127:0] tdata,
    input  logic         tlast,
    input  logic [  3:0] tid,
    input  logic [ 36:0] tuser
);
  import tb_pkg::*;

  localparam int UserMapShift = 17;

  // ready pattern: percent of random cycles high, plus forced windows and long random stalls
  int ready_percent = 100;
  longint low_until;
  longint high_until;
  int stall_per_mille;
  int stall_max = 2000;
  longint stall_until;

  longint beats;
  longint packets;
  longint last_beat_cycle;
  longint last_packet_cycle;
  longint stall_cycles;
  longint gap;
  longint max_gap;
  // cycles in a row inside a packet with tready high and no beat
  longint ready_run;
  longint max_ready_run;
  longint beat_errors;
  longint packet_start_cycle;
  int packet_start_tid;
  longint packet_starts;
  bit in_packet;
  bit hold;
  logic [127:0] held_data;
  logic held_last;
  logic [3:0] held_id;
  logic [36:0] held_user;
  int reset_run;

  // peak detector: packets of the last run, and per channel whether the host follows its peak
  bit keep_packets;
  bit find_peaks;
  packet_t packets_seen[$];
  packet_t peak_queue[$];
  bit follow[16];
  int unsigned packet_map;
  int packet_words;
  int coarse_total[4096];
  longint map_errors;
  longint zoomed_packets;
  longint longest_zoomed_packet;
  // fine beats of the packets received since the last reset whose bins take their references from
  // two words, by the specification's reference rule
  longint two_read_beats;

  initial begin
    tready = 1'b0;
  end

  always @(negedge clk) begin
    if (cycle < low_until) begin
      tready = 1'b0;
    end else if (cycle < high_until) begin
      tready = 1'b1;
    end else if (cycle < stall_until) begin
      tready = 1'b0;
    end else if (stall_per_mille > 0 && $urandom_range(999) < stall_per_mille) begin
      stall_until = cycle + $urandom_range(stall_max, 1);
      tready = 1'b0;
    end else begin
      tready = $urandom_range(99) < ready_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_run++;
      if (reset_run > 1 && tvalid !== 1'b0) begin
        tb_error("m_axis_tvalid high in reset");
      end
      hold = 1'b0;
      in_packet = 1'b0;
      gap = 0;
      ready_run = 0;
      two_read_beats = 0;
    end else begin
      reset_run = 0;
      if ($isunknown(tvalid)) begin
        tb_error("m_axis_tvalid unknown");
      end
      if (hold) begin
        if (tvalid !== 1'b1) begin
          tb_error("m_axis_tvalid dropped before the handshake");
        end else if (tdata !== held_data || tlast !== held_last || tid !== held_id ||
                     tuser !== held_user) begin
          tb_error("AXI4-Stream payload changed while tvalid waited for tready");
        end
      end
      if (tvalid === 1'b1 && $isunknown({tdata, tlast, tid, tuser})) begin
        tb_error("AXI4-Stream payload has unknown bits while tvalid is high");
      end
      if (tvalid === 1'b1 && tready) begin
        beats++;
        take_map(tuser, tdata);
        if (pcs_model_beat(
                int'(tid),
                longint'(tuser),
                int'(tlast),
                int'(tdata[31:0]),
                int'(tdata[63:32]),
                int'(tdata[95:64]),
                int'(tdata[127:96]),
                cycle
            ) != 0) begin
          beat_errors++;
        end
        last_beat_cycle = cycle;
        if (!in_packet) begin
          packet_start_cycle = cycle;
          packet_start_tid   = int'(tid);
          packet_starts++;
        end
        if (in_packet && gap > max_gap) begin
          max_gap = gap;
        end
        gap = 0;
        in_packet = !tlast;
        if (tlast) begin
          packets++;
          last_packet_cycle = cycle;
          end_packet(int'(tid), int'(tuser[15:0]), tuser[16]);
        end
      end else if (in_packet && tready && tvalid !== 1'b1) begin
        gap++;
      end
      if (tvalid === 1'b1 && !tready) begin
        stall_cycles++;
      end
      if (in_packet && tready && tvalid !== 1'b1) begin
        ready_run++;
        if (ready_run > max_ready_run) begin
          max_ready_run = ready_run;
        end
      end else begin
        ready_run = 0;
      end
      hold = tvalid === 1'b1 && !tready;
      held_data = tdata;
      held_last = tlast;
      held_id = tid;
      held_user = tuser;
    end
  end

  // the map of every beat: the same on every beat of a packet, W's low f bits zero
  function automatic void take_map(logic [36:0] user, logic [127:0] data);
    int unsigned map = 32'(user[36:UserMapShift]);
    int unsigned reg_form = bin_map_value(int'(map[1:0]), map[2], int'(map[4:3]), int'(map[19:5]));
    int word = int'(data[109:100]);
    if (!in_packet) begin
      packet_map   = reg_form;
      packet_words = 0;
      if (find_peaks) begin
        coarse_total = '{default: 0};
      end
    end else if (reg_form != packet_map) begin
      map_errors++;
      tb_error($sformatf(
               "bin map 0x%08x on a beat of a packet that began with 0x%08x", reg_form, packet_map
               ));
    end
    if (map_start(reg_form) != int'(map[19:5])) begin
      map_errors++;
      tb_error($sformatf(
               "m_axis_tuser window 0x%04x has its low %0d bits set", map[19:5], map_fine(reg_form)
               ));
    end
    packet_words++;
    if (find_peaks) begin
      for (int lane = 0; lane < 4; lane++) begin
        int bin = 4 * word + lane;
        int count = int'(data[12*lane+:12]);
        int start;
        // both length codes of a fine region give the same start for a bin below the length
        start = spec_bin_start(reg_form, 2, bin);
        if (start < TimeTicks) begin
          coarse_total[start>>(map_coarse(reg_form)+3)] += count;
        end
      end
    end
  endfunction

  function automatic int length_code(int words);
    return words >= 1024 ? 2 : words >= 512 ? 1 : 0;
  endfunction

  function automatic int two_read_words(int unsigned map, int words);
    int count = 0;
    for (int word = map_coarse_bins(map) / 4; word < words; word++) begin
      int reads = 0;
      int last = -1;
      for (int lane = 0; lane < 4; lane++) begin
        int source = spec_ref_source(map, length_code(words), 4 * word + lane);
        if (source >= 0 && source >> 2 != last) begin
          reads++;
          last = source >> 2;
        end
      end
      count += reads == 2;
    end
    return count;
  endfunction

  function automatic void end_packet(int channel, int seq, bit invalid);
    packet_t record;
    record.channel = channel;
    record.seq = seq;
    record.map = packet_map;
    record.words = packet_words;
    record.invalid = invalid;
    record.first_beat = packet_start_cycle;
    record.last_beat = cycle;
    record.peak_bin = -1;
    record.peak_count = 0;
    if (map_zoom(packet_map) && map_fine_bins(packet_map, length_code(packet_words)) > 0) begin
      zoomed_packets++;
      two_read_beats += two_read_words(packet_map, packet_words);
      if (cycle - packet_start_cycle + 1 > longest_zoomed_packet) begin
        longest_zoomed_packet = cycle - packet_start_cycle + 1;
      end
    end
    if (find_peaks) begin
      for (int bin = 0; bin < map_coarse_bins(packet_map); bin++) begin
        if (coarse_total[bin] > record.peak_count) begin
          record.peak_count = coarse_total[bin];
          record.peak_bin   = bin;
        end
      end
      if (channel < 16 && follow[channel]) begin
        peak_queue.push_back(record);
      end
    end
    if (keep_packets) begin
      packets_seen.push_back(record);
    end
  endfunction

  function automatic void always_ready();
    ready_percent = 100;
    stall_per_mille = 0;
    low_until = 0;
    high_until = 0;
    stall_until = 0;
  endfunction

  function automatic void hold_low(longint cycles);
    low_until = cycle + cycles;
  endfunction

endmodule
