package pcs_regs_pkg;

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

endpackage
