module pcs_bank_map_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares,
    parameter int unsigned NumEngines = NumBanks - 2 * NumChannels
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_seen_q,
    input logic        [ NumChannels-1:0] live_q,
    input logic        [ NumChannels-1:0] take,
    input logic        [ NumChannels-1:0] overrun,
    input logic        [ NumChannels-1:0] boundary,
    input logic        [ NumChannels-1:0] drained,
    input logic        [ NumChannels-1:0] seal,
    input logic        [ NumChannels-1:0] enable_q,
    input bank_role_e  [    NumBanks-1:0] role_q,
    input channel_id_t [    NumBanks-1:0] owner_q,
    input logic        [    NumBanks-1:0] draining_q,
    input logic        [    NumBanks-1:0] queued_q,
    input logic        [    NumBanks-1:0] cleared_q,
    input logic        [ NumChannels-1:0] accum_valid_q,
    input bank_id_t    [ NumChannels-1:0] accum_bank_q,
    input bank_id_t    [ NumChannels-1:0] oldest_q,
    input logic        [ NumChannels-1:0] second_valid_q,
    input bank_id_t    [ NumChannels-1:0] second_q,
    input logic        [ NumChannels-1:0] oldest_idle_q,
    input logic        [ NumChannels-1:0] second_idle_q,
    input logic        [ NumChannels-1:0] next_valid_q,
    input bank_id_t    [ NumChannels-1:0] next_bank_q,
    input logic        [ NumChannels-1:0] drain_wait_q,
    input logic        [ NumChannels-1:0] drain_pending_q,
    input bank_id_t    [ NumChannels-1:0] drain_bank_q,
    input logic                           exchange,
    input logic                           armed_valid_q,
    input logic        [    NumBanks-1:0] armed_set_q,
    input logic                           rotation_enable,
    input logic        [    NumBanks-1:0] retire_set,
    input logic        [    NumBanks-1:0] retire_pending,
    input logic                           err_valid,
    input err_class_e                     err_class,
    input mem_id_t                        err_mem,
    input logic        [    NumBanks-1:0] is_ready,
    input logic                           spare_ok,
    input logic        [  NumEngines-1:0] test_start,
    input logic                           job_valid,
    input logic                           job_ready,
    input channel_id_t                    job_channel,
    input bank_id_t                       job_bank,
    input hist_len_e                      job_length,
    input logic        [SlotSeqWidth-1:0] job_seq,
    input logic                           done,
    input bank_id_t                       done_bank,
    input logic                           job_order_overflow,
    input logic        [ NumChannels-1:0] job_channel_overflow,
    input logic                           report_overrun_lost
);

  localparam int unsigned DrainLimit = 16;
  localparam int unsigned JobTrack = 2 * NumChannels;

  function automatic logic bank_bit(logic [NumBanks-1:0] set, bank_id_t bank);
    logic value;
    value = 1'b0;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      if (bank == bank_id_t'(index)) begin
        value = set[index];
      end
    end
    return value;
  endfunction

  function automatic logic channel_flag(logic [NumChannels-1:0] set, channel_id_t channel);
    logic value;
    value = 1'b0;
    for (int unsigned index = 0; index < NumChannels; index++) begin
      if (channel == channel_id_t'(index)) begin
        value = set[index];
      end
    end
    return value;
  endfunction

  function automatic bank_role_e bank_role(bank_role_e [NumBanks-1:0] roles, bank_id_t bank);
    bank_role_e value;
    value = RoleRetired;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      if (bank == bank_id_t'(index)) begin
        value = roles[index];
      end
    end
    return value;
  endfunction

  function automatic channel_id_t bank_owner(channel_id_t [NumBanks-1:0] owners, bank_id_t bank);
    channel_id_t value;
    value = '0;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      if (bank == bank_id_t'(index)) begin
        value = owners[index];
      end
    end
    return value;
  endfunction

  function automatic logic drain_holds(logic [NumChannels-1:0] pending,
                                       bank_id_t [NumChannels-1:0] banks, channel_id_t channel,
                                       bank_id_t bank);
    logic value;
    value = 1'b0;
    for (int unsigned index = 0; index < NumChannels; index++) begin
      if (channel == channel_id_t'(index)) begin
        value = pending[index] && banks[index] == bank;
      end
    end
    return value;
  endfunction

  // failures are counted so that a testbench can report them
  int unsigned failures = 0;

  function automatic void flag(string message);
    failures++;
    $error("%s", message);
  endfunction

  // banks in service, and how many cycles each has been in service, saturating
  localparam int unsigned EntryWindow = 4;
  localparam int unsigned RunWidth = 3;

  logic [NumBanks-1:0] in_service;
  logic [NumBanks-1:0] exchangeable;
  logic [NumBanks-1:0] bank_idle;
  logic [NumBanks-1:0] settled;
  logic [NumBanks-1:0] owner_boundary;
  logic [NumBanks-1:0][RunWidth-1:0] service_run_q;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      in_service[bank] = role_q[bank] == RoleAccum || role_q[bank] == RoleReadout;
      exchangeable[bank] = role_q[bank] == RoleReadout
          || (role_q[bank] == RoleAccum && !channel_flag(enable_q, owner_q[bank]));
      bank_idle[bank] = !draining_q[bank] && cleared_q[bank] && !queued_q[bank];
      settled[bank] = service_run_q[bank] > RunWidth'(EntryWindow);
      owner_boundary[bank] = channel_flag(boundary, owner_q[bank]);
    end
  end

  // banks in service at reset count as long in service
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (!rst_ni) begin
        service_run_q[bank] <= '1;
      end else if (!in_service[bank]) begin
        service_run_q[bank] <= '0;
      end else if (service_run_q[bank] != '1) begin
        service_run_q[bank] <= service_run_q[bank] + 1'b1;
      end
    end
  end

  // channel views agree with the role table
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    localparam channel_id_t Channel = channel_id_t'(channel);
    int unsigned accum_count;
    int unsigned readout_count;
    int unsigned drain_age;

    always_comb begin
      accum_count   = 0;
      readout_count = 0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (owner_q[bank] == Channel && role_q[bank] == RoleAccum) begin
          accum_count++;
        end
        if (owner_q[bank] == Channel && role_q[bank] == RoleReadout) begin
          readout_count++;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) accum_count <= 1)
    else flag($sformatf("channel %0d has %0d accumulate banks", channel, accum_count));

    assert property (@(posedge clk_i) disable iff (!rst_ni) readout_count <= 2)
    else flag($sformatf("channel %0d has %0d readout banks", channel, readout_count));

    // a channel without banks owns none and never takes, seals or overruns
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accum_count + readout_count == (live_q[channel] ? 2 : 0))
    else flag($sformatf("channel %0d owns %0d banks", channel, accum_count + readout_count));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q[channel] |-> accum_valid_q[channel] != second_valid_q[channel])
    else
      flag($sformatf(
           "channel %0d has neither or both of an accumulate and a second readout bank", channel));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !live_q[channel] |-> !accum_valid_q[channel] && !second_valid_q[channel]
        && !next_valid_q[channel])
    else flag($sformatf("channel %0d has a bank but none was assigned", channel));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !live_q[channel] |-> !seal[channel] && !take[channel] && !overrun[channel])
    else flag($sformatf("channel %0d without banks sealed, took or overran", channel));

    assert property (@(posedge clk_i) disable iff (!rst_ni) accum_valid_q[channel] |-> bank_role(
        role_q, accum_bank_q[channel]
    ) == RoleAccum && bank_owner(
        owner_q, accum_bank_q[channel]
    ) == Channel)
    else
      flag($sformatf(
           "channel %0d accumulate bank %0d not in the table", channel, accum_bank_q[channel]));

    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[channel] |-> bank_role(
        role_q, oldest_q[channel]
    ) == RoleReadout && bank_owner(
        owner_q, oldest_q[channel]
    ) == Channel)
    else
      flag($sformatf("channel %0d readout bank %0d not in the table", channel, oldest_q[channel]));

    assert property (@(posedge clk_i) disable iff (!rst_ni) second_valid_q[channel] |-> bank_role(
        role_q, second_q[channel]
    ) == RoleReadout && bank_owner(
        owner_q, second_q[channel]
    ) == Channel)
    else
      flag($sformatf(
           "channel %0d second readout bank %0d not in the table", channel, second_q[channel]));

    // the idle flags kept per channel agree with the role table
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q[channel] |-> oldest_idle_q[channel] == bank_bit(
        bank_idle, oldest_q[channel]
    ))
    else
      flag($sformatf(
           "channel %0d idle flag of readout bank %0d out of step", channel, oldest_q[channel]));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        second_valid_q[channel] |-> second_idle_q[channel] == bank_bit(
        bank_idle, second_q[channel]
    ))
    else
      flag(
          $sformatf(
          "channel %0d idle flag of second readout bank %0d out of step", channel, second_q[channel]
          ));

    // the next-slot bank is what the registered state gives
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        next_valid_q[channel] == (live_q[channel] && ((accum_valid_q[channel] && !enable_q[channel])
                                  || bank_bit(
        bank_idle, oldest_q[channel]
    ))))
    else flag($sformatf("channel %0d next-slot bank valid out of step", channel));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        next_bank_q[channel] == ((accum_valid_q[channel] && !enable_q[channel])
                                 ? accum_bank_q[channel] : oldest_q[channel]))
    else flag($sformatf("channel %0d next-slot bank out of step", channel));

    // drain handshake: one drained per boundary, within DrainLimit cycles
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !drain_wait_q[channel]) begin
        drain_age <= 0;
      end else begin
        drain_age <= drain_age + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) drain_age <= DrainLimit)
    else
      flag($sformatf(
           "channel %0d drained later than %0d cycles after its boundary", channel, DrainLimit));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drained[channel] |-> drain_wait_q[channel] || boundary[channel])
    else flag($sformatf("channel %0d drained without a boundary", channel));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        boundary[channel] && drain_wait_q[channel] |-> drained[channel])
    else flag($sformatf("channel %0d boundary before the previous drained", channel));

    assert property (@(posedge clk_i) disable iff (!rst_ni) drain_pending_q[channel] |-> bank_bit(
        draining_q, drain_bank_q[channel]
    ) && drain_wait_q[channel])
    else flag($sformatf("channel %0d drain bank %0d not draining", channel, drain_bank_q[channel]));

    assert property (@(posedge clk_i) disable iff (!rst_ni) !job_channel_overflow[channel])
    else flag($sformatf("channel %0d readout job queue overflow", channel));
  end

  // flags of each bank
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        draining_q[bank] |-> role_q[bank] == RoleReadout
        && drain_holds(
        drain_pending_q, drain_bank_q, owner_q[bank], bank_id_t'(bank)
    ))
    else flag($sformatf("bank %0d draining outside a drain", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queued_q[bank] |-> role_q[bank] == RoleReadout && !cleared_q[bank])
    else flag($sformatf("bank %0d queued but not an unread readout bank", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_seen_q && role_q[bank] == RoleReadout && !cleared_q[bank] |-> queued_q[bank])
    else flag($sformatf("bank %0d holds an unread slot without a job", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        role_q[bank] == RoleReady |-> cleared_q[bank])
    else flag($sformatf("ready bank %0d not cleared", bank));
  end

  // spares: every bank that no channel owns is testing, ready or retired
  int unsigned spare_count;
  int unsigned live_count;

  always_comb begin
    live_count  = $countones(live_q);
    spare_count = 0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (role_q[bank] == RoleTesting || role_q[bank] == RoleReady || role_q[bank] == RoleRetired)
      begin
        spare_count++;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_count == NumBanks - 2 * live_count)
  else
    flag($sformatf(
         "%0d banks outside the channels, expected %0d", spare_count, NumBanks - 2 * live_count));

  // exchange of an armed, exchangeable and idle bank, never at its channel's boundary, and in
  // the first cycle in which it can take place
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exchange |-> armed_valid_q && rotation_enable && (|(armed_set_q & exchangeable)))
  else flag($sformatf("exchange of a bank that is not exchangeable"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exchange |-> (|(armed_set_q & bank_idle)) && (|is_ready) && spare_ok)
  else flag($sformatf("exchange of a bank that is not idle, or without a ready bank"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exchange |-> !(|(armed_set_q & owner_boundary)))
  else flag($sformatf("exchange in a boundary cycle of the bank's channel"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      armed_valid_q && rotation_enable && spare_ok
      && (|(armed_set_q & exchangeable & bank_idle & ~owner_boundary)) |-> exchange)
  else flag($sformatf("armed bank exchangeable and idle but not exchanged"));

  // state of the cycle before
  logic armed_before_q;
  logic rotation_before_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_before_q <= 1'b0;
      rotation_before_q <= 1'b0;
    end else begin
      armed_before_q <= armed_valid_q;
      rotation_before_q <= rotation_enable;
    end
  end

  // only a bank in service is armed, never one that entered service in the last four cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      armed_valid_q |-> (|(armed_set_q & in_service)))
  else flag($sformatf("armed bank not in service"));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      armed_valid_q && !armed_before_q |-> (|(armed_set_q & settled)))
  else flag($sformatf("armed a bank that entered service in the last %0d cycles", EntryWindow));

  // retirements wait as pending bits and are reported one a cycle, ahead of no_spare and
  // overruns, so that their alarm never waits behind other reports
  localparam int unsigned RetireReportLimit = 8;
  logic [NumBanks-1:0][3:0] retire_age_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (!rst_ni || !retire_pending[bank]) begin
        retire_age_q[bank] <= '0;
      end else if (retire_age_q[bank] != '1) begin
        retire_age_q[bank] <= retire_age_q[bank] + 1'b1;
      end
    end
  end

  logic [NumBanks-1:0] retire_pending_before_q;

  always_ff @(posedge clk_i) begin
    retire_pending_before_q <= retire_pending;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) |retire_pending |=> err_valid
      && err_class == ErrRetire && bank_bit(
      retire_pending_before_q, bank_id_t'(err_mem)
  ))
  else flag($sformatf("pending retirement not reported in the next cycle"));

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_retire
    assert property (@(posedge clk_i) disable iff (!rst_ni) retire_set[bank] |=> retire_pending[bank])
    else flag($sformatf("retirement of bank %0d not pending for its report", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(retire_age_q[bank]) < RetireReportLimit)
    else flag($sformatf("retirement of bank %0d waits over %0d cycles", bank, RetireReportLimit));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_set[bank] |-> role_q[bank] != RoleRetired)
    else flag($sformatf("bank %0d retired twice", bank));
  end

  // rotation off: no arming, no test start
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rotation_before_q |-> !armed_valid_q)
  else flag($sformatf("bank armed while rotation is off"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !rotation_before_q |-> !(|test_start))
  else flag($sformatf("test started while rotation is off"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) |test_start |-> init_seen_q)
  else flag($sformatf("test started before init_done"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(armed_set_q))
  else flag($sformatf("more than one bank armed"));

  // readout job handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid && !job_ready |=> job_valid && $stable(
      job_channel
  ) && $stable(
      job_bank
  ) && $stable(
      job_length
  ) && $stable(
      job_seq
  ))
  else flag($sformatf("readout job changed before it was taken"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> bank_role(
      role_q, job_bank
  ) == RoleReadout && bank_owner(
      owner_q, job_bank
  ) == job_channel && bank_bit(
      queued_q, job_bank
  ) && !bank_bit(
      draining_q, job_bank
  ))
  else flag($sformatf("readout job for bank %0d that is not a drained readout bank", job_bank));

  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> bank_role(
      role_q, done_bank
  ) == RoleReadout && bank_bit(
      queued_q, done_bank
  ) && !bank_bit(
      draining_q, done_bank
  ))
  else flag($sformatf("done for bank %0d that is not a queued readout bank", done_bank));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_order_overflow)
  else flag($sformatf("readout order queue overflow"));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !report_overrun_lost)
  else flag($sformatf("overrun report lost"));

  // job order: the taken job is the oldest sealed slot, lowest channel first
  logic [31:0] cycle_q;
  logic [NumBanks-1:0] waiting_q;
  logic [NumBanks-1:0][31:0] sealed_at_q;
  bank_id_t [JobTrack-1:0] taken_q;
  int unsigned taken_count_q;
  logic [$clog2(NumBanks)-1:0] job_index;

  assign job_index = job_bank[$clog2(NumBanks)-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      waiting_q <= '0;
      taken_count_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      // one loop over the other banks, because a loop over every pair unrolls
      // into one function too large for the C++ compiler at 16 channels
      if (job_valid && job_ready && 32'(job_bank) < NumBanks) begin
        for (int unsigned other = 0; other < NumBanks; other++) begin
          if (waiting_q[other] && bank_id_t'(other) != job_bank) begin
            logic younger;
            younger = sealed_at_q[other] > sealed_at_q[job_index];
            younger |= sealed_at_q[other] == sealed_at_q[job_index]
                && owner_q[other] > owner_q[job_index];
            assert (younger)
            else
              flag($sformatf("readout job bank %0d taken ahead of older bank %0d", job_bank, other
                   ));
          end
        end
        waiting_q[job_index] <= 1'b0;
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned channel = 0; channel < NumChannels; channel++) begin
          if (seal[channel] && accum_bank_q[channel] == bank_id_t'(bank)) begin
            waiting_q[bank]   <= 1'b1;
            sealed_at_q[bank] <= cycle_q;
          end
        end
      end

      // done in the order the jobs were taken
      if (done) begin
        assert (taken_count_q > 0 && taken_q[0] == done_bank)
        else flag($sformatf("done for bank %0d out of job order", done_bank));
      end
      begin
        int unsigned count;
        bank_id_t [JobTrack-1:0] list;
        list  = taken_q;
        count = taken_count_q;
        if (done && count > 0) begin
          for (int unsigned index = 0; index + 1 < JobTrack; index++) begin
            list[index] = list[index+1];
          end
          count--;
        end
        if (job_valid && job_ready && count < JobTrack) begin
          list[count] = job_bank;
          count++;
        end
        taken_q <= list;
        taken_count_q <= count;
      end
    end
  end

endmodule

bind pcs_bank_map pcs_bank_map_checker #(
    .NumChannels(NumChannels),
    .NumBanks   (NumBanks)
) u_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_seen_q         (init_seen_q),
    .live_q              (live_q),
    .take                (take),
    .overrun             (overrun),
    .boundary            (boundary),
    .drained             (drained),
    .seal                (seal),
    .enable_q            (enable_q),
    .role_q              (role_q),
    .owner_q             (owner_q),
    .draining_q          (draining_q),
    .queued_q            (queued_q),
    .cleared_q           (cleared_q),
    .accum_valid_q       (accum_valid_q),
    .accum_bank_q        (accum_bank_q),
    .oldest_q            (oldest_q),
    .second_valid_q      (second_valid_q),
    .second_q            (second_q),
    .oldest_idle_q       (oldest_idle_q),
    .second_idle_q       (second_idle_q),
    .next_valid_q        (next_valid_q),
    .next_bank_q         (next_bank_q),
    .drain_wait_q        (drain_wait_q),
    .drain_pending_q     (drain_pending_q),
    .drain_bank_q        (drain_bank_q),
    .exchange            (exchange),
    .armed_valid_q       (armed_valid_q),
    .armed_set_q         (armed_set_q),
    .rotation_enable     (cfg.rotation_enable),
    .retire_set          (fail_set),
    .retire_pending      (retire_pending),
    .err_valid           (err.valid),
    .err_class           (err.err_class),
    .err_mem             (err.mem),
    .is_ready            (is_ready),
    .spare_ok            (spare_ok),
    .test_start          (test_start),
    .job_valid           (job.job_valid),
    .job_ready           (job.job_ready),
    .job_channel         (job.job_channel),
    .job_bank            (job.job_bank),
    .job_length          (job.job_length),
    .job_seq             (job.job_seq),
    .done                (job.done),
    .done_bank           (job.done_bank),
    .job_order_overflow  (job_order_overflow),
    .job_channel_overflow(job_channel_overflow),
    .report_overrun_lost (report_overrun_lost)
);
