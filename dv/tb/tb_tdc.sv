module tb_tdc #(
    parameter int NumChannels = 4
) (
    input  logic                      clk,
    output logic [   NumChannels-1:0] evt_valid,
    output logic [NumChannels*12-1:0] evt_bin,
    output logic [ NumChannels*3-1:0] evt_fine,
    output logic [   NumChannels-1:0] slot_start
);
  import tb_pkg::*;

  localparam int MinSlotSpacing = 64;

  typedef struct {
    longint at;
    int channel;
    int bin;
    int fine;
    bit slot;
  } directed_t;

  localparam int MaxTargets = 4;

  // per-channel event shape
  int mode[NumChannels];
  int rate[NumChannels];
  int bin_limit[NumChannels];
  int burst_min[NumChannels];
  int burst_max[NumChannels];
  int peak_word[NumChannels];
  int peak_spread[NumChannels];
  int avoid_word[NumChannels];
  int drain_window[NumChannels];

  // full 15-bit times of the target mode: targets of a set spread over a uniform background
  // below time_limit; share is the per mille of events drawn from a target, drift moves every
  // target at each slot start
  int targets[NumChannels];
  int target_time[NumChannels][MaxTargets];
  int target_spread[NumChannels][MaxTargets];
  int target_drift[NumChannels][MaxTargets];
  int target_share[NumChannels];
  int time_limit[NumChannels];
  // fine bits of the other modes: random, or a fixed value when fixed_fine is 0 to 7
  int fixed_fine[NumChannels];

  // per-channel slot schedule; next_slot below zero stops slot starts
  longint next_slot[NumChannels];
  int slot_length[NumChannels];
  int slot_jitter[NumChannels];
  longint last_slot[NumChannels];
  longint slots[NumChannels];
  longint events[NumChannels];
  longint drain_events[NumChannels];

  directed_t directed[$];

  int burst_left[NumChannels];
  int burst_word[NumChannels];
  int drain_word[NumChannels];
  int burst_time[NumChannels];
  int drain_time[NumChannels];

  initial begin
    evt_valid = '0;
    evt_bin = '0;
    evt_fine = '0;
    slot_start = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      mode[channel] = ModeOff;
      rate[channel] = 500;
      bin_limit[channel] = 1024;
      burst_min[channel] = 2;
      burst_max[channel] = 10;
      peak_word[channel] = -1;
      peak_spread[channel] = 4;
      avoid_word[channel] = -1;
      drain_window[channel] = 0;
      next_slot[channel] = -1;
      slot_length[channel] = 4000;
      slot_jitter[channel] = 0;
      last_slot[channel] = -1000;
      targets[channel] = 0;
      target_share[channel] = 800;
      time_limit[channel] = TimeTicks;
      fixed_fine[channel] = -1;
    end
  end

  function automatic int pick_word(int channel);
    int words = (bin_limit[channel] + 3) / 4;
    int word;
    if (peak_word[channel] >= 0) begin
      word = peak_word[channel] + $urandom_range(2 * peak_spread[channel]) - peak_spread[channel];
    end else begin
      word = $urandom_range(words - 1);
    end
    if (word < 0) begin
      word = 0;
    end
    if (word >= words) begin
      word = words - 1;
    end
    if (word == avoid_word[channel]) begin
      word = (word + 1) % words;
    end
    return word;
  endfunction

  function automatic int word_bin(int channel, int word);
    int bin = word * 4 + $urandom_range(3);
    return bin >= bin_limit[channel] && bin_limit[channel] > 0 ? bin_limit[channel] - 1 : bin;
  endfunction

  function automatic int random_bin(int channel);
    int bin = $urandom_range(bin_limit[channel] - 1);
    if (bin / 4 == avoid_word[channel]) begin
      bin = (bin + 4) % bin_limit[channel];
    end
    return bin;
  endfunction

  function automatic int next_fine(int channel);
    return fixed_fine[channel] >= 0 ? fixed_fine[channel] : $urandom_range(7);
  endfunction

  function automatic int clamp_time(int value);
    return value < 0 ? 0 : value >= TimeTicks ? TimeTicks - 1 : value;
  endfunction

  function automatic int pick_time(int channel);
    if (targets[channel] > 0 && $urandom_range(999) < target_share[channel]) begin
      int index = $urandom_range(targets[channel] - 1);
      int spread = target_spread[channel][index];
      return clamp_time(target_time[channel][index] + $urandom_range(2 * spread) - spread);
    end
    return $urandom_range(time_limit[channel] - 1);
  endfunction

  function automatic void set_target(int channel, int index, int at, int spread, int drift = 0);
    target_time[channel][index]   = at;
    target_spread[channel][index] = spread;
    target_drift[channel][index]  = drift;
    if (targets[channel] <= index) begin
      targets[channel] = index + 1;
    end
  endfunction

  function automatic void move_targets(int channel);
    for (int index = 0; index < targets[channel]; index++) begin
      int moved = target_time[channel][index] + target_drift[channel][index];
      // a drifting target turns back at either end of the range
      if (moved < 0 || moved >= TimeTicks) begin
        target_drift[channel][index] = -target_drift[channel][index];
        moved = clamp_time(moved);
      end
      target_time[channel][index] = moved;
    end
  endfunction

  // fine of -1 draws the fine bits as for the channel's mode
  function automatic void schedule_event(longint at, int channel, int bin, int fine = -1);
    directed_t item;
    if (at <= cycle) begin
      tb_error($sformatf("event scheduled for cycle %0d at cycle %0d", at, cycle));
    end
    item.at = at;
    item.channel = channel;
    item.bin = bin;
    item.fine = fine;
    item.slot = 1'b0;
    directed.push_back(item);
  endfunction

  function automatic void schedule_time(longint at, int channel, int time_value);
    schedule_event(at, channel, time_value >> 3, time_value & 7);
  endfunction

  function automatic void schedule_slot(longint at, int channel);
    directed_t item;
    if (at <= cycle) begin
      tb_error($sformatf("slot start scheduled for cycle %0d at cycle %0d", at, cycle));
    end
    item.at = at;
    item.channel = channel;
    item.bin = 0;
    item.fine = 0;
    item.slot = 1'b1;
    directed.push_back(item);
  endfunction

  function automatic void set_mode(int channel, int new_mode, int new_rate = 500);
    mode[channel] = new_mode;
    rate[channel] = new_rate;
    burst_left[channel] = 0;
  endfunction

  function automatic void all_off();
    for (int channel = 0; channel < NumChannels; channel++) begin
      mode[channel] = ModeOff;
      drain_window[channel] = 0;
      burst_left[channel] = 0;
    end
  endfunction

  function automatic void stop_slots();
    for (int channel = 0; channel < NumChannels; channel++) begin
      next_slot[channel] = -1;
    end
  endfunction

  // periodic slots from first on; phase zero aligns every channel
  function automatic void start_slots(int channel, longint first, int length, int jitter = 0);
    next_slot[channel]   = first;
    slot_length[channel] = length;
    slot_jitter[channel] = jitter;
  endfunction

  // drive the inputs of cycle tb_pkg::cycle at the falling edge inside it
  always @(negedge clk) begin
    logic [NumChannels-1:0] valid;
    logic [NumChannels*12-1:0] bin_bus;
    logic [NumChannels*3-1:0] fine_bus;
    logic [NumChannels-1:0] starts;
    valid    = '0;
    bin_bus  = '0;
    fine_bus = '0;
    starts   = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      int bin;
      int fine;
      bit fire;
      bin  = 0;
      fine = next_fine(channel);
      fire = 1'b0;

      if (next_slot[channel] >= 0 && cycle >= next_slot[channel] &&
          cycle - last_slot[channel] >= MinSlotSpacing) begin
        starts[channel] = 1'b1;
        next_slot[channel] = cycle + slot_length[channel] +
            (slot_jitter[channel] > 0 ? $urandom_range(slot_jitter[channel]) : 0);
        move_targets(channel);
      end

      case (mode[channel])
        ModeUniform: begin
          if ($urandom_range(999) < rate[channel]) begin
            fire = 1'b1;
            bin  = random_bin(channel);
          end
        end
        ModeBurst, ModeFullBurst: begin
          if (burst_left[channel] > 0) begin
            fire = 1'b1;
            burst_left[channel]--;
          end else if (mode[channel] == ModeFullBurst || $urandom_range(999) < rate[channel]) begin
            fire = 1'b1;
            burst_word[channel] = pick_word(channel);
            burst_left[channel] = $urandom_range(burst_max[channel], burst_min[channel]) - 1;
          end
          bin = word_bin(channel, burst_word[channel]);
        end
        ModeFull: begin
          fire = 1'b1;
          bin  = random_bin(channel);
        end
        // rate 1000 fires every cycle; a burst repeats one time, so it hits one word
        ModeTarget: begin
          int time_value;
          if (burst_left[channel] > 0) begin
            fire = 1'b1;
            burst_left[channel]--;
          end else if ($urandom_range(999) < rate[channel]) begin
            fire = 1'b1;
            burst_time[channel] = pick_time(channel);
            burst_left[channel] = $urandom_range(burst_max[channel], burst_min[channel]) - 1;
          end
          time_value = burst_time[channel];
          bin = time_value >> 3;
          fine = time_value & 7;
        end
        default: ;
      endcase

      // same-word bursts at full rate just before a boundary
      if (mode[channel] != ModeOff && drain_window[channel] > 0 && next_slot[channel] > cycle &&
          next_slot[channel] - cycle <= drain_window[channel]) begin
        if (next_slot[channel] - cycle == drain_window[channel]) begin
          drain_word[channel] = pick_word(channel);
          drain_time[channel] = pick_time(channel);
        end
        fire = 1'b1;
        if (mode[channel] == ModeTarget) begin
          bin  = drain_time[channel] >> 3;
          fine = drain_time[channel] & 7;
        end else begin
          bin = word_bin(channel, drain_word[channel]);
        end
        drain_events[channel]++;
      end

      valid[channel] = fire;
      bin_bus[channel*12+:12] = 12'(bin);
      fine_bus[channel*3+:3] = 3'(fine);
    end

    // directed items take over their channel in their cycle
    for (int index = directed.size() - 1; index >= 0; index--) begin
      if (directed[index].at == cycle) begin
        if (directed[index].slot) begin
          if (cycle - last_slot[directed[index].channel] < MinSlotSpacing) begin
            tb_error($sformatf(
                     "directed slot start on channel %0d only %0d cycles after the last",
                     directed[index].channel,
                     cycle - last_slot[directed[index].channel]
                     ));
          end
          starts[directed[index].channel] = 1'b1;
        end else begin
          valid[directed[index].channel] = 1'b1;
          bin_bus[directed[index].channel*12+:12] = 12'(directed[index].bin);
          fine_bus[directed[index].channel*3+:3] = 3'(directed[index].fine >= 0 ?
              directed[index].fine : next_fine(directed[index].channel));
        end
        directed.delete(index);
      end else if (directed[index].at < cycle) begin
        directed.delete(index);
      end
    end

    for (int channel = 0; channel < NumChannels; channel++) begin
      if (starts[channel]) begin
        last_slot[channel] = cycle;
        slots[channel]++;
      end
      if (valid[channel]) begin
        events[channel]++;
      end
    end
    evt_valid = valid;
    evt_bin = bin_bus;
    evt_fine = fine_bus;
    slot_start = starts;
  end

endmodule
