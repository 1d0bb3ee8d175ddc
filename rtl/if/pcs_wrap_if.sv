interface pcs_wrap_if;
  import pcs_pkg::*;

  // per-wrapper status words as the registers show them
  logic    [MaxWrappers-1:0][31:0] status;
  logic    [MaxWrappers-1:0][31:0] done;
  logic    [MaxWrappers-1:0][31:0] fails;
  logic    [MaxWrappers-1:0][31:0] last_fail;
  logic    [MaxWrappers-1:0][31:0] errors;
  logic    [MaxWrappers-1:0][31:0] active;

  // controller state
  logic                            busy;
  logic                            owned;
  mtb_id_t                         owned_id;

  modport ctrl(
      output status,
      output done,
      output fails,
      output last_fail,
      output errors,
      output active,
      output busy,
      output owned,
      output owned_id
  );

  modport regs(
      input status,
      input done,
      input fails,
      input last_fail,
      input errors,
      input active,
      input busy,
      input owned,
      input owned_id
  );
endinterface
