interface pcs_bank_if #(
    parameter int unsigned AddrWidth = pcs_pkg::BankAddrWidth,
    parameter int unsigned DataWidth = pcs_pkg::WordWidth
);
  import pcs_pkg::*;

  // request, driven from engine flops
  // a march engine's port is PhysAddrWidth wide and reaches the spare rows through rows 32 and 33
  logic                     rd_en;
  bank_id_t                 rd_bank;
  logic     [AddrWidth-1:0] rd_addr;
  logic                     wr_en;
  bank_id_t                 wr_bank;
  logic     [AddrWidth-1:0] wr_addr;
  logic     [DataWidth-1:0] wr_data;

  // read return, BankReadLatency cycles after rd_en at a bank, in request order at a wrapper
  logic                     rd_valid;
  logic     [DataWidth-1:0] rd_data;

  modport engine(
      output rd_en,
      output rd_bank,
      output rd_addr,
      output wr_en,
      output wr_bank,
      output wr_addr,
      output wr_data,
      input rd_valid,
      input rd_data
  );

  modport router(
      input rd_en,
      input rd_bank,
      input rd_addr,
      input wr_en,
      input wr_bank,
      input wr_addr,
      input wr_data,
      output rd_valid,
      output rd_data
  );

  modport monitor(
      input rd_en,
      input rd_bank,
      input rd_addr,
      input wr_en,
      input wr_bank,
      input wr_addr,
      input wr_data,
      input rd_valid,
      input rd_data
  );
endinterface
