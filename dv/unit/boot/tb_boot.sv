module tb_boot;
  import pcs_pkg::*;

  localparam int NumChannels = 16;
  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int NumEngines = NumSpares;
  localparam int FuseWords = 2 * NumBanks;
  localparam int NoWord = -1;
  localparam int ErrorLimit = 40;
  localparam int BootLimit = 40_000;

  typedef struct {
    err_class_e err_class;
    int mem;
    int addr;
    int syndrome;
  } report_t;

  typedef struct {
    int bank;
    int word;
  } cam_entry_t;

  typedef struct {
    row_set_t rows;
    int count;
    int words[MaxFails];
    bit overflow;
    bit pass;
  } result_t;

  typedef logic [LogicalRows-1:0] logical_rows_t;

  logic clk;
  logic rst_n;
  longint now;
  int errors;
  string case_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d, %s: %s", now, case_name, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_boot: %0d errors", errors);
      $fatal(1, "tb_boot failed");
    end
  endfunction

  // buses
  pcs_test_if map_test_bus[NumEngines] ();
  pcs_test_if engine_test_bus[NumEngines] ();
  pcs_repair_if #(.NumEngines(NumEngines)) map_repair_bus ();
  pcs_repair_if #(.NumEngines(NumEngines)) alloc_repair_bus ();
  pcs_rowmap_if #(
      .NumBanks  (NumBanks),
      .NumEngines(NumEngines)
  ) rowmap_bus ();
  pcs_assign_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels)
  ) assign_bus ();
  pcs_err_if err_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();

  logic fuse_req;
  fuse_addr_t fuse_addr;
  logic fuse_ack;
  fuse_word_t fuse_data;
  logic boot_test;
  logic boot_done;
  logic bank_clear_done;
  logic ref_clear_done;
  boot_status_t status;
  logic [NumBanks-1:0] retired;
  logic clear_start;
  logic [NumBanks-1:0] clear_skip;

  pcs_boot #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_boot (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fuse_req_o       (fuse_req),
      .fuse_addr_o      (fuse_addr),
      .fuse_ack_i       (fuse_ack),
      .fuse_data_i      (fuse_data),
      .boot_test_i      (boot_test),
      .boot_done_o      (boot_done),
      .power            (power_bus),
      .clear_start_o    (clear_start),
      .clear_skip_o     (clear_skip),
      .bank_clear_done_i(bank_clear_done),
      .ref_clear_done_i (ref_clear_done),
      .map_test         (map_test_bus),
      .engine_test      (engine_test_bus),
      .map_repair       (map_repair_bus),
      .alloc_repair     (alloc_repair_bus),
      .rowmap           (rowmap_bus),
      .assignment       (assign_bus),
      .err              (err_bus),
      .status_o         (status),
      .retired_o        (retired)
  );

  // case settings
  fuse_word_t fuse_mem[128];
  int fuse_latency[128];
  int fuse_silent_from;
  int stuck_bit;
  bit stuck_value;
  bit spurious_acks;
  row_set_t row_fault[NumBanks];
  int word_fault[NumBanks][$];
  int retest_fault[NumBanks];
  bit cfg_test;
  int clear_cycles;
  int ref_cycles;
  int power_cycles;
  bit dead[NumBanks];

  function automatic void clear_settings();
    for (int word = 0; word < 128; word++) begin
      fuse_mem[word] = (word < FuseWords) ? fuse_record(fuse_addr_t'(word), FuseKindUnused, '0) :
          '0;
      fuse_latency[word] = $urandom_range(0, 6);
    end
    fuse_silent_from = NoWord;
    stuck_bit = NoWord;
    stuck_value = 1'b0;
    spurious_acks = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      row_fault[bank] = '0;
      word_fault[bank].delete();
      retest_fault[bank] = NoWord;
    end
    cfg_test = 1'b0;
    clear_cycles = 20;
    ref_cycles = 30;
    power_cycles = $urandom_range(5, 40);
    for (int bank = 0; bank < NumBanks; bank++) dead[bank] = 1'b0;
  endfunction

  function automatic void fuse_map(int bank, int spare, fuse_kind_e kind, int row);
    fuse_mem[2*bank+spare] = fuse_record(fuse_addr_t'(2 * bank + spare), kind, row_t'(row));
  endfunction

  // fuse macro: answers in cycle latency of a request (cycle 0 is the first), or never; a late
  // answer after the request fell and stray acknowledges must be ignored
  int fuse_index;
  int fuse_latency_now;
  int req_cycles;
  int req_words[$];
  bit req_prev;
  fuse_addr_t addr_prev;
  bit ack_prev;

  function automatic int macro_addr(int addr);
    if (stuck_bit == NoWord) return addr;
    return stuck_value ? (addr | (1 << stuck_bit)) : (addr & ~(1 << stuck_bit));
  endfunction

  function automatic bit fuse_silent(int addr);
    return fuse_silent_from != NoWord && addr >= fuse_silent_from;
  endfunction

  always @(negedge clk) begin
    fuse_ack  <= 1'b0;
    fuse_data <= fuse_word_t'($urandom);
    if (!rst_n) begin
      fuse_index <= 0;
    end else if (fuse_req) begin
      int index;
      index = req_prev ? fuse_index : 0;
      if (!req_prev) fuse_latency_now <= fuse_latency[fuse_addr];
      if (index == (req_prev ? fuse_latency_now : fuse_latency[fuse_addr]) && !fuse_silent(
              int'(fuse_addr)
          )) begin
        fuse_ack  <= 1'b1;
        fuse_data <= fuse_mem[macro_addr(int'(fuse_addr))];
      end
      fuse_index <= index + 1;
    end else begin
      if (fuse_index != 0 && fuse_index == fuse_latency_now) begin
        fuse_ack <= 1'b1;
      end else if (spurious_acks && $urandom_range(0, 7) == 0) begin
        fuse_ack <= 1'b1;
      end
      fuse_index <= 0;
    end
  end

  // port rules, seen from the macro
  always @(posedge clk) begin
    if (!rst_n) begin
      req_cycles <= 0;
      req_prev   <= 1'b0;
      ack_prev   <= 1'b0;
    end else begin
      req_prev  <= fuse_req;
      addr_prev <= fuse_addr;
      ack_prev  <= fuse_ack && fuse_req;
      if (fuse_req && req_prev && fuse_addr != addr_prev)
        fail("fuse address changed under a request");
      if (ack_prev && fuse_req) fail("fuse request held after its acknowledge");
      if (req_prev && !fuse_req && !ack_prev && req_cycles != FuseTimeout) begin
        fail($sformatf("fuse request dropped after %0d cycles without an acknowledge", req_cycles));
      end
      if (fuse_req && status.phase != BootFuse) fail("fuse request outside the fuse phase");
      if (fuse_req) begin
        if (!req_prev) req_words.push_back(int'(fuse_addr));
        if (req_cycles >= FuseTimeout) fail("fuse request past the timeout");
        req_cycles <= req_cycles + 1;
      end else begin
        req_cycles <= 0;
      end
    end
  end

  // router table
  row_entry_t table_q[NumBanks][SpareRows];
  int table_writes;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_table
    for (genvar spare = 0; spare < SpareRows; spare++) begin : g_spare
      assign rowmap_bus.entry[bank][spare] = table_q[bank][spare];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int spare = 0; spare < SpareRows; spare++) table_q[bank][spare] <= '0;
      end
    end else if (rowmap_bus.wr_en) begin
      table_writes <= table_writes + 1;
      if (!rowmap_bus.active) fail("row map written after the boot test");
      if (int'(rowmap_bus.wr_bank) >= NumBanks) begin
        fail($sformatf("row map write to bank %0d", rowmap_bus.wr_bank));
      end else begin
        table_q[rowmap_bus.wr_bank][rowmap_bus.wr_spare] <= rowmap_bus.wr_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (table_q[bank][0].valid && !table_q[bank][0].bad && table_q[bank][1].valid
            && !table_q[bank][1].bad && table_q[bank][0].row == table_q[bank][1].row) begin
          fail($sformatf("bank %0d maps row %0d twice", bank, table_q[bank][0].row));
        end
      end
    end
  end

  // march engine model: a physical fault map seen through a row table and a cam
  function automatic bit cam_has(const ref cam_entry_t cam[$], input int bank, input int word);
    foreach (cam[index]) begin
      if (cam[index].bank == bank && cam[index].word == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit phys_faulty(int bank, int phys);
    if (row_fault[bank][phys/RowWords]) return 1'b1;
    foreach (word_fault[bank][index]) begin
      if (word_fault[bank][index] == phys) return 1'b1;
    end
    return 1'b0;
  endfunction

  // spares in use, whose test rows the first test skips
  function automatic logic [SpareRows-1:0] in_use(input row_entry_t entries[SpareRows]);
    logic [SpareRows-1:0] spares;
    for (int spare = 0; spare < SpareRows; spare++) begin
      spares[spare] = entries[spare].valid && !entries[spare].bad;
    end
    return spares;
  endfunction

  function automatic result_t march_model(input int bank, input bit spare_rows,
                                          input logic [SpareRows-1:0] skip,
                                          input row_entry_t entries[SpareRows],
                                          const ref cam_entry_t cam[$]);
    result_t result;
    int last;
    result.rows = '0;
    result.count = 0;
    result.overflow = 1'b0;
    for (int index = 0; index < MaxFails; index++) result.words[index] = 0;
    last = spare_rows ? PhysWords : BankWords;
    for (int addr = 0; addr < last; addr++) begin
      bit failing;
      int phys;
      phys = addr;
      if (addr < BankWords) begin
        for (int spare = 0; spare < SpareRows; spare++) begin
          if (entries[spare].valid && !entries[spare].bad && int'(entries[spare].row) == addr / RowWords) begin
            phys = (LogicalRows + spare) * RowWords + addr % RowWords;
          end
        end
        failing = !cam_has(cam, bank, addr) &&
            (phys_faulty(bank, phys) || (!spare_rows && addr == retest_fault[bank]));
      end else begin
        // test row 32+s is the spare row itself when the spare is not in use, and the row it
        // replaced when it is; a skipped test row is not accessed at all
        int spare;
        spare = addr / RowWords - LogicalRows;
        if (entries[spare].valid && !entries[spare].bad) begin
          phys = int'(entries[spare].row) * RowWords + addr % RowWords;
        end
        failing = !skip[spare] && phys_faulty(bank, phys);
      end
      if (failing) begin
        result.rows[addr/RowWords] = 1'b1;
        if (addr < BankWords) begin
          if (result.count < MaxFails) begin
            result.words[result.count] = addr;
            result.count++;
          end else begin
            result.overflow = 1'b1;
          end
        end
      end
    end
    result.pass = (result.rows == '0);
    return result;
  endfunction

  // cam allocator
  cam_entry_t cam[$];
  bit take_open;
  int verdict_wait;
  bit verdict_retest;
  bank_id_t verdict_bank;
  logic verdict;
  typedef struct {
    int bank;
    bit retest;
  } take_t;
  take_t takes[$];

  assign alloc_repair_bus.verdict = verdict;
  assign alloc_repair_bus.retest = verdict_retest;
  assign alloc_repair_bus.bank = verdict_bank;

  logic [NumEngines-1:0][FailCountWidth-1:0] engine_count;
  logic [NumEngines-1:0] engine_overflow;
  logic [NumEngines-1:0][MaxFails-1:0][BankAddrWidth-1:0] engine_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      cam.delete();
      take_open <= 1'b0;
      verdict <= 1'b0;
      verdict_wait <= 0;
      verdict_retest <= 1'b0;
      verdict_bank <= '0;
    end else begin
      verdict <= 1'b0;
      if (take_open) begin
        if (verdict_wait == 0) begin
          verdict   <= 1'b1;
          take_open <= 1'b0;
        end else begin
          verdict_wait <= verdict_wait - 1;
        end
      end
      if (alloc_repair_bus.take) begin
        int engine;
        int count;
        int bank;
        bit fits;
        engine = int'(alloc_repair_bus.take_engine);
        bank   = int'(alloc_repair_bus.take_bank);
        count  = int'(engine_count[engine]);
        takes.push_back('{bank: bank, retest: alloc_repair_bus.take_retest});
        if (take_open) fail("failed test taken during an allocation");
        fits = !engine_overflow[engine] && count != 0 && count <= CamEntries - cam.size();
        if (alloc_repair_bus.take_retest || !fits) begin
          for (int index = cam.size() - 1; index >= 0; index--) begin
            if (cam[index].bank == bank) cam.delete(index);
          end
          verdict_retest <= 1'b0;
        end else begin
          for (int index = 0; index < count; index++) begin
            cam.push_back('{bank: bank, word: int'(engine_words[engine][index])});
          end
          verdict_retest <= 1'b1;
        end
        take_open <= 1'b1;
        verdict_bank <= bank_id_t'(bank);
        verdict_wait <= $urandom_range(0, 5) + (fits ? count : 0);
      end
    end
  end

  // march engines: answer a start after a short random time
  typedef struct {
    int engine;
    int bank;
    bit boot;
    bit spare_rows;
    logic [SpareRows-1:0] skip_rows;
    bit active;
  } start_t;
  start_t starts[$];

  logic [NumEngines-1:0] engine_busy;
  logic [NumEngines-1:0] engine_done;
  logic [NumEngines-1:0] engine_pass;
  row_set_t [NumEngines-1:0] engine_rows;
  int engine_left[NumEngines];
  bank_id_t engine_bank[NumEngines];
  result_t engine_result[NumEngines];
  logic [NumEngines-1:0][1:0] lead_valid;
  bank_id_t [NumEngines-1:0][1:0] lead_bank;

  // the engine side of the boot controller as flat arrays
  logic [NumEngines-1:0] engine_start;
  bank_id_t [NumEngines-1:0] engine_start_bank;
  logic [NumEngines-1:0] engine_boot;
  logic [NumEngines-1:0] engine_spare_rows;
  logic [NumEngines-1:0][SpareRows-1:0] engine_skip_rows;
  logic [NumEngines-1:0][SpareRows-1:0] map_skip_rows;
  logic [NumEngines-1:0] engine_wake;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assign engine_start[engine] = engine_test_bus[engine].start;
    assign engine_start_bank[engine] = engine_test_bus[engine].bank;
    assign engine_boot[engine] = engine_test_bus[engine].boot;
    assign engine_spare_rows[engine] = engine_test_bus[engine].spare_rows;
    assign engine_skip_rows[engine] = engine_test_bus[engine].skip_rows;
    assign engine_test_bus[engine].busy = engine_busy[engine];
    assign engine_test_bus[engine].done = engine_done[engine];
    assign engine_test_bus[engine].pass = engine_pass[engine];
    assign engine_test_bus[engine].fail_count = engine_count[engine];
    assign engine_test_bus[engine].fail_overflow = engine_overflow[engine];
    assign engine_test_bus[engine].fail_word = engine_words[engine];
    assign engine_test_bus[engine].fail_rows = engine_rows[engine];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_busy <= '0;
      engine_done <= '0;
      engine_pass <= '0;
      engine_rows <= '0;
      engine_count <= '0;
      engine_overflow <= '0;
      engine_words <= '0;
      lead_valid <= '0;
      lead_bank <= '0;
    end else begin
      engine_done <= '0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        lead_valid[engine] <= {lead_valid[engine][0], rowmap_bus.test_valid[engine]};
        lead_bank[engine]  <= {lead_bank[engine][0], rowmap_bus.test_bank[engine]};

        // the test bank stays shown while the test runs
        if (rowmap_bus.active && (engine_busy[engine] || engine_done[engine])
            && !(rowmap_bus.test_valid[engine] && rowmap_bus.test_bank[engine] == engine_bank[engine])) begin
          fail($sformatf("engine %0d tests bank %0d without it shown", engine, engine_bank[engine]
               ));
        end

        if (engine_start[engine] && !engine_busy[engine]) begin
          row_entry_t entries[SpareRows];
          logic [SpareRows-1:0] skip;
          bit tested;
          int bank;
          bank = int'(engine_start_bank[engine]);
          for (int spare = 0; spare < SpareRows; spare++) entries[spare] = table_q[bank][spare];
          // skip set: the spares in use at the first boot test of the bank, none at its retest,
          // the bank map's value after boot
          tested = 1'b0;
          foreach (starts[index]) begin
            if (starts[index].active && starts[index].bank == bank) tested = 1'b1;
          end
          if (!rowmap_bus.active) skip = map_skip_rows[engine];
          else if (tested) skip = '0;
          else skip = in_use(entries);
          if (engine_skip_rows[engine] !== skip) begin
            fail($sformatf("engine %0d bank %0d %s: skip rows %b, expected %b", engine, bank,
                           !rowmap_bus.active ? "after boot" : tested ? "retest" : "first test",
                           engine_skip_rows[engine], skip));
          end
          starts.push_back('{engine: engine, bank: bank, boot: engine_boot[engine],
                           spare_rows: engine_spare_rows[engine],
                           skip_rows: engine_skip_rows[engine], active: rowmap_bus.active});
          if (rowmap_bus.active && !(lead_valid[engine] == 2'b11 && rowmap_bus.test_valid[engine]
              && lead_bank[engine][0] == bank_id_t'(bank) && lead_bank[engine][1] == bank_id_t'(bank)
              && rowmap_bus.test_bank[engine] == bank_id_t'(bank))) begin
            fail($sformatf("engine %0d started on bank %0d without a two-cycle lead", engine, bank
                 ));
          end
          engine_result[engine] = march_model(bank, engine_spare_rows[engine], skip, entries, cam);
          engine_bank[engine] <= bank_id_t'(bank);
          engine_busy[engine] <= 1'b1;
          engine_left[engine] <= $urandom_range(2, 14);
          engine_rows[engine] <= '0;
          engine_count[engine] <= '0;
          engine_overflow[engine] <= 1'b0;
          engine_words[engine] <= '0;
        end else if (engine_busy[engine] && !engine_done[engine]) begin
          if (engine_left[engine] == 0) begin
            engine_done[engine] <= 1'b1;
            engine_pass[engine] <= engine_result[engine].pass;
            engine_rows[engine] <= engine_result[engine].rows;
            engine_count[engine] <= FailCountWidth'(engine_result[engine].count);
            engine_overflow[engine] <= engine_result[engine].overflow;
            for (int index = 0; index < MaxFails; index++) begin
              engine_words[engine][index] <= BankAddrWidth'(engine_result[engine].words[index]);
            end
          end else begin
            engine_left[engine] <= engine_left[engine] - 1;
          end
        end else if (engine_done[engine]) begin
          engine_busy[engine] <= 1'b0;
        end
      end
    end
  end

  // bank map side: random requests during boot must have no effect, scripted ones after it
  logic [NumEngines-1:0] map_start;
  bank_id_t [NumEngines-1:0] map_bank;
  logic [NumEngines-1:0] map_boot;
  logic [NumEngines-1:0] map_spare_rows;
  logic [NumEngines-1:0] map_wake;
  logic map_take;
  logic map_take_engine;
  bank_id_t map_take_bank;
  logic map_take_retest;
  logic map_free;
  bank_id_t map_free_bank;
  bit scripted;

  logic [NumEngines-1:0] seen_busy;
  logic [NumEngines-1:0] seen_done;
  logic [NumEngines-1:0] seen_pass;
  row_set_t [NumEngines-1:0] seen_rows;
  logic [NumEngines-1:0][FailCountWidth-1:0] seen_count;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_map
    assign seen_busy[engine] = map_test_bus[engine].busy;
    assign seen_done[engine] = map_test_bus[engine].done;
    assign seen_pass[engine] = map_test_bus[engine].pass;
    assign seen_rows[engine] = map_test_bus[engine].fail_rows;
    assign seen_count[engine] = map_test_bus[engine].fail_count;
    assign map_test_bus[engine].start = map_start[engine];
    assign map_test_bus[engine].bank = map_bank[engine];
    assign map_test_bus[engine].boot = map_boot[engine];
    assign map_test_bus[engine].spare_rows = map_spare_rows[engine];
    assign map_test_bus[engine].skip_rows = map_skip_rows[engine];
    assign map_test_bus[engine].wake = map_wake[engine];
    assign engine_wake[engine] = engine_test_bus[engine].wake;
  end
  assign map_repair_bus.take = map_take;
  assign map_repair_bus.take_engine = map_take_engine;
  assign map_repair_bus.take_bank = map_take_bank;
  assign map_repair_bus.take_retest = map_take_retest;
  assign map_repair_bus.free = map_free;
  assign map_repair_bus.free_bank = map_free_bank;

  always @(negedge clk) begin
    if (!scripted) begin
      if (rowmap_bus.active || !rst_n) begin
        for (int engine = 0; engine < NumEngines; engine++) begin
          map_start[engine] <= ($urandom_range(0, 3) == 0);
          map_bank[engine] <= bank_id_t'($urandom_range(0, NumBanks - 1));
          map_boot[engine] <= 1'($urandom);
          map_spare_rows[engine] <= 1'($urandom);
          map_skip_rows[engine] <= 2'($urandom);
          map_wake[engine] <= 1'($urandom);
        end
        map_take <= ($urandom_range(0, 7) == 0);
        map_take_engine <= 1'($urandom);
        map_take_bank <= bank_id_t'($urandom_range(0, NumBanks - 1));
        map_take_retest <= 1'($urandom);
        map_free <= ($urandom_range(0, 7) == 0);
        map_free_bank <= bank_id_t'($urandom_range(0, NumBanks - 1));
      end else begin
        map_start <= '0;
        map_take  <= 1'b0;
        map_free  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rowmap_bus.active) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (seen_busy[engine] || seen_done[engine] || seen_pass[engine]) begin
          fail($sformatf("bank map sees engine %0d during boot", engine));
        end
      end
      if (map_repair_bus.verdict) fail("bank map sees a verdict during boot");
      if (alloc_repair_bus.free) fail("allocator sees a free from the bank map during boot");
    end
  end

  // straps and clears
  int since_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      since_reset <= since_reset + 1;
    end
  end

  // power phase as the power controller reports it: done after power_cycles, with the banks
  // that did not come up, which may show one by one before the end
  logic power_done;
  logic [NumBanks-1:0] power_dead;
  int since_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      power_done <= 1'b0;
      power_dead <= '0;
      since_clear <= 0;
    end else begin
      if (since_reset + 1 >= power_cycles) power_done <= 1'b1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (dead[bank] && (since_reset + 1 >= power_cycles || $urandom_range(0, 15) == 0)) begin
          power_dead[bank] <= 1'b1;
        end
      end
      if (clear_start) since_clear <= since_clear + 1;
    end
  end

  assign power_bus.boot_done = power_done;
  assign power_bus.boot_dead = power_dead;
  assign power_bus.want = '0;
  assign power_bus.state = '0;
  assign power_bus.ret = '0;
  assign power_bus.on = ~power_dead;
  assign power_bus.fault = power_dead;
  assign power_bus.gatings = '0;
  assign power_bus.wakes = '0;
  assign power_bus.errors = '0;

  // the bank clear ends clear_cycles after its start
  assign bank_clear_done = rst_n && clear_start && (since_clear >= clear_cycles);
  assign ref_clear_done = rst_n && (since_reset >= ref_cycles);
  // the strap is sampled at the end of the fuse load, so it shows the opposite value before it
  assign boot_test = (status.phase inside {BootPower, BootClear}) ? !cfg_test : cfg_test;

  // monitors
  report_t reports[$];
  longint report_cycles[$];
  int loads;
  longint load_cycle;
  longint done_cycle;
  longint first_cycle;
  longint ref_high_cycle;
  boot_phase_e phases[$];
  bank_role_e load_role[NumBanks];
  channel_id_t load_owner[NumBanks];
  logic [NumChannels-1:0] load_live;
  bank_id_t load_accum[NumChannels];
  bank_id_t load_readout[NumChannels];
  bit done_prev;
  longint clear_high_cycle;
  longint fuse_phase_cycle;
  longint assign_phase_cycle;
  longint power_done_cycle;
  longint clear_start_cycle;
  logic [NumBanks-1:0] skip_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_bus.valid) begin
        reports.push_back('{err_class: err_bus.err_class, mem: int'(err_bus.mem),
                          addr: int'(err_bus.addr), syndrome: int'(err_bus.syndrome)});
        report_cycles.push_back(now);
      end
      if (phases.size() == 0 || phases[$] != status.phase) begin
        phases.push_back(status.phase);
        if (status.phase == BootFuse) fuse_phase_cycle = now;
        if (status.phase == BootAssign) assign_phase_cycle = now;
      end
      if (power_done && power_done_cycle < 0) power_done_cycle = now;
      if (clear_start && clear_start_cycle < 0) begin
        clear_start_cycle = now;
        skip_seen = clear_skip;
      end
      if (clear_start_cycle >= 0 && clear_skip != skip_seen) fail("clear skip changed");
      if (!clear_start && clear_skip != '0) fail("clear skip shown before the clear starts");
      if (rowmap_bus.active && engine_wake != '0) fail("wake check passed to an engine at boot");
      if (!rowmap_bus.active && engine_wake != map_wake) fail("wake check not passed after boot");
      if (bank_clear_done && clear_high_cycle < 0) clear_high_cycle = now;
      if (ref_clear_done && ref_high_cycle < 0) ref_high_cycle = now;
      if (first_cycle < 0) first_cycle = now;
      if (assign_bus.load) begin
        loads++;
        load_cycle = now;
        for (int bank = 0; bank < NumBanks; bank++) begin
          load_role[bank]  = assign_bus.role[bank];
          load_owner[bank] = assign_bus.owner[bank];
        end
        load_live = assign_bus.live;
        for (int channel = 0; channel < NumChannels; channel++) begin
          load_accum[channel]   = assign_bus.accum_bank[channel];
          load_readout[channel] = assign_bus.readout_bank[channel];
        end
      end
      if (boot_done && !done_prev) done_cycle = now;
      if (done_prev && !boot_done) fail("boot done fell");
      if (rowmap_bus.active != (status.phase inside {BootPower, BootClear, BootFuse, BootTest})) begin
        fail($sformatf("row map active %0d in phase %0d", rowmap_bus.active, status.phase));
      end
      if (!rowmap_bus.active && rowmap_bus.test_valid != '0)
        fail("test bank shown after the boot test");
      done_prev <= boot_done;
    end else begin
      done_prev <= 1'b0;
    end
  end

  // expected outcome, from the fuse records, the fault map and the allocation rules
  row_entry_t exp_table[NumBanks][SpareRows];
  int exp_loaded;
  int exp_refused;
  report_t exp_fuse_reports[$];
  report_t exp_test_reports[$];
  int exp_words_read;
  bit exp_retired[NumBanks];
  int exp_soft;
  int exp_cam_banks;
  int exp_first_tests[NumBanks];
  int exp_retests[NumBanks];
  take_t exp_takes[$];
  bank_role_e exp_role[NumBanks];
  int exp_owner[NumBanks];
  bit exp_live[NumChannels];
  int exp_accum[NumChannels];
  int exp_readout[NumChannels];
  bit exp_no_spare;
  int exp_passing;

  function automatic report_t report(err_class_e err_class, int mem, int addr, int syndrome);
    report_t value;
    value.err_class = err_class;
    value.mem = mem;
    value.addr = addr;
    value.syndrome = syndrome;
    return value;
  endfunction

  function automatic row_entry_t entry(bit bad, bit valid, row_source_e source, int row);
    row_entry_t value;
    value.bad = bad;
    value.valid = valid;
    value.source = source;
    value.row = row_t'(row);
    return value;
  endfunction

  // record check from the description of the record: parity, its inverse, payload xor address
  function automatic bit record_good(int word, fuse_word_t data);
    logic [6:0] payload;
    logic [8:0] check;
    payload = data[6:0];
    check   = {^payload, ~(^payload), payload ^ 7'(word)};
    return data[15:7] == check && data[1:0] != 2'b00;
  endfunction

  function automatic void predict_fuse();
    exp_loaded  = 0;
    exp_refused = 0;
    exp_fuse_reports.delete();
    exp_words_read = FuseWords;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < SpareRows; spare++) exp_table[bank][spare] = '0;
    end
    for (int word = 0; word < FuseWords; word++) begin
      fuse_word_t data;
      int bank;
      int spare;
      int row;
      bank  = word / 2;
      spare = word % 2;
      if ((fuse_silent_from != NoWord && word >= fuse_silent_from) || fuse_latency[word] > FuseTimeout - 1) begin
        exp_fuse_reports.push_back(report(ErrFuse, bank, word, 3));
        exp_words_read = word + 1;
        break;
      end
      data = fuse_mem[macro_addr(word)];
      row  = int'(data[6:2]);
      if (!record_good(word, data)) begin
        exp_fuse_reports.push_back(report(ErrFuse, bank, word, 1));
        exp_refused++;
      end else if (data[1:0] == 2'b01) begin
        // unused
      end else if (data[1:0] == 2'b11) begin
        exp_table[bank][spare] = entry(1, 0, RowSourceFuse, 0);
        exp_loaded++;
      end else if (spare == 1 && exp_table[bank][0].valid && int'(exp_table[bank][0].row) == row) begin
        exp_fuse_reports.push_back(report(ErrFuse, bank, word, 2));
        exp_refused++;
      end else begin
        exp_table[bank][spare] = entry(0, 1, RowSourceFuse, row);
        exp_loaded++;
      end
    end
  endfunction

  function automatic void predict_test();
    cam_entry_t model_cam[$];
    exp_soft = 0;
    exp_cam_banks = 0;
    exp_test_reports.delete();
    exp_takes.delete();
    for (int bank = 0; bank < NumBanks; bank++) begin
      exp_retired[bank] = 1'b0;
      exp_first_tests[bank] = (cfg_test && !dead[bank]) ? 1 : 0;
      exp_retests[bank] = 0;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      result_t first;
      result_t second;
      logical_rows_t failing;
      int rows[$];
      int free[$];
      bit retest;
      bit used_cam;
      // a bank that did not come up is not tested and is retired at the role assignment
      if (dead[bank]) begin
        exp_retired[bank] = 1'b1;
        exp_test_reports.push_back(report(ErrRetire, bank, 0, 0));
        continue;
      end
      if (!cfg_test) continue;
      first = march_model(bank, 1'b1, in_use(exp_table[bank]), exp_table[bank], model_cam);
      if (first.pass) continue;
      // a spare in use fails with the row it holds, which stays failing; the test row of a
      // spare in use is skipped
      failing = first.rows[LogicalRows-1:0];
      for (int spare = 0; spare < SpareRows; spare++) begin
        bit in_use;
        bit spare_failed;
        in_use = exp_table[bank][spare].valid && !exp_table[bank][spare].bad;
        spare_failed = in_use ? first.rows[exp_table[bank][spare].row] :
            first.rows[LogicalRows+spare];
        if (spare_failed) begin
          exp_table[bank][spare].bad   = 1'b1;
          exp_table[bank][spare].valid = 1'b0;
        end
      end
      for (int row = 0; row < LogicalRows; row++) if (failing[row]) rows.push_back(row);
      for (int spare = 0; spare < SpareRows; spare++) begin
        if (!exp_table[bank][spare].valid && !exp_table[bank][spare].bad) free.push_back(spare);
      end
      used_cam = 1'b0;
      if (rows.size() <= free.size()) begin
        foreach (rows[index]) begin
          exp_table[bank][free[index]] = entry(0, 1, RowSourceSoft, rows[index]);
          exp_test_reports.push_back(report(ErrRepair, bank, BankWords + rows[index], 0));
          exp_soft++;
        end
        retest = 1'b1;
      end else begin
        exp_takes.push_back('{bank: bank, retest: 1'b0});
        retest = !first.overflow && first.count != 0 && first.count <= CamEntries - model_cam.size();
        if (retest) begin
          for (int index = 0; index < first.count; index++) begin
            model_cam.push_back('{bank: bank, word: first.words[index]});
          end
          exp_cam_banks++;
          used_cam = 1'b1;
        end
      end
      if (retest) begin
        exp_retests[bank] = 1;
        second = march_model(bank, 1'b0, '0, exp_table[bank], model_cam);
        if (second.pass) continue;
        if (used_cam) begin
          exp_takes.push_back('{bank: bank, retest: 1'b1});
          for (int index = model_cam.size() - 1; index >= 0; index--) begin
            if (model_cam[index].bank == bank) model_cam.delete(index);
          end
        end
      end
      exp_retired[bank] = 1'b1;
      exp_test_reports.push_back(report(ErrRetire, bank, 0, 0));
    end
  endfunction

  function automatic void predict_roles();
    int rank;
    int live;
    exp_passing = 0;
    for (int bank = 0; bank < NumBanks; bank++) if (!exp_retired[bank]) exp_passing++;
    live = (exp_passing / 2 < NumChannels) ? exp_passing / 2 : NumChannels;
    for (int channel = 0; channel < NumChannels; channel++) begin
      exp_live[channel] = channel < live;
      exp_accum[channel] = 0;
      exp_readout[channel] = 0;
    end
    rank = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      exp_owner[bank] = 0;
      if (exp_retired[bank]) begin
        exp_role[bank] = RoleRetired;
        continue;
      end
      if (rank < 2 * live) begin
        exp_role[bank]  = (rank % 2 == 0) ? RoleAccum : RoleReadout;
        exp_owner[bank] = rank / 2;
        if (rank % 2 == 0) exp_accum[rank/2] = bank;
        else exp_readout[rank/2] = bank;
      end else begin
        exp_role[bank] = cfg_test ? RoleReady : RoleTesting;
      end
      rank++;
    end
    exp_no_spare = (live < NumChannels) || (exp_passing - 2 * live == 0);
  endfunction

  // run control
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_boot();
    rst_n <= 1'b0;
    wait_cycles(1 + $urandom_range(0, 3));
    reports.delete();
    report_cycles.delete();
    starts.delete();
    takes.delete();
    req_words.delete();
    phases.delete();
    loads = 0;
    load_cycle = -1;
    done_cycle = -1;
    first_cycle = -1;
    ref_high_cycle = -1;
    clear_high_cycle = -1;
    fuse_phase_cycle = -1;
    assign_phase_cycle = -1;
    power_done_cycle = -1;
    clear_start_cycle = -1;
    skip_seen = '0;
    table_writes = 0;
    rst_n <= 1'b1;
    @(negedge clk);
    check_reset_state();
  endtask

  // every output at its reset value in the first cycle after reset, whatever came before
  task automatic check_reset_state();
    if (status.phase != BootPower) fail("phase not power after reset");
    if (clear_start || clear_skip != '0) fail("clear started in the first cycle after reset");
    if (fuse_req || boot_done || retired != '0 || err_bus.valid || assign_bus.load) begin
      fail("boot outputs not reset");
    end
    if (status.fuse_loaded != 0 || status.fuse_refused != 0 || status.soft_rows != 0
        || status.cam_banks != 0 || status.test_run || status.cycles != 0) begin
      fail("boot status not reset");
    end
    if (!rowmap_bus.active || rowmap_bus.test_valid != '0 || rowmap_bus.wr_en)
      fail("row map not reset");
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine_start[engine]) fail("engine started in the first cycle after reset");
    end
    if (alloc_repair_bus.take) fail("take in the first cycle after reset");
  endtask

  task automatic wait_done();
    longint limit;
    limit = now + BootLimit;
    while (!boot_done && now < limit) @(posedge clk);
    if (!boot_done) fail("boot did not finish");
    wait_cycles(4);
  endtask

  function automatic string show(report_t value);
    return $sformatf(
        "class %0d mem %0d addr %0d syndrome %0d",
        value.err_class,
        value.mem,
        value.addr,
        value.syndrome
    );
  endfunction

  function automatic bit same(report_t first, report_t second);
    return first.err_class == second.err_class && first.mem == second.mem && first.addr == second.addr
        && first.syndrome == second.syndrome;
  endfunction

  function automatic void check_outcome();
    report_t fuse_seen[$];
    report_t test_seen[$];
    report_t other_seen[$];
    int no_spare_seen;
    boot_phase_e order[$];

    predict_fuse();
    predict_test();
    predict_roles();

    // phases in order
    order.push_back(BootPower);
    order.push_back(BootClear);
    order.push_back(BootFuse);
    if (cfg_test) order.push_back(BootTest);
    order.push_back(BootAssign);
    order.push_back(BootDone);
    if (phases.size() != order.size()) begin
      fail($sformatf("%0d phases, expected %0d", phases.size(), order.size()));
    end else begin
      foreach (order[index]) begin
        if (phases[index] != order[index])
          fail($sformatf("phase %0d is %0d", index, phases[index]));
      end
    end
    if (status.test_run != cfg_test) fail("test run flag wrong");
    if (fuse_phase_cycle <= clear_high_cycle) fail("fuse load before the bank clear ended");

    // the clear starts in the cycle after the power phase ends, leaving out the banks that did
    // not come up
    if (power_done_cycle < 0 || clear_start_cycle != power_done_cycle + 1) begin
      fail($sformatf("clear started in cycle %0d, power phase done in %0d", clear_start_cycle,
                     power_done_cycle));
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (skip_seen[bank] != dead[bank]) begin
        fail($sformatf("bank %0d left out of the clear %0d, did not come up %0d", bank,
                       skip_seen[bank], dead[bank]));
      end
    end

    // the retire reports of those banks come at the role assignment, in bank order
    begin
      int last;
      last = -1;
      foreach (reports[index]) begin
        if (reports[index].err_class == ErrRetire && reports[index].mem < NumBanks
            && dead[reports[index].mem]) begin
          if (report_cycles[index] < assign_phase_cycle || report_cycles[index] > load_cycle) begin
            fail($sformatf("retire report of bank %0d in cycle %0d, assignment %0d to %0d",
                           reports[index].mem, report_cycles[index], assign_phase_cycle,
                           load_cycle));
          end
          if (reports[index].mem <= last) fail("retire reports out of bank order");
          last = reports[index].mem;
        end
      end
    end

    // fuse words read in order, up to the timeout
    if (req_words.size() != exp_words_read) begin
      fail($sformatf("%0d fuse words read, expected %0d", req_words.size(), exp_words_read));
    end
    foreach (req_words[index]) begin
      if (req_words[index] != index)
        fail($sformatf("fuse word %0d read as request %0d", req_words[index], index));
    end

    // reports by kind
    no_spare_seen = 0;
    foreach (reports[index]) begin
      case (reports[index].err_class)
        ErrFuse: fuse_seen.push_back(reports[index]);
        ErrRepair, ErrRetire: test_seen.push_back(reports[index]);
        ErrNoSpare: begin
          no_spare_seen++;
          if (reports[index].mem != 0) fail("no-spare report names a bank");
          if (report_cycles[index] < load_cycle - 1 || report_cycles[index] > load_cycle + 1) begin
            fail("no-spare report away from the assignment");
          end
        end
        default: other_seen.push_back(reports[index]);
      endcase
    end
    if (other_seen.size() != 0) fail($sformatf("unexpected report %s", show(other_seen[0])));
    if (fuse_seen.size() != exp_fuse_reports.size()) begin
      fail($sformatf("%0d fuse errors, expected %0d", fuse_seen.size(), exp_fuse_reports.size()));
    end else begin
      foreach (fuse_seen[index]) begin
        if (!same(fuse_seen[index], exp_fuse_reports[index])) begin
          fail($sformatf(
               "fuse error %s, expected %s", show(fuse_seen[index]), show(exp_fuse_reports[index])
               ));
        end
      end
    end
    check_test_reports(test_seen);
    if (no_spare_seen != int'(exp_no_spare)) begin
      fail($sformatf("%0d no-spare reports, expected %0d", no_spare_seen, exp_no_spare));
    end

    // table, counters and retired banks
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < SpareRows; spare++) begin
        if (table_q[bank][spare] != exp_table[bank][spare]) begin
          fail($sformatf(
               "bank %0d entry %0d is %b, expected %b",
               bank,
               spare,
               table_q[bank][spare],
               exp_table[bank][spare]
               ));
        end
      end
      if (retired[bank] != exp_retired[bank])
        fail($sformatf("bank %0d retired %0d", bank, retired[bank]));
    end
    if (int'(status.fuse_loaded) != exp_loaded)
      fail($sformatf("fuse loaded %0d, expected %0d", status.fuse_loaded, exp_loaded));
    if (int'(status.fuse_refused) != exp_refused)
      fail($sformatf("fuse refused %0d, expected %0d", status.fuse_refused, exp_refused));
    if (int'(status.soft_rows) != exp_soft)
      fail($sformatf("soft rows %0d, expected %0d", status.soft_rows, exp_soft));
    if (int'(status.cam_banks) != exp_cam_banks)
      fail($sformatf("cam banks %0d, expected %0d", status.cam_banks, exp_cam_banks));

    check_tests();
    check_roles();
    check_done_timing();
  endfunction

  // repair and retire reports: each bank's own in order, banks in any order
  function automatic void check_test_reports(report_t seen[$]);
    for (int bank = 0; bank < NumBanks; bank++) begin
      report_t mine[$];
      report_t expected[$];
      foreach (seen[index]) if (seen[index].mem == bank) mine.push_back(seen[index]);
      foreach (exp_test_reports[index]) begin
        if (exp_test_reports[index].mem == bank) expected.push_back(exp_test_reports[index]);
      end
      if (mine.size() != expected.size()) begin
        fail($sformatf(
             "bank %0d: %0d repair and retire reports, expected %0d",
             bank,
             mine.size(),
             expected.size()
             ));
        continue;
      end
      foreach (mine[index]) begin
        if (!same(mine[index], expected[index])) begin
          fail($sformatf(
               "bank %0d report %s, expected %s", bank, show(mine[index]), show(expected[index])));
        end
      end
    end
  endfunction

  // boot tests: every bank once with spare rows, retests without, takes as the allocator expects
  function automatic void check_tests();
    int first[NumBanks];
    int second[NumBanks];
    int last_first;
    for (int bank = 0; bank < NumBanks; bank++) begin
      first[bank]  = 0;
      second[bank] = 0;
    end
    last_first = -1;
    foreach (starts[index]) begin
      if (!starts[index].active) continue;
      if (!starts[index].boot)
        fail($sformatf("boot test of bank %0d without the boot program", starts[index].bank));
      if (starts[index].spare_rows) begin
        int next;
        first[starts[index].bank]++;
        next = last_first + 1;
        while (next < NumBanks && dead[next]) next++;
        if (starts[index].bank != next) begin
          fail($sformatf("bank %0d tested after bank %0d", starts[index].bank, last_first));
        end
        if (last_first < 0 && starts[index].engine != 0) fail("first bank not on engine 0");
        last_first = starts[index].bank;
      end else begin
        second[starts[index].bank]++;
        if (first[starts[index].bank] != 1)
          fail($sformatf("bank %0d retested before its test", starts[index].bank));
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (first[bank] != exp_first_tests[bank] || second[bank] != exp_retests[bank]) begin
        fail($sformatf(
             "bank %0d: %0d tests and %0d retests, expected %0d and %0d",
             bank,
             first[bank],
             second[bank],
             exp_first_tests[bank],
             exp_retests[bank]
             ));
      end
    end
    if (takes.size() != exp_takes.size()) begin
      fail($sformatf("%0d takes, expected %0d", takes.size(), exp_takes.size()));
    end else begin
      foreach (exp_takes[index]) begin
        bit found;
        found = 1'b0;
        foreach (takes[seen]) begin
          if (takes[seen].bank == exp_takes[index].bank && takes[seen].retest == exp_takes[index].retest)
            found = 1'b1;
        end
        if (!found)
          fail($sformatf(
               "no take of bank %0d retest %0d", exp_takes[index].bank, exp_takes[index].retest));
      end
    end
  endfunction

  function automatic void check_roles();
    if (loads != 1) begin
      fail($sformatf("%0d assignment loads", loads));
      return;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (load_role[bank] != exp_role[bank] || int'(load_owner[bank]) != exp_owner[bank]) begin
        fail($sformatf(
             "bank %0d role %0d owner %0d, expected %0d and %0d",
             bank,
             load_role[bank],
             load_owner[bank],
             exp_role[bank],
             exp_owner[bank]
             ));
      end
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (load_live[channel] != exp_live[channel] || int'(load_accum[channel]) != exp_accum[channel]
          || int'(load_readout[channel]) != exp_readout[channel]) begin
        fail($sformatf(
             "channel %0d live %0d banks %0d and %0d, expected %0d, %0d and %0d",
             channel,
             load_live[channel],
             load_accum[channel],
             load_readout[channel],
             exp_live[channel],
             exp_accum[channel],
             exp_readout[channel]
             ));
      end
    end
  endfunction

  // boot done in the cycle after the load, or after the reference clear if that is later
  function automatic void check_done_timing();
    longint expected;
    expected = ((ref_high_cycle > load_cycle) ? ref_high_cycle : load_cycle) + 1;
    if (ref_high_cycle < 0 || ref_high_cycle != first_cycle + ref_cycles) begin
      fail($sformatf("boot done at cycle %0d before the reference clear", done_cycle));
    end else if (done_cycle != expected) begin
      fail($sformatf(
           "boot done at cycle %0d, expected %0d (load %0d, reference clear %0d)",
           done_cycle,
           expected,
           load_cycle,
           ref_high_cycle
           ));
    end
    if (status.phase != BootDone) fail("phase not done");
    // the count runs to the rise of the top's registered boot_done_o, one cycle later
    if (status.cycles != BootCyclesWidth'(done_cycle - first_cycle + 1)) begin
      fail($sformatf("boot cycles %0d, expected %0d", status.cycles, done_cycle - first_cycle + 1));
    end
  endfunction

  // one case: settings made by the caller, boot from reset, outcome checked
  task automatic run_case(string name);
    case_name = name;
    start_boot();
    wait_done();
    check_outcome();
    $display(
        "cycle %0d: %s done in %0d cycles: %0d loaded, %0d refused, %0d soft rows, %0d cam banks, %0d retired, %0d reports",
        now, name, status.cycles, status.fuse_loaded, status.fuse_refused, status.soft_rows,
        status.cam_banks, $countones(retired), reports.size());
  endtask

  // after boot, the bank map's handshakes reach the engines and the allocator
  task automatic check_pass_through();
    int bank;
    int waited;
    scripted = 1'b1;
    bank = 5;
    for (int engine = 0; engine < NumEngines; engine++) begin
      int started;
      started = starts.size();
      @(negedge clk);
      map_start[engine] <= 1'b1;
      map_bank[engine] <= bank_id_t'(bank + engine);
      map_boot[engine] <= 1'b0;
      map_spare_rows[engine] <= 1'b0;
      map_skip_rows[engine] <= 2'(engine + 1);
      @(negedge clk);
      map_start[engine] <= 1'b0;
      if (starts.size() != started + 1) begin
        fail($sformatf("bank map start did not reach engine %0d", engine));
      end else if (starts[$].bank != bank + engine || starts[$].boot || starts[$].spare_rows
                   || starts[$].skip_rows != 2'(engine + 1) || starts[$].engine != engine) begin
        fail($sformatf(
             "engine %0d got bank %0d boot %0d spare rows %0d skip rows %b",
             engine,
             starts[$].bank,
             starts[$].boot,
             starts[$].spare_rows,
             starts[$].skip_rows
             ));
      end
      waited = 0;
      while (!seen_done[engine] && waited < 40) begin
        @(negedge clk);
        waited++;
        if (seen_busy[engine] != engine_busy[engine]) fail("busy not passed to the bank map");
      end
      if (!seen_done[engine]) fail($sformatf("engine %0d done not passed to the bank map", engine));
      else if (seen_pass[engine] != engine_pass[engine]) fail("pass not passed to the bank map");
      if (seen_rows[engine] != engine_rows[engine]
          || seen_count[engine] != engine_count[engine]) begin
        fail("fail log not passed to the bank map");
      end
      wait_cycles(2);
    end

    // a take reaches the allocator and its verdict comes back
    @(negedge clk);
    map_take <= 1'b1;
    map_take_engine <= 1'b0;
    map_take_bank <= bank_id_t'(bank);
    map_take_retest <= 1'b0;
    @(negedge clk);
    map_take <= 1'b0;
    if (takes.size() == 0 || takes[$].bank != bank)
      fail("bank map take did not reach the allocator");
    waited = 0;
    while (!map_repair_bus.verdict && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (!map_repair_bus.verdict || int'(map_repair_bus.bank) != bank)
      fail("verdict not passed to the bank map");

    // a free of a retired bank reaches the allocator
    @(negedge clk);
    map_free <= 1'b1;
    map_free_bank <= bank_id_t'(bank);
    @(posedge clk);
    #1;
    if (!alloc_repair_bus.free || int'(alloc_repair_bus.free_bank) != bank)
      fail("free not passed to the allocator");
    @(negedge clk);
    map_free <= 1'b0;
    wait_cycles(2);
    scripted = 1'b0;
  endtask

  // reset in the middle of a phase: the boot that follows is whole
  task automatic reset_in(string name, boot_phase_e phase, int extra);
    longint limit;
    case_name = {name, " (interrupted)"};
    start_boot();
    limit = now + BootLimit;
    while (status.phase != phase && now < limit) @(posedge clk);
    if (status.phase != phase) fail($sformatf("phase %0d never reached", phase));
    wait_cycles(extra);
    run_case(name);
  endtask

  // fault maps of the soft-repair cases
  function automatic void repair_settings();
    clear_settings();
    cfg_test = 1'b1;
    // one failing row
    row_fault[4][10] = 1'b1;
    // two failing rows
    row_fault[6][3] = 1'b1;
    row_fault[6][20] = 1'b1;
    // a fused spare row fails, its row moves to the free spare
    fuse_map(7, 0, FuseKindMap, 12);
    row_fault[7][12] = 1'b1;
    word_fault[7].push_back(32 * RowWords + 6);
    // the same with spare 1 in use, so the bad mark must go first
    fuse_map(8, 1, FuseKindMap, 2);
    row_fault[8][2]  = 1'b1;
    row_fault[8][33] = 1'b1;
    // three single words in three rows: cam, retest passes
    word_fault[9].push_back(1 * RowWords + 4);
    word_fault[9].push_back(2 * RowWords + 9);
    word_fault[9].push_back(3 * RowWords + 31);
    // a fused spare fails in one word, the row it held is faulty whole: cam, retest fails
    fuse_map(11, 0, FuseKindMap, 5);
    row_fault[11][5] = 1'b1;
    word_fault[11].push_back(32 * RowWords + 3);
    word_fault[11].push_back(1 * RowWords + 1);
    word_fault[11].push_back(2 * RowWords + 2);
    fuse_map(11, 1, FuseKindBad, 0);
    // three whole rows: the log overflows and the allocator retires the bank
    row_fault[13][0]  = 1'b1;
    row_fault[13][8]  = 1'b1;
    row_fault[13][30] = 1'b1;
    // four single words in four rows: past the spare count, so the cam takes them
    word_fault[19].push_back(0 * RowWords + 0);
    word_fault[19].push_back(9 * RowWords + 1);
    word_fault[19].push_back(18 * RowWords + 2);
    word_fault[19].push_back(27 * RowWords + 3);
    // only an unused spare fails: marked bad, retested, nothing mapped
    row_fault[15][33] = 1'b1;
    // one row repaired in spare rows, the retest fails on a word it did not see
    row_fault[17][25] = 1'b1;
    retest_fault[17]  = 7 * RowWords + 7;
    // a fused row on a good spare, the row it replaced faulty: test row 32 is skipped, so the
    // first test passes with the fuse map as it was
    fuse_map(20, 0, FuseKindMap, 14);
    row_fault[20][14] = 1'b1;
    // a fused row on a good spare over a good row: the first test passes
    fuse_map(21, 1, FuseKindMap, 7);
    // a fused spare row fails over a good row: the row moves to the other spare
    fuse_map(22, 0, FuseKindMap, 9);
    row_fault[22][32] = 1'b1;
    // test row 33 is skipped under spare 1 in use, so only row 10 fails and takes the free
    // spare 0
    fuse_map(23, 1, FuseKindMap, 4);
    row_fault[23][4]  = 1'b1;
    row_fault[23][10] = 1'b1;
  endfunction

  // random fault maps and fuse records; the cam demand stays within its entries, so that the
  // order in which failed tests reach the allocator cannot change the outcome
  function automatic void random_settings();
    int word_banks;
    clear_settings();
    cfg_test   = ($urandom_range(0, 4) != 0);
    word_banks = 0;
    if ($urandom_range(0, 1) == 0) power_cycles = $urandom_range(1, 2000);
    repeat ($urandom_range(0, 2)) dead[$urandom_range(0, NumBanks - 1)] = 1'b1;
    for (int word = 0; word < FuseWords; word++) begin
      int pick;
      pick = $urandom_range(0, 19);
      if (pick < 3) begin
        fuse_map(word / 2, word % 2, FuseKindMap, $urandom_range(0, LogicalRows - 1));
      end else if (pick < 5) begin
        fuse_map(word / 2, word % 2, FuseKindBad, 0);
      end else if (pick < 6) begin
        fuse_mem[word] = fuse_word_t'($urandom);
      end
      fuse_latency[word] = $urandom_range(0, 12);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      case ($urandom_range(
          0, 7
      ))
        0: begin
          repeat ($urandom_range(1, 2)) row_fault[bank][$urandom_range(0, PhysRows-1)] = 1'b1;
        end
        1: begin
          if (word_banks < 3) begin
            word_banks++;
            repeat ($urandom_range(
                1, 5
            ))
            word_fault[bank].push_back($urandom_range(0, PhysWords - 1));
          end
        end
        2: begin
          row_fault[bank][$urandom_range(0, LogicalRows-1)] = 1'b1;
          if ($urandom_range(0, 1) == 0) retest_fault[bank] = $urandom_range(0, BankWords - 1);
        end
        default: begin
        end
      endcase
    end
  endfunction

  // hand-written expectations for a few of them, ahead of the model
  function automatic void check_repair_by_hand();
    if (table_q[4][0] != entry(0, 1, RowSourceSoft, 10) || table_q[4][1] != '0)
      fail("bank 4 by hand");
    if (table_q[6][0] != entry(
            0, 1, RowSourceSoft, 3
        ) || table_q[6][1] != entry(
            0, 1, RowSourceSoft, 20
        )) begin
      fail("bank 6 by hand");
    end
    if (table_q[7][0] != entry(
            1, 0, RowSourceFuse, 12
        ) || table_q[7][1] != entry(
            0, 1, RowSourceSoft, 12
        )) begin
      fail("bank 7 by hand");
    end
    if (table_q[8][1] != entry(
            1, 0, RowSourceFuse, 2
        ) || table_q[8][0] != entry(
            0, 1, RowSourceSoft, 2
        )) begin
      fail("bank 8 by hand");
    end
    if (table_q[15][1] != entry(1, 0, RowSourceFuse, 0) || table_q[15][0] != '0)
      fail("bank 15 by hand");
    if (table_q[20][0] != entry(0, 1, RowSourceFuse, 14) || table_q[20][1] != '0)
      fail("bank 20 by hand");
    if (table_q[21][1] != entry(0, 1, RowSourceFuse, 7) || table_q[21][0] != '0)
      fail("bank 21 by hand");
    if (table_q[22][0] != entry(
            1, 0, RowSourceFuse, 9
        ) || table_q[22][1] != entry(
            0, 1, RowSourceSoft, 9
        )) begin
      fail("bank 22 by hand");
    end
    if (table_q[23][1] != entry(
            0, 1, RowSourceFuse, 4
        ) || table_q[23][0] != entry(
            0, 1, RowSourceSoft, 10
        )) begin
      fail("bank 23 by hand");
    end
    begin
      int retests[NumBanks];
      for (int bank = 0; bank < NumBanks; bank++) retests[bank] = 0;
      foreach (starts[index]) begin
        if (starts[index].active && !starts[index].spare_rows) retests[starts[index].bank]++;
      end
      if (retests[20] != 0 || retests[21] != 0 || retests[22] != 1 || retests[23] != 1)
        fail("retests of the fused banks by hand");
    end
    if (retired != (NumBanks'(1) << 11 | NumBanks'(1) << 13 | NumBanks'(1) << 17))
      fail("retired banks by hand");
    if (status.soft_rows != 8 || status.cam_banks != 3) fail("repair counters by hand");
    if (load_live[NumChannels-1] || !load_live[NumChannels-2]) fail("live channels by hand");
  endfunction

  initial begin
    rst_n = 1'b0;
    now = 0;
    errors = 0;
    scripted = 1'b0;
    case_name = "setup";
    clear_settings();
    wait_cycles(3);

    // good records: maps, a bad spare, unused words, no boot test
    clear_settings();
    fuse_map(0, 0, FuseKindMap, 5);
    fuse_map(0, 1, FuseKindMap, 9);
    fuse_map(3, 1, FuseKindBad, 0);
    fuse_map(NumBanks - 1, 0, FuseKindMap, 31);
    run_case("good map");
    if (table_q[0][0] != entry(
            0, 1, RowSourceFuse, 5
        ) || table_q[3][1] != entry(
            1, 0, RowSourceFuse, 0
        )) begin
      fail("good map by hand");
    end
    if (status.fuse_loaded != 4 || status.fuse_refused != 0) fail("good map counters by hand");
    check_pass_through();

    // refused records: a flipped check bit, a blank kind with a matching check, another word's
    // record, a duplicate row, and a word taken at the last cycle before the timeout
    clear_settings();
    fuse_map(1, 0, FuseKindMap, 4);
    fuse_mem[3] = fuse_record(fuse_addr_t'(3), FuseKindMap, row_t'(6)) ^ 16'h0100;
    fuse_mem[4] = fuse_record(fuse_addr_t'(4), FuseKindBlank, '0);
    fuse_mem[5] = fuse_record(fuse_addr_t'(7), FuseKindMap, row_t'(1));
    fuse_map(4, 0, FuseKindMap, 17);
    fuse_map(4, 1, FuseKindMap, 17);
    fuse_map(6, 0, FuseKindBad, 0);
    fuse_map(6, 1, FuseKindMap, 17);
    fuse_latency[20] = FuseTimeout - 1;
    // a refused record leaves entry 0 empty, so spare 1 may map the same row
    fuse_mem[14] = fuse_record(fuse_addr_t'(14), FuseKindMap, row_t'(3)) ^ 16'h8000;
    fuse_map(7, 1, FuseKindMap, 3);
    fuse_map(10, 0, FuseKindMap, 8);
    run_case("refused records");
    if (table_q[4][1] != '0 || table_q[4][0] != entry(0, 1, RowSourceFuse, 17))
      fail("duplicate by hand");
    if (status.fuse_refused != 5 || status.fuse_loaded != 6) fail("refused counters by hand");
    if (table_q[7][1] != entry(0, 1, RowSourceFuse, 3) || table_q[7][0] != '0)
      fail("refused entry 0 by hand");

    // an unpowered fuse block reads all zero, a stuck block all one
    clear_settings();
    for (int word = 0; word < 128; word++) fuse_mem[word] = '0;
    run_case("all-zero block");
    if (status.fuse_refused != FuseWords) fail("all-zero block by hand");
    clear_settings();
    for (int word = 0; word < 128; word++) fuse_mem[word] = '1;
    run_case("all-one block");

    // a stuck address bit reads the neighbour's records, which fail their check
    clear_settings();
    fuse_map(2, 0, FuseKindMap, 11);
    fuse_map(8, 0, FuseKindBad, 0);
    fuse_map(9, 1, FuseKindMap, 3);
    stuck_bit   = 1;
    stuck_value = 1'b0;
    run_case("stuck address bit");
    clear_settings();
    fuse_map(2, 1, FuseKindMap, 11);
    stuck_bit   = 5;
    stuck_value = 1'b1;
    run_case("stuck address bit high");

    // no answer: the load ends at the silent word with the records so far
    clear_settings();
    fuse_map(1, 1, FuseKindMap, 7);
    fuse_map(3, 0, FuseKindMap, 7);
    fuse_silent_from = 5;
    run_case("timeout");
    if (table_q[1][1] != entry(0, 1, RowSourceFuse, 7) || table_q[3][0] != '0)
      fail("timeout by hand");
    clear_settings();
    fuse_silent_from = 0;
    run_case("timeout at the first word");
    clear_settings();
    fuse_map(2, 0, FuseKindMap, 1);
    fuse_latency[9] = FuseTimeout;
    run_case("answer one cycle late");

    // soft repair, cam, retirement and the roles after three retirements
    repair_settings();
    run_case("soft repair");
    check_repair_by_hand();
    check_pass_through();

    // boot test with nothing failing: spares ready, no report
    clear_settings();
    cfg_test = 1'b1;
    run_case("boot test clean");

    // banks that did not come up: left out of the clear and the boot test, retired at the role
    // assignment, so the roles move up and no spare is left
    clear_settings();
    dead[1] = 1'b1;
    dead[NumBanks-1] = 1'b1;
    run_case("dead banks");
    if (load_role[1] != RoleRetired || load_role[2] != RoleReadout || load_owner[2] != 0
        || load_accum[1] != 3 || retired != (NumBanks'(1) << 1 | NumBanks'(1) << (NumBanks - 1))
        || int'(status.phase) != 4) begin
      fail("dead banks by hand");
    end

    // the same with the boot test, a failing bank besides, and a power phase that ends late
    clear_settings();
    cfg_test = 1'b1;
    power_cycles = 3000;
    dead[0] = 1'b1;
    dead[20] = 1'b1;
    row_fault[4][10] = 1'b1;
    run_case("dead banks with the boot test and a late power phase");
    if (starts.size() == 0 || starts[0].bank != 1 || starts[0].engine != 0) begin
      fail("first boot test not of bank 1 on engine 0");
    end
    if (clear_start_cycle != first_cycle + power_cycles + 1) fail("late power phase by hand");

    // more banks that did not come up than the assignment walk has cycles, so that the load
    // waits for their reports
    clear_settings();
    for (int bank = 0; bank < 22; bank++) dead[bank] = 1'b1;
    run_case("many dead banks");
    if (load_live != NumChannels'(16'h003f) || load_accum[0] != 22) fail("many dead banks by hand");

    // two retired banks: every channel live, no spare left
    clear_settings();
    cfg_test = 1'b1;
    row_fault[0][0] = 1'b1;
    row_fault[0][1] = 1'b1;
    row_fault[0][2] = 1'b1;
    row_fault[33][4] = 1'b1;
    row_fault[33][5] = 1'b1;
    row_fault[33][6] = 1'b1;
    run_case("no spare left");
    if (load_role[1] != RoleAccum || load_accum[0] != 1 || load_readout[NumChannels-1] != 32) begin
      fail("no spare left by hand");
    end

    // random fault maps and fuse records
    for (int index = 0; index < 6; index++) begin
      random_settings();
      run_case($sformatf("random %0d", index));
    end

    // the reference clear ends long after the roles
    clear_settings();
    ref_cycles = 4000;
    run_case("late reference clear");

    // a reset in every phase
    repair_settings();
    clear_cycles = 60;
    reset_in("reset in power", BootPower, 10);
    reset_in("reset in clear", BootClear, 20);
    reset_in("reset in fuse", BootFuse, 90);
    reset_in("reset in test", BootTest, 40);
    begin
      longint limit;
      // again while a failed test sits with the allocator
      case_name = "reset in allocation (interrupted)";
      start_boot();
      limit = now + BootLimit;
      while (!alloc_repair_bus.take && now < limit) @(posedge clk);
      wait_cycles(1);
      run_case("reset in allocation");
    end
    reset_in("reset in assign", BootAssign, 3);
    reset_in("reset when done", BootDone, 10);

    if (u_boot.u_pcs_boot_checker.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", u_boot.u_pcs_boot_checker.failures));
    end
    if (errors == 0) begin
      $display("PASS tb_boot");
      $finish;
    end else begin
      $display("FAIL tb_boot: %0d errors", errors);
      $fatal(1, "tb_boot failed");
    end
  end

endmodule
