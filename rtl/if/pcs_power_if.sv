interface pcs_power_if #(
    parameter int unsigned NumBanks = 34
);
  import pcs_pkg::*;

  // bank map to power controller, registered
  power_want_e  [NumBanks-1:0] want;

  // power controller to every unit, registered
  power_state_e [NumBanks-1:0] state;
  // retention selected for the handshake in progress or done
  logic         [NumBanks-1:0] ret;
  // state on and no power error: the bank may be accessed
  logic         [NumBanks-1:0] on;
  // a power error was seen, the request is frozen until reset
  logic         [NumBanks-1:0] fault;

  // boot power phase: every acknowledge settled low, and the banks that did not come up
  logic                        boot_done;
  logic         [NumBanks-1:0] boot_dead;

  // counts for the registers, saturating
  logic         [        31:0] gatings;
  logic         [        31:0] wakes;
  logic         [        31:0] errors;

  modport power(
      input want,
      output state,
      output ret,
      output on,
      output fault,
      output boot_done,
      output boot_dead,
      output gatings,
      output wakes,
      output errors
  );

  modport map(output want, input state, input ret, input on, input fault);

  modport view(
      input want,
      input state,
      input ret,
      input on,
      input fault,
      input boot_done,
      input boot_dead,
      input gatings,
      input wakes,
      input errors
  );
endinterface
