module pcs_bank_router_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares,
    parameter int unsigned NumEngines  = NumBanks - 2 * NumChannels,
    parameter int unsigned NumSources  = NumChannels + 1 + NumEngines,
    parameter int unsigned EngineIdWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input bank_role_e  [  NumBanks-1:0]                    role,
    input channel_id_t [  NumBanks-1:0]                    owner,
    input logic        [  NumBanks-1:0]                    draining,
    input logic        [  NumBanks-1:0]                    queued,
    input logic        [  NumBanks-1:0]                    under_test,
    input logic        [  NumBanks-1:0][EngineIdWidth-1:0] test_engine,
    input logic                                            init_done_q,
    input logic                                            boot_active,
    input logic        [NumEngines-1:0]                    boot_valid,
    input bank_id_t    [NumEngines-1:0]                    boot_bank,
    input logic                                            table_wr_en,
    input bank_id_t                                        table_wr_bank,
    input row_entry_t  [  NumBanks-1:0][    SpareRows-1:0] row_table,
    input logic        [NumSources-1:0]                    src_rd_en,
    input bank_id_t    [NumSources-1:0]                    src_rd_bank,
    input phys_addr_t  [NumSources-1:0]                    src_rd_addr,
    input logic        [NumSources-1:0]                    src_wr_en,
    input bank_id_t    [NumSources-1:0]                    src_wr_bank,
    input phys_addr_t  [NumSources-1:0]                    src_wr_addr,
    input logic        [  NumBanks-1:0][   NumSources-1:0] rd_hit,
    input logic        [  NumBanks-1:0][   NumSources-1:0] wr_hit,
    input logic        [NumSources-1:0]                    return_valid_q,
    input logic        [  NumBanks-1:0]                    power_on,
    input logic        [  NumBanks-1:0]                    rd_taken,
    input logic        [  NumBanks-1:0]                    wr_taken,
    input logic                                            clearing_q,
    input logic        [  NumBanks-1:0]                    clear_skip_q
);

  localparam int unsigned SourceReadout = NumChannels;
  localparam int unsigned SourceMarch = NumChannels + 1;

  typedef logic [NumSources-1:0] source_set_t;

  localparam source_set_t MarchSet = ((source_set_t'(1) << NumEngines) - 1'b1) << SourceMarch;

  // owner of each bank by the architecture's table, from the live role table; the readout
  // engine has no business on a readout bank without a job, no engine on any bank during the
  // clear, and only the boot connections count while boot runs
  source_set_t [NumBanks-1:0] table_owner;
  source_set_t [NumBanks-1:0] boot_owner;
  logic [NumSources-1:0] rd_legal;
  logic [NumSources-1:0] wr_legal;
  logic [NumSources-1:0] rd_kept;
  logic [NumBanks-1:0] in_service;
  logic [NumBanks-1:0][NumSources-1:0] rd_hit_q;
  logic drops_expected;

  // the owner channel's accumulate engine of each bank, and its requests to that bank
  source_set_t [NumBanks-1:0] owner_engine;
  source_set_t [NumBanks-1:0] owner_rd_request;
  source_set_t [NumBanks-1:0] owner_wr_request;

  initial drops_expected = $test$plusargs("pcs_router_drops");

  // failures are counted so that a testbench can report them
  int unsigned failures = 0;

  function automatic void flag(string message);
    failures++;
    $error("%s", message);
  endfunction

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      source_set_t engine;
      for (int unsigned source = 0; source < NumSources; source++) begin
        engine[source] = init_done_q && source < NumChannels
            && owner[bank] == channel_id_t'(source);
      end
      table_owner[bank] = '0;
      case (role[bank])
        RoleAccum: table_owner[bank] = engine;
        RoleReadout: begin
          if (draining[bank]) begin
            table_owner[bank] = engine;
          end else begin
            table_owner[bank][SourceReadout] = init_done_q && queued[bank];
          end
        end
        RoleTesting: begin
          for (int unsigned index = 0; index < NumEngines; index++) begin
            table_owner[bank][SourceMarch+index] = under_test[bank]
                && test_engine[bank] == EngineIdWidth'(index);
          end
        end
        default:   table_owner[bank] = '0;
      endcase
      boot_owner[bank] = '0;
      for (int unsigned index = 0; index < NumEngines; index++) begin
        boot_owner[bank][SourceMarch+index] = boot_valid[index]
            && boot_bank[index] == bank_id_t'(bank);
      end
      if (!init_done_q) begin
        table_owner[bank] = '0;
      end else if (boot_active) begin
        table_owner[bank] = boot_owner[bank];
      end
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      rd_legal[source] = 1'b0;
      wr_legal[source] = 1'b0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (src_rd_bank[source] == bank_id_t'(bank)) begin
          rd_legal[source] = table_owner[bank][source];
        end
        if (src_wr_bank[source] == bank_id_t'(bank)) begin
          wr_legal[source] = table_owner[bank][source];
        end
      end
    end
  end

  // requests outside the table are dropped by the router and flagged here, and counted for a
  // testbench that sends them on purpose
  int unsigned illegal_requests;

  always_ff @(posedge clk_i) begin
    int unsigned count;
    count = 0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      count += (src_rd_en[source] && !rd_legal[source]) ? 1 : 0;
      count += (src_wr_en[source] && !wr_legal[source]) ? 1 : 0;
    end
    if (!rst_ni) begin
      illegal_requests <= 0;
    end else begin
      illegal_requests <= illegal_requests + count;
    end
  end

  for (genvar source = 0; source < NumSources; source++) begin : g_source
    assert property (@(posedge clk_i) disable iff (!rst_ni || drops_expected)
        src_rd_en[source] |-> rd_legal[source])
    else
      flag($sformatf(
           "source %0d reads bank %0d that the role table does not give it",
           source,
           src_rd_bank[source]
           ));

    assert property (@(posedge clk_i) disable iff (!rst_ni || drops_expected)
        src_wr_en[source] |-> wr_legal[source])
    else
      flag($sformatf(
           "source %0d writes bank %0d that the role table does not give it",
           source,
           src_wr_bank[source]
           ));

    // read latency, for a read that its bank took in the cycle after the select
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_kept[source] |-> ##2 return_valid_q[source])
    else flag($sformatf("source %0d read data not returned after three cycles", source));

    assert property (@(posedge clk_i) disable iff (!rst_ni) return_valid_q[source] |-> $past(
        rd_kept[source], 2
    ))
    else flag($sformatf("source %0d read data without a read", source));
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    // a bank in testing is reached by no engine but a march engine, also in the cycle its write lands
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|((rd_hit[bank] | wr_hit[bank]) & ~MarchSet)) |->
        role[bank] != RoleTesting ##1 role[bank] != RoleTesting)
    else
      flag($sformatf("bank %0d in testing reached by an engine other than a march engine", bank));

    // and only by the engine that holds it, never by the other one; during the boot test by
    // the engine connected to it
    for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_hit[bank][SourceMarch+engine] || wr_hit[bank][SourceMarch+engine] |->
          boot_active ? boot_owner[bank][SourceMarch+engine] :
          role[bank] == RoleTesting && under_test[bank]
          && test_engine[bank] == EngineIdWidth'(engine))
      else
        flag($sformatf("bank %0d reached by march engine %0d that does not hold it", bank, engine));
    end

    // while boot runs the accumulate and readout engines reach no bank
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        boot_active |-> ((rd_hit[bank] | wr_hit[bank]) & ~MarchSet) == '0)
    else flag($sformatf("bank %0d reached by an engine other than a march engine at boot", bank));

    // at most one entry matches any row, so an access has one physical row
    for (genvar first = 0; first < SpareRows; first++) begin : g_first
      for (genvar second = first + 1; second < SpareRows; second++) begin : g_second
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(row_table[bank][first].valid && !row_table[bank][first].bad
              && row_table[bank][second].valid && !row_table[bank][second].bad
              && row_table[bank][first].row == row_table[bank][second].row))
        else
          flag($sformatf(
               "bank %0d entries %0d and %0d both map row %0d",
               bank,
               first,
               second,
               row_table[bank][first].row
               ));
      end
    end

    // a readout bank that is not draining is written by the readout engine alone
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !boot_active && role[bank] == RoleReadout && !draining[bank] |->
        (wr_hit[bank] & ~(source_set_t'(1) << SourceReadout)) == '0)
    else
      flag($sformatf("readout bank %0d written by an engine other than the readout engine", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !init_done_q |-> rd_hit[bank] == '0 && wr_hit[bank] == '0)
    else flag($sformatf("bank %0d reached by an engine during the initialization clear", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_hit[bank]))
    else flag($sformatf("bank %0d read by two sources", bank));

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_hit[bank]))
    else flag($sformatf("bank %0d written by two sources", bank));
  end

  // power: a bank is in service while its role is accumulate or readout
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      in_service[bank] = role[bank] == RoleAccum || role[bank] == RoleReadout;
    end
  end

  // a read selected in one cycle reaches its bank in the next, unless the bank has lost its
  // power meanwhile and is not in service
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_hit_q <= '0;
    end else begin
      rd_hit_q <= rd_hit;
    end
  end

  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      rd_kept[source] = 1'b0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        rd_kept[source] |= rd_hit_q[bank][source] && (power_on[bank] || in_service[bank]);
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      owner_engine[bank] = '0;
      for (int unsigned source = 0; source < NumChannels; source++) begin
        owner_engine[bank][source] = owner[bank] == channel_id_t'(source);
      end
      owner_rd_request[bank] = '0;
      owner_wr_request[bank] = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        owner_rd_request[bank][source] = owner_engine[bank][source] && src_rd_en[source]
            && src_rd_bank[source] == bank_id_t'(bank);
        owner_wr_request[bank][source] = owner_engine[bank][source] && src_wr_en[source]
            && src_wr_bank[source] == bank_id_t'(bank);
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_drain
    // a draining bank is read and written by its owner channel's accumulate engine alone, so the
    // events that reach the bank after the boundary never meet another engine on it
    a_drain_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        draining[bank] |-> ((rd_hit[bank] | wr_hit[bank]) & ~owner_engine[bank]) == '0)
    else
      flag($sformatf(
           "draining bank %0d reached by an engine other than channel %0d's accumulate engine",
           bank,
           owner[bank]
           ));

    // and both of its ports stay with that engine until the drain ends
    a_drain_read_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_done_q && !boot_active && draining[bank] |->
        (rd_hit[bank] & owner_engine[bank]) == owner_rd_request[bank])
    else flag($sformatf("read of draining bank %0d by its accumulate engine dropped", bank));

    a_drain_write_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_done_q && !boot_active && draining[bank] |->
        (wr_hit[bank] & owner_engine[bank]) == owner_wr_request[bank])
    else flag($sformatf("write of draining bank %0d by its accumulate engine dropped", bank));
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_power
    // no read or write reaches a bank, its memory or a repair entry of it, unless the bank is
    // on or in service
    a_taken_powered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_taken[bank] || wr_taken[bank] |-> power_on[bank] || in_service[bank])
    else
      flag($sformatf(
           "bank %0d reached while it is neither on nor in service (role %0d)", bank, role[bank]));

    // nor is a request selected for it
    a_select_powered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_hit[bank] != '0 || wr_hit[bank] != '0 |-> power_on[bank] || in_service[bank])
    else
      flag($sformatf("request selected for bank %0d while it is neither on nor in service", bank));

    // a bank in service is reached whatever its power state: an engine's read selected in one
    // cycle is taken in the next while the bank stays in service
    a_service_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni && rd_hit[bank] != '0 ##1 in_service[bank] |-> rd_taken[bank])
    else flag($sformatf("read of bank %0d in service not taken", bank));

    // the clear leaves out the banks that boot names
    a_clear_skip :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rst_ni && clearing_q && clear_skip_q[bank] |=> !wr_taken[bank])
    else flag($sformatf("bank %0d written by the clear that leaves it out", bank));
  end

  // owner-derived views of the channels
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    int unsigned accum_count;
    int unsigned readout_count;

    always_comb begin
      accum_count   = 0;
      readout_count = 0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (owner[bank] == channel_id_t'(channel) && role[bank] == RoleAccum) begin
          accum_count++;
        end
        if (owner[bank] == channel_id_t'(channel) && role[bank] == RoleReadout) begin
          readout_count++;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) accum_count <= 1)
    else flag($sformatf("channel %0d has %0d accumulate banks", channel, accum_count));

    assert property (@(posedge clk_i) disable iff (!rst_ni) readout_count <= 2)
    else flag($sformatf("channel %0d has %0d readout banks", channel, readout_count));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else flag($sformatf("initialization done dropped"));

  // addresses beyond the spare rows do not exist
  for (genvar source = 0; source < NumSources; source++) begin : g_address
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        src_rd_en[source] |-> src_rd_addr[source] < phys_addr_t'(PhysWords))
    else flag($sformatf("source %0d reads beyond the spare rows", source));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        src_wr_en[source] |-> src_wr_addr[source] < phys_addr_t'(PhysWords))
    else flag($sformatf("source %0d writes beyond the spare rows", source));
  end

  // boot connections: one engine per bank, to a bank that exists
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_boot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        boot_active && boot_valid[engine] |-> boot_bank[engine] < bank_id_t'(NumBanks))
    else
      flag($sformatf("march engine %0d connected to bank %0d at boot", engine, boot_bank[engine]));

    for (genvar other = engine + 1; other < NumEngines; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          boot_active && boot_valid[engine] && boot_valid[other] |->
          boot_bank[engine] != boot_bank[other])
      else
        flag($sformatf(
             "march engines %0d and %0d both connected to bank %0d at boot",
             engine,
             other,
             boot_bank[engine]
             ));
    end
  end

  // the table is written by the boot controller alone, before the role table takes over
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_wr_en |-> boot_active && table_wr_bank < bank_id_t'(NumBanks))
  else flag($sformatf("row table written outside boot or for bank %0d", table_wr_bank));

