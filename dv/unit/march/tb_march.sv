module tb_march;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;
  import tb_march_model_pkg::*;

  localparam mem_id_t MemIndex = '0;
  localparam int unsigned NumBanks = 34;
  // per-bank share of the rotation budget of 40 slots of 200 us
  localparam longint unsigned ProgramBudget = 190000;
  localparam longint unsigned ClearOverheadMax = 32;
  localparam longint unsigned ReportLatencyMax = 4;
  localparam longint unsigned CycleLimit = 12_000_000;
  localparam bit SpareRowsChoice[2] = '{1'b0, 1'b1};

  // march c- with retention pauses, as the interface specification gives it
  localparam int unsigned SpecDefaultLast = 7;
  localparam longint unsigned SpecPause = 42500;
  localparam logic [31:0] SpecDefault[8] = '{
      32'h0000_0090,
      32'h0053_020c,
      32'h0000_0620,
      32'h0053_020c,
      32'h0000_0320,
      32'h0000_0621,
      32'h0000_0321,
      32'h0000_0010
  };

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  pcs_cfg_if cfg ();
  pcs_test_if test ();
  pcs_bank_if #(.AddrWidth(PhysAddrWidth)) bank ();
  pcs_err_if err ();

  pcs_march u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg(cfg),
      .test(test),
      .bank(bank),
      .err(err)
  );

  // router model: requests registered next to the memory, read data next to the engine; a
  // logical word goes through the row map and the repair cam, as in the bank port router
  logic       mem_rd_en;
  logic       mem_wr_en;
  phys_addr_t mem_rd_addr;
  phys_addr_t mem_wr_addr;
  word_t      mem_wr_data;
  word_t      mem_rd_data;
  logic       mem_rd_valid;
  logic       rd_issued;
  logic [1:0] cam_rd_hit;
  word_t      cam_rd_data[2];
  int         router_row_spare[ModelLogicalRows];
  bit         router_cam_has[ModelLogicalWords];
  word_t      router_cam_word[ModelLogicalWords];

  function automatic bit cam_hit(phys_addr_t addr);
    return int'(addr) < ModelLogicalWords && router_cam_has[addr];
  endfunction

  function automatic phys_addr_t route(phys_addr_t addr);
    int spare;
    if (int'(addr) >= ModelLogicalWords) begin
      return addr;
    end
    spare = router_row_spare[addr/ModelRowWords];
    if (spare < 0) begin
      return addr;
    end
    return phys_addr_t'((ModelLogicalRows + spare) * ModelRowWords + addr % ModelRowWords);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_rd_en <= 1'b0;
      mem_wr_en <= 1'b0;
      rd_issued <= 1'b0;
      mem_rd_valid <= 1'b0;
      bank.rd_valid <= 1'b0;
      cam_rd_hit <= '0;
    end else begin
      mem_rd_en <= bank.rd_en && !cam_hit(bank.rd_addr);
      mem_wr_en <= bank.wr_en && !cam_hit(bank.wr_addr);
      rd_issued <= bank.rd_en;
      mem_rd_valid <= rd_issued;
      bank.rd_valid <= mem_rd_valid;
      cam_rd_hit <= {cam_rd_hit[0], bank.rd_en && cam_hit(bank.rd_addr)};
      if (bank.wr_en && cam_hit(bank.wr_addr)) begin
        router_cam_word[bank.wr_addr] <= bank.wr_data;
      end
    end
    mem_rd_addr <= route(bank.rd_addr);
    mem_wr_addr <= route(bank.wr_addr);
    mem_wr_data <= bank.wr_data;
    cam_rd_data[0] <= cam_hit(bank.rd_addr) ? router_cam_word[bank.rd_addr] : '0;
    cam_rd_data[1] <= cam_rd_data[0];
    bank.rd_data <= cam_rd_hit[1] ? cam_rd_data[1] : mem_rd_data;
  end

  pcs_ram_1r1w #(
      .Words(PhysWords),
      .Width(WordWidth),
      .MemId(MemIndex)
  ) u_ram (
      .clk_i(clk),
      .rd_en_i(mem_rd_en),
      .rd_addr_i(mem_rd_addr),
      .rd_data_o(mem_rd_data),
      .wr_en_i(mem_wr_en),
      .wr_addr_i(mem_wr_addr),
      .wr_data_i(mem_wr_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // monitor records

  typedef struct {
    longint unsigned cycle;
    bit              write;
    int unsigned     addr;
    word_t           data;
  } request_t;

  typedef struct {
    longint unsigned cycle;
    word_t           data;
  } response_t;

  typedef struct {
    longint unsigned cycle;
    err_class_e      err_class;
    mem_id_t         mem;
    ref_addr_t       addr;
    check_t          syndrome;
  } report_t;

  typedef struct {
    longint unsigned                        cycle;
    bit                                     pass;
    int unsigned                            count;
    bit                                     overflow;
    logic [MaxFails-1:0][BankAddrWidth-1:0] words;
    row_set_t                               rows;
  } result_t;

  request_t requests[$];
  response_t responses[$];
  report_t reports[$];
  result_t results[$];
  int unsigned errors;
  int unsigned tests_run;
  bank_id_t expected_bank;
  bit in_reset_prev;
  longint unsigned start_latency;
  bit start_latency_known;
  // cycles from start to done beyond the operations and the clear, from the default program
  longint unsigned clear_overhead;
  bit clear_overhead_known;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint unsigned known_overhead();
    if (!clear_overhead_known) begin
      fail("no figure from the default program to time this test against");
    end
    return clear_overhead;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_reset_prev && (bank.rd_en || bank.wr_en || test.busy || test.done || err.valid)) begin
        fail("engine active in reset");
      end
      in_reset_prev <= 1'b1;
    end else begin
      in_reset_prev <= 1'b0;
      if (bank.rd_en) begin
        requests.push_back('{cycle, 1'b0, int'(bank.rd_addr), '0});
        if (bank.rd_bank !== expected_bank) begin
          fail($sformatf("read for bank %0d, test runs on %0d", bank.rd_bank, expected_bank));
        end
      end
      if (bank.wr_en) begin
        requests.push_back('{cycle, 1'b1, int'(bank.wr_addr), bank.wr_data});
        if (bank.wr_bank !== expected_bank) begin
          fail($sformatf("write for bank %0d, test runs on %0d", bank.wr_bank, expected_bank));
        end
      end
      if (bank.rd_en && bank.wr_en) begin
        fail("read and write in one cycle");
      end
      if (bank.rd_valid) begin
        responses.push_back('{cycle, bank.rd_data});
      end
      if (err.valid) begin
        reports.push_back('{cycle, err.err_class, err.mem, err.addr, err.syndrome});
      end
      if (test.done) begin
        results.push_back('{cycle, test.pass, int'(test.fail_count), test.fail_overflow,
                          test.fail_word, test.fail_rows});
      end
    end
  end

  // stimulus helpers

  function automatic logic [31:0] element(bit down, bit fast_row, bit first_only,
                                          int unsigned count, bit writes[6], bit inverts[6]);
    logic [31:0] word;
    word = '0;
    word[0] = down;
    word[1] = fast_row;
    word[3] = first_only;
    word[6:4] = 3'(count);
    for (int unsigned index = 0; index < count; index++) begin
      word[7+2*index] = writes[index];
      word[8+2*index] = inverts[index];
    end
    return word;
  endfunction

  // ops as a string: w0 w1 r0 r1, one letter pair per operation
  function automatic logic [31:0] element_text(bit down, bit fast_row, bit first_only, string text);
    bit writes[6];
    bit inverts[6];
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index + 1 < text.len(); index += 3) begin
      writes[count]  = text[index] == "w";
      inverts[count] = text[index+1] == "1";
      count++;
    end
    return element(down, fast_row, first_only, count, writes, inverts);
  endfunction

  function automatic logic [31:0] pause(int unsigned length, bit first_only);
    logic [31:0] word;
    word = '0;
    word[2] = 1'b1;
    word[3] = first_only;
    word[31:7] = 25'(length);
    return word;
  endfunction

  // consistent random element: every read expects what the word holds, and a
  // first-background-only element leaves the word as it found it
  function automatic logic [31:0] random_element(ref int state, input bit first_word,
                                                 input bit first_only, input bit consistent);
    bit writes[6];
    bit inverts[6];
    int unsigned count;
    int entry_state;
    count = $urandom_range(1, MaxOps);
    entry_state = state;
    for (int unsigned index = 0; index < count; index++) begin
      if (!consistent) begin
        writes[index]  = $urandom_range(0, 1) == 1;
        inverts[index] = $urandom_range(0, 1) == 1;
      end else if (state < 0 || (first_word && index == 0) || $urandom_range(0, 1) == 1) begin
        writes[index] = 1'b1;
        inverts[index] = $urandom_range(0, 1) == 1;
        state = int'(inverts[index]);
      end else begin
        writes[index]  = 1'b0;
        inverts[index] = state == 1;
      end
    end
    if (consistent && first_only && state != entry_state) begin
      if (count < MaxOps) begin
        count++;
      end
      writes[count-1] = 1'b1;
      inverts[count-1] = entry_state == 1;
      state = entry_state;
    end
    return element(
        $urandom_range(0, 1) == 1, $urandom_range(0, 1) == 1, first_only, count, writes, inverts
    );
  endfunction

  task automatic random_program(march_model model, bit consistent, int unsigned max_last);
    int state;
    model.last = $urandom_range(0, max_last);
    state = -1;
    for (int unsigned index = 0; index < MaxElements; index++) begin
      model.program_words[index] = $urandom();
    end
    for (int unsigned index = 0; index <= model.last; index++) begin
      int unsigned kind;
      bit first_only;
      kind = (index == 0) ? 0 : $urandom_range(0, 5);
      first_only = (index != 0) && ($urandom_range(0, 3) == 0);
      if (kind == 5) begin
        model.program_words[index] =
            pause($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 300), first_only);
      end else begin
        model.program_words[index] = random_element(state, index == 0, first_only, consistent);
      end
    end
  endtask

  function automatic march_model new_model(int unsigned last, bit [6:0] mask);
    march_model model;
    model = new();
    model.last = last;
    model.bg_mask = mask;
    return model;
  endfunction

  // cells flipped after the memory is filled, as physical word * 64 + bit
  int unsigned flips[$];

  // memory contents and faults, the same in the memory cell and the model; a cleared start
  // holds the zero word everywhere, as a bank that passed its test and was cleared
  task automatic prepare_memory(march_model model, sram_fault_t faults[$], bit cleared);
    sram_clear_faults(MemIndex);
    model.faults.delete();
    for (int unsigned addr = 0; addr < PhysWords; addr++) begin
      model_word_t word;
      word = cleared ? '0 : model_word_t'({$urandom(), $urandom()});
      sram_poke(MemIndex, addr, sram_word_t'(word));
      model.cells[addr] = word;
    end
    foreach (flips[index]) begin
      int unsigned addr;
      addr = flips[index] / 64;
      model.cells[addr][flips[index]%64] = !model.cells[addr][flips[index]%64];
      sram_poke(MemIndex, addr, sram_word_t'(model.cells[addr]));
    end
    flips.delete();
    foreach (router_row_spare[row]) begin
      router_row_spare[row] = model.row_spare[row];
    end
    foreach (router_cam_has[addr]) begin
      router_cam_has[addr]  = model.cam_has[addr];
      router_cam_word[addr] = model.cam_word[addr];
    end
    foreach (faults[index]) begin
      if (!sram_add_fault(MemIndex, faults[index])) begin
        fail($sformatf("fault refused: %s", sram_describe(faults[index])));
      end
      model.add_fault(faults[index]);
    end
  endtask

  task automatic drive_program(march_model model);
    for (int unsigned index = 0; index < MaxElements; index++) begin
      cfg.march_program[index] <= model.program_words[index];
    end
    cfg.march_last <= 4'(model.last);
    cfg.march_backgrounds <= model.bg_mask;
  endtask

  task automatic scramble_config();
    for (int unsigned index = 0; index < MaxElements; index++) begin
      cfg.march_program[index] <= $urandom();
    end
    cfg.march_last <= 4'($urandom());
    cfg.march_backgrounds <= 7'($urandom());
  endtask

  // one test: start, wait for done, compare everything with the model
  typedef struct {
    int scramble_after;
    int restart_after;
    bit clean_memory;
    bit print_gaps;
    bit release_reset;
    bit boot_keeps_config;
    bit cleared_start;
  } options_t;

  function automatic options_t default_options();
    options_t options;
    options.scramble_after = -1;
    options.restart_after = -1;
    options.clean_memory = 1'b1;
    options.print_gaps = 1'b0;
    options.release_reset = 1'b0;
    options.boot_keeps_config = 1'b0;
    options.cleared_start = 1'b0;
    return options;
  endfunction

  // boot, spare_rows, skip_rows and wake come from the model; the engine must take
  // them with the start alone, so they change randomly in every later cycle
  task automatic scramble_mode();
    test.wake <= 1'($urandom());
    test.boot <= 1'($urandom());
    test.spare_rows <= 1'($urandom());
    test.skip_rows <= 2'($urandom());
  endtask

  task automatic run_test(string name, march_model model, sram_fault_t faults[$], options_t options,
                          output longint unsigned total);
    longint unsigned start_cycle;
    longint unsigned limit;
    longint unsigned waited;
    int unsigned reads;
    int unsigned index;
    int unsigned errors_before;
    result_t result;
    bit seen[];
    string overflow_note;

    errors_before = errors;
    tests_run++;
    while (test.busy) begin
      @(posedge clk);
    end
    prepare_memory(model, faults, options.cleared_start);
    model.run();
    // a boot test runs the reset-value program and a wake check its own pass, whatever the
    // configuration holds
    if (model.boot || model.wake) begin
      if (!options.boot_keeps_config) begin
        scramble_config();
      end
    end else begin
      drive_program(model);
    end
    expected_bank = bank_id_t'($urandom_range(0, NumBanks - 1));
    requests.delete();
    responses.delete();
    reports.delete();
    results.delete();

    test.bank <= expected_bank;
    test.wake <= model.wake;
    test.boot <= model.boot;
    test.spare_rows <= model.rows == ModelRows;
    test.skip_rows <= model.skip;
    test.start <= 1'b1;
    if (options.release_reset) begin
      rst_n <= 1'b1;
    end
    @(posedge clk);
    start_cycle = cycle;
    test.start <= 1'b0;
    test.bank  <= '0;
    scramble_mode();

    limit  = model.program_cycles + longint'(model.words()) + 1000;
    waited = 0;
    while (results.size() == 0 && waited < limit) begin
      scramble_mode();
      if (options.scramble_after >= 0 && waited == longint'(options.scramble_after)) begin
        scramble_config();
      end
      if (options.restart_after >= 0 && waited == longint'(options.restart_after)) begin
        test.start <= 1'b1;
        test.bank  <= expected_bank ^ 6'h01;
      end else begin
        test.start <= 1'b0;
      end
      @(posedge clk);
      waited++;
    end
    test.start <= 1'b0;
    if (results.size() == 0) begin
      fail($sformatf("%s: no done within %0d cycles", name, limit));
      return;
    end
    repeat (20) @(posedge clk);
    result = results[0];
    total  = result.cycle - start_cycle;

    if (results.size() != 1) begin
      fail($sformatf("%s: %0d done pulses", name, results.size()));
    end

    // program operations, in order and on time
    if (requests.size() < model.program_ops) begin
      fail($sformatf(
           "%s: %0d requests, model has %0d program operations",
           name,
           requests.size(),
           model.program_ops
           ));
      return;
    end
    if (model.program_ops > 0) begin
      longint unsigned latency;
      latency = requests[0].cycle - start_cycle - model.ops[0].offset;
      if (!start_latency_known) begin
        start_latency = latency;
        start_latency_known = 1'b1;
      end else if (latency != start_latency) begin
        fail($sformatf(
             "%s: first operation %0d cycles after start, %0d before", name, latency, start_latency
             ));
      end
    end
    for (index = 0; index < model.program_ops; index++) begin
      request_t  seen_request;
      model_op_t expected;
      seen_request = requests[index];
      expected = model.ops[index];
      if (seen_request.write != expected.write || seen_request.addr != expected.addr ||
          (expected.write && seen_request.data !== expected.data) ||
          seen_request.cycle - requests[0].cycle != expected.offset - model.ops[0].offset) begin
        fail($sformatf(
             "%s: operation %0d is %s %0d at +%0d, model %s %0d at +%0d (element %0d, bg %0d)",
             name,
             index,
             seen_request.write ? "write" : "read",
             seen_request.addr,
             seen_request.cycle - requests[0].cycle,
             expected.write ? "write" : "read",
             expected.addr,
             expected.offset - model.ops[0].offset,
             expected.element,
             expected.bg
             ));
        break;
      end
    end

    if (options.print_gaps) begin
      for (index = 1; index < model.program_ops; index++) begin
        if (requests[index].cycle - requests[index-1].cycle > 1) begin
          $display("  %s: gap of %0d idle cycles before operation %0d (element %0d)", name,
                   requests[index].cycle - requests[index-1].cycle - 1, index,
                   model.ops[index].element);
        end
      end
    end

    // every word of the test space, and no other, takes the same number of operations,
    // and a skipped word none
    if (model.program_ops > 0) begin
      int unsigned touched[];
      int unsigned per_word;
      per_word = model.program_ops / model.accessed_words();
      touched = new[PhysWords];
      for (index = 0; index < model.program_ops; index++) begin
        if (requests[index].addr >= model.words()) begin
          fail($sformatf(
               "%s: operation %0d at word %0d, beyond the %0d rows under test",
               name,
               index,
               requests[index].addr,
               model.rows
               ));
          break;
        end
        touched[requests[index].addr]++;
      end
      for (int unsigned addr = 0; addr < model.words(); addr++) begin
        if (touched[addr] != (model.skipped(addr) ? 0 : per_word)) begin
          fail($sformatf(
               "%s: word %0d takes %0d operations, %0d expected",
               name,
               addr,
               touched[addr],
               model.skipped(addr) ? 0 : per_word
               ));
          break;
        end
      end
    end

    // no bank access within a pause
    if (model.program_ops > 0) begin
      foreach (model.pauses[pause_index]) begin
        longint unsigned window_start;
        longint unsigned window_end;
        int unsigned accesses;
        window_start = requests[0].cycle - model.ops[0].offset + model.pauses[pause_index].offset;
        window_end = window_start + model.pauses[pause_index].length;
        accesses = 0;
        foreach (requests[request_index]) begin
          if (requests[request_index].cycle >= window_start &&
              requests[request_index].cycle < window_end) begin
            accesses++;
          end
        end
        if (accesses != 0) begin
          fail($sformatf(
               "%s: %0d bank accesses within the pause of element %0d, background %0d",
               name,
               accesses,
               model.pauses[pause_index].element,
               model.pauses[pause_index].bg
               ));
        end
      end
    end

    // read returns against the model memory
    reads = 0;
    for (index = 0; index < model.program_ops; index++) begin
      if (!model.ops[index].write) begin
        if (reads >= responses.size()) begin
          fail($sformatf("%s: read %0d never returned", name, reads));
          break;
        end
        if (responses[reads].cycle != requests[index].cycle + longint'(BankReadLatency)) begin
          fail($sformatf(
               "%s: read %0d returned after %0d cycles",
               name,
               reads,
               responses[reads].cycle - requests[index].cycle
               ));
        end
        if (responses[reads].data !== model.read_value[reads]) begin
          fail($sformatf(
               "%s: read %0d of word %0d returned %h, model memory %h",
               name,
               reads,
               model.ops[index].addr,
               responses[reads].data,
               model.read_value[reads]
               ));
          break;
        end
        reads++;
      end
    end
    if (responses.size() != reads) begin
      fail($sformatf("%s: %0d read returns for %0d reads", name, responses.size(), reads));
    end

    // clear of a passing bank, one zero write per word of the test space in increasing order,
    // skipped words left out; a wake check writes nothing and leaves every cell as it was
    if (model.wake) begin
      if (requests.size() != model.program_ops) begin
        fail($sformatf("%s: %0d requests beyond the wake reads", name,
                       requests.size() - model.program_ops));
      end
      foreach (requests[index]) begin
        if (requests[index].write) begin
          fail($sformatf("%s: write to word %0d in a wake check", name, requests[index].addr));
          break;
        end
      end
      if (responses.size() > 0 && result.cycle <= responses[$].cycle) begin
        fail($sformatf("%s: done before the last read was compared", name));
      end
      for (int unsigned addr = 0; addr < PhysWords; addr++) begin
        if (sram_peek(MemIndex, addr) != model.cells[addr]) begin
          fail($sformatf("%s: word %0d changed by a wake check", name, addr));
          break;
        end
      end
      foreach (router_cam_word[addr]) begin
        if (router_cam_has[addr] && router_cam_word[addr] !== model.cam_word[addr]) begin
          fail($sformatf("%s: cam word %0d changed by a wake check", name, addr));
        end
      end
    end else if (model.pass) begin
      int unsigned clear_addr[$];
      for (int unsigned addr = 0; addr < model.words(); addr++) begin
        if (!model.skipped(addr)) begin
          clear_addr.push_back(addr);
        end
      end
      seen = new[model.words()];
      if (requests.size() != model.program_ops + clear_addr.size()) begin
        fail($sformatf(
             "%s: %0d requests after the program, %0d expected",
             name,
             requests.size() - model.program_ops,
             clear_addr.size()
             ));
      end else begin
        for (index = model.program_ops; index < requests.size(); index++) begin
          if (!requests[index].write || requests[index].data !== '0 ||
              seen[requests[index].addr] ||
              requests[index].addr != clear_addr[index-model.program_ops]) begin
            fail($sformatf("%s: clear request %0d is not a fresh zero write", name, index));
            break;
          end
          seen[requests[index].addr] = 1'b1;
        end
        if (result.cycle <= requests[$].cycle + longint'(BankWriteLatency) - 1) begin
          fail($sformatf("%s: done before the last write is visible", name));
        end
        if (model.program_ops > 0) begin
          $display("  %s: clear starts %0d cycles after the last program operation", name,
                   requests[model.program_ops].cycle - requests[model.program_ops-1].cycle);
        end
      end
      if (options.clean_memory) begin
        for (int unsigned addr = 0; addr < model.words(); addr++) begin
          if (model.skipped(addr) && sram_peek(MemIndex, addr) != model.cells[addr]) begin
            fail($sformatf("%s: skipped word %0d changed", name, addr));
            break;
          end
          if (!model.skipped(addr) && sram_peek(MemIndex, addr) != '0) begin
            fail($sformatf("%s: word %0d not cleared", name, addr));
            break;
          end
        end
        // rows outside the test keep their contents
        for (int unsigned addr = model.words(); addr < PhysWords; addr++) begin
          if (sram_peek(MemIndex, addr) != model.cells[addr]) begin
            fail($sformatf("%s: word %0d outside the test changed", name, addr));
            break;
          end
        end
      end
    end else begin
      if (requests.size() != model.program_ops) begin
        fail($sformatf(
             "%s: %0d requests after a failing program", name, requests.size() - model.program_ops
             ));
      end
      if (responses.size() > 0 && result.cycle <= responses[$].cycle) begin
        fail($sformatf("%s: done before the last read was compared", name));
      end
    end

    // result, failing rows and fail log
    if (result.pass != model.pass) begin
      fail($sformatf("%s: pass %0d, model %0d", name, result.pass, model.pass));
    end
    if (result.rows !== model.fail_rows) begin
      fail($sformatf("%s: failing rows %h, model %h", name, result.rows, model.fail_rows));
    end
    if (result.count != model.expected_count() || result.overflow != model.expected_overflow()) begin
      fail($sformatf(
           "%s: %0d failing words overflow %0d, model %0d words (%0d distinct)",
           name,
           result.count,
           result.overflow,
           model.expected_count(),
           model.fail_words.size()
           ));
    end else begin
      for (index = 0; index < result.count; index++) begin
        bit found;
        found = 1'b0;
        for (int unsigned other = 0; other < result.count; other++) begin
          if (int'(result.words[other]) == model.fail_words[index]) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf("%s: failing word %0d missing from the log", name, model.fail_words[index]
               ));
        end
      end
    end

    // march_fail report
    if (model.pass) begin
      if (reports.size() != 0) begin
        fail($sformatf("%s: %0d reports from a passing test", name, reports.size()));
      end
    end else if (reports.size() != 1) begin
      fail($sformatf("%s: %0d reports from a failing test", name, reports.size()));
    end else begin
      longint unsigned latency;
      latency = reports[0].cycle - responses[model.first_fail_read].cycle;
      if (reports[0].err_class != ErrMarchFail || reports[0].mem != mem_id_t'(expected_bank) ||
          reports[0].syndrome != '0 ||
          int'(reports[0].addr) != model.first_fail_addr) begin
        fail($sformatf(
             "%s: report class %0d mem %0d addr %0d, model word %0d",
             name,
             reports[0].err_class,
             reports[0].mem,
             reports[0].addr,
             model.first_fail_addr
             ));
      end
      if (latency > ReportLatencyMax) begin
        fail($sformatf("%s: report %0d cycles after the failing compare", name, latency));
      end
      $display("  %s: march_fail for word %0d, %0d cycles after the failing read data", name,
               reports[0].addr, latency);
    end

    // results held after done
    if (test.busy || test.pass != result.pass || int'(test.fail_count) != result.count ||
        test.fail_overflow != result.overflow || test.fail_word != result.words ||
        test.fail_rows != result.rows) begin
      fail($sformatf("%s: result not held after done", name));
    end

    overflow_note = model.expected_overflow() ? " (overflow)" : "";
    $display(
        "%s %s: %0d operations, %0d cycles from start to done, %0d failing words%s, rows %h, bank %0d",
        (errors == errors_before) ? "ok  " : "BAD ", name, model.program_ops, total,
        model.fail_words.size(), overflow_note, model.fail_rows, expected_bank);
  endtask

  // faults

  function automatic sram_fault_t fault_at(sram_fault_kind_e kind, int unsigned addr,
                                           int unsigned bit_index, bit value);
    sram_fault_t fault;
    fault = sram_fault(kind, addr, bit_index);
    fault.value = value;
    return fault;
  endfunction

  function automatic sram_fault_t coupling(sram_fault_kind_e kind, int unsigned addr,
                                           int unsigned bit_index, int unsigned partner_addr,
                                           int unsigned partner_bit, bit trigger, bit value);
    sram_fault_t fault;
    fault = sram_fault(kind, addr, bit_index);
    fault.partner_addr = partner_addr;
    fault.partner_bit = partner_bit;
    fault.trigger = trigger;
    fault.value = value;
    return fault;
  endfunction

  // test list

  // idle stretches of at least a pause between bank requests, seen at the bank port
  function automatic int unsigned long_gaps(longint unsigned length);
    int unsigned count;
    count = 0;
    for (int unsigned index = 1; index < requests.size(); index++) begin
      if (requests[index].cycle - requests[index-1].cycle - 1 >= length) begin
        count++;
        if (requests[index].cycle - requests[index-1].cycle - 1 != length) begin
          fail($sformatf(
               "idle stretch of %0d cycles, pause of %0d",
               requests[index].cycle - requests[index-1].cycle - 1,
               length
               ));
        end
      end
    end
    return count;
  endfunction

  function automatic bit back_to_back(int unsigned first, int unsigned count);
    return requests[first+count-1].cycle - requests[first].cycle + 1 == longint'(count);
  endfunction

  task automatic test_default();
    march_model model;
    sram_fault_t none[$];
    longint unsigned total;
    longint unsigned program_cycles;
    model = new_model(SpecDefaultLast, 7'h7f);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end
    run_test("default", model, none, default_options(), total);

    // both pauses once, in the first background
    program_cycles = 7 * 10 * 1024 + 2 * SpecPause;
    if (model.program_cycles != program_cycles || model.pauses.size() != 2) begin
      fail($sformatf(
           "default program: model has %0d cycles and %0d pauses",
           model.program_cycles,
           model.pauses.size()
           ));
    end
    if (long_gaps(SpecPause) != 2) begin
      fail("default program: the bank port does not show two idle pauses");
    end
    $display(
        "MEASURED default program with clear: %0d cycles (7 x 10 x 1024 + 2 x 42500 = %0d, 1024 clear, %0d more)",
        total, program_cycles, total - program_cycles - 1024);
    $display("MEASURED first operation %0d cycles after start", start_latency);
    clear_overhead = total - program_cycles - 1024;
    clear_overhead_known = 1'b1;
    if (total > ProgramBudget || total > program_cycles + 1024 + ClearOverheadMax) begin
      fail($sformatf("default program takes %0d cycles", total));
    end
  endtask

  task automatic test_backgrounds();
    march_model model;
    sram_fault_t none[$];
    longint unsigned total;
    for (int unsigned bg = 0; bg <= NumBackgrounds; bg++) begin
      model = new_model(5, (bg == NumBackgrounds) ? 7'h7f : 7'(1 << bg));
      model.program_words[0] = element_text(0, 0, 0, "w0");
      model.program_words[1] = element_text(0, 1, 0, "r0 w1 r1");
      model.program_words[2] = element_text(1, 0, 0, "r1 w0");
      model.program_words[3] = element_text(1, 1, 0, "r0 w1 w0 r0");
      model.program_words[4] = element_text(0, 0, 0, "r0 w1 r1 w0 r0");
      model.program_words[5] = element_text(1, 0, 1, "r0 r0 w1 r1 w0 r0");
      if (bg == NumBackgrounds) begin
        model.program_words[3] = element_text(1, 1, 1, "r0 w1 w0 r0");
      end
      run_test($sformatf("background %0s", (bg == NumBackgrounds) ? "all" : $sformatf("%0d", bg)),
               model, none, default_options(), total);
    end
  endtask

  task automatic test_pauses();
    march_model model;
    sram_fault_t none[$];
    options_t options;
    longint unsigned total;
    options = default_options();
    options.print_gaps = 1'b1;
    model = new_model(10, 7'h05);
    model.program_words[0] = pause(3, 0);
    model.program_words[1] = element_text(0, 0, 0, "w1");
    model.program_words[2] = pause(1, 0);
    model.program_words[3] = element_text(1, 1, 0, "r1 w0");
    model.program_words[4] = pause(2, 0);
    model.program_words[5] = pause(0, 0);
    model.program_words[6] = element_text(0, 1, 0, "r0");
    model.program_words[7] = pause(37, 1);
    model.program_words[8] = pause(1000, 0);
    model.program_words[9] = element_text(1, 0, 0, "r0 w1 r1");
    model.program_words[10] = pause(5, 0);
    run_test("pauses", model, none, options, total);
  endtask

  task automatic test_empty();
    march_model model;
    sram_fault_t none[$];
    longint unsigned total;
    model = new_model(SpecDefaultLast, 7'h00);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end
    run_test("no background", model, none, default_options(), total);
    model = new_model(2, 7'h7f);
    model.program_words[0] = pause(0, 0);
    model.program_words[1] = pause(0, 1);
    model.program_words[2] = element_text(0, 0, 1, "w0");
    model.program_words[3] = element_text(0, 0, 0, "r1");
    run_test("empty later backgrounds", model, none, default_options(), total);
    model = new_model(15, 7'h40);
    for (int unsigned index = 0; index < MaxElements; index++) begin
      model.program_words[index] = element_text(index[0], index[1], 0, "w1 r1");
    end
    run_test("sixteen elements", model, none, default_options(), total);
  endtask

  task automatic test_latch();
    march_model model;
    sram_fault_t none[$];
    options_t options;
    longint unsigned total;
    options = default_options();
    options.scramble_after = 0;
    model = new_model(2, 7'h22);
    model.program_words[0] = element_text(1, 1, 0, "w1");
    model.program_words[1] = element_text(0, 1, 1, "r1 w0 r0 w1");
    model.program_words[2] = element_text(1, 0, 0, "r1");
    run_test("config changed at start", model, none, options, total);
    options.scramble_after = 3000;
    options.restart_after = 10;
    model.bg_mask = 7'h41;
    run_test("config changed mid-test, start while busy", model, none, options, total);
  endtask

  task automatic test_random(int unsigned count, bit consistent);
    march_model model;
    sram_fault_t none[$];
    longint unsigned total;
    for (int unsigned index = 0; index < count; index++) begin
      bit [6:0] mask;
      mask = 7'(1 << $urandom_range(0, NumBackgrounds - 1));
      if ($urandom_range(0, 1) == 1) begin
        mask |= 7'(1 << $urandom_range(0, NumBackgrounds - 1));
      end
      model = new_model(0, mask);
      random_program(model, consistent, consistent ? 5 : 3);
      run_test($sformatf("random %s %0d", consistent ? "pass" : "fail", index), model, none,
               default_options(), total);
    end
  endtask

  task automatic test_faults();
    march_model model;
    sram_fault_t faults[$];
    options_t options;
    longint unsigned total;
    options = default_options();
    options.clean_memory = 1'b0;

    model = new_model(SpecDefaultLast, 7'h09);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end

    // retention within and beyond the hold of the default pauses, which run
    // in the first of the two backgrounds only
    faults = '{fault_at(FaultRetention, 5, 17, 1'b0)};
    faults[0].cycles = SpecPause;
    run_test("retention of 0 within the pause", model, faults, options, total);
    if (long_gaps(SpecPause) != 2) begin
      fail("default program over two backgrounds: not two pauses at the bank port");
    end
    faults = '{fault_at(FaultRetention, 1000, 50, 1'b1)};
    faults[0].cycles = SpecPause;
    run_test("retention of 1 within the pause", model, faults, options, total);
    faults[0].cycles = SpecPause + 2 * BankWords;
    run_test("retention of 1 beyond the pause", model, faults, options, total);

    faults = '{fault_at(FaultStuckAt, 517, 13, 1'b1)};
    run_test("stuck-at 1", model, faults, options, total);
    faults = '{fault_at(FaultStuckAt, 1023, 54, 1'b0)};
    run_test("stuck-at 0", model, faults, options, total);
    faults = '{fault_at(FaultTransition, 100, 40, 1'b1)};
    run_test("transition up", model, faults, options, total);
    faults = '{fault_at(FaultTransition, 0, 2, 1'b0)};
    run_test("transition down", model, faults, options, total);
    faults = '{coupling(FaultCouplingInversion, 300, 7, 301, 7, 1'b1, 1'b0)};
    run_test("coupling inversion", model, faults, options, total);
    faults = '{coupling(FaultCouplingIdempotent, 641, 20, 640, 20, 1'b1, 1'b0)};
    run_test("coupling idempotent", model, faults, options, total);
    faults = '{coupling(FaultCouplingIdempotent, 77, 30, 77, 31, 1'b0, 1'b1)};
    run_test("coupling in one word", model, faults, options, total);
    faults = '{coupling(FaultAddrOtherCell, 12, 0, 28, 0, 1'b0, 1'b0)};
    run_test("address other cell", model, faults, options, total);
    faults = '{coupling(FaultAddrMultiCell, 900, 0, 901, 0, 1'b0, 1'b0)};
    run_test("address multi cell", model, faults, options, total);
    faults = '{fault_at(FaultAddrNoCell, 640, 0, 1'b0)};
    run_test("address no cell", model, faults, options, total);

    // several failing reads of one word in a row
    model = new_model(2, 7'h02);
    model.program_words[0] = element_text(0, 1, 0, "w0");
    model.program_words[1] = element_text(0, 1, 0, "r0 r0 r0 r0 r0 r0");
    model.program_words[2] = element_text(1, 0, 0, "r0 w1 r1 r1 w0 r0");
    faults = '{fault_at(FaultStuckAt, 33, 3, 1'b0), fault_at(FaultStuckAt, 34, 3, 1'b1)};
    run_test("same word failing in a row", model, faults, options, total);

    // the only failure is the last read of the program
    model = new_model(1, 7'h01);
    model.program_words[0] = element_text(0, 0, 0, "w0");
    model.program_words[1] = element_text(1, 1, 0, "r0");
    faults = '{fault_at(FaultStuckAt, 0, 9, 1'b1)};
    run_test("failure in the last read", model, faults, options, total);

    // retention: found only across a long enough pause
    faults = '{fault_at(FaultRetention, 333, 0, 1'b1)};
    faults[0].cycles = 2000;
    model = new_model(2, 7'h01);
    model.program_words[0] = element_text(0, 0, 0, "w1");
    model.program_words[1] = pause(3000, 0);
    model.program_words[2] = element_text(0, 0, 0, "r1");
    run_test("retention, long pause", model, faults, options, total);
    model.program_words[1] = pause(500, 0);
    run_test("retention, short pause", model, faults, options, total);

    // overflow: twenty stuck words
    faults.delete();
    for (int unsigned index = 0; index < 20; index++) begin
      faults.push_back(fault_at(FaultStuckAt, 1000 - 37 * index, index, 1'b1));
    end
    model = new_model(SpecDefaultLast, 7'h01);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end
    run_test("twenty stuck words", model, faults, options, total);
  endtask

  // the expected order itself: a permutation of the test space per element,
  // descending is ascending reversed, and 32 rows keep the ten-bit count order
  task automatic test_order_model();
    int unsigned mismatches;
    mismatches = 0;
    foreach (SpareRowsChoice[choice]) begin
      int unsigned rows;
      rows = SpareRowsChoice[choice] ? ModelRows : ModelLogicalRows;
      for (int unsigned mode = 0; mode < 4; mode++) begin
        bit down;
        bit fast_row;
        bit seen[];
        int unsigned words;
        down = mode[0];
        fast_row = mode[1];
        words = rows * ModelRowWords;
        seen = new[ModelWords];
        for (int unsigned position = 0; position < words; position++) begin
          int unsigned addr;
          int unsigned count_addr;
          addr = visit_addr(down, fast_row, rows, position);
          count_addr = visit_addr_count(down, fast_row, position);
          if (addr >= words || seen[addr]) begin
            mismatches++;
          end else begin
            seen[addr] = 1'b1;
          end
          if (addr != visit_addr(!down, fast_row, rows, words - 1 - position)) begin
            mismatches++;
          end
          if (rows == ModelLogicalRows && addr != count_addr) begin
            mismatches++;
          end
        end
      end

      // first steps of the ascending orders, written out
      if (visit_addr(0, 0, rows, 1) != 1 || visit_addr(0, 0, rows, 32) != 32) begin
        mismatches++;
      end
      if (visit_addr(0, 1, rows, 1) != 32) begin
        mismatches++;
      end
      if (visit_addr(0, 1, rows, rows - 1) != (rows - 1) * 32) begin
        mismatches++;
      end
      if (visit_addr(0, 1, rows, rows) != 1) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      fail($sformatf("expected address order: %0d mismatches", mismatches));
    end
  endtask

  // 34 rows: coverage and order of every addressing mode, and the clear of 1,088 words
  task automatic test_spare_order();
    march_model model;
    sram_fault_t none[$];
    longint unsigned total;
    model = new_model(5, 7'h09);
    model.rows = ModelRows;
    model.program_words[0] = element_text(0, 0, 0, "w0");
    model.program_words[1] = element_text(0, 1, 0, "r0 w1");
    model.program_words[2] = element_text(1, 0, 0, "r1 w0 r0");
    model.program_words[3] = element_text(1, 1, 0, "r0 w1");
    model.program_words[4] = pause(7, 0);
    model.program_words[5] = element_text(0, 0, 0, "r1 w0 r0");
    run_test("34 rows, four orders", model, none, default_options(), total);
    if (total != model.program_cycles + ModelWords + known_overhead()) begin
      fail($sformatf(
           "34 rows, four orders: %0d cycles, %0d operations and pauses, %0d clear, %0d more",
           total,
           model.program_cycles,
           ModelWords,
           clear_overhead
           ));
    end

    // the same program over 32 rows leaves the spare rows alone
    model.rows = ModelLogicalRows;
    run_test("32 rows, four orders", model, none, default_options(), total);

    // random programs over 34 rows
    for (int unsigned index = 0; index < 3; index++) begin
      model = new_model(0, 7'(1 << $urandom_range(0, NumBackgrounds - 1)));
      model.rows = ModelRows;
      random_program(model, 1'b1, 5);
      run_test($sformatf("34 rows, random %0d", index), model, none, default_options(), total);
    end
  endtask

  // boot: the reset-value program without its pauses, whatever the configuration holds
  function automatic march_model boot_model(bit spare_rows);
    march_model model;
    model = new_model(SpecDefaultLast, 7'h7f);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end
    model.boot = 1'b1;
    model.rows = spare_rows ? ModelRows : ModelLogicalRows;
    return model;
  endfunction

  task automatic test_boot();
    march_model model;
    sram_fault_t none[$];
    options_t options;
    longint unsigned total;
    longint unsigned expected;
    foreach (SpareRowsChoice[choice]) begin
      bit spare_rows;
      spare_rows = SpareRowsChoice[choice];
      model = boot_model(spare_rows);
      options = default_options();
      options.scramble_after = 1000;
      run_test($sformatf("boot, %0d rows", model.rows), model, none, options, total);

      // every operation back to back, then the clear back to back
      expected = 7 * 10 * model.words();
      if (model.program_cycles != expected || model.pauses.size() != 0) begin
        fail($sformatf(
             "boot model: %0d cycles, %0d pauses", model.program_cycles, model.pauses.size()));
      end
      if (requests.size() != expected + model.words() || !back_to_back(
              0, expected
          ) || !back_to_back(
              expected, model.words()
          )) begin
        fail($sformatf("boot, %0d rows: %0d requests, not back to back", model.rows, requests.size()
             ));
      end
      if (total != expected + model.words() + known_overhead()) begin
        fail($sformatf(
             "boot, %0d rows: %0d cycles, expected 7 x 10 x %0d + %0d clear + %0d",
             model.rows,
             total,
             model.words(),
             model.words(),
             clear_overhead
             ));
      end
      $display(
          "MEASURED boot test, spare_rows %0d: %0d cycles from start to done (7 x 10 x %0d + %0d clear + %0d)",
          spare_rows, total, model.words(), model.words(), total - expected - model.words());
    end

    // the configuration holds the default program, pauses included
    model = boot_model(1'b1);
    foreach (SpecDefault[index]) begin
      cfg.march_program[index] <= SpecDefault[index];
    end
    cfg.march_last <= 4'(SpecDefaultLast);
    cfg.march_backgrounds <= 7'h7f;
    options = default_options();
    options.boot_keeps_config = 1'b1;
    run_test("boot, configuration with pauses", model, none, options, total);
    if (requests.size() < model.program_ops || !back_to_back(0, model.program_ops)) begin
      fail("boot, configuration with pauses: idle cycles between operations");
    end
  endtask

  // failing rows and the word log
  task automatic test_fail_rows();
    march_model model;
    sram_fault_t faults[$];
    options_t options;
    longint unsigned total;
    options = default_options();
    options.clean_memory = 1'b0;

    model = new_model(SpecDefaultLast, 7'h03);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end
    model.rows = ModelRows;

    faults = '{fault_at(FaultStuckAt, 5 * 32 + 7, 11, 1'b1)};
    run_test("logical row 5", model, faults, options, total);
    faults = '{fault_at(FaultStuckAt, 1024 + 3, 40, 1'b0)};
    run_test("spare row 32", model, faults, options, total);
    faults = '{fault_at(FaultTransition, 1056 + 31, 0, 1'b1)};
    run_test("spare row 33", model, faults, options, total);
    faults = '{
        coupling(FaultCouplingInversion, 1060, 9, 1061, 9, 1'b1, 1'b0),
        fault_at(FaultStuckAt, 1023, 54, 1'b0)
    };
    run_test("spare row 33 and logical row 31", model, faults, options, total);

    // a whole failing row overflows the word log and shows as one row
    faults.delete();
    for (int unsigned column = 0; column < 32; column++) begin
      faults.push_back(fault_at(FaultStuckAt, 10 * 32 + column, column, 1'b1));
    end
    run_test("row 10, every word", model, faults, options, total);
    faults.delete();
    for (int unsigned column = 0; column < 32; column++) begin
      faults.push_back(fault_at(FaultStuckAt, 1024 + column, column, 1'b0));
    end
    run_test("row 32, every word", model, faults, options, total);

    // faults in both spare rows and two logical rows, in a boot test
    faults = '{
        fault_at(FaultStuckAt, 1024 + 17, 3, 1'b1),
        fault_at(FaultStuckAt, 1056, 50, 1'b0),
        fault_at(FaultRetention, 33, 2, 1'b1),
        fault_at(FaultStuckAt, 999, 20, 1'b0)
    };
    faults[2].cycles = 10;
    model = boot_model(1'b1);
    run_test("boot, both spare rows and rows 1 and 31", model, faults, options, total);

    // a spare-row fault is outside a 32-row test
    faults = '{fault_at(FaultStuckAt, 1024 + 3, 40, 1'b0)};
    model  = boot_model(1'b0);
    run_test("boot, 32 rows, fault in spare row 32", model, faults, options, total);
  endtask

  // skipped spare test rows: stepped over without an access, in the cycles they would take
  task automatic test_skip();
    march_model model;
    sram_fault_t none[$];
    sram_fault_t faults[$];
    options_t options;
    longint unsigned total;
    longint unsigned plain_total;

    model = boot_model(1'b1);
    run_test("boot, 34 rows, no skip", model, none, default_options(), plain_total);
    for (int unsigned pattern = 1; pattern < 4; pattern++) begin
      logic [1:0] skip;
      string name;
      int unsigned hits;
      int unsigned words;
      skip = 2'(pattern);
      name = $sformatf("boot, 34 rows, skip %b", skip);
      model = boot_model(1'b1);
      model.skip = skip;
      options = default_options();
      options.scramble_after = 1000;
      run_test(name, model, none, options, total);

      // counted at the bank port, apart from the model
      hits = 0;
      foreach (requests[index]) begin
        if (requests[index].addr >= 1024 && skip[(requests[index].addr-1024)/32]) begin
          hits++;
        end
      end
      words = 1088 - 32 * $countones(skip);
      if (hits != 0) begin
        fail($sformatf("%s: %0d requests to skipped rows", name, hits));
      end
      if (requests.size() != (7 * 10 + 1) * words) begin
        fail($sformatf("%s: %0d requests, %0d expected", name, requests.size(), (7 * 10 + 1) * words));
      end
      if (total != plain_total) begin
        fail($sformatf("%s: %0d cycles, %0d without skips", name, total, plain_total));
      end

      // a fault in a skipped row never fails the test, one in a spare row under test does
      options = default_options();
      options.clean_memory = 1'b0;
      for (int unsigned spare = 0; spare < 2; spare++) begin
        faults = '{fault_at(FaultStuckAt, 1024 + 32 * spare + 5 + 7 * spare, 13 + spare, spare[0])};
        model = boot_model(1'b1);
        model.skip = skip;
        run_test($sformatf("%s, fault in row %0d", name, 32 + spare), model, faults, options, total);
        if (skip[spare] && (!results[0].pass || results[0].rows != '0)) begin
          fail($sformatf("%s: fault in skipped row %0d fails the test", name, 32 + spare));
        end
        if (!skip[spare] && (results[0].pass || results[0].rows != row_set_t'(1) << (32 + spare))) begin
          fail($sformatf("%s: fault in row %0d under test, rows %h", name, 32 + spare,
                         results[0].rows));
        end
      end
      faults = '{fault_at(FaultStuckAt, 31 * 32 + 30, 2, 1'b1)};
      model = boot_model(1'b1);
      model.skip = skip;
      run_test($sformatf("%s, fault in row 31", name), model, faults, options, total);
      if (results[0].pass || results[0].rows != row_set_t'(1) << 31) begin
        fail($sformatf("%s: fault in row 31, rows %h", name, results[0].rows));
      end
    end

    // without spare rows the skip set has no effect
    model = boot_model(1'b0);
    model.skip = 2'b11;
    run_test("boot, 32 rows, skip 11 ignored", model, none, default_options(), total);

    // any program over 34 rows skips the same way
    for (int unsigned index = 0; index < 3; index++) begin
      model = new_model(0, 7'(1 << $urandom_range(0, NumBackgrounds - 1)));
      model.rows = ModelRows;
      random_program(model, 1'b1, 5);
      model.skip = 2'($urandom_range(1, 3));
      run_test($sformatf("34 rows, skip %b, random %0d", model.skip, index), model, none,
               default_options(), total);
    end
  endtask

  // wake check: the 1,024 logical words read once in increasing order against the cleared word,
  // through the row map and the cam, with no write, whatever the program in force
  localparam longint unsigned WakeCyclesMin = 1024;
  localparam longint unsigned WakeCyclesMax = 1036;

  function automatic march_model wake_model();
    march_model model;
    model = new_model(0, 7'h00);
    model.wake = 1'b1;
    return model;
  endfunction

  function automatic options_t wake_options();
    options_t options;
    options = default_options();
    options.cleared_start = 1'b1;
    options.clean_memory = 1'b0;
    return options;
  endfunction

  task automatic expect_wake(string name, march_model model, bit pass, int unsigned words[$]);
    if (results.size() == 0) begin
      return;
    end
    if (results[0].pass != pass || model.pass != pass) begin
      fail($sformatf("%s: pass %0d, model %0d, expected %0d", name, results[0].pass, model.pass,
                     pass));
    end
    if (model.fail_words.size() != words.size()) begin
      fail($sformatf("%s: model logs %0d words, the case plants %0d", name,
                     model.fail_words.size(), words.size()));
    end else begin
      foreach (words[index]) begin
        if (model.fail_words[index] != words[index]) begin
          fail($sformatf("%s: failing word %0d is %0d, planted %0d", name, index,
                         model.fail_words[index], words[index]));
        end
      end
    end
  endtask

  task automatic test_wake();
    march_model model;
    sram_fault_t none[$];
    sram_fault_t faults[$];
    options_t options;
    longint unsigned total;
    int unsigned words[$];
    options = wake_options();

    // clean bank, any program in the configuration
    model = wake_model();
    run_test("wake, clean bank", model, none, options, total);
    words.delete();
    expect_wake("wake, clean bank", model, 1'b1, words);
    if (requests.size() != BankWords || !back_to_back(0, BankWords)) begin
      fail($sformatf("wake, clean bank: %0d reads, not back to back", requests.size()));
    end
    if (total < WakeCyclesMin || total > WakeCyclesMax) begin
      fail($sformatf("wake, clean bank: %0d cycles, expected %0d to %0d", total, WakeCyclesMin,
                     WakeCyclesMax));
    end
    $display("MEASURED wake check: %0d cycles from start to done (1,024 reads, %0d more)", total,
             total - BankWords);

    // one flipped cell, then several, then more words than the log holds
    flips.push_back(517 * 64 + 13);
    model = wake_model();
    run_test("wake, cell 517.13 flipped", model, none, options, total);
    words = '{517};
    expect_wake("wake, cell 517.13 flipped", model, 1'b0, words);
    if (results.size() != 0 && results[0].rows != row_set_t'(1) << 16) begin
      fail($sformatf("wake, cell 517.13 flipped: rows %h", results[0].rows));
    end

    flips = '{1023 * 64 + 54, 40 * 64 + 0, 41 * 64 + 48, 40 * 64 + 7};
    model = wake_model();
    run_test("wake, cells in rows 1 and 31", model, none, options, total);
    words = '{40, 41, 1023};
    expect_wake("wake, cells in rows 1 and 31", model, 1'b0, words);

    faults = '{fault_at(FaultStuckAt, 0, 30, 1'b1)};
    model = wake_model();
    run_test("wake, stuck-at 1 in word 0", model, faults, options, total);
    words = '{0};
    expect_wake("wake, stuck-at 1 in word 0", model, 1'b0, words);

    words.delete();
    for (int unsigned index = 0; index < 20; index++) begin
      flips.push_back((1000 - 37 * index) * 64 + index);
      words.push_front(1000 - 37 * index);
    end
    model = wake_model();
    run_test("wake, twenty flipped words", model, none, options, total);
    expect_wake("wake, twenty flipped words", model, 1'b0, words);
    if (results.size() != 0 && (!results[0].overflow || results[0].count != MaxFails)) begin
      fail("wake, twenty flipped words: the log does not overflow");
    end

    // rows 5 and 9 moved to spare rows 32 and 33: the old rows are not read, the spare rows are
    flips = '{(5 * 32 + 3) * 64 + 1, (9 * 32 + 30) * 64 + 52};
    model = wake_model();
    model.row_spare[5] = 0;
    model.row_spare[9] = 1;
    run_test("wake, rows 5 and 9 mapped, flips in the replaced rows", model, none, options, total);
    words.delete();
    expect_wake("wake, rows 5 and 9 mapped, flips in the replaced rows", model, 1'b1, words);
    flips = '{(1024 + 7) * 64 + 20, (1056 + 31) * 64 + 0, (5 * 32 + 8) * 64 + 2};
    model = wake_model();
    model.row_spare[5] = 0;
    model.row_spare[9] = 1;
    run_test("wake, rows 5 and 9 mapped, flips in the spare rows", model, none, options, total);
    words = '{5 * 32 + 7, 9 * 32 + 31};
    expect_wake("wake, rows 5 and 9 mapped, flips in the spare rows", model, 1'b0, words);
    if (results.size() != 0 && results[0].rows != ((row_set_t'(1) << 5) | (row_set_t'(1) << 9))) begin
      fail($sformatf("wake, spare rows: failing rows %h, expected logical rows 5 and 9",
                     results[0].rows));
    end

    // cam words: the entry is read in place of the cell behind it
    flips = '{700 * 64 + 3, 12 * 64 + 44};
    model = wake_model();
    model.cam_has[700] = 1'b1;
    model.cam_has[300] = 1'b1;
    model.cam_word[300] = model_word_t'(1) << 54;
    run_test("wake, cam words 300 and 700", model, none, options, total);
    words = '{12, 300};
    expect_wake("wake, cam words 300 and 700", model, 1'b0, words);

    // a cam word inside a mapped row wins over the row map
    flips = '{(1024 + 4) * 64 + 9};
    model = wake_model();
    model.row_spare[0] = 0;
    model.cam_has[4] = 1'b1;
    run_test("wake, cam word 4 in mapped row 0", model, none, options, total);
    words.delete();
    expect_wake("wake, cam word 4 in mapped row 0", model, 1'b1, words);

    // a program test after a wake check runs the program and clears
    model = new_model(1, 7'h01);
    model.program_words[0] = element_text(0, 0, 0, "w1");
    model.program_words[1] = element_text(1, 1, 0, "r1 w0");
    run_test("program after a wake check", model, none, default_options(), total);

    // reset in the middle of a wake check, then a wake check in the first cycle after reset
    flips = '{33 * 64 + 33};
    model = wake_model();
    prepare_memory(model, none, 1'b1);
    expected_bank = 6'd9;
    test.bank <= expected_bank;
    test.wake <= 1'b1;
    test.boot <= 1'b0;
    test.spare_rows <= 1'b0;
    test.skip_rows <= '0;
    test.start <= 1'b1;
    @(posedge clk);
    test.start <= 1'b0;
    test.wake <= 1'b0;
    repeat (500) @(posedge clk);
    if (!test.busy) begin
      fail("wake reset: engine not busy before the reset");
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    options = wake_options();
    options.release_reset = 1'b1;
    flips = '{900 * 64 + 10};
    model = wake_model();
    run_test("wake right after reset", model, none, options, total);
    words = '{900};
    expect_wake("wake right after reset", model, 1'b0, words);
  endtask

  // reset in mid-test, then a start in the first cycle after reset
  task automatic test_reset();
    march_model model;
    sram_fault_t none[$];
    options_t options;
    longint unsigned total;
    model = new_model(1, 7'h7f);
    model.program_words[0] = element_text(0, 0, 0, "w1");
    model.program_words[1] = element_text(0, 0, 0, "r1");
    drive_program(model);
    expected_bank = 6'd5;
    test.bank <= expected_bank;
    test.wake <= 1'b0;
    test.boot <= 1'b0;
    test.spare_rows <= 1'b1;
    test.skip_rows <= '0;
    test.start <= 1'b1;
    @(posedge clk);
    test.start <= 1'b0;
    repeat (5000) @(posedge clk);
    if (!test.busy) begin
      fail("reset test: engine not busy before the reset");
    end
    rst_n <= 1'b0;
    test.start <= 1'b1;
    repeat (3) @(posedge clk);
    test.start <= 1'b0;
    options = default_options();
    options.release_reset = 1'b1;
    model = new_model(2, 7'h10);
    model.program_words[0] = element_text(1, 1, 0, "w0 r0 w1");
    model.program_words[1] = pause(4, 0);
    model.program_words[2] = element_text(0, 1, 0, "r1 w0 r0");
    run_test("start right after reset", model, none, options, total);
  endtask

  initial begin
    int unsigned seed;
    // without +seed the simulator's own seed applies
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    tests_run = 0;
    start_latency_known = 1'b0;
    clear_overhead = 0;
    clear_overhead_known = 1'b0;
    expected_bank = '0;
    rst_n = 1'b0;
    test.start = 1'b0;
    test.bank = '0;
    test.wake = 1'b0;
    test.boot = 1'b0;
    test.spare_rows = 1'b0;
    test.skip_rows = '0;
    cfg.next_enable = '0;
    cfg.next_length = '{default: Len1024};
    cfg.boundary = '0;
    cfg.rotation_enable = 1'b0;
    cfg.tte_enable = 1'b0;
    cfg.scrub_enable = 1'b0;
    cfg.march_program = '0;
    cfg.march_last = '0;
    cfg.march_backgrounds = '0;
    cfg.tte_program = '0;
    cfg.tte_last = '0;
    cfg.scrub_interval = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_order_model();
    test_default();
    test_backgrounds();
    test_pauses();
    test_empty();
    test_latch();
    test_random(8, 1'b1);
    test_random(3, 1'b0);
    test_faults();
    test_spare_order();
    test_boot();
    test_fail_rows();
    test_skip();
    test_wake();
    test_reset();

    if (errors == 0) begin
      $display("PASS tb_march: %0d tests", tests_run);
    end else begin
      $display("FAIL tb_march: %0d errors in %0d tests", errors, tests_run);
      $fatal(1, "tb_march failed");
    end
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("FAIL tb_march: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
