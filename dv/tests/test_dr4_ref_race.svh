task automatic test_dr4_ref_race();
  localparam int Samples = 6;
  int offsets[int];
  int covered;
  int sample_index;
  longint data;
  int state;
  int waits;
  int unsigned rdata;
  bit slverr;
  longint stop_at;

  init_roles();
  reset_and_init();
  configure_channels('1, hdr("PCS_LENGTH_1024"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel] = 1024;
    tdc.set_mode(channel, ModeUniform, 100);
  end
  begin_slots(cycle + 20, 5000, 1'b1, 0);
  axis.always_ready();

  // APB writes of reference words swept across the readout's reads of them
  stop_at = cycle + 30_000;
  while (cycle < stop_at) begin
    longint starts;
    longint first;
    int channel;
    int addr[Samples];
    int read_watch[Samples];
    int pace_watch[Samples];
    int write_watch[Samples];
    bit used[Samples];

    starts = axis.packet_starts;
    while (axis.packet_starts == starts) begin
      wait_cycles(1);
    end
    first   = axis.packet_start_cycle;
    channel = axis.packet_start_tid;
    for (int sample = 0; sample < Samples; sample ++) begin
      int word;
      longint issue;
      word = 30 + 40 * sample;
      issue = first + word + (sample_index % 40) - 30;
      used[sample] = 1'b0;
      addr[sample] = 1024 * channel + word;
      if (issue - 14 < cycle) begin
        continue;
      end
      sample_index++;
      used[sample] = 1'b1;
      read_watch[sample] = watch_word(MemRef, addr[sample], first - 64);
      pace_watch[sample] = watch_word(MemRef, addr[sample] - 2, first - 64);
      write_watch[sample] = watch_word(MemRef, addr[sample], cycle, 1'b1);
      wr(hdr("PCS_REF_ADDR_OFFSET"), addr[sample]);
      wr(hdr("PCS_REF_WDATA0_OFFSET"), $urandom());
      wr(hdr("PCS_REF_WDATA1_OFFSET"), $urandom_range(16'hffff));
      wait_until(issue - 1);
      apb.transfer(1'b1, hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_WRITE_SHIFT"), 4'hf,
                   rdata, slverr, waits);
      if (slverr) begin
        tb_error("REF_CMD write ended with pslverr");
      end
    end
    while (axis.in_packet) begin
      wait_cycles(1);
    end
    wait_cycles(20);
    for (int sample = 0; sample < Samples; sample ++) begin
      longint read_at;
      longint pace_at;
      longint write_at;
      if (!used[sample]) begin
        continue;
      end
      read_at  = watch_result(read_watch[sample]);
      pace_at  = watch_result(pace_watch[sample]);
      write_at = watch_result(write_watch[sample]);
      if (read_at >= 0 && pace_at >= 0 && write_at >= 0) begin
        offsets[int'(pace_at+2-write_at)]++;
        if (read_at == write_at) begin
          tb_error(
              $sformatf(
              "reference word %0d read and written in the same cycle %0d", addr[sample], read_at));
        end
      end else begin
        tb_error($sformatf(
                 "word %0d: read %0d, neighbour read %0d, write %0d not all seen",
                 addr[sample],
                 read_at,
                 pace_at,
                 write_at
                 ));
      end
      // the write is seen by the next read
      ref_read(addr[sample], data, state, waits);
    end
  end
  for (int offset = -40; offset <= 40; offset++) begin
    if (offsets.exists(offset)) begin
      $display("dr4_ref_race: readout read due %0d cycles after the store write: %0d samples",
               offset, offsets[offset]);
    end
  end
  for (int offset = 0; offset <= 6; offset++) begin
    covered += offsets.exists(offset);
  end
  if (covered != 7) begin
    tb_error($sformatf("only %0d of the offsets 0 to 6 were reached", covered));
  end
  flush();
  check_counters();
  check_class_counts(32'h10f);
endtask
