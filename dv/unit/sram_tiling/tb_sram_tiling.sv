module tb_sram_tiling;

  localparam int unsigned Width = 55;
  localparam int unsigned Cycles = 40000;

  logic clk = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  // one bank and the full reference store
  localparam int unsigned BankWords = 1024;
  localparam int unsigned StoreWords = 16384;

  logic bank_rd_en, bank_wr_en, store_rd_en, store_wr_en;
  logic [9:0] bank_rd_addr, bank_wr_addr;
  logic [13:0] store_rd_addr, store_wr_addr;
  logic [Width-1:0] bank_wr_data, store_wr_data, bank_rd_data, store_rd_data;

  pcs_sram_cell #(
      .Words(BankWords),
      .Width(Width),
      .MemId(6'd1)
  ) u_bank (
      .clk_i    (clk),
      .rd_en_i  (bank_rd_en),
      .rd_addr_i(bank_rd_addr),
      .rd_data_o(bank_rd_data),
      .wr_en_i  (bank_wr_en),
      .wr_addr_i(bank_wr_addr),
      .wr_data_i(bank_wr_data)
  );

  pcs_sram_cell #(
      .Words(StoreWords),
      .Width(Width),
      .MemId(6'h3f)
  ) u_store (
      .clk_i    (clk),
      .rd_en_i  (store_rd_en),
      .rd_addr_i(store_rd_addr),
      .rd_data_o(store_rd_data),
      .wr_en_i  (store_wr_en),
      .wr_addr_i(store_wr_addr),
      .wr_data_i(store_wr_data)
  );

  // reference contents, and the word each read is expected to return and hold
  logic [Width-1:0] bank_ref [int];
  logic [Width-1:0] store_ref[int];
  logic [Width-1:0] bank_expect, store_expect;
  bit bank_known, store_known;
  int unsigned reads, holds;

  function automatic logic [Width-1:0] random_word();
    return Width'({$urandom, $urandom});
  endfunction

  task automatic check(string what, logic [Width-1:0] actual, logic [Width-1:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= 10) $display("mismatch: %s read %h, expected %h", what, actual, expected);
    end
  endtask

  initial begin
    bank_rd_en  = 0;
    bank_wr_en  = 0;
    store_rd_en = 0;
    store_wr_en = 0;
    bank_known  = 0;
    store_known = 0;

    // fill every word so that no read returns an unwritten word
    for (int address = 0; address < StoreWords; address++) begin
      @(negedge clk);
      store_wr_en = 1;
      store_wr_addr = 14'(address);
      store_wr_data = random_word();
      store_ref[address] = store_wr_data;
      bank_wr_en = address < BankWords;
      bank_wr_addr = 10'(address);
      bank_wr_data = random_word();
      if (address < BankWords) bank_ref[address] = bank_wr_data;
    end

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (bank_rd_en) begin
        bank_expect = bank_ref[bank_rd_addr];
        bank_known  = !(bank_wr_en && bank_wr_addr == bank_rd_addr);
        reads++;
      end
      if (store_rd_en) begin
        store_expect = store_ref[store_rd_addr];
        store_known  = !(store_wr_en && store_wr_addr == store_rd_addr);
        reads++;
      end
      if (bank_known) begin
        check("bank", bank_rd_data, bank_expect);
        if (!bank_rd_en) holds++;
      end
      if (store_known) begin
        check("store", store_rd_data, store_expect);
        if (!store_rd_en) holds++;
      end
      if (bank_wr_en) bank_ref[bank_wr_addr] = bank_wr_data;
      if (store_wr_en) store_ref[store_wr_addr] = store_wr_data;

      bank_rd_en = $urandom_range(2) == 0;
      bank_rd_addr = 10'($urandom);
      bank_wr_en = $urandom_range(1) == 0;
      bank_wr_addr = ($urandom_range(3) == 0) ? bank_rd_addr : 10'($urandom);
      bank_wr_data = random_word();
      store_rd_en = $urandom_range(2) == 0;
      store_rd_addr = 14'($urandom);
      store_wr_en = $urandom_range(1) == 0;
      store_wr_addr = ($urandom_range(3) == 0) ? store_rd_addr + 14'd128 : 14'($urandom);
      store_wr_data = random_word();
    end

    $display("reads %0d, held-word checks %0d, checks %0d, errors %0d", reads, holds, checks,
             errors);
    if (errors == 0 && reads > 0 && holds > 0) begin
      $display("PASS sram_tiling");
      $finish;
    end else begin
      $display("FAIL sram_tiling: %0d errors", errors);
      $fatal(1, "sram_tiling failed");
    end
  end

  initial begin
    #((StoreWords + Cycles + 100) * 10 * 2);
    $display("FAIL sram_tiling: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
