module tb_power_selftest;
  import tb_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int NumBanks = 4;
  localparam int Words = 64;
  localparam int AddrWidth = 6;
  localparam int Width = 55;
  localparam int Ready = 0;
  localparam int Retained = 1;
  localparam int PoweredOff = 2;

  logic clk;
  logic rst_n;
  logic [NumBanks-1:0] req;
  logic [NumBanks-1:0] ret;
  logic [NumBanks-1:0] ack;

  // requester as the block must behave: two-flop synchronizer, request changes only when the
  // synchronized acknowledge equals it, mode set with the rising request
  logic [NumBanks-1:0] sync_first;
  logic [NumBanks-1:0] sync_ack;
  int want[NumBanks];
  bit misbehave_drop[NumBanks];
  bit misbehave_mode[NumBanks];
  bit misbehave_access[NumBanks];
  int gated[NumBanks];
  int woken[NumBanks];

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_first <= '0;
      sync_ack   <= '0;
    end else begin
      sync_first <= ack;
      sync_ack   <= sync_first;
    end
  end

  // port traffic while the requester sees its bank on
  logic rd_en[NumBanks];
  logic [AddrWidth-1:0] rd_addr[NumBanks];
  logic [Width-1:0] rd_data[NumBanks];
  logic wr_en[NumBanks];
  logic [AddrWidth-1:0] wr_addr[NumBanks];
  logic [Width-1:0] wr_data[NumBanks];
  bit traffic;

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  always @(posedge clk) begin
    tb_pkg::cycle <= tb_pkg::cycle + 1;
  end

  tb_power #(
      .NumBanks(NumBanks)
  ) power (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .ret  (ret),
      .ack  (ack)
  );

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    pcs_sram_cell #(
        .Words(Words),
        .Width(Width),
        .MemId(pcs_pkg::mem_id_t'(bank))
    ) memory (
        .clk_i    (clk),
        .rd_en_i  (rd_en[bank]),
        .rd_addr_i(rd_addr[bank]),
        .rd_data_o(rd_data[bank]),
        .wr_en_i  (wr_en[bank]),
        .wr_addr_i(wr_addr[bank]),
        .wr_data_i(wr_data[bank])
    );
  end

  // the access of a cycle follows the request and synchronized acknowledge of that cycle
  always @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      logic request;
      bit   open;
      request = req[bank];
      if (!rst_n) begin
        request = 1'b0;
        ret[bank] <= 1'b0;
      end else if (!req[bank] && !sync_ack[bank] && want[bank] != Ready) begin
        request = 1'b1;
        ret[bank] <= want[bank] == Retained;
        gated[bank]++;
      end else if (req[bank] && (sync_ack[bank] || misbehave_drop[bank]) && want[bank] == Ready) begin
        request = 1'b0;
        woken[bank]++;
      end else if (req[bank] && misbehave_mode[bank]) begin
        ret[bank] <= !ret[bank];
      end
      req[bank] <= request;
      open = rst_n && !request && !(rst_n && sync_first[bank]);
      rd_en[bank]   <= traffic && (open || misbehave_access[bank]) && $urandom_range(1);
      rd_addr[bank] <= AddrWidth'($urandom_range(Words - 1));
      wr_en[bank]   <= traffic && (open || misbehave_access[bank]) && $urandom_range(3) == 0;
      wr_addr[bank] <= AddrWidth'($urandom_range(Words - 1));
      wr_data[bank] <= {$urandom(), $urandom()};
    end
  end

  int failures;

  function automatic void check(bit condition, string text);
    if (!condition) begin
      failures++;
      $display("FAIL power self-test: %s", text);
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // wait until the requester sees the bank in the wanted state
  task automatic settle(int bank, int limit = 2000);
    for (int count = 0; count < limit; count++) begin
      if (want[bank] == Ready ? !req[bank] && !sync_ack[bank] && !ack[bank] :
          req[bank] && sync_ack[bank]) begin
        return;
      end
      @(negedge clk);
    end
    check(1'b0, $sformatf("bank %0d never reached the wanted state %0d", bank, want[bank]));
  endtask

  // contents of a bank through the backdoor
  function automatic void snapshot(int bank, output sram_word_t words[Words]);
    for (int addr = 0; addr < Words; addr++) begin
      words[addr] = sram_peek(pcs_pkg::mem_id_t'(bank), addr);
    end
  endfunction

  function automatic int differences(int bank, sram_word_t words[Words]);
    int count = 0;
    for (int addr = 0; addr < Words; addr++) begin
      count += sram_peek(pcs_pkg::mem_id_t'(bank), addr) != words[addr];
    end
    return count;
  endfunction

  // random handshakes on every bank under traffic: nothing reported, every handshake answered
  // within the latency range, the counts and the time off as the requester saw them
  task automatic case_random();
    int handshakes_before[NumBanks];
    for (int bank = 0; bank < NumBanks; bank++) begin
      handshakes_before[bank] = power.handshakes[bank];
      power.latency_min[bank] = 3;
      power.latency_max[bank] = 40;
      gated[bank] = 0;
      woken[bank] = 0;
    end
    power.clear_stats();
    traffic = 1'b1;
    for (int step = 0; step < 400; step++) begin
      int bank = $urandom_range(NumBanks - 1);
      want[bank] = $urandom_range(2);
      wait_cycles($urandom_range(60));
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      want[bank] = Ready;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      settle(bank);
    end
    traffic = 1'b0;
    wait_cycles(8);
    for (int bank = 0; bank < NumBanks; bank++) begin
      check(power.gatings[bank] == gated[bank] && power.wakes[bank] == woken[bank], $sformatf(
            "bank %0d: %0d gatings and %0d wakes counted, %0d and %0d made",
            bank,
            power.gatings[bank],
            power.wakes[bank],
            gated[bank],
            woken[bank]
            ));
      check(power.handshakes[bank] == woken[bank], $sformatf(
            "bank %0d: %0d handshakes for %0d wakes", bank, power.handshakes[bank], woken[bank]));
      check(gated[bank] > 5, $sformatf("bank %0d gated only %0d times", bank, gated[bank]));
      check(power.latency_low[bank] >= 3 && power.latency_high[bank] <= 40, $sformatf(
            "bank %0d: latencies %0d to %0d outside 3 to 40",
            bank,
            power.latency_low[bank],
            power.latency_high[bank]
            ));
      check(
          power.cycles_off(bank) > 0 && power.cycles_off(bank) < cycle - power.stats_from,
          $sformatf(
          "bank %0d: %0d cycles off of %0d", bank, power.cycles_off(bank), cycle - power.stats_from
          ));
      $display("bank %0d: %0d handshakes, %0d cycles retained, %0d powered off, off %.3f", bank,
               power.handshakes[bank], power.cycles_retained[bank], power.cycles_powered_off[bank],
               power.off_fraction(bank));
    end
    check(power.violations == 0, $sformatf("%0d reports under a correct requester", power.violations
          ));
  endtask

  // retention keeps the contents apart from the chosen flips, power-off loses them
  task automatic case_contents();
    sram_word_t words[Words];
    int bank = 1;
    snapshot(bank, words);
    sram_add_retention_flip(pcs_pkg::mem_id_t'(bank), 7, 55'h4);
    sram_add_retention_flip(pcs_pkg::mem_id_t'(bank), 9, 55'h100000);
    want[bank] = Retained;
    settle(bank);
    check(sram_power(pcs_pkg::mem_id_t'(bank)) == SramRetained, "retained bank not retained");
    want[bank] = Ready;
    settle(bank);
    check(differences(bank, words) == 2, $sformatf(
          "%0d words changed over retention, 2 flipped", differences(bank, words)));
    check(sram_peek(pcs_pkg::mem_id_t'(bank), 7) == (words[7] ^ 55'h4), "retention flip missing");
    snapshot(bank, words);
    want[bank] = PoweredOff;
    settle(bank);
    check(sram_power(pcs_pkg::mem_id_t'(bank)) == SramOff, "powered off bank not off");
    want[bank] = Ready;
    settle(bank);
    check(differences(bank, words) > Words / 2, $sformatf(
          "only %0d words changed over a power-off", differences(bank, words)));
  endtask

  // one-shot latency, exact
  task automatic case_latency();
    int bank = 2;
    power.next_latency[bank][power.EdgeRise] = 77;
    power.next_latency[bank][power.EdgeFall] = 5;
    want[bank] = Retained;
    settle(bank);
    check(power.last_ack_edge[bank] - power.last_request_edge[bank] == 77, $sformatf(
          "rise answered after %0d cycles, 77 asked",
          power.last_ack_edge[bank] - power.last_request_edge[bank]
          ));
    want[bank] = Ready;
    settle(bank);
    check(power.last_ack_edge[bank] - power.last_request_edge[bank] == 5, $sformatf(
          "fall answered after %0d cycles, 5 asked",
          power.last_ack_edge[bank] - power.last_request_edge[bank]
          ));
  endtask

  // a silent controller answers nothing until released
  task automatic case_silent();
    int bank = 3;
    power.silent[bank][power.EdgeRise] = 1'b1;
    want[bank] = PoweredOff;
    wait_cycles(3000);
    check(req[bank] && !ack[bank], "silent bank answered its request");
    power.silent[bank][power.EdgeRise] = 1'b0;
    settle(bank);
    power.silent[bank][power.EdgeFall] = 1'b1;
    want[bank] = Ready;
    wait_cycles(3000);
    check(!req[bank] && ack[bank], "silent bank answered its wake");
    power.silent[bank][power.EdgeFall] = 1'b0;
    settle(bank);
  endtask

  // a spurious rise under traffic loses the contents without a report, and a spurious fall of an
  // off bank is undone after its hold
  task automatic case_spurious();
    sram_word_t words[Words];
    int bank = 0;
    int toggles = power.spurious_toggles[bank];
    snapshot(bank, words);
    traffic = 1'b1;
    power.plan_spurious(bank, cycle + 10, 100);
    wait_cycles(40);
    check(ack[bank] && sram_power(pcs_pkg::mem_id_t'(bank)) == SramLost,
          "spurious rise did not drop the power");
    wait_cycles(100);
    check(!ack[bank] && sram_power(pcs_pkg::mem_id_t'(bank)) == SramOn, "spurious rise not undone");
    traffic = 1'b0;
    wait_cycles(8);
    check(power.violations == 0, "accesses after a spurious rise were reported");
    check(power.spurious_toggles[bank] == toggles + 2, "spurious toggles not counted");
    want[bank] = PoweredOff;
    settle(bank);
    power.plan_spurious(bank, cycle + 5, 30);
    wait_cycles(20);
    check(!ack[bank] && req[bank], "spurious fall did not happen");
    wait_cycles(40);
    check(ack[bank] && sram_power(pcs_pkg::mem_id_t'(bank)) == SramOff, "spurious fall not undone");
    want[bank] = Ready;
    settle(bank);
  endtask

  // a handshake cut by reset is dropped, or finished late when asked; an acknowledge high at
  // reset falls after its hold
  task automatic case_reset();
    int bank = 1;
    int aborted = power.aborted[bank];
    power.next_latency[bank][power.EdgeRise] = 200;
    want[bank] = Retained;
    wait_cycles(50);
    want[bank] = Ready;
    apply_reset(3);
    wait_cycles(400);
    check(!ack[bank] && power.aborted[bank] == aborted + 1, "cut handshake not dropped");
    power.finish_after_reset[bank] = 1'b1;
    power.next_latency[bank][power.EdgeRise] = 200;
    power.next_latency[bank][power.EdgeFall] = 60;
    want[bank] = Retained;
    wait_cycles(50);
    want[bank] = Ready;
    apply_reset(3);
    wait_cycles(170);
    check(ack[bank] && !req[bank], "cut handshake not finished after reset");
    check(sram_power(pcs_pkg::mem_id_t'(bank)) == SramRetained, "late handshake not retained");
    wait_cycles(80);
    check(!ack[bank] && power.finished_late[bank] == 1, "late handshake did not end");
    power.finish_after_reset[bank] = 1'b0;
    power.high_at_reset[2] = 500;
    apply_reset(3);
    wait_cycles(100);
    check(ack[2] && sram_power(pcs_pkg::mem_id_t'(2)) == SramOff, "acknowledge low after reset");
    check(power.settled_from(cycle) < 0, "settled with an acknowledge high");
    wait_cycles(500);
    check(!ack[2] && power.settled_from(0) > cycle - 110, $sformatf(
          "acknowledge still high, or settled from %0d", power.settled_from(0)));
  endtask

  // boot power phase: 1,024 cycles with every acknowledge low, restarted by a late fall; a bank
  // whose acknowledge stays high that long, or rises twice, did not come up
  task automatic case_phase();
    longint start;
    apply_reset(3);
    wait_cycles(1);
    start = power.phase_start;
    wait_cycles(1100);
    check(power.phase_end == start + 1023 && power.phase_dead == 0, $sformatf(
          "quiet phase from %0d ended at %0d, dead 0x%0x", start, power.phase_end, power.phase_dead
          ));
    power.high_at_reset[1] = 400;
    apply_reset(3);
    wait_cycles(1600);
    check(
        power.phase_dead == 0 && power.phase_end - power.last_ack_high[1] >= 1024 &&
          power.phase_end - power.last_ack_high[1] <= 1027,
        $sformatf(
        "phase ended at %0d, acknowledge fell at %0d, dead 0x%0x",
        power.phase_end,
        power.last_ack_high[1],
        power.phase_dead
        ));
    power.high_at_reset[3] = 1500;
    apply_reset(3);
    wait_cycles(1);
    start = power.phase_start;
    wait_cycles(2200);
    check(power.phase_dead == 8 && power.phase_end == start + 1023, $sformatf(
          "held bank: phase from %0d ended at %0d, dead 0x%0x",
          start,
          power.phase_end,
          power.phase_dead
          ));
    power.high_at_reset[0] = 100;
    apply_reset(3);
    power.plan_spurious(0, cycle + 300, 50);
    wait_cycles(1500);
    check(power.phase_dead == 1, $sformatf("second rise: dead 0x%0x", power.phase_dead));
    wait_cycles(100);
  endtask

  // the checks fire on a requester that breaks the protocol
  task automatic case_violations();
    int counted;
    power.quiet = 1'b1;
    counted = power.violations;
    misbehave_access[0] = 1'b1;
    traffic = 1'b1;
    want[0] = PoweredOff;
    settle(0);
    wait_cycles(20);
    traffic = 1'b0;
    misbehave_access[0] = 1'b0;
    check(power.violations > counted, "access to a bank that is off not reported");
    want[0] = Ready;
    settle(0);
    counted = power.violations;
    power.next_latency[1][power.EdgeRise] = 100;
    misbehave_drop[1] = 1'b1;
    want[1] = Retained;
    wait_cycles(10);
    want[1] = Ready;
    wait_cycles(20);
    check(power.violations > counted, "request dropped counted the acknowledge not reported");
    misbehave_drop[1] = 1'b0;
    wait_cycles(300);
    counted = power.violations;
    misbehave_mode[2] = 1'b1;
    want[2] = Retained;
    wait_cycles(300);
    misbehave_mode[2] = 1'b0;
    check(power.violations > counted, "mode change with the request high not reported");
    want[2] = Ready;
    wait_cycles(300);
    apply_reset(3);
    wait_cycles(300);
    power.quiet = 1'b0;
    power.violations = 0;
  endtask

  initial begin
    rst_n   = 1'b0;
    traffic = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      want[bank] = Ready;
      misbehave_drop[bank] = 1'b0;
      misbehave_mode[bank] = 1'b0;
      misbehave_access[bank] = 1'b0;
    end
    apply_reset(4);
    wait_cycles(10);
    case_random();
    case_contents();
    case_latency();
    case_silent();
    case_spurious();
    case_reset();
    case_phase();
    case_violations();
    check(errors == 0, $sformatf("%0d testbench errors: %s", errors, first_error));
    if (failures == 0) begin
      $display("PASS power_selftest");
    end else begin
      $display("FAIL power_selftest: %0d checks failed", failures);
    end
    $finish;
  end

  initial begin
    #5_000_000;
    $display("FAIL power_selftest: timed out");
    $finish;
  end

endmodule
