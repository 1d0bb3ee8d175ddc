// writes to one watched word with the memory contents right after each
bit write_monitor_on;
int write_monitor_addr;
longint write_monitor_value[$];
longint write_monitor_at[$];

task automatic start_write_monitor(input int addr);
  write_monitor_addr = addr;
  write_monitor_value.delete();
  write_monitor_at.delete();
  write_monitor_on = 1'b1;
  fork
    begin
      int seen_entries = 0;
      while (write_monitor_on) begin
        @(negedge clk);
        while (seen_entries < trace.size()) begin
          if (trace[seen_entries].write && trace[seen_entries].addr == write_monitor_addr) begin
            write_monitor_value.push_back(ref_peek(write_monitor_addr));
            write_monitor_at.push_back(trace[seen_entries].at);
          end
          seen_entries++;
        end
      end
    end
  join_none
endtask

// reference words that no packet reads at 1,024 bins
function automatic int unread_word(int addr);
  addr = addr % RefWords;
  while (addr % 1024 < 256 + 1) begin
    addr = (addr + 1) % RefWords;
  end
  return addr;
endfunction

task automatic scrub_status(output int next, output int fixes);
  int unsigned data;
  rd(hdr("PCS_SCRUB_STATUS_OFFSET"), data);
  next  = get_field(data, "PCS_SCRUB_STATUS_NEXT");
  fixes = get_field(data, "PCS_SCRUB_STATUS_FIXES");
endtask

// commit global values at channel 0's next periodic boundary
task automatic commit_global(input int unsigned test_ctrl, input int unsigned interval);
  int unsigned pending;
  longint deadline = cycle + 20_000;
  wr(hdr("PCS_SCRUB_INTERVAL_OFFSET"), interval);
  wr(hdr("PCS_TEST_CTRL_OFFSET"), test_ctrl);
  wr(hdr("PCS_COMMIT_OFFSET"), 1);
  do begin
    wait_cycles(100);
    rd(hdr("PCS_STATUS_OFFSET"), pending);
  end while (get_field(
      pending, "PCS_STATUS_GLOBAL_PENDING", 1
  ) && cycle < deadline);
  if (get_field(pending, "PCS_STATUS_GLOBAL_PENDING", 1)) begin
    tb_error("global commit still pending after 20,000 cycles");
  end
endtask

// scrubber reads per cycle over a window
task automatic scrub_rate(input int interval, input string what);
  int first;
  int last;
  int fixes;
  longint from;
  longint span;
  int advanced;
  int expected;
  scrub_status(first, fixes);
  from = apb.last_done;
  wait_cycles(interval * 200);
  scrub_status(last, fixes);
  span = apb.last_done - from;
  advanced = (last - first + RefWords) % RefWords;
  expected = span / interval;
  $display("scrub: %s: SCRUB_STATUS.next advanced %0d words in %0d cycles, %0d expected", what,
           advanced, span, expected);
  // readout reads delay scrub reads, so a loose lower bound here and the exact spacing when idle
  if (advanced > expected + 1 || advanced < expected * 8 / 10) begin
    tb_error($sformatf(
             "%s: scrubber read %0d words in %0d cycles, one every %0d cycles expected",
             what,
             advanced,
             span,
             interval
             ));
  end
endtask

