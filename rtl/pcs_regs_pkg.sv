package pcs_regs_pkg;

  import pcs_pkg::*;

  localparam int unsigned WordIndexWidth = 10;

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
  localparam int unsigned AddrBootStatus = 13;
  localparam int unsigned AddrBootFuse = 14;
  localparam int unsigned AddrBootRepair = 15;
  localparam int unsigned AddrChCfg = 16;
  localparam int unsigned AddrPwrCtrl = 32;
  localparam int unsigned AddrPwrPace = 33;
  localparam int unsigned AddrPwrTimeout = 34;
  localparam int unsigned AddrActivePwrCtrl = 35;
  localparam int unsigned AddrMarchElem = 64;
  localparam int unsigned AddrTteElem = 80;
  localparam int unsigned AddrRefAddr = 96;
  localparam int unsigned AddrRefWdata0 = 97;
  localparam int unsigned AddrRefWdata1 = 98;
  localparam int unsigned AddrRefCmd = 99;
  localparam int unsigned AddrRefRdata0 = 100;
  localparam int unsigned AddrRefRdata1 = 101;
  localparam int unsigned AddrRefRstatus = 102;
  localparam int unsigned AddrBootCycles = 104;
  localparam int unsigned AddrBootRetired0 = 105;
  localparam int unsigned AddrBootRetired1 = 106;
  localparam int unsigned AddrBankState = 128;
  localparam int unsigned AddrRotStatus = 192;
  localparam int unsigned AddrPaceStatus = 196;
  localparam int unsigned AddrPaceSlot = 197;
  localparam int unsigned AddrPwrGatings = 200;
  localparam int unsigned AddrPwrWakes = 201;
  localparam int unsigned AddrPwrWakeFails = 202;
  localparam int unsigned AddrPwrErrors = 203;
  localparam int unsigned AddrBankPower = 208;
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
  localparam int unsigned AddrRowMap = 544;
  localparam int unsigned AddrChBinMap = 576;
  localparam int unsigned AddrChActiveMap = 592;
  localparam int unsigned AddrWrapGrantTimeout = 636;
  localparam int unsigned AddrWrapInfo = 637;
  localparam int unsigned AddrWrap = 640;

  // words of one wrapper's block, eight words a wrapper
  localparam int unsigned WrapBlockWords = 8;
  localparam int unsigned WrapRegMode = 0;
  localparam int unsigned WrapRegDeadline = 1;
  localparam int unsigned WrapRegStatus = 2;
  localparam int unsigned WrapRegDone = 3;
  localparam int unsigned WrapRegFails = 4;
  localparam int unsigned WrapRegLastFail = 5;
  localparam int unsigned WrapRegErrors = 6;
  localparam int unsigned WrapRegActive = 7;

  // defined bits of the wrapper status words
  localparam logic [31:0] WrapStatusMask = 32'h000f_ff3f;
  localparam logic [31:0] WrapLastFailMask = 32'h8000_0fff;
  localparam logic [31:0] WrapActiveMask = 32'hffff_0007;

  // bin map register layout: [1:0] coarse, [4] zoom, [9:8] fine, [30:16] window
  localparam int unsigned MapCoarseLsb = 0;
  localparam int unsigned MapZoomBit = 4;
  localparam int unsigned MapFineLsb = 8;
  localparam int unsigned MapWindowLsb = 16;

  function automatic logic [31:0] map_word(bin_map_t map);
    logic [31:0] word;
    word = '0;
    word[MapCoarseLsb+:MapShiftWidth] = map.coarse;
    word[MapZoomBit] = map.zoom;
    word[MapFineLsb+:MapShiftWidth] = map.fine;
    word[MapWindowLsb+:TimeWidth] = map.window;
    return word;
  endfunction

  // the window is stored with its low fine bits zero, under the fine width of the same write
  function automatic bin_map_t word_map(logic [31:0] word);
    bin_map_t map;
    map.coarse = word[MapCoarseLsb+:MapShiftWidth];
    map.zoom   = word[MapZoomBit];
    map.fine   = word[MapFineLsb+:MapShiftWidth];
    map.window = word[MapWindowLsb+:TimeWidth];
    map.window = map_window(map);
    return map;
  endfunction

  // wrapper mode register: [1:0] mode, [2] skip_pause
  function automatic logic [31:0] wrap_mode_word(wrap_mode_e mode, logic skip_pause);
    return {29'b0, skip_pause, mode};
  endfunction

  // a grant timeout written as zero is stored as its reset value
  function automatic logic [WrapGrantTimeoutWidth-1:0] grant_timeout(
      logic [WrapGrantTimeoutWidth-1:0] written);
    return (written == '0) ? WrapGrantTimeoutReset : written;
  endfunction

  // global shadow and active values after reset
  function automatic global_cfg_t reset_global();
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
    value.gate_spares = 1'b0;
    value.gate_retired = 1'b1;
    value.pace = '0;
    value.power_timeout = PowerTimeoutReset;
    value.wrap = '0;
    value.wrap_grant_timeout = WrapGrantTimeoutReset;
    return value;
  endfunction

endpackage
