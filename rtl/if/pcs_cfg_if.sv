interface pcs_cfg_if #(
    parameter int unsigned NumChannels = 16
);
  import pcs_pkg::*;

  // per-channel configuration that the next boundary applies, registered
  logic      [          NumChannels-1:0] next_enable;
  hist_len_e [          NumChannels-1:0] next_length;
  // bin map of the next slot, from the map register without a commit
  bin_map_t  [          NumChannels-1:0] next_map;

  // boundaries seen by the bank map
  logic      [          NumChannels-1:0] boundary;

  // global configuration in force
  logic                                  rotation_enable;
  logic                                  tte_enable;
  logic                                  scrub_enable;
  element_t  [          MaxElements-1:0] march_program;
  logic      [    ElementIndexWidth-1:0] march_last;
  logic      [       NumBackgrounds-1:0] march_backgrounds;
  element_t  [          MaxElements-1:0] tte_program;
  logic      [    ElementIndexWidth-1:0] tte_last;
  logic      [       NumBackgrounds-1:0] tte_backgrounds;
  logic      [   ScrubIntervalWidth-1:0] scrub_interval;
  logic                                  gate_spares;
  logic                                  gate_retired;
  logic      [            PaceWidth-1:0] pace;
  logic      [    PowerTimeoutWidth-1:0] power_timeout;
  wrap_cfg_t [          MaxWrappers-1:0] wrap;
  logic      [WrapGrantTimeoutWidth-1:0] wrap_grant_timeout;

  modport regs(
      output next_enable,
      output next_length,
      output next_map,
      input boundary,
      output rotation_enable,
      output tte_enable,
      output scrub_enable,
      output march_program,
      output march_last,
      output march_backgrounds,
      output tte_program,
      output tte_last,
      output tte_backgrounds,
      output scrub_interval,
      output gate_spares,
      output gate_retired,
      output pace,
      output power_timeout,
      output wrap,
      output wrap_grant_timeout
  );

  modport map(
      input next_enable,
      input next_length,
      input next_map,
      output boundary,
      input rotation_enable,
      input gate_spares,
      input gate_retired,
      input pace
  );

  modport power(input power_timeout);

  modport wrap_test(input wrap, input wrap_grant_timeout);

  modport engine(
      input rotation_enable,
      input tte_enable,
      input scrub_enable,
      input march_program,
      input march_last,
      input march_backgrounds,
      input tte_program,
      input tte_last,
      input tte_backgrounds,
      input scrub_interval
  );
endinterface
