// transparent mode: every geometry with the user's reads checked, user writes between request and
// acknowledge, and unequal pipeline stages

// fills every buffer through the user ports, so that the copies hold every word
task automatic wrap_fill_all(input int unsigned wrappers = 4'b1111);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (wrappers[wrapper]) begin
      wrap_fill(wrapper);
    end
  end
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (wrappers[wrapper]) begin
      wrap_wait_directed(wrapper, 2 * WrapWordsOf[wrapper] + 1000);
    end
  end
endtask

// every word of the buffers read back against the user's copies, with the traffic stopped
task automatic wrap_read_all(input int unsigned wrappers);
  longint checked_before[WrapBuffers];
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    checked_before[wrapper] = wrap_user_stat(wrapper, UserChecked);
    if (wrappers[wrapper]) begin
      wrap_traffic(wrapper, 0, 0);
      for (int addr = 0; addr < WrapWordsOf[wrapper]; addr++) begin
        wrap_read_word(wrapper, addr);
      end
    end
  end
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (wrappers[wrapper]) begin
      wrap_wait_directed(wrapper, 2 * WrapWordsOf[wrapper] + 1000);
      $display("read back of buffer %0d: %0d of %0d words checked against the copy", wrapper,
               wrap_user_stat(wrapper, UserChecked) - checked_before[wrapper],
               WrapWordsOf[wrapper]);
      wrap_traffic(wrapper, 30, 30);
    end
  end
endtask

// segments run until each wrapper has done the given number, checked against the model
task automatic wrap_run_segments(input int segments[WrapBuffers], input longint limit,
                                 input int unsigned transparent = 4'b1111);
  longint lost_before[WrapBuffers];
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    lost_before[wrapper] = wrap_user_stat(wrapper, UserLost);
  end
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (segments[wrapper] > 0) begin
      wrap_wait_done(wrapper, segments[wrapper], limit);
    end
  end
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (segments[wrapper] > 0 && pcs_wrap_value(wrapper, WrapFailed) != 0) begin
      tb_error($sformatf(
               "wrapper %0d: %0d segments failed without a fault",
               wrapper,
               pcs_wrap_value(
                   wrapper, WrapFailed
               )
               ));
    end
    if (segments[wrapper] > 0 && transparent[wrapper] && pcs_wrap_value(
            wrapper, WrapAborts
        ) == 0 && wrap_user_stat(
            wrapper, UserLost
        ) != lost_before[wrapper]) begin
      tb_error($sformatf(
               "wrapper %0d: contents-lost set by segments that kept the contents", wrapper));
    end
  end
endtask

task automatic test_wrap_transparent();
  int segments[WrapBuffers];
  wrap_begin();
  wrap_short_tte();
  wrap_fill_all();
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_mode(wrapper, WrapModeTransparent);
    wrap_grant_delay(wrapper, 1, 40);
  end
  wrap_commit();

  // a whole sweep of every wrapper, the users reading and writing between segments
  segments = '{16, 4, 64, 1};
  wrap_run_segments(segments, 600_000);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (pcs_wrap_value(wrapper, WrapSweeps) == 0) begin
      tb_error($sformatf("wrapper %0d: no sweep completed", wrapper));
    end
  end

  // the default program without its pause, two backgrounds, on the two small wrappers
  wrap_all_off();
  wrap_wait_idle();
  program_tte_pause_free(3);
  wrap_mode(1, WrapModeTransparent);
  wrap_mode(3, WrapModeTransparent);
  wrap_commit();
  segments = '{0, 4, 0, 2};
  wrap_run_segments(segments, 200_000);
  wrap_all_off();
  wrap_wait_idle();
  wrap_read_all(4'b1111);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    if (wrap_user_stat(wrapper, UserChecked) < 100) begin
      tb_error(
          $sformatf(
          "wrapper %0d: only %0d user reads checked", wrapper, wrap_user_stat(wrapper, UserChecked)
          ));
    end
  end
  wrap_end("wrap_transparent");
endtask

// WR-5: writes between the request and the acknowledge are performed
task automatic test_wrap_user_early();
  int segments[WrapBuffers];
  wrap_begin();
  wrap_short_tte();
  wrap_fill_all(4'b1010);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_grant_delay(wrapper, 30, 60);
    wrap_traffic(wrapper, 20, 80);
  end
  wrap_mode(1, WrapModeTransparent);
  wrap_mode(3, WrapModeTransparent);
  wrap_commit();
  segments = '{0, 8, 0, 6};
  wrap_run_segments(segments, 200_000);
  wrap_all_off();
  wrap_wait_idle();
  wrap_read_all(4'b1010);
  wait_cycles(2000);
  for (int wrapper = 1; wrapper < WrapBuffers; wrapper += 2) begin
    if (wrap_user_stat(wrapper, UserEarlyWrites) < 20) begin
      tb_error($sformatf(
               "wrapper %0d: only %0d writes between request and acknowledge",
               wrapper,
               wrap_user_stat(
                   wrapper, UserEarlyWrites
               )
               ));
    end
    if (wrap_user_stat(wrapper, UserChecked) < 100) begin
      tb_error(
          $sformatf(
          "wrapper %0d: only %0d user reads checked", wrapper, wrap_user_stat(wrapper, UserChecked)
          ));
    end
  end
  wrap_end("wrap_user_early");
endtask

// WR-6: unequal stage counts (from the plusargs), march and transparent on every wrapper, random
// grant delays and refusals
task automatic test_wrap_stages();
  int segments[WrapBuffers];
  wrap_begin();
  wrap_short_tte();
  wrap_short_march(0, 1);
  wrap_fill_all(4'b0101);
  wr(hdr("PCS_WRAP_GRANT_TIMEOUT_OFFSET"), 200);
  wrap_mode(0, WrapModeTransparent);
  wrap_mode(1, WrapModeMarch);
  wrap_mode(2, WrapModeTransparent);
  wrap_mode(3, WrapModeMarch);
  for (int wrapper = 0; wrapper < WrapBuffers; wrapper++) begin
    wrap_grant_delay(wrapper, 0, 120);
    wrap_refuse(wrapper, 15, 1'b0);
  end
  wrap_commit();
  segments = '{16, 4, 16, 8};
  wrap_run_segments(segments, 500_000, 4'b0101);
  wrap_all_off();
  wrap_wait_idle();
  wrap_read_all(4'b0101);
  if (pcs_wrap_value(
          0, WrapGrantTimeouts
      ) + pcs_wrap_value(
          1, WrapGrantTimeouts
      ) + pcs_wrap_value(
          2, WrapGrantTimeouts
      ) + pcs_wrap_value(
          3, WrapGrantTimeouts
      ) == 0) begin
    tb_error("no grant timed out, the refusals were not exercised");
  end
  wrap_end("wrap_stages");
endtask
