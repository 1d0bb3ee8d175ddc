module pcs_regs
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks = 2 * NumChannels + NumSpares
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // apb4 slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    // word addresses only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // transparent test and scrubber status, formatted as their registers
    input logic [31:0] tte_status_i,
    input logic [31:0] scrub_status_i,

    // repair cam view
    input logic [CamEntries-1:0] cam_valid_i,
    input bank_id_t [CamEntries-1:0] cam_bank_i,
    input bank_addr_t [CamEntries-1:0] cam_word_i,

    pcs_cfg_if.regs cfg,
    pcs_inject_if.regs inject,
    pcs_log_if.regs log,
    pcs_role_if.view role,
    pcs_stat_if.view stat[NumChannels],
    pcs_ref_if.client ref_port
);

  localparam int unsigned WordIndexWidth = 10;
  localparam logic [1:0] SettleCycles = 2'd3;
  localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned BankIndexWidth = $clog2(NumBanks);
  localparam int unsigned RefWords = RefWordsPerChannel * NumChannels;

  // word indices of the register map
  localparam int unsigned AddrId = 0;
  localparam int unsigned AddrBuild = 1;
  localparam int unsigned AddrStatus = 2;
  localparam int unsigned AddrTestCtrl = 3;
  localparam int unsigned AddrCommit = 4;
  localparam int unsigned AddrCommitPending = 5;
  localparam int unsigned AddrScrubInterval = 6;
  localparam int unsigned AddrMarchCtrl = 7;
  localparam int unsigned AddrTteCtrl = 8;
  localparam int unsigned AddrActiveTestCtrl = 9;
  localparam int unsigned AddrActiveMarchCtrl = 10;
  localparam int unsigned AddrTteStatus = 11;
  localparam int unsigned AddrScrubStatus = 12;
  localparam int unsigned AddrChCfg = 16;
  localparam int unsigned AddrMarchElem = 64;
  localparam int unsigned AddrTteElem = 80;
  localparam int unsigned AddrRefAddr = 96;
  localparam int unsigned AddrRefWdata0 = 97;
  localparam int unsigned AddrRefWdata1 = 98;
  localparam int unsigned AddrRefCmd = 99;
  localparam int unsigned AddrRefRdata0 = 100;
  localparam int unsigned AddrRefRdata1 = 101;
  localparam int unsigned AddrRefRstatus = 102;
  localparam int unsigned AddrBankState = 128;
  localparam int unsigned AddrRotStatus = 192;
  localparam int unsigned AddrChBlock = 256;
  localparam int unsigned AddrAlarmStatus = 384;
  localparam int unsigned AddrAlarmEnable = 385;
  localparam int unsigned AddrIrqStatus = 386;
  localparam int unsigned AddrIrqEnable = 387;
  localparam int unsigned AddrFaultForce = 388;
  localparam int unsigned AddrFifoStatus = 389;
  localparam int unsigned AddrFifoLost = 390;
  localparam int unsigned AddrFifoHead = 391;
  localparam int unsigned AddrFifoPop = 392;
  localparam int unsigned AddrCountClear = 393;
  localparam int unsigned AddrErrCount = 400;
  localparam int unsigned AddrErrThresh = 416;
  localparam int unsigned AddrFiBankSel = 448;
  localparam int unsigned AddrFiBankMask0 = 449;
  localparam int unsigned AddrFiBankMask1 = 450;
  localparam int unsigned AddrFiBankArm = 451;
  localparam int unsigned AddrFiRefSel = 452;
  localparam int unsigned AddrFiRefMask0 = 453;
  localparam int unsigned AddrFiRefMask1 = 454;
  localparam int unsigned AddrFiRefArm = 455;
  localparam int unsigned AddrCamEntry = 512;
  localparam int unsigned AddrCamStatus = 528;

  localparam logic [31:0] IdValue = 32'h5043_5331;
  localparam logic [7:0] VersionValue = 8'd1;

  // every access takes one wait state to decode the registered address
  typedef enum logic [2:0] {
    ApbIdle,
    ApbDecode,
    ApbSettle,
    ApbRespond,
    ApbRefWrite,
    ApbRefReadRequest,
    ApbRefReadWait
  } apb_state_e;

  // apb phase
  logic access_done;
  logic [WordIndexWidth-1:0] word_index;
  logic [31:0] byte_mask;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;

  // shadow and control registers
  logic [NumChannels-1:0] ch_enable_q;
  hist_len_e [NumChannels-1:0] ch_length_q;
  global_cfg_t shadow_q;
  // only the control fields in force are read back
  /* verilator lint_off UNUSEDSIGNAL */
  global_cfg_t active_global;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumChannels-1:0] pending;
  logic global_pending;

  ref_addr_t ref_addr_q;
  data_t ref_wdata_q;
  data_t ref_rdata_q;
  check_t ref_rcheck_q;
  word_state_e ref_rstate_q;
  check_t ref_rsyndrome_q;
  apb_state_e apb_state_q;
  logic [1:0] settle_q;
  logic log_command;
  logic [1:0] fi_bank_rearm_q;
  logic [1:0] fi_ref_rearm_q;
  logic [1:0] fi_bank_fired;
  logic [1:0] fi_ref_fired;
  logic [WordIndexWidth-1:0] word_index_q;
  logic [31:0] merged_q;
  // command registers use their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] command_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_q;

  logic [NumAlarms-1:0] alarm_enable_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic fault_force_q;
  logic [NumErrClasses-1:0][ThresholdWidth-1:0] threshold_q;
  logic [NumAlarms-1:0] alarm_clear_q;
  logic [NumIrqs-1:0] irq_clear_q;
  logic fifo_pop_q;
  logic [NumErrClasses-1:0] count_clear_q;

  bank_id_t fi_bank_q;
  bank_addr_t fi_bank_word_q;
  word_t fi_bank_mask_q;
  logic [1:0] fi_bank_arm_q;
  ref_addr_t fi_ref_addr_q;
  word_t fi_ref_mask_q;
  logic [1:0] fi_ref_arm_q;

  // bank counts for status
  logic [3:0] ready_count_q;
  logic [3:0] testing_count_q;
  logic [5:0] retired_count_q;

  // decode results
  logic mapped;
  logic read_only;
  logic write_invalid;
  logic [31:0] read_value;
  logic [31:0] old_value;
  logic [31:0] merged_value;
  logic [31:0] command_value;
  logic ref_command_error;
  logic ref_command;
  logic commit_write;

  // per-channel statistics gathered from the interface array
  logic [NumChannels-1:0][CounterWidth-1:0] stat_accepted;
  logic [NumChannels-1:0][NumRejectReasons-1:0][CounterWidth-1:0] stat_rejected;
  logic [NumChannels-1:0][CounterWidth-1:0] stat_poison;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_stat
    assign stat_accepted[channel] = stat[channel].accepted;
    assign stat_rejected[channel] = stat[channel].rejected;
    assign stat_poison[channel]   = stat[channel].poison_hits;
  end

  logic [ChannelIndexWidth-1:0] channel_index;
  logic [ElementIndexWidth-1:0] element_index;
  logic [ErrClassWidth-1:0] class_index;
  logic [3:0] cam_index;

  assign access_done = psel_i && penable_i && pready_q;
  assign word_index = word_index_q;
  assign channel_index = ChannelIndexWidth'(word_index[3:0]);
  assign element_index = word_index[ElementIndexWidth-1:0];
  assign class_index = word_index[ErrClassWidth-1:0];
  assign cam_index = word_index[3:0];

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  // read view and write checks
  // the address selects one region from its upper bits, and every region builds its
  // value in parallel, so the read path is a balanced mux rather than a compare chain
  typedef enum logic [3:0] {
    RegionNone,
    RegionGlobal,
    RegionChCfg,
    RegionMarchElem,
    RegionTteElem,
    RegionRef,
    RegionBankState,
    RegionRot,
    RegionChannel,
    RegionLog,
    RegionErrCount,
    RegionErrThresh,
    RegionInject,
    RegionCam,
    RegionCamStatus
  } region_e;

  region_e region;
  logic [31:0] global_value;
  logic global_mapped;
  logic global_read_only;
  logic [31:0] ref_value;
  logic ref_mapped;
  logic ref_read_only;
  logic [31:0] log_value;
  logic log_mapped;
  logic log_read_only;
  logic [31:0] inject_value;

  // the regions are disjoint, so the order of these compares does not matter
  always_comb begin
    region = RegionNone;
    if (word_index[9:4] == 6'(AddrId >> 4)) region = RegionGlobal;
    if (word_index[9:4] == 6'(AddrChCfg >> 4)) region = RegionChCfg;
    if (word_index[9:4] == 6'(AddrMarchElem >> 4)) region = RegionMarchElem;
    if (word_index[9:4] == 6'(AddrTteElem >> 4)) region = RegionTteElem;
    if (word_index[9:4] == 6'(AddrRefAddr >> 4)) region = RegionRef;
    if (word_index[9:6] == 4'(AddrBankState >> 6)) region = RegionBankState;
    if (word_index == WordIndexWidth'(AddrRotStatus)) region = RegionRot;
    if (word_index[9:7] == 3'(AddrChBlock >> 7)) region = RegionChannel;
    if (word_index[9:4] == 6'(AddrAlarmStatus >> 4)) region = RegionLog;
    if (word_index[9:4] == 6'(AddrErrCount >> 4)) region = RegionErrCount;
    if (word_index[9:4] == 6'(AddrErrThresh >> 4)) region = RegionErrThresh;
    if (word_index[9:3] == 7'(AddrFiBankSel >> 3)) region = RegionInject;
    if (word_index[9:4] == 6'(AddrCamEntry >> 4)) region = RegionCam;
    if (word_index == WordIndexWidth'(AddrCamStatus)) region = RegionCamStatus;
  end

  // global registers
  always_comb begin
    global_mapped = 1'b1;
    global_read_only = 1'b1;
    global_value = '0;
    case (word_index[3:0])
      4'(AddrId): global_value = IdValue;
      4'(AddrBuild): global_value = {VersionValue, 8'(NumSpares), 8'(NumBanks), 8'(NumChannels)};
      4'(AddrStatus): begin
        global_value = {
          10'b0,
          retired_count_q,
          testing_count_q,
          ready_count_q,
          5'b0,
          global_pending,
          role.no_spare,
          init_done_i
        };
      end
      4'(AddrTestCtrl): begin
        global_value = {
          29'b0, shadow_q.scrub_enable, shadow_q.tte_enable, shadow_q.rotation_enable
        };
        global_read_only = 1'b0;
      end
      4'(AddrCommit): global_read_only = 1'b0;
      4'(AddrCommitPending): global_value = 32'(pending);
      4'(AddrScrubInterval): begin
        global_value = 32'(shadow_q.scrub_interval);
        global_read_only = 1'b0;
      end
      4'(AddrMarchCtrl): begin
        global_value = {17'b0, shadow_q.march_backgrounds, 4'b0, shadow_q.march_last};
        global_read_only = 1'b0;
      end
      4'(AddrTteCtrl): begin
        global_value = {17'b0, shadow_q.tte_backgrounds, 4'b0, shadow_q.tte_last};
        global_read_only = 1'b0;
      end
      4'(AddrActiveTestCtrl): begin
        global_value = {
          29'b0, active_global.scrub_enable, active_global.tte_enable, active_global.rotation_enable
        };
      end
      4'(AddrActiveMarchCtrl): begin
        global_value = {17'b0, active_global.march_backgrounds, 4'b0, active_global.march_last};
      end
      4'(AddrTteStatus): global_value = tte_status_i;
      4'(AddrScrubStatus): global_value = scrub_status_i;
      default: global_mapped = 1'b0;
    endcase
  end

  // reference store window
  always_comb begin
    ref_mapped = 1'b1;
    ref_read_only = 1'b0;
    ref_value = '0;
    case (word_index[3:0])
      4'(AddrRefAddr - AddrRefAddr): ref_value = 32'(ref_addr_q);
      4'(AddrRefWdata0 - AddrRefAddr): ref_value = ref_wdata_q[31:0];
      4'(AddrRefWdata1 - AddrRefAddr): ref_value = {16'b0, ref_wdata_q[47:32]};
      4'(AddrRefCmd - AddrRefAddr): ref_value = '0;
      4'(AddrRefRdata0 - AddrRefAddr): begin
        ref_value = ref_rdata_q[31:0];
        ref_read_only = 1'b1;
      end
      4'(AddrRefRdata1 - AddrRefAddr): begin
        ref_value = {9'b0, ref_rcheck_q, ref_rdata_q[47:32]};
        ref_read_only = 1'b1;
      end
      4'(AddrRefRstatus - AddrRefAddr): begin
        ref_value = {17'b0, ref_rsyndrome_q, 6'b0, ref_rstate_q};
        ref_read_only = 1'b1;
      end
      default: ref_mapped = 1'b0;
    endcase
  end

  // logger status and control
  always_comb begin
    log_mapped = 1'b1;
    log_read_only = 1'b0;
    log_value = '0;
    case (word_index[3:0])
      4'(AddrAlarmStatus - AddrAlarmStatus): log_value = 32'(log.alarm_status);
      4'(AddrAlarmEnable - AddrAlarmStatus): log_value = 32'(alarm_enable_q);
      4'(AddrIrqStatus - AddrAlarmStatus): log_value = 32'(log.irq_status);
      4'(AddrIrqEnable - AddrAlarmStatus): log_value = 32'(irq_enable_q);
      4'(AddrFaultForce - AddrAlarmStatus): log_value = 32'(fault_force_q);
      4'(AddrFifoStatus - AddrAlarmStatus): begin
        log_value = {22'b0, log.fifo_full, log.fifo_empty, 2'b0, log.fifo_count};
        log_read_only = 1'b1;
      end
      4'(AddrFifoLost - AddrAlarmStatus): begin
        log_value = log.fifo_lost;
        log_read_only = 1'b1;
      end
      4'(AddrFifoHead - AddrAlarmStatus): begin
        log_value = {
          !log.fifo_empty, log.head_syndrome, log.head_addr, log.head_mem, log.head_class
        };
        log_read_only = 1'b1;
      end
      4'(AddrFifoPop - AddrAlarmStatus), 4'(AddrCountClear - AddrAlarmStatus): log_value = '0;
      default: log_mapped = 1'b0;
    endcase
  end

  // fault injection
  always_comb begin
    case (word_index[2:0])
      3'(AddrFiBankSel - AddrFiBankSel): inject_value = {6'b0, fi_bank_word_q, 10'b0, fi_bank_q};
      3'(AddrFiBankMask0 - AddrFiBankSel): inject_value = fi_bank_mask_q[31:0];
      3'(AddrFiBankMask1 - AddrFiBankSel): inject_value = 32'(fi_bank_mask_q[WordWidth-1:32]);
      3'(AddrFiBankArm - AddrFiBankSel): inject_value = 32'(fi_bank_arm_q);
      3'(AddrFiRefSel - AddrFiBankSel): inject_value = 32'(fi_ref_addr_q);
      3'(AddrFiRefMask0 - AddrFiBankSel): inject_value = fi_ref_mask_q[31:0];
      3'(AddrFiRefMask1 - AddrFiBankSel): inject_value = 32'(fi_ref_mask_q[WordWidth-1:32]);
      default: inject_value = 32'(fi_ref_arm_q);
    endcase
  end

  // region select
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_value = '0;
    case (region)
      RegionGlobal: begin
        mapped = global_mapped;
        read_only = global_read_only;
        read_value = global_value;
      end
      RegionChCfg: begin
        mapped = 32'(word_index[3:0]) < NumChannels;
        read_value = {29'b0, ch_length_q[channel_index], ch_enable_q[channel_index]};
      end
      RegionMarchElem: read_value = shadow_q.march_program[element_index];
      RegionTteElem: read_value = shadow_q.tte_program[element_index];
      RegionRef: begin
        mapped = ref_mapped;
        read_only = ref_read_only;
        read_value = ref_value;
      end
      RegionBankState: begin
        mapped = 32'(word_index[5:0]) < NumBanks;
        read_only = 1'b1;
        read_value = bank_state(BankIndexWidth'(word_index[5:0]));
      end
      RegionRot: begin
        read_only  = 1'b1;
        read_value = {role.tests_done, 8'b0, role.no_spare, role.armed_valid, role.armed_bank};
      end
      RegionChannel: begin
        mapped = 32'(word_index[6:3]) < NumChannels;
        read_only = 1'b1;
        read_value = channel_register(word_index);
      end
      RegionLog: begin
        mapped = log_mapped;
        read_only = log_read_only;
        read_value = log_value;
      end
      RegionErrCount: begin
        read_only  = 1'b1;
        read_value = log.count[class_index];
      end
      RegionErrThresh: read_value = 32'(threshold_q[class_index]);
      RegionInject: read_value = inject_value;
      RegionCam: begin
        read_only = 1'b1;
        read_value = {
          6'b0, cam_word_i[cam_index], 9'b0, cam_bank_i[cam_index], cam_valid_i[cam_index]
        };
      end
      RegionCamStatus: begin
        read_only  = 1'b1;
        read_value = 32'(CamEntries - $countones(cam_valid_i));
      end
      default: mapped = 1'b0;
    endcase

    // write-only and command registers read as zero but merge against zero
    old_value = read_value;
  end

  // logger commands act from the decode cycle so that the access can wait for their effect
  assign log_command = apb_state_q == ApbDecode && pwrite_i && mapped && !read_only
      && !write_invalid && (word_index == WordIndexWidth'(AddrAlarmStatus)
      || word_index == WordIndexWidth'(AddrIrqStatus) || word_index == WordIndexWidth'(AddrFifoPop)
      || word_index == WordIndexWidth'(AddrCountClear));

  assign merged_value = (old_value & ~byte_mask) | (pwdata_i & byte_mask);
  assign command_value = pwdata_i & byte_mask;
  assign ref_command = word_index == WordIndexWidth'(AddrRefCmd);
  assign fi_bank_fired = {inject.bank_rd_fired, inject.bank_wr_fired};
  assign fi_ref_fired = {inject.ref_rd_fired, inject.ref_wr_fired};

  assign commit_write = access_done && write_q && word_index == WordIndexWidth'(AddrCommit);

  always_comb begin
    ref_command_error = !init_done_i || (command_value[1:0] == 2'b00)
        || (command_value[1:0] == 2'b11) || (32'(ref_addr_q) >= RefWords);

    write_invalid = 1'b0;
    if (word_index >= WordIndexWidth'(AddrChCfg)
        && word_index < WordIndexWidth'(AddrChCfg + NumChannels)) begin
      write_invalid = merged_value[2:1] == 2'd3;
    end else if (word_index >= WordIndexWidth'(AddrMarchElem)
                 && word_index < WordIndexWidth'(AddrTteElem + MaxElements)) begin
      write_invalid = !merged_value[ElemPauseBit]
          && (merged_value[ElemOpCountLsb+:3] == 3'd0 || merged_value[ElemOpCountLsb+:3] == 3'd7);
    end else if (ref_command) begin
      write_invalid = ref_command_error;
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

  function automatic logic [31:0] bank_state(logic [BankIndexWidth-1:0] index);
    return bank_state_table[index];
  endfunction

  function automatic logic [31:0] channel_register(logic [WordIndexWidth-1:0] offset);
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

  // apb response
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      apb_state_q <= ApbIdle;
      settle_q <= '0;
      word_index_q <= '0;
      merged_q <= '0;
      command_q <= '0;
      write_q <= 1'b0;
    end else begin
      case (apb_state_q)
        // an access phase without its setup, as when a transfer straddles reset release,
        // is decoded like a setup
        ApbIdle: begin
          if (psel_i) begin
            word_index_q <= paddr_i[11:2];
            apb_state_q  <= ApbDecode;
          end
        end
        ApbDecode: begin
          merged_q  <= merged_value;
          command_q <= command_value;
          if (pwrite_i && mapped && !read_only && !write_invalid && ref_command) begin
            apb_state_q <= command_value[0] ? ApbRefWrite : ApbRefReadRequest;
          end else if (log_command) begin
            apb_state_q <= ApbSettle;
            settle_q <= '0;
          end else begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
            pslverr_q <= !mapped || (pwrite_i && (read_only || write_invalid));
            prdata_q <= pwrite_i ? '0 : read_value;
            write_q <= pwrite_i && mapped && !read_only && !write_invalid;
          end
        end
        // logger commands complete only once their effect shows in every status register
        ApbSettle: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SettleCycles) begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
          end
        end
        ApbRefWrite: begin
          if (ref_port.wr_gnt) begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
          end
        end
        ApbRefReadRequest: begin
          if (ref_port.rd_gnt) begin
            apb_state_q <= ApbRefReadWait;
          end
        end
        ApbRefReadWait: begin
          if (ref_port.rsp_valid) begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
          end
        end
        default: begin
          if (access_done) begin
            apb_state_q <= ApbIdle;
            pready_q <= 1'b0;
            pslverr_q <= 1'b0;
            prdata_q <= '0;
            write_q <= 1'b0;
          end
        end
      endcase
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // reference store client
  logic [WordWidth-1:0] ref_write_word;

  pcs_secded_enc u_ref_encoder (
      .data_i  (ref_wdata_q),
      .addr_i  (ref_addr_q),
      .poison_i(1'b0),
      .word_o  (ref_write_word)
  );

  assign ref_port.rd_req  = apb_state_q == ApbRefReadRequest;
  assign ref_port.rd_addr = ref_addr_q;
  assign ref_port.wr_req  = apb_state_q == ApbRefWrite;
  assign ref_port.wr_addr = ref_addr_q;
  assign ref_port.wr_word = ref_write_word;
  assign ref_port.wr_cond = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_rdata_q <= '0;
      ref_rcheck_q <= '0;
      ref_rstate_q <= WsClean;
      ref_rsyndrome_q <= '0;
    end else if (apb_state_q == ApbRefReadWait && ref_port.rsp_valid) begin
      ref_rdata_q <= ref_port.rsp_data;
      ref_rcheck_q <= ref_port.rsp_word[WordWidth-1:DataWidth];
      ref_rstate_q <= ref_port.rsp_state;
      ref_rsyndrome_q <= ref_port.rsp_syndrome;
    end
  end

  // register writes in the completion cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ch_enable_q <= '1;
      ch_length_q <= {NumChannels{Len4096}};
      shadow_q <= reset_shadow();
      ref_addr_q <= '0;
      ref_wdata_q <= '0;
      alarm_enable_q <= '1;
      irq_enable_q <= '0;
      fault_force_q <= 1'b0;
      threshold_q <= '0;
      alarm_clear_q <= '0;
      irq_clear_q <= '0;
      fifo_pop_q <= 1'b0;
      count_clear_q <= '0;
      fi_bank_q <= '0;
      fi_bank_word_q <= '0;
      fi_bank_mask_q <= '0;
      fi_bank_arm_q <= '0;
      fi_ref_addr_q <= '0;
      fi_ref_mask_q <= '0;
      fi_ref_arm_q <= '0;
      fi_bank_rearm_q <= '0;
      fi_ref_rearm_q <= '0;
    end else begin
      alarm_clear_q <= '0;
      irq_clear_q <= '0;
      fifo_pop_q <= 1'b0;
      count_clear_q <= '0;
      fi_bank_arm_q <= (fi_bank_arm_q & ~fi_bank_fired) | fi_bank_rearm_q;
      fi_ref_arm_q <= (fi_ref_arm_q & ~fi_ref_fired) | fi_ref_rearm_q;
      fi_bank_rearm_q <= '0;
      fi_ref_rearm_q <= '0;

      if (log_command && word_index == WordIndexWidth'(AddrAlarmStatus)) begin
        alarm_clear_q <= command_value[NumAlarms-1:0];
      end
      if (log_command && word_index == WordIndexWidth'(AddrIrqStatus)) begin
        irq_clear_q <= command_value[NumIrqs-1:0];
      end
      if (log_command && word_index == WordIndexWidth'(AddrFifoPop)) begin
        fifo_pop_q <= command_value[0];
      end
      if (log_command && word_index == WordIndexWidth'(AddrCountClear)) begin
        count_clear_q <= command_value[NumErrClasses-1:0];
      end

      if (access_done && write_q) begin
        if (word_index == WordIndexWidth'(AddrTestCtrl)) begin
          shadow_q.rotation_enable <= merged_q[0];
          shadow_q.tte_enable <= merged_q[1];
          shadow_q.scrub_enable <= merged_q[2];
        end
        if (word_index == WordIndexWidth'(AddrScrubInterval)) begin
          shadow_q.scrub_interval <= merged_q[ScrubIntervalWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrMarchCtrl)) begin
          shadow_q.march_last <= merged_q[ElementIndexWidth-1:0];
          shadow_q.march_backgrounds <= merged_q[8+:NumBackgrounds];
        end
        if (word_index == WordIndexWidth'(AddrTteCtrl)) begin
          shadow_q.tte_last <= merged_q[ElementIndexWidth-1:0];
          shadow_q.tte_backgrounds <= merged_q[8+:NumBackgrounds];
        end
        if (word_index >= WordIndexWidth'(AddrChCfg)
            && word_index < WordIndexWidth'(AddrChCfg + NumChannels)) begin
          ch_enable_q[channel_index] <= merged_q[0];
          ch_length_q[channel_index] <= hist_len_e'(merged_q[2:1]);
        end
        if (word_index >= WordIndexWidth'(AddrMarchElem)
            && word_index < WordIndexWidth'(AddrMarchElem + MaxElements)) begin
          shadow_q.march_program[element_index] <= merged_q;
        end
        if (word_index >= WordIndexWidth'(AddrTteElem)
            && word_index < WordIndexWidth'(AddrTteElem + MaxElements)) begin
          shadow_q.tte_program[element_index] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrRefAddr)) begin
          ref_addr_q <= merged_q[RefAddrWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrRefWdata0)) begin
          ref_wdata_q[31:0] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrRefWdata1)) begin
          ref_wdata_q[DataWidth-1:32] <= merged_q[DataWidth-33:0];
        end
        if (word_index == WordIndexWidth'(AddrAlarmEnable)) begin
          alarm_enable_q <= merged_q[NumAlarms-1:0];
        end
        if (word_index == WordIndexWidth'(AddrIrqEnable)) begin
          irq_enable_q <= merged_q[NumIrqs-1:0];
        end
        if (word_index == WordIndexWidth'(AddrFaultForce)) begin
          fault_force_q <= merged_q[0];
        end
        if (word_index >= WordIndexWidth'(AddrErrThresh)
            && word_index < WordIndexWidth'(AddrErrThresh + NumErrClasses)) begin
          threshold_q[class_index] <= merged_q[ThresholdWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrFiBankSel)) begin
          fi_bank_q <= merged_q[BankIdWidth-1:0];
          fi_bank_word_q <= merged_q[16+:BankAddrWidth];
        end
        if (word_index == WordIndexWidth'(AddrFiBankMask0)) begin
          fi_bank_mask_q[31:0] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrFiBankMask1)) begin
          fi_bank_mask_q[WordWidth-1:32] <= merged_q[WordWidth-33:0];
        end
        if (word_index == WordIndexWidth'(AddrFiBankArm)) begin
          // an arm bit that fires in this cycle drops for one cycle and rises again,
          // so the injection point sees a fresh arm
          fi_bank_arm_q   <= merged_q[1:0] & ~fi_bank_fired;
          fi_bank_rearm_q <= merged_q[1:0] & fi_bank_fired;
        end
        if (word_index == WordIndexWidth'(AddrFiRefSel)) begin
          fi_ref_addr_q <= merged_q[RefAddrWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrFiRefMask0)) begin
          fi_ref_mask_q[31:0] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrFiRefMask1)) begin
          fi_ref_mask_q[WordWidth-1:32] <= merged_q[WordWidth-33:0];
        end
        if (word_index == WordIndexWidth'(AddrFiRefArm)) begin
          fi_ref_arm_q   <= merged_q[1:0] & ~fi_ref_fired;
          fi_ref_rearm_q <= merged_q[1:0] & fi_ref_fired;
        end
      end
    end
  end

  function automatic global_cfg_t reset_shadow();
    global_cfg_t value;
    value.rotation_enable = 1'b1;
    value.tte_enable = 1'b0;
    value.scrub_enable = 1'b0;
    for (int element = 0; element < MaxElements; element++) begin
      value.march_program[element] = default_march_element(element);
      value.tte_program[element]   = default_tte_element(element);
    end
    value.march_last = DefaultMarchLast;
    value.march_backgrounds = DefaultMarchBackgrounds;
    value.tte_last = DefaultTteLast;
    value.tte_backgrounds = DefaultTteBackgrounds;
    value.scrub_interval = ScrubIntervalWidth'(1024);
    return value;
  endfunction

  // bank counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_count_q   <= '0;
      testing_count_q <= '0;
      retired_count_q <= '0;
    end else begin
      ready_count_q   <= 4'(count_role(RoleReady));
      testing_count_q <= 4'(count_role(RoleTesting));
      retired_count_q <= 6'(count_role(RoleRetired));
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

  // commit and pending copies
  pcs_regs_commit #(
      .NumChannels(NumChannels)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .shadow_enable_i (ch_enable_q),
      .shadow_length_i (ch_length_q),
      .shadow_global_i (shadow_q),
      .commit_i        (commit_write),
      .commit_mask_i   (command_q[NumChannels-1:0]),
      .pending_o       (pending),
      .global_pending_o(global_pending),
      .active_global_o (active_global),
      .cfg             (cfg)
  );

  // interface outputs
  assign log.alarm_enable = alarm_enable_q;
  assign log.alarm_clear = alarm_clear_q;
  assign log.force_fault = fault_force_q;
  assign log.irq_enable = irq_enable_q;
  assign log.irq_clear = irq_clear_q;
  assign log.fifo_pop = fifo_pop_q;
  assign log.count_clear = count_clear_q;
  assign log.threshold = threshold_q;

  assign inject.bank_wr_arm = fi_bank_arm_q[0];
  assign inject.bank_rd_arm = fi_bank_arm_q[1];
  assign inject.bank_sel = fi_bank_q;
  assign inject.bank_addr = fi_bank_word_q;
  assign inject.bank_mask = fi_bank_mask_q;
  assign inject.ref_wr_arm = fi_ref_arm_q[0];
  assign inject.ref_rd_arm = fi_ref_arm_q[1];
  assign inject.ref_addr = fi_ref_addr_q;
  assign inject.ref_mask = fi_ref_mask_q;

  logic unused_ok;
  assign unused_ok = ^{pprot_i, ref_port.rsp_valid, ref_port.wr_drop};

endmodule