endmodule

bind pcs_bank_router pcs_bank_router_checker #(
    .NumChannels(NumChannels),
    .NumBanks   (NumBanks),
    .NumEngines (NumEngines),
    .NumSources (NumSources)
) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .role          (role.role),
    .owner         (role.owner),
    .draining      (role.draining),
    .queued        (role.queued),
    .under_test    (role.under_test),
    .test_engine   (role.test_engine),
    .init_done_q   (init_done_q),
    .boot_active   (rowmap.active),
    .boot_valid    (rowmap.test_valid),
    .boot_bank     (rowmap.test_bank),
    .table_wr_en   (rowmap.wr_en),
    .table_wr_bank (rowmap.wr_bank),
    .row_table     (row_table_q),
    .src_rd_en     (src_rd_en),
    .src_rd_bank   (src_rd_bank),
    .src_rd_addr   (src_rd_addr),
    .src_wr_en     (src_wr_en),
    .src_wr_bank   (src_wr_bank),
    .src_wr_addr   (src_wr_addr),
    .rd_hit        (rd_hit),
    .wr_hit        (wr_hit),
    .return_valid_q(return_valid_q),
    .power_on      (power.on),
    .rd_taken      (port_rd_taken),
    .wr_taken      (port_wr_taken),
    .clearing_q    (clearing_q),
    .clear_skip_q  (clear_skip_q)
);
