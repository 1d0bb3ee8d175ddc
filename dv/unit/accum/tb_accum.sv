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

  // the accept and reject counts follow the input stage by the two map stages
  localparam int unsigned MapStages = 2;
  localparam int unsigned DrainDelay = 10;
  localparam int unsigned TimeLimit = 32768;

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
    bin_map_t  bin_map;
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
  logic                           clk;
  logic                           rst_n;
  logic                           init_done;
  logic                           evt_valid;
  logic       [BinIndexWidth-1:0] evt_bin;
  fine_time_t                     evt_fine;
  logic                           slot_start;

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
      .evt_fine_i  (evt_fine),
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
  longint      count_rejected        [NumRejectReasons] = '{default: 0};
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
  longint      count_fine = 0;
  longint      count_zoom_coarse = 0;
  longint      count_fine_range = 0;
  longint      count_maps = 0;
  longint      count_edges           [               6] = '{default: 0};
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

  // the bin of the definition: a fine bin for a time inside the window with zoom on, otherwise
  // the coarse bin
  function automatic int unsigned reference_bin(int unsigned time_value, bin_map_t map,
                                                int unsigned length);
    int unsigned coarse_bins = 4096 / (1 << map.coarse);
    int unsigned fine_width = 1 << map.fine;
    int unsigned window = int'(map.window) - int'(map.window) % fine_width;
    int unsigned fine_bins = 0;
    if (map.zoom && length > coarse_bins) begin
      fine_bins = length - coarse_bins;
    end
    if (time_value >= window && (time_value - window) / fine_width < fine_bins) begin
      return coarse_bins + (time_value - window) / fine_width;
    end
    return time_value / 8 / (1 << map.coarse);
  endfunction

  function automatic int unsigned window_start(bin_map_t map);
    return int'(map.window) - int'(map.window) % (1 << map.fine);
  endfunction

  // first time past the fine region
  function automatic int unsigned window_end(bin_map_t map, int unsigned length);
    int unsigned coarse_bins = 4096 / (1 << map.coarse);
    int unsigned fine_bins = (map.zoom && length > coarse_bins) ? length - coarse_bins : 0;
    return window_start(map) + fine_bins * (1 << map.fine);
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
          if (op.epoch < closed_epoch) begin
            fail($sformatf("read of bank %0d word %0d after its slot drained", op.bank, op.word));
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
  assign slot_if.bin_map = active_context.bin_map;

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
  fine_time_t                      model_fine;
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
    model_bin  <= evt_bin;
    model_fine <= evt_fine;
  end

  // expected counts as they stood in the last cycles, the oldest first shown by the design
  longint history_accepted[MapStages];
  longint history_rejected[MapStages] [NumRejectReasons];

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
      for (int stage = 0; stage < MapStages; stage++) begin
        history_accepted[stage] = 0;
        foreach (count_rejected[reason]) history_rejected[stage][reason] = 0;
      end
      report_queue.delete();
      drain_queue.delete();
    end else begin
      logic          boundary;
      slot_context_t context_now;
      int unsigned   event_time;
      int unsigned   event_bin;

      // counters show every event that has left the map stages
      if (stat_if.accepted !== history_accepted[MapStages-1][CounterWidth-1:0]) begin
        fail($sformatf("accepted %0d, expected %0d", stat_if.accepted, history_accepted[MapStages-1]
             ));
      end
      for (int reason = 0; reason < NumRejectReasons; reason++) begin
        if (stat_if.rejected[reason] !== history_rejected[MapStages-1][reason][CounterWidth-1:0])
        begin
          fail($sformatf(
               "rejected[%0d] %0d, expected %0d",
               reason,
               stat_if.rejected[reason],
               history_rejected[MapStages-1][reason]
               ));
        end
      end
      for (int stage = MapStages - 1; stage > 0; stage--) begin
        history_accepted[stage] = history_accepted[stage-1];
        history_rejected[stage] = history_rejected[stage-1];
      end
      history_accepted[0] = count_accepted;
      foreach (count_rejected[reason]) history_rejected[0][reason] = count_rejected[reason];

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
      event_time = {model_bin, model_fine};
      event_bin  = reference_bin(event_time, context_now.bin_map, length_bins(context_now.length));
      if (model_valid) begin
        count_events++;
        if (!init_done || !context_now.in_slot) begin
          count_rejected[RejectNoSlot]++;
        end else if (!context_now.enable) begin
          count_rejected[RejectDisabled]++;
        end else if (!context_now.bank_valid) begin
          count_rejected[RejectNoBank]++;
        end else if (event_bin >= length_bins(context_now.length)) begin
          count_rejected[RejectRange]++;
          if (context_now.bin_map.zoom && event_time >= window_start(context_now.bin_map)) begin
            count_fine_range++;
          end
        end else begin
          op_t op;
          count_accepted++;
          if (event_bin >= 4096 / (1 << context_now.bin_map.coarse)) begin
            count_fine++;
          end else if (context_now.bin_map.zoom) begin
            count_zoom_coarse++;
          end
          op.bank = context_now.bank;
          op.word = bank_addr_t'(event_bin / Lanes);
          op.epoch = epoch;
          op.read_cycle = 0;
          op.hidden_write = 1'b0;
          accepted_queue.push_back(op);
          last_touch[op.bank][op.word] = cycle;
          apply_event(op.bank, BinIndexWidth'(event_bin));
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

  // drive helpers, each takes one cycle; the fine time is random unless given
  task automatic drive(logic valid, int unsigned bin, logic start = 1'b0);
    evt_valid  <= valid;
    evt_bin    <= valid ? BinIndexWidth'(bin) : BinIndexWidth'(random_below(4096));
    evt_fine   <= fine_time_t'(random_below(8));
    slot_start <= start;
    @(posedge clk);
  endtask

  task automatic drive_time(logic valid, int unsigned time_value, logic start = 1'b0);
    evt_valid <= valid;
    {evt_bin, evt_fine} <= valid ? evt_time_t'(time_value) : evt_time_t'(random_below(TimeLimit));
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
                                                 logic enable = 1'b1, logic bank_valid = 1'b1,
                                                 bin_map_t bin_map = BinMapReset);
    slot_context_t value;
    value.in_slot = 1'b1;
    value.enable = enable;
    value.length = length;
    value.bank_valid = bank_valid;
    value.bank = bank;
    value.bin_map = bin_map;
    return value;
  endfunction

  function automatic bin_map_t make_map(int unsigned coarse, logic zoom, int unsigned fine,
                                        int unsigned window);
    bin_map_t value;
    value.coarse = map_shift_t'(coarse);
    value.zoom   = zoom;
    value.fine   = map_shift_t'(fine);
    value.window = evt_time_t'(window);
    return value;
  endfunction

  function automatic bin_map_t random_map();
    return
        make_map(random_below(4), random_below(4) != 0, random_below(4), random_below(TimeLimit));
  endfunction

  // slot start in the next driven cycle, with or without an event
  task automatic start_slot(slot_context_t context_next, logic valid = 1'b0, int unsigned bin = 0);
    next_context <= context_next;
    drive(valid, bin, 1'b1);
  endtask

  task automatic start_slot_time(slot_context_t context_next, logic valid, int unsigned time_value);
    next_context <= context_next;
    count_maps++;
    drive_time(valid, time_value, 1'b1);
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

  // the reference against values worked by hand from the definition
  task automatic case_map_reference();
    bin_map_t wide = make_map(1, 1'b1, 0, 10000);
    bin_map_t coarse = make_map(2, 1'b0, 3, 777);
    bin_map_t no_fine = make_map(0, 1'b1, 1, 100);
    bin_map_t unaligned = make_map(1, 1'b1, 2, 10003);
    int unsigned checks[10][4] = '{
        '{0, 9999, 4096, 624},
        '{0, 10000, 4096, 2048},
        '{0, 12047, 4096, 4095},
        '{0, 12048, 4096, 753},
        '{1, 32767, 1024, 1023},
        '{2, 8192, 1024, 1024},
        '{3, 9999, 4096, 624},
        '{3, 10003, 4096, 2048},
        '{3, 10004, 4096, 2049},
        '{3, 18191, 4096, 4095}
    };
    foreach (checks[index]) begin
      bin_map_t map;
      int unsigned bin;
      case (checks[index][0])
        0: map = wide;
        1: map = coarse;
        2: map = no_fine;
        default: map = unaligned;
      endcase
      bin = reference_bin(checks[index][1], map, checks[index][2]);
      if (bin != checks[index][3]) begin
        fail(
            $sformatf(
            "reference: time %0d gives bin %0d, worked %0d", checks[index][1], bin, checks[index][3]
            ));
      end
    end
  endtask

  // a time of the fine region by fine bin index, or a random time where the region has none
  function automatic int unsigned fine_time(bin_map_t map, hist_len_e length, int unsigned index);
    int unsigned start = window_start(map) + index * (1 << map.fine);
    if (start < window_end(map, length_bins(length)) && start < TimeLimit) begin
      return start + random_below(1 << map.fine);
    end
    return random_below(TimeLimit);
  endfunction

  // every length, coarse width and fine width: the window edges, both ends of the range and
  // unaligned window starts, zoom off, and maps without a fine region
  task automatic case_map_edges();
    bank_id_t banks[4] = '{BankA, BankB, BankC, BankD};
    int unsigned slot_index = 0;
    for (int unsigned length = 0; length < 3; length++) begin
      for (int unsigned coarse = 0; coarse < 4; coarse++) begin
        for (int unsigned fine = 0; fine < 4; fine++) begin
          for (int unsigned variant = 0; variant < 3; variant++) begin
            bin_map_t map;
            int unsigned mask = (1 << fine) - 1;
            int unsigned window;
            int unsigned first;
            int unsigned last;
            int unsigned times[$];
            if (variant == 1) begin
              window = TimeLimit - 1 - random_below(64);
            end else begin
              window = random_below(TimeLimit) & ~mask;
              if (mask != 0) window = window | (1 + random_below(mask));
            end
            map   = make_map(coarse, variant != 2, fine, window);
            first = window_start(map);
            last  = window_end(map, length_bins(hist_len_e'(length)));
            times.push_back(0);
            times.push_back(TimeLimit - 1);
            count_edges[4]++;
            count_edges[5]++;
            if (first > 0) begin
              times.push_back(first - 1);
              count_edges[0]++;
            end
            times.push_back(first);
            times.push_back(window);
            count_edges[1]++;
            if (window > 0) times.push_back(window - 1);
            if (last > first && last - 1 < TimeLimit) begin
              times.push_back(last - 1);
              count_edges[2]++;
            end
            if (last > first && last < TimeLimit) begin
              times.push_back(last);
              count_edges[3]++;
            end
            repeat (3) times.push_back(random_below(TimeLimit));
            start_slot_time(make_context(banks[slot_index%4], hist_len_e'(length), 1'b1, 1'b1, map),
                            1'b1, times[0]);
            foreach (times[index]) begin
              if (index > 0) drive_time(1'b1, times[index]);
            end
            idle(64 - times.size());
            slot_index++;
          end
        end
      end
    end
    settle("map edges");
  endtask

  // random maps and lengths, with events in and around the window
  task automatic case_map_random(int unsigned slots);
    bank_id_t banks[4] = '{BankA, BankB, BankC, BankD};
    for (int unsigned slot_index = 0; slot_index < slots; slot_index++) begin
      bin_map_t map = random_map();
      hist_len_e length = hist_len_e'(random_below(3));
      int unsigned cycles = 64 + random_below(100);
      start_slot_time(make_context(banks[slot_index%4], length, 1'b1, 1'b1, map), 1'b1, fine_time(
                      map, length, random_below(4096)));
      for (int unsigned index = 1; index < cycles; index++) begin
        int unsigned pick = random_below(8);
        logic valid = random_below(8) != 0;
        if (pick < 4) begin
          drive_time(valid, fine_time(map, length, random_below(64)));
        end else if (pick < 6) begin
          drive_time(valid, window_start(map) + random_below(64) - 32);
        end else begin
          drive_time(valid, random_below(TimeLimit));
        end
      end
    end
    settle("map random");
  endtask

  // map changes at boundaries, with full-rate bursts to one fine word up to the boundary and
  // events in the boundary cycle mapped with the new map
  task automatic case_map_boundary();
    bank_id_t banks[4] = '{BankA, BankB, BankC, BankD};
    bin_map_t map = make_map(1, 1'b1, 0, 4000);
    hist_len_e length = Len4096;
    start_slot_time(make_context(banks[0], length, 1'b1, 1'b1, map), 1'b0, 0);
    idle(63);
    for (int unsigned pair = 0; pair < 3 * (BurstMax + 1); pair++) begin
      int unsigned distance = 1 + pair % (BurstMax + 1);
      int unsigned word = random_below(16);
      bin_map_t next_map = (pair % 3 == 0) ? BinMapReset : random_map();
      hist_len_e next_length = hist_len_e'(random_below(3));
      next_map.zoom = next_map.zoom || (pair % 3 == 1);
      for (int unsigned index = 0; index < 8; index++) begin
        drive_time(1'b1, fine_time(map, length, word * Lanes + index % Lanes));
      end
      idle(distance - 1);
      start_slot_time(make_context(banks[(pair+1)%4], next_length, 1'b1, 1'b1, next_map),
                      distance % 2 == 0 || pair % 5 == 0, fine_time(map, length, word * Lanes));
      for (int unsigned index = 0; index < 10; index++) begin
        if (index % 2 == 0) begin
          drive_time(1'b1, fine_time(map, length, word * Lanes + index % Lanes));
        end else begin
          drive_time(1'b1, fine_time(next_map, next_length, word * Lanes + index % Lanes));
        end
      end
      idle(54);
      map = next_map;
      length = next_length;
    end
    start_slot(make_context(banks[0]));
    idle(70);
    settle("map boundary");
  endtask

  task automatic case_soak(int unsigned cycles);
    int unsigned next_boundary = 64 + random_below(300);
    int unsigned center = random_below(4096 - 16);
    bank_id_t banks[5] = '{BankA, BankB, BankC, BankD, 6'd17};
    bin_map_t map = BinMapReset;
    hist_len_e length = Len4096;
    inject_random = 1'b1;
    for (int unsigned index = 0; index < cycles; index++) begin
      int unsigned bin;
      logic valid = random_below(8) != 0;
      logic in_window = map.zoom && random_below(3) == 0;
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
        map = (random_below(2) == 0) ? BinMapReset : random_map();
        length = hist_len_e'(random_below(3));
        start_slot(make_context(bank, length, pick != 0, pick != 1, map), valid, bin);
        next_boundary = index + 64 + random_below(300);
      end else if (in_window) begin
        drive_time(valid, fine_time(map, length, random_below(16)));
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
    evt_fine = '0;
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
    case_map_reference();
    case_map_edges();
    case_map_random(120);
    case_map_boundary();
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
    $display("maps %0d, fine bins %0d, coarse bins with zoom %0d, range rejects at or past W %0d",
             count_maps, count_fine, count_zoom_coarse, count_fine_range);
    $display("edges: W-1 %0d, W %0d, last %0d, one past %0d, time 0 %0d, time 32767 %0d",
             count_edges[0], count_edges[1], count_edges[2], count_edges[3], count_edges[4],
             count_edges[5]);
    if (count_fine == 0 || count_zoom_coarse == 0 || count_fine_range == 0) begin
      fail("a map case was never reached");
    end
    foreach (count_edges[index]) begin
      if (count_edges[index] == 0) fail($sformatf("window edge %0d never driven", index));
    end
    if (drain_min != DrainDelay || drain_max != DrainDelay) begin
      fail($sformatf("drain delay %0d to %0d, expected %0d", drain_min, drain_max, DrainDelay));
    end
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
