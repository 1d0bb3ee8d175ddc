// the injection path as the top level connects it: the register block arms the router on the
// shared reset; the config makes every bus signal that neither drives an input, and every
// other bus signal an output
module pcs_inject_equiv
  import pcs_pkg::*;
#(
    parameter  int unsigned NumChannels = 16,
    localparam int unsigned NumBanks    = 2 * NumChannels + NumSpares
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  logic                          ref_init_done_i,
    input  boot_status_t                  boot_status_i,
    input  logic         [  NumBanks-1:0] boot_retired_i,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [          11:0] paddr_i,
    input  logic         [          31:0] pwdata_i,
    input  logic         [           3:0] pstrb_i,
    input  logic         [           2:0] pprot_i,
    output logic         [          31:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    input  logic         [          31:0] tte_status_i,
    input  logic         [          31:0] scrub_status_i,
    input  logic         [CamEntries-1:0] cam_valid_i,
    input  bank_id_t     [CamEntries-1:0] cam_bank_i,
    input  bank_addr_t   [CamEntries-1:0] cam_word_i,
    input  logic                          clear_start_i,
    input  logic         [  NumBanks-1:0] clear_skip_i,
    output logic                          init_done_o
);

  pcs_bank_if accum_bank_bus[NumChannels] ();
  pcs_stat_if stat_bus[NumChannels] ();
  pcs_bank_if readout_bank_bus ();
  pcs_bank_if #(.AddrWidth(PhysAddrWidth)) march_bank_bus[NumSpares] ();
  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels),
      .NumEngines (NumSpares)
  ) role_bus ();
  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  pcs_rowmap_if #(
      .NumBanks  (NumBanks),
      .NumEngines(NumSpares)
  ) rowmap_bus ();
  pcs_cam_if cam_bus ();
  pcs_inject_if inject_bus ();
  pcs_log_if log_bus ();
  pcs_ref_if apb_ref_bus ();
  pcs_wrap_if wrap_bus ();

  pcs_bank_router #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_bank_router (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .role         (role_bus),
      .accum        (accum_bank_bus),
      .readout      (readout_bank_bus),
      .march        (march_bank_bus),
      .inject       (inject_bus),
      .power        (power_bus),
      .clear_start_i(clear_start_i),
      .clear_skip_i (clear_skip_i),
      .init_done_o  (init_done_o),
      .cam          (cam_bus),
      .rowmap       (rowmap_bus)
  );

  pcs_regs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .ref_init_done_i(ref_init_done_i),
      .boot_done_i    (init_done_i),
      .boot_status_i  (boot_status_i),
      .boot_retired_i (boot_retired_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .tte_status_i   (tte_status_i),
      .scrub_status_i (scrub_status_i),
      .cam_valid_i    (cam_valid_i),
      .cam_bank_i     (cam_bank_i),
      .cam_word_i     (cam_word_i),
      .cfg            (cfg_bus),
      .inject         (inject_bus),
      .log            (log_bus),
      .role           (role_bus),
      .rowmap         (rowmap_bus),
      .stat           (stat_bus),
      .power          (power_bus),
      .ref_port       (apb_ref_bus),
      .wrap           (wrap_bus)
  );

endmodule
