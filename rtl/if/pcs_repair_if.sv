interface pcs_repair_if #(
    parameter int unsigned NumEngines = pcs_pkg::NumSpares
);
  import pcs_pkg::*;

  localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  // failed test handed to the allocator, a one-cycle pulse, one at a time
  logic                         take;
  logic     [EngineIdWidth-1:0] take_engine;
  bank_id_t                     take_bank;
  logic                         take_retest;

  // retired bank whose entries are freed, a one-cycle pulse, for retirements the allocator did not
  // decide
  logic                         free;
  bank_id_t                     free_bank;

  // verdict on the failed test taken last, a one-cycle pulse
  logic                         verdict;
  logic                         retest;
  bank_id_t                     bank;

  modport allocator(
      input take,
      input take_engine,
      input take_bank,
      input take_retest,
      input free,
      input free_bank,
      output verdict,
      output retest,
      output bank
  );

  modport map(
      output take,
      output take_engine,
      output take_bank,
      output take_retest,
      output free,
      output free_bank,
      input verdict,
      input retest,
      input bank
  );
endinterface
