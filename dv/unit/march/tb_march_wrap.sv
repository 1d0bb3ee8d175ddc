module tb_march_wrap;
  import pcs_pkg::*;
  import tb_march_wrap_model_pkg::*;

  localparam longint unsigned CycleLimit = 4_000_000;
  // from the failing read data at the engine to its report
  localparam longint unsigned ReportLatencyMax = 4;
  // the alarm budget less the logger and the controller's registers on the read data path
  localparam longint unsigned ReportBudget = 16 - 3 - 2;
  localparam int unsigned ExtraMax = 16;
  localparam mem_id_t WrapperMem = MemIdWrapperBase + 6'd2;

  // march c- with retention pauses, as the interface specification gives it
  localparam int unsigned SpecDefaultLast = 7;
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

  // the project's wrapper model: march outcome and array for a given geometry and fault map
  import "DPI-C" function void pcs_wrap_configure(int count);
  import "DPI-C" function void pcs_wrap_geometry(
    int wrapper,
    int words_log2,
    int width,
    int row_log2
  );
  import "DPI-C" function void pcs_wrap_clear_faults(int wrapper);
  import "DPI-C" function int pcs_wrap_add_fault(
    int wrapper,
    int kind,
    int addr,
    int bit_index,
    int partner_addr,
    int partner_bit,
    int trigger,
    int value,
    longint cycles
  );
  import "DPI-C" function void pcs_wrap_program(
    int transparent,
    int index,
    int element
  );
  import "DPI-C" function void pcs_wrap_program_control(
    int transparent,
    int last,
    int background_mask
  );
  import "DPI-C" function void pcs_wrap_poke(
    int wrapper,
    int addr,
    longint low,
    longint high,
    longint cycle
  );
  import "DPI-C" function int pcs_wrap_march_run(
    int wrapper,
    int skip_pause,
    longint cycle
  );
  import "DPI-C" function longint pcs_wrap_outcome(
    int wrapper,
    int which
  );
  import "DPI-C" function int pcs_wrap_fail_word(
    int wrapper,
    int index
  );
  import "DPI-C" function longint pcs_wrap_peek(
    int wrapper,
    int addr,
    int half
  );
  import "DPI-C" function int pcs_model_errors();

  // fault kinds and outcome fields of the model's header
  localparam int ModelStuckAt = 0;
  localparam int ModelCouplingInversion = 5;
  localparam int ModelCouplingIdempotent = 6;
  localparam int OutPass = 0;
  localparam int OutFailTotal = 2;
  localparam int OutFirstFail = 3;
  localparam int OutOperations = 6;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  pcs_cfg_if cfg ();
  pcs_test_if #(.AddrWidth(MtbAddrWidth)) test ();
  pcs_bank_if #(
      .AddrWidth(MtbAddrWidth),
      .DataWidth(MtbDataWidth)
  ) bank ();
  pcs_err_if err ();

  mtb_geometry_t geometry;
  logic skip_pause;
  mem_id_t mem_id;
  logic abort;

  pcs_march #(
      .WrapperPort(1'b1),
      .AddrWidth  (MtbAddrWidth),
      .DataWidth  (MtbDataWidth)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg(cfg),
      .test(test),
      .bank(bank),
      .err(err),
      .geometry_i(geometry),
      .skip_pause_i(skip_pause),
      .mem_i(mem_id),
      .abort_i(abort)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // memory behind the bus: every operation takes effect in request order in the cycle it leaves
  // the engine, and read data comes back after one cycle plus a fixed number of extra cycles
  typedef struct {
    longint unsigned due;
    wrap_word_t      data;
  } return_t;

  wrap_memory array;
  int unsigned extra;
  return_t returns[$];
  int unsigned errors;
  int unsigned tests_run;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      // the controller discards the read data of an aborted test
      returns.delete();
      bank.rd_valid <= 1'b0;
      bank.rd_data  <= '0;
    end else begin
      if (bank.wr_en) begin
        array.write(int'(bank.wr_addr), bank.wr_data);
      end
      if (bank.rd_en) begin
        returns.push_back('{cycle + 1 + longint'(extra), array.read(int'(bank.rd_addr))});
      end
      if (returns.size() > 0 && returns[0].due == cycle + 1) begin
        bank.rd_valid <= 1'b1;
        bank.rd_data  <= returns[0].data;
        void'(returns.pop_front());
      end else begin
        bank.rd_valid <= 1'b0;
        bank.rd_data  <= wrap_word_t'({$urandom(), $urandom(), $urandom()});
      end
    end
  end

  // monitor records

  typedef struct {
    longint unsigned cycle;
    bit              write;
    int unsigned     addr;
    wrap_word_t      data;
  } request_t;

  typedef struct {
    longint unsigned cycle;
    err_class_e      err_class;
    mem_id_t         mem;
    ref_addr_t       addr;
    check_t          syndrome;
  } report_t;

  typedef struct {
    longint unsigned                       cycle;
    bit                                    pass;
    int unsigned                           count;
    bit                                    overflow;
    logic [MaxFails-1:0][MtbAddrWidth-1:0] words;
  } result_t;

  request_t requests[$];
  longint unsigned response_cycles[$];
  report_t reports[$];
  result_t results[$];
  int unsigned words_in_test;
  wrap_word_t mask_in_test;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bank.rd_en && bank.wr_en) begin
        fail("read and write in one cycle");
      end
      if (bank.rd_en) begin
        requests.push_back('{cycle, 1'b0, int'(bank.rd_addr), '0});
        if (int'(bank.rd_addr) >= words_in_test) begin
          fail($sformatf("read of word %0d beyond %0d words", bank.rd_addr, words_in_test));
        end
      end
      if (bank.wr_en) begin
        requests.push_back('{cycle, 1'b1, int'(bank.wr_addr), bank.wr_data});
        if (int'(bank.wr_addr) >= words_in_test) begin
          fail($sformatf("write of word %0d beyond %0d words", bank.wr_addr, words_in_test));
        end
        if ((bank.wr_data & ~mask_in_test) != '0) begin
          fail($sformatf("write data %h above the stored bits", bank.wr_data));
        end
      end
      if (bank.rd_valid) begin
        response_cycles.push_back(cycle);
      end
      if (err.valid) begin
        reports.push_back('{cycle, err.err_class, err.mem, err.addr, err.syndrome});
      end
      if (test.done) begin
        results.push_back('{cycle, test.pass, int'(test.fail_count), test.fail_overflow,
                          test.fail_word});
      end
    end
  end

  // stimulus helpers

  function automatic logic [31:0] element_text(bit down, bit fast_row, bit first_only, string text);
    logic [31:0] word;
    int unsigned count;
    word = '0;
    word[0] = down;
    word[1] = fast_row;
    word[3] = first_only;
    count = 0;
    for (int unsigned index = 0; index + 1 < text.len(); index += 3) begin
      word[7+2*count] = text[index] == "w";
      word[8+2*count] = text[index+1] == "1";
      count++;
    end
    word[6:4] = 3'(count);
    return word;
  endfunction

  function automatic logic [31:0] pause(int unsigned length, bit first_only);
    logic [31:0] word;
    word = '0;
    word[2] = 1'b1;
    word[3] = first_only;
    word[31:7] = 25'(length);
    return word;
  endfunction

  function automatic wrap_march_model default_model(int unsigned words_log2, int unsigned width,
                                                    int unsigned row_log2, bit skip);
    wrap_march_model model;
    model = new(words_log2, width, row_log2);
    foreach (SpecDefault[index]) begin
      model.program_words[index] = SpecDefault[index];
    end
    model.last = SpecDefaultLast;
    model.bg_mask = 7'h7f;
    model.skip_pause = skip;
    return model;
  endfunction

  // consistent random program: every read expects what the word holds
  function automatic void random_program(wrap_march_model model);
    int state;
    model.last = $urandom_range(1, 6);
    model.bg_mask = 7'(1 << $urandom_range(0, WrapBackgrounds - 1)) |
        7'(1 << $urandom_range(0, WrapBackgrounds - 1));
    for (int unsigned index = 0; index < WrapElements; index++) begin
      model.program_words[index] = $urandom();
    end
    state = -1;
    for (int unsigned index = 0; index <= model.last; index++) begin
      logic [31:0] word;
      int unsigned count;
      if (index != 0 && $urandom_range(0, 4) == 0) begin
        model.program_words[index] = pause($urandom_range(1, 40), 1'b0);
        continue;
      end
      count = $urandom_range(1, MaxOps);
      word = '0;
      word[0] = $urandom_range(0, 1) == 1;
      word[1] = $urandom_range(0, 1) == 1;
      word[6:4] = 3'(count);
      for (int unsigned op = 0; op < count; op++) begin
        if (state < 0 || $urandom_range(0, 1) == 1) begin
          word[7+2*op] = 1'b1;
          word[8+2*op] = $urandom_range(0, 1) == 1;
          state = int'(word[8+2*op]);
        end else begin
          word[8+2*op] = state == 1;
        end
      end
      model.program_words[index] = word;
    end
  endfunction

  function automatic wrap_fault_t stuck_at(int unsigned addr, int unsigned bit_index, bit value);
    wrap_fault_t fault;
    fault.kind = WrapStuckAt;
    fault.addr = addr;
    fault.bit_index = bit_index;
    fault.partner_addr = addr;
    fault.partner_bit = bit_index;
    fault.trigger = 1'b0;
    fault.value = value;
    return fault;
  endfunction

  function automatic wrap_fault_t coupling(wrap_fault_kind_e kind, int unsigned addr,
                                           int unsigned bit_index, int unsigned partner_addr,
                                           int unsigned partner_bit, bit trigger, bit value);
    wrap_fault_t fault;
    fault.kind = kind;
    fault.addr = addr;
    fault.bit_index = bit_index;
    fault.partner_addr = partner_addr;
    fault.partner_bit = partner_bit;
    fault.trigger = trigger;
    fault.value = value;
    return fault;
  endfunction

  // random start contents and the same faults in the bus memory and the model
  task automatic prepare(wrap_march_model model, wrap_fault_t faults[$]);
    array = new(model.width);
    for (int unsigned addr = 0; addr < WrapMaxWords; addr++) begin
      wrap_word_t word;
      word = wrap_word_t'({$urandom(), $urandom(), $urandom()});
      array.poke(addr, word);
      model.memory.poke(addr, word);
    end
    foreach (faults[index]) begin
      if (faults[index].bit_index > model.width || faults[index].partner_bit > model.width ||
          faults[index].addr >= model.words() || faults[index].partner_addr >= model.words()) begin
        fail($sformatf(
             "fault %0d lies outside the %0d x %0d array", index, model.words(), model.width));
      end
      array.add_fault(faults[index]);
      model.memory.add_fault(faults[index]);
    end
  endtask

  task automatic drive_program(wrap_march_model model);
    for (int unsigned index = 0; index < MaxElements; index++) begin
      cfg.march_program[index] <= model.program_words[index];
    end
    cfg.march_last <= 4'(model.last);
    cfg.march_backgrounds <= model.bg_mask;
  endtask

  // the start inputs only count with the start, so they change in every later cycle
  task automatic scramble_inputs();
    geometry <= mtb_geometry_t'($urandom());
    skip_pause <= 1'($urandom());
    mem_id <= mem_id_t'($urandom());
    test.bank <= bank_id_t'($urandom());
  endtask

  // cycles from start to done beyond the program and the clear, at no extra round trip
  longint unsigned base_overhead;
  bit base_overhead_known;

  // the same test in the C model, which takes only rows no longer than the array
  bit c_model_run;
  bit c_model_pass;
  int c_model_total;
  int c_model_first;
  int c_model_words[$];
  longint c_model_operations;

  function automatic void run_c_model(wrap_march_model model, wrap_fault_t faults[$]);
    int kind;
    c_model_run = model.row_log2 <= model.words_log2;
    if (!c_model_run) begin
      return;
    end
    pcs_wrap_geometry(0, model.words_log2, model.width, model.row_log2);
    pcs_wrap_clear_faults(0);
    foreach (faults[index]) begin
      case (faults[index].kind)
        WrapStuckAt: kind = ModelStuckAt;
        WrapCouplingInversion: kind = ModelCouplingInversion;
        default: kind = ModelCouplingIdempotent;
      endcase
      if (pcs_wrap_add_fault(
              0,
              kind,
              faults[index].addr,
              faults[index].bit_index,
              faults[index].partner_addr,
              faults[index].partner_bit,
              faults[index].trigger,
              faults[index].value,
              0
          ) == 0) begin
        fail($sformatf("the C model refuses fault %0d", index));
      end
    end
    for (int unsigned addr = 0; addr < model.words(); addr++) begin
      wrap_word_t word;
      word = array.cells[addr];
      pcs_wrap_poke(0, addr, longint'(word[63:0]), longint'(word[WrapMaxBits-1:64]), 0);
    end
    for (int unsigned index = 0; index < MaxElements; index++) begin
      pcs_wrap_program(0, index, int'(model.program_words[index]));
    end
    pcs_wrap_program_control(0, model.last, model.bg_mask);
    void'(pcs_wrap_march_run(0, model.skip_pause, 0));
    c_model_pass = pcs_wrap_outcome(0, OutPass) != 0;
    c_model_total = int'(pcs_wrap_outcome(0, OutFailTotal));
    c_model_first = int'(pcs_wrap_outcome(0, OutFirstFail));
    c_model_operations = pcs_wrap_outcome(0, OutOperations);
    c_model_words.delete();
    for (int index = 0; index < c_model_total && index < MaxFails; index++) begin
      c_model_words.push_back(pcs_wrap_fail_word(0, index));
    end
  endfunction

  // one test: start, wait for done, compare everything with the models
  task automatic run_test(string name, wrap_march_model model, wrap_fault_t faults[$],
                          int unsigned round_trip, bit timed, output longint unsigned total);
    longint unsigned start_cycle;
    longint unsigned limit;
    longint unsigned waited;
    int unsigned index;
    int unsigned reads;
    int unsigned errors_before;
    wrap_word_t final_cells[WrapMaxWords];
    result_t result;

    errors_before = errors;
    tests_run++;
    total = 0;
    while (test.busy) begin
      @(posedge clk);
    end
    prepare(model, faults);
    final_cells = array.cells;
    run_c_model(model, faults);
    model.run();
    drive_program(model);
    extra = round_trip;
    words_in_test = model.words();
    mask_in_test = model.mask();
    requests.delete();
    response_cycles.delete();
    reports.delete();
    results.delete();

    geometry.words_log2 <= 4'(model.words_log2);
    geometry.width <= 7'(model.width);
    geometry.row_log2 <= 4'(model.row_log2);
    skip_pause <= model.skip_pause;
    mem_id <= WrapperMem;
    test.bank <= '0;
    test.start <= 1'b1;
    @(posedge clk);
    start_cycle = cycle;
    test.start <= 1'b0;
    scramble_inputs();

    limit  = 3 * model.program_cycles + model.words() + 1000;
    waited = 0;
    while (results.size() == 0 && waited < limit) begin
      scramble_inputs();
      @(posedge clk);
      waited++;
    end
    if (results.size() == 0) begin
      fail($sformatf("%s: no done within %0d cycles", name, limit));
      return;
    end
    repeat (ExtraMax + 4) @(posedge clk);
    result = results[0];
    total  = result.cycle - start_cycle;
    if (results.size() != 1) begin
      fail($sformatf("%s: %0d done pulses", name, results.size()));
    end

    // program operations in order, one per cycle, with the pauses as idle stretches
    if (requests.size() != model.program_ops + model.words()) begin
      fail($sformatf(
           "%s: %0d requests, model %0d operations and %0d clear writes",
           name,
           requests.size(),
           model.program_ops,
           model.words()
           ));
      return;
    end
    for (index = 0; index < model.program_ops; index++) begin
      wrap_op_t expected;
      expected = model.ops[index];
      if (requests[index].write != expected.write || requests[index].addr != expected.addr ||
          (expected.write && requests[index].data !== expected.data) ||
          (timed && requests[index].cycle - requests[0].cycle != expected.offset)) begin
        fail($sformatf(
             "%s: operation %0d is %s %0d %h at +%0d, model %s %0d %h at +%0d (element %0d, bg %0d)",
             name,
             index,
             requests[index].write ? "write" : "read",
             requests[index].addr,
             requests[index].data,
             requests[index].cycle - requests[0].cycle,
             expected.write ? "write" : "read",
             expected.addr,
             expected.data,
             expected.offset,
             expected.element,
             expected.bg
             ));
        break;
      end
    end

    // then the clear: a write of the cleared word to each word in increasing order, back to back
    for (index = 0; index < model.words(); index++) begin
      request_t clear;
      clear = requests[model.program_ops+index];
      if (!clear.write || clear.addr != index || clear.data !== model.clear_word(
              index
          ) || (index > 0 && clear.cycle != requests[model.program_ops+index-1].cycle + 1)) begin
        fail($sformatf(
             "%s: clear request %0d is not the cleared word of word %0d in its cycle",
             name,
             index,
             index
             ));
        break;
      end
    end
    if (result.cycle <= requests[$].cycle) begin
      fail($sformatf("%s: done before the last clear write left the engine", name));
    end

    // every read answered and taken in order
    reads = 0;
    foreach (model.ops[op_index]) begin
      if (!model.ops[op_index].write) begin
        reads++;
      end
    end
    if (response_cycles.size() != reads) begin
      fail($sformatf("%s: %0d read returns for %0d reads", name, response_cycles.size(), reads));
    end else if (reads > 0 && result.cycle <= response_cycles[$]) begin
      fail($sformatf("%s: done before the last read data was compared", name));
    end

    // the array: cleared but for stuck cells, and untouched beyond the test's words
    for (int unsigned addr = 0; addr < WrapMaxWords; addr++) begin
      wrap_word_t expected;
      expected = (addr < model.words()) ? model.memory.cells[addr] : final_cells[addr];
      if (array.cells[addr] !== expected) begin
        fail($sformatf(
             "%s: word %0d holds %h after the test, expected %h",
             name,
             addr,
             array.cells[addr],
             expected
             ));
        break;
      end
      if (addr < model.words() && faults.size() == 0 && array.cells[addr] !== model.clear_word(
              addr
          )) begin
        fail($sformatf("%s: word %0d not cleared", name, addr));
        break;
      end
    end

    // outcome and array against the C model
    if (c_model_run) begin
      if (result.pass != c_model_pass || result.count != ((c_model_total > MaxFails) ?
          MaxFails : c_model_total) || result.overflow != (c_model_total > MaxFails) ||
          c_model_operations != longint'(model.program_cycles + model.words())) begin
        fail($sformatf(
             "%s: pass %0d, %0d words, C model pass %0d, %0d words, %0d cycles",
             name,
             result.pass,
             result.count,
             c_model_pass,
             c_model_total,
             c_model_operations
             ));
      end
      foreach (c_model_words[index]) begin
        if (index < result.count && int'(result.words[index]) != c_model_words[index]) begin
          fail($sformatf(
               "%s: log entry %0d is word %0d, C model %0d",
               name,
               index,
               result.words[index],
               c_model_words[index]
               ));
        end
      end
      if (reports.size() != c_model_words.size()) begin
        fail($sformatf(
             "%s: %0d reports, C model log of %0d words", name, reports.size(), c_model_words.size()
             ));
      end else begin
        foreach (c_model_words[index]) begin
          if (int'(reports[index].addr) != c_model_words[index]) begin
            fail($sformatf(
                 "%s: report %0d is word %0d, C model %0d",
                 name,
                 index,
                 reports[index].addr,
                 c_model_words[index]
                 ));
            break;
          end
        end
      end
      if (!c_model_pass && (reports.size() == 0 || int'(reports[0].addr) != c_model_first)) begin
        fail($sformatf("%s: the C model fails first at word %0d", name, c_model_first));
      end
      for (int unsigned addr = 0; addr < model.words(); addr++) begin
        wrap_word_t expected;
        expected = wrap_word_t'({pcs_wrap_peek(0, addr, 1), pcs_wrap_peek(0, addr, 0)});
        if (array.cells[addr] !== expected) begin
          fail($sformatf(
               "%s: word %0d holds %h, C model %h", name, addr, array.cells[addr], expected));
          break;
        end
      end
    end

    // result and fail log, in detection order
    if (result.pass != model.pass) begin
      fail($sformatf("%s: pass %0d, model %0d", name, result.pass, model.pass));
    end
    if (result.count != model.expected_count() || result.overflow != model.expected_overflow()) begin
      fail($sformatf(
           "%s: %0d failing words overflow %0d, model %0d (%0d distinct)",
           name,
           result.count,
           result.overflow,
           model.expected_count(),
           model.fail_words.size()
           ));
    end else begin
      for (index = 0; index < result.count; index++) begin
        if (int'(result.words[index]) != model.fail_words[index]) begin
          fail($sformatf(
               "%s: log entry %0d is word %0d, model %0d",
               name,
               index,
               result.words[index],
               model.fail_words[index]
               ));
        end
      end
    end

    // one march_fail report per logged word, in log order, each within the budget of its
    // first failing read data
    if (reports.size() != model.expected_count()) begin
      fail($sformatf(
           "%s: %0d reports, model log of %0d words", name, reports.size(), model.expected_count()
           ));
    end else begin
      foreach (reports[index]) begin
        longint unsigned latency;
        latency = reports[index].cycle - response_cycles[model.fail_word_reads[index]];
        if (reports[index].err_class != ErrMarchFail || reports[index].mem != WrapperMem ||
            reports[index].syndrome != '0 || int'(reports[index].addr) != model.fail_words[index]) begin
          fail($sformatf(
               "%s: report %0d class %0d mem %h addr %0d, model word %0d",
               name,
               index,
               reports[index].err_class,
               reports[index].mem,
               reports[index].addr,
               model.fail_words[index]
               ));
          break;
        end
        if (latency > ReportLatencyMax || latency > ReportBudget) begin
          fail($sformatf(
               "%s: report %0d %0d cycles after its failing read data", name, index, latency));
          break;
        end
      end
      if (reports.size() > 0) begin
        if (int'(reports[0].addr) != model.first_fail_addr) begin
          fail($sformatf(
               "%s: first report for word %0d, first failing read of word %0d",
               name,
               reports[0].addr,
               model.first_fail_addr
               ));
        end
        $display(
            "  %s: %0d march_fail reports, the first for word %0d, %0d cycles after its read data",
            name, reports.size(), reports[0].addr,
            reports[0].cycle - response_cycles[model.first_fail_read]);
      end
    end

    if (test.busy || test.pass != result.pass || int'(test.fail_count) != result.count) begin
      fail($sformatf("%s: result not held after done", name));
    end

    // start to done: program and clear one operation per cycle, and a fixed overhead that grows
    // with the round trip only; a program that does not end in a read drains sooner
    if (timed) begin
      longint unsigned overhead;
      bit read_last;
      overhead = total - model.program_cycles - model.words();
      read_last = model.program_ops > 0 && !model.ops[model.program_ops-1].write &&
          model.ops[model.program_ops-1].offset + 1 == model.program_cycles;
      if (!base_overhead_known && round_trip == 0) begin
        base_overhead = overhead;
        base_overhead_known = 1'b1;
      end
      if (!base_overhead_known) begin
        fail($sformatf("%s: no figure at no extra round trip to time against", name));
      end else if (overhead > base_overhead + round_trip ||
                   (read_last && overhead != base_overhead + round_trip)) begin
        fail($sformatf(
             "%s: %0d cycles beyond the operations at %0d extra, %0d at none",
             name,
             overhead,
             round_trip,
             base_overhead
             ));
      end
    end

    $display(
        "%s %s: %0d x %0d (rows of %0d), extra %0d, %0d operations, %0d cycles, %0d failing words%s",
        (errors == errors_before) ? "ok  " : "BAD ", name, model.words(), model.width,
        model.row_words(), round_trip, model.program_ops, total, model.fail_words.size(),
        c_model_run ? "" : " (no C model run)");
  endtask

  // tests

  typedef struct {
    int unsigned words_log2;
    int unsigned width;
    int unsigned row_log2;
    int unsigned extra_skip;
    int unsigned extra_pause;
  } geometry_case_t;

  task automatic test_geometries();
    geometry_case_t cases[4];
    wrap_fault_t none[$];
    longint unsigned skipped;
    longint unsigned paused;
    cases = '{'{10, 64, 5, 0, 16}, '{8, 32, 4, 7, 0}, '{12, 16, 6, 16, 3}, '{6, 48, 3, 1, 11}};
    foreach (cases[index]) begin
      wrap_march_model model;
      string name;
      name = $sformatf("default %0d x %0d", 1 << cases[index].words_log2, cases[index].width);
      model =
          default_model(cases[index].words_log2, cases[index].width, cases[index].row_log2, 1'b1);
      run_test({name, ", pauses skipped"}, model, none, cases[index].extra_skip, 1'b1, skipped);
      model =
          default_model(cases[index].words_log2, cases[index].width, cases[index].row_log2, 1'b0);
      run_test({name, ", with pauses"}, model, none, cases[index].extra_pause, 1'b1, paused);
      if (model.pause_cycles != 2 * 42500) begin
        fail($sformatf("%s: model pauses %0d cycles", name, model.pause_cycles));
      end
      $display("MEASURED %s: %0d cycles with pauses skipped, %0d with pauses", name, skipped,
               paused);
    end
  endtask

  task automatic test_orders();
    wrap_fault_t none[$];
    longint unsigned total;
    int unsigned shapes[5][3] = '{'{10, 64, 5}, '{8, 32, 4}, '{6, 48, 0}, '{6, 8, 6}, '{7, 20, 9}};
    foreach (shapes[index]) begin
      wrap_march_model model;
      model = new(shapes[index][0], shapes[index][1], shapes[index][2]);
      model.last = 5;
      model.bg_mask = 7'h45;
      model.skip_pause = 1'b0;
      model.program_words[0] = element_text(0, 1, 0, "w0");
      model.program_words[1] = element_text(0, 1, 0, "r0 w1");
      model.program_words[2] = element_text(1, 1, 0, "r1 w0 r0");
      model.program_words[3] = pause(9, 1);
      model.program_words[4] = element_text(1, 0, 0, "r0 w1");
      model.program_words[5] = element_text(0, 0, 0, "r1 w0 r0");
      run_test($sformatf("orders %0d", index), model, none, $urandom_range(0, ExtraMax), 1'b1,
               total);
    end
  endtask

  task automatic test_faults();
    wrap_fault_t faults[$];
    wrap_march_model model;
    longint unsigned total;

    // 1,024 x 64 with 32 words per row
    faults = '{stuck_at(517, 13, 1'b1)};
    model  = default_model(10, 64, 5, 1'b1);
    run_test("1024 x 64 stuck-at 1", model, faults, $urandom_range(0, ExtraMax), 1'b1, total);
    faults = '{stuck_at(1023, 64, 1'b0)};
    model  = default_model(10, 64, 5, 1'b1);
    run_test("1024 x 64 check bit stuck-at 0", model, faults, $urandom_range(0, ExtraMax), 1'b1,
             total);
    faults = '{coupling(WrapCouplingInversion, 300, 7, 301, 7, 1'b1, 1'b0)};
    model  = default_model(10, 64, 5, 1'b1);
    run_test("1024 x 64 coupling inversion", model, faults, $urandom_range(0, ExtraMax), 1'b1,
             total);
    faults = '{coupling(WrapCouplingIdempotent, 641, 40, 609, 40, 1'b1, 1'b0)};
    model  = default_model(10, 64, 5, 1'b1);
    run_test("1024 x 64 coupling idempotent, next row", model, faults, $urandom_range(0, ExtraMax),
             1'b1, total);

    // a write to word 512 reaching word 544 of the next row, found at 544 first; both are reported
    faults = '{
        coupling(WrapCouplingIdempotent, 512, 5, 544, 5, 1'b1, 1'b1),
        stuck_at(512, 1, 1'b0)
    };
    model = default_model(10, 64, 5, 1'b1);
    run_test("1024 x 64 two failing words, the later address first", model, faults, $urandom_range(
             0, ExtraMax), 1'b1, total);
    if (model.fail_words.size() != 2 || model.fail_words[0] != 544 || model.fail_words[1] != 512) begin
      fail("1024 x 64 two failing words: the model does not fail at 544 and then 512");
    end

    // 256 x 32 with 16 words per row
    faults = '{stuck_at(0, 0, 1'b1), coupling(WrapCouplingIdempotent, 77, 30, 77, 31, 1'b0, 1'b1)};
    model  = default_model(8, 32, 4, 1'b1);
    run_test("256 x 32 stuck-at and coupling in one word", model, faults, $urandom_range(0, ExtraMax
             ), 1'b1, total);
    faults = '{stuck_at(255, 32, 1'b1)};
    model  = default_model(8, 32, 4, 1'b0);
    run_test("256 x 32 check bit stuck-at 1, with pauses", model, faults, $urandom_range(0, ExtraMax
             ), 1'b1, total);

    // more failing words than the log holds
    faults.delete();
    for (int unsigned index = 0; index < 20; index++) begin
      faults.push_back(stuck_at(250 - 11 * index, index, 1'b1));
    end
    model = default_model(8, 32, 4, 1'b1);
    run_test("256 x 32 twenty stuck words", model, faults, $urandom_range(0, ExtraMax), 1'b1,
             total);

    // a fault in the only failing read, the last of its element, with the longest round trip
    faults = '{stuck_at(63, 8, 1'b1)};
    model = new(6, 8, 3);
    model.last = 1;
    model.bg_mask = 7'h01;
    model.program_words[0] = element_text(0, 0, 0, "w0");
    model.program_words[1] = element_text(1, 1, 0, "r0");
    run_test("64 x 8 failure in the first read", model, faults, ExtraMax, 1'b1, total);
  endtask

  task automatic test_random(int unsigned count);
    wrap_fault_t faults[$];
    longint unsigned total;
    for (int unsigned index = 0; index < count; index++) begin
      wrap_march_model model;
      int unsigned words_log2;
      int unsigned width;
      words_log2 = $urandom_range(6, 9);
      width = $urandom_range(8, 64);
      model = new(words_log2, width, $urandom_range(0, words_log2));
      random_program(model);
      model.skip_pause = $urandom_range(0, 1) == 1;
      faults.delete();
      if ($urandom_range(0, 1) == 1) begin
        faults.push_back(stuck_at(
                         $urandom_range(
                             0, model.words() - 1
                         ),
                         $urandom_range(
                             0, width
                         ),
                         $urandom_range(
                             0, 1) == 1
                         ));
      end
      run_test($sformatf("random %0d", index), model, faults, $urandom_range(0, ExtraMax), 1'b1,
               total);
    end
  endtask

  // a round trip beyond the queue holds reads back without losing any
  task automatic test_slow_bus();
    wrap_fault_t faults[$];
    wrap_march_model model;
    longint unsigned total;
    faults = '{stuck_at(100, 20, 1'b0)};
    model  = default_model(8, 24, 4, 1'b1);
    run_test("round trip of 41 cycles", model, faults, 40, 1'b0, total);
    if (total <= model.program_cycles + model.words() + base_overhead + 40) begin
      fail("round trip of 41 cycles: no read was held");
    end
  endtask

  // abort with a failing compare in flight and a start in the same cycle, which the abort wins;
  // a report or done of the aborted test would land in the next test's records
  task automatic test_abort();
    wrap_fault_t faults[$];
    wrap_march_model model;
    longint unsigned total;
    int unsigned abort_after[24];
    foreach (abort_after[index]) begin
      abort_after[index] = index;
    end
    foreach (abort_after[index]) begin
      faults = '{stuck_at(5, 3, 1'b1)};
      model  = default_model(8, 32, 4, 1'b1);
      prepare(model, faults);
      model.run();
      // from the issue of the first failing read to the cycle before its report
      abort_after[index] += int'(model.first_fail_offset);
      drive_program(model);
      extra = 12;
      words_in_test = model.words();
      mask_in_test = model.mask();
      geometry.words_log2 <= 4'(model.words_log2);
      geometry.width <= 7'(model.width);
      geometry.row_log2 <= 4'(model.row_log2);
      skip_pause <= 1'b1;
      mem_id <= WrapperMem;
      test.start <= 1'b1;
      @(posedge clk);
      test.start <= 1'b0;
      repeat (abort_after[index]) @(posedge clk);
      if (!test.busy) begin
        fail($sformatf("abort after %0d: engine not busy before the abort", abort_after[index]));
      end
      abort <= 1'b1;
      test.start <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      test.start <= 1'b0;
      @(posedge clk);
      if (test.busy || bank.rd_en || bank.wr_en) begin
        fail($sformatf("abort after %0d: engine active after the abort", abort_after[index]));
      end
      faults = '{stuck_at(200, 32, 1'b0)};
      model  = default_model(8, 32, 4, 1'b1);
      run_test($sformatf("after an abort at %0d", abort_after[index]), model, faults, 3, 1'b1,
               total);
    end
  endtask

  // reset in mid-test, then a start in the first cycle after it
  task automatic test_reset();
    wrap_fault_t none[$];
    wrap_march_model model;
    longint unsigned total;
    model = default_model(6, 48, 3, 1'b1);
    prepare(model, none);
    drive_program(model);
    words_in_test = model.words();
    mask_in_test  = model.mask();
    geometry.words_log2 <= 4'(model.words_log2);
    geometry.width <= 7'(model.width);
    geometry.row_log2 <= 4'(model.row_log2);
    test.start <= 1'b1;
    @(posedge clk);
    test.start <= 1'b0;
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (test.busy || bank.rd_en || bank.wr_en) begin
      fail("reset: engine active in reset");
    end
    model = default_model(6, 48, 0, 1'b1);
    run_test("start right after reset", model, none, 5, 1'b1, total);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    tests_run = 0;
    base_overhead = 0;
    base_overhead_known = 1'b0;
    extra = 0;
    array = new(64);
    rst_n = 1'b0;
    abort = 1'b0;
    geometry = '0;
    skip_pause = 1'b0;
    mem_id = '0;
    words_in_test = WrapMaxWords;
    mask_in_test = '1;
    test.start = 1'b0;
    test.bank = '0;
    test.wake = 1'b0;
    test.boot = 1'b0;
    test.spare_rows = 1'b0;
    test.skip_rows = '0;
    cfg.march_program = '0;
    cfg.march_last = '0;
    cfg.march_backgrounds = '0;
    pcs_wrap_configure(1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_geometries();
    test_orders();
    test_faults();
    test_random(12);
    test_slow_bus();
    test_abort();
    test_reset();

    if (pcs_model_errors() != 0) begin
      fail($sformatf("%0d errors in the C model", pcs_model_errors()));
    end
    if (errors == 0) begin
      $display("PASS tb_march_wrap: %0d tests", tests_run);
    end else begin
      $display("FAIL tb_march_wrap: %0d errors in %0d tests", errors, tests_run);
      $fatal(1, "tb_march_wrap failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("FAIL tb_march_wrap: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
