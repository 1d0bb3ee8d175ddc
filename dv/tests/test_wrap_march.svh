// march mode on every wrapper geometry, fast row and fast column, pauses skipped and kept

// every word of a wrapper after a march reads zero without a read error
task automatic wrap_check_cleared(input int wrapper);
  int wrong;
  for (int addr = 0; addr < WrapWordsOf[wrapper]; addr++) begin
    wrap_read_word(wrapper, addr);
  end
  wrap_wait_directed(wrapper);
  for (int addr = 0; addr < WrapWordsOf[wrapper]; addr++) begin
    logic [63:0] data;
    bit error;
    if (!wrap_read_result(wrapper, data, error)) begin
      tb_error($sformatf("wrapper %0d: directed read of word %0d has no result", wrapper, addr));
      break;
    end
    if (data != 0 || error) begin
      wrong++;
      if (wrong <= 4) begin
        tb_error($sformatf(
                 "wrapper %0d: word %0d reads 0x%0x error %0b after a march, zero expected",
                 wrapper,
                 addr,
                 data,
                 error
                 ));
      end
    end
  end
endtask

// one march test on each wrapper in modes, then off; returns the cycles from the commit
task automatic wrap_march_round(input bit skip_pause, input int unsigned wrappers,
                                output longint cycles);
  longint lost_before [WrapBuffers];
  longint tests_before[WrapBuffers];
  longint start;
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    lost_before[wrapper]  = wrap_user_stat(wrapper, UserLost);
    tests_before[wrapper] = pcs_wrap_value(wrapper, WrapTests);
    wrap_mode(wrapper, wrappers[wrapper] ? WrapModeMarch : WrapModeOff, skip_pause);
  end
  start = cycle;
  wrap_commit();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (wrappers[wrapper]) begin
      wrap_wait_done(wrapper, int'(tests_before[wrapper]) + 1, 400_000);
    end
  end
  wrap_all_off();
  wrap_wait_idle();
  cycles = cycle - start;
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (!wrappers[wrapper]) begin
      continue;
    end
    if (pcs_wrap_value(
            wrapper, WrapTests
        ) <= tests_before[wrapper] || pcs_wrap_value(
            wrapper, WrapFailed
        ) != 0) begin
      tb_error($sformatf(
               "wrapper %0d: model counts %0d tests, %0d failed",
               wrapper,
               pcs_wrap_value(
                   wrapper, WrapTests
               ),
               pcs_wrap_value(
                   wrapper, WrapFailed
               )
               ));
    end
    if (wrap_user_stat(wrapper, UserLost) <= lost_before[wrapper]) begin
      tb_error($sformatf("wrapper %0d: contents-lost not set after a march test", wrapper));
    end
    $display(
        "wrap_march: wrapper %0d (%0d x %0d, %0d per row), pauses %s: model %0d operations, longest request %0d cycles",
        wrapper, WrapWordsOf[wrapper], WrapWidthOf[wrapper], WrapRowWordsOf[wrapper],
        skip_pause ? "skipped" : "kept", pcs_wrap_outcome(wrapper, WrapOutOperations),
        wrap_bus.longest_grant[wrapper]);
  end
endtask

task automatic test_wrap_march();
  longint cycles;
  int unsigned elements[$];
  wrap_begin();

  // short program, fast column and fast row, pauses skipped, every geometry at once
  wrap_short_march();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_grant_delay(wrapper, 1, 30);
  end
  wrap_traffic(3, 0, 0);
  wrap_march_round(1'b1, 4'b1111, cycles);
  $display("wrap_march: one test on each wrapper, pauses skipped, in %0d cycles", cycles);
  wrap_check_cleared(3);
  wrap_traffic(3, 30, 30);

  // pauses kept on the two small wrappers
  wrap_march_round(1'b0, 4'b1010, cycles);
  $display("wrap_march: wrappers 1 and 3 with their pauses in %0d cycles", cycles);

  // the default program with its two pauses of 42,500 cycles on the smallest wrapper
  elements = '{
      hdr("PCS_MARCH_ELEM_RESET_0"),
      hdr("PCS_MARCH_ELEM_RESET_1"),
      hdr("PCS_MARCH_ELEM_RESET_2"),
      hdr("PCS_MARCH_ELEM_RESET_3"),
      hdr("PCS_MARCH_ELEM_RESET_4"),
      hdr("PCS_MARCH_ELEM_RESET_5"),
      hdr("PCS_MARCH_ELEM_RESET_6"),
      hdr("PCS_MARCH_ELEM_RESET_7")
  };
  program_march(elements, 7'h7f);
  wrap_march_round(1'b0, 4'b1000, cycles);
  $display(
      "wrap_march: default program on wrapper 3 with its pauses in %0d cycles (model %0d operations)",
      cycles, pcs_wrap_outcome(3, WrapOutOperations));
  if (wrap_bus.longest_grant[3] < 85_000) begin
    tb_error($sformatf(
             "wrapper 3: longest grant %0d cycles, shorter than the two pauses",
             wrap_bus.longest_grant[3]
             ));
  end
  wrap_end("wrap_march");
endtask
