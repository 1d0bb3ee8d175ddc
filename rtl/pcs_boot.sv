module pcs_boot
  import pcs_pkg::*;
#(
    parameter  int unsigned NumChannels = 16,
    parameter  int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares,
    localparam int unsigned NumEngines  = NumBanks - 2 * NumChannels
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    output logic                                  fuse_req_o,
    output fuse_addr_t                            fuse_addr_o,
    input  logic                                  fuse_ack_i,
    input  fuse_word_t                            fuse_data_i,
    input  logic                                  boot_test_i,
    output logic                                  boot_done_o,
           pcs_power_if.view                      power,
    output logic                                  clear_start_o,
    output logic                   [NumBanks-1:0] clear_skip_o,
    input  logic                                  bank_clear_done_i,
    input  logic                                  ref_clear_done_i,
           pcs_test_if.march                      map_test         [NumEngines],
           pcs_test_if.map                        engine_test      [NumEngines],
           pcs_repair_if.allocator                map_repair,
           pcs_repair_if.map                      alloc_repair,
           pcs_rowmap_if.boot                     rowmap,
           pcs_assign_if.boot                     assignment,
           pcs_err_if.source                      err,
    output boot_status_t                          status_o,
    output logic                   [NumBanks-1:0] retired_o
);

  localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  // lowest bank of a set
  function automatic bank_id_t lowest_bank(logic [NumBanks-1:0] banks);
    bank_id_t index;
    index = '0;
    for (int unsigned bank = NumBanks; bank > 0; bank--) begin
      if (banks[bank-1]) begin
        index = bank_id_t'(bank - 1);
      end
    end
    return index;
  endfunction

  // phase
  boot_phase_e phase_q;
  logic test_run_q;
  logic boot_done_q;
  logic cycles_done_q;
  logic [BootCyclesWidth-1:0] cycles_q;
  logic active;

  logic fuse_done;
  logic test_done;
  logic assign_load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= BootPower;
      test_run_q <= 1'b0;
    end else begin
      case (phase_q)
        BootPower: begin
          if (power.boot_done) begin
            phase_q <= BootClear;
          end
        end
        BootClear: begin
          if (bank_clear_done_i) begin
            phase_q <= BootFuse;
          end
        end
        BootFuse: begin
          if (fuse_done) begin
            phase_q <= boot_test_i ? BootTest : BootAssign;
            test_run_q <= boot_test_i;
          end
        end
        BootTest: begin
          if (test_done) begin
            phase_q <= BootAssign;
          end
        end
        BootAssign: begin
          if (assign_load) begin
            phase_q <= BootDone;
          end
        end
        default: begin
          phase_q <= BootDone;
        end
      endcase
    end
  end

  // banks that did not come up in the power phase: left out of the clear and the boot test, and
  // retired at the role assignment, one retire report per cycle in bank order
  logic clear_start_q;
  logic [NumBanks-1:0] dead_q;
  bank_id_t dead_count_q;
  logic [NumBanks-1:0] dead_left_q;
  logic [NumBanks-1:0] dead_retired_q;
  logic dead_err_valid_q;
  bank_id_t dead_err_bank_q;
  bank_id_t dead_next;
  logic dead_pending;

  assign dead_next = lowest_bank(dead_left_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_start_q <= 1'b0;
      dead_q <= '0;
      dead_count_q <= '0;
      dead_left_q <= '0;
      dead_retired_q <= '0;
      dead_err_valid_q <= 1'b0;
      dead_err_bank_q <= '0;
    end else begin
      dead_count_q <= bank_id_t'($countones(dead_q));
      dead_err_valid_q <= 1'b0;
      if (phase_q == BootPower && power.boot_done) begin
        clear_start_q <= 1'b1;
        dead_q <= power.boot_dead;
        dead_left_q <= power.boot_dead;
      end
      if (phase_q == BootAssign && dead_left_q != '0) begin
        dead_err_valid_q <= 1'b1;
        dead_err_bank_q  <= dead_next;
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          if (dead_next == bank_id_t'(bank)) begin
            dead_left_q[bank] <= 1'b0;
            dead_retired_q[bank] <= 1'b1;
          end
        end
      end
    end
  end

  assign dead_pending  = (dead_left_q != '0) || dead_err_valid_q;

  assign clear_start_o = clear_start_q;
  assign clear_skip_o  = dead_q;

  // done once the roles are loaded and the reference store is clear
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boot_done_q <= 1'b0;
      cycles_q <= '0;
    end else begin
      if ((assign_load || phase_q == BootDone) && ref_clear_done_i) begin
        boot_done_q <= 1'b1;
      end
      if (!cycles_done_q) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // the top registers boot_done_o once more, so the count runs one cycle past boot_done_q
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_done_q <= 1'b0;
    end else begin
      cycles_done_q <= boot_done_q;
    end
  end

  assign active = (phase_q == BootPower) || (phase_q == BootClear) || (phase_q == BootFuse)
      || (phase_q == BootTest);

  // fuse load
  logic fuse_wr_en;
  bank_id_t fuse_wr_bank;
  logic fuse_wr_spare;
  row_entry_t fuse_wr_entry;
  logic fuse_err_valid;
  mem_id_t fuse_err_mem;
  ref_addr_t fuse_err_addr;
  check_t fuse_err_reason;
  logic [BootCountWidth-1:0] fuse_loaded;
  logic [BootCountWidth-1:0] fuse_refused;

  pcs_boot_fuse #(
      .NumBanks(NumBanks)
  ) u_fuse (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (phase_q == BootFuse),
      .done_o      (fuse_done),
      .fuse_req_o  (fuse_req_o),
      .fuse_addr_o (fuse_addr_o),
      .fuse_ack_i  (fuse_ack_i),
      .fuse_data_i (fuse_data_i),
      .wr_en_o     (fuse_wr_en),
      .wr_bank_o   (fuse_wr_bank),
      .wr_spare_o  (fuse_wr_spare),
      .wr_entry_o  (fuse_wr_entry),
      .err_valid_o (fuse_err_valid),
      .err_mem_o   (fuse_err_mem),
      .err_addr_o  (fuse_err_addr),
      .err_reason_o(fuse_err_reason),
      .loaded_o    (fuse_loaded),
      .refused_o   (fuse_refused)
  );

  // engine and allocator signals as flat arrays
  logic [NumEngines-1:0] boot_start;
  bank_id_t [NumEngines-1:0] boot_bank;
  logic [NumEngines-1:0] boot_spare_rows;
  logic [NumEngines-1:0][SpareRows-1:0] boot_skip_rows;
  logic [NumEngines-1:0] engine_busy;
  logic [NumEngines-1:0] engine_done;
  logic [NumEngines-1:0] engine_pass;
  row_set_t [NumEngines-1:0] engine_fail_rows;
  logic [NumEngines-1:0] engine_start;
  bank_id_t [NumEngines-1:0] engine_bank;
  logic [NumEngines-1:0] test_valid;

  logic boot_take;
  logic [EngineIdWidth-1:0] boot_take_engine;
  bank_id_t boot_take_bank;
  logic boot_take_retest;

  logic test_wr_en;
  bank_id_t test_wr_bank;
  logic test_wr_spare;
  row_entry_t test_wr_entry;
  logic test_err_valid;
  err_class_e test_err_class;
  mem_id_t test_err_mem;
  ref_addr_t test_err_addr;
  logic [NumBanks-1:0] test_retired;
  bank_id_t test_retired_count;
  logic [NumBanks-1:0] assign_retired;
  bank_id_t assign_retired_count;
  logic [BootCountWidth-1:0] soft_rows;
  logic [BootCountWidth-1:0] cam_banks;

  // boot test and soft repair
  pcs_boot_test #(
      .NumBanks  (NumBanks),
      .NumEngines(NumEngines)
  ) u_test (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (phase_q == BootTest),
      .skip_i          (dead_q),
      .done_o          (test_done),
      .start_o         (boot_start),
      .bank_o          (boot_bank),
      .spare_rows_o    (boot_spare_rows),
      .skip_rows_o     (boot_skip_rows),
      .busy_i          (engine_busy),
      .done_i          (engine_done),
      .pass_i          (engine_pass),
      .fail_rows_i     (engine_fail_rows),
      .test_valid_o    (test_valid),
      .wr_en_o         (test_wr_en),
      .wr_bank_o       (test_wr_bank),
      .wr_spare_o      (test_wr_spare),
      .wr_entry_o      (test_wr_entry),
      .entry_i         (rowmap.entry),
      .take_o          (boot_take),
      .take_engine_o   (boot_take_engine),
      .take_bank_o     (boot_take_bank),
      .take_retest_o   (boot_take_retest),
      .verdict_i       (alloc_repair.verdict),
      .verdict_retest_i(alloc_repair.retest),
      .err_valid_o     (test_err_valid),
      .err_class_o     (test_err_class),
      .err_mem_o       (test_err_mem),
      .err_addr_o      (test_err_addr),
      .retired_o       (test_retired),
      .retired_count_o (test_retired_count),
      .soft_rows_o     (soft_rows),
      .cam_banks_o     (cam_banks)
  );

  // role assignment, with the banks that did not come up among the failing banks
  logic no_spare;

  assign assign_retired = test_retired | dead_q;
  assign assign_retired_count = test_retired_count + dead_count_q;

  pcs_boot_assign #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_assign (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (phase_q == BootAssign),
      .test_run_i     (test_run_q),
      .retired_i      (assign_retired),
      .retired_count_i(assign_retired_count),
      .hold_i         (dead_pending),
      .load_o         (assign_load),
      .role_o         (assignment.role),
      .owner_o        (assignment.owner),
      .live_o         (assignment.live),
      .accum_bank_o   (assignment.accum_bank),
      .readout_bank_o (assignment.readout_bank),
      .no_spare_o     (no_spare)
  );

  assign assignment.load = assign_load;

  assign retired_o = test_retired | dead_retired_q;

  // engines: the boot test while active, the bank map after it
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    assign engine_busy[engine] = engine_test[engine].busy;
    assign engine_done[engine] = engine_test[engine].done;
    assign engine_pass[engine] = engine_test[engine].pass;
    assign engine_fail_rows[engine] = engine_test[engine].fail_rows;
    assign engine_start[engine] = active ? boot_start[engine] : map_test[engine].start;
    assign engine_bank[engine] = active ? boot_bank[engine] : map_test[engine].bank;

    assign engine_test[engine].start = engine_start[engine];
    assign engine_test[engine].bank = engine_bank[engine];
    assign engine_test[engine].boot = active || map_test[engine].boot;
    assign engine_test[engine].spare_rows = active ? boot_spare_rows[engine]
        : map_test[engine].spare_rows;
    assign engine_test[engine].skip_rows = active ? boot_skip_rows[engine]
        : map_test[engine].skip_rows;
    assign engine_test[engine].wake = !active && map_test[engine].wake;

    assign map_test[engine].busy = !active && engine_test[engine].busy;
    assign map_test[engine].done = !active && engine_test[engine].done;
    assign map_test[engine].pass = !active && engine_test[engine].pass;
    assign map_test[engine].fail_count = engine_test[engine].fail_count;
    assign map_test[engine].fail_overflow = engine_test[engine].fail_overflow;
    assign map_test[engine].fail_word = engine_test[engine].fail_word;
    assign map_test[engine].fail_rows = engine_test[engine].fail_rows;
  end

  // allocator: boot takes while active, the bank map after it
  assign alloc_repair.take = active ? boot_take : map_repair.take;
  assign alloc_repair.take_engine = active ? boot_take_engine : map_repair.take_engine;
  assign alloc_repair.take_bank = active ? boot_take_bank : map_repair.take_bank;
  assign alloc_repair.take_retest = active ? boot_take_retest : map_repair.take_retest;
  assign alloc_repair.free = !active && map_repair.free;
  assign alloc_repair.free_bank = map_repair.free_bank;
  assign map_repair.verdict = !active && alloc_repair.verdict;
  assign map_repair.retest = alloc_repair.retest;
  assign map_repair.bank = alloc_repair.bank;

  // row map: fuse writes and soft repair writes fall in different phases
  assign rowmap.active = active;
  assign rowmap.test_valid = test_valid;
  assign rowmap.test_bank = boot_bank;
  assign rowmap.wr_en = fuse_wr_en || test_wr_en;
  assign rowmap.wr_bank = fuse_wr_en ? fuse_wr_bank : test_wr_bank;
  assign rowmap.wr_spare = fuse_wr_en ? fuse_wr_spare : test_wr_spare;
  assign rowmap.wr_entry = fuse_wr_en ? fuse_wr_entry : test_wr_entry;

  // reports: each phase has one source, and each source sends one report per cycle at most
  always_comb begin
    err.valid = fuse_err_valid || test_err_valid || dead_err_valid_q || no_spare;
    err.err_class = ErrNoSpare;
    err.mem = '0;
    err.addr = '0;
    err.syndrome = '0;
    if (fuse_err_valid) begin
      err.err_class = ErrFuse;
      err.mem = fuse_err_mem;
      err.addr = fuse_err_addr;
      err.syndrome = fuse_err_reason;
    end else if (test_err_valid) begin
      err.err_class = test_err_class;
      err.mem = test_err_mem;
      err.addr = test_err_addr;
    end else if (dead_err_valid_q) begin
      err.err_class = ErrRetire;
      err.mem = mem_id_t'(dead_err_bank_q);
    end
  end

  // status
  // done shows with boot_done_o at the port; until then a finished assignment reads as assign
  assign status_o.phase = cycles_done_q ? BootDone : (phase_q == BootDone) ? BootAssign : phase_q;
  assign status_o.test_run = test_run_q;
  assign status_o.fuse_loaded = fuse_loaded;
  assign status_o.fuse_refused = fuse_refused;
  assign status_o.soft_rows = soft_rows;
  assign status_o.cam_banks = cam_banks;
  assign status_o.cycles = cycles_q;

  assign boot_done_o = boot_done_q;

  // boot reads only the power phase's results from the power view
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_power;
  assign unused_power = ^{
    power.want, power.state, power.ret, power.on, power.fault, power.gatings, power.wakes,
    power.errors
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
