module tb_tte;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int unsigned NumChannels = 1;
  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned Segments = Words / SegmentWords;
  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned RetentionCycles = 5_000;
  localparam logic [2:0] StateCopy = 3'd1;
  localparam logic [2:0] StatePredict = 3'd2;
  localparam logic [2:0] StateTest = 3'd3;
  localparam element_t ShortPause = RetentionElement & ~element_t'(((1 << PauseWidth) - 1) << ElemPauseLsb);

  // segments of the directed faults
  localparam int unsigned RetentionAddr = 7 * SegmentWords + 23;
  localparam int unsigned CouplingAddr = 5 * SegmentWords + 41;
  localparam int unsigned BadAddr = 4 * SegmentWords + 12;
  localparam int unsigned DecoderAddr = 9 * SegmentWords + 10;
  localparam int unsigned DecoderPartner = DecoderAddr ^ 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  int unsigned cycle = 0;
  logic [31:0] status;

  always #1 clk = !clk;

  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_ref_if readout_bus ();
  pcs_ref_if apb_bus ();
  pcs_ref_if scrub_bus ();
  pcs_ref_if tte_bus ();
  pcs_inject_if inject_bus ();
  pcs_err_if err_store ();
  pcs_err_if err_tte ();
  pcs_seg_if seg_bus ();

  // program under test, the default one unless a phase changes it
  element_t program_elements[MaxElements];
  logic [ElementIndexWidth-1:0] program_last = DefaultTteLast;
  logic [NumBackgrounds-1:0] program_backgrounds = DefaultTteBackgrounds;
  logic tte_enable = 1'b0;

  initial begin
    for (int unsigned e = 0; e < MaxElements; e++) program_elements[e] = default_tte_element(e);
  end

  assign cfg_bus.rotation_enable = 1'b0;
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
  assign cfg_bus.tte_enable = tte_enable;

  assign readout_bus.rd_req = 1'b0;
  assign readout_bus.rd_addr = '0;
  assign readout_bus.wr_req = 1'b0;
  assign readout_bus.wr_addr = '0;
  assign readout_bus.wr_word = '0;
  assign readout_bus.wr_cond = 1'b0;
  assign scrub_bus.rd_req = 1'b0;
  assign scrub_bus.rd_addr = '0;
  assign scrub_bus.wr_req = 1'b0;
  assign scrub_bus.wr_addr = '0;
  assign scrub_bus.wr_word = '0;
  assign scrub_bus.wr_cond = 1'b0;
  assign inject_bus.ref_wr_arm = 1'b0;
  assign inject_bus.ref_rd_arm = 1'b0;
  assign inject_bus.ref_addr = '0;
  assign inject_bus.ref_mask = '0;

  pcs_ref_store #(
      .NumChannels(NumChannels)
  ) u_store (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .readout_port(readout_bus),
      .apb_port    (apb_bus),
      .scrub_port  (scrub_bus),
      .tte_port    (tte_bus),
      .inject      (inject_bus),
      .err         (err_store),
      .seg         (seg_bus),
      .init_done_o (init_done)
  );

  pcs_tte #(
      .NumChannels(NumChannels)
  ) u_tte (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .cfg        (cfg_bus),
      .ref_port   (tte_bus),
      .seg        (seg_bus),
      .err        (err_tte),
      .status_o   (status)
  );

  // reference model of the stored data
  data_t model[Words];
  sram_memory memory;

  function automatic word_t encode(data_t data, ref_addr_t addr);
    return {pcs_secded_pkg::data_check(data) ^ pcs_secded_pkg::addr_fold(addr), data};
  endfunction

  // words the client leaves alone: faulty words, and the decoder partner, which it only reads
  // unless the partner is the target of the phase
  int unsigned avoided[$];
  bit partner_writes_off = 1'b0;
  bit partner_target = 1'b0;

  function automatic bit client_may(ref_addr_t addr, bit write);
    if (addr inside {avoided}) return 1'b0;
    if (write && partner_writes_off && addr == DecoderPartner) return 1'b0;
    // in the partner phase the partner is written only while the faulty word's segment is
    // locked, so that a write-back of the faulty word would leave it stale in the store
    if (write && partner_target && addr == DecoderPartner &&
        !(seg_bus.lock && seg_bus.segment == DecoderAddr / SegmentWords))
      return 1'b0;
    return 1'b1;
  endfunction

  // apb-like client: one access at a time, reads checked against the model
  bit client_on = 1'b0;
  logic rd_req_q = 1'b0;
  logic wr_req_q = 1'b0;
  ref_addr_t addr_q = '0;
  word_t word_q = '0;
  data_t data_q = '0;
  data_t expected_q[$];
  ref_addr_t read_addr_q[$];
  int unsigned ops_by_state[8];
  int unsigned reads_checked = 0;
  int unsigned partner_reads = 0;
  int unsigned partner_writes_locked = 0;
  int unsigned failures = 0;

  assign apb_bus.rd_req  = rd_req_q;
  assign apb_bus.rd_addr = addr_q;
  assign apb_bus.wr_req  = wr_req_q;
  assign apb_bus.wr_addr = addr_q;
  assign apb_bus.wr_word = word_q;
  assign apb_bus.wr_cond = 1'b0;

  always @(posedge clk) begin
    if (rd_req_q && apb_bus.rd_gnt) begin
      expected_q.push_back(model[addr_q]);
      read_addr_q.push_back(addr_q);
      rd_req_q <= 1'b0;
    end
    if (wr_req_q && apb_bus.wr_gnt) begin
      if (addr_q == DecoderPartner && seg_bus.lock && seg_bus.segment == DecoderAddr / SegmentWords &&
          u_tte.state_q != StateCopy)
        partner_writes_locked++;
      model[addr_q] = data_q;
      wr_req_q <= 1'b0;
    end
    if (apb_bus.rsp_valid) begin
      data_t expected;
      ref_addr_t read_addr;
      expected  = expected_q.pop_front();
      read_addr = read_addr_q.pop_front();
      reads_checked++;
      if (read_addr == DecoderPartner && seg_bus.lock) partner_reads++;
      if (apb_bus.rsp_data !== expected || apb_bus.rsp_state != WsClean) begin
        failures++;
        $error("read of word %0d returned %h state %0d, expected %h", read_addr, apb_bus.rsp_data,
               apb_bus.rsp_state, expected);
      end
    end
    if (client_on && !rd_req_q && !wr_req_q && expected_q.size() == 0 && $urandom_range(
            3
        ) == 0) begin
      ref_addr_t addr;
      bit write;
      write = $urandom_range(1);
      do begin
        if ((partner_writes_off || partner_target) && $urandom_range(3) == 0) begin
          addr = DecoderPartner;
        end else if (seg_bus.lock && $urandom_range(3) != 0) begin
          addr = {seg_bus.segment, SegmentAddrWidth'($urandom_range(SegmentWords - 1))};
        end else begin
          addr = ref_addr_t'($urandom_range(Words - 1));
        end
      end while (!client_may(
          addr, write
      ));
      addr_q <= addr;
      ops_by_state[u_tte.state_q]++;
      if (write) begin
        data_t data;
        data = {$urandom, $urandom};
        data_q   <= data;
        word_q   <= encode(data, addr);
        wr_req_q <= 1'b1;
      end else begin
        rd_req_q <= 1'b1;
      end
    end
  end

  // transparent test patterns as the interface specification lists them
  localparam word_t SpecBackground[NumBackgrounds] = '{
      55'h00000000000000,
      55'h6AAAAAAAAAAAAA,
      55'h0CCCCCCCCCCCCC,
      55'h30F0F0F0F0F0F0,
      55'h00FF00FF00FF00,
      55'h3F0000FFFF0000,
      55'h3FFFFF00000000
  };
  localparam word_t SpecInverse[NumBackgrounds] = '{
      55'h7DFFFFFFFFFFFF,
      55'h11555555555555,
      55'h7B333333333333,
      55'h5F0F0F0F0F0F0F,
      55'h5F00FF00FF00FF,
      55'h00FFFF0000FFFF,
      55'h410000FFFFFFFF
  };

  // test writes taken apart into content and pattern while the store holds the model
  bit pattern_watch = 1'b0;
  logic [NumBackgrounds-1:0] backgrounds_seen = '0;
  logic [NumBackgrounds-1:0] inverses_seen = '0;
  int unsigned test_writes = 0;
  int unsigned pattern_errors = 0;

  always @(posedge clk) begin
    if (pattern_watch && tte_bus.wr_req && tte_bus.wr_gnt) begin
      automatic word_t pattern = tte_bus.wr_word ^ encode(model[tte_bus.wr_addr], tte_bus.wr_addr);
      automatic bit found = 1'b0;
      test_writes++;
      for (int unsigned bg = 0; bg < NumBackgrounds; bg++) begin
        if (program_backgrounds[bg] && pattern == SpecBackground[bg]) begin
          backgrounds_seen[bg] = 1'b1;
          found = 1'b1;
        end
        if (program_backgrounds[bg] && pattern == SpecInverse[bg]) begin
          inverses_seen[bg] = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) begin
        pattern_errors++;
        $error("test write of pattern %h to word %0d is no pattern of the program", pattern,
               tte_bus.wr_addr);
      end
    end
  end

  // reports and phase times
  typedef struct {
    err_class_e  err_class;
    int unsigned addr;
  } report_t;

  report_t reports[$];
  int unsigned lock_start = 0;
  int unsigned predict_start = 0;
  int unsigned test_start = 0;
  int unsigned segment_cycles[Segments];
  int unsigned predict_cycles[Segments];
  int unsigned test_cycles[Segments];
  int unsigned apb_wait = 0;
  int unsigned apb_wait_max = 0;
  int unsigned partner_changes = 0;
  word_t partner_word;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "FAIL tb_tte: watchdog at cycle %0d", cycle);
    end
    // reports are defined only once reset has reached the engine
    if (err_tte.valid && rst_n) begin
      reports.push_back('{err_tte.err_class, err_tte.addr});
      $display("tte report class %s addr %0d syndrome %h at cycle %0d", err_tte.err_class.name(),
               err_tte.addr, err_tte.syndrome, cycle);
    end
    if (seg_bus.lock && !$past(seg_bus.lock)) lock_start = cycle;
    if (!seg_bus.lock && $past(seg_bus.lock)) segment_cycles[seg_bus.segment] = cycle - lock_start;
    if (u_tte.state_q == StatePredict && $past(u_tte.state_q) != StatePredict)
      predict_start = cycle;
    if (u_tte.state_q == StateTest && $past(u_tte.state_q) != StateTest) begin
      predict_cycles[seg_bus.segment] = cycle - predict_start;
      test_start = cycle;
    end
    if (u_tte.state_q != StateTest && $past(u_tte.state_q) == StateTest)
      test_cycles[seg_bus.segment] = cycle - test_start;
    apb_wait = (rd_req_q && !apb_bus.rd_gnt) ? apb_wait + 1 : 0;
    if (apb_wait > apb_wait_max) apb_wait_max = apb_wait;
  end

  // the decoder partner is watched while the segment of its faulty alias is locked
  always @(negedge clk) begin
    if (partner_writes_off && seg_bus.lock && seg_bus.segment == DecoderAddr / SegmentWords) begin
      word_t now;
      now = word_t'(memory.peek(DecoderPartner));
      if (now !== partner_word) begin
        partner_changes++;
        $error("word %0d changed to %h while segment %0d was under test", DecoderPartner, now,
               DecoderAddr / SegmentWords);
        partner_word = now;
      end
    end
  end

  task automatic wait_sweeps(int unsigned count);
    int unsigned start;
    start = status[31:16];
    while (32'(status[31:16]) < start + count) @(posedge clk);
  endtask

  task automatic stop_and_drain();
    tte_enable = 1'b0;
    while (seg_bus.lock) @(posedge clk);
    client_on = 1'b0;
    while (rd_req_q || wr_req_q || expected_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  task automatic sweep(string name);
    reports.delete();
    tte_enable = 1'b1;
    wait_sweeps(1);
    stop_and_drain();
    $display("%s: %0d reports", name, reports.size());
  endtask

  function automatic int unsigned compare_store();
    int unsigned mismatches = 0;
    for (int unsigned addr = 0; addr < Words; addr++) begin
      word_t stored;
      if (addr inside {avoided}) continue;
      stored = word_t'(memory.peek(addr));
      if (stored !== encode(model[addr], ref_addr_t'(addr))) begin
        mismatches++;
        if (mismatches < 10)
          $error(
              "word %0d holds %h, model %h", addr, stored, encode(model[addr], ref_addr_t'(addr))
          );
      end
    end
    return mismatches;
  endfunction

  // every report must be expected, and every expected one seen
  function automatic void check_reports(string name, report_t expected[$]);
    foreach (reports[index]) begin
      automatic bit found = 1'b0;
      foreach (expected[e]) begin
        if (reports[index].err_class == expected[e].err_class &&
            reports[index].addr == expected[e].addr)
          found = 1'b1;
      end
      if (!found)
        $fatal(
            1,
            "FAIL tb_tte: %s: unexpected %s report at %0d",
            name,
            reports[index].err_class.name(),
            reports[index].addr
        );
    end
    foreach (expected[e]) begin
      automatic bit found = 1'b0;
      foreach (reports[index]) begin
        if (reports[index].err_class == expected[e].err_class &&
            reports[index].addr == expected[e].addr)
          found = 1'b1;
      end
      if (!found)
        $fatal(
            1,
            "FAIL tb_tte: %s: missing %s report at %0d",
            name,
            expected[e].err_class.name(),
            expected[e].addr
        );
    end
  endfunction

  function automatic report_t signature_at(int unsigned addr);
    return '{ErrSignature, addr / SegmentWords * SegmentWords};
  endfunction

  function automatic void use_short_pause();
    for (int unsigned e = 0; e < MaxElements; e++) begin
      program_elements[e] = default_tte_element(e);
      if (program_elements[e] == RetentionElement) program_elements[e] = ShortPause;
    end
  endfunction

  function automatic void add_fault(sram_fault_t fault);
    if (!memory.add_fault(fault)) $fatal(1, "FAIL tb_tte: fault refused");
    $display("fault %s", sram_describe(fault));
  endfunction

  initial begin
    int unsigned mismatches;
    int unsigned predict_bound;
    sram_fault_t fault;
    report_t expected[$];
    report_t none[$];
    int unsigned stuck_addr[2];
    word_t stored;
    word_t bad_word;
    int unsigned coupling_bit;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    // the last clear write lands after the open
    repeat (4) @(posedge clk);
    memory = sram_lookup(MemIdRef);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      model[addr] = {$urandom, $urandom};
      memory.poke(addr, sram_word_t'(encode(model[addr], ref_addr_t'(addr))));
    end

    // default program with client traffic and a retention fault of the inverse state:
    // only its segment reports, every other segment matches over both backgrounds
    stored = word_t'(memory.peek(RetentionAddr));
    fault  = '{FaultRetention, RetentionAddr, 30, 0, 0, 1'b0, !stored[30], RetentionCycles};
    add_fault(fault);
    avoided.push_back(RetentionAddr);
    client_on = 1'b1;
    sweep("default program");
    mismatches = compare_store();
    $display(
        "client reads checked %0d, client ops before copy end %0d, in prediction %0d, in test %0d, in restore %0d",
        reads_checked, ops_by_state[1], ops_by_state[2], ops_by_state[3], ops_by_state[5]);
    $display(
        "default program, segment 0: %0d cycles locked, prediction pass %0d, test pass %0d; longest client read wait %0d",
        segment_cycles[0], predict_cycles[0], test_cycles[0], apb_wait_max);
    if (mismatches != 0 || failures != 0) begin
      $fatal(1, "FAIL tb_tte: default program with %0d store mismatches, %0d read failures",
             mismatches, failures);
    end
    if (ops_by_state[1] == 0 || ops_by_state[3] == 0 || ops_by_state[5] == 0) begin
      $fatal(1, "FAIL tb_tte: traffic missed a phase of the segment");
    end
    expected = {signature_at(RetentionAddr)};
    check_reports("default program", expected);

    // the prediction pass runs one cycle per operation at most, so it takes none of the pause
    predict_bound = 0;
    for (int unsigned e = 0; e <= DefaultTteLast; e++) begin
      automatic element_t element = default_tte_element(e);
      predict_bound += element[ElemPauseBit] ? 1 : SegmentWords * element[ElemOpCountLsb+:3];
    end
    predict_bound = 2 * predict_bound + 8;
    for (int unsigned s = 0; s < Segments; s++) begin
      // the pause runs in the first background only
      if (predict_cycles[s] > predict_bound || test_cycles[s] < RetentionPause ||
          test_cycles[s] >= 2 * RetentionPause) begin
        $fatal(1, "FAIL tb_tte: segment %0d prediction pass %0d cycles (bound %0d), test pass %0d",
               s, predict_cycles[s], predict_bound, test_cycles[s]);
      end
    end

    // without the pause the same retention fault is missed
    use_short_pause();
    sweep("pause of length 0");
    check_reports("pause of length 0", none);
    memory.faults.delete();
    memory.poke(RetentionAddr, sram_word_t'(encode(model[RetentionAddr], ref_addr_t'(RetentionAddr)
                )));

    // stuck-at faults: one against the stored bit (ecc), one equal to it (signature)
    stuck_addr[0] = 3 * SegmentWords + 17;
    stuck_addr[1] = 9 * SegmentWords + 40;
    for (int unsigned index = 0; index < 2; index++) begin
      stored = word_t'(memory.peek(stuck_addr[index]));
      fault = '{FaultStuckAt, stuck_addr[index], 5 + 20 * index, 0, 0, 1'b0, 1'b0, 0};
      fault.value = (index == 0) ? !stored[fault.bit_index] : stored[fault.bit_index];
      add_fault(fault);
    end
    sweep("stuck-at");
    foreach (stuck_addr[index]) begin
      automatic bit found = 1'b0;
      foreach (reports[r])
      if (reports[r].addr / SegmentWords == stuck_addr[index] / SegmentWords) found = 1'b1;
      if (!found)
        $fatal(1, "FAIL tb_tte: stuck-at fault at word %0d not reported", stuck_addr[index]);
    end
    foreach (reports[r]) begin
      if (reports[r].addr / SegmentWords != stuck_addr[0] / SegmentWords &&
          reports[r].addr / SegmentWords != stuck_addr[1] / SegmentWords) begin
        $fatal(1, "FAIL tb_tte: report for fault-free segment %0d", reports[r].addr / SegmentWords);
      end
    end
    memory.faults.delete();
    foreach (stuck_addr[index]) begin
      memory.poke(stuck_addr[index], sram_word_t'(encode(
                  model[stuck_addr[index]], ref_addr_t'(stuck_addr[index]))));
    end

    // an empty background mask runs no element: copy and write-back alone
    program_backgrounds = '0;
    sweep("no background");
    check_reports("no background", none);
    for (int unsigned s = 0; s < Segments; s++) begin
      if (test_cycles[s] > 4 || predict_cycles[s] > 4) begin
        $fatal(1, "FAIL tb_tte: segment %0d ran elements without a background", s);
      end
    end
    if (compare_store() != 0) $fatal(1, "FAIL tb_tte: store changed without a background");
    program_backgrounds = DefaultTteBackgrounds;

    // every background: each test write is the content XOR a pattern of the specification,
    // and every pattern is written
    program_backgrounds = '1;
    pattern_watch = 1'b1;
    sweep("all backgrounds");
    pattern_watch = 1'b0;
    check_reports("all backgrounds", none);
    $display("all backgrounds: %0d test writes, backgrounds seen %b, inverses seen %b",
             test_writes, backgrounds_seen, inverses_seen);
    if (pattern_errors != 0 || backgrounds_seen != '1 || inverses_seen != '1) begin
      $fatal(1, "FAIL tb_tte: %0d test writes with a wrong pattern, patterns seen %b %b",
             pattern_errors, backgrounds_seen, inverses_seen);
    end
    if (compare_store() != 0)
      $fatal(1, "FAIL tb_tte: store changed by the sweep of every background");
    program_backgrounds = DefaultTteBackgrounds;

    // intra-word idempotent coupling between neighbouring bits that the content holds at 0 and 1:
    // with the content and its inverse alone the victim is always written to the forced value
    stored = word_t'(memory.peek(CouplingAddr));
    coupling_bit = WordWidth;
    for (int unsigned b = 0; b + 1 < WordWidth; b += 2) begin
      if (coupling_bit == WordWidth && !stored[b] && stored[b+1]) coupling_bit = b;
    end
    if (coupling_bit == WordWidth)
      $fatal(1, "FAIL tb_tte: no bit pair 0, 1 in word %0d", CouplingAddr);
    fault = '{
        FaultCouplingIdempotent,
        CouplingAddr,
        coupling_bit,
        CouplingAddr,
        coupling_bit + 1,
        1'b1,
        1'b0,
        0
    };
    add_fault(fault);
    program_backgrounds = 7'h01;
    sweep("coupling, background 0");
    check_reports("coupling, background 0", none);
    program_backgrounds = 7'h03;
    sweep("coupling, backgrounds 0 and 1");
    expected = {signature_at(CouplingAddr)};
    check_reports("coupling, backgrounds 0 and 1", expected);
    memory.faults.delete();
    if (compare_store() != 0) $fatal(1, "FAIL tb_tte: store changed by the coupling sweeps");

    // an uncorrectable word, and a decoder fault that maps a word onto one of another segment:
    // both are left out of the test, so the partner is never written and readers see it intact
    bad_word = encode(model[BadAddr], ref_addr_t'(BadAddr)) ^ word_t'(55'h3 << 20);
    memory.poke(BadAddr, sram_word_t'(bad_word));
    avoided.push_back(BadAddr);
    fault = '{FaultAddrOtherCell, DecoderAddr, 0, DecoderPartner, 0, 1'b0, 1'b0, 0};
    add_fault(fault);
    avoided.push_back(DecoderAddr);
    partner_word = word_t'(memory.peek(DecoderPartner));
    partner_writes_off = 1'b1;
    client_on = 1'b1;
    sweep("uncorrectable words");
    partner_writes_off = 1'b0;
    expected.delete();
    expected.push_back('{ErrRefUe, BadAddr});
    expected.push_back('{ErrRefUe, DecoderAddr});
    check_reports("uncorrectable words", expected);
    if (partner_changes != 0 || failures != 0 || partner_reads == 0) begin
      $fatal(1, "FAIL tb_tte: partner word changed %0d times, %0d read failures, %0d partner reads",
             partner_changes, failures, partner_reads);
    end
    if (word_t'(memory.peek(BadAddr)) !== bad_word) begin
      $fatal(1, "FAIL tb_tte: uncorrectable word %0d not written back as read", BadAddr);
    end
    if (compare_store() != 0) $fatal(1, "FAIL tb_tte: store changed by the uncorrectable sweep");
    $display("partner word read %0d times while locked, unchanged", partner_reads);

    // apb writes to the partner while the faulty word's segment is locked stay in the
    // store: the faulty word is passed over and not written back
    partner_target = 1'b1;
    client_on = 1'b1;
    sweep("decoder partner written");
    partner_target = 1'b0;
    expected.delete();
    expected.push_back('{ErrRefUe, BadAddr});
    expected.push_back('{ErrRefUe, DecoderAddr});
    check_reports("decoder partner written", expected);
    $display("decoder partner written %0d times while locked", partner_writes_locked);
    if (partner_writes_locked == 0 || failures != 0) begin
      $fatal(1, "FAIL tb_tte: %0d partner writes while locked, %0d read failures",
             partner_writes_locked, failures);
    end
    if (compare_store() != 0) $fatal(1, "FAIL tb_tte: partner writes lost under the decoder fault");

    $display("PASS tb_tte");
    $finish;
  end
endmodule
