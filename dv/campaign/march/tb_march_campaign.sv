module tb_march_campaign;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  import "DPI-C" function void pcs_march_element(
    input int index,
    input int element
  );
  import "DPI-C" function void pcs_march_control(
    input int last,
    input int background_mask
  );
  import "DPI-C" function void pcs_march_clear_faults();
  import "DPI-C" function int pcs_march_add_fault(
    input int kind,
    input int addr,
    input int bit_index,
    input int partner_addr,
    input int partner_bit,
    input int trigger,
    input int value,
    input longint cycles
  );
  import "DPI-C" function int pcs_march_run();
  import "DPI-C" function int pcs_march_fail_total();
  import "DPI-C" function int pcs_march_fail_count();
  import "DPI-C" function int pcs_march_fail_overflow();
  import "DPI-C" function int pcs_march_fail_word(input int index);
  import "DPI-C" function longint pcs_march_operations();

  localparam int unsigned NumChannels = 1;
  localparam int unsigned NumEngines = 1;
  // the router takes two banks per channel besides the engines' banks; only bank 0 is tested
  localparam int unsigned NumBanks = 2 * NumChannels + NumEngines;
  localparam bank_id_t TestBank = '0;
  localparam mem_id_t TestMemory = mem_id_t'(TestBank);
  localparam longint unsigned DoneMargin = 2000;
  localparam longint unsigned ReportLatencyMax = 16;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // the bank map's side, played by the testbench

  pcs_cfg_if cfg_bus ();
  pcs_test_if test_bus ();
  pcs_err_if err_bus ();
  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels),
      .NumEngines (NumEngines)
  ) role_bus ();
  pcs_bank_if accum_bus[NumChannels] ();
  pcs_bank_if readout_bus ();
  pcs_bank_if #(.AddrWidth(pcs_pkg::PhysAddrWidth)) march_bus[NumEngines] ();
  pcs_inject_if inject_bus ();
  pcs_cam_if cam_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  pcs_rowmap_if #(
      .NumBanks  (NumBanks),
      .NumEngines(NumEngines)
  ) rowmap_bus ();
  logic init_done;

  assign role_bus.role = {NumBanks{RoleTesting}};
  assign role_bus.owner = '0;
  assign role_bus.draining = '0;
  assign role_bus.queued = '0;
  assign role_bus.cleared = '0;
  assign role_bus.suspect = '0;
  assign role_bus.test_seq = '0;
  assign role_bus.under_test = NumBanks'(1);
  assign role_bus.test_engine = '0;
  assign role_bus.armed_valid = 1'b0;
  assign role_bus.armed_bank = '0;
  assign role_bus.no_spare = 1'b0;
  assign role_bus.tests_done = '0;
  assign role_bus.in_slot = '0;
  assign role_bus.enable = '0;
  assign role_bus.length = '{default: Len1024};
  assign role_bus.accum_valid = '0;
  assign role_bus.accum_bank = '0;
  assign role_bus.slot_seq = '0;
  assign role_bus.overruns = '0;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_accum
    assign accum_bus[channel].rd_en   = 1'b0;
    assign accum_bus[channel].rd_bank = '0;
    assign accum_bus[channel].rd_addr = '0;
    assign accum_bus[channel].wr_en   = 1'b0;
    assign accum_bus[channel].wr_bank = '0;
    assign accum_bus[channel].wr_addr = '0;
    assign accum_bus[channel].wr_data = '0;
  end

  assign readout_bus.rd_en = 1'b0;
  assign readout_bus.rd_bank = '0;
  assign readout_bus.rd_addr = '0;
  assign readout_bus.wr_en = 1'b0;
  assign readout_bus.wr_bank = '0;
  assign readout_bus.wr_addr = '0;
  assign readout_bus.wr_data = '0;

  assign inject_bus.bank_wr_arm = 1'b0;
  assign inject_bus.bank_rd_arm = 1'b0;
  assign inject_bus.bank_sel = '0;
  assign inject_bus.bank_addr = '0;
  assign inject_bus.bank_mask = '0;
  assign inject_bus.ref_wr_arm = 1'b0;
  assign inject_bus.ref_rd_arm = 1'b0;
  assign inject_bus.ref_addr = '0;
  assign inject_bus.ref_mask = '0;

  assign cam_bus.valid = '0;
  assign cam_bus.bank = '0;
  assign cam_bus.word = '0;

  // engine, router and bank under test

  pcs_march u_march (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_bus),
      .test  (test_bus),
      .bank  (march_bus[0]),
      .err   (err_bus)
  );

  pcs_bank_router #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_router (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .role       (role_bus),
      .accum      (accum_bus),
      .readout    (readout_bus),
      .march      (march_bus),
      .inject     (inject_bus),
      .init_done_o(init_done),
      .cam        (cam_bus),
      .rowmap     (rowmap_bus),
      .power      (power_bus),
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

  // monitor: verdict, fail log and the march_fail report

  typedef struct {
    bit                                     seen;
    longint unsigned                        cycle;
    bit                                     pass;
    int unsigned                            count;
    bit                                     overflow;
    logic [MaxFails-1:0][BankAddrWidth-1:0] words;
  } verdict_t;

  verdict_t verdict;
  int unsigned report_count;
  int unsigned report_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      if (test_bus.done) begin
        verdict.seen <= 1'b1;
        verdict.cycle <= cycle;
        verdict.pass <= test_bus.pass;
        verdict.count <= int'(test_bus.fail_count);
        verdict.overflow <= test_bus.fail_overflow;
        verdict.words <= test_bus.fail_word;
      end
      if (err_bus.valid) begin
        report_count <= report_count + 1;
        report_addr  <= int'(err_bus.addr);
        if (err_bus.err_class != ErrMarchFail || err_bus.mem != TestMemory) begin
          fail($sformatf("report of class %0d for memory %0d", err_bus.err_class, err_bus.mem));
        end
      end
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // fault list

  typedef struct {
    int unsigned index;
    string       class_name;
    sram_fault_t fault;
  } entry_t;

  entry_t entries[$];

  task automatic read_faults(string path, int unsigned first, int unsigned count);
    int file;
    int fields;
    entry_t entry;
    int unsigned kind;
    int unsigned addr;
    int unsigned bit_index;
    int unsigned partner_addr;
    int unsigned partner_bit;
    int unsigned trigger;
    int unsigned value;
    longint unsigned cycles;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open the fault list %s", path);
    end
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%d %s %d %d %d %d %d %d %d %d\n",
          entry.index,
          entry.class_name,
          kind,
          addr,
          bit_index,
          partner_addr,
          partner_bit,
          trigger,
          value,
          cycles
      );
      if (fields != 10) begin
        $fatal(1, "fault list %s: unreadable line after %0d entries", path, entries.size());
      end
      if (entry.index < first || entry.index >= first + count) begin
        continue;
      end
      entry.fault = sram_fault(sram_fault_kind_e'(kind), addr, bit_index);
      entry.fault.partner_addr = partner_addr;
      entry.fault.partner_bit = partner_bit;
      entry.fault.trigger = trigger[0];
      entry.fault.value = value[0];
      entry.fault.cycles = cycles;
      entries.push_back(entry);
    end
    $fclose(file);
  endtask

  // default program, in the engine and in the model

  task automatic load_program();
    for (int unsigned index = 0; index < MaxElements; index++) begin
      cfg_bus.march_program[index] = default_march_element(index);
      pcs_march_element(int'(index), int'(default_march_element(index)));
    end
    cfg_bus.march_last = DefaultMarchLast;
    cfg_bus.march_backgrounds = DefaultMarchBackgrounds;
    pcs_march_control(int'(DefaultMarchLast), int'(DefaultMarchBackgrounds));
  endtask

  // one fault: refill the bank, place the fault, predict, test, compare

  task automatic run_fault(entry_t entry);
    int unsigned errors_before;
    bit expected_pass;
    int expected_total;
    int expected_count;
    bit expected_overflow;
    longint unsigned limit;
    longint unsigned start_cycle;
    string words_text;
    bit words_agree;

    errors_before = errors;
    sram_clear_faults(TestMemory);
    for (int unsigned addr = 0; addr < BankWords; addr++) begin
      sram_poke(TestMemory, addr, '0);
    end
    if (!sram_add_fault(TestMemory, entry.fault)) begin
      fail($sformatf("fault %0d refused by the memory: %s", entry.index, sram_describe(entry.fault)
           ));
      return;
    end

    pcs_march_clear_faults();
    if (pcs_march_add_fault(
            int'(entry.fault.kind),
            int'(entry.fault.addr),
            int'(entry.fault.bit_index),
            int'(entry.fault.partner_addr),
            int'(entry.fault.partner_bit),
            int'(entry.fault.trigger),
            int'(entry.fault.value),
            longint'(entry.fault.cycles)
        ) == 0) begin
      fail($sformatf("fault %0d refused by the model", entry.index));
      return;
    end
    expected_pass = pcs_march_run() != 0;
    expected_total = pcs_march_fail_total();
    expected_count = pcs_march_fail_count();
    expected_overflow = pcs_march_fail_overflow() != 0;

    verdict.seen   <= 1'b0;
    report_count   <= 0;
    test_bus.bank  <= TestBank;
    test_bus.start <= 1'b1;
    @(posedge clk);
    start_cycle = cycle;
    test_bus.start <= 1'b0;
    limit = longint'(pcs_march_operations()) + BankWords + DoneMargin;
    while (!verdict.seen && cycle - start_cycle < limit) begin
      @(posedge clk);
    end
    if (!verdict.seen) begin
      fail($sformatf("fault %0d: no verdict within %0d cycles", entry.index, limit));
      return;
    end
    repeat (2) @(posedge clk);

    // fail log against the model, in the order of the first failing reads
    words_agree = verdict.count == expected_count && verdict.overflow == expected_overflow;
    words_text  = "";
    for (int unsigned index = 0; index < verdict.count; index++) begin
      words_text = {words_text, $sformatf(" %0d", verdict.words[index])};
      if (int'(verdict.words[index]) != pcs_march_fail_word(int'(index))) begin
        words_agree = 1'b0;
      end
    end
    if (verdict.pass != expected_pass) begin
      fail($sformatf(
           "fault %0d: verdict %s, model %s: %s",
           entry.index,
           verdict.pass ? "pass" : "fail",
           expected_pass ? "pass" : "fail",
           sram_describe(
               entry.fault
           )
           ));
    end else if (!words_agree) begin
      fail($sformatf(
           "fault %0d: fail log%s (%0d words, overflow %0d), model %0d words from %0d: %s",
           entry.index,
           words_text,
           verdict.count,
           verdict.overflow,
           expected_count,
           pcs_march_fail_word(
               0
           ),
           sram_describe(
               entry.fault
           )
           ));
    end

    // one march_fail report for the first failing word, none for a pass
    if (verdict.pass && report_count != 0) begin
      fail($sformatf("fault %0d: %0d reports from a passing test", entry.index, report_count));
    end
    if (!verdict.pass && (report_count != 1 || report_addr != verdict.words[0])) begin
      fail($sformatf(
           "fault %0d: %0d reports, last for word %0d", entry.index, report_count, report_addr));
    end

    $display("RESULT %0d %s verdict %s model %s words %0d cycles %0d%s", entry.index,
             entry.class_name, verdict.pass ? "pass" : "fail", expected_pass ? "pass" : "fail",
             expected_total, verdict.cycle - start_cycle,
             (errors == errors_before) ? "" : " disagree");
  endtask

  initial begin
    string path;
    int unsigned first;
    int unsigned count;
    errors = 0;
    verdict = '{default: '0};
    report_count = 0;
    report_addr = 0;
    if (!$value$plusargs("faults=%s", path)) begin
      $fatal(1, "no +faults=PATH");
    end
    if (!$value$plusargs("first=%d", first)) begin
      first = 0;
    end
    if (!$value$plusargs("count=%d", count)) begin
      count = 1 << 30;
    end
    read_faults(path, first, count);
    if (entries.size() == 0) begin
      $fatal(1, "no faults selected from %s", path);
    end

    rst_n = 1'b0;
    test_bus.start = 1'b0;
    test_bus.bank = '0;
    test_bus.wake = 1'b0;
    test_bus.boot = 1'b0;
    test_bus.spare_rows = 1'b0;
    test_bus.skip_rows = '0;
    cfg_bus.next_enable = '0;
    cfg_bus.next_length = '{default: Len1024};
    cfg_bus.boundary = '0;
    cfg_bus.rotation_enable = 1'b0;
    cfg_bus.tte_enable = 1'b0;
    cfg_bus.scrub_enable = 1'b0;
    cfg_bus.tte_program = '0;
    cfg_bus.tte_last = '0;
    cfg_bus.scrub_interval = '0;
    load_program();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) begin
      @(posedge clk);
    end

    foreach (entries[index]) begin
      run_fault(entries[index]);
    end

    if (errors == 0) begin
      $display("PASS tb_march_campaign: %0d faults", entries.size());
    end else begin
      $display("FAIL tb_march_campaign: %0d errors in %0d faults", errors, entries.size());
      $fatal(1, "campaign harness failed");
    end
    $finish;
  end

endmodule
