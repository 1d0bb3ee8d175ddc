module tb_regs_power #(
    parameter int unsigned NumChannels = 16
);
  import pcs_pkg::*;

  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam int unsigned AlarmLatency = 16;
  localparam int unsigned Rounds = 40;

  // byte offsets and fields of the interface specification, typed in here
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCommit = 12'h010;
  localparam logic [11:0] RegMarchCtrl = 12'h01C;
  localparam logic [11:0] RegActiveMarchCtrl = 12'h028;
  localparam logic [11:0] RegPwrCtrl = 12'h080;
  localparam logic [11:0] RegPwrPace = 12'h084;
  localparam logic [11:0] RegPwrTimeout = 12'h088;
  localparam logic [11:0] RegActivePwrCtrl = 12'h08C;
  localparam logic [11:0] RegBankState = 12'h200;
  localparam logic [11:0] RegRotStatus = 12'h300;
  localparam logic [11:0] RegPaceStatus = 12'h310;
  localparam logic [11:0] RegPaceSlot = 12'h314;
  localparam logic [11:0] RegPwrGatings = 12'h320;
  localparam logic [11:0] RegPwrWakes = 12'h324;
  localparam logic [11:0] RegPwrWakeFails = 12'h328;
  localparam logic [11:0] RegPwrErrors = 12'h32C;
  localparam logic [11:0] RegBankPower = 12'h340;
  localparam logic [11:0] RegChCounters = 12'h400;
  localparam logic [11:0] RegAlarmStatus = 12'h600;
  localparam logic [11:0] RegAlarmEnable = 12'h604;
  localparam logic [11:0] RegIrqStatus = 12'h608;
  localparam logic [11:0] RegIrqEnable = 12'h60C;
  localparam logic [11:0] RegFifoStatus = 12'h614;
  localparam logic [11:0] RegFifoHead = 12'h61C;
  localparam logic [11:0] RegFifoPop = 12'h620;
  localparam logic [11:0] RegErrCount = 12'h640;
  localparam logic [11:0] RegErrThresh = 12'h680;
  localparam logic [31:0] PwrCtrlReset = 32'h2;
  localparam logic [31:0] PwrTimeoutReset = 32'h400;
  localparam logic [31:0] AlarmEnableReset = 32'h7ff;
  localparam int unsigned ClassPower = 12;
  localparam int unsigned BitPower = 8;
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
    if (cycle > 200000) begin
      $display("FAIL regs_power: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // power and rotation state as the bank map and the power controller would drive it
  logic [NumChannels-1:0] boundary;
  logic power_alarm;
  power_state_e state[NumBanks];
  logic ret[NumBanks];
  logic fault_bit[NumBanks];
  power_want_e want[NumBanks];
  logic power_suspect[NumBanks];
  logic waking[NumBanks];
  logic suspect[NumBanks];
  logic chosen_valid;
  bank_id_t chosen_bank;
  logic armed_valid;
  bank_id_t armed_bank;
  logic no_spare;
  logic [TestSeqWidth-1:0] tests_done;
  logic [PaceCycleWidth-1:0] pace_cycles;
  logic slot_measured;
  logic [PaceCycleWidth-1:0] slot_cycles;
  logic [31:0] gatings;
  logic [31:0] wakes;
  logic [31:0] wake_fails;
  logic [31:0] power_errors;

  pcs_regs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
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
      .power_alarm_i(power_alarm),
      .report       (report_bus),
      .log          (log_bus),
      .fault_o      (fault),
      .irq_o        (irq)
  );

  // power error reports on the only source
  logic report_valid;
  mem_id_t report_mem;
  check_t report_syndrome;

  assign report_bus[0].valid = report_valid;
  assign report_bus[0].err_class = ErrPower;
  assign report_bus[0].mem = report_mem;
  assign report_bus[0].addr = '0;
  assign report_bus[0].syndrome = report_syndrome;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      power_bus.state[bank] = state[bank];
      power_bus.ret[bank] = ret[bank];
      power_bus.on[bank] = state[bank] == PowerOn && !fault_bit[bank];
      power_bus.fault[bank] = fault_bit[bank];
      power_bus.want[bank] = want[bank];
      role_bus.power_suspect[bank] = power_suspect[bank];
      role_bus.waking[bank] = waking[bank];
      role_bus.suspect[bank] = suspect[bank];
    end
  end

  assign power_bus.boot_done = 1'b1;
  assign power_bus.boot_dead = '0;
  assign power_bus.gatings = gatings;
  assign power_bus.wakes = wakes;
  assign power_bus.errors = power_errors;
  assign role_bus.chosen_valid = chosen_valid;
  assign role_bus.chosen_bank = chosen_bank;
  assign role_bus.armed_valid = armed_valid;
  assign role_bus.armed_bank = armed_bank;
  assign role_bus.no_spare = no_spare;
  assign role_bus.tests_done = tests_done;
  assign role_bus.pace_cycles = pace_cycles;
  assign role_bus.slot_measured = slot_measured;
  assign role_bus.slot_cycles = slot_cycles;
  assign role_bus.wake_fails = wake_fails;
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
  assign rowmap_bus.entry = '0;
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

  // a boundary of one channel, seen by the register block for one cycle
  task automatic pulse_boundary(int unsigned channel);
    @(negedge clk);
    boundary[channel] = 1'b1;
    @(negedge clk);
    boundary = '0;
    repeat (3) @(negedge clk);
  endtask

  // expected register values from the field tables of the specification
  function automatic logic [31:0] expected_bank_power(int unsigned bank);
    logic [31:0] value = '0;
    value[1:0] = state[bank];
    value[2]   = ret[bank];
    value[3]   = fault_bit[bank];
    value[4]   = power_suspect[bank];
    value[5]   = chosen_valid && chosen_bank == bank_id_t'(bank);
    value[6]   = waking[bank];
    value[9:8] = want[bank];
    return value;
  endfunction

  function automatic logic [31:0] expected_rot_status();
    return 32'(armed_bank) | (32'(armed_valid) << 6) | (32'(no_spare) << 7) |
        (32'(chosen_bank) << 8) | (32'(chosen_valid) << 14) | (32'(tests_done) << 16);
  endfunction

  // the configuration in force, as the cfg bus and ACTIVE_PWR_CTRL show it
  task automatic expect_in_force(string what, logic [1:0] control, logic [15:0] pace,
                                 logic [15:0] timeout);
    expect_equal({what, ": cfg gate_spares"}, cfg_bus.gate_spares, control[0]);
    expect_equal({what, ": cfg gate_retired"}, cfg_bus.gate_retired, control[1]);
    expect_equal({what, ": cfg pace"}, cfg_bus.pace, pace);
    expect_equal({what, ": cfg power_timeout"}, cfg_bus.power_timeout, timeout);
    read_expect(RegActivePwrCtrl, 32'(control), {what, ": ACTIVE_PWR_CTRL"});
  endtask

  task automatic expect_shadows(string what, logic [1:0] control, logic [15:0] pace,
                                logic [15:0] timeout);
    read_expect(RegPwrCtrl, 32'(control), {what, ": PWR_CTRL"});
    read_expect(RegPwrPace, 32'(pace), {what, ": PWR_PACE"});
    read_expect(RegPwrTimeout, 32'(timeout), {what, ": PWR_TIMEOUT"});
  endtask

  task automatic quiet_state();
    for (int bank = 0; bank < NumBanks; bank++) begin
      state[bank] = PowerOn;
      ret[bank] = 1'b0;
      fault_bit[bank] = 1'b0;
      want[bank] = WantOn;
      power_suspect[bank] = 1'b0;
      waking[bank] = 1'b0;
      suspect[bank] = 1'b0;
    end
    chosen_valid = 1'b0;
    chosen_bank = '0;
    armed_valid = 1'b0;
    armed_bank = '0;
    no_spare = 1'b0;
    tests_done = '0;
    pace_cycles = '0;
    slot_measured = 1'b0;
    slot_cycles = '0;
    gatings = '0;
    wakes = '0;
    wake_fails = '0;
    power_errors = '0;
  endtask

  task automatic randomize_state();
    for (int bank = 0; bank < NumBanks; bank++) begin
      state[bank] = power_state_e'($urandom_range(0, 3));
      ret[bank] = 1'($urandom());
      fault_bit[bank] = ($urandom_range(0, 4) == 0);
      want[bank] = power_want_e'($urandom_range(0, 2));
      power_suspect[bank] = ($urandom_range(0, 4) == 0);
      waking[bank] = ($urandom_range(0, 4) == 0);
      suspect[bank] = 1'($urandom());
    end
    chosen_valid = 1'($urandom());
    chosen_bank = bank_id_t'($urandom_range(0, NumBanks - 1));
    armed_valid = 1'($urandom());
    armed_bank = bank_id_t'($urandom_range(0, NumBanks - 1));
    no_spare = 1'($urandom());
    tests_done = TestSeqWidth'($urandom());
    pace_cycles = PaceCycleWidth'($urandom());
    slot_measured = 1'($urandom());
    slot_cycles = PaceCycleWidth'($urandom());
    gatings = $urandom();
    wakes = $urandom();
    wake_fails = $urandom();
    power_errors = $urandom();
  endtask

  task automatic check_status(string what);
    read_expect(RegRotStatus, expected_rot_status(), {what, ": ROT_STATUS"});
    read_expect(RegPaceStatus, 32'(pace_cycles), {what, ": PACE_STATUS"});
    read_expect(RegPaceSlot, {slot_measured, 5'b0, slot_cycles}, {what, ": PACE_SLOT"});
    read_expect(RegPwrGatings, gatings, {what, ": PWR_GATINGS"});
    read_expect(RegPwrWakes, wakes, {what, ": PWR_WAKES"});
    read_expect(RegPwrWakeFails, wake_fails, {what, ": PWR_WAKE_FAILS"});
    read_expect(RegPwrErrors, power_errors, {what, ": PWR_ERRORS"});
    for (int bank = 0; bank < NumBanks; bank++) begin
      read_expect(RegBankPower + 12'(4 * bank), expected_bank_power(bank), $sformatf(
                  "%s: BANK_POWER[%0d]", what, bank));
      read_expect(RegBankState + 12'(4 * bank), 32'(suspect[bank]) << 11, $sformatf(
                  "%s: BANK_STATE[%0d].suspect", what, bank), 32'h800);
    end
  endtask

  task automatic check_reset_values(string what);
    expect_shadows(what, PwrCtrlReset[1:0], 16'h0, PwrTimeoutReset[15:0]);
    expect_in_force(what, PwrCtrlReset[1:0], 16'h0, PwrTimeoutReset[15:0]);
    read_expect(RegAlarmEnable, AlarmEnableReset, {what, ": ALARM_ENABLE"});
    read_expect(RegStatus, 32'h0, {what, ": STATUS.global_pending"}, 32'h4);
  endtask

  // every new register refuses writes, with or without strobes, and keeps its value
  task automatic check_read_only();
    logic [11:0] addrs[$];
    addrs = '{
        RegActivePwrCtrl,
        RegRotStatus,
        RegPaceStatus,
        RegPaceSlot,
        RegPwrGatings,
        RegPwrWakes,
        RegPwrWakeFails,
        RegPwrErrors
    };
    for (int bank = 0; bank < NumBanks; bank++) addrs.push_back(RegBankPower + 12'(4 * bank));
    foreach (addrs[i]) begin
      write_refused(addrs[i], 32'($urandom()), $sformatf("read-only 0x%03x", addrs[i]));
    end
    check_status("after refused writes");
    expect_in_force("after refused writes", PwrCtrlReset[1:0], 16'h0, PwrTimeoutReset[15:0]);
  endtask

  // words around the new registers that the map leaves out
  task automatic check_unmapped();
    int unsigned refused = 0;
    for (int word = 36; word < 64; word++) begin
      read_refused(12'(4 * word), "word after ACTIVE_PWR_CTRL");
      write_refused(12'(4 * word), 32'hffff_ffff, "word after ACTIVE_PWR_CTRL");
      refused++;
    end
    for (int word = 193; word < 256; word++) begin
      bit mapped;
      mapped = word == 196 || word == 197 || (word >= 200 && word < 204) ||
          (word >= 208 && word < 208 + NumBanks);
      if (mapped) continue;
      read_refused(12'(4 * word), $sformatf("word 0x%03x beside the power status", 4 * word));
      write_refused(12'(4 * word), 32'h0, $sformatf("word 0x%03x beside the power status", 4 * word
                    ));
      refused++;
    end
    $display("unmapped: %0d words beside the power registers refused for reads and writes",
             refused);
  endtask

  // the three power shadows are committed like the march program: in force at the boundary of
  // the lowest channel of the mask, pending until then
  task automatic check_commit();
    int unsigned lo = (NumChannels > 5) ? 2 : 0;
    int unsigned hi = (NumChannels > 5) ? 9 : 3;
    logic [31:0] data;

    // strobes merge into the shadows, unused bits read as zero, nothing in force yet
    write_ok(RegPwrCtrl, 32'hffff_fffd);
    write_ok(RegPwrPace, 32'hdead_beef);
    write_ok(RegPwrTimeout, 32'h1234_0007);
    expect_shadows("full writes", 2'b01, 16'hbeef, 16'h0007);
    write_ok(RegPwrCtrl, 32'h0000_0002, 4'h0);
    write_ok(RegPwrPace, 32'h0000_5500, 4'h2);
    write_ok(RegPwrTimeout, 32'h0000_00ff, 4'h1);
    expect_shadows("strobed writes", 2'b01, 16'h55ef, 16'h00ff);
    repeat (4) @(negedge clk);
    expect_in_force("written, no commit", PwrCtrlReset[1:0], 16'h0, PwrTimeoutReset[15:0]);

    // a boundary without a commit changes nothing
    pulse_boundary(lo);
    expect_in_force("boundary without commit", PwrCtrlReset[1:0], 16'h0, PwrTimeoutReset[15:0]);

    // commit of two channels: the higher channel's boundary does not apply it
    write_ok(RegCommit, (32'h1 << lo) | (32'h1 << hi));
    read_expect(RegStatus, 32'h4, "STATUS.global_pending after COMMIT", 32'h4);
    write_ok(RegPwrTimeout, 32'h0000_0fff);
    pulse_boundary(hi);
    expect_in_force("boundary of the higher channel", PwrCtrlReset[1:0], 16'h0,
                    PwrTimeoutReset[15:0]);
    read_expect(RegStatus, 32'h4, "STATUS.global_pending after the higher channel", 32'h4);

    // the lowest channel's boundary applies the shadows as they stand then
    pulse_boundary(lo);
    expect_in_force("boundary of the lowest channel", 2'b01, 16'h55ef, 16'h0fff);
    read_expect(RegStatus, 32'h0, "STATUS.global_pending after the lowest channel", 32'h4);
    read_expect(RegActiveMarchCtrl, 32'h7f07, "ACTIVE_MARCH_CTRL applied with the power values");

    // the values stay in force until the next commit
    write_ok(RegPwrCtrl, 32'h2);
    write_ok(RegPwrPace, 32'h0);
    pulse_boundary(lo);
    expect_in_force("later boundary without commit", 2'b01, 16'h55ef, 16'h0fff);

    // a second commit while one is pending keeps the first mask's lowest channel and the latest
    // shadow values
    write_ok(RegPwrPace, 32'h0000_0100);
    write_ok(RegMarchCtrl, 32'h0000_0103);
    write_ok(RegCommit, 32'h1 << hi);
    write_ok(RegPwrPace, 32'h0000_019f);
    write_ok(RegCommit, 32'h1 << lo);
    pulse_boundary(lo);
    expect_in_force("second commit, boundary of its channel", 2'b01, 16'h55ef, 16'h0fff);
    pulse_boundary(hi);
    expect_in_force("second commit, boundary of the first mask's channel", 2'b10, 16'h019f,
                    16'h0fff);
    read_expect(RegActiveMarchCtrl, 32'h0103, "ACTIVE_MARCH_CTRL committed with the power values");

    // a commit with no channel in the mask is no global commit
    write_ok(RegPwrCtrl, 32'h3);
    write_ok(RegCommit, 32'h0);
    read_expect(RegStatus, 32'h0, "STATUS.global_pending after an empty COMMIT", 32'h4);
    pulse_boundary(lo);
    expect_in_force("empty commit", 2'b10, 16'h019f, 16'h0fff);

    // both gating bits on, timeout below the minimum kept as written
    write_ok(RegPwrTimeout, 32'h0000_0003);
    write_ok(RegCommit, 32'h1 << lo);
    pulse_boundary(lo);
    expect_in_force("both gating bits", 2'b11, 16'h019f, 16'h0003);
    rd_value(RegPwrTimeout, data);
    $display(
        "commit: power shadows in force at channel %0d's boundary, not at %0d's; PWR_TIMEOUT 0x%0x",
        lo, hi, data);
  endtask

  task automatic rd_value(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("read of 0x%03x answered pslverr", addr));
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

  // alarm bit 8 from the power controller's pending errors and from class 12 reports
  task automatic check_alarm();
    repeat (20) @(negedge clk);
    expect_fault(CodeOk, "no alarm");
    write_ok(RegIrqEnable, 32'h1f);

    @(negedge clk);
    power_alarm = 1'b1;
    repeat (3) @(negedge clk);
    power_alarm = 1'b0;
    expect_fault(CodeFault, "pending power error");
    read_expect(RegAlarmStatus, 32'h1 << BitPower, "ALARM_STATUS after a pending power error");
    read_expect(RegIrqStatus, 32'h1, "IRQ_STATUS alarm bit after a pending power error", 32'h1);
    read_expect(RegErrCount + 12'(4 * ClassPower), 32'h0, "ERR_COUNT[12] without a report");

    // a clear while the error is still pending leaves the bit set
    @(negedge clk);
    power_alarm = 1'b1;
    write_ok(RegAlarmStatus, 32'h1 << BitPower);
    read_expect(RegAlarmStatus, 32'h1 << BitPower, "ALARM_STATUS cleared while pending");
    power_alarm = 1'b0;
    write_ok(RegAlarmStatus, 32'h1 << BitPower);
    read_expect(RegAlarmStatus, 32'h0, "ALARM_STATUS cleared after the pending error");
    expect_fault(CodeOk, "power alarm cleared");

    // masked: the status bit is set, fault_o stays clear until the bit is enabled
    write_ok(RegAlarmEnable, 32'h6ff);
    read_expect(RegAlarmEnable, 32'h6ff, "ALARM_ENABLE with bit 8 clear");
    @(negedge clk);
    power_alarm = 1'b1;
    @(negedge clk);
    power_alarm = 1'b0;
    hold_fault(CodeOk, 20, "masked power alarm");
    read_expect(RegAlarmStatus, 32'h1 << BitPower, "ALARM_STATUS of a masked power alarm");
    write_ok(RegAlarmEnable, 32'hffff_ffff);
    read_expect(RegAlarmEnable, AlarmEnableReset, "ALARM_ENABLE after writing all ones");
    expect_fault(CodeFault, "power alarm enabled");
    write_ok(RegAlarmStatus, 32'hffff_ffff);
    expect_fault(CodeOk, "all alarms cleared");
    write_ok(RegIrqStatus, 32'h1f);

    // a class 12 report: counted, queued, alarm bit 8 and the threshold interrupt
    write_ok(RegErrThresh + 12'(4 * ClassPower), 32'h2);
    @(negedge clk);
    report_valid = 1'b1;
    report_mem = 6'd21;
    report_syndrome = PowerErrTimeoutEnter;
    @(negedge clk);
    report_valid = 1'b0;
    expect_fault(CodeFault, "class 12 report");
    read_expect(RegAlarmStatus, 32'h1 << BitPower, "ALARM_STATUS after a class 12 report");
    read_expect(RegErrCount + 12'(4 * ClassPower), 32'h1, "ERR_COUNT[12] after one report");
    read_expect(RegFifoStatus, 32'h1, "FIFO_STATUS with the power report");
    read_expect(RegFifoHead, {1'b1, 7'(PowerErrTimeoutEnter), 14'd0, 6'd21, 4'(ClassPower)},
                "FIFO_HEAD of the power report");
    read_expect(RegIrqStatus, 32'h0, "IRQ_STATUS threshold bit below the threshold", 32'h4);
    @(negedge clk);
    report_valid = 1'b1;
    report_mem = 6'd3;
    report_syndrome = PowerErrRiseOn;
    @(negedge clk);
    report_valid = 1'b0;
    repeat (8) @(negedge clk);
    read_expect(RegErrCount + 12'(4 * ClassPower), 32'h2, "ERR_COUNT[12] at the threshold");
    read_expect(RegIrqStatus, 32'h4, "IRQ_STATUS threshold bit at the threshold", 32'h4);
    write_ok(RegFifoPop, 32'h1);
    read_expect(RegFifoHead, {1'b1, 7'(PowerErrRiseOn), 14'd0, 6'd3, 4'(ClassPower)},
                "FIFO_HEAD of the second power report");
    write_ok(RegFifoPop, 32'h1);
    write_ok(RegAlarmStatus, 32'h7ff);
    write_ok(RegIrqStatus, 32'h1f);
    expect_fault(CodeOk, "after the power reports");
  endtask

  initial begin
    string name;
    name = "regs_power";
    void'($value$plusargs("name=%s", name));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    boundary = '0;
    power_alarm = 1'b0;
    report_valid = 1'b0;
    report_mem = '0;
    report_syndrome = '0;
    quiet_state();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // reset values, the status inputs at rest
    check_reset_values("reset");
    check_status("reset");

    // every field of the status words in its place
    for (int round = 0; round < Rounds; round++) begin
      randomize_state();
      repeat (2) @(negedge clk);
      check_status($sformatf("round %0d", round));
    end
    check_read_only();
    check_unmapped();
    quiet_state();

    check_commit();
    check_alarm();

    // reset puts back the reset values of the shadows and of the values in force
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_reset_values("after reset");

    $display("%s: %0d banks, %0d rounds of status values, %0d checks, %0d errors", name, NumBanks,
             Rounds, checks, errors);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1, "register power test failed");
    end
  end

endmodule
