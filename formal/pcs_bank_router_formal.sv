module pcs_bank_router_formal
  import pcs_pkg::*;
#(
    localparam int unsigned NumChannels = 2,
    localparam int unsigned NumBanks = 2 * NumChannels + NumSpares,
    localparam int unsigned NumEngines = NumBanks - 2 * NumChannels,
    localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    // role table and power view
    input bank_role_e  [   NumBanks-1:0]                    role_i,
    input channel_id_t [   NumBanks-1:0]                    owner_i,
    input logic        [   NumBanks-1:0]                    draining_i,
    input logic        [   NumBanks-1:0]                    queued_i,
    input logic        [   NumBanks-1:0]                    under_test_i,
    input logic        [   NumBanks-1:0][EngineIdWidth-1:0] test_engine_i,
    input logic        [   NumBanks-1:0]                    power_on_i,
    // boot
    input logic                                             clear_start_i,
    input logic        [   NumBanks-1:0]                    clear_skip_i,
    input logic                                             boot_active_i,
    input logic        [ NumEngines-1:0]                    boot_valid_i,
    input bank_id_t    [ NumEngines-1:0]                    boot_bank_i,
    input logic                                             table_wr_en_i,
    input bank_id_t                                         table_wr_bank_i,
    input logic                                             table_wr_spare_i,
    input row_entry_t                                       table_wr_entry_i,
    // engines: the accumulate engine, the readout engine and the march engines
    input logic        [NumChannels-1:0]                    accum_rd_en_i,
    input bank_id_t    [NumChannels-1:0]                    accum_rd_bank_i,
    input bank_addr_t  [NumChannels-1:0]                    accum_rd_addr_i,
    input logic        [NumChannels-1:0]                    accum_wr_en_i,
    input bank_id_t    [NumChannels-1:0]                    accum_wr_bank_i,
    input bank_addr_t  [NumChannels-1:0]                    accum_wr_addr_i,
    input logic                                             readout_rd_en_i,
    input bank_id_t                                         readout_rd_bank_i,
    input bank_addr_t                                       readout_rd_addr_i,
    input logic                                             readout_wr_en_i,
    input bank_id_t                                         readout_wr_bank_i,
    input bank_addr_t                                       readout_wr_addr_i,
    input logic        [ NumEngines-1:0]                    march_rd_en_i,
    input bank_id_t    [ NumEngines-1:0]                    march_rd_bank_i,
    input phys_addr_t  [ NumEngines-1:0]                    march_rd_addr_i,
    input logic        [ NumEngines-1:0]                    march_wr_en_i,
    input bank_id_t    [ NumEngines-1:0]                    march_wr_bank_i,
    input phys_addr_t  [ NumEngines-1:0]                    march_wr_addr_i,
    // repair entries and injection
    input logic        [ CamEntries-1:0]                    cam_valid_i,
    input bank_id_t    [ CamEntries-1:0]                    cam_bank_i,
    input bank_addr_t  [ CamEntries-1:0]                    cam_word_i,
    input logic                                             inject_wr_arm_i,
    input logic                                             inject_rd_arm_i,
    input bank_id_t                                         inject_bank_i,
    input bank_addr_t                                       inject_addr_i
);

  pcs_role_if #(
      .NumBanks   (NumBanks),
      .NumChannels(NumChannels),
      .NumEngines (NumEngines)
  ) role ();
  pcs_power_if #(.NumBanks(NumBanks)) power ();
  pcs_bank_if accum[NumChannels] ();
  pcs_bank_if readout ();
  pcs_bank_if #(.AddrWidth(PhysAddrWidth)) march[NumEngines] ();
  pcs_inject_if inject ();
  pcs_cam_if cam ();
  pcs_rowmap_if #(
      .NumBanks  (NumBanks),
      .NumEngines(NumEngines)
  ) rowmap ();

  logic init_done;

  pcs_bank_router #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_router (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .role         (role),
      .accum        (accum),
      .readout      (readout),
      .march        (march),
      .inject       (inject),
      .power        (power),
      .clear_start_i(clear_start_i),
      .clear_skip_i (clear_skip_i),
      .init_done_o  (init_done),
      .cam          (cam),
      .rowmap       (rowmap)
  );

  // the data carried has no say in which bank is reached, so it is zero
  assign role.role = role_i;
  assign role.owner = owner_i;
  assign role.draining = draining_i;
  assign role.queued = queued_i;
  assign role.under_test = under_test_i;
  assign role.test_engine = test_engine_i;
  assign role.cleared = '0;
  assign role.suspect = '0;
  assign role.test_seq = '0;
  assign role.armed_valid = 1'b0;
  assign role.armed_bank = '0;
  assign role.no_spare = 1'b0;
  assign role.tests_done = '0;
  assign role.in_slot = '0;
  assign role.enable = '0;
  assign role.length = '0;
  assign role.accum_valid = '0;
  assign role.accum_bank = '0;
  assign role.slot_seq = '0;
  assign role.overruns = '0;
  assign role.power_suspect = '0;
  assign role.waking = '0;
  assign role.chosen_valid = 1'b0;
  assign role.chosen_bank = '0;
  assign role.pace_cycles = '0;
  assign role.slot_measured = 1'b0;
  assign role.slot_cycles = '0;
  assign role.wake_fails = '0;

  assign power.want = '0;
  assign power.state = '0;
  assign power.ret = '0;
  assign power.on = power_on_i;
  assign power.fault = '0;
  assign power.boot_done = 1'b0;
  assign power.boot_dead = '0;
  assign power.gatings = '0;
  assign power.wakes = '0;
  assign power.errors = '0;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_accum
    assign accum[channel].rd_en   = accum_rd_en_i[channel];
    assign accum[channel].rd_bank = accum_rd_bank_i[channel];
    assign accum[channel].rd_addr = accum_rd_addr_i[channel];
    assign accum[channel].wr_en   = accum_wr_en_i[channel];
    assign accum[channel].wr_bank = accum_wr_bank_i[channel];
    assign accum[channel].wr_addr = accum_wr_addr_i[channel];
    assign accum[channel].wr_data = '0;
  end

  assign readout.rd_en   = readout_rd_en_i;
  assign readout.rd_bank = readout_rd_bank_i;
  assign readout.rd_addr = readout_rd_addr_i;
  assign readout.wr_en   = readout_wr_en_i;
  assign readout.wr_bank = readout_wr_bank_i;
  assign readout.wr_addr = readout_wr_addr_i;
  assign readout.wr_data = '0;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_march
    assign march[engine].rd_en   = march_rd_en_i[engine];
    assign march[engine].rd_bank = march_rd_bank_i[engine];
    assign march[engine].rd_addr = march_rd_addr_i[engine];
    assign march[engine].wr_en   = march_wr_en_i[engine];
    assign march[engine].wr_bank = march_wr_bank_i[engine];
    assign march[engine].wr_addr = march_wr_addr_i[engine];
    assign march[engine].wr_data = '0;
  end

  assign cam.valid = cam_valid_i;
  assign cam.bank = cam_bank_i;
  assign cam.word = cam_word_i;

  assign inject.bank_wr_arm = inject_wr_arm_i;
  assign inject.bank_rd_arm = inject_rd_arm_i;
  assign inject.bank_sel = inject_bank_i;
  assign inject.bank_addr = inject_addr_i;
  assign inject.bank_mask = '0;
  assign inject.ref_wr_arm = 1'b0;
  assign inject.ref_rd_arm = 1'b0;
  assign inject.ref_addr = '0;
  assign inject.ref_mask = '0;

  assign rowmap.active = boot_active_i;
  assign rowmap.test_valid = boot_valid_i;
  assign rowmap.test_bank = boot_bank_i;
  assign rowmap.wr_en = table_wr_en_i;
  assign rowmap.wr_bank = table_wr_bank_i;
  assign rowmap.wr_spare = table_wr_spare_i;
  assign rowmap.wr_entry = table_wr_entry_i;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // what reaches each bank: its memory's read and write enables, a read or write of one of its
  // repair entries, and the router's own taken flags; and the requests selected for it
  logic [NumBanks-1:0] in_service;
  logic [NumBanks-1:0] reachable;
  logic [NumBanks-1:0] memory_access;
  logic [NumBanks-1:0] entry_access;
  logic [NumBanks-1:0] taken;
  logic [NumBanks-1:0] selected;
  logic [NumBanks-1:0] read_selected;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign in_service[bank] = role_i[bank] == RoleAccum || role_i[bank] == RoleReadout;
    assign reachable[bank] = power_on_i[bank] || in_service[bank];
    assign memory_access[bank] = u_router.g_bank[bank].u_port.store_rd_en
        || u_router.g_bank[bank].u_port.store_wr_en;
    assign entry_access[bank] = (u_router.g_bank[bank].u_port.cam_rd_hit != '0)
        || (u_router.cam_wr_hit[bank] != '0);
    assign taken[bank] = u_router.port_rd_taken[bank] || u_router.port_wr_taken[bank];
    assign selected[bank] = (u_router.rd_hit[bank] != '0) || (u_router.wr_hit[bank] != '0)
        || (u_router.bank_wr_en[bank]);
    assign read_selected[bank] = u_router.rd_hit[bank] != '0;
  end

  // previous cycle, for the properties that span the request stage
  logic [NumBanks-1:0] read_selected_q;
  logic [NumBanks-1:0] clear_skipped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_selected_q <= '0;
      clear_skipped_q <= '0;
    end else begin
      read_selected_q <= read_selected;
      clear_skipped_q <= {NumBanks{u_router.clearing_q}} & u_router.clear_skip_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        // no read or write reaches a bank, its memory or a repair entry of it, unless the bank
        // is on or in service
        assert (!memory_access[bank] || reachable[bank]);
        assert (!entry_access[bank] || reachable[bank]);
        assert (!taken[bank] || reachable[bank]);
        // nor is a request, or a clear write, selected for it
        assert (!selected[bank] || reachable[bank]);
        // a bank in service is reached whatever its power: a read selected in one cycle is
        // taken in the next while the bank stays in service
        assert (!(read_selected_q[bank] && in_service[bank]) || u_router.port_rd_taken[bank]);
        // the clear leaves out the banks that boot names
        assert (!clear_skipped_q[bank] || !u_router.port_wr_taken[bank]);
      end
      // no engine reaches a bank while the clear runs, which makes the proof inductive
      assert (!(u_router.clearing_q && u_router.init_done_q));
    end
  end

  // draining: the owner channel's accumulate engine of each bank, its requests to the bank, and
  // the role table of the cycle before
  localparam int unsigned SourceReadout = NumChannels;
  localparam int unsigned NumSources = NumChannels + 1 + NumEngines;

  typedef logic [NumSources-1:0] source_set_t;

  source_set_t [NumBanks-1:0] owner_engine;
  source_set_t [NumBanks-1:0] owner_rd_request;
  source_set_t [NumBanks-1:0] owner_wr_request;
  source_set_t [NumBanks-1:0] reached;
  bank_role_e [NumBanks-1:0] role_q;
  channel_id_t [NumBanks-1:0] owner_q;
  logic [NumBanks-1:0] draining_q;
  logic [NumBanks-1:0] draining_q2;
  logic boot_active_q;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      owner_engine[bank] = '0;
      owner_rd_request[bank] = '0;
      owner_wr_request[bank] = '0;
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        owner_engine[bank][channel] = owner_i[bank] == channel_id_t'(channel);
        owner_rd_request[bank][channel] = owner_engine[bank][channel] && accum_rd_en_i[channel]
            && accum_rd_bank_i[channel] == bank_id_t'(bank);
        owner_wr_request[bank][channel] = owner_engine[bank][channel] && accum_wr_en_i[channel]
            && accum_wr_bank_i[channel] == bank_id_t'(bank);
      end
      reached[bank] = u_router.rd_hit[bank] | u_router.wr_hit[bank];
    end
  end

  always_ff @(posedge clk_i) begin
    role_q <= role_i;
    owner_q <= owner_i;
    draining_q <= rst_ni ? draining_i : '0;
    draining_q2 <= rst_ni ? draining_q : '0;
    boot_active_q <= rst_ni && boot_active_i;
  end

  // the bank map sets the flag on a readout bank at the boundary that ends its accumulate role,
  // with its owner unchanged, and clears it before the bank changes owner; boot ends before the
  // first slot
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (draining_i[bank]) begin
          assume (role_i[bank] == RoleReadout);
          assume (!boot_active_i);
          if (draining_q[bank]) begin
            assume (owner_i[bank] == owner_q[bank]);
          end else begin
            assume (role_q[bank] == RoleAccum && owner_q[bank] == owner_i[bank] && !boot_active_q);
          end
        end
      end
    end
  end

  // while a bank drains no engine but its owner channel's accumulate engine reaches it, and that
  // engine's reads and writes of it are all selected
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        assert (!draining_i[bank] || (reached[bank] & ~owner_engine[bank]) == '0);
        assert (!(u_router.init_done_q && !boot_active_i && draining_i[bank])
            || (u_router.rd_hit[bank] & owner_engine[bank]) == owner_rd_request[bank]);
        assert (!(u_router.init_done_q && !boot_active_i && draining_i[bank])
            || (u_router.wr_hit[bank] & owner_engine[bank]) == owner_wr_request[bank]);
      end
    end
  end

  // reachability: a dark bank in service read and written, a request dropped at the bank
  // because its bank went dark after the select, and a clear that leaves a bank out
  always_comb begin
    if (rst_ni) begin
      cover (u_router.port_rd_taken[0] && !power_on_i[0] && in_service[0]);
      cover (u_router.port_wr_taken[1] && !power_on_i[1] && in_service[1]);
      cover (read_selected_q[NumBanks-1] && !u_router.port_rd_taken[NumBanks-1]);
      cover (u_router.g_bank[NumBanks-1].u_port.store_wr_en && role_i[NumBanks-1] == RoleTesting);
      cover (clear_skipped_q[1] && u_router.port_wr_taken[0]);
      // a draining bank read and written by its engine in one cycle, while the readout engine,
      // a march engine and the other channel's engine ask for it; the readout engine's first
      // read once the drain has ended
      cover (draining_i[0] && u_router.rd_hit[0][0] && u_router.wr_hit[0][0]);
      cover (u_router.init_done_q && draining_i[1] && queued_i[1] && readout_rd_en_i
          && readout_rd_bank_i == bank_id_t'(1) && readout_wr_en_i
          && readout_wr_bank_i == bank_id_t'(1));
      cover (draining_i[2] && owner_i[2] == channel_id_t'(1) && march_wr_en_i[1]
          && march_wr_bank_i[1] == bank_id_t'(2) && u_router.wr_hit[2][1]);
      cover (draining_i[3] && owner_i[3] == channel_id_t'(0) && accum_rd_en_i[1]
          && accum_rd_bank_i[1] == bank_id_t'(3) && u_router.rd_hit[3][0]);
      cover (draining_q2[0] && !draining_q[0] && u_router.rd_hit[0][SourceReadout]);
    end
  end

endmodule
