interface pcs_slot_if;
  import pcs_pkg::*;

  // engine to bank map
  logic      boundary;
  logic      drained;

  // bank map to engine, the context of the event in the engine's input stage
  logic      in_slot;
  logic      enable;
  hist_len_e length;
  bin_map_t  bin_map;
  logic      bank_valid;
  bank_id_t  bank;

  modport engine(
      output boundary,
      output drained,
      input in_slot,
      input enable,
      input length,
      input bin_map,
      input bank_valid,
      input bank
  );

  modport map(
      input boundary,
      input drained,
      output in_slot,
      output enable,
      output length,
      output bin_map,
      output bank_valid,
      output bank
  );
endinterface
