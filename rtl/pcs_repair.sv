module pcs_repair
  import pcs_pkg::*;
#(
    parameter int unsigned NumEngines = pcs_pkg::NumSpares
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
           pcs_test_if.allocator                    test       [NumEngines],
           pcs_repair_if.allocator                  map,
           pcs_cam_if.cam                           cam,
           pcs_err_if.source                        err,
    output logic                   [CamEntries-1:0] cam_valid_o,
    output bank_id_t               [CamEntries-1:0] cam_bank_o,
    output bank_addr_t             [CamEntries-1:0] cam_word_o
);

  localparam int unsigned FreeWidth = $clog2(CamEntries + 1);
  localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  typedef logic [CamEntries-1:0] entry_set_t;
  typedef logic [MaxFails-1:0][BankAddrWidth-1:0] fail_list_t;

  // entries
  entry_set_t valid_q;
  entry_set_t valid_d;
  bank_id_t [CamEntries-1:0] bank_q;
  bank_addr_t [CamEntries-1:0] word_q;

  // allocation in progress, one failing word per cycle
  logic alloc_q;
  bank_id_t alloc_bank_q;
  fail_list_t alloc_words_q;
  logic [FailCountWidth-1:0] alloc_left_q;

  // fail log of each engine, and of the engine whose failed test is taken
  logic [NumEngines-1:0][FailCountWidth-1:0] engine_count;
  logic [NumEngines-1:0] engine_overflow;
  fail_list_t [NumEngines-1:0] engine_words;
  logic [FailCountWidth-1:0] fail_count;
  logic fail_overflow;
  fail_list_t fail_words;

  // verdict and report stages
  logic verdict_q;
  logic retest_q;
  bank_id_t verdict_bank_q;
  logic report_q;
  bank_id_t report_bank_q;
  bank_addr_t report_word_q;

  // free entries, registered: the count after the cycle's changes is made for both verdicts
  // ahead of the retirement, which only selects one
  logic [FreeWidth-1:0] free_count_q;
  entry_set_t kept;
  entry_set_t kept_retire;
  entry_set_t free_pick;
  entry_set_t bank_entries;
  entry_set_t free_entries;
  logic fits;
  logic retire;
  logic alloc_last;

  // lowest free entry
  always_comb begin
    free_pick = '0;
    for (int unsigned entry = CamEntries; entry > 0; entry--) begin
      if (!valid_q[entry-1]) begin
        free_pick = '0;
        free_pick[entry-1] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < CamEntries; entry++) begin
      bank_entries[entry] = valid_q[entry] && (bank_q[entry] == map.take_bank);
      free_entries[entry] = valid_q[entry] && (bank_q[entry] == map.free_bank);
    end
  end

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assign engine_count[engine] = test[engine].fail_count;
    assign engine_overflow[engine] = test[engine].fail_overflow;
    assign engine_words[engine] = test[engine].fail_word;
  end

  always_comb begin
    fail_count = engine_count[0];
    fail_overflow = engine_overflow[0];
    fail_words = engine_words[0];
    for (int unsigned engine = 1; engine < NumEngines; engine++) begin
      if (map.take_engine == EngineIdWidth'(engine)) begin
        fail_count = engine_count[engine];
        fail_overflow = engine_overflow[engine];
        fail_words = engine_words[engine];
      end
    end
  end

  // verdict on a failed test: repair if the words fit, retire on overflow, misfit or failed retest
  assign fits = !fail_overflow && (fail_count != '0) && (FreeWidth'(fail_count) <= free_count_q);
  assign retire = map.take && (map.take_retest || !fits);
  assign alloc_last = alloc_q && (alloc_left_q == FailCountWidth'(1));

  always_comb begin
    kept = valid_q;
    if (alloc_q) begin
      kept = kept | free_pick;
    end
    if (map.free) begin
      kept = kept & ~free_entries;
    end
    kept_retire = kept & ~bank_entries;
    valid_d = retire ? kept_retire : kept;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      free_count_q <= FreeWidth'(CamEntries);
    end else begin
      valid_q <= valid_d;
      if (retire) begin
        free_count_q <= FreeWidth'(CamEntries) - FreeWidth'($countones(kept_retire));
      end else begin
        free_count_q <= FreeWidth'(CamEntries) - FreeWidth'($countones(kept));
      end
    end
  end

  // bank and word are reset too, because the register view shows them
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_q <= '0;
      word_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < CamEntries; entry++) begin
        if (alloc_q && free_pick[entry]) begin
          bank_q[entry] <= alloc_bank_q;
          word_q[entry] <= alloc_words_q[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_bank_q <= '0;
      alloc_words_q <= '0;
      alloc_left_q <= '0;
      verdict_q <= 1'b0;
      retest_q <= 1'b0;
      verdict_bank_q <= '0;
      report_q <= 1'b0;
      report_bank_q <= '0;
      report_word_q <= '0;
    end else begin
      verdict_q <= retire || alloc_last;
      retest_q  <= alloc_last;
      report_q  <= alloc_q;

      if (retire) begin
        verdict_bank_q <= map.take_bank;
      end else if (alloc_last) begin
        verdict_bank_q <= alloc_bank_q;
      end

      if (map.take && !retire) begin
        alloc_q <= 1'b1;
        alloc_bank_q <= map.take_bank;
        alloc_words_q <= fail_words;
        alloc_left_q <= fail_count;
      end else if (alloc_q) begin
        alloc_q <= !alloc_last;
        alloc_words_q <= alloc_words_q >> BankAddrWidth;
        alloc_left_q <= alloc_left_q - 1'b1;
      end

      if (alloc_q) begin
        report_bank_q <= alloc_bank_q;
        report_word_q <= alloc_words_q[0];
      end
    end
  end

  // to the bank map
  assign map.verdict = verdict_q;
  assign map.retest = retest_q;
  assign map.bank = verdict_bank_q;

  // to the router
  assign cam.valid = valid_q;
  assign cam.bank = bank_q;
  assign cam.word = word_q;

  // repair reports
  assign err.valid = report_q;
  assign err.err_class = ErrRepair;
  assign err.mem = mem_id_t'(report_bank_q);
  assign err.addr = ref_addr_t'(report_word_q);
  assign err.syndrome = '0;

  // register view
  assign cam_valid_o = valid_q;
  assign cam_bank_o = bank_q;
  assign cam_word_o = word_q;

endmodule
