interface pcs_err_if;
  import pcs_pkg::*;

  logic       valid;
  err_class_e err_class;
  mem_id_t    mem;
  ref_addr_t  addr;
  check_t     syndrome;

  modport source(output valid, output err_class, output mem, output addr, output syndrome);

  modport logger(input valid, input err_class, input mem, input addr, input syndrome);
endinterface