// cycles between the scrubber's reads of consecutive words that nothing else reads
task automatic scrub_spacing(input int interval, input string what);
  int next;
  int fixes;
  int low;
  int spacing[int];
  longint last_at = -1;
  int last_addr = -1;
  int pairs;
  longint total;
  scrub_status(next, fixes);
  low = unread_word(next + 8);

  // readout paused, so no other client competes for the store
  tdc.stop_slots();
  while (pcs_model_outstanding() > 0 || axis.in_packet) begin
    wait_cycles(100);
  end
  trace_start(MemRef, low, low + 40);
  scrub_wait_past(next, low + 40, 60 * interval + 20_000);
  trace_stop();
  begin_slots(cycle + 20, 5000, 1'b0, 100);
  foreach (trace[index]) begin
    if (!trace[index].write) begin
      if (trace[index].addr == last_addr + 1) begin
        spacing[int'(trace[index].at-last_at)]++;
        total += trace[index].at - last_at;
        pairs++;
      end
      last_addr = trace[index].addr;
      last_at   = trace[index].at;
    end
  end
  foreach (spacing[cycles]) begin
    $display("scrub: %s: %0d reads %0d cycles after the previous word's", what, spacing[cycles],
             cycles);
  end
  if (pairs < 20 || total > longint'(pairs) * interval + pairs / 10 || total < longint'(pairs) * interval - pairs / 10) begin
    tb_error($sformatf(
             "%s: %0d consecutive scrub reads took %0d cycles, %0d expected",
             what,
             pairs,
             total,
             pairs * interval
             ));
  end
endtask

// wait until the scrubber has passed the word (distance measured from where it stood)
task automatic scrub_wait_past(input int start, input int addr, input longint limit);
  int next;
  int fixes;
  longint deadline = cycle + limit;
  int target = (addr - start + RefWords) % RefWords;
  do begin
    wait_cycles(64);
    scrub_status(next, fixes);
  end while ((next - start + RefWords) % RefWords <= target && cycle < deadline);
  if ((next - start + RefWords) % RefWords <= target) begin
    tb_error($sformatf(
             "scrubber did not pass word %0d within %0d cycles (next %0d)", addr, limit, next));
  end
endtask

task automatic test_scrub();
  localparam int Targets = 6;
  int next;
  int fixes;
  int start;
  int popped;
  int unsigned data;
  int addr;
  int target[Targets];
  longint clean[Targets];
  longint ue_clean;
  int ue_word;
  int ue_watch;
  longint ue_read;
  longint latency;
  int expected_fixes;
  int lag;
  int offsets[int];
  int outcome[3];
  int samples;

  init_roles();
  reset_and_init();
  fill_ref_store();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeUniform, 100);
  end
  begin_slots(cycle + 20, 5000, 1'b0, 100);
  axis.always_ready();

  // an interval below the minimum acts as 16
  scrub_status(next, fixes);
  if (next != 0 || fixes != 0) begin
    tb_error($sformatf("SCRUB_STATUS next %0d fixes %0d with the scrubber off", next, fixes));
  end
  commit_global((1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT"
                )), 5);
  wait_cycles(200);
  scrub_status(next, fixes);
  if (next == 0) begin
    wait_cycles(2000);
    scrub_status(next, fixes);
  end
  if (next == 0) begin
    tb_error("scrubber never started: SCRUB_STATUS.next stays 0");
    return;
  end
  scrub_rate(hdr("PCS_SCRUB_INTERVAL_MIN"), "interval 5");
  scrub_spacing(hdr("PCS_SCRUB_INTERVAL_MIN"), "interval 5");

  // corrected words ahead of the scrubber, and one uncorrectable word
  clear_alarms();
  scrub_status(start, fixes);
  addr = unread_word(start + 80);
  for (int index = 0; index < Targets; index++) begin
    longint mask = longint'(1) << ((index * 11 + 3) % 55);
    target[index] = addr;
    clean[index]  = ref_peek(addr);
    pcs_sram_fault_pkg::sram_flip(MemRef, addr, pcs_sram_fault_pkg::sram_word_t'(mask));
    void'(pcs_model_ref_flip(addr, mask, cycle));
    pcs_model_expect_report(hdr("PCS_CLASS_REF_CE"), MemRef, addr, pcs_model_decode_syndrome(
                            clean[index] ^ mask, addr));
    pcs_model_expect_report(hdr("PCS_CLASS_SCRUB_FIX"), MemRef, addr, -1);
    addr = unread_word(addr + 9);
  end
  ue_word  = addr;
  ue_clean = ref_peek(ue_word);
  pcs_sram_fault_pkg::sram_flip(MemRef, ue_word, pcs_sram_fault_pkg::sram_word_t'(64'h0c));
  void'(pcs_model_ref_flip(ue_word, 64'h0c, cycle));
  pcs_model_expect_report(hdr("PCS_CLASS_REF_UE"), MemRef, ue_word, pcs_model_decode_syndrome(
                          ue_clean ^ 64'h0c, ue_word));
  ue_watch = watch_word(MemRef, ue_word, cycle);
  $display("scrub: scrubber at %0d, corrected words %0d..%0d, uncorrectable word %0d", start,
           target[0], target[Targets-1], ue_word);
  scrub_wait_past(start, ue_word, 40_000);
  ue_read = watch_result(ue_watch);
  wait_cycles(50);
  for (int index = 0; index < Targets; index++) begin
    longint now = ref_peek(target[index]);
    if (now != clean[index]) begin
      tb_error($sformatf(
               "word %0d holds 0x%014x after the scrubber passed, expected 0x%014x",
               target[index],
               now,
               clean[index]
               ));
    end
    void'(pcs_model_ref_poke(target[index], now, cycle));
  end
  if (ref_peek(ue_word) != (ue_clean ^ 64'h0c)) begin
    tb_error($sformatf("uncorrectable word %0d was changed by the scrubber", ue_word));
  end
  if (ue_read < 0) begin
    tb_error("the uncorrectable word was never read");
  end else begin
    measure_alarm(ue_read + 1, "uncorrectable word read by the scrubber", 16, latency);
  end
  expected_fixes = Targets;
  scrub_status(next, fixes);
  rd(err_count_reg(hdr("PCS_CLASS_SCRUB_FIX")), data);
  $display("scrub: SCRUB_STATUS next %0d write-backs %0d, ERR_COUNT scrub_fix %0d, expected %0d",
           next, fixes, data, expected_fixes);
  if (fixes != expected_fixes || data != expected_fixes) begin
    tb_error("write-backs counted wrongly");
  end
  check_class_counts(32'h40f);
  drain_fifo(popped);
  clear_alarms();
  ref_write(ue_word, 48'h5a5a_0000_a5a5);

  // DR-4: APB writes racing the write-back of one corrected word, at swept offsets
  commit_global((1 << hdr("PCS_TEST_CTRL_ROTATION_SHIFT")) | (1 << hdr("PCS_TEST_CTRL_SCRUB_SHIFT"
                )), 40);
  scrub_rate(40, "interval 40");
  scrub_spacing(40, "interval 40");
  begin
    int probe;
    longint issued;
    int unsigned rdata;
    bit slverr;
    int waits;
    scrub_status(next, fixes);
    addr = unread_word(next + 200);
    wr(hdr("PCS_REF_ADDR_OFFSET"), addr);
    wr(hdr("PCS_REF_WDATA0_OFFSET"), 32'h2222_3333);
    wr(hdr("PCS_REF_WDATA1_OFFSET"), 32'h1111);
    probe  = watch_word(MemRef, addr, cycle, 1'b1);
    issued = cycle;
    apb.transfer(1'b1, hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_WRITE_SHIFT"), 4'hf, rdata,
                 slverr, waits);
    wait_cycles(4);
    lag = int'(watch_result(probe) - issued);
    $display("scrub: a REF_CMD write reaches the memory %0d cycles after its transfer starts", lag);
  end
  for (int offset = -8; offset <= 12; offset++) begin
    int anchor;
    longint anchor_at;
    longint issue;
    longint new_data;
    longint bad;
    longint new_word;
    longint read_at;
    longint apb_at;
    int scrub_writes;
    int scrub_after;
    int unsigned rdata;
    bit slverr;
    int waits;

    scrub_status(next, fixes);
    addr = unread_word(next + 6);
    while (addr % 1024 == 257) addr = unread_word(addr + 1);
    clean[0] = ref_peek(addr);
    bad = clean[0] ^ (longint'(1) << (offset + 20));
    pcs_sram_fault_pkg::sram_poke(MemRef, addr, pcs_sram_fault_pkg::sram_word_t'(bad));
    void'(pcs_model_ref_poke(addr, bad, cycle));
    new_data = random_data48();
    new_word = pcs_model_encode(new_data, addr);
    wr(hdr("PCS_REF_ADDR_OFFSET"), addr);
    wr(hdr("PCS_REF_WDATA0_OFFSET"), new_data[31:0]);
    wr(hdr("PCS_REF_WDATA1_OFFSET"), new_data[47:32]);
    trace_start(MemRef, addr - 1, addr);
    start_write_monitor(addr);

    // the scrubber's read of the word before gives the phase
    anchor_at = -1;
    for (
        int count = 0;
        count < ((addr - next + RefWords) % RefWords + 4) * 40 + 400 && anchor_at < 0;
        count++
    ) begin
      wait_cycles(1);
      foreach (trace[index]) begin
        if (!trace[index].write && trace[index].addr == addr - 1) begin
          anchor_at = trace[index].at;
        end
      end
    end
    if (anchor_at < 0) begin
      tb_error($sformatf("scrubber never read word %0d", addr - 1));
      write_monitor_on = 1'b0;
      break;
    end
    issue = anchor_at + 40 + offset - lag;
    if (issue <= cycle) begin
      $display("scrub: offset %0d: too late to issue", offset);
    end
    wait_until(issue);
    apb.transfer(1'b1, hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_WRITE_SHIFT"), 4'hf, rdata,
                 slverr, waits);
    if (slverr) begin
      tb_error("REF_CMD write ended with pslverr");
    end
    wait_cycles(200);
    write_monitor_on = 1'b0;
    wait_cycles(2);
    trace_stop();

    // which write was whose, and the read that the scrubber made
    read_at = -1;
    foreach (trace[index]) begin
      if (!trace[index].write && trace[index].addr == addr && read_at < 0) begin
        read_at = trace[index].at;
      end
      if (trace[index].addr == addr) begin
        foreach (trace[other]) begin
          if (trace[other].addr == addr && trace[other].at == trace[index].at &&
              trace[other].write != trace[index].write) begin
            tb_error($sformatf(
                     "word %0d read and written in the same cycle %0d", addr, trace[index].at));
          end
        end
      end
    end
    apb_at = -1;
    scrub_writes = 0;
    scrub_after = 0;
    foreach (write_monitor_value[index]) begin
      if (write_monitor_value[index] == new_word && apb_at < 0) begin
        apb_at = write_monitor_at[index];
      end else if (write_monitor_value[index] == clean[0]) begin
        scrub_writes++;
        scrub_after += apb_at >= 0;
      end else begin
        tb_error($sformatf(
                 "word %0d written with 0x%014x at %0d",
                 addr,
                 write_monitor_value[index],
                 write_monitor_at[index]
                 ));
      end
    end
    if (ref_peek(addr) != new_word || apb_at < 0 || scrub_after != 0) begin
      tb_error($sformatf(
               "DR-4 offset %0d: word %0d holds 0x%014x, APB wrote 0x%014x at %0d, %0d scrub write-backs after it",
               offset,
               addr,
               ref_peek(
                   addr
               ),
               new_word,
               apb_at,
               scrub_after
               ));
      continue;
    end
    if (read_at < 0) begin
      tb_error($sformatf("scrubber skipped word %0d", addr));
      continue;
    end
    samples++;
    offsets[int'(apb_at-read_at)]++;
    if (read_at < apb_at) begin
      pcs_model_expect_report(hdr("PCS_CLASS_REF_CE"), MemRef, addr, pcs_model_decode_syndrome(
                              bad, addr));
    end
    if (scrub_writes > 0) begin
      pcs_model_expect_report(hdr("PCS_CLASS_SCRUB_FIX"), MemRef, addr, -1);
      expected_fixes++;
    end
    outcome[read_at>apb_at?0 : (scrub_writes>0?2 : 1)]++;
    $display("scrub: offset %0d: scrub read at %0d, APB write at %0d (%0d), %0d write-backs",
             offset, read_at, apb_at, apb_at - read_at, scrub_writes);
    if (samples % 8 == 0) begin
      wait_cycles(20);
      drain_fifo(popped);
    end
  end
  foreach (offsets[offset]) begin
    $display("dr4 scrub race: APB write %0d cycles after the scrubber's read: %0d samples", offset,
             offsets[offset]);
  end
  $display(
      "scrub: %0d samples: APB write before the read %0d, write-back dropped %0d, write-back then APB %0d",
      samples, outcome[0], outcome[1], outcome[2]);
  if (outcome[0] == 0 || outcome[1] < 2 || outcome[2] == 0) begin
    tb_error(
        "the race samples did not cover a write before the read, dropped write-backs and a write-back before the write");
  end
  wait_cycles(20);
  scrub_status(next, fixes);
  rd(err_count_reg(hdr("PCS_CLASS_SCRUB_FIX")), data);
  $display("scrub: SCRUB_STATUS write-backs %0d, ERR_COUNT scrub_fix %0d, expected %0d", fixes,
           data, expected_fixes);
  if (fixes != expected_fixes || data != expected_fixes) begin
    tb_error("write-backs counted wrongly after the races");
  end

  flush();
  check_counters();
  check_class_counts(32'h50f);
  drain_fifo(popped);
endtask
