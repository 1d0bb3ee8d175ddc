module tb_router;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int NumChannels = 2;
  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int NumSources = NumChannels + 1 + NumSpares;
  localparam int SourceReadout = NumChannels;
  localparam int SourceMarch = NumChannels + 1;
  localparam int HotWords = 8;
  localparam int SettleCycles = 2;
  localparam int TrafficCycles = 20_000;
  localparam int DropCycles = 5_000;
  localparam int ErrorLimit = 50;
  localparam int CycleLimit = 60_000;
  localparam int RepairedWord = 3;
  localparam int SecondWord = 6;

  typedef struct {
    int     source;
    int     bank;
    int     addr;
    word_t  expected;
    bit     defined;
    longint due;
  } read_t;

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
  pcs_bank_if march_bus[NumSpares] ();
  pcs_inject_if inject_bus ();
  logic init_done;

  // repair entries, set once before reset is released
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
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .role       (role_bus),
      .accum      (accum_bus),
      .readout    (readout_bus),
      .march      (march_bus),
      .inject     (inject_bus),
      .init_done_o(init_done),
      .cam        (cam_bus)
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
  assign role_bus.accum_valid = '0;
  assign role_bus.accum_bank = '0;
  assign role_bus.slot_seq = '0;
  assign role_bus.overruns = '0;

  // engine requests, from testbench flops
  logic [NumSources-1:0] rd_en;
  bank_id_t [NumSources-1:0] rd_bank;
  bank_addr_t [NumSources-1:0] rd_addr;
  logic [NumSources-1:0] wr_en;
  bank_id_t [NumSources-1:0] wr_bank;
  bank_addr_t [NumSources-1:0] wr_addr;
  word_t [NumSources-1:0] wr_data;
  logic [NumSources-1:0] rd_valid;
  word_t [NumSources-1:0] rd_data;
  logic [NumSources-1:0] rd_legal;
  logic [NumSources-1:0] wr_legal;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_accum
    assign accum_bus[channel].rd_en = rd_en[channel];
    assign accum_bus[channel].rd_bank = rd_bank[channel];
    assign accum_bus[channel].rd_addr = rd_addr[channel];
    assign accum_bus[channel].wr_en = wr_en[channel];
    assign accum_bus[channel].wr_bank = wr_bank[channel];
    assign accum_bus[channel].wr_addr = wr_addr[channel];
    assign accum_bus[channel].wr_data = wr_data[channel];
    assign rd_valid[channel] = accum_bus[channel].rd_valid;
    assign rd_data[channel] = accum_bus[channel].rd_data;
  end

  assign readout_bus.rd_en = rd_en[SourceReadout];
  assign readout_bus.rd_bank = rd_bank[SourceReadout];
  assign readout_bus.rd_addr = rd_addr[SourceReadout];
  assign readout_bus.wr_en = wr_en[SourceReadout];
  assign readout_bus.wr_bank = wr_bank[SourceReadout];
  assign readout_bus.wr_addr = wr_addr[SourceReadout];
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

  // reference memory and reads in flight
  word_t ref_mem[NumBanks][BankWords];
  read_t reads[$];
  longint owned_since[NumBanks];
  int unsigned served_reads;
  int unsigned served_writes;
  int unsigned repaired_reads;
  int unsigned repaired_writes;
  int unsigned dropped;
  int unsigned lag_accesses;
  int unsigned march_init_writes;
  int unsigned both_under_test;
  int unsigned cross_requests;
  int unsigned march_served[NumSpares];
  int unsigned wr_fired_count;
  int unsigned rd_fired_count;
  bit drop_phase;
  bit traffic;
  bit expect_wr_inject;
  bit expect_rd_inject;
  longint init_cycles;
  word_t sentinel[CamEntries];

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

  // role table of the next cycle
  bank_role_e [NumBanks-1:0] next_role;
  channel_id_t [NumBanks-1:0] next_owner;
  logic [NumBanks-1:0] next_draining;
  logic [NumBanks-1:0] next_queued;
  logic [NumBanks-1:0] next_under_test;
  logic [NumBanks-1:0] next_engine;
  bit manual;
  bit shot_read;
  bit shot_write;
  int shot_source;
  int shot_bank;
  int shot_addr;
  word_t shot_data;
  bit init_seen;
  bit hold;
  bit cleared_at_init[NumBanks];
  longint init_start;

  // architecture table on the table of the next cycle: the readout engine takes a readout bank
  // only while it has a job for it
  function automatic int table_owner(int bank);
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
    if (table_owner(bank) != source) return 1'b0;
    if ((!init_done || hold) && next_role[bank] != RoleTesting) return 1'b0;
    if (source >= SourceReadout && owned_since[bank] >= cycle) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_bank(int source, bit legal, longint cycle);
    int choices[$];
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (legal && may_access(source, bank, cycle)) choices.push_back(bank);
      // the registered owner select lags the table by one cycle, except that a bank in
      // testing and the march engine are checked on the live table
      if (!legal && table_owner(
              bank
          ) != source && (owned_since[bank] < cycle - 2 || next_role[bank] == RoleTesting ||
                          source >= SourceMarch) &&
              !(next_role[bank] == RoleReadout && int'(next_owner[bank]) == source &&
                !next_queued[bank] && !next_draining[bank])) begin
        choices.push_back(bank);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  function automatic int pick_addr();
    if ($urandom_range(3, 0) == 0) return $urandom_range(BankWords - 1, 0);
    return $urandom_range(HotWords - 1, 0);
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

  // the role table and the engine requests of the next cycle, driven like flops
  always @(posedge clk) begin
    longint upcoming;
    logic [NumSources-1:0] next_rd_en;
    logic [NumSources-1:0] next_wr_en;
    logic [NumSources-1:0] next_rd_legal;
    logic [NumSources-1:0] next_wr_legal;
    bank_id_t [NumSources-1:0] next_rd_bank;
    bank_id_t [NumSources-1:0] next_wr_bank;
    bank_addr_t [NumSources-1:0] next_rd_addr;
    bank_addr_t [NumSources-1:0] next_wr_addr;
    word_t [NumSources-1:0] next_wr_data;
    upcoming = now + 1;
    now <= upcoming;
    next_role = view_role;
    next_owner = view_owner;
    next_draining = view_draining;
    next_queued = view_queued;
    next_under_test = view_under_test;
    next_engine = view_engine;
    if (rst_n && traffic && init_seen && !hold) change_roles(upcoming);
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (next_role[bank] != view_role[bank] || next_draining[bank] != view_draining[bank]
          || next_queued[bank] != view_queued[bank] || next_owner[bank] != view_owner[bank]
          || next_under_test[bank] != view_under_test[bank]
          || next_engine[bank] != view_engine[bank]) begin
        owned_since[bank] = upcoming;
      end
    end
    view_role <= next_role;
    view_owner <= next_owner;
    view_draining <= next_draining;
    view_queued <= next_queued;
    view_under_test <= next_under_test;
    view_engine <= next_engine;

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
          legal = !(drop_phase && $urandom_range(3, 0) == 0);
          bank  = pick_bank(source, legal, upcoming);
          if (bank >= 0) begin
            next_rd_en[source] = 1'b1;
            next_rd_bank[source] = bank_id_t'(bank);
            next_rd_addr[source] = bank_addr_t'(pick_addr());
            next_rd_legal[source] = legal;
          end
        end
        if ($urandom_range(9, 0) < 6) begin
          legal = !(drop_phase && $urandom_range(3, 0) == 0);
          bank  = pick_bank(source, legal, upcoming);
          if (bank >= 0) begin
            next_wr_en[source] = 1'b1;
            next_wr_bank[source] = bank_id_t'(bank);
            next_wr_addr[source] = bank_addr_t'(pick_addr());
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
      if (shot_read) begin
        next_rd_en[shot_source] = 1'b1;
        next_rd_legal[shot_source] = 1'b1;
        next_rd_bank[shot_source] = bank_id_t'(shot_bank);
        next_rd_addr[shot_source] = bank_addr_t'(shot_addr);
        shot_read = 0;
      end
      if (shot_write) begin
        next_wr_en[shot_source] = 1'b1;
        next_wr_legal[shot_source] = 1'b1;
        next_wr_bank[shot_source] = bank_id_t'(shot_bank);
        next_wr_addr[shot_source] = bank_addr_t'(shot_addr);
        next_wr_data[shot_source] = shot_data;
        shot_write = 0;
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
  end

  // reference model: a read sees every write issued before it
  function automatic void check_cycle();
    // the clear has written zero to every bank outside testing
    if (init_done && !init_seen) begin
      init_seen   = 1;
      init_cycles = now - init_start;
      for (int bank = 0; bank < NumBanks; bank++) begin
        cleared_at_init[bank] = (view_role[bank] != RoleTesting);
        if (cleared_at_init[bank]) begin
          for (int addr = 0; addr < BankWords; addr++) ref_mem[bank][addr] = '0;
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
        end else if (read.defined && rd_data[source] !== read.expected) begin
          fail($sformatf(
               "source %0d bank %0d word %0d read %h, expected %h",
               source,
               read.bank,
               read.addr,
               rd_data[source],
               read.expected
               ));
        end
      end else if (rd_valid[source]) begin
        fail($sformatf("source %0d read data without a read", source));
      end
    end

    // requests of this cycle
    for (int source = 0; source < NumSources; source++) begin
      if (source < NumChannels && (rd_en[source] && rd_legal[source]
          && owned_since[int'(rd_bank[source])] == now || wr_en[source] && wr_legal[source]
          && owned_since[int'(wr_bank[source])] == now)) begin
        lag_accesses++;
      end
      if (rd_en[source] && rd_legal[source]) begin
        read_t read;
        int bank;
        bank = int'(rd_bank[source]);
        read.source = source;
        read.bank = bank;
        read.addr = int'(rd_addr[source]);
        read.expected = ref_mem[bank][read.addr];
        read.defined = 1;
        read.due = now + BankReadLatency;
        for (int other = 0; other < NumSources; other++) begin
          if (wr_en[other] && wr_legal[other] && wr_bank[other] == rd_bank[source]
              && wr_addr[other] == rd_addr[source]) begin
            read.defined = 0;
          end
        end
        if (expect_rd_inject && bank == int'(inject_bank) && read.addr == int'(inject_addr)) begin
          read.expected ^= inject_mask;
          expect_rd_inject = 0;
        end
        reads.push_back(read);
        served_reads++;
        if (repair_entry(bank, read.addr) >= 0) repaired_reads++;
      end else if (rd_en[source]) begin
        dropped++;
      end
      if (wr_en[source] && wr_legal[source]) begin
        word_t stored;
        stored = wr_data[source];
        if (expect_wr_inject && wr_bank[source] == inject_bank && wr_addr[source] == inject_addr)
        begin
          stored ^= inject_mask;
          expect_wr_inject = 0;
        end
        ref_mem[int'(wr_bank[source])][int'(wr_addr[source])] = stored;
        served_writes++;
        if (repair_entry(int'(wr_bank[source]), int'(wr_addr[source])) >= 0) repaired_writes++;
        if (!init_seen) march_init_writes++;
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
      if (holding == NumSpares) both_under_test++;
    end
    for (int engine = 0; engine < NumSpares; engine++) begin
      int source;
      source = SourceMarch + engine;
      if (rd_en[source] && rd_legal[source]) march_served[engine]++;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (view_role[bank] == RoleTesting && view_under_test[bank]
            && int'(view_engine[bank]) != engine
            && (rd_en[source] && !rd_legal[source] && int'(rd_bank[source]) == bank
                || wr_en[source] && !wr_legal[source] && int'(wr_bank[source]) == bank)) begin
          cross_requests++;
        end
      end
    end
    if (inject_bus.bank_wr_fired) wr_fired_count++;
    if (inject_bus.bank_rd_fired) rd_fired_count++;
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

  // entry that repairs a word, or -1
  function automatic int repair_entry(int bank, int addr);
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (cam_valid[entry] && int'(cam_bank[entry]) == bank && int'(cam_word[entry]) == addr) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // the stored word, from the cell or from the entry that replaces it
  function automatic word_t stored_word(int bank, int addr);
    int entry;
    entry = repair_entry(bank, addr);
    if (entry >= 0) return u_dut.u_cam.data_q[entry];
    return word_t'(sram_peek(mem_id_t'(bank), 32'(addr)));
  endfunction

  // one request from an engine in the next cycle, with the random traffic stopped
  task automatic issue_write(int source, int bank, int addr, word_t data);
    shot_source = source;
    shot_bank   = bank;
    shot_addr   = addr;
    shot_data   = data;
    shot_write  = 1;
    wait_cycles(2);
  endtask

  task automatic issue_read(int source, int bank, int addr);
    shot_source = source;
    shot_bank   = bank;
    shot_addr   = addr;
    shot_read   = 1;
    wait_cycles(2);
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
    manual = 0;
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
    shot_read = 0;
    shot_write = 0;
    now = 0;
    rst_n = 1'b0;
    traffic = 0;
    drop_phase = 0;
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
    cam_valid = '0;
    cam_bank = '0;
    cam_word = '0;
    dropped = 0;
    lag_accesses = 0;
    march_init_writes = 0;
    both_under_test = 0;
    cross_requests = 0;
    for (int engine = 0; engine < NumSpares; engine++) march_served[engine] = 0;
    wr_fired_count = 0;
    rd_fired_count = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank < 2 * NumChannels) begin
        view_role[bank]  = (bank % 2 == 0) ? RoleAccum : RoleReadout;
        view_owner[bank] = channel_id_t'(bank / 2);
      end else begin
        view_role[bank]  = RoleTesting;
        view_owner[bank] = '0;
      end
      // both spares start on their engines at reset, as the bank map starts them
      view_under_test[bank] = (bank >= 2 * NumChannels);
      view_engine[bank] = (bank >= 2 * NumChannels) ? 1'(bank - 2 * NumChannels) : 1'b0;
      view_draining[bank] = 1'b0;
      view_queued[bank] = 1'b0;
      owned_since[bank] = -10;
    end

    repeat (3) @(posedge clk);
    // the memories start random, the reference takes their content as it is
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int addr = 0; addr < BankWords; addr++) begin
        ref_mem[bank][addr] = word_t'(sram_peek(mem_id_t'(bank), 32'(addr)));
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
      if (cam_valid[entry]) begin
        sentinel[entry] = ref_mem[bank][addr];
        ref_mem[bank][addr] = '0;
      end
    end
    rst_n <= 1'b1;
    init_start = now + 1;

    // the clear owns every bank but the testing ones, the march engine may work meanwhile
    traffic = 1;
    while (!init_seen) @(posedge clk);
    wait_cycles(SettleCycles);
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (cleared_at_init[bank]) begin
        for (int addr = 0; addr < BankWords; addr++) begin
          if (stored_word(bank, addr) != 0) begin
            fail($sformatf("bank %0d word %0d not cleared", bank, addr));
            break;
          end
        end
      end
    end
    hold = 0;
    $display("initialization clear: %0d cycles, %0d march writes during it", init_cycles,
             march_init_writes);
    if (init_cycles != BankWords) fail($sformatf("clear took %0d cycles", init_cycles));
    if (march_init_writes == 0) fail("no march write during the clear");

    // ownership and latency under random traffic and role changes
    wait_cycles(TrafficCycles);

    // requests outside the table are dropped and counted by the checker
    begin
      int unsigned flagged_before;
      int unsigned dropped_before;
      flagged_before = u_dut.u_checker.illegal_requests;
      dropped_before = dropped;
      u_dut.u_checker.drops_expected = 1'b1;
      drop_phase = 1;
      wait_cycles(DropCycles);
      drop_phase = 0;
      quiet();
      u_dut.u_checker.drops_expected = 1'b0;
      $display("drops: %0d sent, %0d flagged by the checker", dropped - dropped_before,
               u_dut.u_checker.illegal_requests - flagged_before);
      if (dropped == dropped_before
          || u_dut.u_checker.illegal_requests - flagged_before != dropped - dropped_before) begin
        fail("dropped requests not all flagged");
      end
    end

    injection_test(0);
    injection_test(1);
    quiet();

    // repaired words are never written to their cells, the clear included
    for (int entry = 0; entry < CamEntries; entry++) begin
      if (cam_valid[entry]) begin
        word_t cell_word;
        cell_word = word_t'(sram_peek(mem_id_t'(cam_bank[entry]), 32'(cam_word[entry])));
        if (cell_word !== sentinel[entry]) begin
          fail(
              $sformatf(
              "cell_word of repaired word %0d of bank %0d written", cam_word[entry], cam_bank[entry]
              ));
        end
      end
    end
    $display("repair: %0d entries, %0d reads and %0d writes of repaired words",
             $countones(cam_valid), repaired_reads, repaired_writes);
    if (repaired_reads < 100 || repaired_writes < 100) fail("too few accesses to repaired words");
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
