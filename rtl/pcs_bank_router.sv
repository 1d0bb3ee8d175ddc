module pcs_bank_router
  import pcs_pkg::*;
#(
    parameter  int unsigned NumChannels = 16,
    parameter  int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares,
    localparam int unsigned NumEngines  = NumBanks - 2 * NumChannels
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
           pcs_role_if.view                    role,
           pcs_bank_if.router                  accum        [NumChannels],
           pcs_bank_if.router                  readout,
           pcs_bank_if.router                  march        [ NumEngines],
           pcs_inject_if.bank                  inject,
           pcs_power_if.view                   power,
    input  logic                               clear_start_i,
    input  logic                [NumBanks-1:0] clear_skip_i,
    output logic                               init_done_o,
           pcs_cam_if.router                   cam,
           pcs_rowmap_if.router                rowmap
);

  // sources: the accumulate engines by channel, then the readout engine and the march engines
  localparam int unsigned NumSources = NumChannels + 1 + NumEngines;
  localparam int unsigned SourceReadout = NumChannels;
  localparam int unsigned SourceMarch = NumChannels + 1;
  localparam int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  typedef logic [NumSources-1:0] source_set_t;
  typedef logic [EngineIdWidth-1:0] engine_id_t;

  localparam source_set_t ReadoutSet = source_set_t'(1) << SourceReadout;
  localparam source_set_t MarchSet = ((source_set_t'(1) << NumEngines) - 1'b1) << SourceMarch;

  // the march engine that holds a bank under test, none for a bank waiting in testing
  function automatic source_set_t march_of(logic under_test, engine_id_t engine);
    source_set_t set;
    set = '0;
    for (int unsigned index = 0; index < NumEngines; index++) begin
      set[SourceMarch+index] = under_test && (engine == engine_id_t'(index));
    end
    return set;
  endfunction

  // during the boot test each march engine reaches the bank that the boot controller names
  function automatic source_set_t boot_of(bank_id_t bank, logic [NumEngines-1:0] test_valid,
                                          bank_id_t [NumEngines-1:0] test_bank);
    source_set_t set;
    set = '0;
    for (int unsigned index = 0; index < NumEngines; index++) begin
      set[SourceMarch+index] = test_valid[index] && (test_bank[index] == bank);
    end
    return set;
  endfunction

  // read and write ports of a bank belong to one source, decided by the role table:
  // an idle readout bank goes to its channel's accumulate engine already, because the
  // engine may address it in the cycle after the boundary that makes it the accumulate bank
  function automatic source_set_t owner_of(bank_role_e bank_role, channel_id_t owner,
                                           logic draining, logic queued, logic under_test,
                                           engine_id_t test_engine);
    source_set_t set;
    source_set_t engine;
    engine = '0;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      engine[channel] = (owner == channel_id_t'(channel));
    end
    set = '0;
    case (bank_role)
      RoleAccum: begin
        set = engine;
      end
      RoleReadout: begin
        if (draining || !queued) begin
          set = engine;
        end else begin
          set = ReadoutSet;
        end
      end
      RoleTesting: begin
        set = march_of(under_test, test_engine);
      end
      default: begin
        set = '0;
      end
    endcase
    return set;
  endfunction

  // engine requests at the physical width; the ten-bit ports never reach the spare rows
  logic [NumSources-1:0] src_rd_en;
  bank_id_t [NumSources-1:0] src_rd_bank;
  phys_addr_t [NumSources-1:0] src_rd_addr;
  logic [NumSources-1:0] src_wr_en;
  bank_id_t [NumSources-1:0] src_wr_bank;
  phys_addr_t [NumSources-1:0] src_wr_addr;
  word_t [NumSources-1:0] src_wr_data;

  // read data registered next to the engines
  logic [NumSources-1:0] return_valid_d;
  logic [NumSources-1:0] return_valid_q;
  word_t [NumSources-1:0] return_data_d;
  word_t [NumSources-1:0] return_data_q;

  // bank side
  source_set_t [NumBanks-1:0] owner_q;
  source_set_t [NumBanks-1:0] boot_set;
  source_set_t [NumBanks-1:0] allowed;
  source_set_t [NumBanks-1:0] rd_hit;
  source_set_t [NumBanks-1:0] wr_hit;
  logic [NumBanks-1:0] testing_now;
  logic [NumBanks-1:0] powered;
  logic [NumBanks-1:0] clear_write;
  phys_addr_t [NumBanks-1:0] bank_rd_addr;
  logic [NumBanks-1:0] bank_wr_en;
  phys_addr_t [NumBanks-1:0] bank_wr_addr;
  word_t [NumBanks-1:0] bank_wr_data;
  source_set_t [NumBanks-1:0] port_rd_source;
  word_t [NumBanks-1:0] port_rd_data;
  logic [NumBanks-1:0] port_wr_inject;
  logic [NumBanks-1:0] port_rd_inject;
  logic [NumBanks-1:0] wr_inject_arm;
  logic [NumBanks-1:0] rd_inject_arm;
  logic [NumBanks-1:0] wr_inject_hit;
  logic [NumBanks-1:0] rd_inject_hit;
  logic [NumBanks-1:0] port_rd_taken;
  logic [NumBanks-1:0] port_wr_taken;

  // repair entries
  logic [NumBanks-1:0][CamEntries-1:0] cam_match;
  logic [NumBanks-1:0][CamEntries-1:0] cam_wr_hit;
  word_t [NumBanks-1:0] cam_wr_data;
  word_t [CamEntries-1:0] cam_data;

  // row-repair table
  row_entry_t [NumBanks-1:0][SpareRows-1:0] row_table_q;

  // initialization clear
  logic clearing_q;
  logic init_done_q;
  phys_addr_t clear_addr_q;
  logic [NumBanks-1:0] clear_skip_q;

  // injection
  logic [NumSources-1:0] src_wr_inject;
  logic [NumSources-1:0] src_rd_inject;
  logic wr_spent_q;
  logic rd_spent_q;
  logic wr_fired_q;
  logic rd_fired_q;
  word_t rd_mask_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_accum
    assign src_rd_en[channel] = accum[channel].rd_en;
    assign src_rd_bank[channel] = accum[channel].rd_bank;
    assign src_rd_addr[channel] = phys_addr_t'(accum[channel].rd_addr);
    assign src_wr_en[channel] = accum[channel].wr_en;
    assign src_wr_bank[channel] = accum[channel].wr_bank;
    assign src_wr_addr[channel] = phys_addr_t'(accum[channel].wr_addr);
    assign src_wr_data[channel] = accum[channel].wr_data;
    assign accum[channel].rd_valid = return_valid_q[channel];
    assign accum[channel].rd_data = return_data_q[channel];
  end

  assign src_rd_en[SourceReadout] = readout.rd_en;
  assign src_rd_bank[SourceReadout] = readout.rd_bank;
  assign src_rd_addr[SourceReadout] = phys_addr_t'(readout.rd_addr);
  assign src_wr_en[SourceReadout] = readout.wr_en;
  assign src_wr_bank[SourceReadout] = readout.wr_bank;
  assign src_wr_addr[SourceReadout] = phys_addr_t'(readout.wr_addr);
  assign src_wr_data[SourceReadout] = readout.wr_data;
  assign readout.rd_valid = return_valid_q[SourceReadout];
  assign readout.rd_data = return_data_q[SourceReadout];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_march
    assign src_rd_en[SourceMarch+engine] = march[engine].rd_en;
    assign src_rd_bank[SourceMarch+engine] = march[engine].rd_bank;
    assign src_rd_addr[SourceMarch+engine] = phys_addr_t'(march[engine].rd_addr);
    assign src_wr_en[SourceMarch+engine] = march[engine].wr_en;
    assign src_wr_bank[SourceMarch+engine] = march[engine].wr_bank;
    assign src_wr_addr[SourceMarch+engine] = phys_addr_t'(march[engine].wr_addr);
    assign src_wr_data[SourceMarch+engine] = march[engine].wr_data;
    assign march[engine].rd_valid = return_valid_q[SourceMarch+engine];
    assign march[engine].rd_data = return_data_q[SourceMarch+engine];
  end

  // clear every physical word of every bank that came up, one word per cycle in all of them at
  // once, from the start that the boot controller gives after its power phase
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b0;
      init_done_q  <= 1'b0;
      clear_addr_q <= '0;
      clear_skip_q <= '0;
    end else if (clearing_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == phys_addr_t'(PhysWords - 1)) begin
        clearing_q  <= 1'b0;
        init_done_q <= 1'b1;
      end
    end else if (clear_start_i && !init_done_q) begin
      clearing_q   <= 1'b1;
      clear_skip_q <= clear_skip_i;
    end
  end

  assign clear_write = {NumBanks{clearing_q}} & ~clear_skip_q;

  assign init_done_o = init_done_q;

  // row-repair table, written by the boot controller one entry per cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_table_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned spare = 0; spare < SpareRows; spare++) begin
          if (rowmap.wr_en && (rowmap.wr_bank == bank_id_t'(bank))
              && (rowmap.wr_spare == 1'(spare))) begin
            row_table_q[bank][spare] <= rowmap.wr_entry;
          end
        end
      end
    end
  end

  assign rowmap.entry = row_table_q;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      boot_set[bank] = boot_of(bank_id_t'(bank), rowmap.test_valid, rowmap.test_bank);
    end
  end

  // owner selects, registered from the role table, or from the boot connections while boot runs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (rowmap.active) begin
          owner_q[bank] <= boot_set[bank];
        end else begin
          owner_q[bank] <= owner_of(
              role.role[bank],
              role.owner[bank],
              role.draining[bank],
              role.queued[bank],
              role.under_test[bank],
              role.test_engine[bank]
          );
        end
      end
    end
  end

  // a bank is reached only while its power is confirmed good, or while it is in service: the
  // request of a bank in service stays low, so one whose power was lost keeps its accesses; the
  // same term gates the request stage next to the bank, a cycle later
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      powered[bank] = power.on[bank] || (role.role[bank] == RoleAccum)
          || (role.role[bank] == RoleReadout);
    end
  end

  // a bank in testing is reached by the engine that holds it alone, checked on the live table
  // because the registered select lags the exchange and the retirement by one cycle; the boot
  // connections are checked live in the same way, and the clear keeps every engine out
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      testing_now[bank] = (role.role[bank] == RoleTesting);
      if (!init_done_q || !powered[bank]) begin
        allowed[bank] = '0;
      end else if (rowmap.active) begin
        allowed[bank] = owner_q[bank] & boot_set[bank];
      end else if (testing_now[bank]) begin
        allowed[bank] = owner_q[bank] & march_of(role.under_test[bank], role.test_engine[bank]);
      end else begin
        allowed[bank] = owner_q[bank] & ~MarchSet;
      end
    end
  end

  // injection select against each engine request, carried to the bank with the request, so
  // that the select register reaches one compare per engine and none of the bank ports; a
  // test-row address never matches the ten-bit word
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      src_wr_inject[source] = (src_wr_bank[source] == inject.bank_sel)
          && (src_wr_addr[source] == phys_addr_t'(inject.bank_addr));
      src_rd_inject[source] = (src_rd_bank[source] == inject.bank_sel)
          && (src_rd_addr[source] == phys_addr_t'(inject.bank_addr));
    end
  end

  // request select
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_rd_addr[bank] = '0;
      bank_wr_addr[bank] = '0;
      bank_wr_data[bank] = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        rd_hit[bank][source] = allowed[bank][source] && src_rd_en[source]
            && (src_rd_bank[source] == bank_id_t'(bank));
        wr_hit[bank][source] = allowed[bank][source] && src_wr_en[source]
            && (src_wr_bank[source] == bank_id_t'(bank));
        bank_rd_addr[bank] |= {PhysAddrWidth{rd_hit[bank][source]}} & src_rd_addr[source];
        bank_wr_addr[bank] |= {PhysAddrWidth{wr_hit[bank][source]}} & src_wr_addr[source];
        bank_wr_data[bank] |= {WordWidth{wr_hit[bank][source]}} & src_wr_data[source];
      end
      bank_wr_en[bank] = (clear_write[bank] && powered[bank]) || (|wr_hit[bank]);
      wr_inject_hit[bank] = |(wr_hit[bank] & src_wr_inject);
      rd_inject_hit[bank] = |(rd_hit[bank] & src_rd_inject);
      if (clear_write[bank]) begin
        bank_wr_addr[bank] = clear_addr_q;
        bank_wr_data[bank] = '0;
      end
    end
  end

  // injection arms, spent until the register block drops the arm
  assign wr_inject_arm = {NumBanks{inject.bank_wr_arm && !wr_spent_q}};
  assign rd_inject_arm = {NumBanks{inject.bank_rd_arm && !rd_spent_q}};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_spent_q <= 1'b0;
      rd_spent_q <= 1'b0;
      wr_fired_q <= 1'b0;
      rd_fired_q <= 1'b0;
    end else begin
      wr_spent_q <= inject.bank_wr_arm && (wr_spent_q || (|port_wr_inject));
      rd_spent_q <= inject.bank_rd_arm && (rd_spent_q || (|port_rd_inject));
      wr_fired_q <= |port_wr_inject;
      rd_fired_q <= |port_rd_inject;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|port_rd_inject) begin
      rd_mask_q <= inject.bank_mask;
    end
  end

  assign inject.bank_wr_fired = wr_fired_q;
  assign inject.bank_rd_fired = rd_fired_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    pcs_bank_router_port #(
        .NumSources(NumSources),
        .BankIndex (bank)
    ) u_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_source_i     (rd_hit[bank]),
        .rd_addr_i       (bank_rd_addr[bank]),
        .wr_en_i         (bank_wr_en[bank]),
        .wr_engine_i     (|wr_hit[bank]),
        .wr_clear_i      (clear_write[bank]),
        .wr_addr_i       (bank_wr_addr[bank]),
        .wr_data_i       (bank_wr_data[bank]),
        .wr_inject_arm_i (wr_inject_arm[bank]),
        .rd_inject_arm_i (rd_inject_arm[bank]),
        .power_ok_i      (powered[bank]),
        .rows_i          (row_table_q[bank]),
        .wr_inject_hit_i (wr_inject_hit[bank]),
        .rd_inject_hit_i (rd_inject_hit[bank]),
        .wr_inject_mask_i(inject.bank_mask),
        .rd_inject_mask_i(rd_mask_q),
        .cam_match_i     (cam_match[bank]),
        .cam_word_i      (cam.word),
        .cam_data_i      (cam_data),
        .cam_wr_hit_o    (cam_wr_hit[bank]),
        .cam_wr_data_o   (cam_wr_data[bank]),
        .wr_inject_o     (port_wr_inject[bank]),
        .rd_inject_o     (port_rd_inject[bank]),
        .rd_taken_o      (port_rd_taken[bank]),
        .wr_taken_o      (port_wr_taken[bank]),
        .rd_source_o     (port_rd_source[bank]),
        .rd_data_o       (port_rd_data[bank])
    );
  end

  pcs_bank_router_cam #(
      .NumBanks(NumBanks)
  ) u_cam (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (cam.valid),
      .bank_i   (cam.bank),
      .wr_hit_i (cam_wr_hit),
      .wr_data_i(cam_wr_data),
      .match_o  (cam_match),
      .data_o   (cam_data)
  );

  // read return, one bank per source and cycle
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      return_valid_d[source] = 1'b0;
      return_data_d[source]  = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        return_valid_d[source] |= port_rd_source[bank][source];
        return_data_d[source] |= {WordWidth{port_rd_source[bank][source]}} & port_rd_data[bank];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= return_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    return_data_q <= return_data_d;
  end

  // the role and power views carry more than the router needs, and the taken flags serve the
  // checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_view;
  assign unused_view = ^{
    role.cleared, role.suspect, role.test_seq, role.armed_valid, role.armed_bank, role.no_spare,
    role.tests_done, role.in_slot, role.enable, role.length, role.bin_map, role.accum_valid, role.accum_bank,
    role.slot_seq, role.overruns, role.power_suspect, role.waking, role.chosen_valid,
    role.chosen_bank, role.pace_cycles, role.slot_measured, role.slot_cycles, role.wake_fails,
    power.want, power.state, power.ret, power.fault, power.boot_done, power.boot_dead,
    power.gatings, power.wakes, power.errors, port_rd_taken, port_wr_taken
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
