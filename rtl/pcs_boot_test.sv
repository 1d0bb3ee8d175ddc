module pcs_boot_test
  import pcs_pkg::*;
#(
    parameter  int unsigned NumBanks      = 34,
    parameter  int unsigned NumEngines    = 2,
    localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           run_i,
    // banks left out of the test
    input  logic       [      NumBanks-1:0]                skip_i,
    output logic                                           done_o,
    // march engines
    output logic       [    NumEngines-1:0]                start_o,
    output bank_id_t   [    NumEngines-1:0]                bank_o,
    output logic       [    NumEngines-1:0]                spare_rows_o,
    output logic       [    NumEngines-1:0][SpareRows-1:0] skip_rows_o,
    input  logic       [    NumEngines-1:0]                busy_i,
    input  logic       [    NumEngines-1:0]                done_i,
    input  logic       [    NumEngines-1:0]                pass_i,
    input  row_set_t   [    NumEngines-1:0]                fail_rows_i,
    // row map
    output logic       [    NumEngines-1:0]                test_valid_o,
    output logic                                           wr_en_o,
    output bank_id_t                                       wr_bank_o,
    output logic                                           wr_spare_o,
    output row_entry_t                                     wr_entry_o,
    input  row_entry_t [      NumBanks-1:0][SpareRows-1:0] entry_i,
    // allocator
    output logic                                           take_o,
    output logic       [ EngineIdWidth-1:0]                take_engine_o,
    output bank_id_t                                       take_bank_o,
    output logic                                           take_retest_o,
    input  logic                                           verdict_i,
    input  logic                                           verdict_retest_i,
    // reports and results
    output logic                                           err_valid_o,
    output err_class_e                                     err_class_o,
    output mem_id_t                                        err_mem_o,
    output ref_addr_t                                      err_addr_o,
    output logic       [      NumBanks-1:0]                retired_o,
    output bank_id_t                                       retired_count_o,
    output logic       [BootCountWidth-1:0]                soft_rows_o,
    output logic       [BootCountWidth-1:0]                cam_banks_o
);

  localparam int unsigned SpareIdWidth = $clog2(SpareRows);
  localparam int unsigned FoundWidth = $clog2(SpareRows + 2);
  localparam logic [FoundWidth-1:0] FoundMore = FoundWidth'(SpareRows + 1);
  localparam bank_id_t LastBank = bank_id_t'(NumBanks - 1);
  localparam logic [SpareIdWidth-1:0] LastSpare = SpareIdWidth'(SpareRows - 1);

  typedef logic [EngineIdWidth-1:0] engine_id_t;
  typedef logic [LogicalRows-1:0] logical_set_t;
  typedef logic [SpareIdWidth-1:0] spare_id_t;
  typedef logic [FoundWidth-1:0] found_t;

  typedef enum logic [1:0] {
    EngIdle,
    EngLead,
    EngRun,
    EngHold
  } engine_state_e;

  typedef enum logic [3:0] {
    SvIdle,
    SvLoad,
    SvPlan,
    SvScan,
    SvMark,
    SvAssign,
    SvTake,
    SvVerdict,
    SvRetest,
    SvRetire
  } service_state_e;

  function automatic row_t lowest_row(logical_set_t rows);
    row_t index;
    index = '0;
    for (int unsigned row = LogicalRows; row > 0; row--) begin
      if (rows[row-1]) begin
        index = row_t'(row - 1);
      end
    end
    return index;
  endfunction

  // engines
  engine_state_e [NumEngines-1:0] state_q;
  bank_id_t [NumEngines-1:0] bank_q;
  logic [NumEngines-1:0] lead_q;
  logic [NumEngines-1:0] start_q;
  logic [NumEngines-1:0] retest_q;
  logic [NumEngines-1:0][SpareRows-1:0] skip_q;
  logic [NumEngines-1:0] cam_q;
  logic [NumEngines-1:0] pending_q;
  bank_id_t next_bank_q;
  logic all_taken_q;

  // failed test in service
  service_state_e service_q;
  engine_id_t service_engine_q;
  bank_id_t service_bank_q;
  logic service_retest_q;
  logic service_cam_q;
  row_entry_t [SpareRows-1:0] entry_q;
  row_set_t rows_q;
  logic [SpareRows-1:0] mark_q;
  logic [SpareRows-1:0] free_q;
  logical_set_t left_q;
  found_t found_q;
  row_t [SpareRows-1:0] found_row_q;
  found_t placed_q;
  spare_id_t spare_q;

  // outputs of the service
  logic wr_en_q;
  logic wr_spare_q;
  row_entry_t wr_entry_q;
  logic take_q;
  logic err_valid_q;
  err_class_e err_class_q;
  ref_addr_t err_addr_q;
  logic [NumBanks-1:0] retired_q;
  bank_id_t retired_count_q;
  logic [BootCountWidth-1:0] soft_rows_q;
  logic [BootCountWidth-1:0] cam_banks_q;

  // the lowest idle engine takes the next bank, and a bank left out is passed over in one cycle
  logic next_skip;
  logic pass_over;
  logic [NumEngines-1:0] take_bank;
  logic [NumEngines-1:0] pick;
  logic [NumEngines-1:0] test_end;
  logic [NumEngines-1:0] service_retest;
  logic [NumEngines-1:0] service_release;
  logic [NumEngines-1:0] service_cam;
  logic any_pending;
  engine_id_t pick_engine;

  always_comb begin
    next_skip = 1'b0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (next_bank_q == bank_id_t'(bank)) begin
        next_skip = skip_i[bank];
      end
    end
  end

  assign pass_over = run_i && !all_taken_q && next_skip;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      take_bank[engine] = 1'b0;
      if (run_i && !all_taken_q && !next_skip && !taken && (state_q[engine] == EngIdle)
          && !busy_i[engine]) begin
        take_bank[engine] = 1'b1;
        taken = 1'b1;
      end
    end
  end

  // lowest engine whose failed test waits for the service
  always_comb begin
    pick = '0;
    pick_engine = '0;
    for (int unsigned engine = NumEngines; engine > 0; engine--) begin
      if (pending_q[engine-1]) begin
        pick = '0;
        pick[engine-1] = 1'b1;
        pick_engine = engine_id_t'(engine - 1);
      end
    end
  end

  assign any_pending = (pending_q != '0) && (service_q == SvIdle);

  always_comb begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      logic served;
      served = (service_engine_q == engine_id_t'(engine));
      test_end[engine] = (state_q[engine] == EngRun) && done_i[engine];
      service_retest[engine] = served && (service_q == SvRetest);
      service_release[engine] = served && (service_q == SvRetire);
      service_cam[engine] = served && (service_q == SvVerdict) && verdict_i && verdict_retest_i
          && !service_retest_q;
    end
  end

  // spares in use of each engine's bank, their test rows are left out of the first test
  logic [NumEngines-1:0][SpareRows-1:0] in_use;

  always_comb begin
    in_use = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bank_q[engine] == bank_id_t'(bank)) begin
          for (int unsigned spare = 0; spare < SpareRows; spare++) begin
            in_use[engine][spare] = entry_i[bank][spare].valid && !entry_i[bank][spare].bad;
          end
        end
      end
    end
  end

  // engine state; the test bank is shown two cycles before the start
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= '{default: EngIdle};
      bank_q <= '0;
      lead_q <= '0;
      start_q <= '0;
      retest_q <= '0;
      skip_q <= '0;
      cam_q <= '0;
      pending_q <= '0;
      next_bank_q <= '0;
      all_taken_q <= 1'b0;
    end else begin
      start_q <= '0;
      if ((take_bank != '0) || pass_over) begin
        next_bank_q <= next_bank_q + 1'b1;
        all_taken_q <= (next_bank_q == LastBank);
      end
      if (any_pending) begin
        pending_q <= pending_q & ~pick;
      end

      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        case (state_q[engine])
          EngIdle: begin
            if (take_bank[engine]) begin
              state_q[engine]  <= EngLead;
              bank_q[engine]   <= next_bank_q;
              lead_q[engine]   <= 1'b0;
              retest_q[engine] <= 1'b0;
              cam_q[engine]    <= 1'b0;
            end
          end
          EngLead: begin
            lead_q[engine] <= 1'b1;
            skip_q[engine] <= retest_q[engine] ? '0 : in_use[engine];
            if (lead_q[engine] && !busy_i[engine]) begin
              state_q[engine] <= EngRun;
              start_q[engine] <= 1'b1;
            end
          end
          EngRun: begin
            if (test_end[engine]) begin
              if (pass_i[engine]) begin
                state_q[engine] <= EngIdle;
              end else begin
                state_q[engine]   <= EngHold;
                pending_q[engine] <= 1'b1;
              end
            end
          end
          default: begin
            if (service_retest[engine]) begin
              state_q[engine]  <= EngLead;
              retest_q[engine] <= 1'b1;
            end else if (service_release[engine]) begin
              state_q[engine] <= EngIdle;
            end
            if (service_cam[engine]) begin
              cam_q[engine] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // soft repair plan: a spare in use is judged by its logical row, and a spare not in use by its
  // test row (the first test leaves out the test row of a spare in use)
  row_entry_t [SpareRows-1:0] plan_entry;
  logic [SpareRows-1:0] plan_mark;
  logic [SpareRows-1:0] plan_free;
  logical_set_t plan_rows;
  logic [FoundWidth-1:0] free_count;
  logic fits;

  always_comb begin
    plan_rows = rows_q[LogicalRows-1:0];
    for (int unsigned spare = 0; spare < SpareRows; spare++) begin
      plan_entry[spare] = entry_q[spare];
      if (entry_q[spare].valid && !entry_q[spare].bad) begin
        plan_mark[spare] = plan_rows[entry_q[spare].row];
      end else begin
        plan_mark[spare] = rows_q[LogicalRows+spare];
      end
      if (plan_mark[spare]) begin
        plan_entry[spare].bad   = 1'b1;
        plan_entry[spare].valid = 1'b0;
      end
      plan_free[spare] = !plan_entry[spare].valid && !plan_entry[spare].bad;
    end
  end

  always_comb begin
    free_count = '0;
    for (int unsigned spare = 0; spare < SpareRows; spare++) begin
      free_count = free_count + found_t'(free_q[spare]);
    end
  end

  assign fits = (found_q <= free_count);

  // next row to place, rows in ascending order onto spares in ascending order
  row_t placed_row;

  assign placed_row = found_row_q[placed_q[SpareIdWidth-1:0]];

  // table entries of the bank in service
  row_entry_t [SpareRows-1:0] service_entry;

  always_comb begin
    service_entry = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (service_bank_q == bank_id_t'(bank)) begin
        service_entry = entry_i[bank];
      end
    end
  end

  // service of one failed test at a time
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      service_q <= SvIdle;
      service_engine_q <= '0;
      service_bank_q <= '0;
      service_retest_q <= 1'b0;
      service_cam_q <= 1'b0;
      entry_q <= '0;
      rows_q <= '0;
      mark_q <= '0;
      free_q <= '0;
      left_q <= '0;
      found_q <= '0;
      found_row_q <= '0;
      placed_q <= '0;
      spare_q <= '0;
      wr_en_q <= 1'b0;
      wr_spare_q <= 1'b0;
      wr_entry_q <= '0;
      take_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_class_q <= ErrRepair;
      err_addr_q <= '0;
      retired_q <= '0;
      retired_count_q <= '0;
      soft_rows_q <= '0;
      cam_banks_q <= '0;
    end else begin
      wr_en_q <= 1'b0;
      take_q <= 1'b0;
      err_valid_q <= 1'b0;

      case (service_q)
        SvIdle: begin
          if (any_pending) begin
            service_q <= SvLoad;
            service_engine_q <= pick_engine;
            service_bank_q <= bank_q[pick_engine];
            service_retest_q <= retest_q[pick_engine];
            service_cam_q <= cam_q[pick_engine];
          end
        end
        SvLoad: begin
          entry_q <= service_entry;
          rows_q  <= fail_rows_i[service_engine_q];
          if (!service_retest_q) begin
            service_q <= SvPlan;
          end else if (service_cam_q) begin
            service_q <= SvTake;
          end else begin
            service_q <= SvRetire;
          end
        end
        SvPlan: begin
          service_q <= SvScan;
          entry_q <= plan_entry;
          mark_q <= plan_mark;
          free_q <= plan_free;
          left_q <= plan_rows;
          found_q <= '0;
        end
        SvScan: begin
          // failing rows one per cycle, counting stops past the spare count
          if ((left_q == '0) || (found_q == FoundMore)) begin
            service_q <= SvMark;
            spare_q   <= '0;
          end else begin
            left_q[lowest_row(left_q)] <= 1'b0;
            found_q <= found_q + 1'b1;
            for (int unsigned index = 0; index < SpareRows; index++) begin
              if (found_q == found_t'(index)) begin
                found_row_q[index] <= lowest_row(left_q);
              end
            end
          end
        end
        SvMark: begin
          // bad spares first, so that a moved row is never in both entries
          wr_en_q <= mark_q[spare_q];
          wr_spare_q <= spare_q[0];
          wr_entry_q <= entry_q[spare_q];
          if (spare_q == LastSpare) begin
            service_q <= fits ? SvAssign : SvTake;
            spare_q   <= '0;
            placed_q  <= '0;
          end else begin
            spare_q <= spare_q + 1'b1;
          end
        end
        SvAssign: begin
          if (free_q[spare_q] && (placed_q < found_q)) begin
            wr_en_q <= 1'b1;
            wr_spare_q <= spare_q[0];
            wr_entry_q <= '{bad: 1'b0, valid: 1'b1, source: RowSourceSoft, row: placed_row};
            err_valid_q <= 1'b1;
            err_class_q <= ErrRepair;
            err_addr_q <= ref_addr_t'(BankWords) + ref_addr_t'(placed_row);
            placed_q <= placed_q + 1'b1;
            soft_rows_q <= soft_rows_q + 1'b1;
          end
          if (spare_q == LastSpare) begin
            service_q <= SvRetest;
          end else begin
            spare_q <= spare_q + 1'b1;
          end
        end
        SvTake: begin
          take_q <= 1'b1;
          service_q <= SvVerdict;
        end
        SvVerdict: begin
          if (verdict_i) begin
            if (verdict_retest_i && !service_retest_q) begin
              service_q   <= SvRetest;
              cam_banks_q <= cam_banks_q + 1'b1;
            end else begin
              service_q <= SvRetire;
            end
          end
        end
        SvRetest: begin
          service_q <= SvIdle;
        end
        default: begin
          service_q <= SvIdle;
          for (int unsigned bank = 0; bank < NumBanks; bank++) begin
            if (service_bank_q == bank_id_t'(bank)) begin
              retired_q[bank] <= 1'b1;
            end
          end
          retired_count_q <= retired_count_q + 1'b1;
          err_valid_q <= 1'b1;
          err_class_q <= ErrRetire;
          err_addr_q <= '0;
        end
      endcase
    end
  end

  logic engines_idle;

  always_comb begin
    engines_idle = 1'b1;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      if ((state_q[engine] != EngIdle) || busy_i[engine]) begin
        engines_idle = 1'b0;
      end
    end
  end

  assign done_o = run_i && all_taken_q && (service_q == SvIdle) && (pending_q == '0)
      && engines_idle;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assign start_o[engine] = start_q[engine];
    assign bank_o[engine] = bank_q[engine];
    assign spare_rows_o[engine] = !retest_q[engine];
    assign skip_rows_o[engine] = skip_q[engine];
    assign test_valid_o[engine] = (state_q[engine] != EngIdle);
  end

  assign wr_en_o = wr_en_q;
  assign wr_bank_o = service_bank_q;
  assign wr_spare_o = wr_spare_q;
  assign wr_entry_o = wr_entry_q;
  assign take_o = take_q;
  assign take_engine_o = service_engine_q;
  assign take_bank_o = service_bank_q;
  assign take_retest_o = service_retest_q;
  assign err_valid_o = err_valid_q;
  assign err_class_o = err_class_q;
  assign err_mem_o = mem_id_t'(service_bank_q);
  assign err_addr_o = err_addr_q;
  assign retired_o = retired_q;
  assign retired_count_o = retired_count_q;
  assign soft_rows_o = soft_rows_q;
  assign cam_banks_o = cam_banks_q;

endmodule
