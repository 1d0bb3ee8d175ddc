module tb_sram_tiling;

  localparam int unsigned Width = 55;
  localparam int unsigned Cycles = 40000;

  // macro depth, from its liberty view
  localparam int unsigned TileWords = 64;

  logic clk = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  // one logical bank, one bank with its spare rows in a seventeenth tile, and the full reference store
  localparam int unsigned BankWords = 1024;
  localparam int unsigned PhysWords = pcs_pkg::PhysWords;
  localparam int unsigned StoreWords = 16384;
  localparam int unsigned BankTiles = BankWords / TileWords;
  localparam int unsigned PhysTiles = (PhysWords + TileWords - 1) / TileWords;
  localparam int unsigned StoreTiles = StoreWords / TileWords;

  logic bank_rd_en, bank_wr_en, phys_rd_en, phys_wr_en, store_rd_en, store_wr_en;
  logic [9:0] bank_rd_addr, bank_wr_addr;
  logic [10:0] phys_rd_addr, phys_wr_addr;
  logic [13:0] store_rd_addr, store_wr_addr;
  logic [Width-1:0] bank_wr_data, store_wr_data, bank_rd_data, store_rd_data;
  logic [Width-1:0] phys_wr_data, phys_rd_data;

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
      .Words(PhysWords),
      .Width(Width),
      .MemId(6'd2)
  ) u_phys (
      .clk_i    (clk),
      .rd_en_i  (phys_rd_en),
      .rd_addr_i(phys_rd_addr),
      .rd_data_o(phys_rd_data),
      .wr_en_i  (phys_wr_en),
      .wr_addr_i(phys_wr_addr),
      .wr_data_i(phys_wr_data)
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

  // one macro alone, for the write mask that the wrapper holds high
  logic macro_rd_en, macro_wr_en;
  logic [5:0] macro_rd_addr, macro_wr_addr;
  logic [63:0] macro_rd_data, macro_wr_data, macro_wr_mask;

  fakeregfile_64x64 u_macro (
      .rclk     (clk),
      .ren_in   (macro_rd_en),
      .raddr_in (macro_rd_addr),
      .rdata_out(macro_rd_data),
      .wclk     (clk),
      .wen_in   (macro_wr_en),
      .waddr_in (macro_wr_addr),
      .wdata_in (macro_wr_data),
      .wmask_in (macro_wr_mask)
  );

  // reference contents, and the word each read is expected to return and hold
  logic [Width-1:0] bank_ref [int];
  logic [Width-1:0] phys_ref [int];
  logic [Width-1:0] store_ref[int];
  logic [Width-1:0] bank_expect, phys_expect, store_expect;
  bit bank_known, phys_known, store_known;
  int unsigned reads, holds;

  // tile boundaries crossed by reads on consecutive cycles, upwards and downwards
  bit bank_up[], bank_down[], phys_up[], phys_down[], store_up[], store_down[];
  int bank_last, phys_last, store_last;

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

  function automatic void note_crossing(int last, int address, ref bit up[], ref bit down[]);
    if (last >= 0 && address / TileWords == last / TileWords + 1 && address == last + 1) begin
      up[address/TileWords] = 1;
    end
    if (last >= 0 && last / TileWords == address / TileWords + 1 && last == address + 1) begin
      down[last/TileWords] = 1;
    end
  endfunction

  // one cycle: check the reads of the cycle before against the reference, then let the caller drive the next
  task automatic step();
    @(negedge clk);
    if (bank_rd_en) begin
      bank_expect = bank_ref[bank_rd_addr];
      bank_known  = !(bank_wr_en && bank_wr_addr == bank_rd_addr);
      reads++;
    end
    if (phys_rd_en) begin
      phys_expect = phys_ref[phys_rd_addr];
      phys_known  = !(phys_wr_en && phys_wr_addr == phys_rd_addr);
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
    if (phys_known) begin
      check("spare-row bank", phys_rd_data, phys_expect);
      if (!phys_rd_en) holds++;
    end
    if (store_known) begin
      check("store", store_rd_data, store_expect);
      if (!store_rd_en) holds++;
    end
    if (bank_wr_en) bank_ref[bank_wr_addr] = bank_wr_data;
    if (phys_wr_en) phys_ref[phys_wr_addr] = phys_wr_data;
    if (store_wr_en) store_ref[store_wr_addr] = store_wr_data;
    bank_last   = bank_rd_en ? int'(bank_rd_addr) : -1;
    phys_last   = phys_rd_en ? int'(phys_rd_addr) : -1;
    store_last  = store_rd_en ? int'(store_rd_addr) : -1;
    bank_rd_en  = 0;
    bank_wr_en  = 0;
    phys_rd_en  = 0;
    phys_wr_en  = 0;
    store_rd_en = 0;
    store_wr_en = 0;
  endtask

  // reads in address order, each writing the word read on the cycle before with new data
  task automatic sweep(bit down);
    for (int index = 0; index < StoreWords; index++) begin
      int store_address = down ? StoreWords - 1 - index : index;
      int bank_address = down ? BankWords - 1 - index % BankWords : index % BankWords;
      int phys_address = down ? PhysWords - 1 - index % PhysWords : index % PhysWords;
      step();
      store_rd_en   = 1;
      store_rd_addr = 14'(store_address);
      note_crossing(store_last, store_address, store_up, store_down);
      if (store_last >= 0) begin
        store_wr_en   = 1;
        store_wr_addr = 14'(store_last);
        store_wr_data = random_word();
      end
      bank_rd_en   = 1;
      bank_rd_addr = 10'(bank_address);
      note_crossing(bank_last, bank_address, bank_up, bank_down);
      if (bank_last >= 0) begin
        bank_wr_en   = 1;
        bank_wr_addr = 10'(bank_last);
        bank_wr_data = random_word();
      end
      phys_rd_en   = 1;
      phys_rd_addr = 11'(phys_address);
      note_crossing(phys_last, phys_address, phys_up, phys_down);
      if (phys_last >= 0) begin
        phys_wr_en   = 1;
        phys_wr_addr = 11'(phys_last);
        phys_wr_data = random_word();
      end
    end
  endtask

  function automatic int missed(ref bit crossed[]);
    int count = 0;
    for (int tile = 1; tile < crossed.size(); tile++) begin
      if (!crossed[tile]) count++;
    end
    return count;
  endfunction

  initial begin
    int bank_missed, phys_missed, store_missed;
    bank_rd_en  = 0;
    bank_wr_en  = 0;
    phys_rd_en  = 0;
    phys_wr_en  = 0;
    store_rd_en = 0;
    store_wr_en = 0;
    macro_rd_en = 0;
    macro_wr_en = 0;
    bank_known  = 0;
    phys_known  = 0;
    store_known = 0;
    bank_up     = new[BankTiles];
    bank_down   = new[BankTiles];
    phys_up     = new[PhysTiles];
    phys_down   = new[PhysTiles];
    store_up    = new[StoreTiles];
    store_down  = new[StoreTiles];

    // fill every word so that no read returns an unwritten word
    for (int address = 0; address < StoreWords; address++) begin
      step();
      store_wr_en = 1;
      store_wr_addr = 14'(address);
      store_wr_data = random_word();
      bank_wr_en = address < BankWords;
      bank_wr_addr = 10'(address);
      bank_wr_data = random_word();
      phys_wr_en = address < PhysWords;
      phys_wr_addr = 11'(address);
      phys_wr_data = random_word();
    end

    // every tile boundary in both directions
    sweep(0);
    sweep(1);

    // random reads and writes, with idle cycles that check the held word
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      step();
      bank_rd_en = $urandom_range(2) == 0;
      bank_rd_addr = 10'($urandom);
      bank_wr_en = $urandom_range(1) == 0;
      bank_wr_addr = ($urandom_range(3) == 0) ? bank_rd_addr : 10'($urandom);
      bank_wr_data = random_word();
      phys_rd_en = $urandom_range(2) == 0;
      phys_rd_addr = 11'($urandom_range(PhysWords - 1));
      phys_wr_en = $urandom_range(1) == 0;
      phys_wr_addr = ($urandom_range(3) == 0) ? phys_rd_addr : 11'($urandom_range(PhysWords - 1));
      phys_wr_data = random_word();
      store_rd_en = $urandom_range(2) == 0;
      store_rd_addr = 14'($urandom);
      store_wr_en = $urandom_range(1) == 0;
      store_wr_addr = ($urandom_range(3) == 0) ? store_rd_addr + 14'(TileWords) : 14'($urandom);
      store_wr_data = random_word();
    end
    step();
    step();

    // masked writes of one macro: a full word, then a random mask, then the read
    for (int address = 0; address < TileWords; address++) begin
      logic [63:0] first, second, mask;
      first  = {$urandom, $urandom};
      second = {$urandom, $urandom};
      mask   = {$urandom, $urandom};
      @(negedge clk);
      macro_wr_en   = 1;
      macro_wr_addr = 6'(address);
      macro_wr_data = first;
      macro_wr_mask = '1;
      @(negedge clk);
      macro_wr_data = second;
      macro_wr_mask = mask;
      @(negedge clk);
      macro_wr_en   = 0;
      macro_rd_en   = 1;
      macro_rd_addr = 6'(address);
      @(negedge clk);
      macro_rd_en = 0;
      checks++;
      if (macro_rd_data !== ((first & ~mask) | (second & mask))) begin
        errors++;
        $display("mismatch: macro word %0d read %h after mask %h", address, macro_rd_data, mask);
      end
    end

    bank_missed  = missed(bank_up) + missed(bank_down);
    phys_missed  = missed(phys_up) + missed(phys_down);
    store_missed = missed(store_up) + missed(store_down);
    $display("reads %0d, held-word checks %0d, checks %0d, errors %0d", reads, holds, checks,
             errors);
    $display(
        "tile boundaries crossed both ways: bank %0d of %0d, spare-row bank %0d of %0d, store %0d of %0d",
        BankTiles - 1 - bank_missed / 2, BankTiles - 1, PhysTiles - 1 - phys_missed / 2,
        PhysTiles - 1, StoreTiles - 1 - store_missed / 2, StoreTiles - 1);
    if (u_phys.Rows != PhysTiles || u_phys.Columns != 1 || PhysTiles != 17) begin
      errors++;
      $display("spare-row bank of %0d words tiled as %0d x %0d macros, expected 17 x 1", PhysWords,
               u_phys.Rows, u_phys.Columns);
    end
    if (errors == 0 && reads > 0 && holds > 0 && bank_missed == 0 && phys_missed == 0
        && store_missed == 0) begin
      $display("PASS sram_tiling");
      $finish;
    end else begin
      $display(
          "FAIL sram_tiling: %0d errors, %0d bank, %0d spare-row bank and %0d store boundary crossings missed",
          errors, bank_missed, phys_missed, store_missed);
      $fatal(1, "sram_tiling failed");
    end
  end

  initial begin
    #((3 * StoreWords + Cycles + 4 * TileWords + 100) * 10 * 2);
    $display("FAIL sram_tiling: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
