module tb_regs_wrap #(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumWrappers = 4
);
  import pcs_pkg::*;

  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam int unsigned AlarmLatency = 16;
  localparam int unsigned Rounds = 30;
  localparam int unsigned Blocks = 8;

  // byte offsets and fields of the interface specification, typed in here
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCommit = 12'h010;
  localparam logic [11:0] RegChActiveMap = 12'h940;
  localparam logic [11:0] RegWrapGrantTimeout = 12'h9F0;
  localparam logic [11:0] RegWrapInfo = 12'h9F4;
  localparam logic [11:0] RegWrap = 12'hA00;
  localparam logic [11:0] WrapStride = 12'h020;
  localparam logic [11:0] OffMode = 12'h00;
  localparam logic [11:0] OffDeadline = 12'h04;
  localparam logic [11:0] OffStatus = 12'h08;
  localparam logic [11:0] OffDone = 12'h0C;
  localparam logic [11:0] OffFails = 12'h10;
  localparam logic [11:0] OffLastFail = 12'h14;
  localparam logic [11:0] OffErrors = 12'h18;
  localparam logic [11:0] OffActive = 12'h1C;
  localparam logic [11:0] RegAlarmStatus = 12'h600;
  localparam logic [11:0] RegAlarmEnable = 12'h604;
  localparam logic [11:0] RegIrqStatus = 12'h608;
  localparam logic [11:0] RegIrqEnable = 12'h60C;
  localparam logic [11:0] RegFifoStatus = 12'h614;
  localparam logic [11:0] RegFifoHead = 12'h61C;
  localparam logic [11:0] RegFifoPop = 12'h620;
  localparam logic [11:0] RegCountClear = 12'h624;
  localparam logic [11:0] RegErrCount = 12'h640;
  localparam logic [11:0] RegErrThresh = 12'h680;
  localparam logic [31:0] GrantTimeoutReset = 32'h400;
  localparam logic [31:0] AlarmEnableReset = 32'h7ff;
  localparam logic [31:0] StatusMask = 32'h000f_ff3f;
  localparam logic [31:0] LastFailMask = 32'h8000_0fff;
  localparam logic [31:0] ActiveMask = 32'hffff_0007;
  localparam int unsigned ClassWrapRead = 13;
  localparam int unsigned ClassWrapProtocol = 14;
  localparam int unsigned ClassWrapOverdue = 15;
  localparam int unsigned BitWrapper = 9;
  localparam int unsigned BitOverdue = 10;
  localparam int unsigned MemoryWrapperBase = 6'h30;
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
  int unsigned checks = 0;
  longint cycle = 0;
  string name;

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
  pcs_err_if report_bus[1] ();

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $display("FAIL %s: watchdog", name);
      $fatal(1, "watchdog");
    end
  end

  // wrapper status as the controller would drive it
  logic [NumChannels-1:0] boundary;
  logic [MaxWrappers-1:0][31:0] status;
  logic [MaxWrappers-1:0][31:0] done;
  logic [MaxWrappers-1:0][31:0] fails;
  logic [MaxWrappers-1:0][31:0] last_fail;
  logic [MaxWrappers-1:0][31:0] wrap_errors;
  logic [MaxWrappers-1:0][31:0] active;
  logic busy;
  logic owned;
  mtb_id_t owned_id;

  // shadow values the specification says the registers hold
  logic [31:0] mode_expected[MaxWrappers];
  logic [31:0] deadline_expected[MaxWrappers];
  logic [31:0] timeout_expected;

  pcs_regs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks),
      .NumWrappers(NumWrappers)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (1'b1),
      .ref_init_done_i(1'b1),
      .boot_done_i    (1'b1),
      .boot_status_i  ('0),
      .boot_retired_i ('0),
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
      .NumSources(1)
  ) u_err_log (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (1'b1),
      .power_alarm_i(1'b0),
      .report       (report_bus),
      .log          (log_bus),
      .fault_o      (fault),
      .irq_o        (irq)
  );

  // wrapper reports on the only source, as the controller's report port sends them
  logic report_valid;
  err_class_e report_class;
  mem_id_t report_mem;
  check_t report_syndrome;

  assign report_bus[0].valid = report_valid;
  assign report_bus[0].err_class = report_class;
  assign report_bus[0].mem = report_mem;
  assign report_bus[0].addr = '0;
  assign report_bus[0].syndrome = report_syndrome;

  assign wrap_bus.status = status;
  assign wrap_bus.done = done;
  assign wrap_bus.fails = fails;
  assign wrap_bus.last_fail = last_fail;
  assign wrap_bus.errors = wrap_errors;
  assign wrap_bus.active = active;
  assign wrap_bus.busy = busy;
  assign wrap_bus.owned = owned;
  assign wrap_bus.owned_id = owned_id;
  assign cfg_bus.boundary = boundary;

  // quiet surroundings
  assign role_bus.role = '0;
  assign role_bus.owner = '0;
  assign role_bus.draining = '0;
  assign role_bus.queued = '0;
  assign role_bus.cleared = '0;
  assign role_bus.test_seq = '0;
  assign role_bus.under_test = '0;
  assign role_bus.test_engine = '0;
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
  assign role_bus.suspect = '0;
  assign role_bus.chosen_valid = 1'b0;
  assign role_bus.chosen_bank = '0;
  assign role_bus.armed_valid = 1'b0;
  assign role_bus.armed_bank = '0;
  assign role_bus.no_spare = 1'b0;
  assign role_bus.tests_done = '0;
  assign role_bus.pace_cycles = '0;
  assign role_bus.slot_measured = 1'b0;
  assign role_bus.slot_cycles = '0;
  assign role_bus.wake_fails = '0;
  assign power_bus.state = '0;
  assign power_bus.ret = '0;
  assign power_bus.on = '1;
  assign power_bus.fault = '0;
  assign power_bus.want = '0;
  assign power_bus.boot_done = 1'b1;
  assign power_bus.boot_dead = '0;
  assign power_bus.gatings = '0;
  assign power_bus.wakes = '0;
  assign power_bus.errors = '0;
  assign rowmap_bus.entry = '0;
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_stat
    assign stat_bus[channel].accepted = '0;
    assign stat_bus[channel].rejected = '0;
    assign stat_bus[channel].poison_hits = '0;
  end
  assign inject_bus.bank_wr_fired = 1'b0;
  assign inject_bus.bank_rd_fired = 1'b0;
  assign inject_bus.ref_wr_fired = 1'b0;
  assign inject_bus.ref_rd_fired = 1'b0;
  assign ref_bus.wr_gnt = ref_bus.wr_req;
  assign ref_bus.wr_drop = 1'b0;
  assign ref_bus.rd_gnt = 1'b0;
  assign ref_bus.rsp_valid = 1'b0;
  assign ref_bus.rsp_word = '0;
  assign ref_bus.rsp_data = '0;
  assign ref_bus.rsp_state = WsClean;
  assign ref_bus.rsp_syndrome = '0;

  function automatic void fail(string text);
    errors++;
    $display("error at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_equal(string what, longint unsigned seen, longint unsigned wanted);
    checks++;
    if (seen !== wanted) fail($sformatf("%s: 0x%0x, expected 0x%0x", what, seen, wanted));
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
    checks++;
    if (err) fail($sformatf("write of 0x%08x to 0x%03x answered pslverr", data, addr));
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data, input string what);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, 4'hf, unused, err);
    checks++;
    if (!err) fail($sformatf("%s: write to 0x%03x gave no pslverr", what, addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input string what, input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    checks++;
    if (err) fail($sformatf("%s: read of 0x%03x answered pslverr", what, addr));
    else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, data & mask, expected & mask));
    end
  endtask

  task automatic read_refused(input logic [11:0] addr, input string what);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    checks++;
    if (!err) fail($sformatf("%s: read of 0x%03x gave no pslverr", what, addr));
  endtask

  function automatic logic [11:0] wrap_reg(int unsigned number, logic [11:0] offset);
    return RegWrap + 12'(number) * WrapStride + offset;
  endfunction

  // a boundary of one channel, seen by the register block for one cycle
  task automatic pulse_boundary(int unsigned channel);
    @(negedge clk);
    boundary[channel] = 1'b1;
    @(negedge clk);
    boundary = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic quiet_status();
    status = '0;
    done = '0;
    fails = '0;
    last_fail = '0;
    wrap_errors = '0;
    active = '0;
    busy = 1'b0;
    owned = 1'b0;
    owned_id = '0;
  endtask

  task automatic randomize_status();
    for (int number = 0; number < MaxWrappers; number++) begin
      status[number] = $urandom();
      done[number] = $urandom();
      fails[number] = $urandom();
      last_fail[number] = $urandom();
      wrap_errors[number] = $urandom();
      active[number] = $urandom();
    end
    busy = 1'($urandom());
    owned = 1'($urandom());
    owned_id = mtb_id_t'($urandom());
  endtask

  function automatic logic [31:0] expected_info();
    logic [31:0] value = 32'(NumWrappers);
    value[8] = busy;
    value[11:9] = owned ? owned_id : 3'd0;
    value[12] = owned;
    return value;
  endfunction

  // the status words of present wrappers with their undefined bits cleared, zero for the others
  task automatic check_status(string what);
    read_expect(RegWrapInfo, expected_info(), {what, ": WRAP_INFO"});
    for (int number = 0; number < Blocks; number++) begin
      bit present = number < NumWrappers;
      read_expect(wrap_reg(number, OffStatus), present ? status[number] & StatusMask : 32'h0,
                  $sformatf("%s: WRAP_STATUS[%0d]", what, number));
      read_expect(wrap_reg(number, OffDone), present ? done[number] : 32'h0, $sformatf(
                  "%s: WRAP_DONE[%0d]", what, number));
      read_expect(wrap_reg(number, OffFails), present ? fails[number] : 32'h0, $sformatf(
                  "%s: WRAP_FAILS[%0d]", what, number));
      read_expect(wrap_reg(number, OffLastFail), present ? last_fail[number] & LastFailMask : 32'h0,
                  $sformatf("%s: WRAP_LAST_FAIL[%0d]", what, number));
      read_expect(wrap_reg(number, OffErrors), present ? wrap_errors[number] : 32'h0, $sformatf(
                  "%s: WRAP_ERRORS[%0d]", what, number));
      read_expect(wrap_reg(number, OffActive), present ? active[number] & ActiveMask : 32'h0,
                  $sformatf("%s: WRAP_ACTIVE[%0d]", what, number));
    end
  endtask

  task automatic expect_shadows(string what);
    read_expect(RegWrapGrantTimeout, timeout_expected, {what, ": WRAP_GRANT_TIMEOUT"});
    for (int number = 0; number < Blocks; number++) begin
      read_expect(wrap_reg(number, OffMode), mode_expected[number], $sformatf(
                  "%s: WRAP_MODE[%0d]", what, number));
      read_expect(wrap_reg(number, OffDeadline), deadline_expected[number], $sformatf(
                  "%s: WRAP_DEADLINE[%0d]", what, number));
    end
  endtask

  // the configuration bus carries what the last applied commit took from the shadows
  task automatic expect_in_force(string what, logic [31:0] modes[MaxWrappers],
                                 logic [31:0] deadlines[MaxWrappers], logic [31:0] timeout);
    expect_equal({what, ": cfg wrap_grant_timeout"}, cfg_bus.wrap_grant_timeout, timeout);
    for (int number = 0; number < MaxWrappers; number++) begin
      expect_equal($sformatf("%s: cfg wrap[%0d].mode", what, number), cfg_bus.wrap[number].mode,
                   modes[number][1:0]);
      expect_equal($sformatf("%s: cfg wrap[%0d].skip_pause", what, number),
                   cfg_bus.wrap[number].skip_pause, modes[number][2]);
      expect_equal($sformatf("%s: cfg wrap[%0d].deadline", what, number),
                   cfg_bus.wrap[number].deadline, deadlines[number][15:0]);
    end
  endtask

  task automatic check_reset_values(string what);
    logic [31:0] zeros[MaxWrappers];
    foreach (zeros[number]) begin
      zeros[number] = '0;
      mode_expected[number] = '0;
      deadline_expected[number] = '0;
    end
    timeout_expected = GrantTimeoutReset;
    expect_shadows(what);
    expect_in_force(what, zeros, zeros, GrantTimeoutReset);
    read_expect(RegAlarmEnable, AlarmEnableReset, {what, ": ALARM_ENABLE"});
    read_expect(RegAlarmStatus, 32'h0, {what, ": ALARM_STATUS"});
  endtask

  // words beside the wrapper registers stay out of the map
  task automatic check_unmapped();
    int unsigned refused = 0;
    for (
        int word = 32'(RegChActiveMap) / 4 + NumChannels;
        word < 32'(RegWrapGrantTimeout) / 4;
        word++
    ) begin
      read_refused(12'(4 * word), "word below WRAP_GRANT_TIMEOUT");
      write_refused(12'(4 * word), 32'h1, "word below WRAP_GRANT_TIMEOUT");
      refused++;
    end
    for (int word = 32'(RegWrapInfo) / 4 + 1; word < 32'(RegWrap) / 4; word++) begin
      read_refused(12'(4 * word), "word after WRAP_INFO");
      write_refused(12'(4 * word), 32'h1, "word after WRAP_INFO");
      refused++;
    end
    for (int word = 32'(RegWrap) / 4 + 64; word < 32'(RegWrap) / 4 + 96; word++) begin
      read_refused(12'(4 * word), "word after the wrapper blocks");
      write_refused(12'(4 * word), 32'h1, "word after the wrapper blocks");
      refused++;
    end
    $display("unmapped: %0d words around the wrapper registers refused", refused);
  endtask

  // read-only words of present wrappers refuse writes; every word of an absent wrapper takes a
  // write without pslverr and without effect
  task automatic check_write_rules();
    int unsigned refused = 0;
    int unsigned ignored = 0;
    write_refused(RegWrapInfo, 32'hffff_ffff, "WRAP_INFO");
    for (int number = 0; number < Blocks; number++) begin
      for (int offset = 0; offset < 32; offset += 4) begin
        logic [11:0] addr = wrap_reg(number, 12'(offset));
        if (number < NumWrappers) begin
          if (offset >= OffStatus) begin
            write_refused(addr, 32'hffff_ffff, $sformatf("read-only word 0x%03x", addr));
            refused++;
          end
        end else begin
          write_ok(addr, 32'hffff_ffff);
          read_expect(addr, 32'h0, $sformatf("word 0x%03x of absent wrapper %0d", addr, number));
          ignored++;
        end
      end
    end
    check_status("after the write rules");
    expect_shadows("after the write rules");
    $display("write rules: %0d read-only words refused, %0d words of absent wrappers ignored",
             refused, ignored);
  endtask

  // shadow values: strobes merge, undefined bits read zero, a grant timeout of zero is stored as
  // 0x400, and absent wrappers keep zero
  task automatic write_shadows(int unsigned round);
    logic [ 3:0] strobes;
    logic [31:0] data;
    logic [31:0] merged;
    logic [31:0] byte_mask;
    for (int number = 0; number < Blocks; number++) begin
      data = $urandom();
      strobes = (round == 0) ? 4'hf : 4'($urandom());
      for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{strobes[lane]}};
      write_ok(wrap_reg(number, OffMode), data, strobes);
      merged = ((mode_expected[number] & ~byte_mask) | (data & byte_mask)) & 32'h7;
      if (number < NumWrappers) mode_expected[number] = merged;

      data = $urandom();
      strobes = (round == 0) ? 4'hf : 4'($urandom());
      for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{strobes[lane]}};
      write_ok(wrap_reg(number, OffDeadline), data, strobes);
      merged = ((deadline_expected[number] & ~byte_mask) | (data & byte_mask)) & 32'hffff;
      if (number < NumWrappers) deadline_expected[number] = merged;
    end

    data = (round % 3 == 1) ? 32'hffff_0000 : $urandom();
    strobes = (round == 0) ? 4'hf : 4'($urandom());
    for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{strobes[lane]}};
    write_ok(RegWrapGrantTimeout, data, strobes);
    merged = ((timeout_expected & ~byte_mask) | (data & byte_mask)) & 32'hffff;
    timeout_expected = (merged == 0) ? GrantTimeoutReset : merged;
  endtask

  task automatic check_grant_timeout_zero();
    write_ok(RegWrapGrantTimeout, 32'h0000_0005);
    read_expect(RegWrapGrantTimeout, 32'h5, "WRAP_GRANT_TIMEOUT written 5");
    write_ok(RegWrapGrantTimeout, 32'hffff_0000);
    read_expect(RegWrapGrantTimeout, GrantTimeoutReset, "WRAP_GRANT_TIMEOUT written 0");
    write_ok(RegWrapGrantTimeout, 32'h0000_1200);
    write_ok(RegWrapGrantTimeout, 32'h0000_0000, 4'h2);
    read_expect(RegWrapGrantTimeout, GrantTimeoutReset, "WRAP_GRANT_TIMEOUT strobed to 0");
    write_ok(RegWrapGrantTimeout, 32'h0000_0000, 4'h0);
    read_expect(RegWrapGrantTimeout, GrantTimeoutReset, "WRAP_GRANT_TIMEOUT after pstrb 0");
    timeout_expected = GrantTimeoutReset;
  endtask

  // the wrapper shadows commit like the march program: in force at the boundary of the lowest
  // channel of the mask, and not before
  task automatic check_commit();
    int unsigned lo = (NumChannels > 5) ? 3 : 1;
    int unsigned hi = (NumChannels > 5) ? 11 : 2;
    logic [31:0] modes_before[MaxWrappers];
    logic [31:0] deadlines_before[MaxWrappers];
    logic [31:0] timeout_before;
    logic [31:0] modes_after[MaxWrappers];
    logic [31:0] deadlines_after[MaxWrappers];

    for (int number = 0; number < MaxWrappers; number++) begin
      modes_before[number] = 32'(cfg_bus.wrap[number].skip_pause) << 2 |
          32'(cfg_bus.wrap[number].mode);
      deadlines_before[number] = 32'(cfg_bus.wrap[number].deadline);
    end
    timeout_before = 32'(cfg_bus.wrap_grant_timeout);

    for (int round = 0; round < 4; round++) write_shadows(round + 1);
    // mode 3 is stored as written
    if (NumWrappers > 0) begin
      write_ok(wrap_reg(0, OffMode), 32'h7);
      mode_expected[0] = 32'h7;
    end
    expect_shadows("written, no commit");
    pulse_boundary(lo);
    expect_in_force("boundary without commit", modes_before, deadlines_before, timeout_before);

    write_ok(RegCommit, (32'h1 << lo) | (32'h1 << hi));
    read_expect(RegStatus, 32'h4, "STATUS.global_pending after COMMIT", 32'h4);
    pulse_boundary(hi);
    expect_in_force("boundary of the higher channel", modes_before, deadlines_before,
                    timeout_before);

    // a shadow written after the commit and before the boundary is taken with it
    if (NumWrappers > 0) begin
      write_ok(wrap_reg(NumWrappers - 1, OffDeadline), 32'h0000_abcd);
      deadline_expected[NumWrappers-1] = 32'habcd;
    end
    pulse_boundary(lo);
    foreach (modes_after[number]) begin
      modes_after[number] = (number < NumWrappers) ? mode_expected[number] : 32'h0;
      deadlines_after[number] = (number < NumWrappers) ? deadline_expected[number] : 32'h0;
    end
    expect_in_force("boundary of the lowest channel", modes_after, deadlines_after,
                    timeout_expected);
    read_expect(RegStatus, 32'h0, "STATUS.global_pending after the lowest channel", 32'h4);

    // later writes stay in the shadows until the next commit
    timeout_before = timeout_expected;
    write_shadows(7);
    pulse_boundary(lo);
    expect_in_force("later boundary without commit", modes_after, deadlines_after, timeout_before);
    write_ok(RegCommit, 32'h1 << lo);
    pulse_boundary(lo);
    foreach (modes_after[number]) begin
      modes_after[number] = (number < NumWrappers) ? mode_expected[number] : 32'h0;
      deadlines_after[number] = (number < NumWrappers) ? deadline_expected[number] : 32'h0;
    end
    expect_in_force("second commit", modes_after, deadlines_after, timeout_expected);
    $display("commit: wrapper shadows in force at channel %0d's boundary, not at %0d's", lo, hi);
  endtask

  task automatic expect_fault(input logic [1:0] code, input string what);
    int waited = 0;
    while (fault !== code && waited <= AlarmLatency) begin
      @(negedge clk);
      waited++;
    end
    checks++;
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

  task automatic report(input int unsigned err_class, input int unsigned number,
                        input int unsigned syndrome);
    @(negedge clk);
    report_valid = 1'b1;
    report_class = err_class_e'(err_class);
    report_mem = mem_id_t'(MemoryWrapperBase + number);
    report_syndrome = check_t'(syndrome);
    @(negedge clk);
    report_valid = 1'b0;
  endtask

  // classes 13 to 15 reach alarm bits 9 and 10, their counters, thresholds and the fifo
  task automatic check_alarms();
    int unsigned classes[3] = '{ClassWrapRead, ClassWrapProtocol, ClassWrapOverdue};
    int unsigned bits[3] = '{BitWrapper, BitWrapper, BitOverdue};
    int unsigned syndromes[3] = '{0, 4, 0};

    repeat (20) @(negedge clk);
    expect_fault(CodeOk, "no alarm");
    write_ok(RegIrqEnable, 32'h1f);
    write_ok(RegCountClear, 32'hffff);

    foreach (classes[k]) begin
      int unsigned number = (k + 5) % 8;
      report(classes[k], number, syndromes[k]);
      expect_fault(CodeFault, $sformatf("class %0d report", classes[k]));
      read_expect(RegAlarmStatus, 32'h1 << bits[k], $sformatf(
                  "ALARM_STATUS after a class %0d report", classes[k]));
      read_expect(RegErrCount + 12'(4 * classes[k]), 32'h1, $sformatf(
                  "ERR_COUNT[%0d] after one report", classes[k]));
      read_expect(RegFifoHead, {
                  1'b1, 7'(syndromes[k]), 14'd0, 6'(MemoryWrapperBase + number), 4'(classes[k])},
                  $sformatf("FIFO_HEAD of the class %0d report", classes[k]));
      read_expect(RegIrqStatus, 32'h1, $sformatf("IRQ_STATUS alarm bit, class %0d", classes[k]),
                  32'h1);
      write_ok(RegFifoPop, 32'h1);

      // masked, the status bit is set and fault_o stays clear until the bit is enabled again
      write_ok(RegAlarmStatus, 32'h1 << bits[k]);
      write_ok(RegIrqStatus, 32'h1f);
      expect_fault(CodeOk, $sformatf("class %0d alarm cleared", classes[k]));
      write_ok(RegAlarmEnable, AlarmEnableReset & ~(32'h1 << bits[k]));
      report(classes[k], number, syndromes[k]);
      hold_fault(CodeOk, 20, $sformatf("masked class %0d alarm", classes[k]));
      read_expect(RegAlarmStatus, 32'h1 << bits[k], $sformatf(
                  "ALARM_STATUS of a masked class %0d report", classes[k]));
      read_expect(RegIrqStatus, 32'h0, $sformatf(
                  "IRQ_STATUS alarm bit of a masked class %0d report", classes[k]), 32'h1);
      write_ok(RegAlarmEnable, 32'hffff_ffff);
      read_expect(RegAlarmEnable, AlarmEnableReset, "ALARM_ENABLE after writing all ones");
      expect_fault(CodeFault, $sformatf("class %0d alarm enabled again", classes[k]));
      write_ok(RegAlarmStatus, 32'hffff_ffff);
      expect_fault(CodeOk, $sformatf("class %0d alarm cleared again", classes[k]));
      write_ok(RegFifoPop, 32'h1);

      // threshold interrupt at the third report
      write_ok(RegErrThresh + 12'(4 * classes[k]), 32'h3);
      write_ok(RegIrqStatus, 32'h1f);
      report(classes[k], number, syndromes[k]);
      repeat (8) @(negedge clk);
      read_expect(RegErrCount + 12'(4 * classes[k]), 32'h3, $sformatf(
                  "ERR_COUNT[%0d] at the threshold", classes[k]));
      read_expect(RegIrqStatus, 32'h4, $sformatf("IRQ_STATUS threshold bit, class %0d", classes[k]),
                  32'h4);
      write_ok(RegErrThresh + 12'(4 * classes[k]), 32'h0);
      write_ok(RegFifoPop, 32'h1);
      write_ok(RegCountClear, 32'h1 << classes[k]);
      read_expect(RegErrCount + 12'(4 * classes[k]), 32'h0, $sformatf(
                  "ERR_COUNT[%0d] after COUNT_CLEAR", classes[k]));
      write_ok(RegAlarmStatus, 32'hffff_ffff);
      write_ok(RegIrqStatus, 32'h1f);
      expect_fault(CodeOk, $sformatf("after the class %0d reports", classes[k]));
    end
  endtask

  initial begin
    name = "regs_wrap";
    void'($value$plusargs("name=%s", name));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    boundary = '0;
    report_valid = 1'b0;
    report_class = ErrBankCe;
    report_mem = '0;
    report_syndrome = '0;
    quiet_status();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    check_reset_values("reset");
    check_status("reset");
    for (int round = 0; round < Rounds; round++) begin
      randomize_status();
      repeat (2) @(negedge clk);
      check_status($sformatf("round %0d", round));
    end
    check_unmapped();
    check_write_rules();
    quiet_status();

    for (int round = 0; round < 6; round++) begin
      write_shadows(round);
      expect_shadows($sformatf("shadow round %0d", round));
    end
    check_grant_timeout_zero();
    check_commit();
    check_alarms();

    // reset puts back the reset values of the shadows and of the values in force
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_reset_values("after reset");

    $display("%s: %0d wrappers, %0d channels, %0d checks, %0d errors", name, NumWrappers,
             NumChannels, checks, errors);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1, "wrapper register test failed");
    end
  end

endmodule
