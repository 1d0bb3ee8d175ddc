interface pcs_cam_if;
  import pcs_pkg::*;

  // repair entries, an entry's data lives next to the banks and is cleared while it is free
  logic       [CamEntries-1:0] valid;
  bank_id_t   [CamEntries-1:0] bank;
  bank_addr_t [CamEntries-1:0] word;

  modport cam(output valid, output bank, output word);

  modport router(input valid, input bank, input word);
endinterface
