interface pcs_test_if #(
    parameter int unsigned AddrWidth = pcs_pkg::BankAddrWidth
);
  import pcs_pkg::*;

  // bank map to march engine
  logic                                         start;
  bank_id_t                                     bank;
  // boot test: reset-value program without its pauses; spare_rows adds rows 32 and 33
  logic                                         boot;
  logic                                         spare_rows;
  // with spare_rows, spare test rows left out because their spare row is in use
  logic     [     SpareRows-1:0]                skip_rows;
  // wake check: one read pass of the logical words against the cleared word, no program
  logic                                         wake;

  // march engine result, done is a one-cycle pulse
  logic                                         busy;
  logic                                         done;
  logic                                         pass;
  logic     [FailCountWidth-1:0]                fail_count;
  logic                                         fail_overflow;
  logic     [      MaxFails-1:0][AddrWidth-1:0] fail_word;
  row_set_t                                     fail_rows;

  modport map(
      output start,
      output bank,
      output boot,
      output spare_rows,
      output skip_rows,
      output wake,
      input busy,
      input done,
      input pass,
      input fail_count,
      input fail_overflow,
      input fail_word,
      input fail_rows
  );

  modport march(
      input start,
      input bank,
      input boot,
      input spare_rows,
      input skip_rows,
      input wake,
      output busy,
      output done,
      output pass,
      output fail_count,
      output fail_overflow,
      output fail_word,
      output fail_rows
  );

  // the fail log stays in place until the engine's next test starts
  modport allocator(input fail_count, input fail_overflow, input fail_word);
endinterface
