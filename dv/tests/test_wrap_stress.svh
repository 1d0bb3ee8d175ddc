// full event traffic with rotation, scrubbing, the reference sweep and wrapper tests all running:
// the stress test, with the four wrappers tested alongside it from its first slots on
task automatic test_wrap_stress();
  int unsigned data;
  longint done[WrapBuffers];
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_traffic(wrapper, 20, 20);
  end
  fork
    test_stress();
    begin
      // once the stress test runs its slots, transparent on wrappers 0 and 2 and march on 1 and 3,
      // committed with the global values at channel 0's next boundary
      while (boot_done_cycle < 0 || tdc.last_slot[0] < boot_done_cycle) begin
        wait_cycles(100);
      end
      // every word of the transparent buffers written, since the others may fail their check
      wrap_fill(0);
      wrap_fill(2);
      wait_cycles(40_000);
      wrap_mode(0, WrapModeTransparent);
      wrap_mode(1, WrapModeMarch);
      wrap_mode(2, WrapModeTransparent);
      wrap_mode(3, WrapModeMarch);
      for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
        wrap_grant_delay(wrapper, 1, 60);
      end
      wr(hdr("PCS_COMMIT_OFFSET"), 1);
    end
  join
  // slots on channel 0 again, so that the wrappers can be turned off
  tdc.start_slots(0, cycle + 20, int'(WrapSlotCycles), 0);
  wrap_all_off();
  wrap_wait_idle();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    rd(wrap_reg("DONE", wrapper), data);
    done[wrapper] = get_field(data, "PCS_WRAP_DONE_TESTS");
    if (done[wrapper] == 0 || done[wrapper] != pcs_wrap_value(
            wrapper, WrapTests
        ) + pcs_wrap_value(
            wrapper, WrapSegments
        )) begin
      tb_error($sformatf(
               "wrapper %0d: %0d tests or segments done during the stress, model %0d",
               wrapper,
               done[wrapper],
               pcs_wrap_value(
                   wrapper, WrapTests
               ) + pcs_wrap_value(
                   wrapper, WrapSegments
               )
               ));
    end
    if (wrap_user_stat(wrapper, UserChecked) < 1000) begin
      tb_error(
          $sformatf(
          "wrapper %0d: only %0d user reads checked", wrapper, wrap_user_stat(wrapper, UserChecked)
          ));
    end
  end
  $display("wrap_stress: tests or segments done during the stress: %0d, %0d, %0d, %0d", done[0],
           done[1], done[2], done[3]);
  wrap_end("wrap_stress");
endtask
