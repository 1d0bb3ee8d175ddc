module pcs_regs_view
  import pcs_pkg::*;
  import pcs_regs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks = 2 * NumChannels + NumSpares,
    parameter int unsigned NumWrappers = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // boot results
    input logic boot_done_i,
    input boot_status_t boot_status_i,
    input logic [NumBanks-1:0] boot_retired_i,

    // word index, taken with the setup phase
    input logic capture_i,
    input logic [WordIndexWidth-1:0] capture_index_i,

    // decode of the registered index
    output logic mapped_o,
    output logic read_only_o,
    output logic [31:0] read_value_o,

    // shadow and control registers
    input logic [NumChannels-1:0] ch_enable_i,
    input hist_len_e [NumChannels-1:0] ch_length_i,
    input bin_map_t [NumChannels-1:0] bin_map_i,
    input global_cfg_t shadow_i,
    // only the control fields in force are read back
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t active_global_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumChannels-1:0] pending_i,
    input logic global_pending_i,

    // reference store window
    input ref_addr_t ref_addr_i,
    input data_t ref_wdata_i,
    input data_t ref_rdata_i,
    input check_t ref_rcheck_i,
    input word_state_e ref_rstate_i,
    input check_t ref_rsyndrome_i,

    // logger control and status
    input logic [NumAlarms-1:0] alarm_enable_i,
    input logic [NumIrqs-1:0] irq_enable_i,
    input logic fault_force_i,
    input logic [NumErrClasses-1:0][ThresholdWidth-1:0] threshold_i,
    input logic [NumAlarms-1:0] alarm_status_i,
    input logic [NumIrqs-1:0] irq_status_i,
    input logic [FifoCountWidth-1:0] fifo_count_i,
    input logic fifo_empty_i,
    input logic fifo_full_i,
    input logic [CounterWidth-1:0] fifo_lost_i,
    input err_class_e head_class_i,
    input mem_id_t head_mem_i,
    input ref_addr_t head_addr_i,
    input check_t head_syndrome_i,
    input logic [NumErrClasses-1:0][CounterWidth-1:0] count_i,

    // fault injection
    input bank_id_t fi_bank_i,
    input bank_addr_t fi_bank_word_i,
    input word_t fi_bank_mask_i,
    input logic [1:0] fi_bank_arm_i,
    input ref_addr_t fi_ref_addr_i,
    input word_t fi_ref_mask_i,
    input logic [1:0] fi_ref_arm_i,

    // transparent test and scrubber status, formatted as their registers
    input logic [31:0] tte_status_i,
    input logic [31:0] scrub_status_i,

    // repair cam view
    input logic [CamEntries-1:0] cam_valid_i,
    input bank_id_t [CamEntries-1:0] cam_bank_i,
    input bank_addr_t [CamEntries-1:0] cam_word_i,

    pcs_role_if.view   role,
    pcs_power_if.view  power,
    pcs_rowmap_if.view rowmap,
    pcs_stat_if.view   stat  [NumChannels],
    pcs_wrap_if.regs   wrap
);

  localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned BankIndexWidth = $clog2(NumBanks);
  localparam int unsigned RowMapWords = (NumBanks + 1) / 2;
  localparam int unsigned RowMapIndexWidth = $clog2(RowMapWords);

  localparam logic [31:0] IdValue = 32'h5043_5331;
  localparam logic [7:0] VersionValue = 8'h10;

  // the read view selects by its own copies of the index, which keep the wide read muxes off the
  // write and command decode and split the fan-out of the select bits between the large tables;
  // kept, or synthesis joins them
  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned StatOffsetWidth = 7;

  (* keep *) logic [OffsetWidth-1:0] read_index_q;
  (* keep *) logic [OffsetWidth-1:0] table_index_q;
  (* keep *) logic [StatOffsetWidth-1:0] stat_index_q;

  // bank counts for status
  logic [3:0] ready_count_q;
  logic [3:0] testing_count_q;
  logic [5:0] retired_count_q;
  logic [BootCountWidth-1:0] boot_retired_count_q;

  // decode results
  logic mapped;
  logic read_only;
  logic [31:0] read_value;

  // per-channel statistics gathered from the interface array
  logic [NumChannels-1:0][CounterWidth-1:0] stat_accepted;
  logic [NumChannels-1:0][NumRejectReasons-1:0][CounterWidth-1:0] stat_rejected;
  logic [NumChannels-1:0][CounterWidth-1:0] stat_poison;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_stat
    assign stat_accepted[channel] = stat[channel].accepted;
    assign stat_rejected[channel] = stat[channel].rejected;
    assign stat_poison[channel]   = stat[channel].poison_hits;
  end

  // row-repair table, two banks a word, padded to a power of two so that every index is defined
  logic [2**RowMapIndexWidth-1:0][31:0] row_map_table;

  for (genvar word = 0; word < 2 ** RowMapIndexWidth; word++) begin : g_row_map
    for (genvar half = 0; half < 2; half++) begin : g_half
      if (2 * word + half < NumBanks) begin : g_bank
        assign row_map_table[word][16*half+:16] = rowmap.entry[2*word+half];
      end else begin : g_unused
        assign row_map_table[word][16*half+:16] = '0;
      end
    end
  end

  logic [ChannelIndexWidth-1:0] channel_index;
  logic [ElementIndexWidth-1:0] element_index;
  logic [ErrClassWidth-1:0] class_index;
  logic [3:0] cam_index;

  assign channel_index = ChannelIndexWidth'(read_index_q[3:0]);
  assign element_index = read_index_q[ElementIndexWidth-1:0];
  assign class_index = read_index_q[ErrClassWidth-1:0];
  assign cam_index = read_index_q[3:0];

  // read view
  // the address selects one region from its upper bits, and every region builds its
  // value in parallel, so the read path is a balanced mux rather than a compare chain
  typedef enum logic [4:0] {
    RegionNone,
    RegionGlobal,
    RegionChCfg,
    RegionMarchElem,
    RegionTteElem,
    RegionRef,
    RegionBoot,
    RegionBankState,
    RegionPower,
    RegionRot,
    RegionChannel,
    RegionLog,
    RegionErrCount,
    RegionErrThresh,
    RegionInject,
    RegionCam,
    RegionCamStatus,
    RegionRowMap,
    RegionBinMap,
    RegionWrapGlobal,
    RegionWrap
  } region_e;

  localparam int unsigned NumRegions = int'(RegionWrap) + 1;

  logic [NumRegions-1:0] region_hit_q;
  logic [31:0] global_value;
  logic global_mapped;
  logic global_read_only;
  logic [31:0] ref_value;
  logic ref_mapped;
  logic ref_read_only;
  logic [31:0] boot_value;
  logic boot_mapped;
  logic [31:0] log_value;
  logic log_mapped;
  logic log_read_only;
  logic [31:0] inject_value;
  logic [31:0] power_value;
  logic power_read_only;
  logic [31:0] rot_value;
  logic rot_mapped;
  logic [2**BankIndexWidth-1:0][31:0] bank_power_table;
  logic [BankIndexWidth-1:0] power_bank_q;

  // the region is decoded from the address as it is registered, so that the decode cycle
  // starts from it; the regions are disjoint, so the order of these compares does not matter
  function automatic region_e region_of(logic [WordIndexWidth-1:0] index);
    region_e found;
    found = RegionNone;
    if (index[9:4] == 6'(AddrId >> 4)) found = RegionGlobal;
    if (index[9:4] == 6'(AddrChCfg >> 4)) found = RegionChCfg;
    if (index[9:4] == 6'(AddrMarchElem >> 4)) found = RegionMarchElem;
    if (index[9:4] == 6'(AddrTteElem >> 4)) found = RegionTteElem;
    if (index[9:3] == 7'(AddrRefAddr >> 3)) found = RegionRef;
    if (index[9:3] == 7'(AddrBootCycles >> 3)) found = RegionBoot;
    if (index[9:6] == 4'(AddrBankState >> 6)) found = RegionBankState;
    if (index[9:2] == 8'(AddrPwrCtrl >> 2)) found = RegionPower;
    if (index[9:6] == 4'(AddrRotStatus >> 6)) found = RegionRot;
    if (index[9:7] == 3'(AddrChBlock >> 7)) found = RegionChannel;
    if (index[9:4] == 6'(AddrAlarmStatus >> 4)) found = RegionLog;
    if (index[9:4] == 6'(AddrErrCount >> 4)) found = RegionErrCount;
    if (index[9:4] == 6'(AddrErrThresh >> 4)) found = RegionErrThresh;
    if (index[9:3] == 7'(AddrFiBankSel >> 3)) found = RegionInject;
    if (index[9:4] == 6'(AddrCamEntry >> 4)) found = RegionCam;
    if (index == WordIndexWidth'(AddrCamStatus)) found = RegionCamStatus;
    if (index[9:5] == 5'(AddrRowMap >> 5)) found = RegionRowMap;
    if (index[9:5] == 5'(AddrChBinMap >> 5)) found = RegionBinMap;
    if (index[9:2] == 8'(AddrWrapGrantTimeout >> 2)) found = RegionWrapGlobal;
    if (index[9:6] == 4'(AddrWrap >> 6)) found = RegionWrap;
    return found;
  endfunction

  // index registers, with the region one-hot and the bank of a power word
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_index_q  <= '0;
      table_index_q <= '0;
      stat_index_q  <= '0;
      region_hit_q  <= NumRegions'(1) << region_of('0);
      power_bank_q  <= '0;
    end else if (capture_i) begin
      read_index_q  <= capture_index_i[OffsetWidth-1:0];
      table_index_q <= capture_index_i[OffsetWidth-1:0];
      stat_index_q  <= capture_index_i[StatOffsetWidth-1:0];
      region_hit_q  <= NumRegions'(1) << region_of(capture_index_i);
      power_bank_q  <= BankIndexWidth'(capture_index_i[5:0] - 6'(AddrBankPower - AddrRotStatus));
    end
  end

  // global registers
  always_comb begin
    global_mapped = 1'b1;
    global_read_only = 1'b1;
    global_value = '0;
    case (read_index_q[3:0])
      4'(AddrId): global_value = IdValue;
      4'(AddrBuild): global_value = {VersionValue, 8'(NumSpares), 8'(NumBanks), 8'(NumChannels)};
      4'(AddrStatus): begin
        global_value = {
          10'b0,
          retired_count_q,
          testing_count_q,
          ready_count_q,
          5'b0,
          global_pending_i,
          role.no_spare,
          init_done_i
        };
      end
      4'(AddrTestCtrl): begin
        global_value = {
          29'b0, shadow_i.scrub_enable, shadow_i.tte_enable, shadow_i.rotation_enable
        };
        global_read_only = 1'b0;
      end
      4'(AddrCommit): global_read_only = 1'b0;
      4'(AddrCommitPending): global_value = 32'(pending_i);
      4'(AddrScrubInterval): begin
        global_value = 32'(shadow_i.scrub_interval);
        global_read_only = 1'b0;
      end
      4'(AddrMarchCtrl): begin
        global_value = {17'b0, shadow_i.march_backgrounds, 4'b0, shadow_i.march_last};
        global_read_only = 1'b0;
      end
      4'(AddrTteCtrl): begin
        global_value = {17'b0, shadow_i.tte_backgrounds, 4'b0, shadow_i.tte_last};
        global_read_only = 1'b0;
      end
      4'(AddrActiveTestCtrl): begin
        global_value = {
          29'b0,
          active_global_i.scrub_enable,
          active_global_i.tte_enable,
          active_global_i.rotation_enable
        };
      end
      4'(AddrActiveMarchCtrl): begin
        global_value = {17'b0, active_global_i.march_backgrounds, 4'b0, active_global_i.march_last};
      end
      4'(AddrTteStatus): global_value = tte_status_i;
      4'(AddrScrubStatus): global_value = scrub_status_i;
      4'(AddrBootStatus): begin
        global_value = {27'b0, boot_done_i, boot_status_i.test_run, boot_status_i.phase};
      end
      4'(AddrBootFuse): begin
        global_value = {16'b0, boot_status_i.fuse_refused, boot_status_i.fuse_loaded};
      end
      4'(AddrBootRepair): begin
        global_value = {
          8'b0, boot_retired_count_q, boot_status_i.cam_banks, boot_status_i.soft_rows
        };
      end
      default: global_mapped = 1'b0;
    endcase
  end

  // reference store window
  always_comb begin
    ref_mapped = 1'b1;
    ref_read_only = 1'b0;
    ref_value = '0;
    case (read_index_q[2:0])
      3'(AddrRefAddr - AddrRefAddr): ref_value = 32'(ref_addr_i);
      3'(AddrRefWdata0 - AddrRefAddr): ref_value = ref_wdata_i[31:0];
      3'(AddrRefWdata1 - AddrRefAddr): ref_value = {16'b0, ref_wdata_i[47:32]};
      3'(AddrRefCmd - AddrRefAddr): ref_value = '0;
      3'(AddrRefRdata0 - AddrRefAddr): begin
        ref_value = ref_rdata_i[31:0];
        ref_read_only = 1'b1;
      end
      3'(AddrRefRdata1 - AddrRefAddr): begin
        ref_value = {9'b0, ref_rcheck_i, ref_rdata_i[47:32]};
        ref_read_only = 1'b1;
      end
      3'(AddrRefRstatus - AddrRefAddr): begin
        ref_value = {17'b0, ref_rsyndrome_i, 6'b0, ref_rstate_i};
        ref_read_only = 1'b1;
      end
      default: ref_mapped = 1'b0;
    endcase
  end

  // boot results beside the reference window
  always_comb begin
    boot_mapped = 1'b1;
    boot_value  = '0;
    case (read_index_q[2:0])
      3'(AddrBootCycles - AddrBootCycles): boot_value = boot_status_i.cycles;
      3'(AddrBootRetired0 - AddrBootCycles): boot_value = retired_word(0);
      3'(AddrBootRetired1 - AddrBootCycles): boot_value = retired_word(1);
      default: boot_mapped = 1'b0;
    endcase
  end

  // logger status and control
  always_comb begin
    log_mapped = 1'b1;
    log_read_only = 1'b0;
    log_value = '0;
    case (read_index_q[3:0])
      4'(AddrAlarmStatus - AddrAlarmStatus): log_value = 32'(alarm_status_i);
      4'(AddrAlarmEnable - AddrAlarmStatus): log_value = 32'(alarm_enable_i);
      4'(AddrIrqStatus - AddrAlarmStatus): log_value = 32'(irq_status_i);
      4'(AddrIrqEnable - AddrAlarmStatus): log_value = 32'(irq_enable_i);
      4'(AddrFaultForce - AddrAlarmStatus): log_value = 32'(fault_force_i);
      4'(AddrFifoStatus - AddrAlarmStatus): begin
        log_value = {22'b0, fifo_full_i, fifo_empty_i, 2'b0, fifo_count_i};
        log_read_only = 1'b1;
      end
      4'(AddrFifoLost - AddrAlarmStatus): begin
        log_value = fifo_lost_i;
        log_read_only = 1'b1;
      end
      4'(AddrFifoHead - AddrAlarmStatus): begin
        log_value = {!fifo_empty_i, head_syndrome_i, head_addr_i, head_mem_i, head_class_i};
        log_read_only = 1'b1;
      end
      4'(AddrFifoPop - AddrAlarmStatus), 4'(AddrCountClear - AddrAlarmStatus): log_value = '0;
      default: log_mapped = 1'b0;
    endcase
  end

  // power gating controls, shadows and the control word in force
  always_comb begin
    power_read_only = 1'b0;
    case (read_index_q[1:0])
      2'(AddrPwrCtrl - AddrPwrCtrl): begin
        power_value = {30'b0, shadow_i.gate_retired, shadow_i.gate_spares};
      end
      2'(AddrPwrPace - AddrPwrCtrl): power_value = 32'(shadow_i.pace);
      2'(AddrPwrTimeout - AddrPwrCtrl): power_value = 32'(shadow_i.power_timeout);
      2'(AddrActivePwrCtrl - AddrPwrCtrl): begin
        power_value = {30'b0, active_global_i.gate_retired, active_global_i.gate_spares};
        power_read_only = 1'b1;
      end
      default: begin
        power_value = '0;
      end
    endcase
  end

  // rotation, pace and power status, all read-only
  always_comb begin
    rot_mapped = 1'b1;
    rot_value  = '0;
    case (read_index_q[5:0])
      6'(AddrRotStatus - AddrRotStatus): begin
        rot_value = {
          role.tests_done,
          1'b0,
          role.chosen_valid,
          role.chosen_bank,
          role.no_spare,
          role.armed_valid,
          role.armed_bank
        };
      end
      6'(AddrPaceStatus - AddrRotStatus): rot_value = 32'(role.pace_cycles);
      6'(AddrPaceSlot - AddrRotStatus): begin
        rot_value = {role.slot_measured, (31 - PaceCycleWidth)'(0), role.slot_cycles};
      end
      6'(AddrPwrGatings - AddrRotStatus): rot_value = power.gatings;
      6'(AddrPwrWakes - AddrRotStatus): rot_value = power.wakes;
      6'(AddrPwrWakeFails - AddrRotStatus): rot_value = role.wake_fails;
      6'(AddrPwrErrors - AddrRotStatus): rot_value = power.errors;
      default: begin
        rot_mapped = (read_index_q[5:0] >= 6'(AddrBankPower - AddrRotStatus)) &&
            (32'(read_index_q[5:0]) < AddrBankPower - AddrRotStatus + NumBanks);
        rot_value = bank_power_table[power_bank_q];
      end
    endcase
  end

  // fault injection
  always_comb begin
    case (read_index_q[2:0])
      3'(AddrFiBankSel - AddrFiBankSel): inject_value = {6'b0, fi_bank_word_i, 10'b0, fi_bank_i};
      3'(AddrFiBankMask0 - AddrFiBankSel): inject_value = fi_bank_mask_i[31:0];
      3'(AddrFiBankMask1 - AddrFiBankSel): inject_value = 32'(fi_bank_mask_i[WordWidth-1:32]);
      3'(AddrFiBankArm - AddrFiBankSel): inject_value = 32'(fi_bank_arm_i);
      3'(AddrFiRefSel - AddrFiBankSel): inject_value = 32'(fi_ref_addr_i);
      3'(AddrFiRefMask0 - AddrFiBankSel): inject_value = fi_ref_mask_i[31:0];
      3'(AddrFiRefMask1 - AddrFiBankSel): inject_value = 32'(fi_ref_mask_i[WordWidth-1:32]);
      default: inject_value = 32'(fi_ref_arm_i);
    endcase
  end

  // wrapper registers, zero for wrappers beyond the build
  logic [MaxWrappers-1:0][WrapBlockWords-1:0][31:0] wrap_table;
  logic [31:0] wrap_value;
  logic wrap_read_only;
  logic [31:0] wrap_global_value;
  logic wrap_global_mapped;
  logic wrap_global_read_only;

  for (genvar number = 0; number < MaxWrappers; number++) begin : g_wrap
    if (number < NumWrappers) begin : g_present
      assign wrap_table[number][WrapRegMode] = wrap_mode_word(
          shadow_i.wrap[number].mode, shadow_i.wrap[number].skip_pause
      );
      assign wrap_table[number][WrapRegDeadline] = 32'(shadow_i.wrap[number].deadline);
      assign wrap_table[number][WrapRegStatus] = wrap.status[number] & WrapStatusMask;
      assign wrap_table[number][WrapRegDone] = wrap.done[number];
      assign wrap_table[number][WrapRegFails] = wrap.fails[number];
      assign wrap_table[number][WrapRegLastFail] = wrap.last_fail[number] & WrapLastFailMask;
      assign wrap_table[number][WrapRegErrors] = wrap.errors[number];
      assign wrap_table[number][WrapRegActive] = wrap.active[number] & WrapActiveMask;
    end else begin : g_absent
      logic unused_status;
      assign unused_status = ^{
        wrap.status[number],
        wrap.done[number],
        wrap.fails[number],
        wrap.last_fail[number],
        wrap.errors[number],
        wrap.active[number]
      };
      assign wrap_table[number] = '0;
    end
  end

  // the words of absent wrappers are neither read-only nor refused, and take no write
  assign wrap_value = wrap_table[read_index_q[5:3]][read_index_q[2:0]];
  assign wrap_read_only = 32'(read_index_q[5:3]) < NumWrappers &&
      read_index_q[2:0] >= 3'(WrapRegStatus);

  always_comb begin
    wrap_global_mapped = 1'b1;
    wrap_global_read_only = 1'b1;
    wrap_global_value = '0;
    case (read_index_q[1:0])
      2'(AddrWrapGrantTimeout - AddrWrapGrantTimeout): begin
        wrap_global_value = 32'(shadow_i.wrap_grant_timeout);
        wrap_global_read_only = 1'b0;
      end
      2'(AddrWrapInfo - AddrWrapGrantTimeout): begin
        wrap_global_value = {
          19'b0, wrap.owned, wrap.owned ? wrap.owned_id : '0, wrap.busy, 4'b0, 4'(NumWrappers)
        };
      end
      default: wrap_global_mapped = 1'b0;
    endcase
  end

  // region select, an or of the regions, of which exactly one is hit
  logic [31:0] chcfg_value;
  logic [31:0] cam_value;
  logic [31:0] map_value;
  logic map_active;

  assign chcfg_value = {29'b0, ch_length_i[channel_index], ch_enable_i[channel_index]};
  // the map as written, or in the upper half of the block the map of the current slot
  assign map_active = read_index_q[4:0] >= 5'(AddrChActiveMap - AddrChBinMap);
  assign map_value = map_word(map_active ? role.bin_map[channel_index] : bin_map_i[channel_index]);
  assign cam_value = {
    6'b0, cam_word_i[cam_index], 9'b0, cam_bank_i[cam_index], cam_valid_i[cam_index]
  };

  logic [NumRegions-1:0] region_mapped;
  logic [NumRegions-1:0] region_read_only;
  logic [NumRegions-1:0][31:0] region_value;

  always_comb begin
    region_mapped = '0;
    region_read_only = '0;
    region_value = '0;

    region_mapped[RegionGlobal] = global_mapped;
    region_read_only[RegionGlobal] = global_read_only;
    region_value[RegionGlobal] = global_value;

    region_mapped[RegionChCfg] = 32'(read_index_q[3:0]) < NumChannels;
    region_value[RegionChCfg] = chcfg_value;

    region_mapped[RegionMarchElem] = 1'b1;
    region_value[RegionMarchElem] = shadow_i.march_program[element_index];

    region_mapped[RegionTteElem] = 1'b1;
    region_value[RegionTteElem] = shadow_i.tte_program[element_index];

    region_mapped[RegionRef] = ref_mapped;
    region_read_only[RegionRef] = ref_read_only;
    region_value[RegionRef] = ref_value;

    region_mapped[RegionBoot] = boot_mapped;
    region_read_only[RegionBoot] = 1'b1;
    region_value[RegionBoot] = boot_value;

    region_mapped[RegionBankState] = 32'(table_index_q[5:0]) < NumBanks;
    region_read_only[RegionBankState] = 1'b1;
    region_value[RegionBankState] = bank_state(BankIndexWidth'(table_index_q[5:0]));

    region_mapped[RegionPower] = 1'b1;
    region_read_only[RegionPower] = power_read_only;
    region_value[RegionPower] = power_value;

    region_mapped[RegionRot] = rot_mapped;
    region_read_only[RegionRot] = 1'b1;
    region_value[RegionRot] = rot_value;

    region_mapped[RegionChannel] = 32'(stat_index_q[6:3]) < NumChannels;
    region_read_only[RegionChannel] = 1'b1;
    region_value[RegionChannel] = channel_register(stat_index_q);

    region_mapped[RegionLog] = log_mapped;
    region_read_only[RegionLog] = log_read_only;
    region_value[RegionLog] = log_value;

    region_mapped[RegionErrCount] = 1'b1;
    region_read_only[RegionErrCount] = 1'b1;
    region_value[RegionErrCount] = count_i[class_index];

    region_mapped[RegionErrThresh] = 1'b1;
    region_value[RegionErrThresh] = 32'(threshold_i[class_index]);

    region_mapped[RegionInject] = 1'b1;
    region_value[RegionInject] = inject_value;

    region_mapped[RegionCam] = 1'b1;
    region_read_only[RegionCam] = 1'b1;
    region_value[RegionCam] = cam_value;

    region_mapped[RegionCamStatus] = 1'b1;
    region_read_only[RegionCamStatus] = 1'b1;
    region_value[RegionCamStatus] = 32'(CamEntries - $countones(cam_valid_i));

    region_mapped[RegionRowMap] = 32'(table_index_q[4:0]) < RowMapWords;
    region_read_only[RegionRowMap] = 1'b1;
    region_value[RegionRowMap] = row_map_table[RowMapIndexWidth'(table_index_q[4:0])];

    region_mapped[RegionBinMap] = 32'(read_index_q[3:0]) < NumChannels;
    region_read_only[RegionBinMap] = map_active;
    region_value[RegionBinMap] = map_value;

    region_mapped[RegionWrapGlobal] = wrap_global_mapped;
    region_read_only[RegionWrapGlobal] = wrap_global_read_only;
    region_value[RegionWrapGlobal] = wrap_global_value;

    region_mapped[RegionWrap] = 1'b1;
    region_read_only[RegionWrap] = wrap_read_only;
    region_value[RegionWrap] = wrap_value;

    mapped = |(region_hit_q & region_mapped);
    read_only = |(region_hit_q & region_read_only);
    read_value = '0;
    for (int region = 0; region < NumRegions; region++) begin
      read_value |= region_hit_q[region] ? region_value[region] : '0;
    end
  end

  // bank state words, padded to a power of two so that every index is defined
  logic [2**BankIndexWidth-1:0][31:0] bank_state_table;

  for (genvar bank = 0; bank < 2 ** BankIndexWidth; bank++) begin : g_bank_state
    if (bank < NumBanks) begin : g_bank
      assign bank_state_table[bank] = {
        role.test_seq[bank],
        1'b0,
        role.test_engine[bank][0],
        role.under_test[bank],
        role.armed_valid && (role.armed_bank == BankIdWidth'(bank)),
        role.suspect[bank],
        role.cleared[bank],
        role.queued[bank],
        role.draining[bank],
        role.owner[bank],
        1'b0,
        role.role[bank]
      };
    end else begin : g_unused
      assign bank_state_table[bank] = '0;
    end
  end

  // bank power words, padded the same way
  for (genvar bank = 0; bank < 2 ** BankIndexWidth; bank++) begin : g_bank_power
    if (bank < NumBanks) begin : g_bank
      assign bank_power_table[bank] = {
        22'b0,
        power.want[bank],
        1'b0,
        role.waking[bank],
        role.chosen_valid && (role.chosen_bank == BankIdWidth'(bank)),
        role.power_suspect[bank],
        power.fault[bank],
        power.ret[bank],
        power.state[bank]
      };
    end else begin : g_unused
      assign bank_power_table[bank] = '0;
    end
  end

  function automatic logic [31:0] bank_state(logic [BankIndexWidth-1:0] index);
    return bank_state_table[index];
  endfunction

  // banks retired at boot, 32 a word
  function automatic logic [31:0] retired_word(int unsigned word);
    logic [31:0] value;
    value = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (32 * word + bit_index < NumBanks) begin
        value[bit_index] = boot_retired_i[32*word+bit_index];
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] channel_register(logic [StatOffsetWidth-1:0] offset);
    logic [ChannelIndexWidth-1:0] channel;
    logic [2:0] register_index;
    logic [31:0] value;
    channel = ChannelIndexWidth'(offset >> 3);
    register_index = offset[2:0];
    case (register_index)
      3'd0: value = stat_accepted[channel];
      3'd1: value = stat_rejected[channel][RejectNoSlot];
      3'd2: value = stat_rejected[channel][RejectDisabled];
      3'd3: value = stat_rejected[channel][RejectNoBank];
      3'd4: value = stat_rejected[channel][RejectRange];
      3'd5: value = stat_poison[channel];
      3'd6: value = role.overruns[channel];
      default: begin
        value = '0;
        value[0] = role.in_slot[channel];
        value[1] = role.enable[channel];
        value[3:2] = role.length[channel];
        value[4] = role.accum_valid[channel];
        value[13:8] = role.accum_bank[channel];
        value[31:16] = role.slot_seq[channel];
      end
    endcase
    return value;
  endfunction

  // bank counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_count_q <= '0;
      testing_count_q <= '0;
      retired_count_q <= '0;
      boot_retired_count_q <= '0;
    end else begin
      ready_count_q <= 4'(count_role(RoleReady));
      testing_count_q <= 4'(count_role(RoleTesting));
      retired_count_q <= 6'(count_role(RoleRetired));
      boot_retired_count_q <= BootCountWidth'($countones(boot_retired_i));
    end
  end

  function automatic int unsigned count_role(bank_role_e wanted);
    int unsigned count;
    count = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (role.role[bank] == wanted) begin
        count++;
      end
    end
    return count;
  endfunction

  assign mapped_o = mapped;
  assign read_only_o = read_only;
  assign read_value_o = read_value;

endmodule
