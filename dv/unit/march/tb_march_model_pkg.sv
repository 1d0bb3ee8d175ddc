package tb_march_model_pkg;

  import pcs_sram_fault_pkg::*;

  localparam int unsigned ModelRowWords = 32;
  localparam int unsigned ModelLogicalRows = 32;
  localparam int unsigned ModelRows = 34;
  localparam int unsigned ModelLogicalWords = ModelLogicalRows * ModelRowWords;
  localparam int unsigned ModelWords = ModelRows * ModelRowWords;
  localparam int unsigned ModelWidth = 55;
  localparam int unsigned ModelElements = 16;
  localparam int unsigned ModelBackgrounds = 7;
  localparam int unsigned ModelLogSize = 16;

  typedef logic [ModelWidth-1:0] model_word_t;

  typedef struct {
    bit              write;
    int unsigned     addr;
    model_word_t     data;
    longint unsigned offset;
    int unsigned     element;
    int unsigned     bg;
  } model_op_t;

  typedef struct {
    longint unsigned offset;
    longint unsigned length;
    int unsigned     element;
    int unsigned     bg;
  } model_pause_t;

  // background k (1 to 6) has bit i equal to bit k-1 of i
  function automatic model_word_t pattern(int unsigned bg);
    model_word_t word;
    for (int unsigned index = 0; index < ModelWidth; index++) begin
      word[index] = (bg == 0) ? 1'b0 : 1'(((index / (1 << (bg - 1))) % 2) == 1);
    end
    return word;
  endfunction

  // word visited at position i of an element over the given rows: the
  // ascending order is row-major (fast column) or column-major (fast row), and
  // a descending element walks the ascending order backwards
  function automatic int unsigned visit_addr(bit down, bit fast_row, int unsigned rows,
                                             int unsigned position);
    int unsigned step;
    int unsigned row;
    int unsigned column;
    step = down ? (rows * ModelRowWords - 1 - position) : position;
    if (fast_row) begin
      row = step % rows;
      column = step / rows;
    end else begin
      row = step / ModelRowWords;
      column = step % ModelRowWords;
    end
    return row * ModelRowWords + column;
  endfunction

  // the 32-row order as a ten-bit count, inverted for a descending element,
  // with its halves swapped for fast-row addressing
  function automatic int unsigned visit_addr_count(bit down, bit fast_row, int unsigned position);
    int unsigned step;
    step = down ? (ModelLogicalWords - 1 - position) : position;
    if (fast_row) begin
      return (step % 32) * 32 + step / 32;
    end
    return step;
  endfunction

  // operation sequence and outcome predicted from the program, the start
  // contents of the memory and its faults
  class march_model;
    logic            [31:0] program_words   [    ModelElements];
    int unsigned            last;
    bit              [ 6:0] bg_mask;
    // rows under test (32 or 34); a boot test runs no pause
    int unsigned            rows;
    bit                     boot;
    // spare test rows stepped over without an access (34 rows only)
    bit              [ 1:0] skip;
    // wake check: one ascending read of every logical word against the cleared word
    bit                     wake;

    // router state: logical row moved to spare row 32 + s, and words held in the repair cam
    int                     row_spare       [ ModelLogicalRows];
    bit                     cam_has         [ModelLogicalWords];
    model_word_t            cam_word        [ModelLogicalWords];

    model_word_t            cells           [       ModelWords];
    longint                 written         [       ModelWords];
    sram_fault_t            faults          [                $];

    model_op_t              ops             [                $];
    model_pause_t           pauses          [                $];
    model_word_t            read_value      [                $];
    model_word_t            read_expected   [                $];
    int unsigned            fail_words      [                $];
    bit                     fail_seen       [       ModelWords];
    bit              [33:0] fail_rows;
    int                     first_fail_read;
    int unsigned            first_fail_addr;
    bit                     pass;
    int unsigned            program_ops;
    longint unsigned        program_cycles;

    function new();
      for (int unsigned index = 0; index < ModelElements; index++) begin
        program_words[index] = '0;
      end
      last = 0;
      bg_mask = '0;
      rows = ModelLogicalRows;
      boot = 0;
      skip = '0;
      wake = 0;
      clear_map();
      for (int unsigned addr = 0; addr < ModelWords; addr++) begin
        cells[addr]   = '0;
        written[addr] = 0;
      end
    endfunction

    // memory with faults

    function bit has_bit(sram_fault_t fault, sram_fault_kind_e kind, int unsigned addr);
      return fault.kind == kind && fault.addr == addr;
    endfunction

    function model_word_t apply_stuck(int unsigned addr, model_word_t word);
      foreach (faults[index]) begin
        if (has_bit(faults[index], FaultStuckAt, addr)) begin
          word[faults[index].bit_index] = faults[index].value;
        end
      end
      return word;
    endfunction

    function void add_fault(sram_fault_t fault);
      faults.push_back(fault);
      if (fault.kind == FaultStuckAt) begin
        cells[fault.addr][fault.bit_index] = fault.value;
      end
    endfunction

    // a retention cell loses its value once it has been held longer than its time
    function model_word_t cell_get(int unsigned addr, longint now);
      foreach (faults[index]) begin
        if (has_bit(
                faults[index], FaultRetention, addr
            ) && now - written[addr] > longint'(faults[index].cycles) &&
                cells[addr][faults[index].bit_index] == faults[index].value) begin
          cells[addr][faults[index].bit_index] = !faults[index].value;
          cells[addr] = apply_stuck(addr, cells[addr]);
        end
      end
      return cells[addr];
    endfunction

    function void cell_put(int unsigned addr, model_word_t data, longint now);
      model_word_t prior;
      model_word_t stored;
      prior  = cell_get(addr, now);
      stored = data;
      foreach (faults[index]) begin
        if (has_bit(
                faults[index], FaultTransition, addr
            ) && prior[faults[index].bit_index] != faults[index].value &&
                stored[faults[index].bit_index] == faults[index].value) begin
          stored[faults[index].bit_index] = prior[faults[index].bit_index];
        end
      end
      stored = apply_stuck(addr, stored);
      cells[addr] = stored;
      written[addr] = now;
      foreach (faults[index]) begin
        sram_fault_t fault;
        model_word_t victim;
        fault = faults[index];
        if ((fault.kind == FaultCouplingInversion || fault.kind == FaultCouplingIdempotent) &&
            fault.addr == addr && stored[fault.bit_index] != prior[fault.bit_index] &&
            stored[fault.bit_index] == fault.trigger) begin
          victim = cell_get(fault.partner_addr, now);
          victim[fault.partner_bit] = (fault.kind == FaultCouplingInversion) ?
              !victim[fault.partner_bit] : fault.value;
          cells[fault.partner_addr] = apply_stuck(fault.partner_addr, victim);
        end
      end
    endfunction

    function int decoder_index(int unsigned addr);
      foreach (faults[index]) begin
        if (faults[index].addr == addr && (faults[index].kind == FaultAddrNoCell ||
            faults[index].kind == FaultAddrOtherCell || faults[index].kind == FaultAddrMultiCell)) begin
          return index;
        end
      end
      return -1;
    endfunction

    function model_word_t mem_read(int unsigned addr, longint now);
      int index;
      index = decoder_index(addr);
      if (index < 0) begin
        return cell_get(addr, now);
      end
      case (faults[index].kind)
        FaultAddrNoCell: return faults[index].value ? '1 : '0;
        FaultAddrOtherCell: return cell_get(faults[index].partner_addr, now);
        default: begin
          if (faults[index].value) begin
            return cell_get(addr, now) | cell_get(faults[index].partner_addr, now);
          end
          return cell_get(addr, now) & cell_get(faults[index].partner_addr, now);
        end
      endcase
    endfunction

    function void mem_write(int unsigned addr, model_word_t data, longint now);
      int index;
      index = decoder_index(addr);
      if (index < 0) begin
        cell_put(addr, data, now);
      end else if (faults[index].kind == FaultAddrOtherCell) begin
        cell_put(faults[index].partner_addr, data, now);
      end else if (faults[index].kind == FaultAddrMultiCell) begin
        cell_put(addr, data, now);
        cell_put(faults[index].partner_addr, data, now);
      end
    endfunction

    // logical words through the row map and the cam, as the router serves them

    function void clear_map();
      foreach (row_spare[row]) begin
        row_spare[row] = -1;
      end
      foreach (cam_has[addr]) begin
        cam_has[addr]  = 0;
        cam_word[addr] = '0;
      end
    endfunction

    function int unsigned translate(int unsigned addr);
      if (addr < ModelLogicalWords && row_spare[addr/ModelRowWords] >= 0) begin
        return (ModelLogicalRows + row_spare[addr/ModelRowWords]) * ModelRowWords +
            addr % ModelRowWords;
      end
      return addr;
    endfunction

    function model_word_t logical_read(int unsigned addr, longint now);
      if (addr < ModelLogicalWords && cam_has[addr]) begin
        return cam_word[addr];
      end
      return mem_read(translate(addr), now);
    endfunction

    function void logical_write(int unsigned addr, model_word_t data, longint now);
      if (addr < ModelLogicalWords && cam_has[addr]) begin
        cam_word[addr] = data;
      end else begin
        mem_write(translate(addr), data, now);
      end
    endfunction

    function int unsigned words();
      return rows * ModelRowWords;
    endfunction

    function bit skipped(int unsigned addr);
      if (rows != ModelRows || addr < ModelLogicalWords || addr >= ModelWords) begin
        return 0;
      end
      return skip[addr/ModelRowWords-ModelLogicalRows];
    endfunction

    // words of the test space that take operations
    function int unsigned accessed_words();
      int unsigned count;
      count = 0;
      for (int unsigned addr = 0; addr < words(); addr++) begin
        if (!skipped(addr)) begin
          count++;
        end
      end
      return count;
    endfunction

    // operation sequence

    function void push(bit write, int unsigned addr, model_word_t data, longint unsigned offset,
                       int unsigned element, int unsigned bg);
      model_op_t op;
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
      pauses.delete();
      read_value.delete();
      read_expected.delete();
      fail_words.delete();
      foreach (fail_seen[addr]) begin
        fail_seen[addr] = 0;
      end
      fail_rows = '0;
      first_fail_read = -1;
      first_fail_addr = 0;
      offset = 0;
      first = 1;

      // a wake check reads words 0 to 1,023 once each, expecting zero, whatever the program
      if (wake) begin
        for (int unsigned addr = 0; addr < ModelLogicalWords; addr++) begin
          push(0, addr, '0, offset, 0, 0);
          offset++;
        end
      end

      for (int unsigned bg = 0; bg < ModelBackgrounds; bg++) begin
        if (wake) begin
          break;
        end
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
            if (boot) begin
              continue;
            end
            if (word[31:7] != 0) begin
              pauses.push_back('{offset, longint'(word[31:7]), element, bg});
            end
            offset += longint'(word[31:7]);
            continue;
          end
          count = int'(word[6:4]);
          for (int unsigned position = 0; position < words(); position++) begin
            int unsigned addr;
            addr = visit_addr(word[0], word[1], rows, position);
            // a skipped word keeps its cycles, idle
            if (skipped(addr)) begin
              offset += longint'(count);
              continue;
            end
            for (int unsigned index = 0; index < count; index++) begin
              model_word_t data;
              data = pattern(bg) ^ (word[8+2*index] ? '1 : '0);
              push(word[7+2*index], addr, data, offset, element, bg);
              offset++;
            end
          end
        end
        first = 0;
      end
      program_ops = ops.size();
      program_cycles = offset;

      // apply to the memory and collect the failing rows, and the failing
      // words of the logical rows
      foreach (ops[index]) begin
        if (ops[index].write) begin
          logical_write(ops[index].addr, ops[index].data, longint'(ops[index].offset));
        end else begin
          model_word_t value;
          value = logical_read(ops[index].addr, longint'(ops[index].offset));
          read_value.push_back(value);
          read_expected.push_back(ops[index].data);
          if (value !== ops[index].data) begin
            if (first_fail_read < 0) begin
              first_fail_read = read_value.size() - 1;
              first_fail_addr = ops[index].addr;
            end
            fail_rows[ops[index].addr/ModelRowWords] = 1'b1;
            if (ops[index].addr < ModelLogicalWords && !fail_seen[ops[index].addr]) begin
              fail_seen[ops[index].addr] = 1;
              fail_words.push_back(ops[index].addr);
            end
          end
        end
      end
      pass = first_fail_read < 0;
    endfunction

    function int unsigned expected_count();
      return (fail_words.size() > ModelLogSize) ? ModelLogSize : fail_words.size();
    endfunction

    function bit expected_overflow();
      return fail_words.size() > ModelLogSize;
    endfunction

  endclass

endpackage
