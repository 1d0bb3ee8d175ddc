module tb_accum;
  import pcs_pkg::*;

  localparam int unsigned NumBankIds = 64;
  localparam int unsigned CycleLimit = 200_000;
  localparam int unsigned DrainLimit = 16;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned InjectQuiet = 16;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned SoakCycles = 40_000;
  localparam int unsigned Channel = 3;

  // same-word bursts run up to two past the forwarding window
  localparam int unsigned BurstMax = 9;

  localparam bank_id_t BankA = 6'd0;
  localparam bank_id_t BankB = 6'd5;
  localparam bank_id_t BankC = 6'd20;
  localparam bank_id_t BankD = 6'd33;

  // Hsiao data columns as listed in the ECC chapter, check bit 0 in the lsb
  localparam logic [CheckWidth-1:0] Columns[DataWidth] = '{
      7'h07,
      7'h0b,
      7'h13,
      7'h23,
      7'h43,
      7'h0d,
      7'h15,
      7'h25,
      7'h45,
      7'h19,
      7'h29,
      7'h49,
      7'h31,
      7'h51,
      7'h61,
      7'h0e,
      7'h16,
      7'h26,
      7'h46,
      7'h1a,
      7'h2a,
      7'h4a,
      7'h32,
      7'h52,
      7'h62,
      7'h1c,
      7'h2c,
      7'h4c,
      7'h34,
      7'h54,
      7'h64,
      7'h38,
      7'h58,
      7'h68,
      7'h70,
      7'h1f,
      7'h2f,
      7'h4f,
      7'h37,
      7'h57,
      7'h67,
      7'h3b,
      7'h5b,
      7'h6d,
      7'h79,
      7'h76,
      7'h7a,
      7'h7c
  };

  typedef struct packed {
    logic      in_slot;
    logic      enable;
    hist_len_e length;
    logic      bank_valid;
    bank_id_t  bank;
  } slot_context_t;

  typedef struct packed {
    err_class_e err_class;
    mem_id_t    mem;
    ref_addr_t  addr;
    check_t     syndrome;
  } report_t;

  typedef struct {
    bank_id_t    bank;
    bank_addr_t  word;
    int unsigned epoch;
    longint      read_cycle;
    logic        hidden_write;
  } op_t;

  typedef struct {
    longint      cycle;
    int unsigned epoch;
  } boundary_t;

  // clock, reset and ports
  logic                     clk;
  logic                     rst_n;
  logic                     init_done;
  logic                     evt_valid;
  logic [BinIndexWidth-1:0] evt_bin;
  logic                     slot_start;

  pcs_slot_if slot_if ();
  pcs_bank_if bank_if ();
  pcs_err_if err_if ();
  pcs_stat_if stat_if ();

  pcs_accum #(
      .Channel(Channel)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_done_i (init_done),
      .evt_valid_i (evt_valid),
      .evt_bin_i   (evt_bin),
      .slot_start_i(slot_start),
      .slot        (slot_if),
      .bank        (bank_if),
      .err         (err_if),
      .stat        (stat_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // bookkeeping
  longint      cycle = 0;
  int unsigned errors = 0;
  longint      count_accepted = 0;
  longint      count_rejected       [NumRejectReasons] = '{default: 0};
  longint      count_poison = 0;
  longint      count_events = 0;
  longint      count_reports = 0;
  longint      count_collisions = 0;
  longint      count_forwarded = 0;
  longint      count_reads = 0;
  longint      count_saturated = 0;
  longint      count_injected = 0;
  longint      count_boundaries = 0;
  longint      count_drained = 0;
  longint      count_drain_lost = 0;
  longint      count_resets = 0;
  int unsigned window_measured = 0;
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  int unsigned drain_min = '1;
  int unsigned drain_max = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= ErrorLimit) begin
      $display("error at cycle %0d: %s", cycle, message);
    end
  endfunction

  // random numbers, one stream per process so every simulator draws the same
  longint unsigned stimulus_rng = 64'd1;
  longint unsigned garbage_rng = 64'd2;
  longint unsigned inject_rng = 64'd3;

  function automatic longint unsigned random64(ref longint unsigned state);
    longint unsigned mixed;
    state += 64'h9e3779b97f4a7c15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58476d1ce4e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d049bb133111eb;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return int'(random64(stimulus_rng) % longint'(limit));
  endfunction

  function automatic int unsigned inject_below(int unsigned limit);
    return int'(random64(inject_rng) % longint'(limit));
  endfunction

  // reference code
  function automatic check_t model_check(data_t data);
    check_t check = '0;
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ Columns[bit_index];
      end
    end
    return check;
  endfunction

  function automatic word_t model_encode(data_t data, logic poison);
    return {model_check(data) ^ (poison ? 7'h7f : 7'h00), data};
  endfunction

  function automatic check_t model_syndrome(word_t word);
    return word[WordWidth-1:DataWidth] ^ model_check(word[DataWidth-1:0]);
  endfunction

  function automatic word_state_e model_decode(word_t word, output data_t data);
    check_t syndrome = model_syndrome(word);
    data = word[DataWidth-1:0];
    if (syndrome == '0) begin
      return WsClean;
    end
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (syndrome == Columns[bit_index]) begin
        data[bit_index] = !data[bit_index];
        return WsCorrected;
      end
    end
    for (int bit_index = 0; bit_index < CheckWidth; bit_index++) begin
      if (syndrome == check_t'(1 << bit_index)) begin
        return WsCorrected;
      end
    end
    if (syndrome == 7'h7f) begin
      return WsPoisoned;
    end
    return WsUncorrectable;
  endfunction

  function automatic int unsigned length_bins(hist_len_e length);
    case (length)
      Len1024: return 1024;
      Len2048: return 2048;
      default: return 4096;
    endcase
  endfunction

  // bank port responder, read data three cycles after the request
  word_t memory[NumBankIds][BankWords];
  word_t expected[NumBankIds][BankWords];
  longint last_touch[NumBankIds][BankWords];

  logic [BankReadLatency-1:0] response_valid;
  word_t response_data[BankReadLatency];

  op_t accepted_queue[$];
  op_t flight_queue[$];
  boundary_t drain_queue[$];
  int unsigned closed_epoch = 0;

  assign bank_if.rd_valid = response_valid[BankReadLatency-1];
  assign bank_if.rd_data  = response_data[BankReadLatency-1];

  always @(posedge clk) begin
    word_t read_word;
    op_t   op;

    // drained, at most one pulse per boundary
    if (rst_n && slot_if.drained) begin
      if (drain_queue.size() == 0) begin
        fail("drained without a boundary");
      end else begin
        boundary_t   boundary;
        int unsigned delay;
        boundary = drain_queue.pop_front();
        delay = int'(cycle - boundary.cycle);
        count_drained++;
        if (delay < drain_min) drain_min = delay;
        if (delay > drain_max) drain_max = delay;
        if (delay == 0 || delay > DrainLimit) begin
          fail($sformatf("drained %0d cycles after its boundary", delay));
        end
        closed_epoch = boundary.epoch;
      end
    end
    if (rst_n && drain_queue.size() > 0 && cycle - drain_queue[0].cycle > longint'(DrainLimit)) begin
      fail("boundary without drained");
      void'(drain_queue.pop_front());
    end

    // read before the write of the same cycle
    read_word = WordWidth'(random64(garbage_rng));
    if (bank_if.rd_en) begin
      count_reads++;
      if (bank_if.wr_en && (bank_if.wr_bank == bank_if.rd_bank) &&
          (bank_if.wr_addr == bank_if.rd_addr)) begin
        count_collisions++;
      end else begin
        read_word = memory[bank_if.rd_bank][bank_if.rd_addr];
      end
      if (rst_n) begin
        if (accepted_queue.size() == 0) begin
          fail($sformatf(
               "read of bank %0d word %0d without an accepted event",
               bank_if.rd_bank,
               bank_if.rd_addr
               ));
        end else begin
          op = accepted_queue.pop_front();
          if (op.bank != bank_if.rd_bank || op.word != bank_if.rd_addr) begin
            fail($sformatf(
                 "read of bank %0d word %0d, expected bank %0d word %0d",
                 bank_if.rd_bank,
                 bank_if.rd_addr,
                 op.bank,
                 op.word
                 ));
          end
          op.read_cycle   = cycle;
          op.hidden_write = 1'b0;
          flight_queue.push_back(op);
        end
      end
    end

    if (bank_if.wr_en) begin
      memory[bank_if.wr_bank][bank_if.wr_addr] = bank_if.wr_data;
      if (rst_n) begin
        if (flight_queue.size() == 0) begin
          fail($sformatf(
               "write of bank %0d word %0d without a read", bank_if.wr_bank, bank_if.wr_addr));
        end else begin
          int unsigned latency;
          int unsigned distance;
          op = flight_queue.pop_front();
          latency = int'(cycle - op.read_cycle);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (op.bank != bank_if.wr_bank || op.word != bank_if.wr_addr) begin
            fail($sformatf(
                 "write of bank %0d word %0d, expected bank %0d word %0d",
                 bank_if.wr_bank,
                 bank_if.wr_addr,
                 op.bank,
                 op.word
                 ));
          end
          if (op.epoch < closed_epoch) begin
            fail($sformatf("write of bank %0d word %0d after its slot drained", op.bank, op.word));
          end
          if (op.hidden_write) begin
            count_forwarded++;
          end
          // younger reads that could not see this write
          foreach (flight_queue[index]) begin
            if (flight_queue[index].bank == op.bank && flight_queue[index].word == op.word) begin
              distance = int'(flight_queue[index].read_cycle - op.read_cycle);
              flight_queue[index].hidden_write = 1'b1;
              if (distance > window_measured) window_measured = distance;
            end
          end
        end
      end
    end

    if (!rst_n) begin
      accepted_queue.delete();
      flight_queue.delete();
    end

    response_valid   <= {response_valid[BankReadLatency-2:0], bank_if.rd_en};
    response_data[0] <= read_word;
    for (int stage = 1; stage < BankReadLatency; stage++) begin
      response_data[stage] <= response_valid[stage-1] ? response_data[stage-1] :
          WordWidth'(random64(garbage_rng));
    end
    cycle <= cycle + 1;
    if (cycle > longint'(CycleLimit)) begin
      $display("FAIL accum: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // bank map stand-in, the next slot's context is given in the boundary cycle
  slot_context_t current_context;
  slot_context_t next_context;
  slot_context_t active_context;

  assign active_context = slot_if.boundary ? next_context : current_context;
  assign slot_if.in_slot = active_context.in_slot;
  assign slot_if.enable = active_context.enable;
  assign slot_if.length = active_context.length;
  assign slot_if.bank_valid = active_context.bank_valid;
  assign slot_if.bank = active_context.bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      current_context <= '0;
    end else if (slot_if.boundary) begin
      current_context <= next_context;
    end
  end

  // reference model, one input stage of its own
  logic                            model_valid;
  logic                            model_start;
  logic        [BinIndexWidth-1:0] model_bin;
  int unsigned                     epoch = 0;
  logic                            inject_random;
  report_t                         report_queue  [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= 1'b0;
      model_start <= 1'b0;
    end else begin
      model_valid <= evt_valid;
      model_start <= slot_start;
    end
    model_bin <= evt_bin;
  end

  function automatic void apply_event(bank_id_t bank, logic [BinIndexWidth-1:0] bin);
    bank_addr_t word = bin[BinIndexWidth-1:LaneWidth];
    int lane = int'(bin[LaneWidth-1:0]);
    word_t raw = expected[bank][word];
    data_t data;
    word_state_e state = model_decode(raw, data);
    report_t report;
    report.mem = mem_id_t'(bank);
    report.addr = ref_addr_t'(word);
    report.syndrome = model_syndrome(raw);
    case (state)
      WsClean, WsCorrected: begin
        logic [BinWidth-1:0] value = data[lane*BinWidth+:BinWidth];
        if (value == 12'hfff) begin
          count_saturated++;
        end else begin
          data[lane*BinWidth+:BinWidth] = value + 1'b1;
        end
        expected[bank][word] = model_encode(data, 1'b0);
        if (state == WsCorrected) begin
          report.err_class = ErrBankCe;
          report_queue.push_back(report);
        end
      end
      WsUncorrectable: begin
        expected[bank][word] = model_encode(raw[DataWidth-1:0], 1'b1);
        report.err_class = ErrBankUe;
        report_queue.push_back(report);
        count_poison++;
      end
      default: begin
        count_poison++;
      end
    endcase
  endfunction

  function automatic void inject(bank_id_t bank, bank_addr_t word, word_t flip);
    memory[bank][word]   = memory[bank][word] ^ flip;
    expected[bank][word] = expected[bank][word] ^ flip;
    count_injected++;
  endfunction

  function automatic word_t single_flip();
    return word_t'(1) << inject_below(WordWidth);
  endfunction

  function automatic word_t double_flip();
    int unsigned first = inject_below(WordWidth);
    int unsigned second = (first + 1 + inject_below(WordWidth - 1)) % WordWidth;
    return (word_t'(1) << first) | (word_t'(1) << second);
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      // writes issued before reset have landed, so the model restarts from the memory
      for (int bank = 0; bank < NumBankIds; bank++) begin
        for (int word = 0; word < BankWords; word++) begin
          expected[bank][word] = memory[bank][word];
        end
      end
      count_drain_lost += longint'(drain_queue.size());
      count_accepted = 0;
      count_poison   = 0;
      foreach (count_rejected[reason]) count_rejected[reason] = 0;
      report_queue.delete();
      drain_queue.delete();
    end else begin
      logic          boundary;
      slot_context_t context_now;

      // counters show every earlier event
      if (stat_if.accepted !== count_accepted[CounterWidth-1:0]) begin
        fail($sformatf("accepted %0d, expected %0d", stat_if.accepted, count_accepted));
      end
      for (int reason = 0; reason < NumRejectReasons; reason++) begin
        if (stat_if.rejected[reason] !== count_rejected[reason][CounterWidth-1:0]) begin
          fail($sformatf(
               "rejected[%0d] %0d, expected %0d",
               reason,
               stat_if.rejected[reason],
               count_rejected[reason]
               ));
        end
      end

      // reports in order
      if (err_if.valid) begin
        report_t seen;
        seen.err_class = err_if.err_class;
        seen.mem = err_if.mem;
        seen.addr = err_if.addr;
        seen.syndrome = err_if.syndrome;
        count_reports++;
        if (report_queue.size() == 0) begin
          fail($sformatf(
               "unexpected report class %0d bank %0d word %0d", seen.err_class, seen.mem, seen.addr
               ));
        end else begin
          report_t want;
          want = report_queue.pop_front();
          if (seen != want) begin
            fail($sformatf(
                 "report %0d/%0d/%0d/%h, expected %0d/%0d/%0d/%h",
                 seen.err_class,
                 seen.mem,
                 seen.addr,
                 seen.syndrome,
                 want.err_class,
                 want.mem,
                 want.addr,
                 want.syndrome
                 ));
          end
        end
      end

      // acceptance
      boundary = model_start && init_done;
      if (slot_if.boundary !== boundary) begin
        fail($sformatf("boundary %b, expected %b", slot_if.boundary, boundary));
      end
      context_now = boundary ? next_context : current_context;
      if (boundary) begin
        epoch++;
        count_boundaries++;
        drain_queue.push_back('{cycle: cycle, epoch: epoch});
      end
      if (model_valid) begin
        count_events++;
        if (!init_done || !context_now.in_slot) begin
          count_rejected[RejectNoSlot]++;
        end else if (!context_now.enable) begin
          count_rejected[RejectDisabled]++;
        end else if (!context_now.bank_valid) begin
          count_rejected[RejectNoBank]++;
        end else if (int'(model_bin) >= length_bins(context_now.length)) begin
          count_rejected[RejectRange]++;
        end else begin
          op_t op;
          count_accepted++;
          op.bank = context_now.bank;
          op.word = model_bin[BinIndexWidth-1:LaneWidth];
          op.epoch = epoch;
          op.read_cycle = 0;
          op.hidden_write = 1'b0;
          accepted_queue.push_back(op);
          last_touch[op.bank][op.word] = cycle;
          apply_event(op.bank, model_bin);
        end
      end

      // occasional error in a quiet word of the current bank
      if (inject_random && current_context.bank_valid && inject_below(300) == 0) begin
        bank_id_t    bank;
        bank_addr_t  word;
        int unsigned kind;
        bank = current_context.bank;
        word = bank_addr_t'(inject_below(8) + 256);
        kind = inject_below(20);
        if (cycle - last_touch[bank][word] > longint'(InjectQuiet)) begin
          if (kind < 14) begin
            inject(bank, word, single_flip());
          end else if (kind < 19) begin
            inject(bank, word, double_flip());
          end else begin
            data_t data;
            void'(model_decode(expected[bank][word], data));
            memory[bank][word]   = model_encode(data, 1'b1);
            expected[bank][word] = model_encode(data, 1'b1);
            count_injected++;
          end
        end
      end
    end
  end

  // drive helpers, each takes one cycle
  task automatic drive(logic valid, int unsigned bin, logic start = 1'b0);
    evt_valid  <= valid;
    evt_bin    <= valid ? BinIndexWidth'(bin) : BinIndexWidth'(random_below(4096));
    slot_start <= start;
    @(posedge clk);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) drive(1'b0, 0);
  endtask

  task automatic hit(bank_addr_t word, int unsigned lane, int unsigned count = 1);
    repeat (count) drive(1'b1, int'(word) * Lanes + lane);
  endtask

  function automatic slot_context_t make_context(bank_id_t bank, hist_len_e length = Len4096,
                                                 logic enable = 1'b1, logic bank_valid = 1'b1);
    slot_context_t value;
    value.in_slot = 1'b1;
    value.enable = enable;
    value.length = length;
    value.bank_valid = bank_valid;
    value.bank = bank;
    return value;
  endfunction

  // slot start in the next driven cycle, with or without an event
  task automatic start_slot(slot_context_t context_next, logic valid = 1'b0, int unsigned bin = 0);
    next_context <= context_next;
    drive(valid, bin, 1'b1);
  endtask

  task automatic compare_memory(string label);
    int unsigned mismatches = 0;
    for (int bank = 0; bank < NumBankIds; bank++) begin
      for (int word = 0; word < BankWords; word++) begin
        if (memory[bank][word] !== expected[bank][word]) begin
          mismatches++;
          if (mismatches <= 4) begin
            fail($sformatf(
                 "%s: bank %0d word %0d holds %h, expected %h",
                 label,
                 bank,
                 word,
                 memory[bank][word],
                 expected[bank][word]
                 ));
          end
        end
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d words differ", label, mismatches));
  endtask

  // pipeline empty, then every count, report and word compared
  task automatic settle(string label);
    idle(SettleCycles);
    @(negedge clk);
    if (stat_if.poison_hits !== count_poison[CounterWidth-1:0]) begin
      fail($sformatf("%s: poisoned hits %0d, expected %0d", label, stat_if.poison_hits, count_poison
           ));
    end
    if (report_queue.size() != 0) begin
      fail($sformatf("%s: %0d reports missing", label, report_queue.size()));
      report_queue.delete();
    end
    if (accepted_queue.size() != 0 || flight_queue.size() != 0) begin
      fail($sformatf(
           "%s: %0d events without read, %0d without write",
           label,
           accepted_queue.size(),
           flight_queue.size()
           ));
    end
    compare_memory(label);
    @(posedge clk);
  endtask

  task automatic preset(bank_id_t bank, bank_addr_t word, data_t data, logic poison = 1'b0);
    memory[bank][word]   = model_encode(data, poison);
    expected[bank][word] = model_encode(data, poison);
  endtask

  task automatic apply_reset(int unsigned cycles, logic init_after);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    count_resets++;
    repeat (cycles) drive(1'b1, random_below(4096), random_below(2) == 0);
    rst_n <= 1'b1;
    init_done <= init_after;
  endtask

  // cases
  task automatic case_start();
    apply_reset(3, 1'b0);
    // first cycle after reset, before initialization
    drive(1'b1, 7, 1'b1);
    drive(1'b1, 8);
    idle(2);
    @(negedge clk);
    if (count_rejected[RejectNoSlot] != 2) fail("events before initialization not rejected");
    @(posedge clk);
    hit(10'd3, 0, 5);
    init_done <= 1'b1;
    hit(10'd3, 1, 5);
    // boundary with an event in its own cycle
    start_slot(make_context(BankA), 1'b1, 12);
    hit(10'd3, 2, 3);
    settle("start");
    if (count_rejected[RejectNoSlot] != 12 || count_accepted != 4) begin
      fail($sformatf(
           "start: %0d no-slot rejects, %0d accepted", count_rejected[RejectNoSlot], count_accepted
           ));
    end
  endtask

  task automatic case_bursts();
    for (int unsigned length = 1; length <= BurstMax; length++) begin
      bank_addr_t word = bank_addr_t'(10 + length);
      hit(word, length % Lanes, length);
      idle(12);
      for (int unsigned index = 0; index < length; index++) begin
        hit(word, index % Lanes);
      end
      idle(3);
    end
    settle("bursts");
  endtask

  task automatic case_spacing();
    for (int unsigned gap = 1; gap <= BurstMax + 1; gap++) begin
      hit(10'd40, 1);
      for (int unsigned filler = 1; filler < gap; filler++) begin
        if (gap % 2 == 0) begin
          hit(bank_addr_t'(41 + filler), 0);
        end else begin
          idle(1);
        end
      end
      hit(10'd40, 1);
      idle(12);
    end
    settle("spacing");
  endtask

  task automatic case_alternating();
    for (int unsigned index = 0; index < 48; index++) begin
      hit((index % 2 == 0) ? 10'd60 : 10'd61, index % Lanes);
    end
    for (int unsigned index = 0; index < 48; index++) begin
      hit(bank_addr_t'(62 + index % 3), 2);
    end
    for (int unsigned index = 0; index < 48; index++) begin
      hit(((index / 2) % 2 == 0) ? 10'd66 : 10'd67, 3);
    end
    settle("alternating");
  endtask

  task automatic case_random(int unsigned cycles);
    int unsigned center = random_below(4096 - 16);
    for (int unsigned index = 0; index < cycles; index++) begin
      int unsigned bin = (random_below(2) == 0) ? center + random_below(12) : random_below(4096);
      if (index % 500 == 499) center = random_below(4096 - 16);
      drive(random_below(10) != 0, bin);
    end
    settle("random");
  endtask

  task automatic case_saturation();
    longint saturated = count_saturated;
    preset(BankA, 10'd80, {12'd4094, 12'd0, 12'd4095, 12'd4090});
    hit(10'd80, 0, 12);
    hit(10'd80, 1, 3);
    for (int unsigned index = 0; index < 6; index++) begin
      hit(10'd80, (index % 2 == 0) ? 3 : 0);
    end
    settle("saturation");
    if (count_saturated - saturated != 15) begin
      fail($sformatf("saturation: %0d saturated hits, expected 15", count_saturated - saturated));
    end
    if (expected[BankA][80][DataWidth-1:0] != {12'd4095, 12'd0, 12'd4095, 12'd4095}) begin
      fail("saturation: model word differs from the directed result");
    end
  endtask

  task automatic case_single_error();
    longint reports = count_reports;
    inject(BankA, 10'd90, word_t'(1) << 17);
    inject(BankA, 10'd91, word_t'(1) << 52);
    inject(BankA, 10'd92, word_t'(1) << 0);
    inject(BankA, 10'd93, word_t'(1) << 47);
    hit(10'd90, 1, 6);
    idle(4);
    hit(10'd91, 2, 3);
    hit(10'd92, 0);
    for (int unsigned index = 0; index < 10; index++) begin
      hit((index % 2 == 0) ? 10'd93 : 10'd94, 3);
    end
    settle("single error");
    if (count_reports - reports != 4) begin
      fail($sformatf("single error: %0d reports, expected 4", count_reports - reports));
    end
  endtask

  task automatic case_double_error();
    longint reports = count_reports;
    longint poison = count_poison;
    int unsigned hits = 0;
    for (int unsigned length = 1; length <= 10; length++) begin
      bank_addr_t word = bank_addr_t'(100 + length);
      inject(BankA, word, (word_t'(1) << length) | (word_t'(1) << (30 + length)));
      hit(word, length % Lanes, length);
      idle(12);
      hit(word, 0);
      hits += length + 1;
      idle(12);
    end
    inject(BankA, 10'd120, (word_t'(1) << 49) | (word_t'(1) << 53));
    hit(10'd120, 2, 5);
    hits += 5;
    settle("double error");
    if (count_reports - reports != 11 || count_poison - poison != longint'(hits)) begin
      fail($sformatf(
           "double error: %0d reports, %0d poisoned hits",
           count_reports - reports,
           count_poison - poison
           ));
    end
    for (int unsigned length = 1; length <= 10; length++) begin
      if (model_syndrome(memory[BankA][100+length]) != 7'h7f) begin
        fail($sformatf("double error: word %0d not poisoned", 100 + length));
      end
    end
  endtask

  task automatic case_poisoned();
    longint reports = count_reports;
    preset(BankA, 10'd130, DataWidth'(random64(stimulus_rng)), 1'b1);
    hit(10'd130, 1, 4);
    idle(10);
    hit(10'd130, 2);
    for (int unsigned index = 0; index < 8; index++) begin
      hit((index % 2 == 0) ? 10'd130 : 10'd131, 0);
    end
    settle("poisoned");
    if (count_reports != reports) fail("poisoned: a poisoned word was reported");
  endtask

  // boundaries with the last event of the ending slot 1 to 10 cycles back
  task automatic case_boundary();
    bank_id_t banks[4] = '{BankA, BankB, BankC, BankD};
    int unsigned current = 0;
    hit(10'd140, 2, 6);
    current = 1;
    start_slot(make_context(banks[current]), 1'b1, 140 * 4 + 2);
    hit(10'd140, 2, 7);
    idle(60);
    for (int unsigned distance = 1; distance <= BurstMax + 1; distance++) begin
      hit(10'd150, 1, 8);
      idle(distance - 1);
      current = (current + 1) % 4;
      start_slot(make_context(banks[current]), distance % 2 == 0, 150 * 4 + 1);
      hit(10'd150, 1, 10);
      idle(60);
    end
    current = (current + 1) % 4;
    start_slot(make_context(banks[current]));
    idle(70);
    settle("boundary");
  endtask

  task automatic case_rejects();
    longint accepted = count_accepted;
    longint rejected[NumRejectReasons];
    foreach (rejected[reason]) rejected[reason] = count_rejected[reason];

    // each reason alone
    start_slot(make_context(BankB, Len4096, 1'b0), 1'b1, 5);
    hit(10'd5, 0, 4);
    idle(64);
    start_slot(make_context(BankB, Len4096, 1'b1, 1'b0), 1'b1, 5);
    hit(10'd5, 0, 4);
    idle(64);
    start_slot(make_context(BankB, Len1024), 1'b1, 1023);
    drive(1'b1, 1024);
    drive(1'b1, 4095);
    drive(1'b1, 0);
    idle(64);
    start_slot(make_context(BankC, Len2048), 1'b1, 2047);
    drive(1'b1, 2048);
    idle(64);

    // priority among reasons
    start_slot(make_context(BankC, Len1024, 1'b0, 1'b0), 1'b1, 4000);
    idle(64);
    start_slot(make_context(BankC, Len1024, 1'b1, 1'b0), 1'b1, 4000);
    idle(64);

    // the boundary-cycle event takes the new context
    start_slot(make_context(BankD, Len4096));
    idle(64);
    drive(1'b1, 3000);
    start_slot(make_context(BankA, Len1024), 1'b1, 3000);
    drive(1'b1, 3000);
    idle(64);
    drive(1'b1, 3000);
    start_slot(make_context(BankB, Len4096), 1'b1, 3000);
    idle(64);
    drive(1'b1, 3001);
    start_slot(make_context(BankC, Len4096, 1'b0), 1'b1, 3001);
    idle(64);
    drive(1'b1, 3002);
    start_slot(make_context(BankC, Len4096), 1'b1, 3002);
    idle(64);
    drive(1'b1, 3003);
    start_slot(make_context(BankD, Len4096, 1'b1, 1'b0), 1'b1, 3003);
    idle(64);
    drive(1'b1, 3004);
    start_slot(make_context(BankA, Len4096), 1'b1, 3004);
    idle(64);

    // no slot while initialization is not done, a slot start then is no boundary
    init_done <= 1'b0;
    drive(1'b1, 9);
    start_slot(make_context(BankB, Len1024, 1'b0, 1'b0), 1'b1, 4000);
    drive(1'b1, 9);
    init_done <= 1'b1;
    drive(1'b1, 9);
    idle(2);
    settle("rejects");

    begin
      longint got[NumRejectReasons];
      longint want[NumRejectReasons] = '{2, 8, 8, 6};
      logic differ = count_accepted - accepted != 11;
      foreach (got[reason]) begin
        got[reason] = count_rejected[reason] - rejected[reason];
        differ = differ || (got[reason] != want[reason]);
      end
      if (differ) begin
        fail($sformatf(
             "rejects: accepted %0d, rejected %0d %0d %0d %0d",
             count_accepted - accepted,
             got[0],
             got[1],
             got[2],
             got[3]
             ));
      end
    end
  endtask

  task automatic case_reset();
    // in mid-burst, with a boundary in the pipeline
    hit(10'd200, 0, 3);
    start_slot(make_context(BankB), 1'b1, 800);
    hit(10'd200, 0, 4);
    apply_reset(2, 1'b1);
    // a slot start and an event in the first cycle after reset
    start_slot(make_context(BankC), 1'b1, 801);
    hit(10'd200, 1, 6);
    case_random(200);
    if (count_accepted == 0) fail("reset: nothing accepted after reset");

    hit(10'd201, 0, 5);
    apply_reset(4, 1'b0);
    drive(1'b1, 804);
    drive(1'b1, 805);
    idle(3);
    init_done <= 1'b1;
    drive(1'b1, 806);
    start_slot(make_context(BankA), 1'b1, 807);
    hit(10'd201, 3, 5);
    settle("reset");
    if (count_rejected[RejectNoSlot] != 3 || count_accepted < 6) begin
      fail($sformatf(
           "reset: %0d no-slot rejects, %0d accepted after the second reset",
           count_rejected[RejectNoSlot],
           count_accepted
           ));
    end
  endtask

  task automatic case_soak(int unsigned cycles);
    int unsigned next_boundary = 64 + random_below(300);
    int unsigned center = random_below(4096 - 16);
    bank_id_t banks[5] = '{BankA, BankB, BankC, BankD, 6'd17};
    inject_random = 1'b1;
    for (int unsigned index = 0; index < cycles; index++) begin
      int unsigned bin;
      logic valid = random_below(8) != 0;
      case (random_below(
          4
      ))
        0, 1: bin = center + random_below(8);
        2: bin = 1024 + random_below(32);
        default: bin = random_below(4096);
      endcase
      if (index % 700 == 699) center = random_below(4096 - 16);
      if (index == next_boundary) begin
        bank_id_t bank;
        int unsigned pick = random_below(20);
        do bank = banks[random_below(5)]; while (bank == current_context.bank);
        start_slot(make_context(bank, hist_len_e'(random_below(3)), pick != 0, pick != 1), valid,
                   bin);
        next_boundary = index + 64 + random_below(300);
      end else begin
        drive(valid, bin);
      end
    end
    inject_random = 1'b0;
    settle("soak");
  endtask

  initial begin
    automatic longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    stimulus_rng = seed;
    garbage_rng  = seed ^ 64'h5555;
    inject_rng   = seed ^ 64'haaaa;
    $display("seed %0d", seed);
    inject_random = 1'b0;
    rst_n = 1'b0;
    init_done = 1'b0;
    evt_valid = 1'b0;
    evt_bin = '0;
    slot_start = 1'b0;
    next_context = make_context(BankA);

    // random clean histogram words
    for (int bank = 0; bank < NumBankIds; bank++) begin
      for (int word = 0; word < BankWords; word++) begin
        memory[bank][word] = model_encode(DataWidth'(random64(stimulus_rng)), 1'b0);
        expected[bank][word] = memory[bank][word];
        last_touch[bank][word] = 0;
      end
    end

    @(posedge clk);
    case_start();
    case_bursts();
    case_spacing();
    case_alternating();
    case_random(3000);
    case_saturation();
    case_single_error();
    case_double_error();
    case_poisoned();
    case_boundary();
    case_rejects();
    case_reset();
    case_soak(SoakCycles);

    $display("events %0d, accepted %0d after the last reset, rejected %0d/%0d/%0d/%0d",
             count_events, count_accepted, count_rejected[RejectNoSlot],
             count_rejected[RejectDisabled], count_rejected[RejectNoBank],
             count_rejected[RejectRange]);
    $display("reads %0d, forwarded %0d, same-cycle read and write %0d, saturated hits %0d",
             count_reads, count_forwarded, count_collisions, count_saturated);
    $display("injected errors %0d, reports %0d, poisoned hits %0d after the last reset",
             count_injected, count_reports, count_poison);
    $display("read to write %0d to %0d cycles, forwarding window measured %0d", latency_min,
             latency_max, window_measured);
    $display("boundaries %0d, drained %0d, drain delay %0d to %0d cycles, resets %0d, cycles %0d",
             count_boundaries, count_drained, drain_min, drain_max, count_resets, cycle);
    // every older write not yet visible to a read must have been met in traffic
    if (window_measured != latency_max + BankWriteLatency - 1) begin
      fail($sformatf("window %0d, read to write %0d", window_measured, latency_max));
    end
    if (latency_min != latency_max) fail("read to write latency varies");
    if (count_collisions == 0) fail("no read met a write in its cycle");
    if (count_drained + count_drain_lost != count_boundaries) begin
      fail($sformatf(
           "%0d boundaries, %0d drained, %0d cut by reset",
           count_boundaries,
           count_drained,
           count_drain_lost
           ));
    end

    if (errors == 0) begin
      $display("PASS accum");
    end else begin
      $display("FAIL accum: %0d errors", errors);
      $fatal(1, "accum failed");
    end
    $finish;
  end

endmodule
