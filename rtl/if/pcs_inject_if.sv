interface pcs_inject_if;
  import pcs_pkg::*;

  // bank word injection
  logic       bank_wr_arm;
  logic       bank_rd_arm;
  bank_id_t   bank_sel;
  bank_addr_t bank_addr;
  word_t      bank_mask;
  logic       bank_wr_fired;
  logic       bank_rd_fired;

  // reference word injection
  logic       ref_wr_arm;
  logic       ref_rd_arm;
  ref_addr_t  ref_addr;
  word_t      ref_mask;
  logic       ref_wr_fired;
  logic       ref_rd_fired;

  modport regs(
      output bank_wr_arm,
      output bank_rd_arm,
      output bank_sel,
      output bank_addr,
      output bank_mask,
      input bank_wr_fired,
      input bank_rd_fired,
      output ref_wr_arm,
      output ref_rd_arm,
      output ref_addr,
      output ref_mask,
      input ref_wr_fired,
      input ref_rd_fired
  );

  modport bank(
      input bank_wr_arm,
      input bank_rd_arm,
      input bank_sel,
      input bank_addr,
      input bank_mask,
      output bank_wr_fired,
      output bank_rd_fired
  );

  modport ref_store(
      input ref_wr_arm,
      input ref_rd_arm,
      input ref_addr,
      input ref_mask,
      output ref_wr_fired,
      output ref_rd_fired
  );
endinterface
