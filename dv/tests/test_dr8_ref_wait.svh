task automatic test_dr8_ref_wait();
  longint data;
  int state;
  int waits;
  int worst;
  int reads;
  longint total;
  longint stop_at;
  // read latency of the reference port in the package, plus one cycle of register slack
  int limit = pcs_pkg::RefReadWaitMax + pcs_pkg::RefReadLatency + 1;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 4096;
    tdc.set_mode(channel, ModeBurst, 200);
  end

  // aligned 4,096-bin slots keep the readout reading every cycle
  begin_slots(cycle + 20, 1024 * NumChannels + 3000, 1'b1, 0);
  axis.always_ready();
  wait_cycles(2000);
  stop_at = cycle + 2 * (1024 * NumChannels + 3000);
  while (cycle < stop_at) begin
    ref_read($urandom_range(RefWords - 1), data, state, waits);
    reads++;
    total += waits;
    if (waits > worst) begin
      worst = waits;
    end
  end
  $display(
      "dr8_ref_wait: %0d APB reference reads during continuous readout, longest wait %0d cycles, mean %0.1f (limit %0d)",
      reads, worst, real'(total) / reads, limit);
  $display("dr8_ref_wait: longest gap between beats of a packet with tready high: %0d cycles",
           axis.max_gap);
  if (worst > limit) begin
    tb_error($sformatf("an APB reference read waited %0d cycles, more than %0d", worst, limit));
  end
  if (axis.max_gap > limit) begin
    tb_error($sformatf("the readout paused %0d cycles inside a packet", axis.max_gap));
  end
  flush('1, 40_000);
  check_counters();
  check_class_counts(32'h10f);
endtask
