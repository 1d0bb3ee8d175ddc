interface pcs_role_if #(
    parameter int unsigned NumBanks = 34,
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumEngines = pcs_pkg::NumSpares
);
  import pcs_pkg::*;

  localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  // role table
  bank_role_e  [      NumBanks-1:0]                    role;
  channel_id_t [      NumBanks-1:0]                    owner;
  logic        [      NumBanks-1:0]                    draining;
  logic        [      NumBanks-1:0]                    queued;
  logic        [      NumBanks-1:0]                    cleared;
  logic        [      NumBanks-1:0]                    suspect;
  logic        [      NumBanks-1:0][ TestSeqWidth-1:0] test_seq;

  // banks held by a march engine, from the test start to the pass or the retirement
  logic        [      NumBanks-1:0]                    under_test;
  logic        [      NumBanks-1:0][EngineIdWidth-1:0] test_engine;

  // rotation state
  logic                                                armed_valid;
  bank_id_t                                            armed_bank;
  logic                                                no_spare;
  logic        [  TestSeqWidth-1:0]                    tests_done;

  // per-channel slot state
  logic        [   NumChannels-1:0]                    in_slot;
  logic        [   NumChannels-1:0]                    enable;
  hist_len_e   [   NumChannels-1:0]                    length;
  bin_map_t    [   NumChannels-1:0]                    bin_map;
  logic        [   NumChannels-1:0]                    accum_valid;
  bank_id_t    [   NumChannels-1:0]                    accum_bank;
  logic        [   NumChannels-1:0][ SlotSeqWidth-1:0] slot_seq;
  logic        [   NumChannels-1:0][             31:0] overruns;

  // power gating: banks that had a power error in service, spares woken until their wake
  // check ends, the spare chosen for the armed exchange, the pace in force and its slot measure
  logic        [      NumBanks-1:0]                    power_suspect;
  logic        [      NumBanks-1:0]                    waking;
  logic                                                chosen_valid;
  bank_id_t                                            chosen_bank;
  logic        [PaceCycleWidth-1:0]                    pace_cycles;
  logic                                                slot_measured;
  logic        [PaceCycleWidth-1:0]                    slot_cycles;
  logic        [              31:0]                    wake_fails;

  modport map(
      output role,
      output owner,
      output draining,
      output queued,
      output cleared,
      output suspect,
      output test_seq,
      output under_test,
      output test_engine,
      output armed_valid,
      output armed_bank,
      output no_spare,
      output tests_done,
      output in_slot,
      output enable,
      output length,
      output bin_map,
      output accum_valid,
      output accum_bank,
      output slot_seq,
      output overruns,
      output power_suspect,
      output waking,
      output chosen_valid,
      output chosen_bank,
      output pace_cycles,
      output slot_measured,
      output slot_cycles,
      output wake_fails
  );

  modport view(
      input role,
      input owner,
      input draining,
      input queued,
      input cleared,
      input suspect,
      input test_seq,
      input under_test,
      input test_engine,
      input armed_valid,
      input armed_bank,
      input no_spare,
      input tests_done,
      input in_slot,
      input enable,
      input length,
      input bin_map,
      input accum_valid,
      input accum_bank,
      input slot_seq,
      input overruns,
      input power_suspect,
      input waking,
      input chosen_valid,
      input chosen_bank,
      input pace_cycles,
      input slot_measured,
      input slot_cycles,
      input wake_fails
  );
endinterface
