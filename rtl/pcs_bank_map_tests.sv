module pcs_bank_map_tests
  import pcs_pkg::*;
#(
    parameter  int unsigned NumBanks        = 34,
    parameter  int unsigned NumEngines      = 2,
    parameter  int unsigned FirstSpare      = 32,
    localparam int unsigned EngineIdWidth   = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned BankIndexWidth  = (NumBanks > 1) ? $clog2(NumBanks) : 1,
    localparam int unsigned QueueCountWidth = $clog2(NumEngines + 1),
    localparam int unsigned PassCountWidth  = $clog2(NumEngines + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              run_i,
    input  logic                                              load_i,
    input  logic     [       NumBanks-1:0]                    load_testing_i,
    input  logic                                              enter_i,
    input  bank_id_t                                          enter_bank_i,
    input  logic                                              enter_wake_i,
    input  logic     [       NumBanks-1:0]                    fault_i,
    input  logic     [     NumEngines-1:0]                    busy_i,
    input  logic     [     NumEngines-1:0]                    done_i,
    input  logic     [     NumEngines-1:0]                    pass_i,
    output logic     [     NumEngines-1:0]                    start_o,
    output logic     [     NumEngines-1:0]                    held_o,
    output bank_id_t [     NumEngines-1:0]                    bank_o,
    output logic     [     NumEngines-1:0]                    wake_o,
    output logic     [     NumEngines-1:0]                    pass_o,
    output logic     [       NumBanks-1:0]                    pass_set_o,
    output logic     [       NumBanks-1:0][ TestSeqWidth-1:0] pass_seq_o,
    output logic     [       NumBanks-1:0]                    wake_pass_set_o,
    output logic     [       NumBanks-1:0]                    wake_fail_set_o,
    output logic     [QueueCountWidth-1:0]                    wake_fail_count_o,
    output logic     [       NumBanks-1:0]                    wake_end_set_o,
    output logic     [       NumBanks-1:0]                    under_test_o,
    output logic     [       NumBanks-1:0][EngineIdWidth-1:0] test_engine_o,
    output logic     [   TestSeqWidth-1:0]                    tests_done_o,
    output logic                                              retire_o,
    output bank_id_t                                          retire_bank_o,
    output logic     [       NumBanks-1:0]                    retire_set_o,
    output logic                                              take_o,
    output logic     [  EngineIdWidth-1:0]                    take_engine_o,
    output bank_id_t                                          take_bank_o,
    output logic                                              take_retest_o,
    input  logic                                              verdict_i,
    input  logic                                              verdict_retest_i,
    output bank_id_t [     NumEngines-1:0]                    queue_o,
    output logic     [QueueCountWidth-1:0]                    queue_count_o,
    output logic     [     NumEngines-1:0]                    wait_o,
    output logic     [     NumEngines-1:0]                    again_o,
    output logic     [     NumEngines-1:0][EngineIdWidth-1:0] order_o,
    output logic     [QueueCountWidth-1:0]                    order_count_o,
    output logic                                              alloc_o,
    output logic     [  EngineIdWidth-1:0]                    alloc_engine_o
);

  typedef logic [EngineIdWidth-1:0] engine_id_t;
  typedef logic [QueueCountWidth-1:0] count_t;
  typedef logic [TestSeqWidth-1:0] test_seq_t;
  typedef logic [BankIndexWidth-1:0] bank_index_t;

  function automatic logic bank_flag(logic [NumBanks-1:0] set, bank_id_t bank);
    bank_index_t index;
    index = bank_index_t'(bank);
    return (32'(bank) < NumBanks) && set[index];
  endfunction

  // banks in testing that wait for an engine, oldest first, and which of them wait for a wake check
  bank_id_t [NumEngines-1:0] queue_q;
  bank_id_t [NumEngines-1:0] queue_d;
  logic [NumEngines-1:0] queue_wake_q;
  logic [NumEngines-1:0] queue_wake_d;
  count_t count_q;
  count_t count_d;

  // engines: the bank each one holds, and where its test stands
  logic [NumEngines-1:0] held_q;
  bank_id_t [NumEngines-1:0] bank_q;
  logic [NumEngines-1:0] start_q;
  logic [NumEngines-1:0] retest_q;
  logic [NumEngines-1:0] wake_q;
  logic [NumEngines-1:0] wait_q;
  logic [NumEngines-1:0] again_q;

  // failed tests in the order in which they ended, and the one the allocator has
  engine_id_t [NumEngines-1:0] order_q;
  engine_id_t [NumEngines-1:0] order_d;
  count_t order_count_q;
  count_t order_count_d;
  logic alloc_q;
  engine_id_t alloc_engine_q;
  logic take_q;
  engine_id_t take_engine_q;
  bank_id_t take_bank_q;
  logic take_retest_q;

  logic [NumEngines-1:0] free;
  logic [NumEngines-1:0] start;
  logic [NumEngines-1:0] drop;
  bank_id_t [NumEngines-1:0] start_bank;
  logic [NumEngines-1:0] start_wake;
  count_t start_count;
  logic [NumEngines-1:0] restart;
  logic [NumEngines-1:0] restart_drop;
  logic [NumEngines-1:0] held_fault;
  logic [NumEngines-1:0] test_end;
  logic [NumEngines-1:0] end_drop;
  logic [NumEngines-1:0] pass;
  logic [NumEngines-1:0] fail;
  logic [NumEngines-1:0] alloc_engine;
  logic verdict;
  logic retire;
  logic take;
  bank_id_t head_bank;
  logic head_retest;
  logic head_fault;
  bank_id_t alloc_bank;
  bank_id_t [NumEngines-1:0] load_queue;
  count_t load_count;

  // free engines take the queue head in engine order. A bank with a power error is retired
  // instead of starting, and its engine stays free.
  always_comb begin
    start_count = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      free[engine] = !held_q[engine] && !busy_i[engine];
      start[engine] = 1'b0;
      drop[engine] = 1'b0;
      start_bank[engine] = queue_q[0];
      start_wake[engine] = queue_wake_q[0];
      for (int unsigned index = 0; index < NumEngines; index++) begin
        if (count_t'(index) == start_count) begin
          start_bank[engine] = queue_q[index];
          start_wake[engine] = queue_wake_q[index];
        end
      end
      if (free[engine] && run_i && (start_count < count_q)) begin
        start[engine] = !bank_flag(fault_i, start_bank[engine]);
        drop[engine]  = bank_flag(fault_i, start_bank[engine]);
        start_count   = start_count + 1'b1;
      end
    end
  end

  // queue: the started banks leave the front, a bank entering testing joins the back
  always_comb begin
    queue_d = queue_q;
    queue_wake_d = queue_wake_q;
    for (int unsigned index = 0; index < NumEngines; index++) begin
      for (int unsigned shift = 1; shift <= NumEngines; shift++) begin
        if (count_t'(shift) == start_count) begin
          queue_d[index] = (index + shift < NumEngines) ? queue_q[index+shift] : queue_q[index];
          queue_wake_d[index] = (index + shift < NumEngines) ? queue_wake_q[index+shift]
              : queue_wake_q[index];
        end
      end
      if (enter_i && (count_t'(index) + start_count == count_q)) begin
        queue_d[index] = enter_bank_i;
        queue_wake_d[index] = enter_wake_i;
      end
    end
    count_d = count_q + count_t'(enter_i) - start_count;
  end

  // load: the testing banks in bank order
  always_comb begin
    logic [NumBanks-1:0] remaining;
    remaining  = load_testing_i;
    load_count = '0;
    for (int unsigned index = 0; index < NumEngines; index++) begin
      load_queue[index] = '0;
      for (int unsigned bank = NumBanks; bank > 0; bank--) begin
        if (remaining[bank-1]) begin
          load_queue[index] = bank_id_t'(bank - 1);
        end
      end
      if (remaining != '0) begin
        load_count = load_count + 1'b1;
      end
      remaining = remaining & (remaining - 1'b1);
    end
  end

  // test ends, and the allocator's verdict on the failed test it took. A power error on the bank
  // retires it at the end of its test, whatever the result, and in place of its retest.
  always_comb begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      held_fault[engine] = bank_flag(fault_i, bank_q[engine]);
      test_end[engine] = done_i[engine] && held_q[engine] && !wait_q[engine] && !again_q[engine];
      end_drop[engine] = test_end[engine] && held_fault[engine];
      pass[engine] = test_end[engine] && pass_i[engine] && !held_fault[engine];
      fail[engine] = test_end[engine] && !pass_i[engine] && !held_fault[engine];
      restart[engine] = again_q[engine] && !busy_i[engine] && run_i && !held_fault[engine];
      restart_drop[engine] = again_q[engine] && !busy_i[engine] && run_i && held_fault[engine];
      alloc_engine[engine] = alloc_q && (alloc_engine_q == engine_id_t'(engine));
    end
  end

  assign verdict = alloc_q && verdict_i;
  assign retire  = verdict && !verdict_retest_i;
  assign take    = !alloc_q && (order_count_q != '0);

  // a failed test of a bank with a power error goes to the allocator as a failed retest, which
  // retires it without allocating
  always_comb begin
    head_bank   = bank_q[0];
    head_retest = retest_q[0];
    alloc_bank  = bank_q[0];
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      if (order_q[0] == engine_id_t'(engine)) begin
        head_bank   = bank_q[engine];
        head_retest = retest_q[engine];
      end
      if (alloc_engine_q == engine_id_t'(engine)) begin
        alloc_bank = bank_q[engine];
      end
    end
    head_fault = bank_flag(fault_i, head_bank);
  end

  // failure order: the allocator takes the head, failures of one cycle join in engine order
  always_comb begin
    count_t count;
    order_d = order_q;
    count   = order_count_q;
    if (take) begin
      for (int unsigned index = 0; index + 1 < NumEngines; index++) begin
        order_d[index] = order_q[index+1];
      end
      count = count - 1'b1;
    end
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      if (fail[engine]) begin
        for (int unsigned index = 0; index < NumEngines; index++) begin
          if (count_t'(index) == count) begin
            order_d[index] = engine_id_t'(engine);
          end
        end
        count = count + 1'b1;
      end
    end
    order_count_d = count;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NumEngines; index++) begin
        queue_q[index] <= bank_id_t'(FirstSpare + index);
        order_q[index] <= '0;
      end
      queue_wake_q <= '0;
      count_q <= count_t'(NumEngines);
      order_count_q <= '0;
    end else begin
      queue_q <= load_i ? load_queue : queue_d;
      queue_wake_q <= load_i ? '0 : queue_wake_d;
      count_q <= load_i ? load_count : count_d;
      order_q <= order_d;
      order_count_q <= order_count_d;
    end
  end

  // engine state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q   <= '0;
      bank_q   <= '0;
      start_q  <= '0;
      retest_q <= '0;
      wake_q   <= '0;
      wait_q   <= '0;
      again_q  <= '0;
    end else begin
      start_q <= start | restart;
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (start[engine]) begin
          held_q[engine]   <= 1'b1;
          bank_q[engine]   <= start_bank[engine];
          retest_q[engine] <= 1'b0;
          wake_q[engine]   <= start_wake[engine];
        end else if (pass[engine] || (retire && alloc_engine[engine]) || end_drop[engine]
            || restart_drop[engine]) begin
          held_q[engine] <= 1'b0;
        end
        if (restart[engine]) begin
          retest_q[engine] <= 1'b1;
          wake_q[engine]   <= 1'b0;
        end
        if (fail[engine]) begin
          wait_q[engine] <= 1'b1;
        end else if (verdict && alloc_engine[engine]) begin
          wait_q[engine] <= 1'b0;
        end
        if (verdict && verdict_retest_i && alloc_engine[engine]) begin
          again_q[engine] <= 1'b1;
        end else if (restart[engine] || restart_drop[engine]) begin
          again_q[engine] <= 1'b0;
        end
      end
    end
  end

  // retirements of this cycle: the allocator's, and those for power errors
  always_comb begin
    retire_set_o = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (retire && alloc_bank == bank_id_t'(bank)) begin
        retire_set_o[bank] = 1'b1;
      end
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if ((end_drop[engine] || restart_drop[engine]) && bank_q[engine] == bank_id_t'(bank)) begin
          retire_set_o[bank] = 1'b1;
        end
        if (drop[engine] && start_bank[engine] == bank_id_t'(bank)) begin
          retire_set_o[bank] = 1'b1;
        end
      end
    end
  end

  // allocator handshake
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_engine_q <= '0;
      take_q <= 1'b0;
      take_engine_q <= '0;
      take_bank_q <= '0;
      take_retest_q <= 1'b0;
    end else begin
      take_q  <= take;
      alloc_q <= take || (alloc_q && !verdict);
      if (take) begin
        alloc_engine_q <= order_q[0];
        take_engine_q  <= order_q[0];
        take_bank_q    <= head_bank;
        take_retest_q  <= head_retest || head_fault;
      end
    end
  end

  // test counter: two passes in one cycle are counted lower bank first
  logic [NumEngines-1:0] engine_pass;
  test_seq_t [NumEngines-1:0] pass_seq;
  logic [PassCountWidth-1:0] pass_count;
  test_seq_t tests_done_q;

  assign engine_pass = pass & ~wake_q;

  always_comb begin
    pass_count = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      pass_seq[engine] = tests_done_q + 1'b1;
      for (int unsigned other = 0; other < NumEngines; other++) begin
        if (other != engine && engine_pass[other] && bank_q[other] < bank_q[engine]) begin
          pass_seq[engine] = pass_seq[engine] + 1'b1;
        end
      end
      pass_count = pass_count + PassCountWidth'(engine_pass[engine]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tests_done_q <= '0;
    end else begin
      tests_done_q <= tests_done_q + test_seq_t'(pass_count);
    end
  end

  // per-bank views of the engines
  always_comb begin
    pass_set_o = '0;
    pass_seq_o = '0;
    wake_pass_set_o = '0;
    wake_fail_set_o = '0;
    wake_end_set_o = '0;
    under_test_o = '0;
    test_engine_o = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bank_q[engine] == bank_id_t'(bank)) begin
          if (engine_pass[engine]) begin
            pass_set_o[bank] = 1'b1;
            pass_seq_o[bank] = pass_seq[engine];
          end
          wake_pass_set_o[bank] |= pass[engine] && wake_q[engine];
          wake_fail_set_o[bank] |= fail[engine] && wake_q[engine];
          wake_end_set_o[bank] |= (pass[engine] || fail[engine] || end_drop[engine])
              && wake_q[engine];
          if (held_q[engine]) begin
            under_test_o[bank]  = 1'b1;
            test_engine_o[bank] = engine_id_t'(engine);
          end
        end
      end
    end
  end

  assign start_o           = start_q;
  assign held_o            = held_q;
  assign bank_o            = bank_q;
  assign wake_o            = wake_q;
  assign pass_o            = engine_pass;
  assign tests_done_o      = tests_done_q;
  assign wake_fail_count_o = count_t'($countones(fail & wake_q));
  assign retire_o          = retire;
  assign retire_bank_o     = alloc_bank;
  assign take_o            = take_q;
  assign take_engine_o     = take_engine_q;
  assign take_bank_o       = take_bank_q;
  assign take_retest_o     = take_retest_q;
  assign queue_o           = queue_q;
  assign queue_count_o     = count_q;
  assign wait_o            = wait_q;
  assign again_o           = again_q;
  assign order_o           = order_q;
  assign order_count_o     = order_count_q;
  assign alloc_o           = alloc_q;
  assign alloc_engine_o    = alloc_engine_q;

endmodule
