// faults in a wrapper's array: found by the march and by the transparent test, logged, and the
// alarm at fault_o within 16 cycles; faults that only the check bit finds (WR-1)

function automatic pcs_sram_fault_pkg::sram_fault_t wrap_fault_record(
    pcs_sram_fault_pkg::sram_fault_kind_e kind, int addr, int bit_index, int partner_addr,
    int partner_bit, bit trigger, bit value, longint cycles);
  pcs_sram_fault_pkg::sram_fault_t fault;
  fault = pcs_sram_fault_pkg::sram_fault(kind, addr, bit_index);
  fault.partner_addr = partner_addr;
  fault.partner_bit = partner_bit;
  fault.trigger = trigger;
  fault.value = value;
  fault.cycles = cycles;
  return fault;
endfunction

// one march test of one wrapper with a fault; the model's fail list against the log, the alarm
// from the first failing compare seen on the bus
task automatic wrap_march_fault(input int wrapper, input pcs_sram_fault_pkg::sram_fault_t fault,
                                input string what);
  longint tests_before = pcs_wrap_value(wrapper, WrapTests);
  longint lost_before = wrap_user_stat(wrapper, UserLost);
  // no user reads of the faulty array, whose read check would raise the alarm first
  wrap_traffic(wrapper, 0, 0);
  wait_cycles(10);
  wrap_clear_alarms();
  wrap_fault(wrapper, fault);
  wrap_bus.arm_compare(wrapper);
  wrap_mode(wrapper, WrapModeMarch);
  wrap_commit();
  wrap_wait_done(wrapper, int'(tests_before) + 1, 200_000);
  wrap_all_off();
  wrap_wait_idle();
  if (pcs_wrap_value(wrapper, WrapFailed) == 0 || pcs_wrap_outcome(wrapper, WrapOutPass) != 0) begin
    tb_error($sformatf("%s: the model does not fail the test", what));
  end
  $display(
      "%s: model fails %0d words, first %0d; first failing answer in %0d, request fell in %0d",
      what, pcs_wrap_outcome(wrapper, WrapOutFailTotal), pcs_wrap_outcome(wrapper, WrapOutFirstFail
      ), wrap_bus.first_mismatch[wrapper], wrap_bus.last_own_fall[wrapper]);
  wrap_alarm(wrap_bus.first_mismatch[wrapper], what);
  if (wrap_user_stat(wrapper, UserLost) <= lost_before) begin
    tb_error($sformatf("%s: contents-lost not set after the test", what));
  end
  wrap_check_logger(what);
  wrap_clear_faults(wrapper);
  wrap_traffic(wrapper, 30, 30);
endtask

task automatic test_wrap_faults();
  longint segments_before;
  longint lost_before;
  int grants_before;
  int keeps_before;
  wrap_begin();
  wrap_short_march(0, 7'h41);

  // stuck-at in a data bit and in the check bit, coupling one row away, a decoder fault
  wrap_march_fault(1, wrap_fault_record(pcs_sram_fault_pkg::FaultStuckAt, 5, 3, 5, 3, 0, 1, 0),
                   "wrapper 1 stuck-at 1, word 5 bit 3");
  wrap_march_fault(1, wrap_fault_record(pcs_sram_fault_pkg::FaultStuckAt, 77, 32, 77, 32, 0, 0, 0),
                   "wrapper 1 check bit stuck-at 0, word 77");
  wrap_march_fault(0, wrap_fault_record(
                   pcs_sram_fault_pkg::FaultCouplingInversion, 40, 9, 72, 9, 1, 0, 0),
                   "wrapper 0 inversion coupling 40 to 72, bit 9");
  wrap_march_fault(0, wrap_fault_record(
                   pcs_sram_fault_pkg::FaultCouplingIdempotent, 300, 17, 301, 17, 0, 1, 0),
                   "wrapper 0 idempotent coupling 300 to 301, bit 17");
  wrap_march_fault(2, wrap_fault_record(
                   pcs_sram_fault_pkg::FaultAddrOtherCell, 200, 0, 216, 0, 0, 0, 0),
                   "wrapper 2 decoder fault 200 to 216");

  // two failing words in one row of wrapper 1 and a third in another row: three reports
  wrap_fault(1, wrap_fault_record(pcs_sram_fault_pkg::FaultStuckAt, 9, 0, 9, 0, 0, 1, 0));
  wrap_fault(1, wrap_fault_record(pcs_sram_fault_pkg::FaultStuckAt, 40, 30, 40, 30, 0, 1, 0));
  wrap_march_fault(1, wrap_fault_record(pcs_sram_fault_pkg::FaultStuckAt, 5, 3, 5, 3, 0, 1, 0),
                   "wrapper 1 stuck-at 1 in words 5 and 9 of row 0 and word 40 of row 2");

  // WR-3: a transition fault against the user's value in a transparent segment
  wrap_short_tte();
  wrap_traffic(0, 0, 0);
  wrap_fill_all(4'b0001);
  wrap_write_word(0, 130, 64'h4);
  wrap_wait_directed(0);
  wrap_clear_alarms();
  wrap_fault(0, wrap_fault_record(pcs_sram_fault_pkg::FaultTransition, 130, 2, 130, 2, 0, 0, 0));
  segments_before = pcs_wrap_value(0, WrapSegments);
  lost_before = wrap_user_stat(0, UserLost);
  grants_before = wrap_bus.grant_last_answer[0].size();
  keeps_before = wrap_bus.release_keep[0].size();
  wrap_mode(0, WrapModeTransparent);
  wrap_commit();
  wrap_wait_done(0, int'(segments_before) + 3, 100_000);
  wrap_all_off();
  wrap_wait_idle();
  if (pcs_wrap_value(0, WrapFailed) == 0) begin
    tb_error("transition fault: the model passes segment 2");
  end
  if (wrap_bus.release_keep[0].size() <= keeps_before + 2) begin
    tb_error("transition fault: the release of segment 2 was not seen on the bus");
  end else if (wrap_bus.release_keep[0][keeps_before+2]) begin
    tb_error("transition fault: the release of the failing segment kept the contents");
  end
  if (wrap_user_stat(0, UserLost) <= lost_before) begin
    tb_error("transition fault: contents-lost not set after the failing segment (WR-3)");
  end
  // the signature compare follows the last test read of the segment
  if (wrap_bus.grant_last_answer[0].size() > grants_before + 2) begin
    wrap_alarm(wrap_bus.grant_last_answer[0][grants_before+2],
               "wrapper 0 transition fault, signature");
  end else begin
    tb_error("transition fault: the grant of segment 2 was not seen on the bus");
  end
  wrap_clear_faults(0);
  wrap_traffic(0, 30, 30);
  wrap_end("wrap_faults");
endtask

// WR-1: faults that a transparent segment cannot see by itself, found by the check bit
task automatic test_wrap_check_bit();
  logic [63:0] data;
  bit error;
  longint falls;
  longint segments_before;
  wrap_begin();
  wrap_short_tte();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_traffic(wrapper, 0, 0);
  end

  // coupling from word 100 (segment 1) onto word 132 (segment 2), one row above
  wrap_fill_all(4'b0001);
  wrap_write_word(0, 100, 64'h0);
  wrap_write_word(0, 132, 64'h0);
  wrap_wait_directed(0);
  wrap_fault(0, wrap_fault_record(
             pcs_sram_fault_pkg::FaultCouplingInversion, 100, 5, 132, 5, 1, 0, 0));
  wrap_grant_delay(0, 400, 400);
  wrap_clear_alarms();
  falls = wrap_bus.own_falls[0];
  segments_before = pcs_wrap_value(0, WrapSegments);
  wrap_mode(0, WrapModeTransparent);
  wrap_commit();
  // after segment 1, the user reads the victim before it acknowledges segment 2
  while (pcs_wrap_value(
      0, WrapSegments
  ) < segments_before + 2 && cycle < release_cycle + 200_000) begin
    @(posedge clk);
  end
  wrap_read_word(0, 132);
  wrap_wait_directed(0);
  void'(wrap_read_result(0, data, error));
  if (!error) begin
    tb_error($sformatf("wrapper 0: victim word 132 reads 0x%0x without a read error", data));
  end
  wrap_alarm(wrap_bus.last_err[0], "wrapper 0 read check of the coupling victim");
  wrap_clear_alarms();
  wrap_bus.arm_compare(0);
  wrap_wait_done(0, int'(segments_before) + 3, 50_000);
  wrap_all_off();
  wrap_wait_idle();
  if (pcs_wrap_value(0, WrapFailed) == 0) begin
    tb_error("wrapper 0: the model fails no segment for the coupling victim");
  end
  wrap_alarm(wrap_bus.first_check_fail[0], "wrapper 0 copy read of the coupling victim");
  wrap_clear_faults(0);
  wrap_grant_delay(0, 1, 30);

  // a one-bit decoder fault in wrapper 2: a write to 200 lands in 216 with 200's check bit
  wrap_clear_alarms();
  wrap_fault(2, wrap_fault_record(pcs_sram_fault_pkg::FaultAddrOtherCell, 200, 0, 216, 0, 0, 0, 0));
  wrap_write_word(2, 200, 64'h1234);
  wrap_read_word(2, 216);
  wrap_read_word(2, 200);
  wrap_wait_directed(2);
  void'(wrap_read_result(2, data, error));
  if (!error) begin
    tb_error($sformatf(
             "wrapper 2: word 216 reads 0x%0x without a read error through the decoder fault", data
             ));
  end
  void'(wrap_read_result(2, data, error));
  if (error || data != 64'h1234) begin
    tb_error($sformatf(
             "wrapper 2: word 200 reads 0x%0x error %0b, 0x1234 without error expected", data, error
             ));
  end
  wrap_alarm(wrap_bus.last_err[2], "wrapper 2 read check through a decoder fault");
  wrap_clear_faults(2);

  // a retention fault in wrapper 1: the cell loses its one after 3,000 idle cycles
  wrap_clear_alarms();
  wrap_write_word(1, 7, 64'h0010_0000);
  wrap_wait_directed(1);
  wrap_fault(1, wrap_fault_record(pcs_sram_fault_pkg::FaultRetention, 7, 20, 7, 20, 0, 1, 3000));
  wrap_read_word(1, 7);
  wait_cycles(4000);
  wrap_read_word(1, 7);
  wrap_wait_directed(1);
  void'(wrap_read_result(1, data, error));
  if (error || data != 64'h0010_0000) begin
    tb_error($sformatf("wrapper 1: word 7 reads 0x%0x error %0b before it decays", data, error));
  end
  void'(wrap_read_result(1, data, error));
  if (!error) begin
    tb_error($sformatf("wrapper 1: decayed word 7 reads 0x%0x without a read error", data));
  end
  wrap_alarm(wrap_bus.last_err[1], "wrapper 1 read check of a decayed word");
  wrap_clear_faults(1);

  // the read check failures are counted per wrapper and in class 13
  for (int wrapper = 0; wrapper < 3; wrapper++) begin
    if (pcs_wrap_value(wrapper, WrapReadErrors) == 0) begin
      tb_error($sformatf("wrapper %0d: the model saw no read check failure", wrapper));
    end
  end
  wrap_end("wrap_check_bit");
endtask
