package pcs_sram_fault_pkg;

  localparam int unsigned SramMaxWidth = 128;
  localparam int unsigned TileWords = 64;
  localparam int unsigned RowWords = 32;

  typedef bit [SramMaxWidth-1:0] sram_word_t;

  typedef enum int unsigned {
    FaultStuckAt,
    FaultTransition,
    FaultAddrNoCell,
    FaultAddrOtherCell,
    FaultAddrMultiCell,
    FaultCouplingInversion,
    FaultCouplingIdempotent,
    FaultCouplingState,
    FaultRetention,
    FaultRowStuck,
    FaultRowUnwritable
  } sram_fault_kind_e;

  // power of the array as the power controller model sets it
  typedef enum int unsigned {
    SramOn,
    SramRetained,
    SramOff,
    SramLost
  } sram_power_e;

  typedef struct {
    int unsigned addr;
    sram_word_t  mask;
  } sram_flip_t;

  // field use per kind is given in the model's documentation
  typedef struct {
    sram_fault_kind_e kind;
    int unsigned      addr;
    int unsigned      bit_index;
    int unsigned      partner_addr;
    int unsigned      partner_bit;
    bit               trigger;
    bit               value;
    longint unsigned  cycles;
  } sram_fault_t;

  // xorshift64*, identical on every simulator
  function automatic longint unsigned sram_random_next(ref longint unsigned state);
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545f4914f6cdd1d;
  endfunction

  function automatic string sram_describe(sram_fault_t fault);
    return $sformatf(
        "%s addr %0d bit %0d partner %0d bit %0d trigger %0d value %0d cycles %0d",
        fault.kind.name(),
        fault.addr,
        fault.bit_index,
        fault.partner_addr,
        fault.partner_bit,
        fault.trigger,
        fault.value,
        fault.cycles
    );
  endfunction

  // accesses to an array without power, collected for the testbench to report
  string power_errors[$];
  int unsigned power_error_count;

  function automatic void power_error(string text);
    power_error_count++;
    if (power_errors.size() < 64) begin
      power_errors.push_back(text);
    end
  endfunction

  class sram_memory;
    int unsigned      words;
    int unsigned      width;
    pcs_pkg::mem_id_t mem_id;
    sram_word_t       width_mask;
    sram_word_t       cells          [];
    longint unsigned  written_at     [];
    longint unsigned  cycle;
    sram_fault_t      faults         [$ ];
    sram_power_e      power;
    bit               closed;
    sram_flip_t       retention_flips[$ ];
    int unsigned      fold_words;

    function new(int unsigned depth, int unsigned bits, pcs_pkg::mem_id_t identifier);
      words = depth;
      width = bits;
      mem_id = identifier;
      width_mask = '0;
      for (int unsigned index = 0; index < width; index++) begin
        width_mask[index] = 1'b1;
      end
      cells = new[words];
      written_at = new[words];
      cycle = 0;
      power = SramOn;
      closed = 1'b0;
      fold_words = 0;
      for (int unsigned addr = 0; addr < words; addr++) begin
        cells[addr] = random_word_urandom();
        written_at[addr] = 0;
      end
    endfunction

    function sram_word_t random_word_urandom();
      sram_word_t word;
      for (int unsigned index = 0; index < SramMaxWidth / 32; index++) begin
        word[index*32+:32] = $urandom();
      end
      return word & width_mask;
    endfunction

    function void tick();
      cycle++;
    endfunction

    // physical cells

    function bit in_row(sram_fault_t fault, int unsigned addr);
      return addr / RowWords == fault.addr / RowWords;
    endfunction

    function sram_word_t force_stuck(int unsigned addr, sram_word_t word);
      foreach (faults[index]) begin
        if (faults[index].kind == FaultStuckAt && faults[index].addr == addr) begin
          word[faults[index].bit_index] = faults[index].value;
        end else if (faults[index].kind == FaultRowStuck && in_row(faults[index], addr)) begin
          word = faults[index].value ? width_mask : '0;
        end
      end
      return word;
    endfunction

    function bit unwritable(int unsigned addr);
      foreach (faults[index]) begin
        if (faults[index].kind == FaultRowUnwritable && in_row(faults[index], addr)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // retention loss is applied when the cell is next touched, which gives
    // the same result as applying it on time because nothing else changes it
    function void decay(int unsigned addr);
      foreach (faults[index]) begin
        if (faults[index].kind == FaultRetention && faults[index].addr == addr &&
            cycle - written_at[addr] > faults[index].cycles &&
            cells[addr][faults[index].bit_index] == faults[index].value) begin
          cells[addr][faults[index].bit_index] = !faults[index].value;
          cells[addr] = force_stuck(addr, cells[addr]);
        end
      end
    endfunction

    function sram_word_t load(int unsigned addr);
      decay(addr);
      return cells[addr];
    endfunction

    function void disturb(int unsigned addr, int unsigned bit_index, bit value);
      decay(addr);
      cells[addr][bit_index] = value;
      cells[addr] = force_stuck(addr, cells[addr]);
    endfunction

    function void store(int unsigned addr, sram_word_t word);
      sram_word_t old_word;
      sram_word_t new_word;

      decay(addr);
      if (unwritable(addr)) begin
        return;
      end
      old_word = cells[addr];
      new_word = word & width_mask;

      // transition faults
      foreach (faults[index]) begin
        if (faults[index].kind == FaultTransition && faults[index].addr == addr &&
            old_word[faults[index].bit_index] != faults[index].value &&
            new_word[faults[index].bit_index] == faults[index].value) begin
          new_word[faults[index].bit_index] = old_word[faults[index].bit_index];
        end
      end

      cells[addr] = force_stuck(addr, new_word);
      written_at[addr] = cycle;

      // coupling, applied after the write
      foreach (faults[index]) begin
        sram_fault_t fault;
        bit aggressor;
        bit victim;
        fault = faults[index];
        aggressor = cells[fault.addr][fault.bit_index];
        if (fault.addr == addr && aggressor != old_word[fault.bit_index] &&
            aggressor == fault.trigger) begin
          if (fault.kind == FaultCouplingInversion) begin
            victim = load(fault.partner_addr) [fault.partner_bit];
            disturb(fault.partner_addr, fault.partner_bit, !victim);
          end else if (fault.kind == FaultCouplingIdempotent) begin
            disturb(fault.partner_addr, fault.partner_bit, fault.value);
          end
        end
        if (fault.kind == FaultCouplingState && (fault.addr == addr || fault.partner_addr == addr) &&
            load(
                fault.addr
            ) [fault.bit_index] == fault.trigger) begin
          disturb(fault.partner_addr, fault.partner_bit, fault.value);
        end
      end
    endfunction

    // address decoder

    function int decoder_fault(int unsigned addr);
      foreach (faults[index]) begin
        if (faults[index].addr == addr && (faults[index].kind == FaultAddrNoCell ||
            faults[index].kind == FaultAddrOtherCell || faults[index].kind == FaultAddrMultiCell)) begin
          return index;
        end
      end
      return -1;
    endfunction

    function sram_word_t read(int unsigned addr);
      int index;
      if (addr >= words) begin
        return random_word_urandom();
      end
      index = decoder_fault(addr);
      if (index < 0) begin
        return load(addr);
      end
      case (faults[index].kind)
        FaultAddrNoCell: return faults[index].value ? width_mask : '0;
        FaultAddrOtherCell: return load(faults[index].partner_addr);
        default: begin
          if (faults[index].value) begin
            return load(addr) | load(faults[index].partner_addr);
          end
          return load(addr) & load(faults[index].partner_addr);
        end
      endcase
    endfunction

    function void write(int unsigned addr, sram_word_t word);
      int index;
      if (addr >= words) begin
        return;
      end
      index = decoder_fault(addr);
      if (index < 0) begin
        store(addr, word);
        return;
      end
      case (faults[index].kind)
        FaultAddrNoCell: ;
        FaultAddrOtherCell: store(faults[index].partner_addr, word);
        default: begin
          store(addr, word);
          store(faults[index].partner_addr, word);
        end
      endcase
    endfunction

    // power

    function void randomize_cells();
      for (int unsigned addr = 0; addr < words; addr++) begin
        cells[addr] = force_stuck(addr, random_word_urandom());
        written_at[addr] = cycle;
      end
    endfunction

    // contents follow the physical power: a retained array keeps its cells apart from the flips
    // chosen for the retention, and an array that was off or lost its power comes back random
    function void set_power(sram_power_e state);
      if (state == power) begin
        return;
      end
      if (state == SramLost || (state == SramOn && power inside {SramOff, SramLost})) begin
        randomize_cells();
      end else if (state == SramOn && power == SramRetained) begin
        foreach (retention_flips[index]) begin
          flip(retention_flips[index].addr, retention_flips[index].mask);
        end
        retention_flips.delete();
      end
      power = state;
    endfunction

    function void add_retention_flip(int unsigned addr, sram_word_t mask);
      sram_flip_t entry;
      check_addr(addr);
      entry.addr = addr;
      entry.mask = mask & width_mask;
      retention_flips.push_back(entry);
    endfunction

    // an access through the ports is allowed while on and not closed, or after the power was lost
    function bit port_allowed();
      return power == SramLost || (power == SramOn && !closed);
    endfunction

    function void port_check(int unsigned addr, bit write);
      if (!port_allowed()) begin
        power_error($sformatf(
                    "sram %0d: %s of word %0d while %s%s",
                    mem_id,
                    write ? "write" : "read",
                    addr,
                    power.name(),
                    closed && power == SramOn ? " and closed" : ""
                    ));
      end
    endfunction

    // backdoor

    function sram_word_t peek(int unsigned addr);
      check_addr(addr);
      return load(addr);
    endfunction

    function void poke(int unsigned addr, sram_word_t word);
      check_addr(addr);
      cells[addr] = force_stuck(addr, word & width_mask);
      written_at[addr] = cycle;
    endfunction

    function void flip(int unsigned addr, sram_word_t mask);
      check_addr(addr);
      decay(addr);
      cells[addr] = force_stuck(addr, cells[addr] ^ (mask & width_mask));
    endfunction

    function void fill_random(longint unsigned seed);
      longint unsigned state;
      sram_word_t word;
      state = seed ^ 64'h9e3779b97f4a7c15;
      if (state == 0) begin
        state = 1;
      end
      for (int unsigned addr = 0; addr < words; addr++) begin
        for (int unsigned index = 0; index < SramMaxWidth / 64; index++) begin
          word[index*64+:64] = sram_random_next(state);
        end
        poke(addr, word);
      end
    endfunction

    function void check_addr(int unsigned addr);
      if (addr >= words) begin
        $fatal(1, "sram %0d: address %0d beyond %0d words", mem_id, addr, words);
      end
    endfunction

    function bit neighbour_words(int unsigned first, int unsigned second);
      return (first + 1 == second || second + 1 == first) && first / TileWords == second / TileWords;
    endfunction

    // a folded array places word addr + fold_words directly above word addr
    function bit fold_neighbours(int unsigned first, int unsigned second);
      return fold_words != 0 && (first + fold_words == second || second + fold_words == first);
    endfunction

    function bit neighbour_bits(int unsigned first, int unsigned second);
      return first + 1 == second || second + 1 == first;
    endfunction

    function bit valid_fault(sram_fault_t fault);
      if (fault.addr >= words || fault.bit_index >= width) begin
        return 0;
      end
      case (fault.kind)
        FaultAddrOtherCell, FaultAddrMultiCell: begin
          return fault.partner_addr < words && $countones(fault.addr ^ fault.partner_addr) == 1;
        end
        FaultCouplingInversion, FaultCouplingIdempotent, FaultCouplingState: begin
          if (fault.partner_addr == fault.addr) begin
            return fault.partner_bit < width && neighbour_bits(fault.bit_index, fault.partner_bit);
          end
          return fault.partner_addr < words && fault.partner_bit == fault.bit_index &&
              (neighbour_words(
              fault.addr, fault.partner_addr
          ) || fold_neighbours(
              fault.addr, fault.partner_addr
          ));
        end
        FaultRowStuck, FaultRowUnwritable: begin
          return fault.addr % RowWords == 0 && fault.addr + RowWords <= words;
        end
        default: return 1;
      endcase
    endfunction

    function bit add_fault(sram_fault_t fault);
      if (!valid_fault(fault)) begin
        $error("sram %0d: fault breaks the partner rules: %s", mem_id, sram_describe(fault));
        return 0;
      end
      faults.push_back(fault);
      if (fault.kind == FaultStuckAt) begin
        cells[fault.addr] = force_stuck(fault.addr, cells[fault.addr]);
      end
      if (fault.kind == FaultRowStuck) begin
        for (int unsigned addr = fault.addr; addr < fault.addr + RowWords; addr++) begin
          cells[addr] = force_stuck(addr, cells[addr]);
        end
      end
      return 1;
    endfunction

  endclass

  // registry of the memory cells, keyed by memory identifier
  sram_memory registry[pcs_pkg::mem_id_t];

  function automatic void sram_register(sram_memory memory);
    if (registry.exists(memory.mem_id)) begin
      $fatal(1, "sram %0d: identifier used by two memory cells", memory.mem_id);
    end
    registry[memory.mem_id] = memory;
  endfunction

  function automatic sram_memory sram_lookup(pcs_pkg::mem_id_t mem_id);
    if (!registry.exists(mem_id)) begin
      $fatal(1, "sram %0d: no memory cell with this identifier", mem_id);
    end
    return registry[mem_id];
  endfunction

  function automatic bit sram_exists(pcs_pkg::mem_id_t mem_id);
    return registry.exists(mem_id);
  endfunction

  function automatic int unsigned sram_words(pcs_pkg::mem_id_t mem_id);
    sram_memory memory = sram_lookup(mem_id);
    return memory.words;
  endfunction

  function automatic sram_word_t sram_peek(pcs_pkg::mem_id_t mem_id, int unsigned addr);
    sram_memory memory = sram_lookup(mem_id);
    return memory.peek(addr);
  endfunction

  function automatic void sram_poke(pcs_pkg::mem_id_t mem_id, int unsigned addr, sram_word_t word);
    sram_memory memory = sram_lookup(mem_id);
    memory.poke(addr, word);
  endfunction

  function automatic void sram_fill_random(pcs_pkg::mem_id_t mem_id, longint unsigned seed);
    sram_memory memory = sram_lookup(mem_id);
    memory.fill_random(seed);
  endfunction

  function automatic void sram_flip(pcs_pkg::mem_id_t mem_id, int unsigned addr, sram_word_t mask);
    sram_memory memory = sram_lookup(mem_id);
    memory.flip(addr, mask);
  endfunction

  function automatic void sram_clear_faults(pcs_pkg::mem_id_t mem_id);
    sram_memory memory = sram_lookup(mem_id);
    memory.faults.delete();
  endfunction

  function automatic bit sram_add_fault(pcs_pkg::mem_id_t mem_id, sram_fault_t fault);
    sram_memory memory = sram_lookup(mem_id);
    return memory.add_fault(fault);
  endfunction

  function automatic bit sram_valid_fault(pcs_pkg::mem_id_t mem_id, sram_fault_t fault);
    sram_memory memory = sram_lookup(mem_id);
    return memory.valid_fault(fault);
  endfunction

  // words per row of a folded array, 0 for an array without rows
  function automatic void sram_set_fold(pcs_pkg::mem_id_t mem_id, int unsigned row_words);
    sram_memory memory = sram_lookup(mem_id);
    memory.fold_words = row_words;
  endfunction

  // power state, set by the power controller model
  function automatic void sram_set_power(pcs_pkg::mem_id_t mem_id, sram_power_e state);
    sram_memory memory = sram_lookup(mem_id);
    memory.set_power(state);
  endfunction

  function automatic sram_power_e sram_power(pcs_pkg::mem_id_t mem_id);
    sram_memory memory = sram_lookup(mem_id);
    return memory.power;
  endfunction

  function automatic void sram_close(pcs_pkg::mem_id_t mem_id, bit closed);
    sram_memory memory = sram_lookup(mem_id);
    memory.closed = closed;
  endfunction

  function automatic void sram_add_retention_flip(pcs_pkg::mem_id_t mem_id, int unsigned addr,
                                                  sram_word_t mask);
    sram_memory memory = sram_lookup(mem_id);
    memory.add_retention_flip(addr, mask);
  endfunction

  function automatic void sram_clear_retention_flips(pcs_pkg::mem_id_t mem_id);
    sram_memory memory = sram_lookup(mem_id);
    memory.retention_flips.delete();
  endfunction

  function automatic int unsigned sram_pending_flips(pcs_pkg::mem_id_t mem_id);
    sram_memory memory = sram_lookup(mem_id);
    return memory.retention_flips.size();
  endfunction

  // fault records
  function automatic sram_fault_t sram_fault(sram_fault_kind_e kind, int unsigned addr,
                                             int unsigned bit_index);
    sram_fault_t fault;
    fault.kind = kind;
    fault.addr = addr;
    fault.bit_index = bit_index;
    fault.partner_addr = addr;
    fault.partner_bit = bit_index;
    fault.trigger = 1'b0;
    fault.value = 1'b0;
    fault.cycles = 0;
    return fault;
  endfunction

  // a fault on every word of physical row row, addr being the row's first word
  function automatic sram_fault_t sram_row_fault(sram_fault_kind_e kind, int unsigned row,
                                                 bit value);
    sram_fault_t fault;
    fault = sram_fault(kind, row * RowWords, 0);
    fault.value = value;
    return fault;
  endfunction

endpackage
