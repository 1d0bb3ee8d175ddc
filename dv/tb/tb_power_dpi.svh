  // dpi imports of the reference model for power gating; the header of the model describes each call

  // pins at the rising edge that samples them, with the cycle counter of the other model inputs
  import "DPI-C" function void pcs_model_power_track(input int enable);
  import "DPI-C" function void pcs_model_power_pin(
    input int bank,
    input int req,
    input int ret,
    input int ack,
    input longint cycle
  );
  // BANK_POWER of a stable sweep, before pcs_model_roles_check
  import "DPI-C" function void pcs_model_power_snapshot(
    input int bank,
    input int value
  );

  // faults and flips that the memory model applies after boot
  import "DPI-C" function int pcs_model_power_retention_flip(
    input int bank,
    input int word,
    input longint mask
  );
  import "DPI-C" function int pcs_model_power_fault(
    input int bank,
    input int kind,
    input int addr,
    input int bit_index,
    input int partner_addr,
    input int partner_bit,
    input int trigger,
    input int value,
    input longint cycles
  );

  // expectations
  import "DPI-C" function int pcs_model_power_expect_wake(
    input int bank,
    input longint idle
  );
  import "DPI-C" function int pcs_model_power_wake_first_fail(input int bank);
  import "DPI-C" function int pcs_model_power_expect_choice();
  import "DPI-C" function int pcs_model_power_expect_rest();
  import "DPI-C" function longint pcs_model_power_value(input int which);
  import "DPI-C" function longint pcs_model_power_error_cycle(input int bank);
  import "DPI-C" function int pcs_model_power_error_reason(input int bank);
  import "DPI-C" function int pcs_model_power_selftest();
  import "DPI-C" function int pcs_boot_dead(input int bank);
  import "DPI-C" function longint pcs_boot_power_cycles();
  // the boot power phase for the boot model, set by the model itself while it tracks the pins
  import "DPI-C" function void pcs_boot_power_phase(
    input longint cycles,
    input longint slack
  );
  import "DPI-C" function void pcs_boot_power_dead(
    input int bank,
    input int dead
  );

  // selectors of pcs_model_power_value, as in the model's header
  localparam int PwrValueGatings = 0;
  localparam int PwrValueWakes = 1;
  localparam int PwrValueErrors = 2;
  localparam int PwrValueErrorsPossible = 3;
  localparam int PwrValueWakeFails = 4;
  localparam int PwrValueWakeFailsPossible = 5;
  localparam int PwrValuePhaseCycles = 6;
  localparam int PwrValuePhaseAmbiguous = 7;
  localparam int PwrValueDeadMask = 8;
  localparam int PwrValueViolations = 9;
  localparam int PwrValuePace = 10;
  localparam int PwrValueMeasured = 11;
  localparam int PwrValueArmings = 12;
  localparam int PwrValuePaceChecks = 13;
  localparam int PwrValueChoices = 14;
  localparam int PwrValueExchanges = 15;
  localparam int PwrValueWakeChecks = 16;
  localparam int PwrValueLaterChanges = 17;
  localparam int PwrValuePhaseLatest = 18;
  // boot value of pcs_boot_value: banks that did not come up in the power phase
  localparam int BootValuePowerDead = 22;
