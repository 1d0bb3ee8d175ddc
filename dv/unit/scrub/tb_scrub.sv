module tb_scrub;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int unsigned NumChannels = 1;
  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned Offsets = 14;
  localparam int unsigned Watchdog = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  int unsigned cycle = 0;
  logic [31:0] status;

  always #1 clk = !clk;

  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_ref_if readout_bus ();
  pcs_ref_if apb_bus ();
  pcs_ref_if scrub_bus ();
  pcs_ref_if tte_bus ();
  pcs_inject_if inject_bus ();
  pcs_err_if err_store ();
  pcs_err_if err_scrub ();
  pcs_seg_if seg_bus ();

  logic scrub_enable = 1'b0;
  assign cfg_bus.rotation_enable = 1'b0;
  assign cfg_bus.tte_enable = 1'b0;
  assign cfg_bus.scrub_enable = scrub_enable;
  assign cfg_bus.march_program = '0;
  assign cfg_bus.march_last = '0;
  assign cfg_bus.march_backgrounds = '0;
  assign cfg_bus.tte_program = '0;
  assign cfg_bus.tte_last = '0;
  // below the floor of 16, so every 16 cycles
  assign cfg_bus.scrub_interval = 24'd3;

  assign readout_bus.rd_req = 1'b0;
  assign readout_bus.rd_addr = '0;
  assign readout_bus.wr_req = 1'b0;
  assign readout_bus.wr_addr = '0;
  assign readout_bus.wr_word = '0;
  assign readout_bus.wr_cond = 1'b0;
  assign apb_bus.rd_req = 1'b0;
  assign apb_bus.rd_addr = '0;
  assign tte_bus.rd_req = 1'b0;
  assign tte_bus.rd_addr = '0;
  assign tte_bus.wr_req = 1'b0;
  assign tte_bus.wr_addr = '0;
  assign tte_bus.wr_word = '0;
  assign tte_bus.wr_cond = 1'b0;
  assign seg_bus.lock = 1'b0;
  assign seg_bus.segment = '0;
  assign seg_bus.copy = 1'b0;
  assign seg_bus.restore = 1'b0;
  assign inject_bus.ref_wr_arm = 1'b0;
  assign inject_bus.ref_rd_arm = 1'b0;
  assign inject_bus.ref_addr = '0;
  assign inject_bus.ref_mask = '0;

  pcs_ref_store #(
      .NumChannels(NumChannels)
  ) u_store (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .readout_port(readout_bus),
      .apb_port    (apb_bus),
      .scrub_port  (scrub_bus),
      .tte_port    (tte_bus),
      .inject      (inject_bus),
      .err         (err_store),
      .seg         (seg_bus),
      .init_done_o (init_done)
  );

  pcs_scrub #(
      .NumChannels(NumChannels)
  ) u_scrub (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .cfg        (cfg_bus),
      .ref_port   (scrub_bus),
      .err        (err_scrub),
      .status_o   (status)
  );

  data_t model[Words];
  bit flipped[Words];
  int race_offset[Words];
  sram_memory memory;
  int unsigned fixes = 0;
  int unsigned last_read = 0;
  int unsigned read_period = 0;

  function automatic word_t encode(data_t data, ref_addr_t addr);
    return {pcs_secded_pkg::data_check(data) ^ pcs_secded_pkg::addr_fold(addr), data};
  endfunction

  // apb-like writer racing the scrubber at a fixed offset from its read grant
  logic wr_req_q = 1'b0;
  ref_addr_t wr_addr_q = '0;
  data_t wr_data_q = '0;
  int unsigned due[$];
  ref_addr_t due_addr[$];

  assign apb_bus.wr_req  = wr_req_q;
  assign apb_bus.wr_addr = wr_addr_q;
  assign apb_bus.wr_word = encode(wr_data_q, wr_addr_q);
  assign apb_bus.wr_cond = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "FAIL tb_scrub: watchdog at cycle %0d", cycle);
    if (scrub_bus.rd_gnt) begin
      if (last_read != 0) read_period = cycle - last_read;
      last_read = cycle;
      if (race_offset[scrub_bus.rd_addr] >= 0) begin
        due.push_back(cycle + race_offset[scrub_bus.rd_addr]);
        due_addr.push_back(scrub_bus.rd_addr);
      end
    end
    if (wr_req_q && apb_bus.wr_gnt) begin
      model[wr_addr_q]   = wr_data_q;
      flipped[wr_addr_q] = 1'b0;
      wr_req_q <= 1'b0;
    end
    if (due.size() != 0 && due[0] <= cycle && !wr_req_q) begin
      void'(due.pop_front());
      wr_addr_q <= due_addr.pop_front();
      wr_data_q <= {$urandom, $urandom};
      wr_req_q  <= 1'b1;
    end
    if (err_scrub.valid) begin
      fixes++;
      if (err_scrub.err_class != ErrScrubFix || err_scrub.mem != MemIdRef) begin
        $fatal(1, "FAIL tb_scrub: report class %0d mem %0d", err_scrub.err_class, err_scrub.mem);
      end
    end
  end

  initial begin
    automatic int unsigned expected_fixes = 0;
    automatic int unsigned mismatches = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    repeat (4) @(posedge clk);
    memory = sram_lookup(MemIdRef);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      word_t word;
      model[addr] = {$urandom, $urandom};
      word = encode(model[addr], ref_addr_t'(addr));
      race_offset[addr] = -1;
      flipped[addr] = (addr % 7 == 3);
      if (flipped[addr]) word[$urandom_range(WordWidth-1)] ^= 1'b1;
      memory.poke(addr, sram_word_t'(word));
    end
    // racing apb writes, one per offset from the scrub read grant
    for (int unsigned offset = 0; offset < Offsets; offset++) begin
      int unsigned addr;
      addr = 500 + 7 * offset;
      race_offset[addr] = offset;
      flipped[addr] = 1'b1;
    end
    foreach (flipped[addr]) if (flipped[addr] && race_offset[addr] < 0) expected_fixes++;
    scrub_enable = 1'b1;
    while (32'(status[13:0]) != Words - 1) @(posedge clk);
    while (status[13:0] != 0) @(posedge clk);
    scrub_enable = 1'b0;
    repeat (40) @(posedge clk);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      if (word_t'(memory.peek(addr)) !== encode(model[addr], ref_addr_t'(addr))) begin
        mismatches++;
        $error("word %0d holds %h, model %h, race offset %0d", addr, word_t'(memory.peek(addr)),
               encode(model[addr], ref_addr_t'(addr)), race_offset[addr]);
      end
    end
    $display(
        "scrub pass: %0d write-backs reported, %0d status, %0d expected without races, read period %0d",
        fixes, status[31:16], expected_fixes, read_period);
    if (mismatches != 0 || fixes < expected_fixes || fixes > expected_fixes + Offsets ||
        32'(status[31:16]) != fixes || read_period != 16) begin
      $fatal(1, "FAIL tb_scrub: %0d mismatches, %0d fixes", mismatches, fixes);
    end
    $display("PASS tb_scrub");
    $finish;
  end
endmodule
