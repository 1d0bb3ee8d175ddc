module pcs_boot_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks   = 34,
    parameter int unsigned NumEngines = 2
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input boot_phase_e                       phase_q,
    input logic                              active,
    input logic                              boot_done_q,
    input logic        [BootCyclesWidth-1:0] cycles_q,
    input logic                              fuse_req,
    input fuse_addr_t                        fuse_addr,
    input logic                              fuse_ack,
    input logic                              fuse_err_valid,
    input check_t                            fuse_err_reason,
    input logic                              test_err_valid,
    input logic                              dead_err_valid,
    input bank_id_t                          dead_err_bank,
    input logic                              no_spare,
    input logic                              assign_load,
    input logic        [     NumEngines-1:0] test_valid,
    input bank_id_t    [     NumEngines-1:0] test_bank,
    input logic        [     NumEngines-1:0] engine_start,
    input bank_id_t    [     NumEngines-1:0] engine_bank,
    input logic        [     NumEngines-1:0] engine_busy,
    input logic        [     NumEngines-1:0] engine_done,
    input logic                              take,
    input logic                              verdict,
    input logic                              wr_en,
    input bank_id_t                          wr_bank,
    input logic                              wr_spare,
    input row_entry_t                        wr_entry,
    input logic                              power_done,
    input logic        [       NumBanks-1:0] power_dead,
    input logic                              clear_start,
    input logic        [       NumBanks-1:0] clear_skip,
    input logic        [       NumBanks-1:0] retired
);

  localparam int unsigned ReqCountWidth = $clog2(FuseTimeout + 1);
  localparam logic [ReqCountWidth-1:0] ReqLast = ReqCountWidth'(FuseTimeout - 1);
  localparam int unsigned LeadCycles = 2;
  localparam fuse_addr_t FuseWords = fuse_addr_t'(2 * NumBanks);

  int unsigned failures = 0;

  function automatic void flag(string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic logic phase_step(boot_phase_e from, boot_phase_e to);
    case (from)
      BootPower: return to == BootClear;
      BootClear: return to == BootFuse;
      BootFuse: return (to == BootTest) || (to == BootAssign);
      BootTest: return to == BootAssign;
      BootAssign: return to == BootDone;
      default: return 1'b0;
    endcase
  endfunction

  // the disable condition takes the reset's current value, so a reset of one cycle can end
  // before an attempt that started under it finishes; the sampled reset in the antecedent of
  // every two-cycle property keeps such attempts out

  // own copies of the previous cycle
  logic running_q;
  boot_phase_e phase_prev_q;
  logic done_prev_q;
  logic done_prev2_q;
  logic [BootCyclesWidth-1:0] cycles_prev_q;
  logic [ReqCountWidth-1:0] req_cycles_q;
  logic fuse_seen_q;
  fuse_addr_t fuse_last_q;
  logic fuse_ended_q;
  logic loaded_q;
  logic take_open_q;
  logic [NumEngines-1:0] valid_prev_q;
  bank_id_t [NumEngines-1:0] bank_prev_q;
  logic [NumEngines-1:0][1:0] lead_q;
  row_entry_t [NumBanks-1:0][SpareRows-1:0] table_q;

  logic [NumEngines-1:0] bank_moved;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_moved
    assign bank_moved[engine] = test_bank[engine] != bank_prev_q[engine];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      phase_prev_q <= BootPower;
      done_prev_q <= 1'b0;
      done_prev2_q <= 1'b0;
      cycles_prev_q <= '0;
      req_cycles_q <= '0;
      fuse_seen_q <= 1'b0;
      fuse_last_q <= '0;
      fuse_ended_q <= 1'b0;
      loaded_q <= 1'b0;
      take_open_q <= 1'b0;
      valid_prev_q <= '0;
      bank_prev_q <= '0;
      lead_q <= '0;
      table_q <= '0;
    end else begin
      running_q <= 1'b1;
      phase_prev_q <= phase_q;
      done_prev_q <= boot_done_q;
      done_prev2_q <= done_prev_q;
      cycles_prev_q <= cycles_q;
      req_cycles_q <= fuse_req ? req_cycles_q + 1'b1 : '0;
      if (fuse_req) begin
        fuse_seen_q <= 1'b1;
        fuse_last_q <= fuse_addr;
      end
      if (fuse_err_valid && fuse_err_reason == FuseErrTimeout) begin
        fuse_ended_q <= 1'b1;
      end
      if (assign_load) begin
        loaded_q <= 1'b1;
      end
      take_open_q  <= (take || take_open_q) && !verdict;
      valid_prev_q <= test_valid;
      bank_prev_q  <= test_bank;
      for (int unsigned engine = 0; engine < NumEngines; engine++) begin
        if (!test_valid[engine] || (valid_prev_q[engine] && bank_moved[engine])) begin
          lead_q[engine] <= '0;
        end else if (lead_q[engine] != 2'(LeadCycles)) begin
          lead_q[engine] <= lead_q[engine] + 1'b1;
        end
      end
      if (wr_en) begin
        table_q[wr_bank][wr_spare] <= wr_entry;
      end
    end
  end

  // phases
  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && phase_q != phase_prev_q |-> phase_step(
      phase_prev_q, phase_q
  ))
  else flag($sformatf("phase %0d follows phase %0d", phase_q, phase_prev_q));

  a_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active == (phase_q == BootPower || phase_q == BootClear || phase_q == BootFuse
      || phase_q == BootTest))
  else flag("row map active outside the power, clear, fuse and test phases");

  a_reset_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running_q |-> phase_q == BootPower)
  else flag("boot does not restart from the power phase");

  // power phase: the clear starts once every acknowledge has settled, and leaves out the banks
  // that did not come up
  a_power_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && phase_prev_q == BootPower && phase_q != BootPower |-> $past(
      power_done
  ))
  else flag("power phase ended before every acknowledge settled");

  a_clear_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_start == (phase_q != BootPower))
  else flag("clear start outside the phases after the power phase");

  a_clear_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && phase_prev_q == BootPower && phase_q != BootPower |->
      clear_skip == $past(
      power_dead
  ))
  else flag("clear leaves out other banks than those that did not come up");

  a_skip_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && phase_prev_q != BootPower |-> $stable(
      clear_skip
  ))
  else flag("banks left out of the clear changed after the power phase");

  // a bank that did not come up is never tested, and is retired by the role assignment
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_dead
    a_dead_untested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active && test_valid[engine] |-> (clear_skip & (NumBanks'(1) << test_bank[engine])) == '0)
    else
      flag($sformatf("engine %0d tests bank %0d that did not come up", engine, test_bank[engine]));
  end

  a_dead_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dead_err_valid |-> phase_q == BootAssign
      && (clear_skip & (NumBanks'(1) << dead_err_bank)) != '0)
  else flag($sformatf("retire report of bank %0d outside the assignment", dead_err_bank));

  a_dead_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      assign_load |-> (clear_skip & ~retired) == '0)
  else flag("role assignment before every bank that did not come up is retired");

  // boot done
  a_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q && done_prev_q |-> boot_done_q)
  else flag("boot done fell");

  a_done_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boot_done_q |-> phase_q == BootDone)
  else flag("boot done outside the done phase");

  a_done_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boot_done_q |-> loaded_q)
  else flag("boot done without a role assignment");

  a_load_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      assign_load |-> !loaded_q && phase_q == BootAssign)
  else flag("role assignment loaded twice or outside the assign phase");

  a_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q |-> cycles_q == (done_prev2_q ? cycles_prev_q : cycles_prev_q + 1'b1))
  else flag($sformatf("boot cycle count %0d after %0d", cycles_q, cycles_prev_q));

  // fuse port
  a_fuse_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_req |-> phase_q == BootFuse)
  else flag("fuse request outside the fuse phase");

  a_fuse_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_req && req_cycles_q != '0 |-> fuse_addr == fuse_last_q)
  else flag("fuse address changed under a request");

  a_fuse_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && fuse_req && !fuse_ack && req_cycles_q < ReqLast |=> fuse_req)
  else flag("fuse request dropped without an acknowledge");

  a_fuse_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && fuse_req && fuse_ack |=> !fuse_req)
  else flag("fuse request held after its acknowledge");

  a_fuse_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_req |-> req_cycles_q < ReqCountWidth'(FuseTimeout))
  else flag("fuse request past the timeout");

  a_fuse_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_req && req_cycles_q == '0 |->
      fuse_addr == (fuse_seen_q ? fuse_last_q + 1'b1 : '0) && fuse_addr < FuseWords)
  else flag($sformatf("fuse word %0d out of order", fuse_addr));

  a_fuse_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_ended_q |-> !fuse_req)
  else flag("fuse word read after a timeout");

  // reports, one per cycle
  a_report_sources :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fuse_err_valid, test_err_valid, dead_err_valid, no_spare}
  ))
  else flag("two boot reports in one cycle");

  // boot test: the test bank leads the start by two cycles and stays until the test is over
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    a_start_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active && engine_start[engine] |->
        test_valid[engine] && lead_q[engine] == 2'(LeadCycles)
        && test_bank[engine] == engine_bank[engine])
    else flag($sformatf("engine %0d started without its lead", engine));

    a_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active && engine_start[engine] |-> !engine_busy[engine])
    else flag($sformatf("engine %0d started while busy", engine));

    a_test_covered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        active && (engine_busy[engine] || engine_done[engine]) |-> test_valid[engine])
    else flag($sformatf("engine %0d tests without a test bank", engine));

    a_bank_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_prev_q[engine] && test_valid[engine] |-> test_bank[engine] == bank_prev_q[engine])
    else flag($sformatf("test bank of engine %0d changed", engine));

    for (genvar other = engine + 1; other < NumEngines; other++) begin : g_other
      a_bank_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          test_valid[engine] && test_valid[other] |-> test_bank[engine] != test_bank[other])
      else flag($sformatf("engines %0d and %0d test one bank", engine, other));
    end
  end

  a_test_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active |-> test_valid == '0)
  else flag("test bank shown after the boot test");

  a_engines_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && phase_prev_q == BootTest && !active |-> engine_busy == '0)
  else flag("engine still testing after the boot test");

  // allocator, one failed test at a time
  a_take_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> active && !take_open_q)
  else flag("boot take outside the test or during an allocation");

  // row map: writes in the fuse and test phases, never two entries on one row
  a_write_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en |-> phase_q == BootFuse || phase_q == BootTest)
  else flag("row map written outside the fuse and test phases");

  a_write_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en && wr_entry.valid && !wr_entry.bad |->
      !(table_q[wr_bank][!wr_spare].valid && !table_q[wr_bank][!wr_spare].bad
      && table_q[wr_bank][!wr_spare].row == wr_entry.row))
  else flag($sformatf("bank %0d row %0d mapped twice", wr_bank, wr_entry.row));

  a_write_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en |-> !(wr_entry.valid && wr_entry.bad) && wr_bank < bank_id_t'(NumBanks))
  else flag($sformatf("bank %0d written with an entry both valid and bad", wr_bank));

