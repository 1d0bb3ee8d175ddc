module pcs_mbist #(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumSpares = 2,
    parameter int unsigned NumWrappers = 4,
    // geometry of wrapper n at bits n * field width, wrapper 0 lowest
    parameter logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapLog2Width-1:0] WrapWordsLog2 = {
      4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd12, 4'd8, 4'd10
    },
    parameter logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapWidthWidth-1:0] WrapWidth = {
      7'd8, 7'd8, 7'd8, 7'd8, 7'd48, 7'd16, 7'd32, 7'd64
    },
    parameter logic [pcs_pkg::MaxWrappers*pcs_pkg::WrapLog2Width-1:0] WrapRowLog2 = {
      4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd6, 4'd4, 4'd5
    },
    localparam int unsigned WrapPorts = (NumWrappers > 0) ? NumWrappers : 1,
    localparam int unsigned FineWidth = NumChannels * pcs_pkg::FineTimeWidth,
    localparam int unsigned BeatUserWidth = pcs_pkg::SlotSeqWidth + 1 + pcs_pkg::BinMapWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // tdc events
    input logic [NumChannels-1:0]                        evt_valid_i,
    input logic [NumChannels-1:0][pcs_pkg::BinWidth-1:0] evt_bin_i,
    input logic [  FineWidth-1:0]                        evt_fine_i,
    input logic [NumChannels-1:0]                        slot_start_i,

    // readout stream
    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic [            127:0] m_axis_tdata,
    output logic                     m_axis_tlast,
    output logic [              3:0] m_axis_tid,
    output logic [BeatUserWidth-1:0] m_axis_tuser,

    // apb4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // safety
    output logic [1:0] fault_o,
    output logic       irq_o,

    // fuse macro and boot
    output logic                              fuse_req_o,
    output logic [pcs_pkg::FuseAddrWidth-1:0] fuse_addr_o,
    input  logic                              fuse_ack_i,
    input  logic [pcs_pkg::FuseDataWidth-1:0] fuse_data_i,
    input  logic                              boot_test_i,
    output logic                              boot_done_o,

    // bank power handshakes, one bit per bank
    output logic [2*NumChannels+NumSpares-1:0] bank_pwr_req_o,
    output logic [2*NumChannels+NumSpares-1:0] bank_pwr_ret_o,
    input  logic [2*NumChannels+NumSpares-1:0] bank_pwr_ack_i,

    // memory test bus to the wrappers
    output logic mtb_valid_o,
    output logic [pcs_pkg::MtbIdWidth-1:0] mtb_id_o,
    output logic [1:0] mtb_op_o,
    output logic [pcs_pkg::MtbAddrWidth-1:0] mtb_addr_o,
    output logic [pcs_pkg::MtbDataWidth-1:0] mtb_wdata_o,
    output logic mtb_keep_o,
    output logic [WrapPorts-1:0] mtb_own_o,
    input logic [WrapPorts-1:0] mtb_ack_i,
    input logic [WrapPorts-1:0] mtb_rvalid_i,
    input logic [WrapPorts-1:0][pcs_pkg::MtbDataWidth-1:0] mtb_rdata_i,
    input logic [WrapPorts-1:0][pcs_pkg::MtbErrWidth-1:0] mtb_err_i
);

  import pcs_pkg::ErrBankUe;
  import pcs_pkg::mem_id_t;

  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam int unsigned BankIndexWidth = $clog2(NumBanks);

  // error report sources
  localparam int unsigned SourceReadout = NumChannels;
  localparam int unsigned SourceRefStore = NumChannels + 1;
  localparam int unsigned SourceBankMap = NumChannels + 2;
  localparam int unsigned SourceTte = NumChannels + 3;
  localparam int unsigned SourceScrub = NumChannels + 4;
  localparam int unsigned SourceRepair = NumChannels + 5;
  localparam int unsigned SourceMarch = NumChannels + 6;
  localparam int unsigned SourceBoot = NumChannels + 6 + NumSpares;
  localparam int unsigned SourcePower = NumChannels + 7 + NumSpares;
  localparam int unsigned SourceWrapMarch = NumChannels + 8 + NumSpares;
  localparam int unsigned SourceWrapTte = NumChannels + 9 + NumSpares;
  localparam int unsigned SourceWrap = NumChannels + 10 + NumSpares;
  localparam int unsigned NumSources = NumChannels + 11 + NumSpares;

  logic bank_init_done;
  logic ref_init_done;
  logic boot_done;
  logic init_done;
  logic [NumBanks-1:0] suspect;
  pcs_pkg::boot_status_t boot_status;
  logic [NumBanks-1:0] boot_retired;

  logic clear_start;
  logic [NumBanks-1:0] clear_skip;
  logic power_alarm;

  pcs_slot_if slot_bus[NumChannels] ();
  pcs_bank_if accum_bank_bus[NumChannels] ();
  pcs_stat_if stat_bus[NumChannels] ();
  pcs_bank_if readout_bank_bus ();
  pcs_bank_if #(.AddrWidth(pcs_pkg::PhysAddrWidth)) march_bank_bus[NumSpares] ();
  pcs_err_if err_bus[NumSources] ();
  pcs_role_if #(
      .NumBanks(NumBanks),
      .NumChannels(NumChannels),
      .NumEngines(NumSpares)
  ) role_bus ();
  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  pcs_job_if job_bus ();
  pcs_test_if map_test_bus[NumSpares] ();
  pcs_test_if test_bus[NumSpares] ();
  pcs_repair_if #(.NumEngines(NumSpares)) map_repair_bus ();
  pcs_repair_if #(.NumEngines(NumSpares)) repair_bus ();
  pcs_rowmap_if #(
      .NumBanks  (NumBanks),
      .NumEngines(NumSpares)
  ) rowmap_bus ();
  pcs_assign_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) assign_bus ();
  pcs_cam_if cam_bus ();
  pcs_inject_if inject_bus ();
  pcs_log_if log_bus ();
  pcs_wrap_if wrap_bus ();
  pcs_ref_if readout_ref_bus ();
  pcs_ref_if apb_ref_bus ();
  pcs_ref_if scrub_ref_bus ();
  pcs_ref_if tte_ref_bus ();
  pcs_seg_if seg_bus ();
  logic [31:0] tte_status;
  logic [31:0] scrub_status;
  logic [pcs_pkg::CamEntries-1:0] cam_valid;
  pcs_pkg::bank_id_t [pcs_pkg::CamEntries-1:0] cam_bank;
  pcs_pkg::bank_addr_t [pcs_pkg::CamEntries-1:0] cam_word;

  // registered once here because it fans out to every unit
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_done <= 1'b0;
    end else begin
      init_done <= boot_done;
    end
  end

  // accumulate engines, each with its own copy of init_done so that the copy's fan-out stays
  // inside the channel; kept, or synthesis joins the copies
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_accum
    (* keep *) logic accum_init_done;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        accum_init_done <= 1'b0;
      end else begin
        accum_init_done <= boot_done;
      end
    end

    pcs_accum #(
        .Channel(channel)
    ) u_accum (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_done_i (accum_init_done),
        .evt_valid_i (evt_valid_i[channel]),
        .evt_bin_i   (evt_bin_i[channel]),
        .evt_fine_i  (evt_fine_i[pcs_pkg::FineTimeWidth*channel+:pcs_pkg::FineTimeWidth]),
        .slot_start_i(slot_start_i[channel]),
        .slot        (slot_bus[channel]),
        .bank        (accum_bank_bus[channel]),
        .err         (err_bus[channel]),
        .stat        (stat_bus[channel])
    );
  end

  // suspect banks, from uncorrectable bank words seen by the accumulate engines and readout
  logic [NumSources-1:0] report_ue;
  mem_id_t [NumSources-1:0] report_mem;

  for (genvar source = 0; source < NumSources; source++) begin : g_report_view
    assign report_ue[source]  = err_bus[source].valid && err_bus[source].err_class == ErrBankUe;
    assign report_mem[source] = err_bus[source].mem;
  end

  always_comb begin
    suspect = '0;
    for (int source = 0; source <= SourceReadout; source++) begin
      if (report_ue[source] && report_mem[source] < mem_id_t'(NumBanks)) begin
        suspect[report_mem[source][BankIndexWidth-1:0]] = 1'b1;
      end
    end
  end

  // bank map and rotation, with a kept copy of init_done as for the channels
  (* keep *) logic bank_map_init_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_map_init_done <= 1'b0;
    end else begin
      bank_map_init_done <= boot_done;
    end
  end

  pcs_bank_map #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_bank_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(bank_map_init_done),
      .suspect_i  (suspect),
      .repair     (map_repair_bus),
      .slot       (slot_bus),
      .cfg        (cfg_bus),
      .role       (role_bus),
      .assignment (assign_bus),
      .job        (job_bus),
      .test       (map_test_bus),
      .power      (power_bus),
      .err        (err_bus[SourceBankMap])
  );

  // bank power handshakes, the boot power phase and power errors
  pcs_power #(
      .NumBanks(NumBanks)
  ) u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg           (cfg_bus),
      .power         (power_bus),
      .bank_pwr_req_o(bank_pwr_req_o),
      .bank_pwr_ret_o(bank_pwr_ret_o),
      .bank_pwr_ack_i(bank_pwr_ack_i),
      .err           (err_bus[SourcePower]),
      .alarm_o       (power_alarm)
  );

  // bank port router with the bank memories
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
      .clear_start_i(clear_start),
      .clear_skip_i (clear_skip),
      .init_done_o  (bank_init_done),
      .cam          (cam_bus),
      .rowmap       (rowmap_bus)
  );

  // boot: power phase, clear, fuse load, boot test, soft repair and role assignment
  pcs_boot #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_boot (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fuse_req_o       (fuse_req_o),
      .fuse_addr_o      (fuse_addr_o),
      .fuse_ack_i       (fuse_ack_i),
      .fuse_data_i      (fuse_data_i),
      .boot_test_i      (boot_test_i),
      .boot_done_o      (boot_done),
      .power            (power_bus),
      .clear_start_o    (clear_start),
      .clear_skip_o     (clear_skip),
      .bank_clear_done_i(bank_init_done),
      .ref_clear_done_i (ref_init_done),
      .map_test         (map_test_bus),
      .engine_test      (test_bus),
      .map_repair       (map_repair_bus),
      .alloc_repair     (repair_bus),
      .rowmap           (rowmap_bus),
      .assignment       (assign_bus),
      .err              (err_bus[SourceBoot]),
      .status_o         (boot_status),
      .retired_o        (boot_retired)
  );

  // the port follows the registered copy that every unit sees
  assign boot_done_o = init_done;

  // repair cam and allocator
  pcs_repair #(
      .NumEngines(NumSpares)
  ) u_repair (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test       (test_bus),
      .map        (repair_bus),
      .cam        (cam_bus),
      .err        (err_bus[SourceRepair]),
      .cam_valid_o(cam_valid),
      .cam_bank_o (cam_bank),
      .cam_word_o (cam_word)
  );

  // readout and clear
  pcs_readout #(
      .NumBanks(NumBanks)
  ) u_readout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job           (job_bus),
      .bank          (readout_bank_bus),
      .ref_port      (readout_ref_bus),
      .err           (err_bus[SourceReadout]),
      .bank_suspect_i(role_bus.power_suspect),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser)
  );

  // march engines, one per spare
  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_march
    pcs_march u_march (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .cfg   (cfg_bus),
        .test  (test_bus[engine]),
        .bank  (march_bank_bus[engine]),
        .err   (err_bus[SourceMarch+engine]),
        .geometry_i('0),
        .skip_pause_i(1'b0),
        .mem_i('0),
        .abort_i(1'b0)
    );
  end

  // reference store
  pcs_ref_store #(
      .NumChannels(NumChannels)
  ) u_ref_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .readout_port(readout_ref_bus),
      .apb_port    (apb_ref_bus),
      .scrub_port  (scrub_ref_bus),
      .tte_port    (tte_ref_bus),
      .inject      (inject_bus),
      .err         (err_bus[SourceRefStore]),
      .seg         (seg_bus),
      .init_done_o (ref_init_done)
  );

  // transparent test and scrubber
  pcs_tte #(
      .NumChannels(NumChannels)
  ) u_tte (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done),
      .cfg         (cfg_bus),
      .ref_port    (tte_ref_bus),
      .seg         (seg_bus),
      .err         (err_bus[SourceTte]),
      .status_o    (tte_status),
      .start_i     (1'b0),
      .segment_i   ('0),
      .geometry_i  ('0),
      .skip_pause_i(1'b0),
      .mem_i       ('0),
      .abort_i     (1'b0),
      // the store's engine runs its own sweep and gives no segment verdict
      /* verilator lint_off PINCONNECTEMPTY */
      .done_o      (),
      .pass_o      (),
      .keep_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pcs_scrub #(
      .NumChannels(NumChannels)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done),
      .cfg        (cfg_bus),
      .ref_port   (scrub_ref_bus),
      .err        (err_bus[SourceScrub]),
      .status_o   (scrub_status)
  );

  // wrapper test controller with its own march and transparent engines
  pcs_wrap_test #(
      .NumWrappers  (NumWrappers),
      .WrapWordsLog2(WrapWordsLog2),
      .WrapWidth    (WrapWidth),
      .WrapRowLog2  (WrapRowLog2)
  ) u_wrap_test (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done),
      .cfg         (cfg_bus),
      .program_cfg (cfg_bus),
      .wrap        (wrap_bus),
      .march_err   (err_bus[SourceWrapMarch]),
      .tte_err     (err_bus[SourceWrapTte]),
      .err         (err_bus[SourceWrap]),
      .mtb_valid_o (mtb_valid_o),
      .mtb_id_o    (mtb_id_o),
      .mtb_op_o    (mtb_op_o),
      .mtb_addr_o  (mtb_addr_o),
      .mtb_wdata_o (mtb_wdata_o),
      .mtb_keep_o  (mtb_keep_o),
      .mtb_own_o   (mtb_own_o),
      .mtb_ack_i   (mtb_ack_i),
      .mtb_rvalid_i(mtb_rvalid_i),
      .mtb_rdata_i (mtb_rdata_i),
      .mtb_err_i   (mtb_err_i)
  );

  // register block
  pcs_regs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks),
      .NumWrappers(NumWrappers)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done),
      .ref_init_done_i(ref_init_done),
      .boot_done_i    (init_done),
      .boot_status_i  (boot_status),
      .boot_retired_i (boot_retired),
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
      .tte_status_i   (tte_status),
      .scrub_status_i (scrub_status),
      .cam_valid_i    (cam_valid),
      .cam_bank_i     (cam_bank),
      .cam_word_i     (cam_word),
      .cfg            (cfg_bus),
      .inject         (inject_bus),
      .log            (log_bus),
      .role           (role_bus),
      .rowmap         (rowmap_bus),
      .stat           (stat_bus),
      .power          (power_bus),
      .wrap           (wrap_bus),
      .ref_port       (apb_ref_bus)
  );

  // error logger and alarms
  pcs_err_log #(
      .NumSources(NumSources)
  ) u_err_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done),
      .power_alarm_i(power_alarm),
      .report       (err_bus),
      .log          (log_bus),
      .fault_o      (fault_o),
      .irq_o        (irq_o)
  );

endmodule
