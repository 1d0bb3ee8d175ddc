module pcs_repair
  import pcs_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
           pcs_test_if.allocator                    test,
           pcs_repair_if.allocator                  map,
           pcs_cam_if.cam                           cam,
           pcs_err_if.source                        err,
    output logic                   [CamEntries-1:0] cam_valid_o,
    output bank_id_t               [CamEntries-1:0] cam_bank_o,
    output bank_addr_t             [CamEntries-1:0] cam_word_o
);

  localparam int unsigned FreeWidth = $clog2(CamEntries + 1);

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

  // the bank whose retest is outstanding
  logic retest_valid_q;
  bank_id_t retest_bank_q;

  // verdict and report stages
  logic verdict_q;
  logic retest_q;
  bank_id_t verdict_bank_q;
  logic report_q;
  bank_id_t report_bank_q;
  bank_addr_t report_word_q;

  logic [FreeWidth-1:0] free_count;
  entry_set_t free_pick;
  entry_set_t bank_entries;
  logic fail_end;
  logic is_retest;
  logic fits;
  logic retire;
  logic alloc_last;

  assign free_count = FreeWidth'(CamEntries) - FreeWidth'($countones(valid_q));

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
      bank_entries[entry] = valid_q[entry] && (bank_q[entry] == test.bank);
    end
  end

  // verdict on a failed test: repair if the words fit, retire on overflow, misfit or failed retest
  assign fail_end = test.done && !test.pass;
  assign is_retest = retest_valid_q && (retest_bank_q == test.bank);
  assign fits = !test.fail_overflow && (test.fail_count != '0)
      && (FreeWidth'(test.fail_count) <= free_count);
  assign retire = fail_end && (is_retest || !fits);
  assign alloc_last = alloc_q && (alloc_left_q == FailCountWidth'(1));

  always_comb begin
    valid_d = valid_q;
    if (alloc_q) begin
      valid_d = valid_d | free_pick;
    end
    if (retire) begin
      valid_d = valid_d & ~bank_entries;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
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
      retest_valid_q <= 1'b0;
      retest_bank_q <= '0;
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

      // a finished retest ends the outstanding repair either way
      if (test.done && is_retest) begin
        retest_valid_q <= 1'b0;
      end
      if (alloc_last) begin
        retest_valid_q <= 1'b1;
        retest_bank_q  <= alloc_bank_q;
      end

      if (retire) begin
        verdict_bank_q <= test.bank;
      end else if (alloc_last) begin
        verdict_bank_q <= alloc_bank_q;
      end

      if (fail_end && !retire) begin
        alloc_q <= 1'b1;
        alloc_bank_q <= test.bank;
        alloc_words_q <= test.fail_word;
        alloc_left_q <= test.fail_count;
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
