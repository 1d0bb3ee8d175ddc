interface pcs_rowmap_if #(
    parameter int unsigned NumBanks   = 34,
    parameter int unsigned NumEngines = pcs_pkg::NumSpares
);
  import pcs_pkg::*;

  // boot test: while active the router connects each engine to its boot bank alone
  logic                                       active;
  logic       [NumEngines-1:0]                test_valid;
  bank_id_t   [NumEngines-1:0]                test_bank;

  // table write, one entry per cycle, boot only
  logic                                       wr_en;
  bank_id_t                                   wr_bank;
  logic                                       wr_spare;
  row_entry_t                                 wr_entry;

  // the table as the router holds it
  row_entry_t [  NumBanks-1:0][SpareRows-1:0] entry;

  modport boot(
      output active,
      output test_valid,
      output test_bank,
      output wr_en,
      output wr_bank,
      output wr_spare,
      output wr_entry,
      input entry
  );

  modport router(
      input active,
      input test_valid,
      input test_bank,
      input wr_en,
      input wr_bank,
      input wr_spare,
      input wr_entry,
      output entry
  );

  modport view(input entry);
endinterface
