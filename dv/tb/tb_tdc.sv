module tb_tdc #(
    parameter int NumChannels = 4
) (
    input  logic                      clk,
    output logic [   NumChannels-1:0] evt_valid,
    output logic [NumChannels*12-1:0] evt_bin,
    output logic [   NumChannels-1:0] slot_start
);
  import tb_pkg::*;

  localparam int MinSlotSpacing = 64;

  typedef struct {
    longint at;
    int channel;
    int bin;
    bit slot;
  } directed_t;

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

  initial begin
    evt_valid = '0;
    evt_bin = '0;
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

  function automatic void schedule_event(longint at, int channel, int bin);
    directed_t item;
    if (at <= cycle) begin
      tb_error($sformatf("event scheduled for cycle %0d at cycle %0d", at, cycle));
    end
    item.at = at;
    item.channel = channel;
    item.bin = bin;
    item.slot = 1'b0;
    directed.push_back(item);
  endfunction

  function automatic void schedule_slot(longint at, int channel);
    directed_t item;
    if (at <= cycle) begin
      tb_error($sformatf("slot start scheduled for cycle %0d at cycle %0d", at, cycle));
    end
    item.at = at;
    item.channel = channel;
    item.bin = 0;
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
    logic [NumChannels-1:0] starts;
    valid   = '0;
    bin_bus = '0;
    starts  = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      int bin;
      bit fire;
      bin  = 0;
      fire = 1'b0;

      if (next_slot[channel] >= 0 && cycle >= next_slot[channel] &&
          cycle - last_slot[channel] >= MinSlotSpacing) begin
        starts[channel] = 1'b1;
        next_slot[channel] = cycle + slot_length[channel] +
            (slot_jitter[channel] > 0 ? $urandom_range(slot_jitter[channel]) : 0);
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
        default: ;
      endcase

      // same-word bursts at full rate just before a boundary
      if (mode[channel] != ModeOff && drain_window[channel] > 0 && next_slot[channel] > cycle &&
          next_slot[channel] - cycle <= drain_window[channel]) begin
        if (next_slot[channel] - cycle == drain_window[channel]) begin
          drain_word[channel] = pick_word(channel);
        end
        fire = 1'b1;
        bin  = word_bin(channel, drain_word[channel]);
        drain_events[channel]++;
      end

      valid[channel] = fire;
      bin_bus[channel*12+:12] = 12'(bin);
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
    slot_start = starts;
  end

endmodule
