package tb_regs_pkg;

  typedef enum int unsigned {
    AccessRo,
    AccessRw,
    AccessSh,
    AccessWo,
    AccessW1c,
    // a word of an absent wrapper: reads zero, takes writes without pslverr and without effect
    AccessAbsent
  } access_e;

  // one register of the map as the specification lists it
  typedef struct {
    string name;
    int unsigned offset;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    logic [31:0] volatile_mask;
    bit side_effect;
    // set by boot, so its reset value holds only once STATUS.init_done reads 1
    bit after_boot;
  } reg_desc_t;

  // register offsets
  localparam int unsigned RegId = 32'h000;
  localparam int unsigned RegBuild = 32'h004;
  localparam int unsigned RegStatus = 32'h008;
  localparam int unsigned RegTestCtrl = 32'h00C;
  localparam int unsigned RegCommit = 32'h010;
  localparam int unsigned RegCommitPending = 32'h014;
  localparam int unsigned RegScrubInterval = 32'h018;
  localparam int unsigned RegMarchCtrl = 32'h01C;
  localparam int unsigned RegTteCtrl = 32'h020;
  localparam int unsigned RegActiveTestCtrl = 32'h024;
  localparam int unsigned RegActiveMarchCtrl = 32'h028;
  localparam int unsigned RegTteStatus = 32'h02C;
  localparam int unsigned RegScrubStatus = 32'h030;
  localparam int unsigned RegBootStatus = 32'h034;
  localparam int unsigned RegBootFuse = 32'h038;
  localparam int unsigned RegBootRepair = 32'h03C;
  localparam int unsigned RegChCfg = 32'h040;
  localparam int unsigned RegPwrCtrl = 32'h080;
  localparam int unsigned RegPwrPace = 32'h084;
  localparam int unsigned RegPwrTimeout = 32'h088;
  localparam int unsigned RegActivePwrCtrl = 32'h08C;
  localparam int unsigned RegMarchElem = 32'h100;
  localparam int unsigned RegTteElem = 32'h140;
  localparam int unsigned RegRefAddr = 32'h180;
  localparam int unsigned RegRefWdata0 = 32'h184;
  localparam int unsigned RegRefWdata1 = 32'h188;
  localparam int unsigned RegRefCmd = 32'h18C;
  localparam int unsigned RegRefRdata0 = 32'h190;
  localparam int unsigned RegRefRdata1 = 32'h194;
  localparam int unsigned RegRefRstatus = 32'h198;
  localparam int unsigned RegBootCycles = 32'h1A0;
  localparam int unsigned RegBootRetired0 = 32'h1A4;
  localparam int unsigned RegBootRetired1 = 32'h1A8;
  localparam int unsigned RegBankState = 32'h200;
  localparam int unsigned RegRotStatus = 32'h300;
  localparam int unsigned RegPaceStatus = 32'h310;
  localparam int unsigned RegPaceSlot = 32'h314;
  localparam int unsigned RegPwrGatings = 32'h320;
  localparam int unsigned RegPwrWakes = 32'h324;
  localparam int unsigned RegPwrWakeFails = 32'h328;
  localparam int unsigned RegPwrErrors = 32'h32C;
  localparam int unsigned RegBankPower = 32'h340;
  localparam int unsigned RegChCounters = 32'h400;
  localparam int unsigned ChStride = 32;
  localparam int unsigned ChAccepted = 0;
  localparam int unsigned ChRejNoslot = 4;
  localparam int unsigned ChRejDisabled = 8;
  localparam int unsigned ChRejNobank = 12;
  localparam int unsigned ChRejRange = 16;
  localparam int unsigned ChPoisonHits = 20;
  localparam int unsigned ChOverruns = 24;
  localparam int unsigned ChState = 28;
  localparam int unsigned RegAlarmStatus = 32'h600;
  localparam int unsigned RegAlarmEnable = 32'h604;
  localparam int unsigned RegIrqStatus = 32'h608;
  localparam int unsigned RegIrqEnable = 32'h60C;
  localparam int unsigned RegFaultForce = 32'h610;
  localparam int unsigned RegFifoStatus = 32'h614;
  localparam int unsigned RegFifoLost = 32'h618;
  localparam int unsigned RegFifoHead = 32'h61C;
  localparam int unsigned RegFifoPop = 32'h620;
  localparam int unsigned RegCountClear = 32'h624;
  localparam int unsigned RegErrCount = 32'h640;
  localparam int unsigned RegErrThresh = 32'h680;
  localparam int unsigned RegFiBankSel = 32'h700;
  localparam int unsigned RegFiBankMask0 = 32'h704;
  localparam int unsigned RegFiBankMask1 = 32'h708;
  localparam int unsigned RegFiBankArm = 32'h70C;
  localparam int unsigned RegFiRefSel = 32'h710;
  localparam int unsigned RegFiRefMask0 = 32'h714;
  localparam int unsigned RegFiRefMask1 = 32'h718;
  localparam int unsigned RegFiRefArm = 32'h71C;
  localparam int unsigned RegCamEntry = 32'h800;
  localparam int unsigned RegCamStatus = 32'h840;
  localparam int unsigned RegRowMap = 32'h880;
  localparam int unsigned RegChBinMap = 32'h900;
  localparam int unsigned RegChActiveMap = 32'h940;
  localparam logic [31:0] BinMapMask = 32'h7fff_0313;
  localparam int unsigned RegWrapGrantTimeout = 32'h9F0;
  localparam int unsigned RegWrapInfo = 32'h9F4;
  localparam int unsigned RegWrap = 32'hA00;
  localparam int unsigned WrapStride = 32'h20;
  localparam int unsigned MaxWrappers = 8;
  localparam int unsigned DefaultWrappers = 4;
  localparam logic [31:0] WrapGrantTimeoutReset = 32'h400;

  localparam logic [31:0] IdValue = 32'h5043_5331;
  localparam int unsigned MemRef = 63;
  localparam int unsigned AlarmBits = 11;
  localparam logic [31:0] AlarmMask = 32'h7ff;
  localparam int unsigned AlarmPowerBit = 8;
  localparam int unsigned ClassPower = 12;
  localparam logic [31:0] PwrCtrlReset = 32'h2;
  localparam logic [31:0] PwrTimeoutReset = 32'h400;

  // fuse records served to boot: kind 1 unused, 2 maps a row, 3 marks the spare row bad
  localparam int unsigned FuseKindUnused = 1;
  localparam int unsigned FuseKindMap = 2;
  localparam int unsigned FuseKindBad = 3;

  function automatic void fuse_plan(int unsigned channels, int unsigned word,
                                    output int unsigned kind, output int unsigned row);
    int unsigned first_spare_bank = 2 * channels;
    kind = FuseKindUnused;
    row  = 0;
    if (word == 2 * 1 + 0) begin
      kind = FuseKindMap;
      row  = 5;
    end
    if (word == 2 * 3 + 1) kind = FuseKindBad;
    if (word == 2 * first_spare_bank + 0) begin
      kind = FuseKindMap;
      row  = 31;
    end
  endfunction

  // record of the fuse format: check bits 15:7 are the payload xor the word address, its
  // parity and the inverse parity; row in 6:2, kind in 1:0
  function automatic logic [15:0] fuse_record(int unsigned word, int unsigned kind,
                                              int unsigned row);
    logic [6:0] payload = {5'(row), 2'(kind)};
    return {^payload, ~(^payload), payload ^ 7'(word), payload};
  endfunction

  // the row-repair entry that a good record leaves: [4:0] row, [5] source, [6] valid, [7] bad
  function automatic logic [7:0] fuse_entry(int unsigned channels, int unsigned bank,
                                            int unsigned spare);
    int unsigned kind;
    int unsigned row;
    fuse_plan(channels, 2 * bank + spare, kind, row);
    if (kind == FuseKindMap) return {1'b0, 1'b1, 1'b0, 5'(row)};
    if (kind == FuseKindBad) return 8'h80;
    return 8'h00;
  endfunction

  function automatic int unsigned fuse_loaded(int unsigned channels, int unsigned spares);
    int unsigned count = 0;
    for (int unsigned word = 0; word < 2 * (2 * channels + spares); word++) begin
      int unsigned kind;
      int unsigned row;
      fuse_plan(channels, word, kind, row);
      if (kind != FuseKindUnused) count++;
    end
    return count;
  endfunction

  function automatic logic [31:0] row_map_value(int unsigned channels, int unsigned spares,
                                                int unsigned word);
    logic [31:0] value = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned spare = 0; spare < 2; spare++) begin
        if (2 * word + half < 2 * channels + spares) begin
          value |= 32'(fuse_entry(channels, 2 * word + half, spare)) << (16 * half + 8 * spare);
        end
      end
    end
    return value;
  endfunction

  // element checks of the specification: a non-pause element needs 1 to 6 operations
  function automatic bit element_valid(logic [31:0] element);
    return element[2] || (element[6:4] != 3'd0 && element[6:4] != 3'd7);
  endfunction

  function automatic bit ch_cfg_valid(logic [31:0] value);
    return value[2:1] != 2'd3;
  endfunction

  function automatic logic [31:0] default_march(int unsigned index);
    case (index)
      0: return 32'h0000_0090;
      1: return 32'h0053_020c;
      2: return 32'h0000_0620;
      3: return 32'h0053_020c;
      4: return 32'h0000_0320;
      5: return 32'h0000_0621;
      6: return 32'h0000_0321;
      7: return 32'h0000_0010;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] default_tte(int unsigned index);
    case (index)
      0: return 32'h0000_0090;
      1: return 32'h0000_0620;
      2: return 32'h0053_020c;
      3: return 32'h0000_0320;
      4: return 32'h0000_0621;
      5: return 32'h0000_0321;
      6: return 32'h0000_0010;
      default: return 32'h0;
    endcase
  endfunction

  // a bin map word as stored: unused bits zero and the low f bits of the window zero, under the
  // fine width f of the same word
  function automatic logic [31:0] bin_map_stored(logic [31:0] value);
    logic [31:0] stored = value & BinMapMask;
    int unsigned fine = stored[9:8];
    for (int unsigned b = 0; b < fine; b++) stored[16+b] = 1'b0;
    return stored;
  endfunction

  function automatic bit is_bin_map(int unsigned offset);
    return offset >= RegChBinMap && offset < RegChBinMap + 64;
  endfunction

  // the bin of an event under a bin map word, by the definitions of the specification, for a
  // slot of the given length in bins
  function automatic int unsigned map_bin(int unsigned bin, int unsigned fine_time,
                                          logic [31:0] map, int unsigned length);
    int unsigned k = map[1:0];
    bit zoom = map[4];
    int unsigned f = map[9:8];
    int unsigned w = bin_map_stored(map) >> 16;
    int unsigned t = bin * 8 + fine_time;
    int unsigned coarse_bins = 4096 >> k;
    int unsigned fine_bins = (length > coarse_bins) ? length - coarse_bins : 0;
    if (zoom && t >= w && ((t - w) >> f) < fine_bins) return coarse_bins + ((t - w) >> f);
    return bin >> k;
  endfunction

  // the map field of m_axis_tuser[36:17] for a bin map word: k, zoom, f and the window
  function automatic logic [19:0] map_tuser(logic [31:0] map);
    logic [31:0] stored = bin_map_stored(map);
    return {stored[30:16], stored[9:8], stored[4], stored[1:0]};
  endfunction

  // version 1.0, major and minor in one nibble each
  localparam logic [7:0] BuildVersion = 8'h10;

  function automatic logic [31:0] build_value(int unsigned channels, int unsigned spares);
    return {BuildVersion, 8'(spares), 8'(2 * channels + spares), 8'(channels)};
  endfunction

  function automatic reg_desc_t make_reg(
      string name, int unsigned offset, access_e access, logic [31:0] reset, logic [31:0] mask,
      logic [31:0] volatile_mask = 32'h0, bit side_effect = 1'b0, bit after_boot = 1'b0);
    reg_desc_t desc;
    desc.name = name;
    desc.offset = offset;
    desc.access = access;
    desc.reset = reset;
    desc.mask = mask;
    desc.volatile_mask = volatile_mask;
    desc.side_effect = side_effect;
    desc.after_boot = after_boot;
    return desc;
  endfunction

  // every register of one build; reset values of per-bank and status registers follow the
  // reset roles, and the volatile bits are those that may change without an access
  function automatic void build_map(int unsigned channels, int unsigned spares,
                                    ref reg_desc_t regs[$]);
    int unsigned banks = 2 * channels + spares;
    logic [31:0] channel_mask = (channels >= 32) ? 32'hffff_ffff : ((32'h1 << channels) - 1);
    regs.delete();
    regs.push_back(make_reg("ID", RegId, AccessRo, IdValue, '0));
    regs.push_back(make_reg("BUILD", RegBuild, AccessRo, build_value(channels, spares), '0));
    regs.push_back(make_reg("STATUS", RegStatus, AccessRo, 32'(spares) << 12, '0, 32'h1));
    regs.push_back(make_reg("TEST_CTRL", RegTestCtrl, AccessSh, 32'h1, 32'h7));
    regs.push_back(make_reg("COMMIT", RegCommit, AccessWo, 32'h0, channel_mask, '0, 1'b1));
    regs.push_back(make_reg("COMMIT_PENDING", RegCommitPending, AccessRo, 32'h0, '0));
    regs.push_back(make_reg("SCRUB_INTERVAL", RegScrubInterval, AccessSh, 32'h400, 32'h00ff_ffff));
    regs.push_back(make_reg("MARCH_CTRL", RegMarchCtrl, AccessSh, 32'h7f07, 32'h7f0f));
    regs.push_back(make_reg("TTE_CTRL", RegTteCtrl, AccessSh, 32'h306, 32'h7f0f));
    regs.push_back(make_reg("ACTIVE_TEST_CTRL", RegActiveTestCtrl, AccessRo, 32'h1, '0));
    regs.push_back(make_reg("ACTIVE_MARCH_CTRL", RegActiveMarchCtrl, AccessRo, 32'h7f07, '0));
    regs.push_back(make_reg("TTE_STATUS", RegTteStatus, AccessRo, 32'h0, '0));
    regs.push_back(make_reg("SCRUB_STATUS", RegScrubStatus, AccessRo, 32'h0, '0));
    // boot without the test: phase done, done bit set, the good records loaded
    regs.push_back(make_reg("BOOT_STATUS", RegBootStatus, AccessRo, 32'h14, '0, '0, 1'b0, 1'b1));
    regs.push_back(
        make_reg(
        "BOOT_FUSE", RegBootFuse, AccessRo, fuse_loaded(channels, spares), '0, '0, 1'b0, 1'b1));
    regs.push_back(make_reg("BOOT_REPAIR", RegBootRepair, AccessRo, 32'h0, '0, '0, 1'b0, 1'b1));
    for (int unsigned c = 0; c < channels; c++) begin
      regs.push_back(make_reg($sformatf("CH_CFG[%0d]", c), RegChCfg + 4 * c, AccessSh, 32'h5, 32'h7
                     ));
    end
    regs.push_back(make_reg("PWR_CTRL", RegPwrCtrl, AccessSh, PwrCtrlReset, 32'h3));
    regs.push_back(make_reg("PWR_PACE", RegPwrPace, AccessSh, 32'h0, 32'hffff));
    regs.push_back(make_reg("PWR_TIMEOUT", RegPwrTimeout, AccessSh, PwrTimeoutReset, 32'hffff));
    regs.push_back(make_reg("ACTIVE_PWR_CTRL", RegActivePwrCtrl, AccessRo, PwrCtrlReset, '0));
    for (int unsigned e = 0; e < 16; e++) begin
      regs.push_back(make_reg(
                     $sformatf(
                         "MARCH_ELEM[%0d]", e
                     ),
                     RegMarchElem + 4 * e,
                     AccessSh,
                     default_march(
                         e
                     ),
                     32'hffff_ffff
                     ));
    end
    for (int unsigned e = 0; e < 16; e++) begin
      regs.push_back(
          make_reg(
          $sformatf("TTE_ELEM[%0d]", e), RegTteElem + 4 * e, AccessSh, default_tte(e), 32'hffff_ffff
          ));
    end
    regs.push_back(make_reg("REF_ADDR", RegRefAddr, AccessRw, 0, 32'h3fff));
    regs.push_back(make_reg("REF_WDATA0", RegRefWdata0, AccessRw, 0, 32'hffff_ffff));
    regs.push_back(make_reg("REF_WDATA1", RegRefWdata1, AccessRw, 0, 32'hffff));
    regs.push_back(make_reg("REF_CMD", RegRefCmd, AccessWo, 0, 32'h3, '0, 1'b1));
    regs.push_back(make_reg("REF_RDATA0", RegRefRdata0, AccessRo, 0, '0));
    regs.push_back(make_reg("REF_RDATA1", RegRefRdata1, AccessRo, 0, '0));
    regs.push_back(make_reg("REF_RSTATUS", RegRefRstatus, AccessRo, 0, '0));
    // the boot time is checked against the initialization time on its own
    regs.push_back(make_reg("BOOT_CYCLES", RegBootCycles, AccessRo, 0, '0, 32'hffff_ffff, 1'b0, 1'b1
                   ));
    regs.push_back(make_reg("BOOT_RETIRED0", RegBootRetired0, AccessRo, 0, '0, '0, 1'b0, 1'b1));
    regs.push_back(make_reg("BOOT_RETIRED1", RegBootRetired1, AccessRo, 0, '0, '0, 1'b0, 1'b1));
    for (int unsigned b = 0; b < banks; b++) begin
      logic [31:0] role;
      logic [31:0] volatile_bits;
      // the cleared flag follows initialization, and a testing bank has no owner. Both spares
      // wait in the test queue until boot is done and then go under test, so the under-test
      // and engine bits depend on when the register is read.
      if (b >= 2 * channels) begin
        role = 32'd2;
        volatile_bits = 32'h64f0;
      end else begin
        role = {24'h0, 4'(b / 2), 1'b0, 3'(b % 2)};
        volatile_bits = 32'h400;
      end
      regs.push_back(
          make_reg(
          $sformatf("BANK_STATE[%0d]", b), RegBankState + 4 * b, AccessRo, role, '0, volatile_bits
          ));
    end
    regs.push_back(make_reg("ROT_STATUS", RegRotStatus, AccessRo, 0, '0));
    // no pace is set and no slot starts in these tests, and nothing is gated or woken
    regs.push_back(make_reg("PACE_STATUS", RegPaceStatus, AccessRo, 0, '0));
    regs.push_back(make_reg("PACE_SLOT", RegPaceSlot, AccessRo, 0, '0));
    regs.push_back(make_reg("PWR_GATINGS", RegPwrGatings, AccessRo, 0, '0));
    regs.push_back(make_reg("PWR_WAKES", RegPwrWakes, AccessRo, 0, '0));
    regs.push_back(make_reg("PWR_WAKE_FAILS", RegPwrWakeFails, AccessRo, 0, '0));
    regs.push_back(make_reg("PWR_ERRORS", RegPwrErrors, AccessRo, 0, '0));
    for (int unsigned b = 0; b < banks; b++) begin
      regs.push_back(make_reg($sformatf("BANK_POWER[%0d]", b), RegBankPower + 4 * b, AccessRo, 0, '0
                     ));
    end
    for (int unsigned c = 0; c < channels; c++) begin
      string names[8] = '{
          "CH_ACCEPTED",
          "CH_REJ_NOSLOT",
          "CH_REJ_DISABLED",
          "CH_REJ_NOBANK",
          "CH_REJ_RANGE",
          "CH_POISON_HITS",
          "CH_OVERRUNS",
          "CH_STATE"
      };
      for (int unsigned k = 0; k < 8; k++) begin
        // the initial accumulate bank 2c is owned from reset on
        logic [31:0] reset_value = (k == 7) ? {18'h0, 6'(2 * c), 8'h10} : 32'h0;
        regs.push_back(make_reg(
                       $sformatf(
                           "%s[%0d]", names[k], c
                       ),
                       RegChCounters + ChStride * c + 4 * k,
                       AccessRo,
                       reset_value,
                       '0
                       ));
      end
    end
    regs.push_back(make_reg("ALARM_STATUS", RegAlarmStatus, AccessW1c, 0, AlarmMask));
    regs.push_back(make_reg("ALARM_ENABLE", RegAlarmEnable, AccessRw, AlarmMask, AlarmMask));
    regs.push_back(make_reg("IRQ_STATUS", RegIrqStatus, AccessW1c, 0, 32'h1f));
    regs.push_back(make_reg("IRQ_ENABLE", RegIrqEnable, AccessRw, 0, 32'h1f));
    regs.push_back(make_reg("FAULT_FORCE", RegFaultForce, AccessRw, 0, 32'h1, '0, 1'b1));
    regs.push_back(make_reg("FIFO_STATUS", RegFifoStatus, AccessRo, 32'h100, '0));
    regs.push_back(make_reg("FIFO_LOST", RegFifoLost, AccessRo, 0, '0));
    regs.push_back(make_reg("FIFO_HEAD", RegFifoHead, AccessRo, 0, '0));
    regs.push_back(make_reg("FIFO_POP", RegFifoPop, AccessWo, 0, 32'h1, '0, 1'b1));
    regs.push_back(make_reg("COUNT_CLEAR", RegCountClear, AccessWo, 0, 32'hffff, '0, 1'b1));
    for (int unsigned k = 0; k < 16; k++) begin
      regs.push_back(make_reg($sformatf("ERR_COUNT[%0d]", k), RegErrCount + 4 * k, AccessRo, 0, '0
                     ));
    end
    for (int unsigned k = 0; k < 16; k++) begin
      regs.push_back(make_reg(
                     $sformatf("ERR_THRESH[%0d]", k), RegErrThresh + 4 * k, AccessRw, 0, 32'hffff));
    end
    regs.push_back(make_reg("FI_BANK_SEL", RegFiBankSel, AccessRw, 0, 32'h03ff_003f));
    regs.push_back(make_reg("FI_BANK_MASK0", RegFiBankMask0, AccessRw, 0, 32'hffff_ffff));
    regs.push_back(make_reg("FI_BANK_MASK1", RegFiBankMask1, AccessRw, 0, 32'h007f_ffff));
    regs.push_back(make_reg("FI_BANK_ARM", RegFiBankArm, AccessRw, 0, 32'h3, '0, 1'b1));
    regs.push_back(make_reg("FI_REF_SEL", RegFiRefSel, AccessRw, 0, 32'h3fff));
    regs.push_back(make_reg("FI_REF_MASK0", RegFiRefMask0, AccessRw, 0, 32'hffff_ffff));
    regs.push_back(make_reg("FI_REF_MASK1", RegFiRefMask1, AccessRw, 0, 32'h007f_ffff));
    regs.push_back(make_reg("FI_REF_ARM", RegFiRefArm, AccessRw, 0, 32'h3, '0, 1'b1));
    for (int unsigned k = 0; k < 16; k++) begin
      regs.push_back(make_reg($sformatf("CAM_ENTRY[%0d]", k), RegCamEntry + 4 * k, AccessRo, 0, '0
                     ));
    end
    regs.push_back(make_reg("CAM_STATUS", RegCamStatus, AccessRo, 32'h10, '0));
    // no slot starts in the reset-value test, so the map in force stays at its reset value
    for (int unsigned c = 0; c < channels; c++) begin
      regs.push_back(
          make_reg($sformatf("CH_BIN_MAP[%0d]", c), RegChBinMap + 4 * c, AccessRw, 0, BinMapMask));
      regs.push_back(make_reg(
                     $sformatf("CH_ACTIVE_MAP[%0d]", c), RegChActiveMap + 4 * c, AccessRo, 0, '0));
    end
    // no wrapper is tested in these builds; the drain state after reset is volatile
    regs.push_back(
        make_reg(
        "WRAP_GRANT_TIMEOUT", RegWrapGrantTimeout, AccessSh, WrapGrantTimeoutReset, 32'hffff));
    regs.push_back(make_reg("WRAP_INFO", RegWrapInfo, AccessRo, DefaultWrappers, '0));
    for (int unsigned n = 0; n < MaxWrappers; n++) begin
      string names[8] = '{
          "WRAP_MODE",
          "WRAP_DEADLINE",
          "WRAP_STATUS",
          "WRAP_DONE",
          "WRAP_FAILS",
          "WRAP_LAST_FAIL",
          "WRAP_ERRORS",
          "WRAP_ACTIVE"
      };
      for (int unsigned k = 0; k < 8; k++) begin
        access_e access = (k < 2) ? AccessSh : AccessRo;
        logic [31:0] mask = (k == 0) ? 32'h7 : (k == 1) ? 32'hffff : 32'h0;
        if (n >= DefaultWrappers) begin
          access = AccessAbsent;
          mask   = '0;
        end
        regs.push_back(make_reg(
                       $sformatf(
                           "%s[%0d]", names[k], n
                       ),
                       RegWrap + WrapStride * n + 4 * k,
                       access,
                       0,
                       mask,
                       (k == 2 && n < DefaultWrappers) ? 32'h7 : 32'h0
                       ));
      end
    end
    for (int unsigned k = 0; k < (banks + 1) / 2; k++) begin
      regs.push_back(make_reg(
                     $sformatf(
                         "ROW_MAP[%0d]", k
                     ),
                     RegRowMap + 4 * k,
                     AccessRo,
                     row_map_value(
                         channels, spares, k
                     ),
                     '0,
                     '0,
                     1'b0,
                     1'b1
                     ));
    end
  endfunction

  // hsiao (55,48) columns of the error-correcting code chapter
  localparam logic [6:0] DataColumn[48] = '{
      7'h07,
      7'h0b,
      7'h13,
      7'h23,
      7'h43,
      7'h0d,
      7'h15,
      7'h25,
      7'h45,
      7'h19,
      7'h29,
      7'h49,
      7'h31,
      7'h51,
      7'h61,
      7'h0e,
      7'h16,
      7'h26,
      7'h46,
      7'h1a,
      7'h2a,
      7'h4a,
      7'h32,
      7'h52,
      7'h62,
      7'h1c,
      7'h2c,
      7'h4c,
      7'h34,
      7'h54,
      7'h64,
      7'h38,
      7'h58,
      7'h68,
      7'h70,
      7'h1f,
      7'h2f,
      7'h4f,
      7'h37,
      7'h57,
      7'h67,
      7'h3b,
      7'h5b,
      7'h6d,
      7'h79,
      7'h76,
      7'h7a,
      7'h7c
  };
  localparam logic [6:0] AddrColumn[14] = '{
      7'h09,
      7'h11,
      7'h21,
      7'h41,
      7'h0a,
      7'h12,
      7'h22,
      7'h42,
      7'h0c,
      7'h14,
      7'h24,
      7'h44,
      7'h78,
      7'h0f
  };

  function automatic logic [6:0] check_bits(logic [47:0] data, logic [13:0] addr);
    logic [6:0] check = '0;
    for (int i = 0; i < 48; i++) if (data[i]) check ^= DataColumn[i];
    for (int j = 0; j < 14; j++) if (addr[j]) check ^= AddrColumn[j];
    return check;
  endfunction

  function automatic logic [54:0] encode(logic [47:0] data, logic [13:0] addr);
    return {check_bits(data, addr), data};
  endfunction

  // syndrome that a flip of the given stored bits produces
  function automatic logic [6:0] flip_syndrome(logic [54:0] mask);
    logic [6:0] syndrome = '0;
    for (int i = 0; i < 48; i++) if (mask[i]) syndrome ^= DataColumn[i];
    for (int r = 0; r < 7; r++) if (mask[48+r]) syndrome ^= 7'(1 << r);
    return syndrome;
  endfunction

  // word state and corrected data of the decoding table
  function automatic void decode(logic [54:0] word, logic [13:0] addr, output logic [1:0] state,
                                 output logic [6:0] syndrome, output logic [47:0] data);
    syndrome = word[54:48] ^ check_bits(word[47:0], addr);
    data = word[47:0];
    state = 2'd2;
    if (syndrome == 7'h0) state = 2'd0;
    else if (syndrome == 7'h7f) state = 2'd3;
    else if ($countones(syndrome) == 1) state = 2'd1;
    else begin
      for (int i = 0; i < 48; i++) begin
        if (syndrome == DataColumn[i]) begin
          state   = 2'd1;
          data[i] = ~data[i];
        end
      end
    end
  endfunction

endpackage
