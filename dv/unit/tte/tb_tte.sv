module tb_tte;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  localparam int unsigned NumChannels = 1;
  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned Segments = Words / SegmentWords;
  localparam int unsigned Watchdog = 2_000_000;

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
  pcs_err_if err_tte ();
  pcs_seg_if seg_bus ();

  assign cfg_bus.rotation_enable = 1'b0;
  assign cfg_bus.scrub_enable = 1'b0;
  assign cfg_bus.march_program = '0;
  assign cfg_bus.march_last = '0;
  assign cfg_bus.march_backgrounds = '0;
  assign cfg_bus.scrub_interval = '0;
  assign cfg_bus.tte_last = DefaultTteLast;
  for (genvar e = 0; e < MaxElements; e++) begin : g_program
    assign cfg_bus.tte_program[e] = default_tte_element(e);
  end
  logic tte_enable = 1'b0;
  assign cfg_bus.tte_enable = tte_enable;

  assign readout_bus.rd_req = 1'b0;
  assign readout_bus.rd_addr = '0;
  assign readout_bus.wr_req = 1'b0;
  assign readout_bus.wr_addr = '0;
  assign readout_bus.wr_word = '0;
  assign readout_bus.wr_cond = 1'b0;
  assign scrub_bus.rd_req = 1'b0;
  assign scrub_bus.rd_addr = '0;
  assign scrub_bus.wr_req = 1'b0;
  assign scrub_bus.wr_addr = '0;
  assign scrub_bus.wr_word = '0;
  assign scrub_bus.wr_cond = 1'b0;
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

  pcs_tte #(
      .NumChannels(NumChannels)
  ) u_tte (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .cfg        (cfg_bus),
      .ref_port   (tte_bus),
      .seg        (seg_bus),
      .err        (err_tte),
      .status_o   (status)
  );

  // reference model of the stored data
  data_t model[Words];
  sram_memory memory;

  function automatic word_t encode(data_t data, ref_addr_t addr);
    return {pcs_secded_pkg::data_check(data) ^ pcs_secded_pkg::addr_fold(addr), data};
  endfunction

  // apb-like client: one access at a time, reads checked against the model
  bit client_on = 1'b0;
  logic rd_req_q = 1'b0;
  logic wr_req_q = 1'b0;
  ref_addr_t addr_q = '0;
  word_t word_q = '0;
  data_t data_q = '0;
  data_t expected_q[$];
  ref_addr_t read_addr_q[$];
  int unsigned ops_by_state[8];
  int unsigned reads_checked = 0;
  int unsigned failures = 0;

  assign apb_bus.rd_req  = rd_req_q;
  assign apb_bus.rd_addr = addr_q;
  assign apb_bus.wr_req  = wr_req_q;
  assign apb_bus.wr_addr = addr_q;
  assign apb_bus.wr_word = word_q;
  assign apb_bus.wr_cond = 1'b0;

  always @(posedge clk) begin
    if (rd_req_q && apb_bus.rd_gnt) begin
      expected_q.push_back(model[addr_q]);
      read_addr_q.push_back(addr_q);
      rd_req_q <= 1'b0;
    end
    if (wr_req_q && apb_bus.wr_gnt) begin
      model[addr_q] = data_q;
      wr_req_q <= 1'b0;
    end
    if (apb_bus.rsp_valid) begin
      data_t expected;
      ref_addr_t read_addr;
      expected  = expected_q.pop_front();
      read_addr = read_addr_q.pop_front();
      reads_checked++;
      if (apb_bus.rsp_data !== expected || apb_bus.rsp_state != WsClean) begin
        failures++;
        $error("read of word %0d returned %h state %0d, expected %h", read_addr, apb_bus.rsp_data,
               apb_bus.rsp_state, expected);
      end
    end
    if (client_on && !rd_req_q && !wr_req_q && expected_q.size() == 0 && $urandom_range(
            3
        ) == 0) begin
      ref_addr_t addr;
      if (seg_bus.lock && $urandom_range(3) != 0) begin
        addr = {seg_bus.segment, SegmentAddrWidth'($urandom_range(SegmentWords - 1))};
      end else begin
        addr = ref_addr_t'($urandom_range(Words - 1));
      end
      addr_q <= addr;
      ops_by_state[u_tte.state_q]++;
      if ($urandom_range(1)) begin
        data_t data;
        data = {$urandom, $urandom};
        data_q   <= data;
        word_q   <= encode(data, addr);
        wr_req_q <= 1'b1;
      end else begin
        rd_req_q <= 1'b1;
      end
    end
  end

  // measurements and reports
  int unsigned tte_reports = 0;
  int unsigned report_segment[$];
  int unsigned lock_start = 0;
  int unsigned restore_start = 0;
  int unsigned segment_cycles_max = 0;
  int unsigned restore_cycles_max = 0;
  int unsigned apb_wait = 0;
  int unsigned apb_wait_max = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "FAIL tb_tte: watchdog at cycle %0d", cycle);
    end
    // reports are defined only once reset has reached the engine
    if (err_tte.valid && rst_n) begin
      tte_reports++;
      report_segment.push_back(err_tte.addr / SegmentWords);
      $display("tte report class %s addr %0d syndrome %h at cycle %0d", err_tte.err_class.name(),
               err_tte.addr, err_tte.syndrome, cycle);
    end
    if (seg_bus.lock && !$past(seg_bus.lock)) lock_start = cycle;
    if (!seg_bus.lock && $past(seg_bus.lock) && cycle - lock_start > segment_cycles_max)
      segment_cycles_max = cycle - lock_start;
    if (seg_bus.restore) restore_start = cycle;
    if (seg_bus.restore_done && cycle - restore_start > restore_cycles_max)
      restore_cycles_max = cycle - restore_start;
    apb_wait = (rd_req_q && !apb_bus.rd_gnt) ? apb_wait + 1 : 0;
    if (apb_wait > apb_wait_max) apb_wait_max = apb_wait;
  end

  task automatic wait_sweeps(int unsigned count);
    int unsigned start;
    start = status[31:16];
    while (32'(status[31:16]) < start + count) @(posedge clk);
  endtask

  task automatic stop_and_drain();
    tte_enable = 1'b0;
    while (seg_bus.lock) @(posedge clk);
    client_on = 1'b0;
    while (rd_req_q || wr_req_q || expected_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  function automatic int unsigned compare_store();
    int unsigned mismatches = 0;
    for (int unsigned addr = 0; addr < Words; addr++) begin
      word_t stored;
      stored = word_t'(memory.peek(addr));
      if (stored !== encode(model[addr], ref_addr_t'(addr))) begin
        mismatches++;
        if (mismatches < 10)
          $error(
              "word %0d holds %h, model %h", addr, stored, encode(model[addr], ref_addr_t'(addr))
          );
      end
    end
    return mismatches;
  endfunction

  initial begin
    int unsigned mismatches;
    sram_fault_t fault;
    int unsigned stuck_addr[2];
    word_t stuck_word;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    // the last clear write lands after the open
    repeat (4) @(posedge clk);
    memory = sram_lookup(MemIdRef);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      model[addr] = {$urandom, $urandom};
      memory.poke(addr, sram_word_t'(encode(model[addr], ref_addr_t'(addr))));
    end

    // clean store with traffic: no report, exact store afterwards
    client_on  = 1'b1;
    tte_enable = 1'b1;
    wait_sweeps(1);
    stop_and_drain();
    mismatches = compare_store();
    $display(
        "clean sweep: %0d client reads checked, client ops before copy end %0d, in prediction %0d, in test %0d, in restore %0d",
        reads_checked, ops_by_state[1], ops_by_state[2], ops_by_state[3], ops_by_state[5]);
    $display("segment time at most %0d cycles, restore %0d cycles, longest client read wait %0d",
             segment_cycles_max, restore_cycles_max, apb_wait_max);
    if (mismatches != 0 || failures != 0 || tte_reports != 0) begin
      $fatal(1,
             "FAIL tb_tte: clean sweep with %0d store mismatches, %0d read failures, %0d reports",
             mismatches, failures, tte_reports);
    end
    if (ops_by_state[1] == 0 || ops_by_state[3] == 0 || ops_by_state[5] == 0) begin
      $fatal(1, "FAIL tb_tte: traffic missed a phase of the segment");
    end

    // stuck-at faults: one against the stored bit (ecc), one equal to it (signature)
    stuck_addr[0] = 3 * SegmentWords + 17;
    stuck_addr[1] = 9 * SegmentWords + 40;
    for (int unsigned index = 0; index < 2; index++) begin
      stuck_word = word_t'(memory.peek(stuck_addr[index]));
      fault.kind = FaultStuckAt;
      fault.addr = stuck_addr[index];
      fault.bit_index = 5 + 20 * index;
      fault.partner_addr = 0;
      fault.partner_bit = 0;
      fault.trigger = 1'b0;
      fault.value = (index == 0) ? !stuck_word[fault.bit_index] : stuck_word[fault.bit_index];
      fault.cycles = 0;
      memory.faults.push_back(fault);
      $display("fault %s", sram_describe(fault));
    end
    tte_reports = 0;
    report_segment.delete();
    tte_enable = 1'b1;
    wait_sweeps(1);
    stop_and_drain();
    foreach (stuck_addr[index]) begin
      if (!(stuck_addr[index] / SegmentWords inside {report_segment})) begin
        $fatal(1, "FAIL tb_tte: stuck-at fault at word %0d not reported", stuck_addr[index]);
      end
    end
    foreach (report_segment[index]) begin
      if (report_segment[index] != stuck_addr[0] / SegmentWords &&
          report_segment[index] != stuck_addr[1] / SegmentWords) begin
        $fatal(1, "FAIL tb_tte: report for fault-free segment %0d", report_segment[index]);
      end
    end
    $display("PASS tb_tte");
    $finish;
  end
endmodule
