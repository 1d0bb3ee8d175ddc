module tb_regs_boot #(
    parameter int unsigned NumChannels = 16
);
  import pcs_pkg::*;

  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam int unsigned RowMapWords = (NumBanks + 1) / 2;
  localparam int unsigned AlarmLatency = 16;
  localparam int unsigned Rounds = 24;

  // byte offsets of the interface specification, typed in here
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegBootStatus = 12'h034;
  localparam logic [11:0] RegBootFuse = 12'h038;
  localparam logic [11:0] RegBootRepair = 12'h03C;
  localparam logic [11:0] RegRefAddr = 12'h180;
  localparam logic [11:0] RegRefCmd = 12'h18C;
  localparam logic [11:0] RegRefRstatus = 12'h198;
  localparam logic [11:0] RegBootCycles = 12'h1A0;
  localparam logic [11:0] RegBootRetired0 = 12'h1A4;
  localparam logic [11:0] RegBootRetired1 = 12'h1A8;
  localparam logic [11:0] RegAlarmStatus = 12'h600;
  localparam logic [11:0] RegAlarmEnable = 12'h604;
  localparam logic [11:0] RegIrqStatus = 12'h608;
  localparam logic [11:0] RegFaultForce = 12'h610;
  localparam logic [11:0] RegFifoStatus = 12'h614;
  localparam logic [11:0] RegFifoHead = 12'h61C;
  localparam logic [11:0] RegFifoPop = 12'h620;
  localparam logic [11:0] RegCountClear = 12'h624;
  localparam logic [11:0] RegErrCount = 12'h640;
  localparam logic [11:0] RegErrThresh = 12'h680;
  localparam logic [11:0] RegCamStatus = 12'h840;
  localparam logic [11:0] RegRowMap = 12'h880;
  localparam int unsigned ClassFuse = 11;
  localparam int unsigned ClassScrubFix = 10;
  localparam int unsigned BitFuse = 7;
  localparam int unsigned BitForced = 6;
  localparam logic [1:0] CodeOk = 2'b01;
  localparam logic [1:0] CodeFault = 2'b10;

  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [1:0] fault;
  logic irq;
  int unsigned errors = 0;
  longint cycle = 0;

  // boot results as the boot controller would drive them
  logic init_done;
  logic ref_init_done;
  logic boot_done;
  boot_status_t boot_status;
  logic [NumBanks-1:0] boot_retired;
  logic entry_bad[NumBanks][SpareRows];
  logic entry_valid[NumBanks][SpareRows];
  logic entry_soft[NumBanks][SpareRows];
  logic [4:0] entry_row[NumBanks][SpareRows];

  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_inject_if inject_bus ();
  pcs_log_if log_bus ();
  pcs_role_if #(
      .NumBanks(NumBanks),
      .NumChannels(NumChannels)
  ) role_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  pcs_rowmap_if #(.NumBanks(NumBanks)) rowmap_bus ();
  pcs_stat_if stat_bus[NumChannels] ();
  pcs_wrap_if wrap_bus ();
  pcs_ref_if ref_bus ();
  pcs_err_if report_bus[2] ();

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("FAIL regs_boot: watchdog");
      $fatal(1, "watchdog");
    end
  end

  pcs_regs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .ref_init_done_i(ref_init_done),
      .boot_done_i    (boot_done),
      .boot_status_i  (boot_status),
      .boot_retired_i (boot_retired),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .tte_status_i   ('0),
      .scrub_status_i ('0),
      .cam_valid_i    ('0),
      .cam_bank_i     ('0),
      .cam_word_i     ('0),
      .cfg            (cfg_bus),
      .inject         (inject_bus),
      .log            (log_bus),
      .role           (role_bus),
      .power          (power_bus),
      .rowmap         (rowmap_bus),
      .stat           (stat_bus),
      .wrap           (wrap_bus),
      .ref_port       (ref_bus)
  );

  pcs_err_log #(
      .NumSources(2)
  ) u_err_log (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .power_alarm_i(1'b0),
      .report       (report_bus),
      .log          (log_bus),
      .fault_o      (fault),
      .irq_o        (irq)
  );

  // fuse reports on source 0, source 1 quiet
  logic report_valid;
  err_class_e report_class;
  mem_id_t report_mem;
  ref_addr_t report_addr;
  check_t report_syndrome;

  assign report_bus[0].valid = report_valid;
  assign report_bus[0].err_class = report_class;
  assign report_bus[0].mem = report_mem;
  assign report_bus[0].addr = report_addr;
  assign report_bus[0].syndrome = report_syndrome;
  assign report_bus[1].valid = 1'b0;
  assign report_bus[1].err_class = ErrBankCe;
  assign report_bus[1].mem = '0;
  assign report_bus[1].addr = '0;
  assign report_bus[1].syndrome = '0;

  // row-repair table, built field by field
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < SpareRows; spare++) begin
        rowmap_bus.entry[bank][spare].bad = entry_bad[bank][spare];
        rowmap_bus.entry[bank][spare].valid = entry_valid[bank][spare];
        rowmap_bus.entry[bank][spare].source = entry_soft[bank][spare] ? RowSourceSoft : RowSourceFuse;
        rowmap_bus.entry[bank][spare].row = entry_row[bank][spare];
      end
    end
  end

  // quiet surroundings
  assign cfg_bus.boundary = '0;
  assign role_bus.role = '0;
  assign role_bus.owner = '0;
  assign role_bus.draining = '0;
  assign role_bus.queued = '0;
  assign role_bus.cleared = '0;
  assign role_bus.suspect = '0;
  assign role_bus.test_seq = '0;
  assign role_bus.armed_valid = 1'b0;
  assign role_bus.armed_bank = '0;
  assign role_bus.no_spare = 1'b0;
  assign role_bus.tests_done = '0;
  assign role_bus.in_slot = '0;
  assign role_bus.enable = '0;
  assign role_bus.length = '0;
  assign role_bus.bin_map = '0;
  assign role_bus.accum_valid = '0;
  assign role_bus.accum_bank = '0;
  assign role_bus.slot_seq = '0;
  assign role_bus.overruns = '0;
  assign role_bus.power_suspect = '0;
  assign role_bus.waking = '0;
  assign role_bus.chosen_valid = 1'b0;
  assign role_bus.chosen_bank = '0;
  assign role_bus.pace_cycles = '0;
  assign role_bus.slot_measured = 1'b0;
  assign role_bus.slot_cycles = '0;
  assign role_bus.wake_fails = '0;
  assign power_bus.want = '0;
  assign power_bus.state = '0;
  assign power_bus.ret = '0;
  assign power_bus.on = '1;
  assign power_bus.fault = '0;
  assign power_bus.boot_done = 1'b1;
  assign power_bus.boot_dead = '0;
  assign power_bus.gatings = '0;
  assign power_bus.wakes = '0;
  assign power_bus.errors = '0;
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_stat
    assign stat_bus[channel].accepted = '0;
    assign stat_bus[channel].rejected = '0;
    assign stat_bus[channel].poison_hits = '0;
  end
  assign wrap_bus.status = '0;
  assign wrap_bus.done = '0;
  assign wrap_bus.fails = '0;
  assign wrap_bus.last_fail = '0;
  assign wrap_bus.errors = '0;
  assign wrap_bus.active = '0;
  assign wrap_bus.busy = 1'b0;
  assign wrap_bus.owned = 1'b0;
  assign wrap_bus.owned_id = '0;
  assign inject_bus.bank_wr_fired = 1'b0;
  assign inject_bus.bank_rd_fired = 1'b0;
  assign inject_bus.ref_wr_fired  = 1'b0;
  assign inject_bus.ref_rd_fired  = 1'b0;

  // reference store stand-in: every request granted at once, a read answered a cycle later
  int unsigned ref_writes = 0;
  int unsigned ref_reads = 0;
  logic ref_answer_q;

  assign ref_bus.wr_gnt = ref_bus.wr_req;
  assign ref_bus.wr_drop = 1'b0;
  assign ref_bus.rd_gnt = ref_bus.rd_req;
  assign ref_bus.rsp_valid = ref_answer_q;
  assign ref_bus.rsp_word = '0;
  assign ref_bus.rsp_data = '0;
  assign ref_bus.rsp_state = WsClean;
  assign ref_bus.rsp_syndrome = '0;

  always @(posedge clk) begin
    ref_answer_q <= rst_n && ref_bus.rd_req;
    if (rst_n && ref_bus.wr_req) ref_writes++;
    if (rst_n && ref_bus.rd_req) ref_reads++;
  end

  function automatic void fail(string text);
    errors++;
    $display("error at cycle %0d: %s", cycle, text);
  endfunction

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobes, output logic [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (pready !== 1'b1 && waits < 200);
    if (pready !== 1'b1) fail($sformatf("access to 0x%03x never completed", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobes = 4'hf);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strobes, unused, err);
    if (err) fail($sformatf("write of 0x%08x to 0x%03x answered pslverr", data, addr));
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strobes, input string what);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strobes, unused, err);
    if (!err) fail($sformatf("%s: write to 0x%03x gave no pslverr", what, addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input string what, input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("%s: read of 0x%03x answered pslverr", what, addr));
    else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, data & mask, expected & mask));
    end
  endtask

  task automatic read_refused(input logic [11:0] addr, input string what);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (!err) fail($sformatf("%s: read of 0x%03x gave no pslverr", what, addr));
  endtask

  task automatic report(input err_class_e error_class, input int unsigned mem,
                        input int unsigned addr, input int unsigned syndrome);
    @(negedge clk);
    report_valid = 1'b1;
    report_class = error_class;
    report_mem = mem_id_t'(mem);
    report_addr = ref_addr_t'(addr);
    report_syndrome = check_t'(syndrome);
    @(negedge clk);
    report_valid = 1'b0;
  endtask

  task automatic expect_fault(input logic [1:0] code, input string what);
    int waited;
    waited = 0;
    while (fault !== code && waited <= AlarmLatency) begin
      @(negedge clk);
      waited++;
    end
    if (fault !== code) begin
      fail($sformatf("%s: fault_o %b after %0d cycles, expected %b", what, fault, waited, code));
    end
  endtask

  task automatic hold_fault(input logic [1:0] code, input int unsigned cycles, input string what);
    repeat (cycles) begin
      @(negedge clk);
      if (fault !== code) begin
        fail($sformatf("%s: fault_o %b, expected %b", what, fault, code));
        break;
      end
    end
  endtask

  // expected register values from the field tables of the specification
  function automatic logic [31:0] expected_boot_status();
    return 32'(boot_status.phase) | (32'(boot_status.test_run) << 3) | (32'(boot_done) << 4);
  endfunction

  function automatic logic [31:0] expected_boot_fuse();
    return 32'(boot_status.fuse_loaded) | (32'(boot_status.fuse_refused) << 8);
  endfunction

  function automatic logic [31:0] expected_boot_repair();
    int unsigned retired = 0;
    for (int bank = 0; bank < NumBanks; bank++) retired += boot_retired[bank];
    return 32'(boot_status.soft_rows) | (32'(boot_status.cam_banks) << 8) | (retired << 16);
  endfunction

  function automatic logic [31:0] expected_retired(int unsigned word);
    logic [31:0] value = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank / 32 == word) value[bank%32] = boot_retired[bank];
    end
    return value;
  endfunction

  function automatic logic [31:0] expected_row_map(int unsigned word);
    logic [31:0] value = '0;
    for (int half = 0; half < 2; half++) begin
      int bank = 2 * word + half;
      if (bank >= NumBanks) continue;
      for (int spare = 0; spare < SpareRows; spare++) begin
        logic [7:0] field;
        field = {
          entry_bad[bank][spare],
          entry_valid[bank][spare],
          entry_soft[bank][spare],
          entry_row[bank][spare]
        };
        value |= 32'(field) << (16 * half + 8 * spare);
      end
    end
    return value;
  endfunction

  task automatic randomize_boot();
    boot_status.phase = boot_phase_e'($urandom_range(0, 5));
    boot_status.test_run = 1'($urandom());
    boot_status.fuse_loaded = 8'($urandom());
    boot_status.fuse_refused = 8'($urandom());
    boot_status.soft_rows = 8'($urandom());
    boot_status.cam_banks = 8'($urandom());
    boot_status.cycles = $urandom();
    boot_done = 1'($urandom());
    init_done = 1'($urandom());
    for (int bank = 0; bank < NumBanks; bank++) begin
      boot_retired[bank] = ($urandom_range(0, 3) == 0);
      for (int spare = 0; spare < SpareRows; spare++) begin
        entry_bad[bank][spare]   = 1'($urandom());
        entry_valid[bank][spare] = 1'($urandom());
        entry_soft[bank][spare]  = 1'($urandom());
        entry_row[bank][spare]   = 5'($urandom());
      end
    end
  endtask

  task automatic clear_boot();
    boot_status = '0;
    boot_done = 1'b0;
    boot_retired = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < SpareRows; spare++) begin
        entry_bad[bank][spare]   = 1'b0;
        entry_valid[bank][spare] = 1'b0;
        entry_soft[bank][spare]  = 1'b0;
        entry_row[bank][spare]   = '0;
      end
    end
  endtask

  task automatic check_boot_registers(input string what);
    read_expect(RegBootStatus, expected_boot_status(), {what, ": BOOT_STATUS"});
    read_expect(RegBootFuse, expected_boot_fuse(), {what, ": BOOT_FUSE"});
    read_expect(RegBootRepair, expected_boot_repair(), {what, ": BOOT_REPAIR"});
    read_expect(RegBootCycles, boot_status.cycles, {what, ": BOOT_CYCLES"});
    read_expect(RegBootRetired0, expected_retired(0), {what, ": BOOT_RETIRED0"});
    read_expect(RegBootRetired1, expected_retired(1), {what, ": BOOT_RETIRED1"});
    read_expect(RegStatus, 32'(init_done), {what, ": STATUS.init_done"}, 32'h1);
    for (int word = 0; word < RowMapWords; word++) begin
      read_expect(RegRowMap + 12'(4 * word), expected_row_map(word), $sformatf(
                  "%s: ROW_MAP[%0d]", what, word));
    end
  endtask

  // every read-only boot register refuses writes, whatever the strobes, and keeps its value
  task automatic check_read_only();
    logic [11:0] addrs[$];
    logic [3:0] strobe_list[3] = '{4'hf, 4'h1, 4'h0};
    addrs = '{
        RegBootStatus,
        RegBootFuse,
        RegBootRepair,
        RegBootCycles,
        RegBootRetired0,
        RegBootRetired1
    };
    for (int word = 0; word < RowMapWords; word++) addrs.push_back(RegRowMap + 12'(4 * word));
    foreach (addrs[i]) begin
      foreach (strobe_list[k]) begin
        write_refused(addrs[i], 32'($urandom()), strobe_list[k], $sformatf(
                      "read-only 0x%03x with pstrb %b", addrs[i], strobe_list[k]));
      end
    end
    check_boot_registers("after refused writes");
    read_expect(RegAlarmEnable, 32'h7ff, "ALARM_ENABLE after refused writes");
    read_expect(RegErrThresh + 12'(4 * ClassFuse), 32'h0, "ERR_THRESH[11] after refused writes");
  endtask

  initial begin
    string name;
    int unsigned writes_before;
    int unsigned reads_before;

    name = "regs_boot";
    // a test list row may run the bench under another name, such as a second build size
    void'($value$plusargs("name=%s", name));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    report_valid = 1'b0;
    report_class = ErrBankCe;
    report_mem = '0;
    report_addr = '0;
    report_syndrome = '0;
    init_done = 1'b0;
    ref_init_done = 1'b0;
    clear_boot();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // reset values
    check_boot_registers("reset");
    read_expect(RegAlarmEnable, 32'h7ff, "ALARM_ENABLE reset, eleven alarm bits");
    read_expect(RegAlarmStatus, 32'h0, "ALARM_STATUS reset");
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h0, "ERR_COUNT[11] reset");
    read_expect(RegErrThresh + 12'(4 * ClassFuse), 32'h0, "ERR_THRESH[11] reset");
    read_expect(RegCamStatus, 32'h10, "CAM_STATUS reset");

    // map edges: unused words beside the boot words and beyond the row map are refused
    read_refused(RegRefRstatus + 12'h4, "word between REF_RSTATUS and BOOT_CYCLES");
    for (int word = 107; word < 112; word++)
    read_refused(12'(4 * word), "word after BOOT_RETIRED1");
    for (int word = RowMapWords; word < 32; word++) begin
      read_refused(RegRowMap + 12'(4 * word), $sformatf("ROW_MAP[%0d] beyond the banks", word));
    end
    read_refused(RegRowMap - 12'h4, "word before ROW_MAP");

    // the reference window opens with the reference clear, not with boot
    write_ok(RegRefAddr, 32'd12);
    writes_before = ref_writes;
    write_refused(RegRefCmd, 32'h1, 4'hf, "REF_CMD before the reference clear ends");
    write_refused(RegRefCmd, 32'h2, 4'hf, "REF_CMD read before the reference clear ends");
    if (ref_writes != writes_before) fail("a refused REF_CMD reached the reference store");
    ref_init_done = 1'b1;
    @(negedge clk);
    reads_before = ref_reads;
    write_ok(RegRefCmd, 32'h1);
    write_ok(RegRefCmd, 32'h2);
    if (ref_writes != writes_before + 1 || ref_reads != reads_before + 1) begin
      fail($sformatf(
           "REF_CMD during boot: %0d writes and %0d reads reached the store",
           ref_writes - writes_before,
           ref_reads - reads_before
           ));
    end
    read_expect(RegStatus, 32'h0, "STATUS.init_done while boot runs", 32'h1);
    read_expect(RegBootStatus, 32'h0, "BOOT_STATUS while boot runs");

    // every field in its place
    for (int round = 0; round < Rounds; round++) begin
      randomize_boot();
      repeat (2) @(negedge clk);
      check_boot_registers($sformatf("round %0d", round));
    end
    check_read_only();

    // boot done and init done are separate inputs
    clear_boot();
    init_done = 1'b1;
    boot_status.phase = BootDone;
    boot_done = 1'b1;
    repeat (2) @(negedge clk);
    read_expect(RegBootStatus, 32'h14, "BOOT_STATUS when boot is done without a test");
    init_done = 1'b0;
    @(negedge clk);
    read_expect(RegBootStatus, 32'h14, "BOOT_STATUS.done follows boot_done_i alone");
    read_expect(RegStatus, 32'h0, "STATUS.init_done follows init_done_i", 32'h1);
    init_done = 1'b1;
    repeat (20) @(negedge clk);
    if (fault !== CodeOk) fail($sformatf("fault_o %b after initialization with no alarm", fault));

    // fuse alarm: set by a fuse report, enabled at reset, masked, cleared by W1C
    report(ErrFuse, 5, 11, FuseErrCheck);
    expect_fault(CodeFault, "fuse report");
    read_expect(RegAlarmStatus, 32'h1 << BitFuse, "ALARM_STATUS after a fuse report");
    read_expect(RegIrqStatus, 32'h1, "IRQ_STATUS alarm bit after a fuse report", 32'h1);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h1, "ERR_COUNT[11] after a fuse report");
    read_expect(RegFifoStatus, 32'h1, "FIFO_STATUS with the fuse report");
    read_expect(RegFifoHead, {1'b1, 7'(FuseErrCheck), 14'd11, 6'd5, 4'(ClassFuse)},
                "FIFO_HEAD of the fuse report");
    write_ok(RegAlarmEnable, 32'hffff_ff7f);
    read_expect(RegAlarmEnable, 32'h77f, "ALARM_ENABLE with bit 7 clear");
    expect_fault(CodeOk, "fuse alarm masked");
    hold_fault(CodeOk, 20, "fuse alarm masked");
    write_ok(RegAlarmEnable, 32'h7ff);
    expect_fault(CodeFault, "fuse alarm enabled again");
    write_ok(RegAlarmStatus, 32'hffff_ff7f);
    read_expect(RegAlarmStatus, 32'h1 << BitFuse, "ALARM_STATUS after W1C of the other bits");
    write_ok(RegAlarmStatus, 32'h80, 4'h0);
    read_expect(RegAlarmStatus, 32'h1 << BitFuse, "ALARM_STATUS after W1C with pstrb 0");
    write_ok(RegAlarmStatus, 32'h80, 4'h1);
    read_expect(RegAlarmStatus, 32'h0, "ALARM_STATUS after W1C of bit 7");
    expect_fault(CodeOk, "fuse alarm cleared");
    write_ok(RegIrqStatus, 32'h1f);
    write_ok(RegFifoPop, 32'h1);

    // a masked fuse alarm sets its status bit but not the alarm interrupt
    write_ok(RegAlarmEnable, 32'h77f);
    report(ErrFuse, 2, 4, FuseErrTimeout);
    repeat (8) @(negedge clk);
    read_expect(RegAlarmStatus, 32'h1 << BitFuse, "ALARM_STATUS of a masked fuse report");
    read_expect(RegIrqStatus, 32'h0, "IRQ_STATUS alarm bit of a masked fuse report", 32'h1);
    hold_fault(CodeOk, 4, "masked fuse report");
    write_ok(RegAlarmEnable, 32'h7ff);
    expect_fault(CodeFault, "enabling a set fuse alarm");
    write_ok(RegAlarmStatus, 32'h7ff);
    expect_fault(CodeOk, "all alarms cleared");
    write_ok(RegIrqStatus, 32'h1f);
    write_ok(RegFifoPop, 32'h1);

    // forced fault beside the fuse alarm: bit 6 only, each cleared on its own
    write_ok(RegFaultForce, 32'h1);
    expect_fault(CodeFault, "FAULT_FORCE");
    read_expect(RegAlarmStatus, 32'h1 << BitForced, "ALARM_STATUS with FAULT_FORCE");
    report(ErrFuse, 0, 0, FuseErrDuplicate);
    repeat (8) @(negedge clk);
    read_expect(RegAlarmStatus, (32'h1 << BitForced) | (32'h1 << BitFuse),
                "ALARM_STATUS with FAULT_FORCE and a fuse report");
    write_ok(RegAlarmStatus, 32'h80);
    read_expect(RegAlarmStatus, 32'h1 << BitForced, "ALARM_STATUS after W1C of the fuse bit");
    write_ok(RegAlarmEnable, 32'h7bf);
    hold_fault(CodeOk, 20, "forced alarm masked, fuse bit clear");
    write_ok(RegFaultForce, 32'h0);
    write_ok(RegAlarmStatus, 32'h40);
    write_ok(RegAlarmEnable, 32'h7ff);
    read_expect(RegAlarmStatus, 32'h0, "ALARM_STATUS after both clears");
    hold_fault(CodeOk, 20, "no alarm");
    write_ok(RegIrqStatus, 32'h1f);
    write_ok(RegFifoPop, 32'h1);

    // fuse counter and threshold
    write_ok(RegCountClear, 32'hffff);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h0, "ERR_COUNT[11] after COUNT_CLEAR");
    write_ok(RegErrThresh + 12'(4 * ClassFuse), 32'hffff_0003);
    read_expect(RegErrThresh + 12'(4 * ClassFuse), 32'h3, "ERR_THRESH[11]");
    report(ErrFuse, 1, 2, FuseErrCheck);
    report(ErrFuse, 1, 3, FuseErrCheck);
    repeat (8) @(negedge clk);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h2, "ERR_COUNT[11] below the threshold");
    read_expect(RegIrqStatus, 32'h0, "IRQ_STATUS threshold bit below the threshold", 32'h4);
    report(ErrFuse, 1, 4, FuseErrCheck);
    repeat (8) @(negedge clk);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h3, "ERR_COUNT[11] at the threshold");
    read_expect(RegIrqStatus, 32'h4, "IRQ_STATUS threshold bit at the threshold", 32'h4);
    read_expect(RegErrCount + 12'(4 * ClassScrubFix), 32'h0, "ERR_COUNT[10] beside class 11");
    write_ok(RegCountClear, 32'h1 << ClassScrubFix);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h3, "ERR_COUNT[11] after clearing class 10");
    write_ok(RegCountClear, 32'h1 << ClassFuse, 4'h1);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h3,
                "ERR_COUNT[11] after COUNT_CLEAR, pstrb 1");
    write_ok(RegCountClear, 32'h1 << ClassFuse, 4'h2);
    read_expect(RegErrCount + 12'(4 * ClassFuse), 32'h0, "ERR_COUNT[11] after its COUNT_CLEAR");
    write_ok(RegErrThresh + 12'(4 * ClassFuse), 32'h0);
    write_ok(RegAlarmStatus, 32'h7ff);
    write_ok(RegIrqStatus, 32'h1f);

    // reset brings the fuse alarm enable back
    write_ok(RegAlarmEnable, 32'h0);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    read_expect(RegAlarmEnable, 32'h7ff, "ALARM_ENABLE after a second reset");

    $display("%s: %0d banks, %0d row-map words, %0d rounds of boot values, %0d errors", name,
             NumBanks, RowMapWords, Rounds, errors);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1, "register boot test failed");
    end
  end

endmodule
