module tb_ref_store;
  import pcs_pkg::*;

  localparam int unsigned CycleLimit = 400_000;
  localparam int unsigned NumChannels = 16;
  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned NumClients = 4;
  localparam int unsigned ClientReadout = 0;
  localparam int unsigned ClientApb = 1;
  localparam int unsigned ClientScrub = 2;
  localparam int unsigned ClientTte = 3;
  localparam int unsigned HotWords = 6;
  localparam int unsigned RandomCycles = 30_000;
  localparam int unsigned StressCycles = 6_000;
  localparam int unsigned StormWrites = 300;
  localparam int unsigned StormReads = 9;
  localparam int unsigned StormReadGap = 97;

  logic clk;
  logic rst_n;
  int unsigned cycles;
  int unsigned errors;

  pcs_ref_if client_bus[NumClients] ();
  pcs_inject_if inject ();
  pcs_err_if err_bus ();
  pcs_seg_if seg_bus ();

  // no transparent test in this bench, the segment stays unlocked
  assign seg_bus.lock = 1'b0;
  assign seg_bus.segment = '0;
  assign seg_bus.copy = 1'b0;
  assign seg_bus.restore = 1'b0;
  logic init_done;

  pcs_ref_store #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .readout_port(client_bus[ClientReadout]),
      .apb_port    (client_bus[ClientApb]),
      .scrub_port  (client_bus[ClientScrub]),
      .tte_port    (client_bus[ClientTte]),
      .inject      (inject),
      .err         (err_bus),
      .seg         (seg_bus),
      .init_done_o (init_done)
  );

  tb_ref_client u_readout (
      .clk_i (clk),
      .rst_ni(rst_n),
      .now_i (cycles),
      .port  (client_bus[ClientReadout])
  );

  tb_ref_client u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .now_i (cycles),
      .port  (client_bus[ClientApb])
  );

  tb_ref_client u_scrub (
      .clk_i (clk),
      .rst_ni(rst_n),
      .now_i (cycles),
      .port  (client_bus[ClientScrub])
  );

  tb_ref_client u_tte (
      .clk_i (clk),
      .rst_ni(rst_n),
      .now_i (cycles),
      .port  (client_bus[ClientTte])
  );

  // port view for the scoreboard
  logic [NumClients-1:0] rd_req;
  logic [NumClients-1:0] rd_gnt;
  ref_addr_t rd_addr[NumClients];
  logic [NumClients-1:0] wr_req;
  logic [NumClients-1:0] wr_gnt;
  logic [NumClients-1:0] wr_drop;
  logic [NumClients-1:0] wr_cond;
  ref_addr_t wr_addr[NumClients];
  word_t wr_word[NumClients];
  logic [NumClients-1:0] rsp_valid;
  word_t rsp_word[NumClients];
  data_t rsp_data[NumClients];
  word_state_e rsp_state[NumClients];
  check_t rsp_syndrome[NumClients];

  for (genvar client = 0; client < NumClients; client++) begin : g_view
    assign rd_req[client] = client_bus[client].rd_req;
    assign rd_gnt[client] = client_bus[client].rd_gnt;
    assign rd_addr[client] = client_bus[client].rd_addr;
    assign wr_req[client] = client_bus[client].wr_req;
    assign wr_gnt[client] = client_bus[client].wr_gnt;
    assign wr_drop[client] = client_bus[client].wr_drop;
    assign wr_cond[client] = client_bus[client].wr_cond;
    assign wr_addr[client] = client_bus[client].wr_addr;
    assign wr_word[client] = client_bus[client].wr_word;
    assign rsp_valid[client] = client_bus[client].rsp_valid;
    assign rsp_word[client] = client_bus[client].rsp_word;
    assign rsp_data[client] = client_bus[client].rsp_data;
    assign rsp_state[client] = client_bus[client].rsp_state;
    assign rsp_syndrome[client] = client_bus[client].rsp_syndrome;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("FAIL ref_store: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("error at cycle %0d: %s", cycles, message);
    end
  endfunction

  // code of the store, written from the check matrix
  function automatic check_t syndrome_of(word_t word, ref_addr_t addr);
    check_t syndrome;
    syndrome = word[WordWidth-1:DataWidth];
    for (int unsigned index = 0; index < DataWidth; index++) begin
      if (word[index]) begin
        syndrome = syndrome ^ pcs_secded_pkg::DataColumns[index];
      end
    end
    for (int unsigned index = 0; index < RefAddrWidth; index++) begin
      if (addr[index]) begin
        syndrome = syndrome ^ pcs_secded_pkg::AddrColumns[index];
      end
    end
    return syndrome;
  endfunction

  function automatic word_t encode(data_t data, ref_addr_t addr);
    word_t word;
    word = {check_t'(0), data};
    word[WordWidth-1:DataWidth] = syndrome_of(word, addr);
    return word;
  endfunction

  function automatic void decode(word_t word, ref_addr_t addr, output data_t data,
                                 output word_state_e state, output check_t syndrome);
    syndrome = syndrome_of(word, addr);
    data = word[DataWidth-1:0];
    state = WsUncorrectable;
    if (syndrome == '0) begin
      state = WsClean;
    end else if (syndrome == PoisonSyndrome) begin
      state = WsPoisoned;
    end else if ($onehot(syndrome)) begin
      state = WsCorrected;
    end else begin
      for (int unsigned index = 0; index < DataWidth; index++) begin
        if (syndrome == pcs_secded_pkg::DataColumns[index]) begin
          data[index] = !data[index];
          state = WsCorrected;
        end
      end
    end
  endfunction

  function automatic string response_name(word_t word, word_t old_word, word_t new_word);
    if (word == new_word) begin
      return "new";
    end
    return (word == old_word) ? "old" : "other";
  endfunction

  function automatic data_t random_data();
    return data_t'({$urandom(), $urandom()});
  endfunction

  // a written word, now and then with one or two flipped bits or poisoned
  function automatic word_t random_word(ref_addr_t addr);
    word_t word;
    int unsigned roll;
    int unsigned first;
    int unsigned second;
    word   = encode(random_data(), addr);
    roll   = $urandom_range(0, 99);
    first  = $urandom_range(0, WordWidth - 1);
    second = (first + $urandom_range(1, WordWidth - 1)) % WordWidth;
    if (roll < 5) begin
      word[first] = !word[first];
    end else if (roll < 8) begin
      word[first]  = !word[first];
      word[second] = !word[second];
    end else if (roll < 10) begin
      word[WordWidth-1:DataWidth] = word[WordWidth-1:DataWidth] ^ PoisonSyndrome;
    end
    return word;
  endfunction

  // memory model and expectations
  word_t model[Words];
  word_t expected_word[NumClients][$];
  ref_addr_t expected_addr[NumClients][$];
  int unsigned expected_cycle[NumClients][$];
  ref_addr_t report_addr[$];
  check_t report_syndrome[$];
  err_class_e report_class[$];
  logic watch_valid;
  ref_addr_t watch_addr;
  logic watch_dirty;

  // injection, driven as the register block would
  logic read_arm;
  logic write_arm;
  ref_addr_t inject_addr;
  word_t inject_mask;
  logic read_used;
  logic write_used;
  int unsigned read_fired_count;
  int unsigned write_fired_count;

  assign inject.ref_rd_arm = read_arm;
  assign inject.ref_wr_arm = write_arm;
  assign inject.ref_addr = inject_addr;
  assign inject.ref_mask = inject_mask;
  assign inject.bank_wr_arm = 1'b0;
  assign inject.bank_rd_arm = 1'b0;
  assign inject.bank_sel = '0;
  assign inject.bank_addr = '0;
  assign inject.bank_mask = '0;

  // measurements
  int unsigned responses_checked;
  int unsigned reports_checked;
  int unsigned drops_seen;
  int unsigned cond_writes_seen;
  int unsigned last_read_grant[NumClients];
  int unsigned last_write_grant[NumClients];
  logic last_drop;
  word_t last_response[NumClients];

  function automatic void reset_model();
    for (int unsigned addr = 0; addr < Words; addr++) begin
      model[addr] = encode('0, ref_addr_t'(addr));
    end
    for (int unsigned client = 0; client < NumClients; client++) begin
      expected_word[client].delete();
      expected_addr[client].delete();
      expected_cycle[client].delete();
    end
    report_addr.delete();
    report_syndrome.delete();
    report_class.delete();
    watch_valid = 1'b0;
    watch_dirty = 1'b0;
    read_used   = 1'b0;
    write_used  = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_arm  <= 1'b0;
      write_arm <= 1'b0;
    end else begin
      if (inject.ref_rd_fired) begin
        read_fired_count++;
        read_arm <= 1'b0;
      end
      if (inject.ref_wr_fired) begin
        write_fired_count++;
        write_arm <= 1'b0;
      end
    end
  end

  // scoreboard: responses, then reads granted this cycle, then writes granted this cycle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (rsp_valid[client]) begin
          word_t word;
          ref_addr_t addr;
          int unsigned granted;
          data_t data;
          word_state_e state;
          check_t syndrome;
          if (expected_word[client].size() == 0) begin
            fail($sformatf("client %0d response without a read", client));
          end else begin
            word = expected_word[client].pop_front();
            addr = expected_addr[client].pop_front();
            granted = expected_cycle[client].pop_front();
            decode(word, addr, data, state, syndrome);
            responses_checked++;
            last_response[client] = rsp_word[client];
            if (cycles - granted != RefReadLatency) begin
              fail($sformatf(
                   "client %0d response %0d cycles after its grant", client, cycles - granted));
            end
            if (rsp_word[client] !== word || rsp_data[client] !== data ||
                rsp_state[client] !== state || rsp_syndrome[client] !== syndrome) begin
              fail($sformatf(
                   "client %0d word %0d: %h %h %0d %h, expected %h %h %0d %h",
                   client,
                   addr,
                   rsp_word[client],
                   rsp_data[client],
                   rsp_state[client],
                   rsp_syndrome[client],
                   word,
                   data,
                   state,
                   syndrome
                   ));
            end
            if (client != ClientTte && state inside {WsCorrected, WsUncorrectable, WsPoisoned}) begin
              report_addr.push_back(addr);
              report_syndrome.push_back(syndrome);
              report_class.push_back((state == WsCorrected) ? ErrRefCe : ErrRefUe);
            end
          end
        end
      end

      if (err_bus.valid) begin
        reports_checked++;
        if (report_addr.size() == 0) begin
          fail($sformatf("report class %0d word %0d not expected", err_bus.err_class, err_bus.addr
               ));
        end else begin
          ref_addr_t addr;
          check_t syndrome;
          err_class_e class_code;
          addr = report_addr.pop_front();
          syndrome = report_syndrome.pop_front();
          class_code = report_class.pop_front();
          if (err_bus.addr !== addr || err_bus.syndrome !== syndrome ||
              err_bus.err_class !== class_code || err_bus.mem !== MemIdRef) begin
            fail($sformatf(
                 "report %0d mem %0d word %0d syndrome %h, expected %0d word %0d %h",
                 err_bus.err_class,
                 err_bus.mem,
                 err_bus.addr,
                 err_bus.syndrome,
                 class_code,
                 addr,
                 syndrome
                 ));
          end
        end
      end

      for (int unsigned client = 0; client < NumClients; client++) begin
        if (rd_req[client] && rd_gnt[client]) begin
          word_t word;
          word = model[rd_addr[client]];
          if (read_arm && !read_used && rd_addr[client] == inject_addr) begin
            word = word ^ inject_mask;
            read_used = 1'b1;
          end
          expected_word[client].push_back(word);
          expected_addr[client].push_back(rd_addr[client]);
          expected_cycle[client].push_back(cycles);
          last_read_grant[client] = cycles;
          if (client == ClientScrub) begin
            watch_valid = 1'b1;
            watch_addr  = rd_addr[client];
            watch_dirty = 1'b0;
            for (int unsigned writer = 0; writer < NumClients; writer++) begin
              if (wr_req[writer] && wr_addr[writer] == watch_addr) begin
                watch_dirty = 1'b1;
              end
            end
          end
        end
      end

      for (int unsigned client = 0; client < NumClients; client++) begin
        if (wr_req[client] && wr_gnt[client]) begin
          logic  drop;
          word_t word;
          drop = 1'b0;
          last_write_grant[client] = cycles;
          if (client == ClientScrub && wr_cond[client]) begin
            drop = !watch_valid || watch_dirty || (watch_addr != wr_addr[client]);
            cond_writes_seen++;
            last_drop = drop;
          end
          if (wr_drop[client] !== drop) begin
            fail($sformatf(
                 "client %0d write of word %0d drop %0d, expected %0d",
                 client,
                 wr_addr[client],
                 wr_drop[client],
                 drop
                 ));
          end
          if (drop) begin
            drops_seen++;
          end else begin
            word = wr_word[client];
            if (write_arm && !write_used && wr_addr[client] == inject_addr) begin
              word = word ^ inject_mask;
              write_used = 1'b1;
            end
            model[wr_addr[client]] = word;
            if (watch_valid && wr_addr[client] == watch_addr) begin
              watch_dirty = 1'b1;
            end
          end
        end else if (wr_drop[client]) begin
          fail($sformatf("client %0d drop without a grant", client));
        end
      end
    end
  end

  // reads granted while a write to their word was waiting
  int unsigned overtakes;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned reader = 0; reader < NumClients; reader++) begin
        for (int unsigned writer = 0; writer < NumClients; writer++) begin
          if (rd_req[reader] && rd_gnt[reader] && wr_req[writer] &&
              wr_addr[writer] == rd_addr[reader]) begin
            overtakes++;
            break;
          end
        end
      end
    end
  end

  // sequence helpers, driven on the falling edge
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    while ((u_readout.pending() + u_apb.pending() + u_scrub.pending() + u_tte.pending()) > 0 &&
           guard < 100_000) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(RefReadLatency + 4);
  endtask

  function automatic void set_modes(bit apb_serial, bit scrub_back);
    u_readout.serial = 1'b0;
    u_readout.write_back = 1'b0;
    u_apb.serial = apb_serial;
    u_apb.write_back = 1'b0;
    u_scrub.serial = scrub_back;
    u_scrub.write_back = scrub_back;
    u_tte.serial = 1'b0;
    u_tte.write_back = 1'b0;
  endfunction

  function automatic ref_addr_t hot_addr(int unsigned index);
    return ref_addr_t'(5170 + 1021 * index);
  endfunction

  function automatic ref_addr_t pick_addr();
    if ($urandom_range(0, 1) == 0) begin
      return hot_addr($urandom_range(0, HotWords - 1));
    end
    return ref_addr_t'($urandom_range(0, Words - 1));
  endfunction

  function automatic void queue_on(int unsigned client, bit write, ref_addr_t addr, word_t word,
                                   int unsigned start);
    case (client)
      ClientReadout: u_readout.queue(write, 1'b0, addr, word, start);
      ClientApb: u_apb.queue(write, 1'b0, addr, word, start);
      ClientScrub: u_scrub.queue(write, 1'b0, addr, word, start);
      default: u_tte.queue(write, 1'b0, addr, word, start);
    endcase
  endfunction

  function automatic int unsigned longest_wait_of(int unsigned client);
    case (client)
      ClientReadout: return u_readout.longest_wait;
      ClientApb: return u_apb.longest_wait;
      ClientScrub: return u_scrub.longest_wait;
      default: return u_tte.longest_wait;
    endcase
  endfunction

  task automatic reset_and_init(output int unsigned init_cycles);
    int unsigned start;
    @(negedge clk);
    rst_n = 1'b0;
    u_readout.flush();
    u_apb.flush();
    u_scrub.flush();
    u_tte.flush();
    wait_cycles(3);
    reset_model();
    rst_n = 1'b1;
    start = cycles;
    // reads queued from the first cycle after reset wait for the clear
    u_readout.queue(1'b0, 1'b0, hot_addr(0), '0, 0);
    u_apb.queue(1'b0, 1'b0, hot_addr(1), '0, 0);
    while (!init_done && cycles - start < 2 * Words) begin
      @(negedge clk);
      if (!init_done && (rd_gnt != '0)) begin
        fail("read granted during initialization");
      end
    end
    init_cycles = cycles - start;
    wait_quiet();
    u_readout.longest_wait = 0;
    u_apb.longest_wait = 0;
    u_scrub.longest_wait = 0;
    u_tte.longest_wait = 0;
  endtask

  initial begin
    int unsigned init_cycles;
    int unsigned clean_words;
    int unsigned wait_readout;
    int unsigned wait_apb;
    int unsigned wait_scrub;
    int unsigned wait_tte;
    int unsigned reset_at;

    read_arm = 1'b0;
    write_arm = 1'b0;
    inject_addr = '0;
    inject_mask = '0;
    read_fired_count = 0;
    write_fired_count = 0;
    set_modes(1'b1, 1'b0);
    reset_model();
    rst_n = 1'b0;
    wait_cycles(4);

    // initialization clear, then every word reads back as the encoding of zero
    reset_and_init(init_cycles);
    $display("ref_store: init_done %0d cycles after reset for %0d words", init_cycles, Words);
    if (init_cycles > Words + 32) begin
      fail($sformatf("initialization took %0d cycles", init_cycles));
    end
    for (int unsigned addr = 0; addr < Words; addr++) begin
      u_readout.queue(1'b0, 1'b0, ref_addr_t'(addr), '0, 0);
    end
    clean_words = responses_checked;
    wait_quiet();
    clean_words = responses_checked - clean_words;
    $display("ref_store: %0d words read back after the clear", clean_words);
    if (clean_words != Words) begin
      fail($sformatf("%0d words read back after the clear", clean_words));
    end

    // apb write against readout read of one word at offsets -3 to +6
    for (int offset = -3; offset <= 6; offset++) begin
      int unsigned base;
      word_t old_word;
      word_t new_word;
      ref_addr_t addr;
      addr = hot_addr(2);
      old_word = model[addr];
      new_word = encode(random_data(), addr);
      base = cycles + 8;
      u_apb.queue(1'b1, 1'b0, addr, new_word, base);
      u_readout.queue(1'b0, 1'b0, addr, '0, 32'(int'(base) + offset));
      wait_quiet();
      $display("ref_store: offset %0d write granted %0d read granted %0d, read saw %s", offset,
               int'(last_write_grant[ClientApb]) - int'(base),
               int'(last_read_grant[ClientReadout]) - int'(base), response_name(
               last_response[ClientReadout], old_word, new_word));
      if (last_response[ClientReadout] != ((offset < 0) ? old_word : new_word)) begin
        fail($sformatf(
             "offset %0d: read did not see the %s value", offset, (offset < 0) ? "old" : "new"));
      end
    end

    // scrub write-back racing an apb write at offsets -3 to +9 from the scrub read
    set_modes(1'b1, 1'b1);
    for (int offset = -3; offset <= 9; offset++) begin
      int unsigned base;
      word_t apb_word;
      ref_addr_t addr;
      addr = hot_addr(3);
      apb_word = encode(random_data(), addr);
      base = cycles + 8;
      u_scrub.queue(1'b0, 1'b0, addr, '0, base);
      u_apb.queue(1'b1, 1'b0, addr, apb_word, 32'(int'(base) + offset));
      wait_quiet();
      u_readout.queue(1'b0, 1'b0, addr, '0, 0);
      wait_quiet();
      $display("ref_store: offset %0d scrub read %0d apb write %0d write-back %0d %s", offset,
               int'(last_read_grant[ClientScrub]) - int'(base),
               int'(last_write_grant[ClientApb]) - int'(base),
               int'(last_write_grant[ClientScrub]) - int'(base), last_drop ? "dropped" : "written");
      if (last_response[ClientReadout] != apb_word) begin
        fail($sformatf("offset %0d: apb write lost to the scrub write-back", offset));
      end
    end

    // one word written in every cycle by each other write client while one client reads it
    set_modes(1'b0, 1'b0);
    begin
      ref_addr_t   addr;
      int unsigned start;
      int unsigned storm_wait;
      int unsigned storm_overtakes;
      int unsigned storm_responses;
      storm_wait = 0;
      addr = hot_addr(5);
      for (int unsigned reader = 0; reader < NumClients; reader++) begin
        u_readout.longest_wait = 0;
        u_apb.longest_wait = 0;
        u_scrub.longest_wait = 0;
        u_tte.longest_wait = 0;
        storm_overtakes = overtakes;
        storm_responses = responses_checked;
        start = cycles + 8;
        for (int unsigned index = 0; index < StormWrites; index++) begin
          for (int unsigned writer = ClientApb; writer < NumClients; writer++) begin
            if (writer != reader) begin
              queue_on(writer, 1'b1, addr, encode(random_data(), addr), start);
            end
          end
        end
        for (int unsigned read = 0; read < StormReads; read++) begin
          queue_on(reader, 1'b0, addr, '0, start + 2 + read * StormReadGap);
        end
        wait_quiet();
        $display(
            "ref_store: word written every cycle, client %0d read it %0d times, %0d past a waiting write, longest wait %0d cycles",
            reader, responses_checked - storm_responses, overtakes - storm_overtakes,
            longest_wait_of(reader));
        if (responses_checked - storm_responses != StormReads) begin
          fail($sformatf(
               "client %0d: %0d of %0d reads answered under the write storm",
               reader,
               responses_checked - storm_responses,
               StormReads
               ));
        end
        if (overtakes == storm_overtakes) begin
          fail($sformatf("client %0d: no read was granted past a waiting write", reader));
        end
        if (longest_wait_of(reader) >= RefReadWaitMax) begin
          fail($sformatf(
               "client %0d: read waited %0d cycles under the write storm",
               reader,
               longest_wait_of(
                   reader
               )
               ));
        end
        if (longest_wait_of(reader) > storm_wait) begin
          storm_wait = longest_wait_of(reader);
        end
      end
      u_readout.queue(1'b0, 1'b0, addr, '0, 0);
      wait_quiet();
      $display("ref_store: longest read wait under the write storm %0d cycles", storm_wait);
    end

    // injection: one read, then two writes, each arm fires once
    set_modes(1'b1, 1'b0);
    begin
      ref_addr_t   addr;
      int unsigned fired_reads;
      int unsigned fired_writes;
      addr = hot_addr(4);
      fired_reads = read_fired_count;
      fired_writes = write_fired_count;
      @(negedge clk);
      inject_addr = addr;
      inject_mask = word_t'(1) << 17;
      read_used = 1'b0;
      read_arm = 1'b1;
      wait_cycles(4);
      u_readout.queue(1'b0, 1'b0, addr, '0, 0);
      u_readout.queue(1'b0, 1'b0, addr, '0, 0);
      u_tte.queue(1'b0, 1'b0, addr, '0, cycles + 20);
      wait_quiet();
      @(negedge clk);
      inject_mask = (word_t'(1) << 3) | (word_t'(1) << 50);
      write_used  = 1'b0;
      write_arm   = 1'b1;
      wait_cycles(4);
      u_apb.queue(1'b1, 1'b0, addr, encode(random_data(), addr), 0);
      u_apb.queue(1'b0, 1'b0, addr, '0, 0);
      u_tte.queue(1'b0, 1'b0, addr, '0, cycles + 20);
      wait_quiet();
      @(negedge clk);
      inject_mask = {PoisonSyndrome, data_t'(0)};
      write_used  = 1'b0;
      write_arm   = 1'b1;
      wait_cycles(4);
      u_tte.queue(1'b1, 1'b0, addr, encode(random_data(), addr), 0);
      u_apb.queue(1'b0, 1'b0, addr, '0, 0);
      wait_quiet();
      $display("ref_store: injection fired %0d reads and %0d writes",
               read_fired_count - fired_reads, write_fired_count - fired_writes);
      if (read_fired_count - fired_reads != 1 || write_fired_count - fired_writes != 2) begin
        fail("injection did not fire exactly once per arm");
      end
    end

    // every client reading back to back: the longest wait of each
    set_modes(1'b0, 1'b0);
    u_readout.longest_wait = 0;
    u_apb.longest_wait = 0;
    u_scrub.longest_wait = 0;
    u_tte.longest_wait = 0;
    for (int unsigned index = 0; index < StressCycles; index++) begin
      u_readout.queue(1'b0, 1'b0, ref_addr_t'(index), '0, 0);
      u_apb.queue(1'b0, 1'b0, pick_addr(), '0, 0);
      u_scrub.queue(1'b0, 1'b0, pick_addr(), '0, 0);
      u_tte.queue(1'b0, 1'b0, pick_addr(), '0, 0);
      if (index % 8 == 0) begin
        u_tte.queue(1'b1, 1'b0, hot_addr(index % HotWords), random_word(hot_addr(index % HotWords)),
                    0);
      end
    end
    wait_quiet();
    $display(
        "ref_store: longest read wait, all back to back: readout %0d apb %0d scrub %0d tte %0d",
        u_readout.longest_wait, u_apb.longest_wait, u_scrub.longest_wait, u_tte.longest_wait);
    wait_readout = u_readout.longest_wait;
    wait_apb = u_apb.longest_wait;
    wait_scrub = u_scrub.longest_wait;
    wait_tte = u_tte.longest_wait;

    // random traffic on every port with a reset in the middle
    set_modes(1'b1, 1'b1);
    reset_at = cycles + RandomCycles / 2;
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      ref_addr_t addr;
      @(negedge clk);
      if (cycles == reset_at) begin
        reset_and_init(init_cycles);
        $display("ref_store: init_done %0d cycles after the reset in traffic", init_cycles);
      end
      if (u_readout.pending() < 4 && $urandom_range(0, 3) != 0) begin
        u_readout.queue(1'b0, 1'b0, pick_addr(), '0, 0);
      end
      if (u_apb.pending() < 2 && $urandom_range(0, 7) == 0) begin
        addr = pick_addr();
        if ($urandom_range(0, 1) == 0) begin
          u_apb.queue(1'b1, 1'b0, addr, random_word(addr), 0);
        end else begin
          u_apb.queue(1'b0, 1'b0, addr, '0, 0);
        end
      end
      if (u_scrub.pending() < 2 && $urandom_range(0, 15) == 0) begin
        u_scrub.queue(1'b0, 1'b0, pick_addr(), '0, 0);
      end
      if (u_tte.pending() < 3 && $urandom_range(0, 3) == 0) begin
        addr = pick_addr();
        if ($urandom_range(0, 2) == 0) begin
          u_tte.queue(1'b1, 1'b0, addr, random_word(addr), 0);
        end else begin
          u_tte.queue(1'b0, 1'b0, addr, '0, 0);
        end
      end
      if (u_readout.longest_wait > wait_readout) wait_readout = u_readout.longest_wait;
      if (u_apb.longest_wait > wait_apb) wait_apb = u_apb.longest_wait;
      if (u_scrub.longest_wait > wait_scrub) wait_scrub = u_scrub.longest_wait;
      if (u_tte.longest_wait > wait_tte) wait_tte = u_tte.longest_wait;
    end
    wait_quiet();

    // the whole store against the model
    set_modes(1'b0, 1'b0);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      u_readout.queue(1'b0, 1'b0, ref_addr_t'(addr), '0, 0);
    end
    wait_quiet();

    $display(
        "ref_store: %0d responses and %0d error reports checked, %0d of %0d write-backs dropped",
        responses_checked, reports_checked, drops_seen, cond_writes_seen);
    $display("ref_store: longest read wait overall: readout %0d apb %0d scrub %0d tte %0d cycles",
             wait_readout, wait_apb, wait_scrub, wait_tte);
    if (wait_readout >= RefReadWaitMax || wait_apb >= RefReadWaitMax ||
        wait_scrub >= RefReadWaitMax || wait_tte >= RefReadWaitMax) begin
      fail("a read waited 64 cycles or more");
    end
    if (report_addr.size() > 0) begin
      fail($sformatf("%0d error reports missing", report_addr.size()));
    end
    if (drops_seen == 0 || cond_writes_seen == drops_seen) begin
      fail("random traffic did not exercise both write-back outcomes");
    end
    if (errors == 0) begin
      $display("PASS ref_store");
      $finish;
    end else begin
      $display("FAIL ref_store: %0d errors", errors);
      $fatal(1, "ref_store failed");
    end
  end

endmodule
