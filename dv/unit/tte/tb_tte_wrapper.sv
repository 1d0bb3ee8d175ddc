module tb_tte_wrapper;
  import pcs_pkg::*;

  localparam int unsigned Width = MtbDataWidth;
  localparam int unsigned MaxWords = 4096;
  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned AlarmBudget = 16;

  typedef logic [Width-1:0] bus_word_t;
  typedef logic [MtbAddrWidth-1:0] bus_addr_t;

  typedef enum int unsigned {
    FaultStuck,
    FaultTransition,
    FaultCoupling,
    FaultDecoder
  } fault_kind_e;

  // stuck: cell bit held at value; transition: cell bit cannot change to value; coupling: a
  // change of the aggressor bit to trigger forces the victim bit to value; decoder: every
  // access of addr reaches the cell of partner instead
  typedef struct {
    fault_kind_e kind;
    int unsigned addr;
    int unsigned bit_index;
    int unsigned partner;
    int unsigned partner_bit;
    bit          trigger;
    bit          value;
  } fault_t;

  // array behind the wrapper, raw words of width + 1 bits
  class wrap_memory;
    int unsigned words;
    int unsigned width;
    bus_word_t   cells [];
    fault_t      faults[$ ];

    function new(int unsigned words_count, int unsigned data_width);
      words = words_count;
      width = data_width;
      cells = new[words];
    endfunction

    function wrap_memory clone();
      wrap_memory copy;
      copy = new(words, width);
      foreach (cells[index]) copy.cells[index] = cells[index];
      foreach (faults[index]) copy.faults.push_back(faults[index]);
      return copy;
    endfunction

    function bus_word_t stored_mask();
      bus_word_t mask;
      mask = '0;
      for (int unsigned index = 0; index <= width; index++) mask[index] = 1'b1;
      return mask;
    endfunction

    function bus_word_t force_stuck(int unsigned addr, bus_word_t word);
      foreach (faults[index]) begin
        if (faults[index].kind == FaultStuck && faults[index].addr == addr)
          word[faults[index].bit_index] = faults[index].value;
      end
      return word;
    endfunction

    function int unsigned cell_of(int unsigned addr);
      foreach (faults[index]) begin
        if (faults[index].kind == FaultDecoder && faults[index].addr == addr)
          return faults[index].partner;
      end
      return addr;
    endfunction

    function bus_word_t read(int unsigned addr);
      return cells[cell_of(addr)];
    endfunction

    function void write(int unsigned addr, bus_word_t word);
      int unsigned target;
      bus_word_t   old_word;
      bus_word_t   new_word;
      target   = cell_of(addr);
      old_word = cells[target];
      new_word = word & stored_mask();
      foreach (faults[index]) begin
        if (faults[index].kind == FaultTransition && faults[index].addr == target &&
            old_word[faults[index].bit_index] != faults[index].value &&
            new_word[faults[index].bit_index] == faults[index].value)
          new_word[faults[index].bit_index] = old_word[faults[index].bit_index];
      end
      cells[target] = force_stuck(target, new_word);
      foreach (faults[index]) begin
        if (faults[index].kind == FaultCoupling && faults[index].addr == target &&
            old_word[faults[index].bit_index] != faults[index].trigger &&
            cells[target][faults[index].bit_index] == faults[index].trigger) begin
          cells[faults[index].partner][faults[index].partner_bit] = faults[index].value;
          cells[faults[index].partner] =
              force_stuck(faults[index].partner, cells[faults[index].partner]);
        end
      end
    endfunction

    // the wrapper's check bit: data parity XOR address parity
    function bit check_fails(int unsigned addr, bus_word_t word);
      bit parity;
      parity = ^bus_addr_t'(addr);
      for (int unsigned index = 0; index < width; index++) parity ^= word[index];
      return word[width] != parity;
    endfunction

    function bus_word_t encode(int unsigned addr, bus_word_t data);
      bus_word_t word;
      word = data & (stored_mask() >> 1);
      word[width] = 1'b0;
      word[width] = check_fails(addr, word);
      return word;
    endfunction
  endclass

  // transparent test patterns of the wrapper word as the interface specification gives them:
  // background k over the width + 1 stored bits, its check bit inverted when the background
  // has even weight; its inverse complements every stored bit except bit width - k when the
  // count of stored bits is odd
  function automatic bus_word_t spec_pattern(int unsigned width, int unsigned bg, bit inverse);
    bus_word_t   pattern;
    int unsigned ones;
    pattern = '0;
    ones = 0;
    for (int unsigned index = 0; index <= width; index++) begin
      pattern[index] = (bg == 0) ? 1'b0 : 1'((index >> (bg - 1)) & 1);
      ones += pattern[index];
    end
    if (ones % 2 == 0) pattern[width] = !pattern[width];
    if (inverse) begin
      for (int unsigned index = 0; index <= width; index++) begin
        if (!((width + 1) % 2 == 1 && index == width - bg)) pattern[index] = !pattern[index];
      end
    end
    return pattern;
  endfunction

  // one operation on the array, the word only for writes
  typedef struct packed {
    logic      write;
    bus_addr_t addr;
    bus_word_t word;
  } operation_t;

  // expected outcome of one segment, from a behavioural run of the transparent program
  typedef struct {
    bit          pass;
    int unsigned bad_count;
    bit          mismatch;
    int unsigned test_reads;
  } verdict_t;

  function automatic int unsigned spec_offset(element_t element, int unsigned step,
                                              int unsigned row_log2);
    int unsigned ordered;
    int unsigned row_words;
    int unsigned rows;
    ordered = element[ElemDownBit] ? SegmentWords - 1 - step : step;
    if (!element[ElemFastRowBit]) return ordered;
    row_words = 1 << (row_log2 > 6 ? 6 : row_log2);
    rows = SegmentWords / row_words;
    return (ordered % rows) * row_words + ordered / rows;
  endfunction

  function automatic verdict_t spec_segment(
      wrap_memory memory, int unsigned segment, element_t program_elements[MaxElements],
      int unsigned last, bit [NumBackgrounds-1:0] bgs, int unsigned row_log2,
      ref int unsigned bad_words[$], ref operation_t trace[$]);
    verdict_t verdict;
    bus_word_t copy[SegmentWords];
    bit bad[SegmentWords];
    bus_word_t predicted[$];
    bus_word_t actual[$];
    int unsigned base;
    int unsigned first_bg;
    base = segment * SegmentWords;
    verdict.test_reads = 0;

    for (int unsigned word = 0; word < SegmentWords; word++) begin
      copy[word] = memory.read(base + word);
      trace.push_back('{1'b0, bus_addr_t'(base + word), '0});
      bad[word] = memory.check_fails(base + word, copy[word]);
      if (bad[word]) bad_words.push_back(base + word);
    end

    first_bg = NumBackgrounds;
    for (int unsigned bg = NumBackgrounds; bg > 0; bg--) if (bgs[bg-1]) first_bg = bg - 1;
    for (int unsigned run = 0; run < 2; run++) begin
      for (int unsigned bg = 0; bg < NumBackgrounds; bg++) begin
        if (!bgs[bg]) continue;
        for (int unsigned e = 0; e <= last; e++) begin
          automatic element_t element = program_elements[e];
          automatic int unsigned ops = element[ElemOpCountLsb+:3];
          if (element[ElemFirstBgBit] && bg != first_bg) continue;
          if (element[ElemPauseBit]) continue;
          if (ops == 0) ops = 1;
          if (ops > MaxOps) ops = MaxOps;
          for (int unsigned step = 0; step < SegmentWords; step++) begin
            automatic int unsigned word = spec_offset(element, step, row_log2);
            if (bad[word]) continue;
            for (int unsigned op = 0; op < ops; op++) begin
              automatic bit write = element[ElemOpsLsb+2*op];
              automatic bit invert = element[ElemOpsLsb+2*op+1];
              automatic bus_word_t state = copy[word] ^ spec_pattern(memory.width, bg, invert);
              if (run == 0) begin
                if (!write) predicted.push_back(state);
              end else if (write) begin
                memory.write(base + word, state);
                trace.push_back('{1'b1, bus_addr_t'(base + word), state});
              end else begin
                actual.push_back(memory.read(base + word) & memory.stored_mask());
                trace.push_back('{1'b0, bus_addr_t'(base + word), '0});
                verdict.test_reads++;
              end
            end
          end
        end
      end
    end

    for (int unsigned word = 0; word < SegmentWords; word++) begin
      memory.write(base + word, copy[word]);
      trace.push_back('{1'b1, bus_addr_t'(base + word), copy[word]});
    end
    verdict.mismatch = predicted != actual;
    verdict.bad_count = bad_words.size();
    verdict.pass = verdict.bad_count == 0 && !verdict.mismatch;
    return verdict;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  pcs_cfg_if #(.NumChannels(1)) cfg_bus ();
  pcs_ref_if #(
      .AddrWidth(MtbAddrWidth),
      .DataWidth(MtbDataWidth)
  ) wrap_bus ();
  pcs_seg_if seg_bus ();
  pcs_err_if err_bus ();

  element_t program_elements[MaxElements];
  logic [ElementIndexWidth-1:0] program_last = DefaultTteLast;
  logic [NumBackgrounds-1:0] program_backgrounds = DefaultTteBackgrounds;

  initial begin
    for (int unsigned e = 0; e < MaxElements; e++) program_elements[e] = default_tte_element(e);
  end

  assign cfg_bus.rotation_enable = 1'b0;
  assign cfg_bus.tte_enable = 1'b0;
  assign cfg_bus.scrub_enable = 1'b0;
  assign cfg_bus.march_program = '0;
  assign cfg_bus.march_last = '0;
  assign cfg_bus.march_backgrounds = '0;
  assign cfg_bus.scrub_interval = '0;
  assign cfg_bus.tte_last = program_last;
  assign cfg_bus.tte_backgrounds = program_backgrounds;
  for (genvar e = 0; e < MaxElements; e++) begin : g_program
    assign cfg_bus.tte_program[e] = program_elements[e];
  end
  assign seg_bus.restore_done = 1'b0;

  logic start = 1'b0;
  logic abort = 1'b0;
  logic [SegmentIdWidth-1:0] segment = '0;
  mtb_geometry_t geometry = '0;
  logic skip_pause = 1'b1;
  mem_id_t mem = '0;
  logic done;
  logic pass;
  logic keep;
  logic [31:0] status;

  pcs_tte #(
      .NumChannels(1),
      .WrapperPort(1'b1),
      .AddrWidth  (MtbAddrWidth),
      .DataWidth  (MtbDataWidth)
  ) u_tte (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_done_i (1'b1),
      .cfg         (cfg_bus),
      .ref_port    (wrap_bus),
      .seg         (seg_bus),
      .err         (err_bus),
      .status_o    (status),
      .start_i     (start),
      .segment_i   (segment),
      .geometry_i  (geometry),
      .skip_pause_i(skip_pause),
      .mem_i       (mem),
      .abort_i     (abort),
      .done_o      (done),
      .pass_o      (pass),
      .keep_o      (keep)
  );

  // reports, with the cycle they appear in
  typedef struct {
    err_class_e  err_class;
    mem_id_t     mem;
    int unsigned addr;
    int unsigned cycle;
  } report_t;

  // controller model: grants at once unless its bus is taken, executes every operation at its
  // grant and returns read data in order after a fixed round trip
  typedef struct {
    int unsigned due;
    bus_word_t   word;
    word_state_e state;
  } response_t;

  report_t     reports                 [$];
  int unsigned test_read_end = 0;
  int unsigned expected_test_reads = 0;
  wrap_memory  memory;
  int unsigned extra_cycles = 0;
  int unsigned busy_percent = 0;
  logic        bus_busy = 1'b0;
  logic        upper_noise = 1'b0;
  response_t   responses               [$];
  int unsigned responses_seen = 0;
  operation_t  issued                  [$];

  assign wrap_bus.rd_gnt = wrap_bus.rd_req && !bus_busy;
  assign wrap_bus.wr_gnt = wrap_bus.wr_req && !bus_busy && !wrap_bus.rd_req;
  assign wrap_bus.wr_drop = 1'b0;
  assign wrap_bus.rsp_data = '0;
  assign wrap_bus.rsp_syndrome = '0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "FAIL tb_tte_wrapper: watchdog at cycle %0d", cycle);
    bus_busy <= $urandom_range(99) < busy_percent;
    if (wrap_bus.rd_req && wrap_bus.wr_req)
      $fatal(1, "FAIL tb_tte_wrapper: read and write at once");
    if (wrap_bus.rd_gnt) begin
      automatic response_t response;
      response.due = cycle + extra_cycles;
      response.word = memory.read(wrap_bus.rd_addr) & memory.stored_mask();
      response.state = memory.check_fails(wrap_bus.rd_addr, response.word) ? WsUncorrectable :
          WsClean;
      responses.push_back(response);
      issued.push_back('{1'b0, wrap_bus.rd_addr, '0});
    end
    if (wrap_bus.wr_gnt) begin
      if ((wrap_bus.wr_word & ~memory.stored_mask()) != '0)
        $fatal(
            1, "FAIL tb_tte_wrapper: write of %h sets bits above the check bit", wrap_bus.wr_word
        );
      memory.write(wrap_bus.wr_addr, wrap_bus.wr_word);
      issued.push_back('{1'b1, wrap_bus.wr_addr, wrap_bus.wr_word});
    end
    // an abort drops what is still in flight, as the controller's drain does
    if (abort) responses.delete();
    if (responses.size() != 0 && responses[0].due <= cycle) begin
      wrap_bus.rsp_valid <= 1'b1;
      wrap_bus.rsp_word <= responses[0].word |
          (upper_noise ? ~memory.stored_mask() & bus_word_t'({$urandom, $urandom, $urandom}) : '0);
      wrap_bus.rsp_state <= responses[0].state;
      void'(responses.pop_front());
    end else begin
      wrap_bus.rsp_valid <= 1'b0;
      wrap_bus.rsp_word  <= 'x;
      wrap_bus.rsp_state <= WsClean;
    end
    if (wrap_bus.rsp_valid) begin
      responses_seen++;
      // the last test read is the last response of the segment
      if (responses_seen == SegmentWords + expected_test_reads) test_read_end = cycle;
    end
    if (rst_n && err_bus.valid) begin
      reports.push_back('{err_bus.err_class, err_bus.mem, err_bus.addr, cycle});
      $display("report %s mem %h addr %0d at cycle %0d", err_bus.err_class.name(), err_bus.mem,
               err_bus.addr, cycle);
    end
  end

  // verdict held from the done pulse
  logic last_pass = 1'b0;
  logic last_keep = 1'b0;
  int unsigned done_count = 0;

  always @(posedge clk) begin
    if (done) begin
      last_pass <= pass;
      last_keep <= keep;
      done_count++;
    end
  end

  int unsigned failures = 0;
  bus_word_t original[];
  int unsigned runs = 0;

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  // one segment on the design against the behavioural run on a copy of the array
  // change: 0 the segment reads as before, 1 a fault changed it, 2 either
  task automatic run_segment(string name, int unsigned segment_number, output int unsigned cycles,
                             input int unsigned expect_change = 0);
    wrap_memory model;
    verdict_t verdict;
    int unsigned bad_words[$];
    operation_t trace[$];
    int unsigned start_cycle;
    int unsigned base;
    bit changed;
    int unsigned signature_reports;

    model = memory.clone();
    verdict = spec_segment(
        model,
        segment_number,
        program_elements,
        program_last,
        program_backgrounds,
        geometry.row_log2,
        bad_words,
        trace
    );
    base = segment_number * SegmentWords;
    reports.delete();
    issued.delete();
    responses_seen = 0;
    expected_test_reads = verdict.test_reads;
    test_read_end = 0;
    runs++;

    @(negedge clk);
    segment = SegmentIdWidth'(segment_number);
    mem = MemIdWrapperBase + mem_id_t'(segment_number % 8);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!done) @(negedge clk);
    cycles = cycle - start_cycle;
    // let a report of the last cycles arrive
    repeat (AlarmBudget + 2) @(negedge clk);

    // verdict against the behavioural run
    $display("%s: segment %0d, %0d cycles, pass %0d expected %0d, %0d bad copies, %0d reports",
             name, segment_number, cycles, last_pass, verdict.pass, verdict.bad_count,
             reports.size());
    if (last_pass != verdict.pass)
      fail($sformatf("%s: pass %0d, expected %0d", name, last_pass, verdict.pass));
    if (last_keep != verdict.pass)
      fail($sformatf("%s: keep %0d, expected %0d", name, last_keep, verdict.pass));

    // every operation in the order of the behavioural run
    if (issued.size() != trace.size())
      fail($sformatf("%s: %0d operations, expected %0d", name, issued.size(), trace.size()));
    for (int unsigned index = 0; index < issued.size() && index < trace.size(); index++) begin
      if (issued[index] != trace[index]) begin
        fail($sformatf(
             "%s: operation %0d is %0d %0d %h, expected %0d %0d %h",
             name,
             index,
             issued[index].write,
             issued[index].addr,
             issued[index].word,
             trace[index].write,
             trace[index].addr,
             trace[index].word
             ));
        break;
      end
    end

    // contents: the array as the behavioural run left it, and no keep over a changed word
    foreach (memory.cells[index]) begin
      if (memory.cells[index] !== model.cells[index])
        fail($sformatf(
             "%s: word %0d holds %h, expected %h",
             name,
             index,
             memory.cells[index],
             model.cells[index]
             ));
    end
    changed = 1'b0;
    for (int unsigned word = base; word < base + SegmentWords; word++) begin
      if (memory.read(word) !== original[word]) changed = 1'b1;
    end
    if (changed && last_keep) fail({name, ": contents kept over a changed word"});
    if (expect_change != 2 && expect_change != 32'(changed))
      fail($sformatf("%s: segment changed %0d, the case expects %0d", name, changed, expect_change
           ));

    // reports: one uncorrectable copy per bad word, a signature report on a mismatch
    signature_reports = 0;
    foreach (reports[index]) begin
      automatic bit found = 1'b0;
      if (reports[index].mem != mem)
        fail($sformatf("%s: report with memory %h", name, reports[index].mem));
      if (reports[index].err_class == ErrSignature) begin
        signature_reports++;
        if (reports[index].addr != base)
          fail($sformatf("%s: signature report at %0d", name, reports[index].addr));
        if (reports[index].cycle - test_read_end > AlarmBudget)
          fail($sformatf(
               "%s: signature report %0d cycles after the last test read",
               name,
               reports[index].cycle - test_read_end
               ));
      end else if (reports[index].err_class == ErrRefUe) begin
        foreach (bad_words[b]) if (bad_words[b] == reports[index].addr) found = 1'b1;
        if (!found) fail($sformatf("%s: unexpected copy report at %0d", name, reports[index].addr));
      end else begin
        fail($sformatf("%s: report of class %s", name, reports[index].err_class.name()));
      end
    end
    if (signature_reports != 32'(verdict.mismatch))
      fail($sformatf(
           "%s: %0d signature reports, mismatch expected %0d",
           name,
           signature_reports,
           verdict.mismatch
           ));
    if (reports.size() != verdict.bad_count + signature_reports)
      fail($sformatf("%s: %0d reports for %0d bad copies", name, reports.size(), verdict.bad_count
           ));
  endtask


  task automatic set_geometry(int unsigned words_log2, int unsigned width, int unsigned row_log2);
    geometry.words_log2 = 4'(words_log2);
    geometry.width = 7'(width);
    geometry.row_log2 = 4'(row_log2);
    memory = new(1 << words_log2, width);
    original = new[1 << words_log2];
    foreach (memory.cells[index]) begin
      memory.cells[index] = memory.encode(index, bus_word_t'({$urandom, $urandom, $urandom}));
      original[index] = memory.cells[index];
    end
  endtask

  function automatic void add_fault(fault_t fault);
    memory.faults.push_back(fault);
    memory.cells[fault.addr] = memory.force_stuck(fault.addr, memory.cells[fault.addr]);
    $display("fault %s addr %0d bit %0d partner %0d bit %0d", fault.kind.name(), fault.addr,
             fault.bit_index, fault.partner, fault.partner_bit);
  endfunction

  // the user rewrites its data, as after contents lost
  function automatic void clear_faults();
    memory.faults.delete();
    foreach (memory.cells[index]) memory.cells[index] = original[index];
  endfunction

  task automatic segment_cycles(string name, int unsigned words_log2, int unsigned width,
                                int unsigned row_log2, int unsigned segment_number);
    int unsigned skipped;
    int unsigned paused;
    set_geometry(words_log2, width, row_log2);
    skip_pause = 1'b1;
    run_segment({name, " pauses skipped"}, segment_number, skipped);
    skip_pause = 1'b0;
    run_segment({name, " with pauses"}, segment_number, paused);
    skip_pause = 1'b1;
    $display("segment cycles %s: %0d with pauses skipped, %0d with pauses", name, skipped, paused);
    if (skipped >= RetentionPause || paused < RetentionPause)
      fail($sformatf("%s: pause not skipped or not taken", name));

    // fast-row addressing over the rows of this geometry, bits above the check bit set on the bus
    for (int unsigned e = 0; e < MaxElements; e++) begin
      if (!program_elements[e][ElemPauseBit]) program_elements[e][ElemFastRowBit] = 1'b1;
    end
    upper_noise = 1'b1;
    run_segment({name, " fast row"}, segment_number, skipped);
    upper_noise = 1'b0;
    for (int unsigned e = 0; e < MaxElements; e++) program_elements[e] = default_tte_element(e);
  endtask

  initial begin
    int unsigned cycles;
    int unsigned stored;
    fault_t fault;
    int unsigned victim;
    int unsigned abort_cycles[4] = '{20, 400, 1800, 2690};

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // cycles of one segment on every wrapper geometry, no extra round trip
    segment_cycles("1024 x 64", 10, 64, 5, 3);
    segment_cycles("256 x 32", 8, 32, 4, 2);
    segment_cycles("4096 x 16", 12, 16, 6, 63);
    segment_cycles("64 x 48", 6, 48, 3, 0);

    // 1,024 x 64 with 32 words per row: every segment, then faults
    set_geometry(10, 64, 5);
    extra_cycles = 0;
    for (int unsigned s = 0; s < 16; s++) run_segment("1024 x 64 sweep", s, cycles);
    extra_cycles = 16;
    busy_percent = 20;
    run_segment("1024 x 64, 16 extra cycles, bus taken", 5, cycles);
    program_backgrounds = '1;
    extra_cycles = 7;
    run_segment("1024 x 64, every background", 6, cycles);
    program_backgrounds = DefaultTteBackgrounds;
    busy_percent = 0;
    extra_cycles = 3;

    // stuck-at against the stored bit, found by the copy read
    stored = 2 * SegmentWords + 17;
    fault = '{FaultStuck, stored, 40, 0, 0, 1'b0, !original[stored][40]};
    add_fault(fault);
    run_segment("1024 x 64 stuck-at against the bit", 2, cycles, 1);
    clear_faults();

    // stuck-at on the check bit equal to its value, found by the signature
    stored = 4 * SegmentWords + 10;
    fault  = '{FaultStuck, stored, 64, 0, 0, 1'b0, original[stored][64]};
    add_fault(fault);
    run_segment("1024 x 64 stuck-at check bit", 4, cycles);
    clear_faults();

    // transition fault that the restore cannot undo: no keep
    stored = 14 * SegmentWords + 30;
    fault  = '{FaultTransition, stored, 12, 0, 0, 1'b0, original[stored][12]};
    add_fault(fault);
    run_segment("1024 x 64 transition", 14, cycles, 1);
    clear_faults();

    // coupling whose aggressor lies in another segment: the aggressor's segment keeps its
    // contents, and the victim's segment finds the changed word by its check bit
    stored = 9 * SegmentWords + 5;
    victim = 10 * SegmentWords + 20;
    fault  = '{FaultCoupling, stored, 3, victim, 50, 1'b1, !original[victim][50]};
    add_fault(fault);
    extra_cycles = 16;
    run_segment("1024 x 64 coupling, aggressor segment", 9, cycles);
    if (memory.cells[victim] === original[victim]) fail("coupling did not change its victim");
    run_segment("1024 x 64 coupling, victim segment", 10, cycles, 1);
    clear_faults();

    // one-bit decoder faults to another segment and within the segment
    extra_cycles = 0;
    stored = 12 * SegmentWords + 7;
    fault = '{FaultDecoder, stored, 0, stored ^ 256, 0, 1'b0, 1'b0};
    add_fault(fault);
    run_segment("1024 x 64 decoder, partner segment 8", 12, cycles, 1);
    run_segment("1024 x 64 decoder, the partner's segment", 8, cycles);
    clear_faults();
    stored = 13 * SegmentWords + 3;
    fault  = '{FaultDecoder, stored, 0, stored ^ 16, 0, 1'b0, 1'b0};
    add_fault(fault);
    run_segment("1024 x 64 decoder within the segment", 13, cycles, 1);
    clear_faults();

    // aborts in the copy, the prediction, the test and the restore: no done and no report, and
    // the next segment runs as usual
    extra_cycles = 5;
    foreach (abort_cycles[index]) begin
      reports.delete();
      done_count = 0;
      @(negedge clk);
      segment = SegmentIdWidth'(1);
      start   = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat (abort_cycles[index]) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      repeat (100) @(negedge clk);
      if (done_count != 0 || reports.size() != 0 || status[8] !== 1'b0)
        fail($sformatf(
             "abort after %0d cycles left a done, a report or a busy engine", abort_cycles[index]));
      clear_faults();
      run_segment($sformatf("1024 x 64 after an abort at cycle %0d", abort_cycles[index]), 1,
                  cycles);
    end

    // 64 x 48 with 8 words per row, one segment
    set_geometry(6, 48, 3);
    extra_cycles = 11;
    busy_percent = 10;
    program_backgrounds = '1;
    run_segment("64 x 48 every background", 0, cycles);
    program_backgrounds = DefaultTteBackgrounds;
    busy_percent = 0;
    stored = 33;
    fault = '{FaultStuck, stored, 47, 0, 0, 1'b0, original[stored][47]};
    add_fault(fault);
    run_segment("64 x 48 stuck-at", 0, cycles);
    clear_faults();
    fault = '{FaultDecoder, 9, 0, 9 ^ 32, 0, 1'b0, 1'b0};
    add_fault(fault);
    run_segment("64 x 48 decoder", 0, cycles, 1);
    clear_faults();
    fault = '{FaultCoupling, 40, 20, 41, 20, 1'b0, !original[41][20]};
    add_fault(fault);
    run_segment("64 x 48 coupling within the segment", 0, cycles, 2);
    clear_faults();
    fault = '{FaultTransition, 60, 48, 0, 0, 1'b0, original[60][48]};
    add_fault(fault);
    run_segment("64 x 48 transition on the check bit", 0, cycles, 1);
    clear_faults();

    if (failures != 0)
      $fatal(1, "FAIL tb_tte_wrapper: %0d failures in %0d segments", failures, runs);
    $display("PASS tb_tte_wrapper: %0d segments", runs);
    $finish;
  end
endmodule
