module tb_regs_inject;
  import pcs_pkg::*;

  localparam int unsigned NumChannels = 4;
  localparam int unsigned NumBanks = 2 * NumChannels + NumSpares;
  localparam logic [11:0] FiBankArm = 12'h70C;
  localparam logic [11:0] FiRefArm = 12'h71C;

  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  int unsigned errors = 0;
  longint cycle = 0;

  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_inject_if inject_bus ();
  pcs_log_if log_bus ();
  pcs_role_if #(
      .NumBanks(NumBanks),
      .NumChannels(NumChannels)
  ) role_bus ();
  pcs_power_if #(.NumBanks(NumBanks)) power_bus ();
  pcs_rowmap_if #(.NumBanks(NumBanks)) rowmap_bus ();
  pcs_stat_if stat_bus[NumChannels] ();
  pcs_wrap_if wrap_bus ();
  pcs_ref_if ref_bus ();

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 20000) begin
      $display("FAIL regs_inject: watchdog");
      $fatal(1, "watchdog");
    end
  end

  pcs_regs #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (1'b1),
      .ref_init_done_i(1'b1),
      .boot_done_i    (1'b1),
      .boot_status_i  ('0),
      .boot_retired_i ('0),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hf),
      .pprot_i        (3'b0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .tte_status_i   ('0),
      .scrub_status_i ('0),
      .cam_valid_i    ('0),
      .cam_bank_i     ('0),
      .cam_word_i     ('0),
      .cfg            (cfg_bus),
      .inject         (inject_bus),
      .log            (log_bus),
      .role           (role_bus),
      .power          (power_bus),
      .rowmap         (rowmap_bus),
      .stat           (stat_bus),
      .wrap           (wrap_bus),
      .ref_port       (ref_bus)
  );

  // quiet surroundings
  assign cfg_bus.boundary = '0;
  assign log_bus.alarm_status = '0;
  assign log_bus.irq_status = '0;
  assign log_bus.fifo_count = '0;
  assign log_bus.fifo_empty = 1'b1;
  assign log_bus.fifo_full = 1'b0;
  assign log_bus.fifo_lost = '0;
  assign log_bus.head_class = ErrBankCe;
  assign log_bus.head_mem = '0;
  assign log_bus.head_addr = '0;
  assign log_bus.head_syndrome = '0;
  assign log_bus.count = '0;
  assign role_bus.role = '0;
  assign role_bus.owner = '0;
  assign role_bus.draining = '0;
  assign role_bus.queued = '0;
  assign role_bus.cleared = '0;
  assign role_bus.suspect = '0;
  assign role_bus.test_seq = '0;
  assign role_bus.armed_valid = 1'b0;
  assign role_bus.armed_bank = '0;
  assign role_bus.no_spare = 1'b0;
  assign role_bus.tests_done = '0;
  assign role_bus.in_slot = '0;
  assign role_bus.enable = '0;
  assign role_bus.length = '0;
  assign role_bus.bin_map = '0;
  assign role_bus.accum_valid = '0;
  assign role_bus.accum_bank = '0;
  assign role_bus.slot_seq = '0;
  assign role_bus.overruns = '0;
  assign role_bus.power_suspect = '0;
  assign role_bus.waking = '0;
  assign role_bus.chosen_valid = 1'b0;
  assign role_bus.chosen_bank = '0;
  assign role_bus.pace_cycles = '0;
  assign role_bus.slot_measured = 1'b0;
  assign role_bus.slot_cycles = '0;
  assign role_bus.wake_fails = '0;
  assign power_bus.want = '0;
  assign power_bus.state = '0;
  assign power_bus.ret = '0;
  assign power_bus.on = '1;
  assign power_bus.fault = '0;
  assign power_bus.boot_done = 1'b1;
  assign power_bus.boot_dead = '0;
  assign power_bus.gatings = '0;
  assign power_bus.wakes = '0;
  assign power_bus.errors = '0;
  assign rowmap_bus.entry = '0;
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_stat
    assign stat_bus[channel].accepted = '0;
    assign stat_bus[channel].rejected = '0;
    assign stat_bus[channel].poison_hits = '0;
  end
  assign ref_bus.rd_gnt = 1'b0;
  assign ref_bus.rsp_valid = 1'b0;
  assign ref_bus.rsp_word = '0;
  assign ref_bus.rsp_data = '0;
  assign ref_bus.rsp_state = WsClean;
  assign ref_bus.rsp_syndrome = '0;
  assign ref_bus.wr_gnt = 1'b0;
  assign ref_bus.wr_drop = 1'b0;

  // fired pulses driven by the test at chosen cycles
  logic bank_wr_fired;
  logic ref_rd_fired;
  assign wrap_bus.status = '0;
  assign wrap_bus.done = '0;
  assign wrap_bus.fails = '0;
  assign wrap_bus.last_fail = '0;
  assign wrap_bus.errors = '0;
  assign wrap_bus.active = '0;
  assign wrap_bus.busy = 1'b0;
  assign wrap_bus.owned = 1'b0;
  assign wrap_bus.owned_id = '0;
  assign inject_bus.bank_wr_fired = bank_wr_fired;
  assign inject_bus.bank_rd_fired = 1'b0;
  assign inject_bus.ref_wr_fired  = 1'b0;
  assign inject_bus.ref_rd_fired  = ref_rd_fired;

  function automatic void fail(string text);
    errors++;
    $display("error at cycle %0d: %s", cycle, text);
  endfunction

  // apb write; the access completes in the cycle returned (pready high at its end)
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output longint done);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    done = cycle - 1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // the next completion cycle of an access started now, as measured on an idle bus
  longint completion_offset;

  initial begin
    longint done;
    logic [31:0] data;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    bank_wr_fired = 1'b0;
    ref_rd_fired = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // measure when a write completes relative to its start
    begin
      longint start;
      @(negedge clk);
      start = cycle;
      apb_write(FiRefArm, 32'h0, done);
      completion_offset = done - start + 1;
      $display("regs_inject: a register write completes %0d cycles after its setup",
               completion_offset);
    end

    // a fire in the cycle after the arm write completes clears the arm for good
    fork
      apb_write(FiRefArm, 32'h2, done);
      begin
        @(negedge clk);
        repeat (completion_offset) @(negedge clk);
        ref_rd_fired = 1'b1;
        @(negedge clk);
        ref_rd_fired = 1'b0;
      end
    join
    repeat (4) @(posedge clk);
    if (inject_bus.ref_rd_arm !== 1'b0) fail("reference read arm still set after its fire");
    apb_read(FiRefArm, data);
    if (data[1] !== 1'b0) fail($sformatf("FI_REF_ARM reads 0x%0x after the fire", data));

    // a fire in the completion cycle of a new arm write drops the arm for one cycle only
    apb_write(FiBankArm, 32'h1, done);
    if (inject_bus.bank_wr_arm !== 1'b1) fail("bank write arm not set");
    fork
      apb_write(FiBankArm, 32'h1, done);
      begin
        @(negedge clk);
        repeat (completion_offset - 1) @(negedge clk);
        bank_wr_fired = 1'b1;
        @(negedge clk);
        bank_wr_fired = 1'b0;
        if (inject_bus.bank_wr_arm !== 1'b0) fail("bank write arm did not drop after the fire");
        @(negedge clk);
        if (inject_bus.bank_wr_arm !== 1'b1) fail("bank write arm not raised again by the new arm");
      end
    join
    repeat (4) @(posedge clk);
    apb_read(FiBankArm, data);
    if (data[0] !== 1'b1) fail($sformatf("FI_BANK_ARM reads 0x%0x after a re-arm", data));

    // the re-armed injection fires once more and clears
    @(negedge clk);
    bank_wr_fired = 1'b1;
    @(negedge clk);
    bank_wr_fired = 1'b0;
    repeat (2) @(posedge clk);
    if (inject_bus.bank_wr_arm !== 1'b0) fail("bank write arm still set after the second fire");

    $display("regs_inject: checks done, %0d errors", errors);
    if (errors == 0) begin
      $display("PASS regs_inject");
      $finish;
    end else begin
      $display("FAIL regs_inject: %0d errors", errors);
      $fatal(1, "regs_inject failed");
    end
  end

endmodule
