// commit on channel 1 with its boundary at offset from the write's completion, events around it
task automatic commit_case(input int unsigned config_value, input int offset,
                           output longint achieved);
  int channel = 1;
  int bin_list[$] = '{1023, 1024, 2047, 2048, 3000, 4095, 10, 1500};
  longint expected_done;
  longint boundary;
  int unsigned data;

  wait_until(tdc.last_slot[channel] + 3000);
  wr(ch_cfg_reg(channel), config_value);
  // setup in the next cycle, then two access cycles
  expected_done = cycle + 3;
  boundary = expected_done + offset;
  tdc.schedule_slot(boundary, channel);
  for (longint at = boundary - 3; at <= boundary + 3; at++) begin
    if (at > cycle) begin
      tdc.schedule_event(at, channel, bin_list[$urandom_range(bin_list.size()-1)]);
    end
  end
  wr(hdr("PCS_COMMIT_OFFSET"), 1 << channel);
  achieved = boundary - apb.last_done;
  if (apb.last_done != expected_done) begin
    $display("commit completed at %0d, not %0d: boundary offset %0d", apb.last_done, expected_done,
             achieved);
  end
  wait_until(boundary + 4);

  // the model checks that the commit is still pending exactly when the boundary came too early
  rd(hdr("PCS_COMMIT_PENDING_OFFSET"), data);
  if (data[channel] != (achieved <= 0)) begin
    tb_error($sformatf("COMMIT_PENDING 0x%0x after a boundary at offset %0d", data, achieved));
  end

  // a boundary of its own applies a commit left pending, so that the next case starts clean
  if (data[channel]) begin
    wait_until(boundary + 3000);
    tdc.schedule_slot(cycle + 2, channel);
    wait_cycles(8);
  end
endtask

task automatic test_commit();
  int unsigned configs[8];
  int offsets[4] = '{-1, 0, 1, 2};
  int hits[int];
  longint achieved;
  int unsigned data;
  int armed;
  longint deadline;
  bit landed;

  configs[0] = cfg_value(1'b1, hdr("PCS_LENGTH_1024"));
  configs[1] = cfg_value(1'b1, hdr("PCS_LENGTH_4096"));
  configs[2] = cfg_value(1'b1, hdr("PCS_LENGTH_2048"));
  configs[3] = cfg_value(1'b1, hdr("PCS_LENGTH_1024"));
  configs[4] = cfg_value(1'b0, hdr("PCS_LENGTH_1024"));
  configs[5] = cfg_value(1'b1, hdr("PCS_LENGTH_4096"));
  configs[6] = cfg_value(1'b0, hdr("PCS_LENGTH_4096"));
  configs[7] = cfg_value(1'b1, hdr("PCS_LENGTH_1024"));

  init_roles();
  reset_and_init();
  program_short_march();
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(
       1'b1, channel == 1 ? hdr("PCS_LENGTH_4096") : hdr("PCS_LENGTH_1024")));
    tdc.bin_limit[channel] = channel == 1 ? 4096 : 1024;
    tdc.set_mode(channel, ModeUniform, 100);
  end
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);
  // channel 1 takes the directed boundaries, the others run long slots to leave readout time
  begin_slots(cycle + 20, 12_000, 1'b0, 100);
  tdc.next_slot[1] = -1;
  tdc.schedule_slot(cycle + 30, 1);
  wait_cycles(40);

  // every configuration change at every offset, with events in and around the boundary cycle
  for (int index = 0; index < 32; index++) begin
    commit_case(configs[index%8], offsets[index%4], achieved);
    hits[int'(achieved)]++;
  end
  foreach (hits[offset]) begin
    $display("commit: %0d boundaries at offset %0d from the commit", hits[offset], offset);
  end
  if (!hits.exists(0) || !hits.exists(1)) begin
    tb_error("the boundary never fell in the commit cycle and the cycle after it");
  end

  // a length change at the boundary where a bank fresh from test becomes the accumulate bank
  tdc.start_slots(1, tdc.last_slot[1] + 3000, 3000);
  deadline = cycle + 150_000;
  landed   = 1'b0;
  while (!landed && cycle < deadline) begin
    rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
    armed = get_field(data, "PCS_ROT_STATUS_ARMED", 1) ?
        get_field(data, "PCS_ROT_STATUS_ARMED_BANK") : -1;
    if (armed < 0) begin
      wait_cycles(10);
      continue;
    end
    rd(bank_state_reg(armed), data);
    if (get_field(
            data, "PCS_BANK_STATE_OWNER"
        ) != 1 || get_field(
            data, "PCS_BANK_STATE_ROLE"
        ) > 1) begin
      wait_cycles(10);
      continue;
    end
    do begin
      rd(bank_state_reg(armed), data);
    end while (get_field(
        data, "PCS_BANK_STATE_ROLE"
    ) <= 1 && get_field(
        data, "PCS_BANK_STATE_ARMED", 1
    ) && cycle < deadline);
    if (get_field(data, "PCS_BANK_STATE_ROLE") == hdr("PCS_ROLE_TESTING")) begin
      $display("commit: bank %0d of channel 1 went to testing at about %0d", armed, cycle);
      tdc.next_slot[1] = -1;
      commit_case(configs[$urandom_range(3)], 1, achieved);
      landed = 1'b1;
    end
  end
  if (!landed) begin
    tb_error("channel 1 never had a bank exchanged");
  end
  tdc.start_slots(1, tdc.last_slot[1] + 3000, 3000);
  wait_cycles(6000);
  flush();
  check_counters();
  check_class_counts(32'h10f);
endtask
