module tb_wrap_campaign #(
    // bus stages per signal group, by default unequal and each within the four an integrator
    // may add, so every fault is found, or missed, through the bus as a wrapper in the SoC sees it
    parameter int StagesRequest = 2,
    parameter int StagesOwn = 1,
    parameter int StagesAck = 3,
    parameter int StagesAnswer = 2,
    parameter int StagesError = 1
);
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  import "DPI-C" function void pcs_wrap_configure(int count);
  import "DPI-C" function void pcs_wrap_geometry(
    int wrapper,
    int words_log2,
    int width,
    int row_log2
  );
  import "DPI-C" function void pcs_wrap_clear_faults(int wrapper);
  import "DPI-C" function int pcs_wrap_add_fault(
    int wrapper,
    int kind,
    int addr,
    int bit_index,
    int partner_addr,
    int partner_bit,
    int trigger,
    int value,
    longint cycles
  );
  import "DPI-C" function void pcs_wrap_program(
    int transparent,
    int index,
    int element
  );
  import "DPI-C" function void pcs_wrap_program_control(
    int transparent,
    int last,
    int background_mask
  );
  import "DPI-C" function void pcs_wrap_poke(
    int wrapper,
    int addr,
    longint low,
    longint high,
    longint cycle
  );
  import "DPI-C" function int pcs_wrap_march_run(
    int wrapper,
    int skip_pause,
    longint cycle
  );
  import "DPI-C" function int pcs_wrap_segment_run(
    int wrapper,
    int segment,
    int skip_pause,
    longint cycle
  );
  import "DPI-C" function longint pcs_wrap_outcome(
    int wrapper,
    int which
  );
  import "DPI-C" function int pcs_wrap_fail_word(
    int wrapper,
    int index
  );
  import "DPI-C" function int pcs_model_errors();

  // wrapper under test: 1,024 x 64 with 32 words per row
  localparam int unsigned WordsLog2 = 10;
  localparam int unsigned Words = 1 << WordsLog2;
  localparam int unsigned DataBits = 64;
  localparam int unsigned StoredBits = DataBits + 1;
  localparam int unsigned RowLog2 = 5;
  localparam int unsigned Segments = Words / SegmentWords;
  localparam mem_id_t WrapMemory = MemIdWrapperBase;

  localparam logic [MaxWrappers*WrapLog2Width-1:0] ParamWordsLog2 = {
    4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'(WordsLog2)
  };
  localparam logic [MaxWrappers*WrapWidthWidth-1:0] ParamWidth = {
    7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'(DataBits)
  };
  localparam logic [MaxWrappers*WrapLog2Width-1:0] ParamRowLog2 = {
    4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'd3, 4'(RowLog2)
  };

  localparam int MaxStages = 4;
  localparam int UserAckDelay = 3;

  localparam longint unsigned MarchLimit = 400_000;
  localparam longint unsigned SweepLimit = 200_000;
  localparam longint unsigned PauseSweepLimit = 1_000_000;
  localparam longint unsigned IdleLimit = 2_000;
  localparam int unsigned ReportWait = 64;
  localparam int unsigned OffDelay = 200;
  localparam int unsigned RetentionWait = 43_000;
  localparam longint unsigned FillSeed = 64'h7772_6170_6361_6d70;

  // model outcome fields
  localparam int OutPass = 0;
  localparam int OutFailTotal = 2;
  localparam int OutFirstFail = 3;
  localparam int OutCopyFails = 4;
  localparam int OutMismatch = 5;

  // controller states as the status word shows them
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateOwned = 3'd2;

  typedef logic [StoredBits-1:0] stored_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned failures = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle++;

  // configuration without the register block: the default programs and the wrapper's mode
  wrap_mode_e mode = WrapOff;
  logic skip_pause = 1'b0;

  // the march always runs with its pauses, the transparent sweep as +skip_pause says
  bit sweep_skip_pause = 1'b1;

  pcs_cfg_if cfg_bus ();
  pcs_wrap_if wrap_bus ();
  pcs_err_if march_err ();
  pcs_err_if tte_err ();
  pcs_err_if wrap_err ();

  always_comb begin
    cfg_bus.next_enable = '0;
    cfg_bus.next_length = '{default: Len1024};
    cfg_bus.next_map = '0;
    cfg_bus.rotation_enable = 1'b0;
    cfg_bus.tte_enable = 1'b0;
    cfg_bus.scrub_enable = 1'b0;
    for (int index = 0; index < MaxElements; index++) begin
      cfg_bus.march_program[index] = default_march_element(index);
      cfg_bus.tte_program[index]   = default_tte_element(index);
    end
    cfg_bus.march_last = DefaultMarchLast;
    cfg_bus.march_backgrounds = DefaultMarchBackgrounds;
    cfg_bus.tte_last = DefaultTteLast;
    cfg_bus.tte_backgrounds = DefaultTteBackgrounds;
    cfg_bus.scrub_interval = '0;
    cfg_bus.gate_spares = 1'b0;
    cfg_bus.gate_retired = 1'b0;
    cfg_bus.pace = '0;
    cfg_bus.power_timeout = '0;
    cfg_bus.wrap = '0;
    cfg_bus.wrap[0].mode = mode;
    cfg_bus.wrap[0].skip_pause = skip_pause;
    cfg_bus.wrap[0].deadline = '0;
    cfg_bus.wrap_grant_timeout = WrapGrantTimeoutReset;
  end

  // controller
  logic            mtb_valid;
  mtb_id_t         mtb_id;
  mtb_op_e         mtb_op;
  mtb_addr_t       mtb_addr;
  mtb_data_t       mtb_wdata;
  logic            mtb_keep;
  logic      [0:0] mtb_own;
  logic      [0:0] mtb_ack;
  logic      [0:0] mtb_rvalid;
  mtb_data_t [0:0] mtb_rdata;
  mtb_err_t  [0:0] mtb_err;

  pcs_wrap_test #(
      .NumWrappers  (1),
      .WrapWordsLog2(ParamWordsLog2),
      .WrapWidth    (ParamWidth),
      .WrapRowLog2  (ParamRowLog2)
  ) u_wrap_test (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_done_i (1'b1),
      .cfg         (cfg_bus),
      .program_cfg (cfg_bus),
      .wrap        (wrap_bus),
      .march_err   (march_err),
      .tte_err     (tte_err),
      .err         (wrap_err),
      .mtb_valid_o (mtb_valid),
      .mtb_id_o    (mtb_id),
      .mtb_op_o    (mtb_op),
      .mtb_addr_o  (mtb_addr),
      .mtb_wdata_o (mtb_wdata),
      .mtb_keep_o  (mtb_keep),
      .mtb_own_o   (mtb_own),
      .mtb_ack_i   (mtb_ack),
      .mtb_rvalid_i(mtb_rvalid),
      .mtb_rdata_i (mtb_rdata),
      .mtb_err_i   (mtb_err)
  );

  // bus stages
  localparam int RequestWidth = 1 + MtbIdWidth + 2 + MtbAddrWidth + MtbDataWidth + 1;

  logic      [RequestWidth-1:0] request;
  logic                         bus_own;
  logic                         bus_ack;
  logic                         bus_rvalid;
  mtb_data_t                    bus_rdata;
  mtb_err_t                     bus_err;

  tb_wrap_stages #(
      .Width (RequestWidth),
      .Stages(StagesRequest)
  ) u_request (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({mtb_valid, mtb_id, mtb_op, mtb_addr, mtb_wdata, mtb_keep}),
      .q    (request)
  );

  tb_wrap_stages #(
      .Width (1),
      .Stages(StagesOwn)
  ) u_own (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (mtb_own[0]),
      .q    (bus_own)
  );

  tb_wrap_stages #(
      .Width (1),
      .Stages(StagesAck)
  ) u_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bus_ack),
      .q    (mtb_ack[0])
  );

  tb_wrap_stages #(
      .Width (1 + MtbDataWidth),
      .Stages(StagesAnswer)
  ) u_answer (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({bus_rvalid, bus_rdata}),
      .q    ({mtb_rvalid[0], mtb_rdata[0]})
  );

  tb_wrap_stages #(
      .Width (MtbErrWidth),
      .Stages(StagesError)
  ) u_error (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bus_err),
      .q    (mtb_err[0])
  );

  // wrapper and its user
  logic                    user_rd_en = 1'b0;
  logic [   WordsLog2-1:0] user_rd_addr = '0;
  logic [    DataBits-1:0] user_rd_data;
  logic                    user_rd_error;
  logic                    test_req;
  logic                    test_ack;
  logic                    owned;
  logic                    lost;
  logic [UserAckDelay-1:0] ack_chain = '0;

  always @(posedge clk) ack_chain <= {ack_chain[UserAckDelay-2:0], test_req};
  assign test_ack = ack_chain[UserAckDelay-1] && test_req;

  pcs_mem_wrapper #(
      .Words   (Words),
      .Width   (DataBits),
      .RowWords(1 << RowLog2),
      .Number  (0)
  ) u_wrapper (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rd_en_i     (user_rd_en),
      .rd_addr_i   (user_rd_addr),
      .rd_data_o   (user_rd_data),
      .rd_error_o  (user_rd_error),
      .wr_en_i     (1'b0),
      .wr_addr_i   ('0),
      .wr_data_i   ('0),
      .test_req_o  (test_req),
      .test_ack_i  (test_ack),
      .owned_o     (owned),
      .lost_o      (lost),
      .lost_clear_i(1'b0),
      .mtb_valid_i (request[RequestWidth-1]),
      .mtb_id_i    (request[RequestWidth-2-:MtbIdWidth]),
      .mtb_op_i    (mtb_op_e'(request[RequestWidth-2-MtbIdWidth-:2])),
      .mtb_addr_i  (request[MtbDataWidth+1+:MtbAddrWidth]),
      .mtb_wdata_i (request[1+:MtbDataWidth]),
      .mtb_keep_i  (request[0]),
      .mtb_own_i   (bus_own),
      .mtb_ack_o   (bus_ack),
      .mtb_rvalid_o(bus_rvalid),
      .mtb_rdata_o (bus_rdata),
      .mtb_err_o   (bus_err)
  );

  // fault under test
  sram_fault_t fault;
  int unsigned fault_index;
  string fault_class;
  bit transparent;
  stored_t original[Words];
  int unsigned touched[$];

  function automatic void harness_failure(string reason);
    failures++;
    if (failures <= 20) begin
      $display("FAIL fault %0d (%s): %s", fault_index, fault_class, reason);
    end
  endfunction

  function automatic bit is_touched(int unsigned addr);
    foreach (touched[index]) begin
      if (touched[index] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic stored_t with_check(logic [DataBits-1:0] data, int unsigned addr);
    return {^data ^ ^(WordsLog2'(addr)), data};
  endfunction

  int unsigned start_failures;

  // reports of the three sources, counted while a test runs
  bit counting = 1'b0;
  int unsigned march_reports;
  int unsigned signature_reports;
  int unsigned copy_reports;
  int unsigned read_reports;
  int unsigned reported_words[$];

  always @(posedge clk) begin
    if (rst_n && march_err.valid) begin
      if (march_err.err_class != ErrMarchFail || march_err.mem != WrapMemory) begin
        harness_failure(
            $sformatf(
            "march report of class %s for memory %0d", march_err.err_class.name(), march_err.mem));
      end else if (counting) begin
        march_reports++;
        reported_words.push_back(int'(march_err.addr));
      end else begin
        harness_failure("march report outside a test");
      end
    end
    if (rst_n && tte_err.valid) begin
      if (tte_err.mem != WrapMemory) begin
        harness_failure($sformatf("transparent report for memory %0d", tte_err.mem));
      end else if (!counting) begin
        harness_failure($sformatf("transparent report %s outside a sweep", tte_err.err_class.name()
                        ));
      end else if (tte_err.err_class == ErrSignature) begin
        signature_reports++;
      end else if (tte_err.err_class == ErrRefUe) begin
        copy_reports++;
      end else begin
        harness_failure($sformatf("transparent report of class %s", tte_err.err_class.name()));
      end
    end
    if (rst_n && wrap_err.valid) begin
      if (wrap_err.err_class == ErrWrapRead && wrap_err.mem == WrapMemory) begin
        read_reports++;
      end else begin
        harness_failure($sformatf(
                        "controller report %s for memory %0d, syndrome %0d",
                        wrap_err.err_class.name(),
                        wrap_err.mem,
                        wrap_err.syndrome
                        ));
      end
    end
  end

  // starts of transparent segments, for the model's timing
  logic [2:0] state_q = StateIdle;
  longint unsigned grant_cycles[$];

  always @(posedge clk) begin
    state_q <= wrap_bus.status[0][2:0];
    if (counting && wrap_bus.status[0][2:0] == StateOwned && state_q != StateOwned) begin
      grant_cycles.push_back(cycle);
    end
  end

  // every test operation of the k-th grant of a sweep lies in segment k
  int unsigned stray_operations;

  always @(posedge clk) begin
    if (counting && transparent && mtb_valid && mtb_op inside {MtbRead, MtbWrite}) begin
      if (grant_cycles.size() == 0 || int'(mtb_addr) / SegmentWords != grant_cycles.size() - 1) begin
        stray_operations++;
      end
    end
  end

  // functional reads after a sweep, through the user port
  logic read_q = 1'b0;
  logic [WordsLog2-1:0] read_addr_q;
  int unsigned reads_flagged;
  int unsigned reads_wrong;

  always @(posedge clk) begin
    read_q <= user_rd_en;
    read_addr_q <= user_rd_addr;
    if (read_q) begin
      if (user_rd_error) begin
        reads_flagged++;
      end else if (user_rd_data !== original[read_addr_q][DataBits-1:0]) begin
        reads_wrong++;
        if (!is_touched(read_addr_q)) begin
          harness_failure($sformatf(
                          "functional read of untouched word %0d gave %h", read_addr_q, user_rd_data
                          ));
        end
      end
    end
  end

  // waits

  task automatic wait_idle();
    longint unsigned waited = 0;
    while (wrap_bus.status[0][2:0] != StateIdle || wrap_bus.busy) begin
      @(posedge clk);
      if (++waited > IdleLimit) begin
        harness_failure($sformatf("controller not idle, state %0d", wrap_bus.status[0][2:0]));
        return;
      end
    end
  endtask

  // run grants until count more tests or segments are done, turning the mode off once the last
  // grant is owned, since the controller latches the mode only between grants
  task automatic run_grants(int unsigned count, longint unsigned limit, output bit timed_out);
    logic [15:0] base;
    longint unsigned waited = 0;
    int unsigned owned_cycles = 0;
    base = wrap_bus.done[0][15:0];
    timed_out = 1'b0;
    mode = transparent ? WrapTransparent : WrapMarch;
    skip_pause = transparent && sweep_skip_pause;
    while (16'(wrap_bus.done[0][15:0] - base) != 16'(count)) begin
      if (16'(wrap_bus.done[0][15:0] - base) == 16'(count - 1) &&
          wrap_bus.status[0][2:0] == StateOwned) begin
        owned_cycles++;
      end
      if (owned_cycles == OffDelay) mode = WrapOff;
      @(posedge clk);
      if (++waited > limit) begin
        timed_out = 1'b1;
        mode = WrapOff;
        return;
      end
    end
    mode = WrapOff;
  endtask

  // the C model takes the single faults, not the row faults, which run beside the population
  // and stay out of its figures
  bit modelled;

  function automatic bit model_add_fault();
    modelled = !(fault.kind inside {FaultRowStuck, FaultRowUnwritable});
    pcs_wrap_clear_faults(0);
    if (!modelled) return 1'b1;
    if (pcs_wrap_add_fault(
            0,
            int'(fault.kind),
            int'(fault.addr),
            int'(fault.bit_index),
            int'(fault.partner_addr),
            int'(fault.partner_bit),
            int'(fault.trigger),
            int'(fault.value),
            longint'(fault.cycles)
        ) == 0) begin
      harness_failure("the model refuses the fault");
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // march: one test of the default program with its pauses

  task automatic run_march();
    bit timed_out;
    bit model_pass = 1'b1;
    int model_total = 0;
    int model_first = -1;
    logic [15:0] fails_before;
    logic [15:0] fails_after;
    longint unsigned start;
    bit detected;
    bit agree;
    string log_text;

    if (!model_add_fault()) return;
    if (modelled) begin
      model_pass  = pcs_wrap_march_run(0, 0, longint'(cycle)) != 0;
      model_total = int'(pcs_wrap_outcome(0, OutFailTotal));
      model_first = int'(pcs_wrap_outcome(0, OutFirstFail));
    end

    march_reports = 0;
    reported_words.delete();
    fails_before = wrap_bus.fails[0][15:0];
    start = cycle;
    counting = 1'b1;
    run_grants(1, MarchLimit, timed_out);
    if (timed_out) harness_failure($sformatf("no test done within %0d cycles", MarchLimit));
    repeat (ReportWait) @(posedge clk);
    wait_idle();
    counting = 1'b0;
    fails_after = wrap_bus.fails[0][15:0];

    detected = march_reports != 0;
    if ((fails_after != fails_before) != detected) begin
      harness_failure(
          $sformatf(
          "%0d march reports, failed tests %0d to %0d", march_reports, fails_before, fails_after));
    end

    // the design's verdict and log against the model's
    log_text = "";
    foreach (reported_words[index]) log_text = {log_text, $sformatf(" %0d", reported_words[index])};
    agree = (!detected) == model_pass || !modelled;
    if (agree && detected && modelled) begin
      agree = reported_words.size() == ((model_total < MaxFails) ? model_total : MaxFails) &&
          int'(reported_words[0]) == model_first;
    end
    $display(
        "RESULT %0d %s %s design %s model %s words %0d model_words %0d first %0d model_first %0d cycles %0d log %s harness %s words%s",
        fault_index, fault_class, detected ? "detected" : "missed", detected ? "fail" : "pass",
        modelled ? (model_pass ? "pass" : "fail") : "none", reported_words.size(), model_total,
        detected ? int'(reported_words[0]) : -1, model_first, cycle - start,
        agree ? "agree" : "differ", failures == start_failures ? "ok" : "failed", log_text);
  endtask

  // transparent: one sweep of the 16 segments, then a functional read of every word

  // cycles between the fill and the sweep, the time the user's data has been held
  int unsigned hold;

  task automatic fill_wrapper(int unsigned index);
    longint unsigned state;
    state = FillSeed ^ (64'(index + 1) * 64'h9e37_79b9_7f4a_7c15);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      original[addr] = with_check(DataBits'(sram_random_next(state)), addr);
      sram_poke(WrapMemory, addr, sram_word_t'(original[addr]));
      pcs_wrap_poke(0, int'(addr), longint'(original[addr][63:0]),
                    longint'(original[addr][StoredBits-1:64]), longint'(cycle));
    end
  endtask

  task automatic run_transparent();
    bit timed_out;
    logic [15:0] fails_before;
    logic [15:0] segments_failed;
    longint unsigned start;
    longint unsigned sweep_cycles;
    int unsigned changed;
    int unsigned model_copy;
    int unsigned model_mismatch;
    bit detected;

    fill_wrapper(fault_index);
    // the user's data is held past the longest retention time first, so that a cell whose user
    // value decays has decayed before its copy read, as in a buffer the user keeps for a slot
    repeat (hold) @(posedge clk);
    if (!model_add_fault()) return;

    signature_reports = 0;
    copy_reports = 0;
    read_reports = 0;
    stray_operations = 0;
    grant_cycles.delete();
    fails_before = wrap_bus.fails[0][15:0];
    start = cycle;
    counting = 1'b1;
    run_grants(Segments, sweep_skip_pause ? SweepLimit : PauseSweepLimit, timed_out);
    sweep_cycles = cycle - start;
    if (timed_out) harness_failure($sformatf("no sweep within %0d cycles", sweep_cycles));
    repeat (ReportWait) @(posedge clk);
    wait_idle();
    counting = 1'b0;
    segments_failed = wrap_bus.fails[0][15:0] - fails_before;
    // only the engine's own reports detect: a signature mismatch or a copy read that fails its
    // check bit; a flag at the user's later read is counted apart and never as a detection
    detected = signature_reports != 0 || copy_reports != 0;
    if ((segments_failed != 0) != detected) begin
      harness_failure($sformatf(
                      "%0d signature and %0d copy reports, %0d failed segments",
                      signature_reports,
                      copy_reports,
                      segments_failed
                      ));
    end
    if (grant_cycles.size() != Segments) begin
      harness_failure($sformatf("%0d grants in a sweep", grant_cycles.size()));
    end
    if (stray_operations != 0) begin
      harness_failure($sformatf(
                      "%0d test operations outside the segment of their grant", stray_operations));
    end

    // the model's segments, each from the cycle its grant was seen
    model_copy = 0;
    model_mismatch = 0;
    foreach (grant_cycles[segment]) begin
      if (!modelled) break;
      void'(pcs_wrap_segment_run(
          0, segment, int'(sweep_skip_pause), longint'(grant_cycles[segment])
      ));
      model_copy += int'(pcs_wrap_outcome(0, OutCopyFails));
      model_mismatch += int'(pcs_wrap_outcome(0, OutMismatch));
    end

    // words beyond the fault's own are left as they were
    changed = 0;
    for (int unsigned addr = 0; addr < Words; addr++) begin
      stored_t stored;
      stored = StoredBits'(sram_peek(WrapMemory, addr));
      if (stored !== original[addr]) begin
        changed++;
        if (!is_touched(addr)) begin
          harness_failure($sformatf("word %0d holds %h, written %h", addr, stored, original[addr]));
        end
      end
    end

    // the next functional read of every word, once the longest retention time has passed
    repeat (RetentionWait) @(posedge clk);
    reads_flagged = 0;
    reads_wrong = 0;
    counting = 1'b1;
    for (int unsigned addr = 0; addr < Words; addr++) begin
      user_rd_en   <= 1'b1;
      user_rd_addr <= WordsLog2'(addr);
      @(posedge clk);
    end
    user_rd_en <= 1'b0;
    repeat (ReportWait) @(posedge clk);
    counting = 1'b0;
    if (read_reports != reads_flagged) begin
      harness_failure($sformatf(
                      "%0d read check reports for %0d flagged reads", read_reports, reads_flagged));
    end

    $display(
        "RESULT %0d %s %s signature %0d copy %0d segments_failed %0d model_copy %0d model_mismatch %0d read_flagged %0d read_wrong %0d changed %0d cycles %0d harness %s cell %0d",
        fault_index, fault_class, detected ? "detected" : "missed", signature_reports,
        copy_reports, segments_failed, model_copy, model_mismatch, reads_flagged, reads_wrong,
        changed, sweep_cycles, failures == start_failures ? "ok" : "failed",
        original[fault.addr][fault.bit_index]);
  endtask

  task automatic run_fault();
    start_failures = failures;
    touched.delete();
    if (fault.kind inside {FaultRowStuck, FaultRowUnwritable}) begin
      for (
          int unsigned addr = fault.addr; addr < fault.addr + pcs_sram_fault_pkg::RowWords; addr++
      ) begin
        touched.push_back(addr);
      end
    end else begin
      touched.push_back(fault.addr);
      if (fault.partner_addr != fault.addr) touched.push_back(fault.partner_addr);
    end
    sram_clear_faults(WrapMemory);
    if (!sram_valid_fault(WrapMemory, fault)) begin
      harness_failure($sformatf("fault breaks the partner rules: %s", sram_describe(fault)));
      return;
    end
    void'(sram_add_fault(WrapMemory, fault));
    if (transparent) run_transparent();
    else run_march();
    sram_clear_faults(WrapMemory);
    if (failures != start_failures) begin
      $display("HARNESS %0d failed: %s", fault_index, sram_describe(fault));
    end
    $display("FAULT %0d %s", fault_index, sram_describe(fault));
  endtask

  initial begin
    string path;
    string mode_name;
    int file;
    int unsigned first;
    int unsigned count;
    int unsigned step;
    int unsigned done;
    int unsigned index;
    string class_name;
    int unsigned kind;
    string kind_name;
    int unsigned fields[6];
    longint unsigned retention;
    int code;
    int stage_counts[5];

    stage_counts = '{StagesRequest, StagesOwn, StagesAck, StagesAnswer, StagesError};
    if (!$value$plusargs("faults=%s", path)) $fatal(1, "FAIL: no +faults= list");
    if (!$value$plusargs("mode=%s", mode_name)) $fatal(1, "FAIL: no +mode=march or +mode=tte");
    if (mode_name == "march") transparent = 1'b0;
    else if (mode_name == "tte") transparent = 1'b1;
    else $fatal(1, "FAIL: mode %s", mode_name);
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("count=%d", count)) count = 1;
    if (!$value$plusargs("step=%d", step) || step == 0) step = 1;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    if (transparent && !$value$plusargs("skip_pause=%d", sweep_skip_pause)) begin
      $fatal(1, "FAIL: no +skip_pause=0 or +skip_pause=1 for the transparent mode");
    end
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL: cannot open %s", path);

    // stage counts as built, for the runner to check against those it asked for
    foreach (stage_counts[group]) begin
      if (stage_counts[group] < 0 || stage_counts[group] > MaxStages) begin
        $fatal(1, "FAIL: %0d bus stages on a signal group, outside 0 to %0d", stage_counts[group],
               MaxStages);
      end
    end
    $display("STAGES request %0d own %0d ack %0d answer %0d error %0d", StagesRequest, StagesOwn,
             StagesAck, StagesAnswer, StagesError);

    pcs_wrap_configure(1);
    pcs_wrap_geometry(0, WordsLog2, DataBits, RowLog2);
    for (int unsigned element = 0; element < MaxElements; element++) begin
      pcs_wrap_program(0, element, int'(default_march_element(element)));
      pcs_wrap_program(1, element, int'(default_tte_element(element)));
    end
    pcs_wrap_program_control(0, int'(DefaultMarchLast), int'(DefaultMarchBackgrounds));
    pcs_wrap_program_control(1, int'(DefaultTteLast), int'(DefaultTteBackgrounds));

    repeat (2) @(posedge clk);
    if (sram_words(WrapMemory) != Words)
      $fatal(1, "FAIL: wrapper array of %0d words", sram_words(WrapMemory));
    sram_set_fold(WrapMemory, 1 << RowLog2);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // the drain window after reset
    repeat (MtbDrainCycles + 8) @(posedge clk);

    done = 0;
    while (done < count) begin
      code = $fscanf(
          file,
          "%d %s %d %s %d %d %d %d %d %d %d\n",
          index,
          class_name,
          kind,
          kind_name,
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          retention
      );
      if (code != 11) break;
      if (index < first || (index - first) % step != 0) continue;
      fault_index = index;
      fault_class = class_name;
      fault.kind  = sram_fault_kind_e'(kind);
      if (fault.kind.name() != kind_name) $fatal(1, "FAIL: fault %0d kind %s", index, kind_name);
      fault.addr = fields[0];
      fault.bit_index = fields[1];
      fault.partner_addr = fields[2];
      fault.partner_bit = fields[3];
      fault.trigger = fields[4][0];
      fault.value = fields[5][0];
      fault.cycles = retention;
      run_fault();
      done++;
    end
    $fclose(file);
    if (pcs_model_errors() != 0) harness_failure($sformatf("%0d model errors", pcs_model_errors()));
    if (done != count) $fatal(1, "FAIL: ran %0d of %0d faults from %0d", done, count, first);
    $display("DONE %0d faults from %0d step %0d, %0d harness failures", done, first, step,
             failures);
    if (failures != 0) $fatal(1, "FAIL: %0d harness failures", failures);
    $display("PASS tb_wrap_campaign");
    $finish;
  end

endmodule
