package tb_march_wrap_model_pkg;

  localparam int unsigned WrapMaxWords = 4096;
  localparam int unsigned WrapMaxBits = 65;
  localparam int unsigned WrapElements = 16;
  localparam int unsigned WrapBackgrounds = 7;
  localparam int unsigned WrapLogSize = 16;

  typedef logic [WrapMaxBits-1:0] wrap_word_t;

  typedef enum int unsigned {
    WrapStuckAt,
    WrapCouplingInversion,
    WrapCouplingIdempotent
  } wrap_fault_kind_e;

  // a coupling fault changes the victim bit when a write turns the aggressor bit to its trigger
  typedef struct {
    wrap_fault_kind_e kind;
    int unsigned      addr;
    int unsigned      bit_index;
    int unsigned      partner_addr;
    int unsigned      partner_bit;
    bit               trigger;
    bit               value;
  } wrap_fault_t;

  typedef struct {
    bit              write;
    int unsigned     addr;
    wrap_word_t      data;
    longint unsigned offset;
    int unsigned     element;
    int unsigned     bg;
  } wrap_op_t;

  // the wrapper's array: width + 1 stored bits per word, nothing above them
  class wrap_memory;
    wrap_word_t cells[WrapMaxWords];
    wrap_word_t mask;
    wrap_fault_t faults[$];

    function new(int unsigned width);
      mask = '0;
      for (int unsigned index = 0; index <= width; index++) begin
        mask[index] = 1'b1;
      end
      foreach (cells[addr]) begin
        cells[addr] = '0;
      end
    endfunction

    function wrap_word_t stuck(int unsigned addr, wrap_word_t word);
      foreach (faults[index]) begin
        if (faults[index].kind == WrapStuckAt && faults[index].addr == addr) begin
          word[faults[index].bit_index] = faults[index].value;
        end
      end
      return word;
    endfunction

    function void add_fault(wrap_fault_t fault);
      faults.push_back(fault);
      cells[fault.addr] = stuck(fault.addr, cells[fault.addr]);
    endfunction

    function void poke(int unsigned addr, wrap_word_t word);
      cells[addr] = stuck(addr, word & mask);
    endfunction

    function wrap_word_t read(int unsigned addr);
      return cells[addr];
    endfunction

    function void write(int unsigned addr, wrap_word_t word);
      wrap_word_t prior;
      prior = cells[addr];
      cells[addr] = stuck(addr, word & mask);
      foreach (faults[index]) begin
        wrap_fault_t fault;
        fault = faults[index];
        if (fault.kind != WrapStuckAt && fault.addr == addr &&
            cells[addr][fault.bit_index] != prior[fault.bit_index] &&
            cells[addr][fault.bit_index] == fault.trigger) begin
          wrap_word_t victim;
          victim = cells[fault.partner_addr];
          victim[fault.partner_bit] = (fault.kind == WrapCouplingInversion) ?
              !victim[fault.partner_bit] : fault.value;
          cells[fault.partner_addr] = stuck(fault.partner_addr, victim);
        end
      end
    endfunction
  endclass

  // operation sequence and outcome of one wrapper march, from the program, the geometry and a
  // copy of the array with its faults
  class wrap_march_model;
    logic            [31:0] program_words     [WrapElements];
    int unsigned            last;
    bit              [ 6:0] bg_mask;
    bit                     skip_pause;
    int unsigned            words_log2;
    int unsigned            width;
    int unsigned            row_log2;
    wrap_memory             memory;

    wrap_op_t               ops               [           $];
    wrap_word_t             read_value        [           $];
    int unsigned            fail_words        [           $];
    int unsigned            fail_word_reads   [           $];
    bit                     fail_seen         [WrapMaxWords];
    int                     first_fail_read;
    int unsigned            first_fail_addr;
    longint unsigned        first_fail_offset;
    bit                     pass;
    int unsigned            program_ops;
    longint unsigned        program_cycles;
    longint unsigned        pause_cycles;

    function new(int unsigned words_log2, int unsigned width, int unsigned row_log2);
      this.words_log2 = words_log2;
      this.width = width;
      this.row_log2 = row_log2;
      foreach (program_words[index]) begin
        program_words[index] = '0;
      end
      last = 0;
      bg_mask = '0;
      skip_pause = 1'b0;
      memory = new(width);
    endfunction

    function int unsigned words();
      return 1 << words_log2;
    endfunction

    // a row longer than the array is the whole array
    function int unsigned row_words();
      return 1 << ((row_log2 > words_log2) ? words_log2 : row_log2);
    endfunction

    function int unsigned rows();
      return words() / row_words();
    endfunction

    function wrap_word_t mask();
      return memory.mask;
    endfunction

    // a cleared word passes the functional read check: zero data, address parity in the check bit
    function wrap_word_t clear_word(int unsigned addr);
      wrap_word_t word;
      word = '0;
      word[width] = ^addr;
      return word;
    endfunction

    // background k (1 to 6) has bit i equal to bit k-1 of i, over the stored bits
    function wrap_word_t pattern(int unsigned bg);
      wrap_word_t word;
      word = '0;
      for (int unsigned index = 0; index <= width; index++) begin
        word[index] = (bg == 0) ? 1'b0 : 1'(((index / (1 << (bg - 1))) % 2) == 1);
      end
      return word;
    endfunction

    // ascending order is row by row (fast column) or column by column (fast row), and a
    // descending element walks it backwards
    function int unsigned visit_addr(bit down, bit fast_row, int unsigned position);
      int unsigned step;
      int unsigned row;
      int unsigned column;
      step = down ? (words() - 1 - position) : position;
      if (fast_row) begin
        row = step % rows();
        column = step / rows();
      end else begin
        row = step / row_words();
        column = step % row_words();
      end
      return row * row_words() + column;
    endfunction

    function void push(bit write, int unsigned addr, wrap_word_t data, longint unsigned offset,
                       int unsigned element, int unsigned bg);
      wrap_op_t op;
      op.write = write;
      op.addr = addr;
      op.data = data;
      op.offset = offset;
      op.element = element;
      op.bg = bg;
      ops.push_back(op);
    endfunction

    function void run();
      longint unsigned offset;
      bit first;
      ops.delete();
      read_value.delete();
      fail_words.delete();
      fail_word_reads.delete();
      foreach (fail_seen[addr]) begin
        fail_seen[addr] = 0;
      end
      first_fail_read = -1;
      first_fail_addr = 0;
      first_fail_offset = 0;
      offset = 0;
      pause_cycles = 0;
      first = 1;

      for (int unsigned bg = 0; bg < WrapBackgrounds; bg++) begin
        if (!bg_mask[bg]) begin
          continue;
        end
        for (int unsigned element = 0; element <= last; element++) begin
          logic [31:0] word;
          int unsigned count;
          word = program_words[element];
          if (word[3] && !first) begin
            continue;
          end
          if (word[2]) begin
            if (!skip_pause) begin
              offset += longint'(word[31:7]);
              pause_cycles += longint'(word[31:7]);
            end
            continue;
          end
          count = int'(word[6:4]);
          for (int unsigned position = 0; position < words(); position++) begin
            int unsigned addr;
            addr = visit_addr(word[0], word[1], position);
            for (int unsigned index = 0; index < count; index++) begin
              wrap_word_t data;
              data = pattern(bg) ^ (word[8+2*index] ? mask() : '0);
              push(word[7+2*index], addr, data, offset, element, bg);
              offset++;
            end
          end
        end
        first = 0;
      end
      program_ops = ops.size();
      program_cycles = offset;

      // the program on the array, then the clear of every word
      foreach (ops[index]) begin
        if (ops[index].write) begin
          memory.write(ops[index].addr, ops[index].data);
        end else begin
          wrap_word_t value;
          value = memory.read(ops[index].addr);
          read_value.push_back(value);
          if (value !== ops[index].data) begin
            if (first_fail_read < 0) begin
              first_fail_read   = read_value.size() - 1;
              first_fail_addr   = ops[index].addr;
              first_fail_offset = ops[index].offset;
            end
            if (!fail_seen[ops[index].addr]) begin
              fail_seen[ops[index].addr] = 1;
              fail_words.push_back(ops[index].addr);
              fail_word_reads.push_back(read_value.size() - 1);
            end
          end
        end
      end
      for (int unsigned addr = 0; addr < words(); addr++) begin
        memory.write(addr, clear_word(addr));
      end
      pass = first_fail_read < 0;
    endfunction

    function int unsigned expected_count();
      return (fail_words.size() > WrapLogSize) ? WrapLogSize : fail_words.size();
    endfunction

    function bit expected_overflow();
      return fail_words.size() > WrapLogSize;
    endfunction
  endclass

endpackage
