module tb_sram;
  import pcs_sram_fault_pkg::*;

  localparam int unsigned Words = 256;
  localparam int unsigned Width = 55;
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam pcs_pkg::mem_id_t MemId = 6'd5;
  localparam int unsigned SmallWords = 64;
  localparam int unsigned SmallWidth = 16;
  localparam int unsigned SmallAddrWidth = $clog2(SmallWords);
  localparam pcs_pkg::mem_id_t SmallMemId = 6'd6;
  localparam int unsigned SmallCycles = 3000;
  localparam int unsigned CycleLimit = 20_000;

  typedef logic [Width-1:0] word_t;

  logic clk;
  int unsigned cycles;
  int unsigned checks;
  int unsigned errors;

  logic rd_en;
  logic [AddrWidth-1:0] rd_addr;
  word_t rd_data;
  logic wr_en;
  logic [AddrWidth-1:0] wr_addr;
  word_t wr_data;

  pcs_ram_1r1w #(
      .Words(Words),
      .Width(Width),
      .MemId(MemId)
  ) u_ram (
      .clk_i    (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("FAIL sram: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("error: %s", message);
    end
  endfunction

  function automatic word_t bit_word(int unsigned index);
    return word_t'(1) << index;
  endfunction

  function automatic word_t peek(int unsigned addr);
    return word_t'(sram_peek(MemId, addr));
  endfunction

  function automatic void poke(int unsigned addr, word_t word);
    sram_poke(MemId, addr, sram_word_t'(word));
  endfunction

  // one clock: requests set after the falling edge, taken at the rising edge,
  // read data sampled at the next falling edge
  task automatic access (input bit read, input int unsigned read_addr, input bit write,
                         input int unsigned write_addr, input word_t write_data,
                         output word_t read_data);
    rd_en   = read;
    rd_addr = AddrWidth'(read_addr);
    wr_en   = write;
    wr_addr = AddrWidth'(write_addr);
    wr_data = write_data;
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    read_data = rd_data;
  endtask

  task automatic write(int unsigned addr, word_t data);
    word_t unused;
    access (1'b0, 0, 1'b1, addr, data, unused);
  endtask

  task automatic read(int unsigned addr, output word_t data);
    access (1'b1, addr, 1'b0, 0, '0, data);
  endtask

  task automatic idle(int unsigned count);
    word_t unused;
    repeat (count) access (1'b0, 0, 1'b0, 0, '0, unused);
  endtask

  task automatic expect_read(int unsigned addr, word_t expected, string label);
    word_t data;
    read(addr, data);
    check(data === expected, $sformatf(
          "%s: read %0d gives %h, expected %h", label, addr, data, expected));
  endtask

  function automatic bit add(sram_fault_t fault);
    bit accepted;
    sram_clear_faults(MemId);
    accepted = sram_add_fault(MemId, fault);
    check(accepted, $sformatf("fault refused: %s", sram_describe(fault)));
    return accepted;
  endfunction

  task automatic test_basic();
    word_t data;
    word_t first;
    word_t snapshot[Words];
    int unsigned addr;

    sram_clear_faults(MemId);
    sram_fill_random(MemId, 7);
    first = peek(10);
    sram_fill_random(MemId, 8);
    check(peek(10) !== first, "fill with another seed gives the same word");
    sram_fill_random(MemId, 7);
    check(peek(10) === first, "fill with the same seed is not repeatable");

    for (int unsigned index = 0; index < 32; index++) begin
      addr = $urandom_range(Words - 1);
      expect_read(addr, peek(addr), "front door against backdoor");
    end

    // read data held until the next read
    read(11, data);
    check(data === peek(11), "read 11");
    write(11, ~peek(11));
    idle(3);
    check(rd_data === data, $sformatf("read data not held: %h, expected %h", rd_data, data));

    // write visible to the next read
    write(12, word_t'(55'h1234_5678_9abc));
    expect_read(12, word_t'(55'h1234_5678_9abc), "write then read");

    // same word in one cycle returns random data, and the write lands
    first = peek(13);
    access (1'b1, 13, 1'b1, 13, ~first, data);
    check(data !== first && data !== ~first, $sformatf(
          "colliding read returned %h, old %h, new %h", data, first, ~first));
    check(peek(13) === ~first, "colliding write lost");

    // poke and peek
    for (int unsigned index = 0; index < Words; index++) begin
      snapshot[index] = peek(index);
    end
    poke(14, '1);
    check(peek(14) === '1, "poke");
    for (int unsigned index = 0; index < Words; index++) begin
      if (index != 14 && peek(index) !== snapshot[index]) begin
        check(1'b0, $sformatf("poke of 14 changed word %0d", index));
      end
    end
  endtask

  task automatic test_stuck();
    sram_fault_t fault;
    fault = sram_fault(FaultStuckAt, 20, 3);
    fault.value = 1'b1;
    void'(add(fault));
    poke(20, '0);
    check(peek(20) === bit_word(3), "stuck-at-1 cell accepted a poke of 0");
    write(20, '0);
    expect_read(20, bit_word(3), "stuck-at-1");

    fault = sram_fault(FaultStuckAt, 21, 54);
    fault.value = 1'b0;
    void'(add(fault));
    write(21, '1);
    expect_read(21, ~bit_word(54), "stuck-at-0");
    write(22, '1);
    expect_read(22, '1, "stuck-at-0 neighbour word");
  endtask

  task automatic test_transition();
    sram_fault_t fault;
    // cannot rise
    fault = sram_fault(FaultTransition, 30, 5);
    fault.value = 1'b1;
    void'(add(fault));
    poke(30, '0);
    write(30, bit_word(5) | bit_word(4));
    expect_read(30, bit_word(4), "transition up, rise blocked");
    poke(30, bit_word(5));
    write(30, '0);
    expect_read(30, '0, "transition up, fall allowed");

    // cannot fall
    fault = sram_fault(FaultTransition, 31, 6);
    fault.value = 1'b0;
    void'(add(fault));
    poke(31, '1);
    write(31, '0);
    expect_read(31, bit_word(6), "transition down, fall blocked");
    poke(31, '0);
    write(31, bit_word(6));
    expect_read(31, bit_word(6), "transition down, rise allowed");
  endtask

  task automatic test_decoder();
    sram_fault_t fault;
    word_t snapshot[Words];
    word_t written;
    word_t partner;

    // no cell, reads zero
    fault = sram_fault(FaultAddrNoCell, 40, 0);
    fault.value = 1'b0;
    void'(add(fault));
    for (int unsigned index = 0; index < Words; index++) begin
      snapshot[index] = peek(index);
    end
    write(40, ~snapshot[40]);
    for (int unsigned index = 0; index < Words; index++) begin
      if (peek(index) !== snapshot[index]) begin
        check(1'b0, $sformatf("write to unconnected address 40 changed word %0d", index));
      end
    end
    expect_read(40, '0, "no cell, value 0");
    fault.value = 1'b1;
    void'(add(fault));
    expect_read(40, '1, "no cell, value 1");

    // other cell
    fault = sram_fault(FaultAddrOtherCell, 50, 0);
    fault.partner_addr = 54;
    void'(add(fault));
    poke(50, '0);
    poke(54, '0);
    written = word_t'(55'h5a5a_0f0f_1234);
    write(50, written);
    check(peek(50) === '0 && peek(54) === written, "other cell: write of 50 not at 54 alone");
    poke(54, ~written);
    expect_read(50, ~written, "other cell, read of 50");
    expect_read(54, ~written, "other cell, read of 54");

    // both cells, AND
    fault = sram_fault(FaultAddrMultiCell, 60, 0);
    fault.partner_addr = 56;
    fault.value = 1'b0;
    void'(add(fault));
    written = word_t'(55'h0ff0_ff00_f0f0);
    write(60, written);
    check(peek(60) === written && peek(56) === written, "multi cell: write not in both");
    partner = word_t'(55'h3c3c_3c3c_3c3c);
    poke(56, partner);
    expect_read(60, written & partner, "multi cell, AND read");
    expect_read(56, partner, "multi cell, partner read");

    // both cells, OR
    fault = sram_fault(FaultAddrMultiCell, 61, 0);
    fault.partner_addr = 63;
    fault.value = 1'b1;
    void'(add(fault));
    write(61, written);
    poke(63, partner);
    expect_read(61, written | partner, "multi cell, OR read");

    // partner rules
    sram_clear_faults(MemId);
    fault = sram_fault(FaultAddrOtherCell, 50, 0);
    fault.partner_addr = 53;
    check(!sram_valid_fault(MemId, fault), "decoder partner two bits away accepted");
    fault.partner_addr = 50;
    check(!sram_valid_fault(MemId, fault), "decoder partner equal to the address accepted");
  endtask

  task automatic test_intra_coupling();
    sram_fault_t fault;

    // inversion on a rising aggressor, victim above
    fault = sram_fault(FaultCouplingInversion, 70, 10);
    fault.partner_bit = 11;
    fault.trigger = 1'b1;
    void'(add(fault));
    poke(70, '0);
    write(70, bit_word(10));
    expect_read(70, bit_word(10) | bit_word(11), "intra inversion, rise");
    write(70, bit_word(10));
    expect_read(70, bit_word(10), "intra inversion, no transition");
    write(70, bit_word(11));
    expect_read(70, bit_word(11), "intra inversion, fall");

    // idempotent to 1 on a falling aggressor, victim below
    fault = sram_fault(FaultCouplingIdempotent, 71, 20);
    fault.partner_bit = 19;
    fault.trigger = 1'b0;
    fault.value = 1'b1;
    void'(add(fault));
    poke(71, bit_word(20));
    write(71, '0);
    expect_read(71, bit_word(19), "intra idempotent to 1, fall");
    write(71, bit_word(20));
    expect_read(71, bit_word(20), "intra idempotent to 1, rise");

    // idempotent to 0 on a rising aggressor
    fault = sram_fault(FaultCouplingIdempotent, 72, 0);
    fault.partner_bit = 1;
    fault.trigger = 1'b1;
    fault.value = 1'b0;
    void'(add(fault));
    poke(72, '0);
    write(72, word_t'(3));
    expect_read(72, word_t'(1), "intra idempotent to 0, rise");

    // state: victim held at 0 while the aggressor is 1
    fault = sram_fault(FaultCouplingState, 73, 30);
    fault.partner_bit = 31;
    fault.trigger = 1'b1;
    fault.value = 1'b0;
    void'(add(fault));
    poke(73, '0);
    write(73, bit_word(30) | bit_word(31));
    expect_read(73, bit_word(30), "intra state, aggressor 1");
    write(73, bit_word(31));
    expect_read(73, bit_word(31), "intra state, aggressor 0");

    sram_clear_faults(MemId);
    fault = sram_fault(FaultCouplingInversion, 70, 10);
    fault.partner_bit = 12;
    check(!sram_valid_fault(MemId, fault), "intra victim two bits away accepted");
    fault.partner_bit = 10;
    check(!sram_valid_fault(MemId, fault), "intra victim equal to aggressor accepted");
    fault = sram_fault(FaultCouplingInversion, 70, 54);
    fault.partner_bit = 55;
    check(!sram_valid_fault(MemId, fault), "intra victim beyond the word accepted");
  endtask

  task automatic test_inter_coupling();
    sram_fault_t fault;

    // inversion on a falling aggressor, victim in the next word
    fault = sram_fault(FaultCouplingInversion, 100, 7);
    fault.partner_addr = 101;
    fault.trigger = 1'b0;
    void'(add(fault));
    poke(100, bit_word(7));
    poke(101, '0);
    write(100, '0);
    check(peek(101) === bit_word(7), "inter inversion, victim not inverted");
    expect_read(101, bit_word(7), "inter inversion, victim read");
    write(100, bit_word(7));
    expect_read(101, bit_word(7), "inter inversion, rise");

    // idempotent to 1, victim in the word below, top of a tile
    fault = sram_fault(FaultCouplingIdempotent, 127, 9);
    fault.partner_addr = 126;
    fault.trigger = 1'b1;
    fault.value = 1'b1;
    void'(add(fault));
    poke(126, '0);
    poke(127, '0);
    write(127, bit_word(9));
    expect_read(126, bit_word(9), "inter idempotent to 1");

    // state: victim forced to 1 while the aggressor holds 0
    fault = sram_fault(FaultCouplingState, 130, 2);
    fault.partner_addr = 131;
    fault.trigger = 1'b0;
    fault.value = 1'b1;
    void'(add(fault));
    poke(130, bit_word(2));
    poke(131, '0);
    write(131, '0);
    expect_read(131, '0, "inter state, aggressor 1");
    write(130, '0);
    expect_read(131, bit_word(2), "inter state, aggressor falls to 0");
    write(131, '0);
    expect_read(131, bit_word(2), "inter state, victim written while aggressor 0");

    // partner rules
    sram_clear_faults(MemId);
    fault = sram_fault(FaultCouplingInversion, 127, 9);
    fault.partner_addr = 128;
    check(!sram_valid_fault(MemId, fault), "inter victim across the tile edge accepted");
    fault.partner_addr = 129;
    check(!sram_valid_fault(MemId, fault), "inter victim two words away accepted");
    fault.partner_addr = 126;
    fault.partner_bit  = 10;
    check(!sram_valid_fault(MemId, fault), "inter victim in another bit accepted");
    fault.partner_bit = 9;
    check(sram_valid_fault(MemId, fault), "inter victim below refused");
  endtask

  task automatic test_retention();
    sram_fault_t fault;
    word_t data;

    fault = sram_fault(FaultRetention, 150, 12);
    fault.value = 1'b1;
    fault.cycles = 20;
    void'(add(fault));

    // the read at 20 cycles after the write holds, at 21 it has lost
    write(150, bit_word(12) | bit_word(0));
    idle(9);
    expect_read(150, bit_word(12) | bit_word(0), "retention, 10 cycles");
    idle(9);
    expect_read(150, bit_word(12) | bit_word(0), "retention, 20 cycles, reads do not refresh");
    read(150, data);
    check(data === bit_word(0), $sformatf("retention, 21 cycles: %h", data));
    check(peek(150) === bit_word(0), "retention loss not in the cell");

    // a write refreshes
    write(150, bit_word(12));
    idle(15);
    write(150, bit_word(12));
    idle(15);
    expect_read(150, bit_word(12), "retention, refreshed by a write");

    // the other value does not leak
    write(150, '0);
    idle(40);
    expect_read(150, '0, "retention, non-leaky value");
  endtask

  task automatic test_flip();
    word_t snapshot[Words];
    sram_clear_faults(MemId);
    poke(200, word_t'(55'h1111_2222_3333));
    for (int unsigned index = 0; index < Words; index++) begin
      snapshot[index] = peek(index);
    end
    sram_flip(MemId, 200, sram_word_t'(word_t'(bit_word(0) | bit_word(54))));
    expect_read(200, word_t'(55'h1111_2222_3333) ^ bit_word(0) ^ bit_word(54), "flip");
    for (int unsigned index = 0; index < Words; index++) begin
      if (index != 200 && peek(index) !== snapshot[index]) begin
        check(1'b0, $sformatf("flip of 200 changed word %0d", index));
      end
    end

    // a cleared fault list leaves a healthy memory
    void'(add(sram_fault(FaultStuckAt, 201, 0)));
    sram_clear_faults(MemId);
    write(201, '1);
    expect_read(201, '1, "after clearing faults");
  endtask

  // small array in flops, checked against a model on its own traffic
  logic small_rd_en;
  logic [SmallAddrWidth-1:0] small_rd_addr;
  logic [SmallWidth-1:0] small_rd_data;
  logic small_wr_en;
  logic [SmallAddrWidth-1:0] small_wr_addr;
  logic [SmallWidth-1:0] small_wr_data;
  logic [SmallWidth-1:0] small_model[SmallWords];
  logic [SmallWidth-1:0] small_expected;
  bit small_known;
  bit small_done;
  int unsigned small_reads;

  pcs_ram_1r1w #(
      .Words(SmallWords),
      .Width(SmallWidth),
      .MemId(SmallMemId)
  ) u_small (
      .clk_i    (clk),
      .rd_en_i  (small_rd_en),
      .rd_addr_i(small_rd_addr),
      .rd_data_o(small_rd_data),
      .wr_en_i  (small_wr_en),
      .wr_addr_i(small_wr_addr),
      .wr_data_i(small_wr_data)
  );

  initial begin
    small_rd_en = 1'b0;
    small_wr_en = 1'b0;
    small_known = 1'b0;
    small_done  = 1'b0;
    small_reads = 0;
    // known contents first, then random traffic
    for (int unsigned index = 0; index < SmallWords; index++) begin
      @(negedge clk);
      small_wr_en = 1'b1;
      small_wr_addr = SmallAddrWidth'(index);
      small_wr_data = SmallWidth'($urandom());
      small_model[index] = small_wr_data;
    end
    @(negedge clk);
    small_wr_en = 1'b0;
    repeat (SmallCycles) begin
      @(negedge clk);
      if (small_known) begin
        checks++;
        if (small_rd_data !== small_expected) begin
          errors++;
          $display("error: flop array read %h, expected %h", small_rd_data, small_expected);
        end
      end
      small_rd_en   = 1'($urandom_range(1));
      small_rd_addr = SmallAddrWidth'($urandom());
      small_wr_en   = 1'($urandom_range(1));
      small_wr_addr = SmallAddrWidth'($urandom());
      small_wr_data = SmallWidth'($urandom());
      // colliding reads are undefined
      if (small_rd_en) begin
        small_known = !(small_wr_en && small_wr_addr == small_rd_addr);
        small_expected = small_model[small_rd_addr];
        small_reads++;
      end
      if (small_wr_en) begin
        small_model[small_wr_addr] = small_wr_data;
      end
    end
    small_done = 1'b1;
  end

  initial begin
    word_t unused;
    cycles  = 0;
    checks  = 0;
    errors  = 0;
    rd_en   = 1'b0;
    wr_en   = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    @(negedge clk);

    check(sram_exists(MemId), "cell not registered");
    check(!sram_exists(SmallMemId), "flop array registered as a cell");
    check(sram_words(MemId) == Words, "cell size");

    test_basic();
    test_stuck();
    test_transition();
    test_decoder();
    test_intra_coupling();
    test_inter_coupling();
    test_retention();
    test_flip();
    wait (small_done);
    $display("flop array: %0d reads checked", small_reads);

    $display("checks %0d, errors %0d, cycles %0d", checks, errors, cycles);
    if (errors == 0) begin
      $display("PASS sram");
    end else begin
      $display("FAIL sram: %0d of %0d checks failed", errors, checks);
      $fatal(1, "sram failed");
    end
    $finish;
  end

endmodule
