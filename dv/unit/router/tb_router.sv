module tb_router;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int NumChannels = 2;
  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int NumSources = NumChannels + 1 + NumSpares;
  localparam int SourceReadout = NumChannels;
  localparam int SourceMarch = NumChannels + 1;
  localparam int HotWords = 8;
  localparam int HotRow = 5;
  localparam int SettleCycles = 2;
  localparam int ClearMargin = 8;
  localparam int BootCycles = 6_000;
  localparam int BootHold = 300;
  localparam int TrafficCycles = 20_000;
  localparam int DropCycles = 5_000;
  localparam int ErrorLimit = 50;
  localparam int CycleLimit = 80_000;
  localparam int RepairedWord = 3;
  localparam int SecondWord = 6;
  localparam int TimingRow = 9;
  localparam int TimingBank = NumBanks - 1;
  localparam int UnusedColumn = 20;
  localparam int PowerPhaseCycles = 150;
  localparam int PowerCycles = 12_000;
  // the clear leaves out a readout bank, as for a bank that did not come up, and cannot reach a
  // spare whose power is not on
  localparam int SkippedBank = 1;
  localparam int DarkBank = NumBanks - 1;

  typedef struct {
    int     source;
    int     bank;
    int     addr;
    int     location;
    word_t  expected;
    bit     defined;
    longint due;
    longint issued;
  } read_t;

  // a write selected in one cycle, stored if its bank still takes it in the next
  typedef struct {
    int     bank;
    int     where;
    word_t  data;
    longint issued;
  } write_t;

  // one cycle of a directed sequence: an engine request and a table write
  typedef struct {
    bit         rd;
    bit         wr;
    int         source;
    int         bank;
    int         addr;
    word_t      data;
    bit         table_wr;
    int         table_bank;
    int         table_spare;
    row_entry_t table_entry;
    bit         power_change;
    int         power_bank;
    bit         power_value;
  } shot_t;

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
  pcs_bank_if #(.AddrWidth(PhysAddrWidth)) march_bus[NumSpares] ();
  pcs_inject_if inject_bus ();
  pcs_rowmap_if #(.NumBanks(NumBanks)) rowmap_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  logic init_done;

  // power view, as the power controller drives it: only the on flags matter to the router
  logic [NumBanks-1:0] power_on;
  logic clear_start;
  logic [NumBanks-1:0] clear_skip;

  assign power_bus.want = '0;
  assign power_bus.ret = '0;
  assign power_bus.fault = ~power_on;
  assign power_bus.boot_done = clear_start;
  assign power_bus.boot_dead = clear_skip;
  assign power_bus.gatings = '0;
  assign power_bus.wakes = '0;
  assign power_bus.errors = '0;
  assign power_bus.on = power_on;
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_power_view
    assign power_bus.state[bank] = power_on[bank] ? PowerOn : PowerOff;
  end

  // repair entries, set during the clear
  logic [CamEntries-1:0] cam_valid;
  bank_id_t [CamEntries-1:0] cam_bank;
  bank_addr_t [CamEntries-1:0] cam_word;
  pcs_cam_if cam_bus ();

  assign cam_bus.valid = cam_valid;
  assign cam_bus.bank  = cam_bank;
  assign cam_bus.word  = cam_word;

  pcs_bank_router #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .role         (role_bus),
      .accum        (accum_bus),
      .readout      (readout_bus),
      .march        (march_bus),
      .inject       (inject_bus),
      .power        (power_bus),
      .clear_start_i(clear_start),
      .clear_skip_i (clear_skip),
      .init_done_o  (init_done),
      .cam          (cam_bus),
      .rowmap       (rowmap_bus)
  );

  // role table driven by the testbench
  bank_role_e [NumBanks-1:0] view_role;
  channel_id_t [NumBanks-1:0] view_owner;
  logic [NumBanks-1:0] view_draining;
  logic [NumBanks-1:0] view_queued;
  logic [NumBanks-1:0] view_under_test;
  logic [NumBanks-1:0] view_engine;

  assign role_bus.role = view_role;
  assign role_bus.owner = view_owner;
  assign role_bus.draining = view_draining;
  assign role_bus.queued = view_queued;
  assign role_bus.under_test = view_under_test;
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_engine_view
    assign role_bus.test_engine[bank] = view_engine[bank];
  end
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
  assign role_bus.bin_map = '0;
  assign role_bus.accum_valid = '0;
  assign role_bus.accum_bank = '0;
  assign role_bus.slot_seq = '0;
  assign role_bus.overruns = '0;
  assign role_bus.power_suspect = '0;
  assign role_bus.waking = '0;
  assign role_bus.chosen_valid = 1'b0;
  assign role_bus.chosen_bank = '0;
  assign role_bus.pace_cycles = '0;
  assign role_bus.slot_measured = 1'b0;
  assign role_bus.slot_cycles = '0;
  assign role_bus.wake_fails = '0;

  // boot side of the row map, as the boot controller drives it
  logic view_active;
  logic [NumSpares-1:0] view_boot_valid;
  bank_id_t [NumSpares-1:0] view_boot_bank;
  logic table_wr_en;
  bank_id_t table_wr_bank;
  logic table_wr_spare;
  row_entry_t table_wr_entry;

  assign rowmap_bus.active = view_active;
  assign rowmap_bus.test_valid = view_boot_valid;
  assign rowmap_bus.test_bank = view_boot_bank;
  assign rowmap_bus.wr_en = table_wr_en;
  assign rowmap_bus.wr_bank = table_wr_bank;
  assign rowmap_bus.wr_spare = table_wr_spare;
  assign rowmap_bus.wr_entry = table_wr_entry;

  // engine requests, from testbench flops; the march engines carry physical addresses
  logic [NumSources-1:0] rd_en;
  bank_id_t [NumSources-1:0] rd_bank;
  phys_addr_t [NumSources-1:0] rd_addr;
  logic [NumSources-1:0] wr_en;
  bank_id_t [NumSources-1:0] wr_bank;
  phys_addr_t [NumSources-1:0] wr_addr;
  word_t [NumSources-1:0] wr_data;
  logic [NumSources-1:0] rd_valid;
  word_t [NumSources-1:0] rd_data;
  logic [NumSources-1:0] rd_legal;
  logic [NumSources-1:0] wr_legal;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_accum
    assign accum_bus[channel].rd_en = rd_en[channel];
    assign accum_bus[channel].rd_bank = rd_bank[channel];
    assign accum_bus[channel].rd_addr = bank_addr_t'(rd_addr[channel]);
    assign accum_bus[channel].wr_en = wr_en[channel];
    assign accum_bus[channel].wr_bank = wr_bank[channel];
    assign accum_bus[channel].wr_addr = bank_addr_t'(wr_addr[channel]);
    assign accum_bus[channel].wr_data = wr_data[channel];
    assign rd_valid[channel] = accum_bus[channel].rd_valid;
    assign rd_data[channel] = accum_bus[channel].rd_data;
  end

  assign readout_bus.rd_en = rd_en[SourceReadout];
  assign readout_bus.rd_bank = rd_bank[SourceReadout];
  assign readout_bus.rd_addr = bank_addr_t'(rd_addr[SourceReadout]);
  assign readout_bus.wr_en = wr_en[SourceReadout];
  assign readout_bus.wr_bank = wr_bank[SourceReadout];
  assign readout_bus.wr_addr = bank_addr_t'(wr_addr[SourceReadout]);
  assign readout_bus.wr_data = wr_data[SourceReadout];
  assign rd_valid[SourceReadout] = readout_bus.rd_valid;
  assign rd_data[SourceReadout] = readout_bus.rd_data;

  for (genvar engine = 0; engine < NumSpares; engine++) begin : g_march
    assign march_bus[engine].rd_en = rd_en[SourceMarch+engine];
    assign march_bus[engine].rd_bank = rd_bank[SourceMarch+engine];
    assign march_bus[engine].rd_addr = rd_addr[SourceMarch+engine];
    assign march_bus[engine].wr_en = wr_en[SourceMarch+engine];
    assign march_bus[engine].wr_bank = wr_bank[SourceMarch+engine];
    assign march_bus[engine].wr_addr = wr_addr[SourceMarch+engine];
    assign march_bus[engine].wr_data = wr_data[SourceMarch+engine];
    assign rd_valid[SourceMarch+engine] = march_bus[engine].rd_valid;
    assign rd_data[SourceMarch+engine] = march_bus[engine].rd_data;
  end

  // injection controls, as the register block drives them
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

  // reference: physical words of every bank, repair entries and the row table
  word_t ref_mem[NumBanks][PhysWords];
  word_t cam_ref[CamEntries];
  row_entry_t ref_table[NumBanks][SpareRows];
  read_t reads[$];
  longint owned_since[NumBanks];
  int unsigned served_reads;
  int unsigned served_writes;
  int unsigned repaired_reads;
  int unsigned repaired_writes;
  int unsigned mapped_accesses;
  int unsigned spare_accesses;
  int unsigned replaced_accesses;
  int unsigned cam_over_mapped;
  int unsigned boot_accesses;
  int unsigned dropped;
  int unsigned lag_accesses;
  int unsigned both_under_test;
  int unsigned cross_requests;
  int unsigned march_served[NumSpares];
  int unsigned wr_fired_count;
  int unsigned rd_fired_count;
  int unsigned returned[NumSources];
  word_t last_returned[NumSources];
  bit drop_phase;
  bit clear_phase;
  bit boot_phase;
  bit traffic;
  bit expect_wr_inject;
  bit expect_rd_inject;
  longint init_cycles;

  // power: requests to a bank that is neither on nor in service, dropped at the select or at the
  // bank in the next cycle, and accesses served to a bank in service whose power is not on
  write_t writes[$];
  int unsigned power_drops;
  int unsigned late_drops;
  int unsigned late_read_drops;
  int unsigned service_dark_accesses;
  bit power_random;
  logic [NumBanks-1:0] power_set;
  longint clear_start_cycle;
  word_t clear_snapshot[2][PhysWords];

  // the access rule of the specification: a bank may be reached while it is on, or while it is
  // in service (accumulate or readout)
  function automatic bit reachable(int bank);
    return power_on[bank] || view_role[bank] == RoleAccum || view_role[bank] == RoleReadout;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_router: %0d errors", errors);
      $fatal(1, "tb_router failed");
    end
  endfunction

  function automatic word_t random_word();
    return word_t'({$urandom(), $urandom()});
  endfunction

  function automatic row_entry_t entry_of(bit bad, bit valid, row_source_e source, int row);
    row_entry_t entry;
    entry.bad = bad;
    entry.valid = valid;
    entry.source = source;
    entry.row = row_t'(row);
    return entry;
  endfunction

  // entry that repairs a word, or -1
  function automatic int repair_entry(int bank, int addr);
    if (addr >= BankWords) return -1;
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (cam_valid[entry] && int'(cam_bank[entry]) == bank && int'(cam_word[entry]) == addr) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // where an engine address lands: a repair entry (negative, -1 - entry) before the row table,
  // the spare row of a good entry holding its row, for test row 32+s the row that a good entry s
  // holds, or the physical word of the same number
  function automatic int location(int bank, int addr);
    int entry;
    entry = repair_entry(bank, addr);
    if (entry >= 0) return -1 - entry;
    if (addr >= BankWords) begin
      int spare;
      spare = addr / pcs_pkg::RowWords - LogicalRows;
      if (ref_table[bank][spare].valid && !ref_table[bank][spare].bad) begin
        return int'(ref_table[bank][spare].row) * pcs_pkg::RowWords + addr % pcs_pkg::RowWords;
      end
      return addr;
    end
    for (int spare = 0; spare < SpareRows; spare++) begin
      if (ref_table[bank][spare].valid && !ref_table[bank][spare].bad
          && int'(ref_table[bank][spare].row) == addr / pcs_pkg::RowWords) begin
        return (LogicalRows + spare) * pcs_pkg::RowWords + addr % pcs_pkg::RowWords;
      end
    end
    return addr;
  endfunction

  function automatic word_t ref_word(int bank, int where);
    if (where < 0) return cam_ref[-1-where];
    return ref_mem[bank][where];
  endfunction

  function automatic void ref_store(int bank, int where, word_t data);
    if (where < 0) cam_ref[-1-where] = data;
    else ref_mem[bank][where] = data;
  endfunction

  // the stored word, from the cell or from the entry that replaces it
  function automatic word_t stored_at(int bank, int where);
    if (where < 0) return u_dut.u_cam.data_q[-1-where];
    return word_t'(sram_peek(mem_id_t'(bank), 32'(where)));
  endfunction

  function automatic word_t stored_word(int bank, int addr);
    return stored_at(bank, location(bank, addr));
  endfunction

  // every physical word of a bank and every repair entry of it against the reference
  function automatic void check_image(int bank, string when);
    int mismatches;
    mismatches = 0;
    for (int addr = 0; addr < PhysWords; addr++) begin
      word_t cell_word;
      cell_word = word_t'(sram_peek(mem_id_t'(bank), 32'(addr)));
      if (cell_word !== ref_mem[bank][addr]) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "%s: bank %0d physical word %0d holds %h, expected %h",
               when,
               bank,
               addr,
               cell_word,
               ref_mem[bank][addr]
               ));
        end
        mismatches++;
      end
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (cam_valid[entry] && int'(cam_bank[entry]) == bank
          && u_dut.u_cam.data_q[entry] !== cam_ref[entry]) begin
        fail($sformatf(
             "%s: repair entry %0d holds %h, expected %h",
             when,
             entry,
             u_dut.u_cam.data_q[entry],
             cam_ref[entry]
             ));
      end
    end
  endfunction

  // role table and boot connections of the next cycle
  bank_role_e [NumBanks-1:0] next_role;
  channel_id_t [NumBanks-1:0] next_owner;
  logic [NumBanks-1:0] next_draining;
  logic [NumBanks-1:0] next_queued;
  logic [NumBanks-1:0] next_under_test;
  logic [NumBanks-1:0] next_engine;
  logic next_active;
  logic [NumSpares-1:0] next_boot_valid;
  bank_id_t [NumSpares-1:0] next_boot_bank;
  bit set_active;
  bit set_boot_valid[NumSpares];
  int set_boot_bank[NumSpares];
  bit manual;
  shot_t shots[$];
  shot_t table_writes[$];
  bit init_seen;
  bit hold;
  longint init_start;

  // architecture table on the table of the next cycle: the readout engine takes a readout bank
  // only while it has a job for it, and during boot each march engine reaches its boot bank alone
  function automatic int table_owner(int bank);
    if (next_active) begin
      for (int engine = 0; engine < NumSpares; engine++) begin
        if (next_boot_valid[engine] && int'(next_boot_bank[engine]) == bank) begin
          return SourceMarch + engine;
        end
      end
      return -1;
    end
    case (next_role[bank])
      RoleAccum: return int'(next_owner[bank]);
      RoleReadout: begin
        if (next_draining[bank]) return int'(next_owner[bank]);
        return next_queued[bank] ? SourceReadout : -1;
      end
      RoleTesting: return next_under_test[bank] ? SourceMarch + int'(next_engine[bank]) : -1;
      default: return -1;
    endcase
  endfunction

  // the readout and march engines start on a bank the cycle after the table gave it to them,
  // the accumulate engine in the first cycle, as after a boundary
  function automatic bit may_access(int source, int bank, longint cycle);
    if (hold) return 1'b0;
    if (table_owner(bank) != source) return 1'b0;
    if (source >= SourceReadout && owned_since[bank] >= cycle) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_bank(int source, bit legal, longint cycle);
    int choices[$];
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (legal && may_access(source, bank, cycle)) choices.push_back(bank);
      // no bank is reached during the clear; after it the registered owner select lags the
      // table by one cycle, except that a bank in testing, the march engines and the boot
      // connections are checked on the live table
      if (!legal && clear_phase) begin
        choices.push_back(bank);
      end else if (!legal && table_owner(
              bank
          ) != source && (owned_since[bank] < cycle - 2 || next_role[bank] == RoleTesting ||
                          source >= SourceMarch || next_active) &&
              !(!next_active && next_role[bank] == RoleReadout && int'(next_owner[bank]) ==
                source && !next_queued[bank] && !next_draining[bank])) begin
        choices.push_back(bank);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  // hot words in an unmapped and a mapped row, the test rows for the march engines
  function automatic int pick_addr(int source);
    int row;
    if (source >= SourceMarch && $urandom_range(7, 0) == 0) begin
      if ($urandom_range(3, 0) == 0) return $urandom_range(PhysWords - 1, BankWords);
      return BankWords + $urandom_range(
          SpareRows - 1, 0
      ) * pcs_pkg::RowWords + $urandom_range(
          HotWords - 1, 0
      );
    end
    if ($urandom_range(3, 0) == 0) return $urandom_range(BankWords - 1, 0);
    row = ($urandom_range(1, 0) == 0) ? 0 : HotRow;
    return row * pcs_pkg::RowWords + $urandom_range(HotWords - 1, 0);
  endfunction

  // boundaries, drains, readout done, exchanges and test passes, as the bank map makes them
  function automatic void change_roles(longint cycle);
    bit touched[NumBanks];
    for (int bank = 0; bank < NumBanks; bank++) touched[bank] = 0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      int accum;
      int readout;
      accum   = -1;
      readout = -1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (int'(view_owner[bank]) == channel && view_role[bank] == RoleAccum) accum = bank;
        if (int'(view_owner[bank]) == channel && view_role[bank] == RoleReadout) readout = bank;
      end
      if (accum < 0 || readout < 0) continue;
      if (!view_queued[readout] && $urandom_range(99, 0) == 0) begin
        next_role[accum] = RoleReadout;
        next_draining[accum] = 1'b1;
        next_queued[accum] = 1'b1;
        next_role[readout] = RoleAccum;
        touched[accum] = 1;
        touched[readout] = 1;
      end else if (view_draining[readout] && $urandom_range(7, 0) == 0) begin
        next_draining[readout] = 1'b0;
        touched[readout] = 1;
      end else if (view_queued[readout] && !view_draining[readout]
                   && owned_since[readout] < cycle - 20 && $urandom_range(
              19, 0
          ) == 0) begin
        next_queued[readout] = 1'b0;
        touched[readout] = 1;
      end
    end
    // tests: a waiting bank starts on a free engine, a bank under test passes
    for (int engine = 0; engine < NumSpares; engine++) begin
      bit busy;
      busy = 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (view_role[bank] == RoleTesting && view_under_test[bank]
            && int'(view_engine[bank]) == engine) begin
          busy = 1;
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (!busy && view_role[bank] == RoleTesting && !view_under_test[bank] && !touched[bank]
            && $urandom_range(
                9, 0
            ) == 0) begin
          next_under_test[bank] = 1'b1;
          next_engine[bank] = 1'(engine);
          touched[bank] = 1;
          busy = 1;
        end
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (view_role[bank] == RoleTesting && view_under_test[bank] && !touched[bank]
          && owned_since[bank] < cycle - 40 && $urandom_range(
              49, 0
          ) == 0) begin
        next_role[bank] = RoleReady;
        next_under_test[bank] = 1'b0;
        next_engine[bank] = 1'b0;
        touched[bank] = 1;
      end
    end
    for (int spare = 0; spare < NumBanks; spare++) begin
      if (view_role[spare] == RoleReady && !touched[spare] && $urandom_range(29, 0) == 0) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (view_role[bank] == RoleReadout && !view_queued[bank] && !touched[bank]
              && !touched[spare]) begin
            next_role[spare] = RoleReadout;
            next_owner[spare] = view_owner[bank];
            next_draining[spare] = 1'b0;
            next_queued[spare] = 1'b0;
            next_role[bank] = RoleTesting;
            touched[bank] = 1;
            touched[spare] = 1;
          end
        end
      end
    end
  endfunction

  // the role table, the boot side and the engine requests of the next cycle, driven like flops
  always @(posedge clk) begin
    longint upcoming;
    logic [NumSources-1:0] next_rd_en;
    logic [NumSources-1:0] next_wr_en;
    logic [NumSources-1:0] next_rd_legal;
    logic [NumSources-1:0] next_wr_legal;
    bank_id_t [NumSources-1:0] next_rd_bank;
    bank_id_t [NumSources-1:0] next_wr_bank;
    phys_addr_t [NumSources-1:0] next_rd_addr;
    phys_addr_t [NumSources-1:0] next_wr_addr;
    word_t [NumSources-1:0] next_wr_data;
    logic [NumBanks-1:0] next_power;
    upcoming = now + 1;
    now <= upcoming;
    next_role = view_role;
    next_owner = view_owner;
    next_draining = view_draining;
    next_queued = view_queued;
    next_under_test = view_under_test;
    next_engine = view_engine;
    next_active = set_active;
    for (int engine = 0; engine < NumSpares; engine++) begin
      next_boot_valid[engine] = set_boot_valid[engine];
      next_boot_bank[engine]  = bank_id_t'(set_boot_bank[engine]);
    end
    if (rst_n && traffic && init_seen && !hold && !next_active) change_roles(upcoming);
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (next_role[bank] != view_role[bank] || next_draining[bank] != view_draining[bank]
          || next_queued[bank] != view_queued[bank] || next_owner[bank] != view_owner[bank]
          || next_under_test[bank] != view_under_test[bank]
          || next_engine[bank] != view_engine[bank] || next_active != view_active) begin
        owned_since[bank] = upcoming;
      end
    end
    for (int engine = 0; engine < NumSpares; engine++) begin
      if (next_boot_valid[engine] != view_boot_valid[engine]
          || next_boot_bank[engine] != view_boot_bank[engine]) begin
        owned_since[int'(view_boot_bank[engine])] = upcoming;
        owned_since[int'(next_boot_bank[engine])] = upcoming;
      end
    end
    view_role <= next_role;
    view_owner <= next_owner;
    view_draining <= next_draining;
    view_queued <= next_queued;
    view_under_test <= next_under_test;
    view_engine <= next_engine;
    view_active <= next_active;
    view_boot_valid <= next_boot_valid;
    view_boot_bank <= next_boot_bank;

    next_rd_en = '0;
    next_wr_en = '0;
    next_rd_legal = '0;
    next_wr_legal = '0;
    next_rd_bank = rd_bank;
    next_wr_bank = wr_bank;
    next_rd_addr = rd_addr;
    next_wr_addr = wr_addr;
    next_wr_data = wr_data;
    for (int source = 0; source < NumSources; source++) begin
      int bank;
      bit legal;
      if (rst_n && traffic) begin
        if ($urandom_range(9, 0) < 6) begin
          legal = !clear_phase && !((drop_phase || boot_phase) && $urandom_range(3, 0) == 0);
          bank  = pick_bank(source, legal, upcoming);
          if (bank >= 0) begin
            next_rd_en[source] = 1'b1;
            next_rd_bank[source] = bank_id_t'(bank);
            next_rd_addr[source] = phys_addr_t'(pick_addr(source));
            next_rd_legal[source] = legal;
          end
        end
        if ($urandom_range(9, 0) < 6) begin
          legal = !clear_phase && !((drop_phase || boot_phase) && $urandom_range(3, 0) == 0);
          bank  = pick_bank(source, legal, upcoming);
          if (bank >= 0) begin
            next_wr_en[source] = 1'b1;
            next_wr_bank[source] = bank_id_t'(bank);
            next_wr_addr[source] = phys_addr_t'(pick_addr(source));
            next_wr_data[source] = random_word();
            next_wr_legal[source] = legal;
          end
        end
      end
    end
    if (manual) begin
      next_rd_en = '0;
      next_wr_en = '0;
      next_rd_legal = '0;
      next_wr_legal = '0;
      if (shots.size() != 0) begin
        shot_t shot;
        shot = shots.pop_front();
        if (shot.rd) begin
          next_rd_en[shot.source] = 1'b1;
          next_rd_legal[shot.source] = 1'b1;
          next_rd_bank[shot.source] = bank_id_t'(shot.bank);
          next_rd_addr[shot.source] = phys_addr_t'(shot.addr);
        end
        if (shot.wr) begin
          next_wr_en[shot.source] = 1'b1;
          next_wr_legal[shot.source] = 1'b1;
          next_wr_bank[shot.source] = bank_id_t'(shot.bank);
          next_wr_addr[shot.source] = phys_addr_t'(shot.addr);
          next_wr_data[shot.source] = shot.data;
        end
        if (shot.table_wr) table_writes.push_front(shot);
        if (shot.power_change) power_set[shot.power_bank] = shot.power_value;
      end
    end
    rd_en <= next_rd_en;
    wr_en <= next_wr_en;
    rd_legal <= next_rd_legal;
    wr_legal <= next_wr_legal;
    rd_bank <= next_rd_bank;
    wr_bank <= next_wr_bank;
    rd_addr <= next_rd_addr;
    wr_addr <= next_wr_addr;
    wr_data <= next_wr_data;

    // power: a random walk of every bank's on flag, or the value set
    if (power_random) begin
      next_power = power_on;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if ($urandom_range(31, 0) == 0) next_power[bank] = !next_power[bank];
      end
    end else begin
      next_power = power_set;
    end
    power_on <= next_power;

    // table writes, one per cycle
    table_wr_en <= 1'b0;
    if (rst_n && table_writes.size() != 0) begin
      shot_t write;
      write = table_writes.pop_front();
      table_wr_en <= 1'b1;
      table_wr_bank <= bank_id_t'(write.table_bank);
      table_wr_spare <= 1'(write.table_spare);
      table_wr_entry <= write.table_entry;
    end
  end

  // reference model: a read sees every write issued before it
  function automatic void check_cycle();
    // the clear has written zero to every physical word of every bank
    if (clear_start && clear_start_cycle < 0) begin
      clear_start_cycle = now;
      init_start = now + 1;
      for (int addr = 0; addr < PhysWords; addr++) begin
        clear_snapshot[0][addr] = word_t'(sram_peek(mem_id_t'(SkippedBank), 32'(addr)));
        clear_snapshot[1][addr] = word_t'(sram_peek(mem_id_t'(DarkBank), 32'(addr)));
      end
    end
    if (init_done && !init_seen) begin
      init_seen   = 1;
      init_cycles = now - init_start;
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int addr = 0; addr < PhysWords; addr++) begin
          if (bank == SkippedBank) ref_mem[bank][addr] = clear_snapshot[0][addr];
          else if (bank == DarkBank) ref_mem[bank][addr] = clear_snapshot[1][addr];
          else ref_mem[bank][addr] = '0;
        end
      end
    end

    // requests selected in the previous cycle reach their bank now, unless it went dark
    while (writes.size() != 0 && writes[0].issued < now) begin
      write_t write;
      write = writes.pop_front();
      if (!reachable(write.bank)) begin
        late_drops++;
      end else begin
        if (!power_on[write.bank]) service_dark_accesses++;
        ref_store(write.bank, write.where, write.data);
      end
    end
    for (int index = reads.size() - 1; index >= 0; index--) begin
      if (reads[index].issued == now - 1) begin
        if (!reachable(reads[index].bank)) begin
          late_drops++;
          late_read_drops++;
          reads.delete(index);
        end else if (!power_on[reads[index].bank]) begin
          service_dark_accesses++;
        end
      end
    end

    // read data due now
    for (int source = 0; source < NumSources; source++) begin
      int found;
      found = -1;
      foreach (reads[index]) begin
        if (found < 0 && reads[index].source == source && reads[index].due == now) found = index;
      end
      if (found >= 0) begin
        read_t read;
        read = reads[found];
        reads.delete(found);
        if (!rd_valid[source]) begin
          fail($sformatf(
               "source %0d read of bank %0d word %0d not returned", source, read.bank, read.addr));
        end else begin
          returned[source]++;
          last_returned[source] = rd_data[source];
          if (read.defined && rd_data[source] !== read.expected) begin
            fail($sformatf(
                 "source %0d bank %0d word %0d (at %0d) read %h, expected %h",
                 source,
                 read.bank,
                 read.addr,
                 read.location,
                 rd_data[source],
                 read.expected
                 ));
          end
        end
      end else if (rd_valid[source]) begin
        fail($sformatf("source %0d read data without a read", source));
      end
    end

    // requests of this cycle, with the row table as it stood before this cycle's table write
    for (int source = 0; source < NumSources; source++) begin
      if (source < NumChannels && (rd_en[source] && rd_legal[source]
          && owned_since[int'(rd_bank[source])] == now || wr_en[source] && wr_legal[source]
          && owned_since[int'(wr_bank[source])] == now)) begin
        lag_accesses++;
      end
      if (rd_en[source] && rd_legal[source] && !reachable(int'(rd_bank[source]))) begin
        power_drops++;
      end else if (rd_en[source] && rd_legal[source]) begin
        read_t read;
        int bank;
        bank = int'(rd_bank[source]);
        read.source = source;
        read.bank = bank;
        read.addr = int'(rd_addr[source]);
        read.location = location(bank, read.addr);
        read.expected = ref_word(bank, read.location);
        read.defined = 1;
        read.due = now + BankReadLatency;
        read.issued = now;
        for (int other = 0; other < NumSources; other++) begin
          if (wr_en[other] && wr_legal[other] && wr_bank[other] == rd_bank[source] && location(
                  bank, int'(wr_addr[other])
              ) == read.location) begin
            read.defined = 0;
          end
        end
        if (expect_rd_inject && bank == int'(inject_bank) && read.addr == int'(inject_addr)) begin
          read.expected ^= inject_mask;
          expect_rd_inject = 0;
        end
        reads.push_back(read);
        served_reads++;
        count_access(bank, read.addr, read.location);
        if (read.location < 0) repaired_reads++;
      end else if (rd_en[source]) begin
        dropped++;
      end
      if (wr_en[source] && wr_legal[source] && !reachable(int'(wr_bank[source]))) begin
        power_drops++;
      end else if (wr_en[source] && wr_legal[source]) begin
        write_t write;
        write.bank   = int'(wr_bank[source]);
        write.where  = location(write.bank, int'(wr_addr[source]));
        write.data   = wr_data[source];
        write.issued = now;
        if (expect_wr_inject && wr_bank[source] == inject_bank
            && int'(wr_addr[source]) == int'(inject_addr)) begin
          write.data ^= inject_mask;
          expect_wr_inject = 0;
        end
        writes.push_back(write);
        served_writes++;
        count_access(write.bank, int'(wr_addr[source]), write.where);
        if (write.where < 0) repaired_writes++;
      end else if (wr_en[source]) begin
        dropped++;
      end
    end
    begin
      int holding;
      holding = 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (view_role[bank] == RoleTesting && view_under_test[bank]) holding++;
      end
      if (holding == NumSpares && !view_active) both_under_test++;
    end
    for (int engine = 0; engine < NumSpares; engine++) begin
      int source;
      source = SourceMarch + engine;
      if (rd_en[source] && rd_legal[source]) march_served[engine]++;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (!view_active && view_role[bank] == RoleTesting && view_under_test[bank]
            && int'(view_engine[bank]) != engine
            && (rd_en[source] && !rd_legal[source] && int'(rd_bank[source]) == bank
                || wr_en[source] && !wr_legal[source] && int'(wr_bank[source]) == bank)) begin
          cross_requests++;
        end
      end
    end
    if (inject_bus.bank_wr_fired) wr_fired_count++;
    if (inject_bus.bank_rd_fired) rd_fired_count++;

    // the table as exported, then the table write of this cycle, which the next cycle sees
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < SpareRows; spare++) begin
        if (rowmap_bus.entry[bank][spare] !== ref_table[bank][spare]) begin
          fail($sformatf(
               "row table bank %0d entry %0d exported as %h, expected %h",
               bank,
               spare,
               rowmap_bus.entry[bank][spare],
               ref_table[bank][spare]
               ));
        end
      end
    end
    if (table_wr_en) begin
      ref_table[int'(table_wr_bank)][int'(table_wr_spare)] = table_wr_entry;
    end
  endfunction

  function automatic void count_access(int bank, int addr, int where);
    if (view_active) boot_accesses++;
    if (addr >= BankWords) begin
      spare_accesses++;
      if (where < BankWords) replaced_accesses++;
    end else if (where >= BankWords) mapped_accesses++;
    if (where < 0 && location_without_repair(bank, addr) >= BankWords) cam_over_mapped++;
  endfunction

  function automatic int location_without_repair(int bank, int addr);
    for (int spare = 0; spare < SpareRows; spare++) begin
      if (ref_table[bank][spare].valid && !ref_table[bank][spare].bad
          && int'(ref_table[bank][spare].row) == addr / pcs_pkg::RowWords) begin
        return (LogicalRows + spare) * pcs_pkg::RowWords + addr % pcs_pkg::RowWords;
      end
    end
    return addr;
  endfunction

  always @(negedge clk) begin
    if (rst_n) check_cycle();
  end

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic quiet();
    traffic = 0;
    wait_cycles(BankReadLatency + 2);
  endtask

  // directed requests, one per cycle in the order given, with the random traffic stopped
  task automatic run_shots();
    while (shots.size() != 0 || table_writes.size() != 0) @(posedge clk);
    wait_cycles(BankReadLatency + 3);
  endtask

  function automatic shot_t no_shot();
    shot_t shot;
    shot.rd = 0;
    shot.wr = 0;
    shot.source = 0;
    shot.bank = 0;
    shot.addr = 0;
    shot.data = '0;
    shot.table_wr = 0;
    shot.table_bank = 0;
    shot.table_spare = 0;
    shot.table_entry = '0;
    shot.power_change = 0;
    shot.power_bank = 0;
    shot.power_value = 0;
    return shot;
  endfunction

  task automatic issue_write(int source, int bank, int addr, word_t data);
    shot_t shot;
    shot = no_shot();
    shot.wr = 1;
    shot.source = source;
    shot.bank = bank;
    shot.addr = addr;
    shot.data = data;
    shots.push_back(shot);
    run_shots();
  endtask

  // a read through the router, and the word it returned
  task automatic read_word(int source, int bank, int addr, output word_t data);
    shot_t shot;
    int unsigned count_before;
    count_before = returned[source];
    shot = no_shot();
    shot.rd = 1;
    shot.source = source;
    shot.bank = bank;
    shot.addr = addr;
    shots.push_back(shot);
    run_shots();
    if (returned[source] != count_before + 1) begin
      fail($sformatf("source %0d read of bank %0d word %0d not returned once", source, bank, addr));
    end
    data = last_returned[source];
  endtask

  task automatic issue_read(int source, int bank, int addr);
    word_t data;
    read_word(source, bank, addr, data);
  endtask

  // a cell of a physical word, against a value computed here
  task automatic expect_cell(int bank, int addr, word_t expected, string what);
    word_t cell_word;
    cell_word = word_t'(sram_peek(mem_id_t'(bank), 32'(addr)));
    if (cell_word !== expected) begin
      fail($sformatf(
           "%s: bank %0d physical word %0d holds %h, expected %h",
           what,
           bank,
           addr,
           cell_word,
           expected
           ));
    end
  endtask

  task automatic connect(int engine, bit valid, int bank);
    set_boot_valid[engine] = valid;
    set_boot_bank[engine]  = bank;
    wait_cycles(3);
  endtask

  // write and read injection on one word of an accumulate bank
  task automatic injection_test(bit repaired);
    int bank;
    int source;
    int addr;
    word_t data;
    word_t stored;
    int unsigned fired_before;

    quiet();
    manual = 1;
    bank   = -1;
    for (int index = 0; index < NumBanks; index++) begin
      if (view_role[index] == RoleAccum) bank = index;
    end
    source = int'(view_owner[bank]);
    addr   = repaired ? RepairedWord : $urandom_range(BankWords - 1, HotWords);
    if ((repair_entry(bank, addr) >= 0) != repaired)
      fail($sformatf("word %0d of bank %0d", addr, bank));
    inject_bank <= bank_id_t'(bank);
    inject_addr <= bank_addr_t'(addr);
    inject_mask <= word_t'(1) << $urandom_range(WordWidth - 1, 0);

    // the arm stays high too long, the injection still fires once
    fired_before = wr_fired_count;
    wr_arm <= 1'b1;
    expect_wr_inject = 1;
    wait_cycles(3);
    data = random_word();
    issue_write(source, bank, addr, data);
    wait_cycles(6);
    issue_write(source, bank, addr, data);
    wait_cycles(2);
    wr_arm <= 1'b0;
    wait_cycles(2);
    stored = stored_word(bank, addr);
    if (stored !== data) fail($sformatf("second write stored %h, expected %h", stored, data));
    if (wr_fired_count != fired_before + 1) begin
      fail($sformatf("write injection fired %0d times", wr_fired_count - fired_before));
    end
    if (expect_wr_inject) fail("write injection not applied");

    // an injected write, seen in the cell and read back through the router
    wr_arm <= 1'b1;
    expect_wr_inject = 1;
    wait_cycles(3);
    data = random_word();
    issue_write(source, bank, addr, data);
    wait_cycles(3);
    wr_arm <= 1'b0;
    stored = stored_word(bank, addr);
    if (stored !== (data ^ inject_mask)) begin
      fail($sformatf("injected write stored %h, expected %h", stored, data ^ inject_mask));
    end
    issue_read(source, bank, addr);
    wait_cycles(4);

    // read injection: delivered flipped once, the memory untouched
    fired_before = rd_fired_count;
    rd_arm <= 1'b1;
    expect_rd_inject = 1;
    wait_cycles(3);
    issue_read(source, bank, addr);
    wait_cycles(6);
    issue_read(source, bank, addr);
    wait_cycles(4);
    rd_arm <= 1'b0;
    if (rd_fired_count != fired_before + 1) begin
      fail($sformatf("read injection fired %0d times", rd_fired_count - fired_before));
    end
    if (expect_rd_inject) fail("read injection not applied");
    if (stored_word(bank, addr) !== (data ^ inject_mask)) begin
      fail("read injection changed the memory");
    end
    check_image(bank, "injection");
    manual = 0;
  endtask

  // march engine 0 on bank 0 at boot, both spares in use: test row 32 reaches row 0 and test row
  // 33 the hot row, past the repair entry and the injection of the word with the same low
  // address bits, and the spare rows are reached through the rows they hold alone
  task automatic spare_row_test();
    int source;
    int column;
    int entry;
    word_t direct;
    word_t logical;
    word_t data;
    word_t spare_word;
    int unsigned fired_before;

    source = SourceMarch;
    connect(0, 1, 0);
    entry = repair_entry(0, RepairedWord);
    if (entry < 0 || ref_table[0][0] != entry_of(0, 1, RowSourceFuse, 0)) begin
      fail("bank 0 set up without the repair entry or row 0 in spare 0");
    end
    if (ref_table[0][1] != entry_of(0, 1, RowSourceSoft, HotRow)) begin
      fail("bank 0 set up without the hot row in spare 1");
    end
    spare_word = word_t'(sram_peek(mem_id_t'(0), 32'(BankWords + RepairedWord)));

    // test row 32, column of the repaired word, with the injection armed on that word
    inject_bank <= '0;
    inject_addr <= bank_addr_t'(RepairedWord);
    inject_mask <= word_t'(1) << $urandom_range(WordWidth - 1, 0);
    fired_before = wr_fired_count;
    wr_arm <= 1'b1;
    expect_wr_inject = 1;
    wait_cycles(3);
    direct = random_word();
    issue_write(source, 0, BankWords + RepairedWord, direct);
    expect_cell(0, RepairedWord, direct, "test row 32 write to row 0");
    expect_cell(0, BankWords + RepairedWord, spare_word, "spare row 32 after a test row 32 write");
    if (u_dut.u_cam.data_q[entry] !== cam_ref[entry]) fail("test row write reached the repair entry");
    if (wr_fired_count != fired_before) fail("test row write matched the injection");

    // the logical word takes the injection and stays in its repair entry
    logical = random_word();
    issue_write(source, 0, RepairedWord, logical);
    wait_cycles(2);
    wr_arm <= 1'b0;
    if (wr_fired_count != fired_before + 1) fail("logical write not injected");
    if (u_dut.u_cam.data_q[entry] !== (logical ^ inject_mask)) begin
      fail("repair entry does not take precedence over the mapped row");
    end
    expect_cell(0, RepairedWord, direct, "row 0 after the repaired write");
    expect_cell(0, BankWords + RepairedWord, spare_word, "spare row 32 after the repaired write");
    read_word(source, 0, RepairedWord, data);
    if (data !== (logical ^ inject_mask)) fail("repaired word not read from its entry");
    read_word(source, 0, BankWords + RepairedWord, data);
    if (data !== direct) fail("test row 32 not read from row 0");

    // a mapped word and its test row word: row 0 lives in spare row 32 and test row 32 in row 0,
    // the hot row in spare row 33 and test row 33 in the hot row
    column = RepairedWord + 1;
    direct = random_word();
    logical = random_word();
    issue_write(source, 0, BankWords + column, direct);
    issue_write(source, 0, column, logical);
    expect_cell(0, column, direct, "test row 32 write to row 0");
    expect_cell(0, BankWords + column, logical, "row 0 write to spare row 32");
    read_word(source, 0, BankWords + column, data);
    if (data !== direct) fail($sformatf("test row 32 word %0d not read from row 0", column));
    read_word(source, 0, column, data);
    if (data !== logical) fail($sformatf("row 0 word %0d not read from spare row 32", column));

    direct = random_word();
    logical = random_word();
    issue_write(source, 0, BankWords + pcs_pkg::RowWords + column, direct);
    issue_write(source, 0, HotRow * pcs_pkg::RowWords + column, logical);
    expect_cell(0, HotRow * pcs_pkg::RowWords + column, direct, "test row 33 write to the hot row");
    expect_cell(0, BankWords + pcs_pkg::RowWords + column, logical, "hot row write to spare row 33");
    read_word(source, 0, BankWords + pcs_pkg::RowWords + column, data);
    if (data !== direct) fail($sformatf("test row 33 not read from row %0d", HotRow));
    read_word(source, 0, HotRow * pcs_pkg::RowWords + column, data);
    if (data !== logical) fail($sformatf("row %0d not read from spare row 33", HotRow));
    check_image(0, "test rows");
  endtask

  // entries that are bad never match, whether or not their valid bit is set, and leave the test
  // row on its spare row; the test row of the other spare, in use, reaches the row it holds
  task automatic bad_entry_test();
    int source;
    int column;
    word_t direct;
    word_t logical;
    word_t data;

    source = SourceMarch + 1;
    column = 9;
    connect(1, 1, 1);
    if (!ref_table[1][0].bad || ref_table[1][0].valid || int'(ref_table[1][0].row) != 0) begin
      fail("bank 1 set up without a bad entry for row 0");
    end
    direct = random_word();
    issue_write(source, 1, BankWords + column, direct);
    logical = random_word();
    issue_write(source, 1, column, logical);
    expect_cell(1, column, logical, "row 0 under a bad entry");
    expect_cell(1, BankWords + column, direct, "spare row 32 under a bad entry");
    read_word(source, 1, column, data);
    if (data !== logical) fail("row 0 under a bad entry not read from row 0");
    read_word(source, 1, BankWords + column, data);
    if (data !== direct) fail("test row 32 under a bad entry not read from spare row 32");
    if (ref_table[1][1] != entry_of(0, 1, RowSourceSoft, HotRow)) begin
      fail("bank 1 set up without the hot row in spare 1");
    end
    direct = random_word();
    issue_write(source, 1, BankWords + pcs_pkg::RowWords + column, direct);
    expect_cell(1, HotRow * pcs_pkg::RowWords + column, direct, "test row 33 write to the hot row");

    connect(1, 1, 2);
    if (!ref_table[2][0].bad || !ref_table[2][0].valid || int'(ref_table[2][0].row) != HotRow) begin
      fail("bank 2 set up without a bad and valid entry for the hot row");
    end
    direct = random_word();
    issue_write(source, 2, BankWords + column, direct);
    logical = random_word();
    issue_write(source, 2, HotRow * pcs_pkg::RowWords + column, logical);
    expect_cell(2, HotRow * pcs_pkg::RowWords + column, logical, "hot row under a bad, valid entry");
    expect_cell(2, BankWords + column, direct, "spare row 32 under a bad, valid entry");
    if (ref_table[2][1] != entry_of(0, 1, RowSourceFuse, 0)) begin
      fail("bank 2 set up without row 0 in spare 1");
    end
    direct = random_word();
    issue_write(source, 2, BankWords + pcs_pkg::RowWords + column, direct);
    expect_cell(2, column, direct, "test row 33 write to row 0");
    read_word(source, 2, BankWords + pcs_pkg::RowWords + column, data);
    if (data !== direct) fail("test row 33 not read from row 0");
    check_image(1, "bad entry");
    check_image(2, "bad entry");
  endtask

  // a table write applies to the requests of the next cycle on: the write to the row in the
  // same cycle still lands in the row, the one in the cycle after it in the spare row, and the
  // test row moves from the spare row to the row the entry holds in the same cycle
  task automatic table_timing_test();
    shot_t first;
    shot_t second;
    word_t early;
    word_t late;
    word_t row_word;
    word_t spare_word;
    word_t unused_word[SpareRows];
    word_t test_word;

    connect(1, 1, TimingBank);
    if (ref_table[TimingBank][0] != '0 || ref_table[TimingBank][1] != '0) begin
      fail("timing bank set up with a table entry");
    end

    // unused entries: the test rows are the spare rows
    for (int spare = 0; spare < SpareRows; spare++) begin
      unused_word[spare] = random_word();
      issue_write(SourceMarch + 1, TimingBank, BankWords + spare * pcs_pkg::RowWords + UnusedColumn,
                  unused_word[spare]);
      expect_cell(TimingBank, BankWords + spare * pcs_pkg::RowWords + UnusedColumn, unused_word[spare],
                  "test row write under an unused entry");
    end

    row_word = word_t'(sram_peek(mem_id_t'(TimingBank), 32'(TimingRow * pcs_pkg::RowWords + 2)));
    spare_word = word_t'(sram_peek(mem_id_t'(TimingBank), 32'(BankWords + 1)));
    early = random_word();
    late = random_word();
    first = no_shot();
    first.wr = 1;
    first.source = SourceMarch + 1;
    first.bank = TimingBank;
    first.addr = TimingRow * pcs_pkg::RowWords + 1;
    first.data = early;
    first.table_wr = 1;
    first.table_bank = TimingBank;
    first.table_spare = 0;
    first.table_entry = entry_of(0, 1, RowSourceSoft, TimingRow);
    second = no_shot();
    second.wr = 1;
    second.source = SourceMarch + 1;
    second.bank = TimingBank;
    second.addr = TimingRow * pcs_pkg::RowWords + 2;
    second.data = late;
    shots.push_back(first);
    shots.push_back(second);
    run_shots();
    expect_cell(TimingBank, TimingRow * pcs_pkg::RowWords + 1, early, "write in the table write's cycle");
    expect_cell(TimingBank, BankWords + 2, late, "write in the cycle after the table write");
    expect_cell(TimingBank, TimingRow * pcs_pkg::RowWords + 2, row_word, "row word behind the new entry");
    expect_cell(TimingBank, BankWords + 1, spare_word, "spare word before the new entry");

    // the same for the test row of spare 1: in the table write's cycle it still reaches spare
    // row 33, in the cycle after it the row the entry holds
    early = random_word();
    late = random_word();
    first = no_shot();
    first.wr = 1;
    first.source = SourceMarch + 1;
    first.bank = TimingBank;
    first.addr = BankWords + pcs_pkg::RowWords + 1;
    first.data = early;
    first.table_wr = 1;
    first.table_bank = TimingBank;
    first.table_spare = 1;
    first.table_entry = entry_of(0, 1, RowSourceFuse, TimingRow + 1);
    second = no_shot();
    second.wr = 1;
    second.source = SourceMarch + 1;
    second.bank = TimingBank;
    second.addr = BankWords + pcs_pkg::RowWords + 2;
    second.data = late;
    row_word = word_t'(sram_peek(mem_id_t'(TimingBank), 32'((TimingRow + 1) * pcs_pkg::RowWords + 1)));
    spare_word = word_t'(sram_peek(mem_id_t'(TimingBank), 32'(BankWords + pcs_pkg::RowWords + 2)));
    shots.push_back(first);
    shots.push_back(second);
    run_shots();
    expect_cell(TimingBank, BankWords + pcs_pkg::RowWords + 1, early,
                "test row write in the table write's cycle");
    expect_cell(TimingBank, (TimingRow + 1) * pcs_pkg::RowWords + 2, late,
                "test row write in the cycle after the table write");
    expect_cell(TimingBank, (TimingRow + 1) * pcs_pkg::RowWords + 1, row_word,
                "row word before the new entry");
    expect_cell(TimingBank, BankWords + pcs_pkg::RowWords + 2, spare_word,
                "spare word behind the new entry");

    // both entries in use: the test rows reach the rows they hold, never the spare rows
    for (int spare = 0; spare < SpareRows; spare++) begin
      test_word = random_word();
      issue_write(SourceMarch + 1, TimingBank, BankWords + spare * pcs_pkg::RowWords + UnusedColumn,
                  test_word);
      expect_cell(TimingBank, (TimingRow + spare) * pcs_pkg::RowWords + UnusedColumn, test_word,
                  "test row write under an entry in use");
      expect_cell(TimingBank, BankWords + spare * pcs_pkg::RowWords + UnusedColumn, unused_word[spare],
                  "spare row behind an entry in use");
    end
    check_image(TimingBank, "table timing");
  endtask

  // after boot, each accumulate engine writes and reads every row its bank's table names, and a
  // repaired word in a mapped row
  task automatic accum_map_test();
    int checked;
    quiet();
    manual  = 1;
    checked = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      int source;
      if (view_role[bank] != RoleAccum) continue;
      source = int'(view_owner[bank]);
      for (int spare = 0; spare <= SpareRows; spare++) begin
        int addr;
        int where;
        word_t data;
        word_t read_back;
        if (spare < SpareRows) begin
          addr = int'(ref_table[bank][spare].row) * pcs_pkg::RowWords +
              $urandom_range(pcs_pkg::RowWords - 1, HotWords);
        end else begin
          addr = RepairedWord;
        end
        where = location(bank, addr);
        data  = random_word();
        issue_write(source, bank, addr, data);
        if (stored_at(bank, where) !== data) begin
          fail($sformatf("bank %0d word %0d not stored at %0d", bank, addr, where));
        end
        read_word(source, bank, addr, read_back);
        if (read_back !== data) begin
          fail($sformatf("bank %0d word %0d read %h, expected %h", bank, addr, read_back, data));
        end
        if (where >= BankWords || where < 0) checked++;
      end
      check_image(bank, "accumulate map");
    end
    if (checked < 2)
      fail($sformatf("accumulate banks reached %0d mapped or repaired words", checked));
    manual = 0;
  endtask

  // the access rule by hand: a bank outside service is not reached while it is not on, also when
  // it goes dark between the select and the bank, and a bank in service is reached without power
  task automatic read_blocked(int source, int bank, int addr, string what);
    shot_t shot;
    int unsigned count_before;
    count_before = returned[source];
    shot = no_shot();
    shot.rd = 1;
    shot.source = source;
    shot.bank = bank;
    shot.addr = addr;
    shots.push_back(shot);
    run_shots();
    if (returned[source] != count_before) fail($sformatf("%s: read data returned", what));
  endtask

  function automatic shot_t power_shot(int bank, bit value);
    shot_t shot;
    shot = no_shot();
    shot.power_change = 1;
    shot.power_bank = bank;
    shot.power_value = value;
    return shot;
  endfunction

  task automatic power_test();
    int bank;
    int source;
    int addr;
    int accum;
    word_t first;
    word_t second;
    word_t data;
    shot_t shot;

    quiet();
    manual = 1;

    // a bank outside service, reached by march engine 0 through a boot connection
    bank = -1;
    for (int index = 0; index < NumBanks; index++) begin
      if (!(view_role[index] inside {RoleAccum, RoleReadout})) bank = index;
    end
    source = SourceMarch;
    addr = $urandom_range(BankWords - 1, HotWords);
    set_active = 1;
    connect(0, 1, bank);
    first = random_word();
    issue_write(source, bank, addr, first);
    expect_cell(bank, location(bank, addr), first, "write to a bank that is on");

    // off: neither the write nor the read reaches it
    shots.push_back(power_shot(bank, 0));
    run_shots();
    second = random_word();
    issue_write(source, bank, addr, second);
    expect_cell(bank, location(bank, addr), first, "write to a bank that is off");
    read_blocked(source, bank, addr, "read of a bank that is off");

    // on again: the word is as it was
    shots.push_back(power_shot(bank, 1));
    run_shots();
    read_word(source, bank, addr, data);
    if (data !== first) fail($sformatf("bank %0d read %h after power came back, expected %h", bank,
                                       data, first));

    // the bank goes dark in the cycle after the select: the write is dropped at the bank, and so
    // is a read, which returns nothing
    shot = no_shot();
    shot.wr = 1;
    shot.source = source;
    shot.bank = bank;
    shot.addr = addr;
    shot.data = second;
    shots.push_back(shot);
    shots.push_back(power_shot(bank, 0));
    run_shots();
    expect_cell(bank, location(bank, addr), first, "write to a bank that went dark after its select");
    shots.push_back(power_shot(bank, 1));
    run_shots();
    begin
      int unsigned count_before;
      count_before = returned[source];
      shot = no_shot();
      shot.rd = 1;
      shot.source = source;
      shot.bank = bank;
      shot.addr = addr;
      shots.push_back(shot);
      shots.push_back(power_shot(bank, 0));
      run_shots();
      if (returned[source] != count_before) fail("read of a bank that went dark returned data");
    end
    shots.push_back(power_shot(bank, 1));
    run_shots();
    connect(0, 0, 0);
    set_active = 0;
    wait_cycles(4);

    // a bank in service without power is still reached by its own engine
    accum = -1;
    for (int index = 0; index < NumBanks; index++) begin
      if (view_role[index] == RoleAccum) accum = index;
    end
    source = int'(view_owner[accum]);
    shots.push_back(power_shot(accum, 0));
    run_shots();
    data = random_word();
    issue_write(source, accum, addr, data);
    expect_cell(accum, location(accum, addr), data, "write to a dark bank in service");
    read_word(source, accum, addr, first);
    if (first !== data) fail($sformatf("dark bank %0d in service read %h, expected %h", accum, first,
                                       data));
    shots.push_back(power_shot(accum, 1));
    run_shots();
    check_image(bank, "power");
    check_image(accum, "power");
    manual = 0;
  endtask

  // requests outside the table are dropped and counted by the checker
  int unsigned flagged_mark;
  int unsigned dropped_mark;

  task automatic drops_begin();
    flagged_mark = u_dut.u_checker.illegal_requests;
    dropped_mark = dropped;
    u_dut.u_checker.drops_expected = 1'b1;
  endtask

  task automatic drops_end(string phase);
    u_dut.u_checker.drops_expected = 1'b0;
    $display("drops %s: %0d sent, %0d flagged by the checker", phase, dropped - dropped_mark,
             u_dut.u_checker.illegal_requests - flagged_mark);
    if (dropped == dropped_mark
        || u_dut.u_checker.illegal_requests - flagged_mark != dropped - dropped_mark) begin
      fail($sformatf("%s: dropped requests not all flagged", phase));
    end
  endtask

  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("FAIL tb_router: watchdog after %0d cycles", CycleLimit);
    $fatal(1, "watchdog");
  end

  initial begin
    errors = 0;
    init_seen = 0;
    hold = 1;
    manual = 0;
    now = 0;
    rst_n = 1'b0;
    traffic = 0;
    drop_phase = 0;
    clear_phase = 0;
    boot_phase = 0;
    wr_arm <= 1'b0;
    rd_arm <= 1'b0;
    inject_bank <= '0;
    inject_addr <= '0;
    inject_mask <= '0;
    expect_wr_inject = 0;
    expect_rd_inject = 0;
    served_reads = 0;
    served_writes = 0;
    repaired_reads = 0;
    repaired_writes = 0;
    mapped_accesses = 0;
    spare_accesses = 0;
    replaced_accesses = 0;
    cam_over_mapped = 0;
    boot_accesses = 0;
    cam_valid = '0;
    cam_bank = '0;
    cam_word = '0;
    dropped = 0;
    lag_accesses = 0;
    both_under_test = 0;
    cross_requests = 0;
    for (int engine = 0; engine < NumSpares; engine++) begin
      march_served[engine]   = 0;
      set_boot_valid[engine] = 0;
      set_boot_bank[engine]  = 0;
    end
    for (int source = 0; source < NumSources; source++) begin
      returned[source] = 0;
      last_returned[source] = '0;
    end
    wr_fired_count = 0;
    rd_fired_count = 0;
    set_active = 1;
    view_active = 1'b1;
    view_boot_valid = '0;
    view_boot_bank = '0;
    table_wr_en = 1'b0;
    table_wr_bank = '0;
    table_wr_spare = 1'b0;
    table_wr_entry = '0;
    for (int entry = 0; entry < CamEntries; entry++) cam_ref[entry] = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < SpareRows; spare++) ref_table[bank][spare] = '0;
      if (bank < 2 * NumChannels) begin
        view_role[bank]  = (bank % 2 == 0) ? RoleAccum : RoleReadout;
        view_owner[bank] = channel_id_t'(bank / 2);
      end else begin
        view_role[bank]  = RoleTesting;
        view_owner[bank] = '0;
      end
      // the bank map starts no test before boot is done
      view_under_test[bank] = 1'b0;
      view_engine[bank] = 1'b0;
      view_draining[bank] = 1'b0;
      view_queued[bank] = 1'b0;
      owned_since[bank] = -10;
    end

    power_drops = 0;
    late_drops = 0;
    late_read_drops = 0;
    service_dark_accesses = 0;
    power_random = 0;
    clear_start_cycle = -1;
    init_start = 0;
    clear_start = 1'b0;
    clear_skip = NumBanks'(1) << SkippedBank;
    power_set = ~(NumBanks'(1) << DarkBank);
    power_on = power_set;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // the table and the repair entries are set at the start of the clear, and the clear ignores
    // both: mapped and spare rows in every bank, a bad entry holding a row, a bad entry with its
    // valid bit set, and a bad spare whose row moved to the other spare
    begin
      row_entry_t setup[NumBanks][SpareRows];
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int spare = 0; spare < SpareRows; spare++) setup[bank][spare] = '0;
      end
      setup[0][0] = entry_of(0, 1, RowSourceFuse, 0);
      setup[0][1] = entry_of(0, 1, RowSourceSoft, HotRow);
      setup[1][0] = entry_of(1, 0, RowSourceFuse, 0);
      setup[1][1] = entry_of(0, 1, RowSourceSoft, HotRow);
      setup[2][0] = entry_of(1, 1, RowSourceFuse, HotRow);
      setup[2][1] = entry_of(0, 1, RowSourceFuse, 0);
      setup[3][0] = entry_of(0, 1, RowSourceFuse, HotRow);
      setup[3][1] = entry_of(1, 0, RowSourceSoft, HotRow);
      setup[4][0] = entry_of(1, 0, RowSourceFuse, 0);
      setup[4][1] = entry_of(0, 1, RowSourceSoft, 0);
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int spare = 0; spare < SpareRows; spare++) begin
          if (setup[bank][spare] != '0) begin
            shot_t write;
            write = no_shot();
            write.table_wr = 1;
            write.table_bank = bank;
            write.table_spare = spare;
            write.table_entry = setup[bank][spare];
            table_writes.push_back(write);
          end
        end
      end
    end

    // one repaired hot word in every bank and a second one in some, one spare entry left
    // pointing at a hot word while invalid; a new entry holds zero
    for (int entry = 0; entry < CamEntries; entry++) begin
      int bank;
      int addr;
      bank = entry % NumBanks;
      addr = (entry < NumBanks) ? RepairedWord : SecondWord;
      cam_bank[entry] = bank_id_t'(bank);
      cam_word[entry] = bank_addr_t'(addr);
      cam_valid[entry] = (entry < NumBanks + 3);
    end

    // during the clear every request is dropped, whoever owns the bank: first with both boot
    // connections made, then under the role table
    drops_begin();
    clear_phase = 1;
    set_boot_valid[0] = 1;
    set_boot_bank[0] = 0;
    set_boot_valid[1] = 1;
    set_boot_bank[1] = 2 * NumChannels;
    traffic = 1;

    // the clear starts when the boot controller says so, after its power phase, and leaves out
    // the banks it names; a spare that is not on is not reached either
    wait_cycles(PowerPhaseCycles);
    if (init_done) fail("initialization done before the clear started");
    clear_start <= 1'b1;
    wait_cycles(PhysWords / 2);
    set_active = 0;
    set_boot_valid[0] = 0;
    set_boot_valid[1] = 0;

    while (now < init_start + PhysWords - ClearMargin) @(posedge clk);
    traffic = 0;
    clear_phase = 0;
    set_active = 1;
    while (!init_seen) @(posedge clk);
    wait_cycles(SettleCycles);
    drops_end("during the clear");
    $display("initialization clear: %0d cycles after its start in cycle %0d", init_cycles,
             clear_start_cycle);
    if (init_cycles != PhysWords) fail($sformatf("clear took %0d cycles", init_cycles));
    for (int bank = 0; bank < NumBanks; bank++) check_image(bank, "clear");
    begin
      int kept[2];
      kept[0] = 0;
      kept[1] = 0;
      for (int addr = 0; addr < PhysWords; addr++) begin
        if (clear_snapshot[0][addr] != '0) kept[0]++;
        if (clear_snapshot[1][addr] != '0) kept[1]++;
      end
      $display("clear: bank %0d left out with %0d nonzero words, bank %0d dark with %0d",
               SkippedBank, kept[0], DarkBank, kept[1]);
      if (kept[0] < PhysWords / 2 || kept[1] < PhysWords / 2) begin
        fail("left-out banks held too few nonzero words to show the clear missed them");
      end
    end
    clear_start <= 1'b0;
    power_set[DarkBank] = 1'b1;

    // boot: each march engine reaches its boot bank alone, whatever the roles say
    hold = 0;
    drops_begin();
    boot_phase = 1;
    traffic = 1;
    for (int turn = 0; turn < BootCycles / BootHold; turn++) begin
      int first;
      int second;
      first = $urandom_range(NumBanks - 1, 0);
      second = (first + $urandom_range(NumBanks - 1, 1)) % NumBanks;
      set_boot_valid[0] = $urandom_range(5, 0) != 0;
      set_boot_bank[0] = first;
      set_boot_valid[1] = $urandom_range(5, 0) != 0;
      set_boot_bank[1] = second;
      wait_cycles(BootHold);
      set_boot_valid[0] = 0;
      set_boot_valid[1] = 0;
      wait_cycles(2);
    end
    quiet();
    boot_phase = 0;
    drops_end("at boot");

    // directed checks on the boot connections
    manual = 1;
    spare_row_test();
    bad_entry_test();
    table_timing_test();
    connect(0, 0, 0);
    connect(1, 0, 0);
    manual = 0;

    // boot ends, the role table takes over
    set_active = 0;
    wait_cycles(4);
    traffic = 1;

    // ownership and latency under random traffic and role changes
    wait_cycles(TrafficCycles);

    // the same while banks go dark and come back, in service or not
    power_random = 1;
    wait_cycles(PowerCycles);
    power_random = 0;
    wait_cycles(2);
    $display(
        "power: %0d requests dropped at the select, %0d at the bank (%0d reads), %0d accesses to dark banks in service",
        power_drops, late_drops, late_read_drops, service_dark_accesses);
    if (power_drops < 100 || late_drops < 5 || late_read_drops < 2 || service_dark_accesses < 100) begin
      fail("too few requests to dark banks under random power");
    end

    // requests outside the table are dropped and counted by the checker
    drops_begin();
    drop_phase = 1;
    wait_cycles(DropCycles);
    drop_phase = 0;
    quiet();
    drops_end("after boot");

    accum_map_test();
    power_test();
    injection_test(0);
    injection_test(1);
    quiet();

    // every physical word and repair entry as the reference has it
    for (int bank = 0; bank < NumBanks; bank++) check_image(bank, "end");
    $display("repair: %0d entries, %0d reads and %0d writes of repaired words",
             $countones(cam_valid), repaired_reads, repaired_writes);
    $display(
        "row map: %0d accesses to mapped rows, %0d to the test rows (%0d in the rows they replace), %0d repaired words in mapped rows, %0d at boot",
        mapped_accesses, spare_accesses, replaced_accesses, cam_over_mapped, boot_accesses);
    if (repaired_reads < 100 || repaired_writes < 100) fail("too few accesses to repaired words");
    if (mapped_accesses < 1000 || spare_accesses < 100 || replaced_accesses < 50
        || spare_accesses - replaced_accesses < 50 || cam_over_mapped < 100
        || boot_accesses < 1000) begin
      fail("too few accesses to mapped rows, test rows or at boot");
    end
    if (reads.size() != 0) fail($sformatf("%0d reads never returned", reads.size()));

    $display("traffic: %0d reads and %0d writes served, %0d accesses right after a boundary",
             served_reads, served_writes, lag_accesses);
    $display(
        "march engines: %0d and %0d reads served, both holding a bank %0d cycles, %0d requests to the other engine's bank dropped",
        march_served[0], march_served[1], both_under_test, cross_requests);
    if (lag_accesses == 0) fail("no boundary with an access in the following cycle");
    if (both_under_test == 0 || cross_requests == 0 || march_served[0] == 0 || march_served[1] == 0)
    begin
      fail("a two-engine case was not reached");
    end
    if (u_dut.u_checker.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", u_dut.u_checker.failures));
    end
    if (errors == 0) begin
      $display("PASS tb_router");
      $finish;
    end else begin
      $display("FAIL tb_router: %0d errors", errors);
      $fatal(1, "tb_router failed");
    end
  end

endmodule
