module tb_repair;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int NumChannels = 1;
  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int AccumBank = 0;
  localparam int FirstSpare = 2 * NumChannels;
  localparam int SecondSpare = FirstSpare + 1;
  localparam int VerdictLimit = MaxFails + 8;
  localparam int ErrorLimit = 50;
  localparam int CycleLimit = 40_000;

  typedef struct {
    int bank;
    int word;
  } repair_t;

  logic clk;
  logic rst_n;
  longint now;
  int errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) role_bus ();
  pcs_bank_if accum_bus[NumChannels] ();
  pcs_bank_if readout_bus ();
  pcs_bank_if #(.AddrWidth(pcs_pkg::PhysAddrWidth)) march_bus[NumSpares] ();
  pcs_inject_if inject_bus ();
  pcs_test_if test_bus[NumSpares] ();
  pcs_repair_if #(.NumEngines(NumSpares)) repair_bus ();
  pcs_cam_if cam_bus ();
  pcs_rowmap_if #(.NumBanks(NumBanks)) rowmap_bus ();
  pcs_err_if err_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  logic init_done;
  logic [CamEntries-1:0] view_valid;
  bank_id_t [CamEntries-1:0] view_bank;
  bank_addr_t [CamEntries-1:0] view_word;

  pcs_repair #(
      .NumEngines(NumSpares)
  ) u_repair (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test       (test_bus),
      .map        (repair_bus),
      .cam        (cam_bus),
      .err        (err_bus),
      .cam_valid_o(view_valid),
      .cam_bank_o (view_bank),
      .cam_word_o (view_word)
  );

  pcs_bank_router #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_router (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .role         (role_bus),
      .accum        (accum_bus),
      .readout      (readout_bus),
      .march        (march_bus),
      .inject       (inject_bus),
      .init_done_o  (init_done),
      .cam          (cam_bus),
      .rowmap       (rowmap_bus),
      .power        (power_bus),
      .clear_start_i(1'b1),
      .clear_skip_i ('0)
  );

  // every bank on, with no power error
  assign power_bus.state = '0;
  assign power_bus.ret = '0;
  assign power_bus.on = '1;
  assign power_bus.fault = '0;
  assign power_bus.boot_done = 1'b1;
  assign power_bus.boot_dead = '0;
  assign power_bus.gatings = '0;
  assign power_bus.wakes = '0;
  assign power_bus.errors = '0;
  assign power_bus.want = '0;

  // no row repair and no boot connections
  assign rowmap_bus.active = 1'b0;
  assign rowmap_bus.test_valid = '0;
  assign rowmap_bus.test_bank = '0;
  assign rowmap_bus.wr_en = 1'b0;
  assign rowmap_bus.wr_bank = '0;
  assign rowmap_bus.wr_spare = 1'b0;
  assign rowmap_bus.wr_entry = '0;

  // fixed roles: channel 0 accumulates in bank 0, the spares are under test, each on the engine
  // of its own number
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_role
    assign role_bus.role[bank] = (bank == AccumBank) ? RoleAccum
        : (bank < FirstSpare) ? RoleReadout : RoleTesting;
    assign role_bus.under_test[bank] = (bank >= FirstSpare);
    assign role_bus.test_engine[bank] = (bank >= FirstSpare) ? 1'(bank - FirstSpare) : 1'b0;
  end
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
  assign role_bus.accum_valid = '0;
  assign role_bus.accum_bank = '0;
  assign role_bus.slot_seq = '0;
  assign role_bus.overruns = '0;

  // fail logs of the march engines and the failed tests handed over, driven by the testbench
  logic [NumSpares-1:0][FailCountWidth-1:0] fail_count;
  logic [NumSpares-1:0] fail_overflow;
  logic [NumSpares-1:0][MaxFails-1:0][BankAddrWidth-1:0] fail_word;
  logic take;
  logic take_engine;
  bank_id_t take_bank;
  logic take_retest;
  logic free;
  bank_id_t free_bank;

  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_engine
    assign test_bus[engine].start = 1'b0;
    assign test_bus[engine].busy = 1'b0;
    assign test_bus[engine].bank = bank_id_t'(FirstSpare + engine);
    assign test_bus[engine].done = 1'b0;
    assign test_bus[engine].pass = 1'b0;
    assign test_bus[engine].fail_count = fail_count[engine];
    assign test_bus[engine].fail_overflow = fail_overflow[engine];
    assign test_bus[engine].fail_word = fail_word[engine];
  end

  assign repair_bus.take = take;
  assign repair_bus.take_engine = take_engine;
  assign repair_bus.take_bank = take_bank;
  assign repair_bus.take_retest = take_retest;
  assign repair_bus.free = free;
  assign repair_bus.free_bank = free_bank;

  // engines used here: the accumulate engine of channel 0 and both march engines
  logic accum_rd_en;
  bank_addr_t accum_rd_addr;
  logic accum_wr_en;
  bank_addr_t accum_wr_addr;
  word_t accum_wr_data;
  logic [NumSpares-1:0] march_rd_en;
  bank_id_t march_rd_bank;
  bank_addr_t march_rd_addr;
  logic [NumSpares-1:0] march_wr_en;
  bank_id_t march_wr_bank;
  bank_addr_t march_wr_addr;
  word_t march_wr_data;
  logic [NumSpares-1:0] march_rd_valid;
  word_t [NumSpares-1:0] march_rd_data;

  assign accum_bus[0].rd_en = accum_rd_en;
  assign accum_bus[0].rd_bank = bank_id_t'(AccumBank);
  assign accum_bus[0].rd_addr = accum_rd_addr;
  assign accum_bus[0].wr_en = accum_wr_en;
  assign accum_bus[0].wr_bank = bank_id_t'(AccumBank);
  assign accum_bus[0].wr_addr = accum_wr_addr;
  assign accum_bus[0].wr_data = accum_wr_data;
  assign readout_bus.rd_en = 1'b0;
  assign readout_bus.rd_bank = '0;
  assign readout_bus.rd_addr = '0;
  assign readout_bus.wr_en = 1'b0;
  assign readout_bus.wr_bank = '0;
  assign readout_bus.wr_addr = '0;
  assign readout_bus.wr_data = '0;

  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_march
    assign march_bus[engine].rd_en = march_rd_en[engine];
    assign march_bus[engine].rd_bank = march_rd_bank;
    assign march_bus[engine].rd_addr = phys_addr_t'(march_rd_addr);
    assign march_bus[engine].wr_en = march_wr_en[engine];
    assign march_bus[engine].wr_bank = march_wr_bank;
    assign march_bus[engine].wr_addr = phys_addr_t'(march_wr_addr);
    assign march_bus[engine].wr_data = march_wr_data;
    assign march_rd_valid[engine] = march_bus[engine].rd_valid;
    assign march_rd_data[engine] = march_bus[engine].rd_data;
  end

  // injection controls
  logic wr_arm;
  logic rd_arm;
  bank_id_t inject_bank;
  bank_addr_t inject_addr;
  word_t inject_mask;

  assign inject_bus.bank_wr_arm = wr_arm;
  assign inject_bus.bank_rd_arm = rd_arm;
  assign inject_bus.bank_sel = inject_bank;
  assign inject_bus.bank_addr = inject_addr;
  assign inject_bus.bank_mask = inject_mask;
  assign inject_bus.ref_wr_arm = 1'b0;
  assign inject_bus.ref_rd_arm = 1'b0;
  assign inject_bus.ref_addr = '0;
  assign inject_bus.ref_mask = '0;

  // model: the repaired words as a set, independent of entry positions
  repair_t m_entries[$];
  bit m_retest[NumBanks];
  repair_t reports[$];
  longint report_cycles[$];
  int verdicts;
  bit verdict_retest;
  int verdict_bank;
  longint verdict_at;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_repair: %0d errors", errors);
      $fatal(1, "tb_repair failed");
    end
  endfunction

  function automatic word_t random_word();
    return word_t'({$urandom(), $urandom()});
  endfunction

  function automatic int model_free();
    return CamEntries - m_entries.size();
  endfunction

  function automatic int model_count(int for_bank);
    int count;
    count = 0;
    foreach (m_entries[index]) if (m_entries[index].bank == for_bank) count++;
    return count;
  endfunction

  function automatic void model_free_bank(int for_bank);
    repair_t kept[$];
    foreach (m_entries[index])
    if (m_entries[index].bank != for_bank) kept.push_back(m_entries[index]);
    m_entries = kept;
  endfunction

  // the cam view must hold exactly the model's words
  function automatic void check_view();
    int seen;
    seen = 0;
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (view_valid[entry]) begin
        bit found;
        found = 0;
        seen++;
        foreach (m_entries[index]) begin
          if (m_entries[index].bank == int'(view_bank[entry])
              && m_entries[index].word == int'(view_word[entry]))
            found = 1;
        end
        if (!found) begin
          fail($sformatf(
               "entry %0d holds bank %0d word %0d, not repaired in the model",
               entry,
               view_bank[entry],
               view_word[entry]
               ));
        end
      end
    end
    if (seen != m_entries.size()) begin
      fail($sformatf("%0d entries valid, expected %0d", seen, m_entries.size()));
    end
  endfunction

  // monitor of the report port and the verdicts
  always @(negedge clk) begin
    if (rst_n) begin
      if (err_bus.valid) begin
        repair_t report;
        if (err_bus.err_class != ErrRepair) fail($sformatf("report class %0d", err_bus.err_class));
        if (err_bus.syndrome != '0) fail("report with a syndrome");
        report.bank = int'(err_bus.mem);
        report.word = int'(err_bus.addr);
        reports.push_back(report);
        report_cycles.push_back(now);
      end
      if (repair_bus.verdict) begin
        verdicts++;
        verdict_retest = repair_bus.retest;
        verdict_bank = int'(repair_bus.bank);
        verdict_at = now;
      end
    end
  end

  always @(posedge clk) now <= now + 1;

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // one failed test handed to the allocator from an engine's fail log; the other engine's log
  // holds other words, and the log is scrambled once taken, as a later test would change it;
  // returns the cycles from the hand-over to the verdict, or -1 without a verdict
  task automatic take_result(input int engine, input int for_bank, input int words[$],
                             input bit overflow, input bit retest, output int latency);
    longint take_at;
    int verdicts_before;
    logic [MaxFails-1:0][BankAddrWidth-1:0] list;
    verdicts_before = verdicts;
    reports.delete();
    report_cycles.delete();
    list = '0;
    foreach (words[index]) list[index] = bank_addr_t'(words[index]);
    @(posedge clk);
    for (int other = 0; other < NumSpares; other++) begin
      if (other == engine) begin
        fail_count[other] <= FailCountWidth'(overflow ? MaxFails : words.size());
        fail_overflow[other] <= overflow;
        fail_word[other] <= list;
      end else begin
        fail_count[other] <= FailCountWidth'($urandom_range(MaxFails, 1));
        fail_overflow[other] <= 1'($urandom_range(1, 0));
        fail_word[other] <= {MaxFails{bank_addr_t'($urandom())}};
      end
    end
    @(posedge clk);
    take <= 1'b1;
    take_engine <= 1'(engine);
    take_bank <= bank_id_t'(for_bank);
    take_retest <= retest;
    @(posedge clk);
    take_at = now;
    take <= 1'b0;
    take_bank <= bank_id_t'($urandom());
    take_retest <= 1'($urandom());
    fail_word[engine] <= {MaxFails{bank_addr_t'($urandom())}};
    fail_count[engine] <= FailCountWidth'($urandom());
    latency = -1;
    for (int cycle = 0; cycle < VerdictLimit; cycle++) begin
      @(posedge clk);
      if (latency < 0 && verdicts != verdicts_before) latency = int'(verdict_at - take_at);
    end
    if (verdicts > verdicts_before + 1) fail($sformatf("%0d verdicts", verdicts - verdicts_before));
  endtask

  // a failing test of a bank and the expected verdict, from the rule of the specification
  task automatic failing_test(int engine, int for_bank, int words[$], bit overflow,
                              bit retest_expected, string label);
    int latency;
    bit fits;
    bit was_retest;
    fits = !overflow && words.size() > 0 && words.size() <= model_free();
    was_retest = m_retest[for_bank];
    if ((fits && !was_retest) != retest_expected) begin
      fail($sformatf("%s: the testbench plan disagrees with the model", label));
    end
    take_result(engine, for_bank, words, overflow, was_retest, latency);
    m_retest[for_bank] = retest_expected;
    if (latency < 0) begin
      fail($sformatf("%s: no verdict", label));
    end else begin
      $display(
          "%s: engine %0d bank %0d, %0d words, overflow %0d, verdict %s after %0d cycles, %0d reports",
          label, engine, for_bank, words.size(), overflow, verdict_retest ? "retest" : "retire",
          latency, reports.size());
      if (verdict_bank != for_bank)
        fail($sformatf("%s: verdict for bank %0d", label, verdict_bank));
      if (verdict_retest != retest_expected) begin
        fail($sformatf(
             "%s: verdict retest %0d, expected %0d", label, verdict_retest, retest_expected));
      end
    end
    if (retest_expected) begin
      foreach (words[index]) begin
        repair_t entry;
        entry.bank = for_bank;
        entry.word = words[index];
        m_entries.push_back(entry);
      end
      if (reports.size() != words.size()) begin
        fail($sformatf("%s: %0d repair reports, expected %0d", label, reports.size(), words.size()
             ));
      end
      foreach (reports[index]) begin
        if (index < words.size() && (reports[index].bank != for_bank
            || reports[index].word != words[index])) begin
          fail($sformatf(
               "%s: report %0d names bank %0d word %0d",
               label,
               index,
               reports[index].bank,
               reports[index].word
               ));
        end
        if (index > 0 && report_cycles[index] != report_cycles[index-1] + 1) begin
          fail($sformatf("%s: reports not in consecutive cycles", label));
        end
      end
      if (reports.size() > 0 && verdict_at < report_cycles[$]) begin
        fail($sformatf("%s: retest ordered before the last repair", label));
      end
    end else begin
      model_free_bank(for_bank);
      if (reports.size() != 0)
        fail($sformatf("%s: %0d reports on retirement", label, reports.size()));
    end
    check_view();
  endtask

  // a bank retired outside the allocator, as for a power error: its entries are freed, the
  // others kept, and no verdict or report follows
  task automatic retire_outside(int for_bank, string label);
    int verdicts_before;
    verdicts_before = verdicts;
    reports.delete();
    @(posedge clk);
    free <= 1'b1;
    free_bank <= bank_id_t'(for_bank);
    @(posedge clk);
    free <= 1'b0;
    free_bank <= bank_id_t'($urandom());
    wait_cycles(2);
    model_free_bank(for_bank);
    m_retest[for_bank] = 0;
    $display("%s: bank %0d freed, %0d entries free", label, for_bank, model_free());
    if (verdicts != verdicts_before || reports.size() != 0) begin
      fail($sformatf("%s: a free gave a verdict or a report", label));
    end
    check_view();
  endtask

  // bank port traffic: one request per call, checked BankReadLatency cycles later
  task automatic bank_write(int for_bank, int addr, word_t data);
    if (for_bank == AccumBank) begin
      accum_wr_en   <= 1'b1;
      accum_wr_addr <= bank_addr_t'(addr);
      accum_wr_data <= data;
    end else begin
      march_wr_en[for_bank-FirstSpare] <= 1'b1;
      march_wr_bank <= bank_id_t'(for_bank);
      march_wr_addr <= bank_addr_t'(addr);
      march_wr_data <= data;
    end
    @(posedge clk);
    accum_wr_en <= 1'b0;
    march_wr_en <= '0;
  endtask

  task automatic bank_read(input int for_bank, input int addr, output word_t data);
    if (for_bank == AccumBank) begin
      accum_rd_en   <= 1'b1;
      accum_rd_addr <= bank_addr_t'(addr);
    end else begin
      march_rd_en[for_bank-FirstSpare] <= 1'b1;
      march_rd_bank <= bank_id_t'(for_bank);
      march_rd_addr <= bank_addr_t'(addr);
    end
    @(posedge clk);
    accum_rd_en <= 1'b0;
    march_rd_en <= '0;
    for (int cycle = 1; cycle < BankReadLatency; cycle++) @(posedge clk);
    @(negedge clk);
    if (for_bank == AccumBank) begin
      if (!accum_bus[0].rd_valid)
        fail($sformatf("read of bank %0d word %0d not returned", for_bank, addr));
      data = accum_bus[0].rd_data;
    end else begin
      if (!march_rd_valid[for_bank-FirstSpare])
        fail($sformatf("read of bank %0d word %0d not returned", for_bank, addr));
      data = march_rd_data[for_bank-FirstSpare];
    end
  endtask

  // write then read in the next cycle (W = 1), the read returning after R = 3
  task automatic write_read(int for_bank, int addr, word_t data, word_t expected, string label);
    word_t read_data;
    bank_write(for_bank, addr, data);
    bank_read(for_bank, addr, read_data);
    if (read_data !== expected) begin
      fail($sformatf(
           "%s: bank %0d word %0d read %h, expected %h", label, for_bank, addr, read_data, expected
           ));
    end
    @(posedge clk);
  endtask

  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("FAIL tb_repair: watchdog after %0d cycles", CycleLimit);
    $fatal(1, "watchdog");
  end

  initial begin
    int words[$];
    int stuck_word;
    word_t data;
    word_t sentinel;
    word_t read_data;
    sram_fault_t fault;

    errors = 0;
    now = 0;
    verdicts = 0;
    for (int index = 0; index < NumBanks; index++) m_retest[index] = 0;
    rst_n = 1'b0;
    take = 1'b0;
    take_engine = 1'b0;
    take_bank = '0;
    take_retest = 1'b0;
    free = 1'b0;
    free_bank = '0;
    fail_count = '0;
    fail_overflow = '0;
    fail_word = '0;
    accum_rd_en = 1'b0;
    accum_wr_en = 1'b0;
    march_rd_en = '0;
    march_wr_en = '0;
    accum_rd_addr = '0;
    accum_wr_addr = '0;
    accum_wr_data = '0;
    march_rd_bank = '0;
    march_rd_addr = '0;
    march_wr_bank = '0;
    march_wr_addr = '0;
    march_wr_data = '0;
    wr_arm = 1'b0;
    rd_arm = 1'b0;
    inject_bank = '0;
    inject_addr = '0;
    inject_mask = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
    wait_cycles(4);
    check_view();

    // a stuck bit in the first spare shows through the router before the repair
    stuck_word = 17;
    fault = sram_fault(FaultStuckAt, stuck_word, 5);
    fault.value = 1'b1;
    if (!sram_add_fault(mem_id_t'(FirstSpare), fault)) fail("stuck-at fault not accepted");
    data = random_word();
    data[5] = 1'b0;
    write_read(FirstSpare, stuck_word, data, data | (word_t'(1) << 5), "stuck bit before repair");

    // fit: three words of the first spare are repaired and the bank is tested again
    words = '{stuck_word, 3, 1000};
    failing_test(0, FirstSpare, words, 1'b0, 1'b1, "fit");

    // the repaired words are served from their entries for the march engine
    sentinel = word_t'(sram_peek(mem_id_t'(FirstSpare), 32'(stuck_word)));
    for (int index = 0; index < 4; index++) begin
      int addr;
      addr = (index < 3) ? words[index] : 4;
      data = random_word();
      data[5] = 1'b0;
      write_read(FirstSpare, addr, data, data, "repaired word");
    end
    if (word_t'(sram_peek(mem_id_t'(FirstSpare), 32'(stuck_word))) !== sentinel) begin
      fail("a repaired word was written to its cell");
    end

    // a passing retest never reaches the allocator and keeps the entries
    m_retest[FirstSpare] = 0;
    wait_cycles(4);
    check_view();

    // write injection lands in the entry, read injection only on the delivered word
    inject_bank <= bank_id_t'(FirstSpare);
    inject_addr <= bank_addr_t'(1000);
    inject_mask <= word_t'(3) << 20;
    wr_arm <= 1'b1;
    wait_cycles(3);
    data = random_word();
    bank_write(FirstSpare, 1000, data);
    wait_cycles(2);
    wr_arm <= 1'b0;
    wait_cycles(2);
    bank_read(FirstSpare, 1000, read_data);
    if (read_data !== (data ^ (word_t'(3) << 20))) begin
      fail($sformatf(
           "injected write to a repaired word read %h, expected %h",
           read_data,
           data ^ (word_t'(3) << 20)
           ));
    end
    bank_write(FirstSpare, 1000, data);
    rd_arm <= 1'b1;
    wait_cycles(3);
    bank_read(FirstSpare, 1000, read_data);
    wait_cycles(2);
    rd_arm <= 1'b0;
    if (read_data !== (data ^ (word_t'(3) << 20))) begin
      fail($sformatf(
           "injected read of a repaired word %h, expected %h", read_data, data ^ (word_t'(3) << 20)
           ));
    end
    bank_read(FirstSpare, 1000, read_data);
    if (read_data !== data) fail("read injection changed the entry");

    // two failed tests one after the other, from engine 1 and then engine 0, each with its own
    // log: the second bank's first failure, and a new failure of the repaired first spare
    words = '{8};
    failing_test(1, SecondSpare, words, 1'b0, 1'b1, "engine 1 first");
    words = '{5, 6};
    failing_test(0, FirstSpare, words, 1'b0, 1'b1, "engine 0 second");
    if (model_count(FirstSpare) != 5) fail("first spare lost its earlier entries");

    // both retests pass, each bank on its own engine reaches its entries
    m_retest[SecondSpare] = 0;
    m_retest[FirstSpare]  = 0;
    write_read(SecondSpare, 8, 55'h1234, 55'h1234, "engine 1 repaired word");
    write_read(FirstSpare, 6, 55'h4321, 55'h4321, "engine 0 repaired word");

    // no fit: more words than the free entries
    words.delete();
    for (int index = 0; index < model_free() + 1; index++) words.push_back(100 + index);
    failing_test(1, AccumBank, words, 1'b0, 1'b0, "no fit");

    // overflow: retired whatever the count
    words = '{200, 201};
    failing_test(0, AccumBank, words, 1'b1, 1'b0, "overflow");

    // exact fit: the remaining entries all used
    words.delete();
    for (int index = 0; index < model_free(); index++) words.push_back(300 + index);
    failing_test(1, AccumBank, words, 1'b0, 1'b1, "exact fit");
    if (model_free() != 0) fail("model not full");
    write_read(AccumBank, 300, 55'h77, 55'h77, "accumulate engine");
    words = '{9};
    failing_test(1, SecondSpare, words, 1'b0, 1'b0, "full");

    // the failed retest retires the accumulate bank and frees its entries
    failing_test(1, AccumBank, '{400}, 1'b0, 1'b0, "failed retest");
    if (model_count(AccumBank) != 0 || model_free() == 0) fail("entries not freed");

    // the freed entries are allocated again
    words = '{20, 21, 22};
    failing_test(0, FirstSpare, words, 1'b0, 1'b1, "reuse");
    write_read(FirstSpare, 21, 55'h55, 55'h55, "reused entry");

    // a repaired bank retired outside the allocator loses its entries and the other bank keeps
    // its own; a free of a bank without entries changes nothing
    words = '{500, 501};
    failing_test(1, AccumBank, words, 1'b0, 1'b1, "repair before a power error");
    retire_outside(AccumBank, "power error retirement");
    if (model_count(AccumBank) != 0 || model_count(FirstSpare) == 0) fail("wrong entries freed");
    retire_outside(SecondSpare, "free without entries");
    write_read(FirstSpare, 21, 55'h66, 55'h66, "entry kept over a free");

    // the last spare fails its retest: retired, every entry of it freed
    failing_test(0, FirstSpare, '{40}, 1'b0, 1'b0, "last spare");
    if (model_count(FirstSpare) != 0 || model_free() != CamEntries) fail("entries not freed");

    // reset clears every entry
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    m_entries.delete();
    for (int index = 0; index < NumBanks; index++) m_retest[index] = 0;
    wait_cycles(2);
    check_view();

    if (u_repair.u_checker.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", u_repair.u_checker.failures));
    end
    if (errors == 0) begin
      $display("PASS tb_repair");
      $finish;
    end else begin
      $display("FAIL tb_repair: %0d errors", errors);
      $fatal(1, "tb_repair failed");
    end
  end

endmodule
