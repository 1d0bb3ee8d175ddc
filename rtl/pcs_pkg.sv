package pcs_pkg;

  // array sizes
  localparam int unsigned MaxChannels = 16;
  localparam int unsigned NumSpares = 2;
  localparam int unsigned BankWords = 1024;
  localparam int unsigned BankAddrWidth = 10;
  localparam int unsigned RefWordsPerChannel = 1024;
  localparam int unsigned RefAddrWidth = 14;
  localparam int unsigned SegmentWords = 64;
  localparam int unsigned SegmentAddrWidth = 6;
  localparam int unsigned SegmentIdWidth = RefAddrWidth - SegmentAddrWidth;

  // identifiers, fixed width for every build
  localparam int unsigned ChannelIdWidth = 4;
  localparam int unsigned BankIdWidth = 6;
  localparam int unsigned MemIdWidth = 6;
  localparam logic [MemIdWidth-1:0] MemIdRef = 6'h3f;

  // word format
  localparam int unsigned BinWidth = 12;
  localparam int unsigned BinIndexWidth = 12;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned DataWidth = 48;
  localparam int unsigned CheckWidth = 7;
  localparam int unsigned WordWidth = 55;
  localparam logic [BinWidth-1:0] BinMax = 12'hfff;
  localparam logic [CheckWidth-1:0] PoisonSyndrome = 7'h7f;

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CheckWidth-1:0] check_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [BankIdWidth-1:0] bank_id_t;
  typedef logic [ChannelIdWidth-1:0] channel_id_t;
  typedef logic [RefAddrWidth-1:0] ref_addr_t;
  typedef logic [MemIdWidth-1:0] mem_id_t;

  // bank port timing: read data returns BankReadLatency cycles after the request,
  // and a write is visible to reads issued BankWriteLatency cycles after it or later
  localparam int unsigned BankReadLatency = 3;
  localparam int unsigned BankWriteLatency = 1;

  // reference port timing: the response comes RefReadLatency cycles after the grant
  localparam int unsigned RefReadLatency = 5;
  localparam int unsigned RefReadWaitMax = 64;

  // ecc word state
  typedef enum logic [1:0] {
    WsClean = 2'd0,
    WsCorrected = 2'd1,
    WsUncorrectable = 2'd2,
    WsPoisoned = 2'd3
  } word_state_e;

  // bank roles
  typedef enum logic [2:0] {
    RoleAccum   = 3'd0,
    RoleReadout = 3'd1,
    RoleTesting = 3'd2,
    RoleReady   = 3'd3,
    RoleRetired = 3'd4
  } bank_role_e;

  // histogram length
  typedef enum logic [1:0] {
    Len1024 = 2'd0,
    Len2048 = 2'd1,
    Len4096 = 2'd2
  } hist_len_e;

  // error classes
  localparam int unsigned ErrClassWidth = 4;
  localparam int unsigned NumErrClasses = 16;
  typedef enum logic [ErrClassWidth-1:0] {
    ErrBankCe = 4'd0,
    ErrBankUe = 4'd1,
    ErrRefCe = 4'd2,
    ErrRefUe = 4'd3,
    ErrMarchFail = 4'd4,
    ErrRetire = 4'd5,
    ErrNoSpare = 4'd6,
    ErrSignature = 4'd7,
    ErrOverrun = 4'd8,
    ErrRepair = 4'd9,
    ErrScrubFix = 4'd10,
    ErrFuse = 4'd11,
    ErrPower = 4'd12,
    ErrWrapRead = 4'd13,
    ErrWrapProtocol = 4'd14,
    ErrWrapOverdue = 4'd15
  } err_class_e;

  // sticky alarm bits
  localparam int unsigned NumAlarms = 11;
  localparam int unsigned AlarmBankUe = 0;
  localparam int unsigned AlarmRefUe = 1;
  localparam int unsigned AlarmMarchFail = 2;
  localparam int unsigned AlarmRetire = 3;
  localparam int unsigned AlarmNoSpare = 4;
  localparam int unsigned AlarmSignature = 5;
  localparam int unsigned AlarmForced = 6;
  localparam int unsigned AlarmFuse = 7;
  localparam int unsigned AlarmPower = 8;
  localparam int unsigned AlarmWrapper = 9;
  localparam int unsigned AlarmOverdue = 10;

  // interrupt status bits
  localparam int unsigned NumIrqs = 5;
  localparam int unsigned IrqAlarm = 0;
  localparam int unsigned IrqOverrun = 1;
  localparam int unsigned IrqThreshold = 2;
  localparam int unsigned IrqFifo = 3;
  localparam int unsigned IrqLost = 4;

  // fail-address fifo
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountWidth = 6;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned ThresholdWidth = 16;

  // dual-rail fault output
  localparam logic [1:0] FaultCodeOk = 2'b01;
  localparam logic [1:0] FaultCodeFault = 2'b10;

  // event reject reasons
  localparam int unsigned NumRejectReasons = 4;
  localparam int unsigned RejectNoSlot = 0;
  localparam int unsigned RejectDisabled = 1;
  localparam int unsigned RejectNoBank = 2;
  localparam int unsigned RejectRange = 3;

  // march and transparent program element
  localparam int unsigned MaxElements = 16;
  localparam int unsigned ElementIndexWidth = 4;
  localparam int unsigned MaxOps = 6;
  localparam int unsigned NumBackgrounds = 7;
  localparam int unsigned PauseWidth = 25;
  localparam int unsigned MaxFails = 16;
  localparam int unsigned FailCountWidth = 5;
  localparam int unsigned TestSeqWidth = 16;

  typedef struct packed {
    logic write;
    logic invert;
  } march_op_t;

  typedef logic [31:0] element_t;

  // field positions of an element word
  localparam int unsigned ElemDownBit = 0;
  localparam int unsigned ElemFastRowBit = 1;
  localparam int unsigned ElemPauseBit = 2;
  localparam int unsigned ElemFirstBgBit = 3;
  localparam int unsigned ElemOpCountLsb = 4;
  localparam int unsigned ElemOpsLsb = 7;
  localparam int unsigned ElemPauseLsb = 7;

  function automatic march_op_t element_op(element_t element, int unsigned index);
    march_op_t op;
    op.write  = element[ElemOpsLsb+2*index];
    op.invert = element[ElemOpsLsb+2*index+1];
    return op;
  endfunction

  // background k repeats groups of 2**(k-1) ones and zeros, k = 0 is solid zero
  function automatic word_t background(int unsigned index);
    word_t pattern;
    for (int unsigned bit_index = 0; bit_index < WordWidth; bit_index++) begin
      pattern[bit_index] = (index == 0) ? 1'b0 : 1'((bit_index >> (index - 1)) & 1);
    end
    return pattern;
  endfunction

  // every background by number, padded to a power of two so that every index is defined
  localparam int unsigned BgIndexWidth = $clog2(NumBackgrounds);
  typedef word_t [2**BgIndexWidth-1:0] bg_table_t;

  function automatic bg_table_t bg_table_init();
    bg_table_t table_value;
    table_value = '0;
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      table_value[index] = background(index);
    end
    return table_value;
  endfunction

  localparam bg_table_t BgTable = bg_table_init();

  // transparent test patterns have even weight, so that a test state never decodes
  // clean or corrected: an odd background has its top bit inverted, and the inverse
  // of background k leaves check bit (k + 1) mod 7 as it is
  localparam int unsigned TteEvenBit = WordWidth - 1;

  function automatic word_t tte_background(int unsigned index);
    word_t pattern;
    pattern = background(index);
    pattern[TteEvenBit] = pattern[TteEvenBit] ^ (^pattern);
    return pattern;
  endfunction

  function automatic int unsigned tte_kept_check(int unsigned index);
    return (index + 1) % CheckWidth;
  endfunction

  function automatic word_t tte_inverse(int unsigned index);
    word_t mask;
    mask = '1;
    mask[DataWidth+tte_kept_check(index)] = 1'b0;
    return tte_background(index) ^ mask;
  endfunction

  function automatic bg_table_t tte_table_init(logic inverse);
    bg_table_t table_value;
    table_value = '0;
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      table_value[index] = inverse ? tte_inverse(index) : tte_background(index);
    end
    return table_value;
  endfunction

  localparam bg_table_t TteBgTable = tte_table_init(1'b0);
  localparam bg_table_t TteInverseTable = tte_table_init(1'b1);

  // march address: row in the upper five bits, column in the lower five
  localparam int unsigned RowWidth = 5;
  localparam int unsigned ColumnWidth = 5;

  // physical bank array: 32 logical rows and two spare rows of 32 words each
  localparam int unsigned LogicalRows = 32;
  localparam int unsigned SpareRows = 2;
  localparam int unsigned PhysRows = LogicalRows + SpareRows;
  localparam int unsigned RowWords = 32;
  localparam int unsigned PhysWords = PhysRows * RowWords;
  localparam int unsigned PhysRowWidth = 6;
  localparam int unsigned PhysAddrWidth = PhysRowWidth + ColumnWidth;

  typedef logic [PhysAddrWidth-1:0] phys_addr_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [PhysRowWidth-1:0] phys_row_t;
  typedef logic [PhysRows-1:0] row_set_t;

  // row-repair table entry, one per spare row; a bad entry never matches
  typedef enum logic {
    RowSourceFuse = 1'b0,
    RowSourceSoft = 1'b1
  } row_source_e;

  typedef struct packed {
    logic        bad;
    logic        valid;
    row_source_e source;
    row_t        row;
  } row_entry_t;

  // fuse records, one per spare row at fuse word 2 * bank + spare
  localparam int unsigned FuseAddrWidth = 7;
  localparam int unsigned FuseDataWidth = 16;
  localparam int unsigned FuseCheckWidth = 9;
  localparam int unsigned FusePayloadWidth = 7;
  localparam int unsigned FuseTimeout = 256;

  typedef logic [FuseAddrWidth-1:0] fuse_addr_t;
  typedef logic [FuseDataWidth-1:0] fuse_word_t;

  typedef enum logic [1:0] {
    FuseKindBlank  = 2'b00,
    FuseKindUnused = 2'b01,
    FuseKindMap    = 2'b10,
    FuseKindBad    = 2'b11
  } fuse_kind_e;

  // record bits 15:7 check, 6:2 row, 1:0 kind; the low check bits are the payload
  // xor the fuse word address, the top two are its parity and the inverse
  function automatic logic [FuseCheckWidth-1:0] fuse_check(fuse_addr_t addr, fuse_kind_e kind,
                                                           row_t row);
    logic [FusePayloadWidth-1:0] payload;
    payload = {row, kind};
    return {^payload, ~(^payload), payload ^ addr};
  endfunction

  function automatic fuse_word_t fuse_record(fuse_addr_t addr, fuse_kind_e kind, row_t row);
    return {fuse_check(addr, kind, row), row, kind};
  endfunction

  // fuse error reasons, carried in the syndrome field of the report
  localparam check_t FuseErrCheck = 7'd1;
  localparam check_t FuseErrDuplicate = 7'd2;
  localparam check_t FuseErrTimeout = 7'd3;

  // boot phases; the power phase runs first but keeps the next free code
  typedef enum logic [2:0] {
    BootClear  = 3'd0,
    BootFuse   = 3'd1,
    BootTest   = 3'd2,
    BootAssign = 3'd3,
    BootDone   = 3'd4,
    BootPower  = 3'd5
  } boot_phase_e;

  localparam int unsigned BootCountWidth = 8;
  localparam int unsigned BootCyclesWidth = 32;

  typedef struct packed {
    boot_phase_e                phase;
    logic                       test_run;
    logic [BootCountWidth-1:0]  fuse_loaded;
    logic [BootCountWidth-1:0]  fuse_refused;
    logic [BootCountWidth-1:0]  soft_rows;
    logic [BootCountWidth-1:0]  cam_banks;
    logic [BootCyclesWidth-1:0] cycles;
  } boot_status_t;

  // default march program, march c- over all backgrounds with a retention
  // pause after each solid data state
  localparam int unsigned RetentionPause = 42500;
  localparam logic [ElementIndexWidth-1:0] DefaultMarchLast = 4'd7;
  localparam logic [NumBackgrounds-1:0] DefaultMarchBackgrounds = 7'h7f;
  localparam logic [ElementIndexWidth-1:0] DefaultTteLast = 4'd6;
  localparam logic [NumBackgrounds-1:0] DefaultTteBackgrounds = 7'h03;

  localparam element_t RetentionElement = element_t'(RetentionPause << ElemPauseLsb)
      | element_t'(1 << ElemPauseBit) | element_t'(1 << ElemFirstBgBit);

  function automatic element_t default_march_element(int unsigned index);
    case (index)
      0: return 32'h0000_0090;
      1: return RetentionElement;
      2: return 32'h0000_0620;
      3: return RetentionElement;
      4: return 32'h0000_0320;
      5: return 32'h0000_0621;
      6: return 32'h0000_0321;
      7: return 32'h0000_0010;
      default: return 32'h0;
    endcase
  endfunction

  // default transparent program, march c- with one retention pause in the
  // inverse state
  function automatic element_t default_tte_element(int unsigned index);
    case (index)
      0: return 32'h0000_0090;
      1: return 32'h0000_0620;
      2: return RetentionElement;
      3: return 32'h0000_0320;
      4: return 32'h0000_0621;
      5: return 32'h0000_0321;
      6: return 32'h0000_0010;
      default: return 32'h0;
    endcase
  endfunction

  // bank power: handshake state from the request and the synchronized acknowledge
  typedef enum logic [1:0] {
    PowerOn       = 2'd0,
    PowerEntering = 2'd1,
    PowerOff      = 2'd2,
    PowerLeaving  = 2'd3
  } power_state_e;

  // what the bank map asks of a bank's power
  typedef enum logic [1:0] {
    WantOn     = 2'd0,
    WantRetain = 2'd1,
    WantOff    = 2'd2
  } power_want_e;

  localparam int unsigned PaceWidth = 16;
  localparam int unsigned PaceUnitShift = 10;
  localparam int unsigned PaceCycleWidth = PaceWidth + PaceUnitShift;
  localparam int unsigned PowerTimeoutWidth = 16;
  localparam logic [PowerTimeoutWidth-1:0] PowerTimeoutReset = 16'd1024;
  localparam logic [PowerTimeoutWidth-1:0] PowerTimeoutMin = 16'd16;

  // a ready spare or retired bank is gated no earlier than this many cycles after its role
  // changed, so that the last router write to it has landed
  localparam int unsigned PowerSettle = 4;

  // power error reasons, carried in the syndrome field of the report
  localparam check_t PowerErrTimeoutEnter = 7'd1;
  localparam check_t PowerErrTimeoutLeave = 7'd2;
  localparam check_t PowerErrRiseOn = 7'd3;
  localparam check_t PowerErrFallOff = 7'd4;
  localparam check_t PowerErrBoot = 7'd5;

  // memory test bus to the wrappers
  localparam int unsigned MaxWrappers = 8;
  localparam int unsigned MtbIdWidth = 3;
  localparam int unsigned MtbAddrWidth = 12;
  localparam int unsigned MtbDataWidth = 65;
  localparam int unsigned MtbErrWidth = 2;
  localparam int unsigned MtbErrOwnedAccess = 0;
  localparam int unsigned MtbErrReadCheck = 1;
  localparam int unsigned MtbDrainCycles = 32;
  localparam int unsigned MtbResponseLimit = 32;
  localparam int unsigned MtbAckFallLimit = 32;
  localparam int unsigned MtbRoundTripMax = 16;
  localparam logic [MemIdWidth-1:0] MemIdWrapperBase = 6'h30;

  typedef logic [MtbIdWidth-1:0] mtb_id_t;
  typedef logic [MtbAddrWidth-1:0] mtb_addr_t;
  typedef logic [MtbDataWidth-1:0] mtb_data_t;
  typedef logic [MtbErrWidth-1:0] mtb_err_t;

  typedef enum logic [1:0] {
    MtbRead       = 2'd0,
    MtbWrite      = 2'd1,
    MtbDescriptor = 2'd2,
    MtbRelease    = 2'd3
  } mtb_op_e;

  // descriptor answer: log2 words, width, log2 words per row, number and a marker bit
  localparam int unsigned DescWordsLsb = 0;
  localparam int unsigned DescWidthLsb = 4;
  localparam int unsigned DescRowLsb = 11;
  localparam int unsigned DescNumberLsb = 15;
  localparam int unsigned DescMarkerBit = 18;
  localparam int unsigned WrapLog2Width = 4;
  localparam int unsigned WrapWidthWidth = 7;

  function automatic mtb_data_t wrap_descriptor(
      logic [WrapLog2Width-1:0] words_log2, logic [WrapWidthWidth-1:0] width,
      logic [WrapLog2Width-1:0] row_log2, mtb_id_t number);
    mtb_data_t value;
    value = '0;
    value[DescWordsLsb+:WrapLog2Width] = words_log2;
    value[DescWidthLsb+:WrapWidthWidth] = width;
    value[DescRowLsb+:WrapLog2Width] = row_log2;
    value[DescNumberLsb+:MtbIdWidth] = number;
    value[DescMarkerBit] = 1'b1;
    return value;
  endfunction

  // geometry of the wrapper under test, as the engines take it at run time
  typedef struct packed {
    logic [WrapLog2Width-1:0]  words_log2;
    logic [WrapWidthWidth-1:0] width;
    logic [WrapLog2Width-1:0]  row_log2;
  } mtb_geometry_t;

  // wrapper protocol error reasons, carried in the syndrome field of the report
  localparam check_t WrapErrTimeout = 7'd1;
  localparam check_t WrapErrStray = 7'd2;
  localparam check_t WrapErrDescriptor = 7'd3;
  localparam check_t WrapErrAckEarly = 7'd4;
  localparam check_t WrapErrAckLate = 7'd5;
  localparam check_t WrapErrOwnedAccess = 7'd6;

  // wrapper test configuration, a global shadow value per wrapper
  localparam int unsigned WrapDeadlineWidth = 16;
  localparam int unsigned WrapGrantTimeoutWidth = 16;
  localparam logic [WrapGrantTimeoutWidth-1:0] WrapGrantTimeoutReset = 16'd1024;

  typedef enum logic [1:0] {
    WrapOff         = 2'd0,
    WrapMarch       = 2'd1,
    WrapTransparent = 2'd2
  } wrap_mode_e;

  typedef struct packed {
    wrap_mode_e                   mode;
    logic                         skip_pause;
    logic [WrapDeadlineWidth-1:0] deadline;
  } wrap_cfg_t;

  // global configuration committed through the shadow registers
  localparam int unsigned ScrubIntervalWidth = 24;
  localparam int unsigned CamEntries = 16;

  typedef struct packed {
    logic rotation_enable;
    logic tte_enable;
    logic scrub_enable;
    element_t [MaxElements-1:0] march_program;
    logic [ElementIndexWidth-1:0] march_last;
    logic [NumBackgrounds-1:0] march_backgrounds;
    element_t [MaxElements-1:0] tte_program;
    logic [ElementIndexWidth-1:0] tte_last;
    logic [NumBackgrounds-1:0] tte_backgrounds;
    logic [ScrubIntervalWidth-1:0] scrub_interval;
    logic gate_spares;
    logic gate_retired;
    logic [PaceWidth-1:0] pace;
    logic [PowerTimeoutWidth-1:0] power_timeout;
    wrap_cfg_t [MaxWrappers-1:0] wrap;
    logic [WrapGrantTimeoutWidth-1:0] wrap_grant_timeout;
  } global_cfg_t;
  localparam int unsigned SlotSeqWidth = 16;

  // bin map of a slot: coarse bins of 500 ps << coarse, and with zoom a window of fine bins of
  // 62.5 ps << fine from the window start, all in units of 62.5 ps
  localparam int unsigned FineTimeWidth = 3;
  localparam int unsigned TimeWidth = BinIndexWidth + FineTimeWidth;
  localparam int unsigned MapShiftWidth = 2;
  localparam int unsigned CoarseBins = 4096;

  typedef logic [FineTimeWidth-1:0] fine_time_t;
  typedef logic [TimeWidth-1:0] evt_time_t;
  typedef logic [MapShiftWidth-1:0] map_shift_t;

  typedef struct packed {
    evt_time_t  window;
    map_shift_t fine;
    logic       zoom;
    map_shift_t coarse;
  } bin_map_t;

  localparam int unsigned BinMapWidth = $bits(bin_map_t);
  localparam bin_map_t BinMapReset = '0;

  // the window start as the map uses it, its low fine bits zero
  function automatic evt_time_t map_window(bin_map_t map);
    return map.window & ~((evt_time_t'(1) << map.fine) - 1'b1);
  endfunction

  function automatic int unsigned hist_words(hist_len_e length);
    case (length)
      Len1024: return 256;
      Len2048: return 512;
      default: return 1024;
    endcase
  endfunction

endpackage
