interface pcs_repair_if;
  import pcs_pkg::*;

  // verdict on a failed test, a one-cycle pulse
  logic     verdict;
  logic     retest;
  bank_id_t bank;

  modport allocator(output verdict, output retest, output bank);

  modport map(input verdict, input retest, input bank);
endinterface
