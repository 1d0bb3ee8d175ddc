interface pcs_assign_if #(
    parameter int unsigned NumBanks    = 34,
    parameter int unsigned NumChannels = 16
);
  import pcs_pkg::*;

  // role assignment at the end of boot, a one-cycle pulse ahead of init_done
  logic                          load;
  bank_role_e  [   NumBanks-1:0] role;
  channel_id_t [   NumBanks-1:0] owner;
  // a channel without two banks rejects every event as having no bank
  logic        [NumChannels-1:0] live;
  bank_id_t    [NumChannels-1:0] accum_bank;
  bank_id_t    [NumChannels-1:0] readout_bank;

  modport boot(
      output load,
      output role,
      output owner,
      output live,
      output accum_bank,
      output readout_bank
  );

  modport map(
      input load,
      input role,
      input owner,
      input live,
      input accum_bank,
      input readout_bank
  );
endinterface
