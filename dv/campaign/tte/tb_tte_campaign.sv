module tb_tte_campaign;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  import "DPI-C" function longint unsigned tte_campaign_encode(
    input longint unsigned data,
    input int unsigned addr
  );
  import "DPI-C" function int tte_campaign_decode(
    input longint unsigned word,
    input int unsigned addr,
    output longint unsigned data
  );
  import "DPI-C" function longint unsigned tte_campaign_pattern(
    input int unsigned background,
    input int inverse
  );
  import "DPI-C" function int unsigned tte_campaign_default_element(input int unsigned index);
  import "DPI-C" function int unsigned tte_campaign_default_ctrl();
  import "DPI-C" function int unsigned tte_campaign_ctrl_field(
    input int unsigned value,
    input int background_mask
  );

  localparam int unsigned NumChannels = 16;
  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned Segments = Words / SegmentWords;
  localparam int unsigned InitLimit = 2 * Words;
  localparam int unsigned SweepLimit = 30_000_000;
  localparam int unsigned DrainLimit = 20_000;
  localparam longint unsigned FillSeed = 64'h0074_7465_6361_6d70;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  logic [31:0] status;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle++;

  pcs_cfg_if #(.NumChannels(NumChannels)) cfg_bus ();
  pcs_ref_if readout_bus ();
  pcs_ref_if apb_bus ();
  pcs_ref_if scrub_bus ();
  pcs_ref_if tte_bus ();
  pcs_inject_if inject_bus ();
  pcs_err_if err_store ();
  pcs_err_if err_tte ();
  pcs_seg_if seg_bus ();

  // configuration: transparent test with the default program
  logic tte_enable = 1'b0;

  assign cfg_bus.rotation_enable = 1'b0;
  assign cfg_bus.scrub_enable = 1'b0;
  assign cfg_bus.march_program = '0;
  assign cfg_bus.march_last = '0;
  assign cfg_bus.march_backgrounds = '0;
  assign cfg_bus.scrub_interval = '0;
  assign cfg_bus.tte_enable = tte_enable;

  // the program of the register reset values
  element_t elements[MaxElements];
  logic [ElementIndexWidth-1:0] elements_last;
  logic [NumBackgrounds-1:0] elements_backgrounds;

  initial begin
    for (int unsigned e = 0; e < MaxElements; e++) elements[e] = tte_campaign_default_element(e);
    elements_last = ElementIndexWidth'(tte_campaign_ctrl_field(tte_campaign_default_ctrl(), 0));
    elements_backgrounds = NumBackgrounds'(tte_campaign_ctrl_field(tte_campaign_default_ctrl(), 1));
  end

  assign cfg_bus.tte_last = elements_last;
  assign cfg_bus.tte_backgrounds = elements_backgrounds;
  for (genvar e = 0; e < MaxElements; e++) begin : g_program
    assign cfg_bus.tte_program[e] = elements[e];
  end

  // the data of a test state: the content XOR a transparent pattern of the program, from the
  // specification's table through the reference code
  function automatic bit test_data_of(data_t data, data_t content);
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      if (!elements_backgrounds[index]) continue;
      for (int inverse = 0; inverse < 2; inverse++) begin
        data_t pattern = data_t'(tte_campaign_pattern(index, inverse));
        if ((index != 0 || inverse != 0) && near(data, content ^ pattern, 2)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // what a two-cell decoder fault reads while one of its cells holds a test state: the AND or OR
  // of that state with the other cell, as stored or decoded at the faulty address
  function automatic bit combined_test_data_of(data_t data, int unsigned addr);
    word_state_e state;
    if (fault.kind != FaultAddrMultiCell) return 1'b0;
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      if (!elements_backgrounds[index]) continue;
      for (int inverse = 0; inverse < 2; inverse++) begin
        word_t pattern = word_t'(tte_campaign_pattern(index, inverse));
        if (index == 0 && inverse == 0) continue;
        for (int side = 0; side < 2; side++) begin
          word_t first = original[fault.addr] ^ (side == 0 ? pattern : '0);
          word_t second = original[fault.partner_addr] ^ (side == 1 ? pattern : '0);
          word_t combined = fault.value ? first | second : first & second;
          if (near(
                  data, combined[DataWidth-1:0], 1
              ) || near(
                  data, decode(combined, addr, state), 1
              )) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // idle clients
  assign apb_bus.rd_req = 1'b0;
  assign apb_bus.rd_addr = '0;
  assign apb_bus.wr_req = 1'b0;
  assign apb_bus.wr_addr = '0;
  assign apb_bus.wr_word = '0;
  assign apb_bus.wr_cond = 1'b0;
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

  // fault under test and the words it touches
  sram_memory memory;
  sram_fault_t fault;
  int unsigned fault_index;
  string fault_class;
  bit decoder_fault;
  int unsigned touched[$];
  data_t candidates[$];
  word_t allowed_words[$];
  int unsigned victim_addr;
  int unsigned victim_bit;

  data_t model[Words];
  word_t original[Words];
  int unsigned failures = 0;

  function automatic bit is_touched(int unsigned addr);
    foreach (touched[index]) begin
      if (touched[index] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit segment_touched(int unsigned segment);
    foreach (touched[index]) begin
      if (touched[index] / SegmentWords == segment) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void harness_failure(string reason);
    failures++;
    if (failures <= 20) begin
      $display("FAIL fault %0d (%s): %s", fault_index, fault_class, reason);
    end
  endfunction

  function automatic word_t encode(data_t data, int unsigned addr);
    return word_t'(tte_campaign_encode(64'(data), addr));
  endfunction

  function automatic data_t decode(word_t word, int unsigned addr, output word_state_e state);
    longint unsigned data;
    state = word_state_e'(tte_campaign_decode(64'(word), addr, data));
    return data_t'(data);
  endfunction

  function automatic bit near(data_t first, data_t second, int unsigned bits);
    return $countones(first ^ second) <= bits;
  endfunction

  // bench randomness, identical on every simulator
  longint unsigned random_state = 64'h1;

  function automatic longint unsigned next_random();
    return sram_random_next(random_state);
  endfunction

  // reader: readout-like client, every response checked against the written data
  bit reader_on = 1'b0;
  logic rd_req_q = 1'b0;
  ref_addr_t rd_addr_q = '0;
  ref_addr_t pending_addr[$];
  int pending_locked[$];
  int unsigned reads_checked = 0;
  int unsigned reads_flagged = 0;
  int unsigned reads_test_data_flagged = 0;
  int unsigned reads_test_data = 0;
  int unsigned reads_combined = 0;
  int unsigned flagged_at[int unsigned];

  assign readout_bus.rd_req  = rd_req_q;
  assign readout_bus.rd_addr = rd_addr_q;
  assign readout_bus.wr_req  = 1'b0;
  assign readout_bus.wr_addr = '0;
  assign readout_bus.wr_word = '0;
  assign readout_bus.wr_cond = 1'b0;

  function automatic void check_read(int unsigned addr, int locked, data_t data,
                                     word_state_e state);
    bit test_data;
    bit combined;
    string note;
    reads_checked++;
    if (state != WsClean) begin
      reads_flagged++;
      flagged_at[addr]++;
    end

    note = near(data, ~model[addr], 2) ? "inverted" : "wrong";
    if (!is_touched(addr)) begin
      if (data !== model[addr] || state != WsClean) begin
        harness_failure(
            $sformatf(
            "reader got %s data %h state %s at untouched word %0d", note, data, state.name(), addr
            ));
      end
      return;
    end

    if (!decoder_fault) begin
      if (data !== model[addr]) begin
        harness_failure(
            $sformatf(
            "reader got %s data %h state %s at faulty word %0d", note, data, state.name(), addr));
      end
      return;
    end

    foreach (candidates[index]) begin
      if (near(data, candidates[index], 1)) return;
    end
    test_data = 1'b0;
    foreach (candidates[index]) begin
      if (test_data_of(data, candidates[index])) test_data = 1'b1;
    end
    combined = combined_test_data_of(data, addr);
    // a test state reached through the fault must be flagged, at any address
    if ((test_data || combined) && state inside {WsUncorrectable, WsPoisoned}) begin
      reads_test_data_flagged++;
      if (reads_test_data_flagged <= 2) begin
        $display("fault %0d: reader got test data %h flagged %s at word %0d%s", fault_index, data,
                 state.name(), addr, locked >= 0 ? $sformatf(" while segment %0d was under test",
                                                             locked) : "");
      end
    end else if (test_data) begin
      reads_test_data++;
      harness_failure($sformatf(
                      "reader got test data %h state %s at word %0d%s, written %h",
                      data,
                      state.name(),
                      addr,
                      locked >= 0 && locked != int'(addr / SegmentWords) ? $sformatf(
                          " while segment %0d was under test", locked
                      ) : "",
                      model[addr]
                      ));
    end else if (combined) begin
      // two cells read at once give a word that the code need not flag, test state or not, so
      // such reads are counted and listed as the specification's limit
      reads_combined++;
      if (reads_combined <= 2) begin
        $display(
            "fault %0d: reader got %h state %s at word %0d%s, the fault's combination with a test state",
            fault_index, data, state.name(), addr, locked >= 0 ? $sformatf
            (" while segment %0d was under test", locked) : "");
      end
    end else if (!(state inside {WsUncorrectable, WsPoisoned})) begin
      harness_failure($sformatf(
                      "reader got %h state %s at word %0d, no explanation", data, state.name(), addr
                      ));
    end
  endfunction

  always @(posedge clk) begin
    if (rd_req_q && readout_bus.rd_gnt) begin
      pending_addr.push_back(rd_addr_q);
      pending_locked.push_back(seg_bus.lock ? int'(seg_bus.segment) : -1);
      rd_req_q <= 1'b0;
    end
    if (readout_bus.rsp_valid && rst_n) begin
      if (pending_addr.size() == 0) begin
        harness_failure("read response without a read");
      end else begin
        check_read(pending_addr.pop_front(), pending_locked.pop_front(), readout_bus.rsp_data,
                   readout_bus.rsp_state);
      end
    end
    if (reader_on && (!rd_req_q || readout_bus.rd_gnt) && next_random() % 8 == 0) begin
      longint unsigned choice;
      ref_addr_t addr;
      choice = next_random();
      if (choice % 4 < 2 && seg_bus.lock) begin
        addr = {seg_bus.segment, SegmentAddrWidth'(choice >> 8)};
      end else if (choice % 4 == 2) begin
        addr = ref_addr_t'(touched[(choice>>8)%touched.size()]);
      end else begin
        addr = ref_addr_t'(choice >> 8);
      end
      rd_addr_q <= addr;
      rd_req_q  <= 1'b1;
    end
  end

  // segments locked during the sweep, in order
  bit counting = 1'b0;
  logic lock_q = 1'b0;
  int unsigned segments_locked;
  bit segment_order_ok;

  always @(posedge clk) begin
    lock_q <= seg_bus.lock;
    if (counting && seg_bus.lock && !lock_q) begin
      if (int'(seg_bus.segment) != segments_locked % Segments) segment_order_ok = 1'b0;
      segments_locked++;
    end
  end

  // error reports
  int unsigned signature_reports;
  int unsigned tte_ecc_reports;
  int unsigned store_ecc_reports;
  int unsigned store_ecc_at[int unsigned];

  always @(posedge clk) begin
    if (rst_n && err_tte.valid) begin
      if (!segment_touched(err_tte.addr / SegmentWords)) begin
        harness_failure($sformatf(
                        "engine report %s at word %0d, outside the fault's segments",
                        err_tte.err_class.name(),
                        err_tte.addr
                        ));
      end
      if (counting) begin
        if (err_tte.err_class == ErrSignature) signature_reports++;
        else if (err_tte.err_class inside {ErrRefCe, ErrRefUe}) tte_ecc_reports++;
        else harness_failure($sformatf("engine report of class %s", err_tte.err_class.name()));
      end
    end
    if (rst_n && err_store.valid) begin
      if (!(err_store.err_class inside {ErrRefCe, ErrRefUe}) || !is_touched(err_store.addr)) begin
        harness_failure($sformatf(
                        "store report %s at word %0d, not a faulty word",
                        err_store.err_class.name(),
                        err_store.addr
                        ));
      end
      if (counting) begin
        store_ecc_reports++;
        store_ecc_at[err_store.addr]++;
      end
    end
  end

  // per-fault steps

  task automatic reset_and_init();
    int unsigned waited;
    tte_enable = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    memory.faults.delete();
    rst_n  = 1'b1;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > InitLimit) begin
        harness_failure("store initialization did not finish");
        return;
      end
    end
    // the last clear write lands after init_done
    repeat (4) @(posedge clk);
  endtask

  task automatic fill_store(int unsigned index);
    random_state = FillSeed ^ (64'(index + 1) * 64'h9e37_79b9_7f4a_7c15);
    for (int unsigned addr = 0; addr < Words; addr++) begin
      model[addr] = data_t'(next_random());
      original[addr] = encode(model[addr], addr);
      memory.poke(addr, sram_word_t'(original[addr]));
    end
  endtask

  function automatic void prepare_expectations();
    word_t combined;
    word_state_e state;
    touched.delete();
    candidates.delete();
    allowed_words.delete();
    decoder_fault = fault.kind inside {FaultAddrNoCell, FaultAddrOtherCell, FaultAddrMultiCell};
    touched.push_back(fault.addr);
    if (fault.partner_addr != fault.addr) touched.push_back(fault.partner_addr);
    victim_addr = fault.addr;
    victim_bit  = fault.bit_index;
    if (fault.kind inside {FaultCouplingInversion, FaultCouplingIdempotent, FaultCouplingState}) begin
      victim_addr = fault.partner_addr;
      victim_bit  = fault.partner_bit;
    end
    if (decoder_fault) begin
      combined = fault.value ? original[fault.addr] | original[fault.partner_addr] :
          original[fault.addr] & original[fault.partner_addr];
      candidates.push_back(model[fault.addr]);
      candidates.push_back(model[fault.partner_addr]);
      candidates.push_back(combined[DataWidth-1:0]);
      candidates.push_back(decode(combined, fault.addr, state));
      candidates.push_back(decode(combined, fault.partner_addr, state));
      candidates.push_back(fault.value ? '1 : '0);
      allowed_words.push_back(original[fault.addr]);
      allowed_words.push_back(original[fault.partner_addr]);
      if (fault.kind == FaultAddrMultiCell) begin
        allowed_words.push_back(combined);
        allowed_words.push_back(encode(decode(combined, fault.addr, state), fault.addr));
        allowed_words.push_back(encode(
                                decode(combined, fault.partner_addr, state), fault.partner_addr));
      end
    end
  endfunction

  // words the fault does not touch must be bit-identical; the victim word may
  // differ in the victim cell alone; a decoder fault's two words may hold
  // either word or the value that the fault makes of both
  function automatic int unsigned check_store();
    int unsigned changed = 0;
    for (int unsigned addr = 0; addr < Words; addr++) begin
      word_t stored;
      word_state_e state;
      data_t data;
      bit allowed;
      stored = word_t'(memory.peek(addr));
      if (stored === original[addr]) continue;
      changed++;
      data = decode(stored, addr, state);
      if (!is_touched(addr)) begin
        harness_failure($sformatf("word %0d holds %h, written %h", addr, stored, original[addr]));
      end else if (!decoder_fault) begin
        if (addr != victim_addr || (stored ^ original[addr]) != word_t'(1) << victim_bit ||
            data !== model[addr]) begin
          harness_failure($sformatf(
                          "faulty word %0d holds %h (data %h state %s), written %h",
                          addr,
                          stored,
                          data,
                          state.name(),
                          original[addr]
                          ));
        end
      end else begin
        allowed = 1'b0;
        foreach (allowed_words[index]) begin
          if (stored === allowed_words[index]) allowed = 1'b1;
        end
        if (!allowed) begin
          harness_failure($sformatf(
                          "decoder word %0d holds %h, written %h", addr, stored, original[addr]));
        end
      end
    end
    return changed;
  endfunction

  task automatic run_fault(int unsigned index);
    int unsigned waited;
    int unsigned start_failures;
    int unsigned engine_ecc;
    longint unsigned sweep_start;
    longint unsigned sweep_cycles;
    int unsigned changed;
    bit detected;
    bit timed_out;

    start_failures = failures;
    reset_and_init();
    fill_store(index);
    prepare_expectations();
    if (!sram_valid_fault(MemIdRef, fault)) begin
      harness_failure($sformatf("fault breaks the partner rules: %s", sram_describe(fault)));
      return;
    end
    void'(sram_add_fault(MemIdRef, fault));

    signature_reports = 0;
    tte_ecc_reports   = 0;
    store_ecc_reports = 0;
    store_ecc_at.delete();
    flagged_at.delete();
    reads_checked = 0;
    reads_flagged = 0;
    reads_test_data_flagged = 0;
    reads_test_data = 0;
    reads_combined = 0;
    segments_locked = 0;
    segment_order_ok = 1'b1;
    random_state = FillSeed ^ 64'(index + 7);

    // one sweep of all segments
    counting = 1'b1;
    reader_on = 1'b1;
    tte_enable = 1'b1;
    sweep_start = cycle;
    waited = 0;
    timed_out = 1'b0;
    while (status[31:16] == 0) begin
      @(posedge clk);
      waited++;
      if (waited > SweepLimit) begin
        timed_out = 1'b1;
        break;
      end
    end
    sweep_cycles = cycle - sweep_start;
    counting = 1'b0;
    tte_enable = 1'b0;
    if (timed_out) harness_failure($sformatf("no sweep within %0d cycles", waited - 1));
    if (!segment_order_ok || segments_locked < Segments || segments_locked > Segments + 1) begin
      harness_failure(
          $sformatf(
          "sweep locked %0d segments%s", segments_locked, segment_order_ok ? "" : " out of order"));
    end

    // drain the engine and the reader
    waited = 0;
    while (seg_bus.lock || rd_req_q || pending_addr.size() != 0) begin
      reader_on = 1'b0;
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        harness_failure("engine or reader did not drain");
        break;
      end
    end
    reader_on = 1'b0;
    repeat (10) @(posedge clk);

    changed = check_store();

    // store reports beyond the reader's flagged reads come from the engine
    engine_ecc = 0;
    foreach (store_ecc_at[addr]) begin
      int unsigned reader_count;
      reader_count = flagged_at.exists(addr) ? flagged_at[addr] : 0;
      if (store_ecc_at[addr] > reader_count) engine_ecc += store_ecc_at[addr] - reader_count;
    end
    detected = signature_reports != 0 || tte_ecc_reports != 0 || engine_ecc != 0;

    $display(
        "RESULT %0d %s %s signature %0d engine_ecc %0d store_ecc %0d reads %0d flagged %0d test_data_flagged %0d test_data %0d combined %0d changed %0d cycles %0d harness %s stored %0d%0d fault %s",
        index, fault_class, detected ? "detected" : "missed", signature_reports,
        tte_ecc_reports + engine_ecc, store_ecc_reports, reads_checked, reads_flagged,
        reads_test_data_flagged, reads_test_data, reads_combined, changed, sweep_cycles,
        failures == start_failures ? "ok" : "failed", original[fault.addr][fault.bit_index],
        original[victim_addr][victim_bit], sram_describe(fault));
  endtask

  initial begin
    string path;
    int file;
    int unsigned first;
    int unsigned count;
    int unsigned step;
    int unsigned done;
    int unsigned index;
    string class_name;
    int unsigned kind;
    string kind_name;
    int unsigned fields[7];
    longint unsigned retention;
    int code;

    if (!$value$plusargs("faults=%s", path)) $fatal(1, "FAIL: no +faults= list");
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("count=%d", count)) count = 1;
    if (!$value$plusargs("step=%d", step) || step == 0) step = 1;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL: cannot open %s", path);

    repeat (2) @(posedge clk);
    memory = sram_lookup(MemIdRef);
    if (memory.words != Words) $fatal(1, "FAIL: store of %0d words", memory.words);

    done = 0;
    while (done < count) begin
      code = $fscanf(
          file,
          "%d %s %d %s %d %d %d %d %d %d %d\n",
          index,
          class_name,
          kind,
          kind_name,
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          retention
      );
      if (code != 11) break;
      if (index < first || (index - first) % step != 0) continue;
      fault_index = index;
      fault_class = class_name;
      fault.kind  = sram_fault_kind_e'(kind);
      if (fault.kind.name() != kind_name) $fatal(1, "FAIL: fault %0d kind %s", index, kind_name);
      fault.addr = fields[0];
      fault.bit_index = fields[1];
      fault.partner_addr = fields[2];
      fault.partner_bit = fields[3];
      fault.trigger = fields[4][0];
      fault.value = fields[5][0];
      fault.cycles = retention;
      run_fault(index);
      done++;
    end
    $fclose(file);
    if (done != count) $fatal(1, "FAIL: ran %0d of %0d faults from %0d", done, count, first);
    $display("DONE %0d faults from %0d step %0d, %0d harness failures", done, first, step,
             failures);
    if (failures != 0) $fatal(1, "FAIL: %0d harness failures", failures);
    $finish;
  end

endmodule