endmodule

bind pcs_boot pcs_boot_checker #(
    .NumBanks  (NumBanks),
    .NumEngines(NumEngines)
) u_pcs_boot_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_q        (phase_q),
    .active         (active),
    .boot_done_q    (boot_done_q),
    .cycles_q       (cycles_q),
    .fuse_req       (fuse_req_o),
    .fuse_addr      (fuse_addr_o),
    .fuse_ack       (fuse_ack_i),
    .fuse_err_valid (fuse_err_valid),
    .fuse_err_reason(fuse_err_reason),
    .test_err_valid (test_err_valid),
    .dead_err_valid (dead_err_valid_q),
    .dead_err_bank  (dead_err_bank_q),
    .no_spare       (no_spare),
    .assign_load    (assign_load),
    .test_valid     (test_valid),
    .test_bank      (boot_bank),
    .engine_start   (engine_start),
    .engine_bank    (engine_bank),
    .engine_busy    (engine_busy),
    .engine_done    (engine_done),
    .take           (boot_take),
    .verdict        (alloc_repair.verdict),
    .wr_en          (rowmap.wr_en),
    .wr_bank        (rowmap.wr_bank),
    .wr_spare       (rowmap.wr_spare),
    .wr_entry       (rowmap.wr_entry),
    .power_done     (power.boot_done),
    .power_dead     (power.boot_dead),
    .clear_start    (clear_start_o),
    .clear_skip     (clear_skip_o),
    .retired        (retired_o)
);
