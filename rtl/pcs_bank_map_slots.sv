module pcs_bank_map_slots
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic        [NumChannels-1:0]                   boundary_i,
    input  logic        [NumChannels-1:0]                   drained_i,
    input  logic        [NumChannels-1:0]                   next_enable_i,
    input  hist_len_e   [NumChannels-1:0]                   next_length_i,
    input  bin_map_t    [NumChannels-1:0]                   next_map_i,
    input  logic                                            done_i,
    input  bank_id_t                                        done_bank_i,
    input  logic                                            init_i,
    input  logic                                            exchange_i,
    input  channel_id_t                                     exchange_owner_i,
    input  bank_id_t                                        exchange_bank_i,
    input  bank_id_t                                        spare_bank_i,
    input  logic                                            load_i,
    input  logic        [NumChannels-1:0]                   load_live_i,
    input  bank_id_t    [NumChannels-1:0]                   load_accum_bank_i,
    input  bank_id_t    [NumChannels-1:0]                   load_readout_bank_i,
    output logic        [NumChannels-1:0]                   ctx_in_slot_o,
    output logic        [NumChannels-1:0]                   ctx_enable_o,
    output hist_len_e   [NumChannels-1:0]                   ctx_length_o,
    output bin_map_t    [NumChannels-1:0]                   ctx_map_o,
    output logic        [NumChannels-1:0]                   ctx_bank_valid_o,
    output bank_id_t    [NumChannels-1:0]                   ctx_bank_o,
    output logic        [NumChannels-1:0]                   seal_o,
    output logic        [NumChannels-1:0]                   take_o,
    output logic        [NumChannels-1:0]                   overrun_o,
    output logic        [   NumBanks-1:0]                   seal_set_o,
    output logic        [   NumBanks-1:0]                   seal_drain_set_o,
    output logic        [   NumBanks-1:0]                   take_set_o,
    output logic        [   NumBanks-1:0]                   drained_set_o,
    output logic        [NumChannels-1:0]                   live_o,
    output logic        [NumChannels-1:0]                   in_slot_o,
    output logic        [NumChannels-1:0]                   enable_o,
    output hist_len_e   [NumChannels-1:0]                   length_o,
    output bin_map_t    [NumChannels-1:0]                   map_o,
    output logic        [NumChannels-1:0][SlotSeqWidth-1:0] seq_o,
    output logic        [NumChannels-1:0][            31:0] overruns_o,
    output logic        [NumChannels-1:0]                   accum_valid_o,
    output bank_id_t    [NumChannels-1:0]                   accum_bank_o,
    output bank_id_t    [NumChannels-1:0]                   oldest_o,
    output logic        [NumChannels-1:0]                   second_valid_o,
    output bank_id_t    [NumChannels-1:0]                   second_o,
    output logic        [NumChannels-1:0]                   oldest_idle_o,
    output logic        [NumChannels-1:0]                   second_idle_o,
    output logic        [NumChannels-1:0]                   next_valid_o,
    output bank_id_t    [NumChannels-1:0]                   next_bank_o,
    output logic        [NumChannels-1:0]                   drain_wait_o,
    output logic        [NumChannels-1:0]                   drain_pending_o,
    output bank_id_t    [NumChannels-1:0]                   drain_bank_o
);

  localparam int unsigned OverrunWidth = 32;

  typedef logic [NumBanks-1:0] bank_set_t;
  typedef logic [OverrunWidth-1:0] overrun_count_t;
  typedef logic [SlotSeqWidth-1:0] slot_seq_t;

  function automatic bank_set_t bank_bit(bank_id_t bank);
    bank_set_t set;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      set[index] = (bank == bank_id_t'(index));
    end
    return set;
  endfunction

  // current slot of each channel
  logic [NumChannels-1:0] in_slot_q;
  logic [NumChannels-1:0] in_slot_d;
  logic [NumChannels-1:0] enable_q;
  logic [NumChannels-1:0] enable_d;
  hist_len_e [NumChannels-1:0] length_q;
  hist_len_e [NumChannels-1:0] length_d;
  bin_map_t [NumChannels-1:0] map_q;
  bin_map_t [NumChannels-1:0] map_d;
  slot_seq_t [NumChannels-1:0] seq_q;
  slot_seq_t [NumChannels-1:0] seq_d;
  overrun_count_t [NumChannels-1:0] overruns_q;
  overrun_count_t [NumChannels-1:0] overruns_d;

  // channels given banks at boot, the others never hold one
  logic [NumChannels-1:0] live_q;
  logic [NumChannels-1:0] live_d;

  // banks of each channel: the accumulate bank or none, and one or two readout banks, oldest first
  logic [NumChannels-1:0] accum_valid_q;
  logic [NumChannels-1:0] accum_valid_d;
  bank_id_t [NumChannels-1:0] accum_bank_q;
  bank_id_t [NumChannels-1:0] accum_bank_d;
  bank_id_t [NumChannels-1:0] oldest_q;
  bank_id_t [NumChannels-1:0] oldest_d;
  logic [NumChannels-1:0] second_valid_q;
  logic [NumChannels-1:0] second_valid_d;
  bank_id_t [NumChannels-1:0] second_q;
  bank_id_t [NumChannels-1:0] second_d;

  // the readout banks idle (drained, read out and cleared), kept from the events that change them
  // so that the next-slot bank does not wait for the role table update
  logic [NumChannels-1:0] oldest_idle_q;
  logic [NumChannels-1:0] oldest_idle_d;
  logic [NumChannels-1:0] second_idle_q;
  logic [NumChannels-1:0] second_idle_d;

  // accumulate bank of the next slot, from the state that the next cycle will see
  logic [NumChannels-1:0] next_valid_q;
  logic [NumChannels-1:0] next_valid_d;
  bank_id_t [NumChannels-1:0] next_bank_q;
  bank_id_t [NumChannels-1:0] next_bank_d;

  // drain handshake
  logic [NumChannels-1:0] drain_wait_q;
  logic [NumChannels-1:0] drain_wait_d;
  logic [NumChannels-1:0] drain_pending_q;
  logic [NumChannels-1:0] drain_pending_d;
  bank_id_t [NumChannels-1:0] drain_bank_q;
  bank_id_t [NumChannels-1:0] drain_bank_d;

  // boundary decisions
  logic [NumChannels-1:0] keep;
  logic [NumChannels-1:0] seal;
  logic [NumChannels-1:0] take;
  logic [NumChannels-1:0] overrun;
  logic [NumChannels-1:0] drained_old;
  logic [NumChannels-1:0] drained_now;

  // context of the event in the engine's input stage
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_context
    assign ctx_in_slot_o[channel] = boundary_i[channel] || in_slot_q[channel];
    assign ctx_enable_o[channel] = boundary_i[channel] ? next_enable_i[channel] : enable_q[channel];
    assign ctx_length_o[channel] = boundary_i[channel] ? next_length_i[channel] : length_q[channel];
    assign ctx_map_o[channel] = boundary_i[channel] ? next_map_i[channel] : map_q[channel];
    assign ctx_bank_valid_o[channel] = boundary_i[channel] ? next_valid_q[channel]
        : accum_valid_q[channel];
    assign ctx_bank_o[channel] = boundary_i[channel] ? next_bank_q[channel] : accum_bank_q[channel];
  end

  // boundaries: a drained in the boundary cycle itself belongs to that boundary, because the
  // previous one has had its drained within 16 cycles
  always_comb begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      keep[channel] = accum_valid_q[channel] && !enable_q[channel];
      seal[channel] = boundary_i[channel] && enable_q[channel] && accum_valid_q[channel];
      take[channel] = boundary_i[channel] && !keep[channel] && next_valid_q[channel];
      overrun[channel] = boundary_i[channel] && next_enable_i[channel] && !next_valid_q[channel]
          && live_q[channel];
      drained_old[channel] = drained_i[channel] && drain_wait_q[channel];
      drained_now[channel] = drained_i[channel] && !drain_wait_q[channel] && boundary_i[channel];
    end
  end

  always_comb begin
    seal_set_o = '0;
    seal_drain_set_o = '0;
    take_set_o = '0;
    drained_set_o = '0;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      if (seal[channel]) begin
        seal_set_o |= bank_bit(accum_bank_q[channel]);
      end
      if (seal[channel] && !drained_now[channel]) begin
        seal_drain_set_o |= bank_bit(accum_bank_q[channel]);
      end
      if (take[channel]) begin
        take_set_o |= bank_bit(oldest_q[channel]);
      end
      if (drained_old[channel] && drain_pending_q[channel]) begin
        drained_set_o |= bank_bit(drain_bank_q[channel]);
      end
    end
  end

  // channel update
  always_comb begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      in_slot_d[channel] = in_slot_q[channel];
      enable_d[channel] = enable_q[channel];
      length_d[channel] = length_q[channel];
      map_d[channel] = map_q[channel];
      seq_d[channel] = seq_q[channel];
      overruns_d[channel] = overruns_q[channel];
      accum_valid_d[channel] = accum_valid_q[channel];
      accum_bank_d[channel] = accum_bank_q[channel];
      oldest_d[channel] = oldest_q[channel];
      second_valid_d[channel] = second_valid_q[channel];
      second_d[channel] = second_q[channel];
      drain_wait_d[channel] = drain_wait_q[channel] && !drained_i[channel];
      drain_pending_d[channel] = drain_pending_q[channel] && !drained_old[channel];
      drain_bank_d[channel] = drain_bank_q[channel];
      live_d[channel] = live_q[channel];

      if (boundary_i[channel]) begin
        in_slot_d[channel] = 1'b1;
        enable_d[channel] = next_enable_i[channel];
        length_d[channel] = next_length_i[channel];
        map_d[channel] = next_map_i[channel];
        seq_d[channel] = in_slot_q[channel] ? seq_q[channel] + 1'b1 : '0;
        drain_wait_d[channel] = !drained_now[channel];
        drain_pending_d[channel] = seal[channel] && !drained_now[channel];
        drain_bank_d[channel] = accum_bank_q[channel];
        if (seal[channel] && take[channel]) begin
          accum_bank_d[channel] = oldest_q[channel];
          oldest_d[channel] = accum_bank_q[channel];
        end else if (seal[channel]) begin
          accum_valid_d[channel] = 1'b0;
          second_valid_d[channel] = 1'b1;
          second_d[channel] = accum_bank_q[channel];
        end else if (take[channel]) begin
          accum_valid_d[channel] = 1'b1;
          accum_bank_d[channel] = oldest_q[channel];
          oldest_d[channel] = second_q[channel];
          second_valid_d[channel] = 1'b0;
        end
      end else if (exchange_i && exchange_owner_i == channel_id_t'(channel)) begin
        if (accum_valid_q[channel] && accum_bank_q[channel] == exchange_bank_i) begin
          accum_bank_d[channel] = spare_bank_i;
        end
        if (oldest_q[channel] == exchange_bank_i) begin
          oldest_d[channel] = spare_bank_i;
        end
        if (second_valid_q[channel] && second_q[channel] == exchange_bank_i) begin
          second_d[channel] = spare_bank_i;
        end
      end

      if (overrun[channel] && overruns_q[channel] != '1) begin
        overruns_d[channel] = overruns_q[channel] + 1'b1;
      end

      if (load_i) begin
        live_d[channel] = load_live_i[channel];
        accum_valid_d[channel] = load_live_i[channel];
        accum_bank_d[channel] = load_accum_bank_i[channel];
        oldest_d[channel] = load_readout_bank_i[channel];
        second_valid_d[channel] = 1'b0;
        second_d[channel] = '0;
      end
    end
  end

  // idle readout banks: a readout done makes its bank idle, and so does the end of boot for the
  // banks that it assigned. A bank that is sealed is queued, so not idle, and an exchange leaves
  // the flag as it is, because it takes only an idle bank and puts an idle spare in its place.
  always_comb begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      logic oldest_idle;
      logic second_idle;
      oldest_idle = oldest_idle_q[channel] || init_i
          || (done_i && done_bank_i == oldest_q[channel]);
      second_idle = second_idle_q[channel] || (done_i && done_bank_i == second_q[channel]);
      oldest_idle_d[channel] = oldest_idle;
      second_idle_d[channel] = second_idle;
      if (boundary_i[channel] && seal[channel] && take[channel]) begin
        oldest_idle_d[channel] = 1'b0;
      end else if (boundary_i[channel] && seal[channel]) begin
        second_idle_d[channel] = 1'b0;
      end else if (boundary_i[channel] && take[channel]) begin
        oldest_idle_d[channel] = second_idle;
        second_idle_d[channel] = 1'b0;
      end
      if (load_i) begin
        oldest_idle_d[channel] = 1'b0;
        second_idle_d[channel] = 1'b0;
      end
    end
  end

  // next-slot bank: keep a disabled slot's bank, else take the oldest readout bank if idle
  always_comb begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      logic keep_next;
      keep_next = accum_valid_d[channel] && !enable_d[channel];
      next_valid_d[channel] = live_d[channel] && (keep_next || oldest_idle_d[channel]);
      next_bank_d[channel] = keep_next ? accum_bank_d[channel] : oldest_d[channel];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        accum_bank_q[channel] <= bank_id_t'(2 * channel);
        oldest_q[channel] <= bank_id_t'(2 * channel + 1);
        next_bank_q[channel] <= bank_id_t'(2 * channel);
        length_q[channel] <= Len1024;
        map_q[channel] <= BinMapReset;
      end
      live_q <= '1;
      in_slot_q <= '0;
      enable_q <= '0;
      seq_q <= '0;
      overruns_q <= '0;
      accum_valid_q <= '1;
      second_valid_q <= '0;
      second_q <= '0;
      next_valid_q <= '1;
      oldest_idle_q <= '0;
      second_idle_q <= '0;
      drain_wait_q <= '0;
      drain_pending_q <= '0;
      drain_bank_q <= '0;
    end else begin
      live_q <= live_d;
      in_slot_q <= in_slot_d;
      enable_q <= enable_d;
      length_q <= length_d;
      map_q <= map_d;
      seq_q <= seq_d;
      overruns_q <= overruns_d;
      accum_valid_q <= accum_valid_d;
      accum_bank_q <= accum_bank_d;
      oldest_q <= oldest_d;
      second_valid_q <= second_valid_d;
      second_q <= second_d;
      next_valid_q <= next_valid_d;
      next_bank_q <= next_bank_d;
      oldest_idle_q <= oldest_idle_d;
      second_idle_q <= second_idle_d;
      drain_wait_q <= drain_wait_d;
      drain_pending_q <= drain_pending_d;
      drain_bank_q <= drain_bank_d;
    end
  end

  assign seal_o = seal;
  assign take_o = take;
  assign overrun_o = overrun;
  assign live_o = live_q;
  assign in_slot_o = in_slot_q;
  assign enable_o = enable_q;
  assign length_o = length_q;
  assign map_o = map_q;
  assign seq_o = seq_q;
  assign overruns_o = overruns_q;
  assign accum_valid_o = accum_valid_q;
  assign accum_bank_o = accum_bank_q;
  assign oldest_o = oldest_q;
  assign second_valid_o = second_valid_q;
  assign second_o = second_q;
  assign oldest_idle_o = oldest_idle_q;
  assign second_idle_o = second_idle_q;
  assign next_valid_o = next_valid_q;
  assign next_bank_o = next_bank_q;
  assign drain_wait_o = drain_wait_q;
  assign drain_pending_o = drain_pending_q;
  assign drain_bank_o = drain_bank_q;

endmodule
