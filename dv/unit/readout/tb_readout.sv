module tb_readout;
  import pcs_pkg::*;

  localparam int unsigned CycleLimit = 400_000;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned RefWords = RefWordsPerChannel * MaxChannels;
  localparam int unsigned RandomJobs = 48;
  localparam int unsigned BeatIndexLsb = 100;
  localparam int unsigned UserWidth = SlotSeqWidth + 1 + BinMapWidth;
  localparam int unsigned TimeRange = 2 ** TimeWidth;
  localparam int unsigned ZoomJobs = 64;

  typedef struct {
    channel_id_t             channel;
    bank_id_t                bank;
    hist_len_e               length;
    logic [SlotSeqWidth-1:0] seq;
    bin_map_t                map;
  } job_t;

  typedef struct {
    logic [127:0]         data;
    logic                 last;
    channel_id_t          id;
    logic [UserWidth-1:0] user;
    int unsigned          reads;
  } beat_t;

  // reference bins of one word as the bin map defines them
  typedef struct {
    data_t       data;
    word_state_e state;
    int unsigned reads;
  } reference_t;

  typedef struct {
    err_class_e class_code;
    mem_id_t    mem;
    ref_addr_t  addr;
    check_t     syndrome;
  } report_t;

  // corruption mix in percent: single flip, double flip, poison
  typedef struct {
    int unsigned single_pct;
    int unsigned double_pct;
    int unsigned poison_pct;
  } mix_t;

  logic clk;
  logic rst_n;
  int unsigned cycles;
  int unsigned errors;

  pcs_job_if job ();
  pcs_bank_if bank ();
  pcs_ref_if ref_bus ();
  pcs_err_if err_bus ();

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [127:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [3:0] m_axis_tid;
  logic [UserWidth-1:0] m_axis_tuser;
  logic [NumBanks-1:0] bank_suspect;

  pcs_readout #(
      .NumBanks(NumBanks)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job           (job),
      .bank          (bank),
      .ref_port      (ref_bus),
      .err           (err_bus),
      .bank_suspect_i(bank_suspect),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser)
  );

  // stimulus and expectations
  word_t banks[NumBanks][BankWords];
  data_t ref_data[RefWords];
  word_state_e ref_state[RefWords];
  beat_t expected_beats[$];
  report_t expected_reports[$];
  bank_id_t expected_done[$];
  logic bank_busy[NumBanks];

  // stream and grant conditions
  int unsigned ready_pct;
  int unsigned stall_pct;
  int unsigned grant_pct;
  int unsigned grant_stall_max;

  // measurements
  int unsigned beats_seen;
  int unsigned packets_seen;
  int unsigned reports_seen;
  int unsigned dones_seen;
  int unsigned collisions;
  int unsigned first_beat_cycle;
  int unsigned last_beat_cycle;
  int unsigned accept_cycle;
  int unsigned previous_beat_cycle;
  int unsigned pace_violations;
  logic measuring;
  logic pace_check;
  int unsigned max_grant_wait;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("FAIL readout: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("error at cycle %0d: %s", cycles, message);
    end
  endfunction

  // syndrome of a set of flipped bits, straight from the check matrix columns
  function automatic check_t column(int unsigned bit_index);
    if (bit_index < DataWidth) begin
      return pcs_secded_pkg::DataColumns[bit_index];
    end
    return check_t'(1 << (bit_index - DataWidth));
  endfunction

  function automatic word_t encode(data_t data);
    return {pcs_secded_pkg::data_check(data), data};
  endfunction

  function automatic data_t random_data();
    return data_t'({$urandom(), $urandom()});
  endfunction

  // bank behavior: read data three cycles after the request, write visible next cycle
  logic [2:0] read_valid_pipe;
  word_t read_data_pipe[3];

  always @(posedge clk) begin
    word_t value;
    if (!rst_n) begin
      read_valid_pipe <= '0;
    end else begin
      value = 'x;
      if (bank.rd_en) begin
        if (int'(bank.rd_bank) >= NumBanks) begin
          fail($sformatf("read of bank %0d", bank.rd_bank));
        end else if (bank.wr_en && bank.wr_bank == bank.rd_bank &&
                     bank.wr_addr == bank.rd_addr) begin
          collisions++;
          value = word_t'({$urandom(), $urandom()});
        end else begin
          value = banks[bank.rd_bank][bank.rd_addr];
        end
      end
      read_valid_pipe   <= {read_valid_pipe[1:0], bank.rd_en};
      read_data_pipe[0] <= value;
      read_data_pipe[1] <= read_data_pipe[0];
      read_data_pipe[2] <= read_data_pipe[1];
    end
    if (rst_n && bank.wr_en) begin
      if (int'(bank.wr_bank) >= NumBanks) begin
        fail($sformatf("write of bank %0d", bank.wr_bank));
      end else begin
        banks[bank.wr_bank][bank.wr_addr] = bank.wr_data;
      end
    end
  end

  assign bank.rd_valid = read_valid_pipe[2];
  assign bank.rd_data  = read_data_pipe[2];

  // reference port responder with random grant delays
  logic grant_allow;
  int unsigned grant_stall;
  int unsigned grant_wait;
  logic [RefReadLatency-1:0] rsp_pipe;
  ref_addr_t rsp_addr_pipe[RefReadLatency];

  // the grant never waits longer than the port's bound
  assign ref_bus.rd_gnt = ref_bus.rd_req && (grant_allow || grant_wait + 1 >= RefReadWaitMax);
  assign ref_bus.wr_gnt = 1'b0;
  assign ref_bus.wr_drop = 1'b0;
  assign ref_bus.rsp_valid = rsp_pipe[RefReadLatency-1];
  assign ref_bus.rsp_data = ref_data[rsp_addr_pipe[RefReadLatency-1]];
  assign ref_bus.rsp_state = ref_state[rsp_addr_pipe[RefReadLatency-1]];
  assign ref_bus.rsp_word = '0;
  assign ref_bus.rsp_syndrome = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_pipe <= '0;
      grant_allow <= 1'b0;
      grant_stall <= 0;
      grant_wait <= 0;
    end else begin
      rsp_pipe <= {rsp_pipe[RefReadLatency-2:0], ref_bus.rd_gnt};
      rsp_addr_pipe[0] <= ref_bus.rd_addr;
      for (int unsigned stage = 1; stage < RefReadLatency; stage++) begin
        rsp_addr_pipe[stage] <= rsp_addr_pipe[stage-1];
      end
      if (ref_bus.rd_req && !ref_bus.rd_gnt) begin
        grant_wait <= grant_wait + 1;
        if (grant_wait + 1 > max_grant_wait) begin
          max_grant_wait <= grant_wait + 1;
        end
      end else begin
        grant_wait <= 0;
      end
      if (grant_stall > 0) begin
        grant_stall <= grant_stall - 1;
        grant_allow <= 1'b0;
      end else if (grant_stall_max > 0 && $urandom_range(0, 199) == 0) begin
        grant_stall <= $urandom_range(1, grant_stall_max);
        grant_allow <= 1'b0;
      end else begin
        grant_allow <= ($urandom_range(0, 99) < grant_pct);
      end
    end
  end

  // stream sink with random backpressure
  int unsigned ready_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      ready_stall   <= 0;
    end else if (ready_stall > 0) begin
      ready_stall   <= ready_stall - 1;
      m_axis_tready <= 1'b0;
    end else if (stall_pct > 0 && $urandom_range(0, 99) < stall_pct) begin
      ready_stall   <= $urandom_range(10, 120);
      m_axis_tready <= 1'b0;
    end else begin
      m_axis_tready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      beat_t expected;
      beats_seen++;
      if (measuring) begin
        if (first_beat_cycle == 0) begin
          first_beat_cycle = cycles;
        end
        last_beat_cycle = cycles;
      end
      if (expected_beats.size() == 0) begin
        fail("beat without an expected beat");
      end else begin
        expected = expected_beats.pop_front();
        // with tready high and immediate grants a beat of at most one reference read follows
        // its predecessor in the next cycle, and a beat of two reads at most one cycle later
        if (pace_check && m_axis_tdata[BeatIndexLsb+:BankAddrWidth] != '0 &&
            cycles - previous_beat_cycle > ((expected.reads == 2) ? 2 : 1)) begin
          pace_violations++;
          fail($sformatf(
               "beat %0d of %0d reads came %0d cycles after the one before",
               m_axis_tdata[BeatIndexLsb+:BankAddrWidth],
               expected.reads,
               cycles - previous_beat_cycle
               ));
        end
        previous_beat_cycle = cycles;
        if (m_axis_tdata !== expected.data || m_axis_tlast !== expected.last ||
            m_axis_tid !== expected.id || m_axis_tuser !== expected.user) begin
          fail($sformatf(
               "beat %0h last %0d id %0d user %0h, expected %0h last %0d id %0d user %0h",
               m_axis_tdata,
               m_axis_tlast,
               m_axis_tid,
               m_axis_tuser,
               expected.data,
               expected.last,
               expected.id,
               expected.user
               ));
        end
        if (m_axis_tlast) begin
          packets_seen++;
        end
      end
    end
  end

  // error reports
  always @(posedge clk) begin
    if (rst_n && err_bus.valid) begin
      report_t expected;
      reports_seen++;
      if (expected_reports.size() == 0) begin
        fail($sformatf("unexpected report class %0d addr %0d", err_bus.err_class, err_bus.addr));
      end else begin
        expected = expected_reports.pop_front();
        if (err_bus.err_class !== expected.class_code || err_bus.mem !== expected.mem ||
            err_bus.addr !== expected.addr || err_bus.syndrome !== expected.syndrome) begin
          fail($sformatf(
               "report %0d mem %0d addr %0d syndrome %h, expected %0d %0d %0d %h",
               err_bus.err_class,
               err_bus.mem,
               err_bus.addr,
               err_bus.syndrome,
               expected.class_code,
               expected.mem,
               expected.addr,
               expected.syndrome
               ));
        end
      end
    end
  end

  // done: the whole bank reads as cleared
  always @(posedge clk) begin
    if (rst_n && job.done) begin
      dones_seen++;
      if (expected_done.size() == 0) begin
        fail($sformatf("done for bank %0d without a job", job.done_bank));
      end else begin
        bank_id_t expected;
        expected = expected_done.pop_front();
        if (job.done_bank !== expected) begin
          fail($sformatf("done for bank %0d, expected %0d", job.done_bank, expected));
        end
        for (int unsigned word = 0; word < BankWords; word++) begin
          if (banks[expected][word] !== '0) begin
            fail($sformatf("bank %0d word %0d not cleared at done", expected, word));
            break;
          end
        end
        bank_busy[expected] = 1'b0;
      end
    end
  end

  // reference bins of word w: in the fine region each bin takes the coarse reference bin that
  // holds its start, and the beat reads every distinct reference word of the starts in range
  function automatic reference_t expected_reference(job_t spec, int unsigned word);
    reference_t result;
    int unsigned coarse_bins;
    int unsigned length;
    int unsigned fine_width;
    int unsigned coarse_width;
    int unsigned window;
    int unsigned words_read[$];
    logic seen;
    ref_addr_t addr;
    coarse_bins = CoarseBins / (2 ** spec.map.coarse);
    length = hist_words(spec.length) * Lanes;
    fine_width = 2 ** spec.map.fine;
    coarse_width = 8 * (2 ** spec.map.coarse);
    result.data = '0;
    result.state = WsClean;
    if (!spec.map.zoom || length <= coarse_bins || word * Lanes < coarse_bins) begin
      addr = {spec.channel, bank_addr_t'(word)};
      result.data = ref_data[addr];
      result.state = ref_state[addr];
      result.reads = 1;
      return result;
    end
    window = (int'(spec.map.window) / fine_width) * fine_width;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      int unsigned start;
      int unsigned coarse;
      start = window + (word * Lanes + lane - coarse_bins) * fine_width;
      if (start < TimeRange) begin
        coarse = start / coarse_width;
        addr = {spec.channel, bank_addr_t'(coarse / Lanes)};
        result.data[lane*BinWidth+:BinWidth] = ref_data[addr][(coarse%Lanes)*BinWidth+:BinWidth];
        seen = 1'b0;
        foreach (words_read[index]) begin
          seen |= (words_read[index] == coarse / Lanes);
        end
        if (!seen) begin
          words_read.push_back(coarse / Lanes);
          if (ref_state[addr] > result.state) begin
            result.state = ref_state[addr];
          end
        end
      end
    end
    result.reads = words_read.size();
    return result;
  endfunction

  function automatic bin_map_t aligned_map(bin_map_t map);
    bin_map_t aligned;
    aligned = map;
    aligned.window = evt_time_t'((int'(map.window) / (2 ** map.fine)) * (2 ** map.fine));
    return aligned;
  endfunction

  // fill a bank and build the expected packet and reports of a job; a suspect packet sees its
  // bank's power loss while it is read
  function automatic void prepare(job_t spec, mix_t mix, bit suspect = 1'b0);
    int unsigned words;
    logic invalid;
    words   = hist_words(spec.length);
    invalid = suspect;
    for (int unsigned word = 0; word < BankWords; word++) begin
      data_t data;
      word_t stored;
      word_state_e state;
      data_t shown;
      check_t syndrome;
      int unsigned roll;
      int unsigned first;
      int unsigned second;
      data = random_data();
      stored = encode(data);
      state = WsClean;
      shown = data;
      syndrome = '0;
      roll = $urandom_range(0, 99);
      if (roll < mix.single_pct) begin
        first = $urandom_range(0, WordWidth - 1);
        stored[first] = !stored[first];
        state = WsCorrected;
        syndrome = column(first);
      end else if (roll < mix.single_pct + mix.double_pct) begin
        first = $urandom_range(0, WordWidth - 1);
        do begin
          second = $urandom_range(0, WordWidth - 1);
        end while (second == first);
        stored[first] = !stored[first];
        stored[second] = !stored[second];
        state = WsUncorrectable;
        shown = stored[DataWidth-1:0];
        syndrome = column(first) ^ column(second);
      end else if (roll < mix.single_pct + mix.double_pct + mix.poison_pct) begin
        stored[WordWidth-1:DataWidth] = stored[WordWidth-1:DataWidth] ^ PoisonSyndrome;
        state = WsPoisoned;
      end
      banks[spec.bank][word] = stored;
      if (word < words) begin
        beat_t beat;
        reference_t reference;
        reference = expected_reference(spec, word);
        if (state inside {WsUncorrectable, WsPoisoned} ||
            reference.state inside {WsUncorrectable, WsPoisoned}) begin
          invalid = 1'b1;
        end
        beat.data = '0;
        beat.data[47:0] = shown;
        beat.data[95:48] = reference.data;
        beat.data[97:96] = state;
        beat.data[99:98] = reference.state;
        beat.data[BeatIndexLsb+:BankAddrWidth] = bank_addr_t'(word);
        beat.last = (word == words - 1);
        beat.id = spec.channel;
        beat.user = {aligned_map(spec.map), beat.last && invalid, spec.seq};
        beat.reads = reference.reads;
        expected_beats.push_back(beat);
        if (state inside {WsCorrected, WsUncorrectable}) begin
          report_t report;
          report.class_code = (state == WsCorrected) ? ErrBankCe : ErrBankUe;
          report.mem = mem_id_t'(spec.bank);
          report.addr = ref_addr_t'(word);
          report.syndrome = syndrome;
          expected_reports.push_back(report);
        end
      end
    end
    bank_busy[spec.bank] = 1'b1;
    expected_done.push_back(spec.bank);
  endfunction

  function automatic void fill_references(int unsigned bad_pct);
    for (int unsigned addr = 0; addr < RefWords; addr++) begin
      int unsigned roll;
      ref_data[addr] = random_data();
      roll = $urandom_range(0, 99);
      if (roll < bad_pct) begin
        ref_state[addr] = word_state_e'($urandom_range(1, 3));
      end else begin
        ref_state[addr] = WsClean;
      end
    end
  endfunction

  // the sequence drives and samples on the falling edge, away from the design's edge
  task automatic push_job(job_t spec);
    @(negedge clk);
    job.job_valid = 1'b1;
    job.job_channel = spec.channel;
    job.job_bank = spec.bank;
    job.job_length = spec.length;
    job.job_seq = spec.seq;
    job.job_map = spec.map;
    while (!job.job_ready) begin
      @(negedge clk);
    end
    @(posedge clk);
    accept_cycle = cycles;
    @(negedge clk);
    job.job_valid = 1'b0;
  endtask

  function automatic job_t random_job();
    job_t spec;
    spec.channel = channel_id_t'($urandom_range(0, MaxChannels - 1));
    spec.length = hist_len_e'($urandom_range(0, 2));
    spec.seq = SlotSeqWidth'($urandom());
    spec.map = BinMapReset;
    do begin
      spec.bank = bank_id_t'($urandom_range(0, NumBanks - 1));
    end while (bank_busy[spec.bank]);
    return spec;
  endfunction

  // any coarse width, zoom mostly on, and a window anywhere, unaligned or reaching past the range
  function automatic bin_map_t random_map();
    bin_map_t map;
    map.coarse = map_shift_t'($urandom_range(0, 3));
    map.zoom   = ($urandom_range(0, 3) != 0);
    map.fine   = map_shift_t'($urandom_range(0, 3));
    case ($urandom_range(
        0, 3
    ))
      0: map.window = evt_time_t'($urandom_range(0, 255));
      1: map.window = evt_time_t'(TimeRange - 1 - $urandom_range(0, 4095));
      default: map.window = evt_time_t'($urandom());
    endcase
    return map;
  endfunction

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((expected_beats.size() > 0 || expected_done.size() > 0) && guard < 200_000) begin
      @(negedge clk);
      guard++;
    end
    repeat (8) @(negedge clk);
    if (expected_beats.size() > 0 || expected_done.size() > 0) begin
      fail($sformatf(
           "%0d beats and %0d dones still expected", expected_beats.size(), expected_done.size()));
    end
  endtask

  task automatic flush_after_reset();
    expected_beats.delete();
    expected_reports.delete();
    expected_done.delete();
    for (int unsigned index = 0; index < NumBanks; index++) begin
      bank_busy[index] = 1'b0;
    end
  endtask

  // one-cycle power loss of a bank, the given number of cycles after the current one, in the
  // background so that the next job can be queued meanwhile
  task automatic pulse_suspect(bank_id_t bank, int unsigned delay);
    fork
      begin
        repeat (delay - 1) @(negedge clk);
        bank_suspect[bank] = 1'b1;
        @(negedge clk);
        bank_suspect[bank] = 1'b0;
      end
    join_none
  endtask

  initial begin
    job_t spec;
    mix_t clean_mix;
    mix_t error_mix;
    int unsigned reset_cycle;
    int unsigned throughput_span;
    int unsigned first_latency;

    clean_mix = '{single_pct: 0, double_pct: 0, poison_pct: 0};
    error_mix = '{single_pct: 4, double_pct: 3, poison_pct: 3};
    job.job_valid = 1'b0;
    job.job_channel = '0;
    job.job_bank = '0;
    job.job_length = Len1024;
    job.job_seq = '0;
    job.job_map = BinMapReset;
    bank_suspect = '0;
    for (int unsigned index = 0; index < NumBanks; index++) begin
      bank_busy[index] = 1'b0;
    end
    ready_pct = 100;
    stall_pct = 0;
    grant_pct = 100;
    grant_stall_max = 0;
    measuring = 1'b0;
    pace_check = 1'b0;
    previous_beat_cycle = 0;
    pace_violations = 0;
    max_grant_wait = 0;
    fill_references(0);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // throughput at full rate, one 4,096-bin packet
    spec  = '{channel: 4'd5, bank: 6'd2, length: Len4096, seq: 16'h1234, map: BinMapReset};
    prepare(spec, clean_mix);
    measuring = 1'b1;
    first_beat_cycle = 0;
    push_job(spec);
    wait_idle();
    measuring = 1'b0;
    throughput_span = last_beat_cycle - first_beat_cycle + 1;
    first_latency = first_beat_cycle - accept_cycle;
    $display(
        "readout: 1024 beats in %0d cycles with tready high, first beat %0d cycles after accept",
        throughput_span, first_latency);
    if (throughput_span != BankWords) begin
      fail($sformatf("full-rate packet took %0d cycles", throughput_span));
    end

    // invalid flag: clean packet, then a bad reference word on the last beat only
    fill_references(0);
    spec = '{channel: 4'd0, bank: 6'd1, length: Len1024, seq: 16'h0001, map: BinMapReset};
    prepare(spec, clean_mix);
    push_job(spec);
    wait_idle();
    ref_state[{4'd3, 10'd255}] = WsUncorrectable;
    spec = '{channel: 4'd3, bank: 6'd4, length: Len1024, seq: 16'h0002, map: BinMapReset};
    prepare(spec, clean_mix);
    push_job(spec);
    wait_idle();
    ref_state[{4'd3, 10'd255}] = WsClean;
    spec = '{channel: 4'd3, bank: 6'd4, length: Len2048, seq: 16'h0003, map: BinMapReset};
    prepare(spec, clean_mix);
    banks[4][0] = banks[4][0] ^ {PoisonSyndrome, data_t'(0)};
    expected_beats[0].data[97:96] = WsPoisoned;
    expected_beats[511].user[16] = 1'b1;
    push_job(spec);
    wait_idle();

    // power loss of the bank: held over the packet, on another bank, a pulse inside the packet,
    // a pulse before the job and one after its last beat
    fill_references(0);
    spec = '{channel: 4'd2, bank: 6'd4, length: Len1024, seq: 16'h0010, map: BinMapReset};
    bank_suspect[4] = 1'b1;
    prepare(spec, clean_mix, 1'b1);
    push_job(spec);
    wait_idle();
    bank_suspect[4] = 1'b0;
    bank_suspect[3] = 1'b1;
    spec = '{channel: 4'd2, bank: 6'd4, length: Len2048, seq: 16'h0011, map: BinMapReset};
    prepare(spec, clean_mix);
    push_job(spec);
    wait_idle();
    bank_suspect[3] = 1'b0;
    ready_pct = 60;
    for (int unsigned pulse = 0; pulse < 6; pulse++) begin
      int unsigned delay;
      spec = '{
          channel: 4'(pulse),
          bank: 6'(pulse),
          length: hist_len_e'(pulse % 3),
          seq: 16'(pulse),
          map: BinMapReset
      };
      // a packet cannot build its last beat before as many cycles as it has beats
      delay = (pulse == 0) ? 1 : (pulse == 1) ? hist_words(spec.length) - 1 :
          $urandom_range(1, hist_words(spec.length) - 1);
      prepare(spec, clean_mix, 1'b1);
      push_job(spec);
      repeat (delay - 1) @(negedge clk);
      bank_suspect[spec.bank] = 1'b1;
      @(negedge clk);
      bank_suspect[spec.bank] = 1'b0;
      wait_idle();
    end
    ready_pct = 100;
    spec = '{channel: 4'd7, bank: 6'd6, length: Len1024, seq: 16'h0020, map: BinMapReset};
    prepare(spec, clean_mix);
    @(negedge clk);
    bank_suspect[6] = 1'b1;
    @(negedge clk);
    bank_suspect[6] = 1'b0;
    push_job(spec);
    wait_idle();
    bank_suspect[6] = 1'b1;
    repeat (3) @(negedge clk);
    bank_suspect[6] = 1'b0;
    spec = '{channel: 4'd7, bank: 6'd6, length: Len1024, seq: 16'h0021, map: BinMapReset};
    prepare(spec, clean_mix);
    push_job(spec);
    wait_idle();
    $display("readout: suspect bank flags checked on %0d directed packets", 11);

    // zoomed 4,096-bin packets at full rate, every coarse and fine width
    fill_references(0);
    for (int unsigned coarse = 0; coarse < 4; coarse++) begin
      for (int unsigned fine = 0; fine < 4; fine++) begin
        int unsigned span;
        int unsigned two_reads;
        int unsigned no_reads;
        int unsigned first_expected;
        spec = random_job();
        spec.length = Len4096;
        spec.map = '{
            window: evt_time_t'((coarse * 4 + fine) * 2011 + 13),
            fine: map_shift_t'(fine),
            zoom: 1'b1,
            coarse: map_shift_t'(coarse)
        };
        first_expected = expected_beats.size();
        prepare(spec, clean_mix);
        two_reads = 0;
        no_reads  = 0;
        for (int unsigned index = first_expected; index < expected_beats.size(); index++) begin
          two_reads += (expected_beats[index].reads == 2);
          no_reads += (expected_beats[index].reads == 0);
        end
        measuring = 1'b1;
        pace_check = 1'b1;
        first_beat_cycle = 0;
        push_job(spec);
        wait_idle();
        measuring = 1'b0;
        pace_check = 1'b0;
        span = last_beat_cycle - first_beat_cycle + 1;
        $display(
            "readout: zoomed 4096-bin packet k %0d f %0d W %0d: 1024 beats in %0d cycles, %0d beats of two reference reads, %0d of none, first beat %0d cycles after accept",
            coarse, fine, spec.map.window, span, two_reads, no_reads,
            first_beat_cycle - accept_cycle);
        if (span > BankWords + two_reads) begin
          fail($sformatf("zoomed packet took %0d cycles for %0d two-read beats", span, two_reads));
        end
      end
    end

    // random jobs under backpressure, grant delays and word errors
    fill_references(6);
    for (int unsigned round = 0; round < RandomJobs; round++) begin
      case (round % 4)
        0: begin
          ready_pct = 100;
          stall_pct = 0;
          grant_pct = 100;
          grant_stall_max = 0;
        end
        1: begin
          ready_pct = 50;
          stall_pct = 0;
          grant_pct = 60;
          grant_stall_max = 60;
        end
        2: begin
          ready_pct = 90;
          stall_pct = 2;
          grant_pct = 90;
          grant_stall_max = 20;
        end
        default: begin
          ready_pct = 20;
          stall_pct = 1;
          grant_pct = 30;
          grant_stall_max = 63;
        end
      endcase
      spec = random_job();
      if (round % 3 == 2) begin
        prepare(spec, error_mix, 1'b1);
        push_job(spec);
        pulse_suspect(spec.bank, $urandom_range(1, hist_words(spec.length) - 1));
      end else begin
        prepare(spec, error_mix);
        push_job(spec);
      end
    end
    wait_idle();

    // random bin maps under the same conditions
    for (int unsigned round = 0; round < ZoomJobs; round++) begin
      case (round % 4)
        0: begin
          ready_pct = 100;
          stall_pct = 0;
          grant_pct = 100;
          grant_stall_max = 0;
        end
        1: begin
          ready_pct = 50;
          stall_pct = 0;
          grant_pct = 60;
          grant_stall_max = 60;
        end
        2: begin
          ready_pct = 90;
          stall_pct = 2;
          grant_pct = 90;
          grant_stall_max = 20;
        end
        default: begin
          ready_pct = 20;
          stall_pct = 1;
          grant_pct = 30;
          grant_stall_max = 63;
        end
      endcase
      spec = random_job();
      spec.map = random_map();
      if (round % 3 == 2) begin
        prepare(spec, error_mix, 1'b1);
        push_job(spec);
        pulse_suspect(spec.bank, $urandom_range(1, hist_words(spec.length) - 1));
      end else begin
        prepare(spec, error_mix);
        push_job(spec);
      end
    end
    wait_idle();
    $display("readout: %0d packets with random bin maps checked", ZoomJobs);

    // reset in the middle of a packet, then a job in the first cycle after reset
    ready_pct = 70;
    stall_pct = 0;
    grant_pct = 70;
    grant_stall_max = 0;
    spec = random_job();
    spec.length = Len4096;
    spec.map = random_map();
    spec.map.coarse = 2'd3;
    spec.map.zoom = 1'b1;
    prepare(spec, error_mix);
    push_job(spec);
    reset_cycle = cycles + 300;
    while (cycles < reset_cycle) begin
      @(negedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    flush_after_reset();
    if (m_axis_tvalid) begin
      fail("tvalid high during reset");
    end
    spec = random_job();
    spec.map = random_map();
    prepare(spec, error_mix);
    job.job_valid = 1'b1;
    job.job_channel = spec.channel;
    job.job_bank = spec.bank;
    job.job_length = spec.length;
    job.job_seq = spec.seq;
    job.job_map = spec.map;
    rst_n = 1'b1;
    #1;
    if (!job.job_ready) begin
      fail("job not ready in the first cycle after reset");
    end
    @(negedge clk);
    if (job.job_ready) begin
      fail("job not taken in the first cycle after reset");
    end
    job.job_valid = 1'b0;
    for (int unsigned round = 0; round < 6; round++) begin
      spec = random_job();
      spec.map = random_map();
      prepare(spec, error_mix);
      push_job(spec);
    end
    wait_idle();

    if (expected_reports.size() > 0) begin
      fail($sformatf("%0d error reports missing", expected_reports.size()));
    end
    if (collisions > 0) begin
      fail($sformatf("%0d reads met a write on one word", collisions));
    end
    $display(
        "readout: %0d beats, %0d packets, %0d dones, %0d error reports, longest grant wait %0d",
        beats_seen, packets_seen, dones_seen, reports_seen, max_grant_wait);
    if (errors == 0) begin
      $display("PASS readout");
      $finish;
    end else begin
      $display("FAIL readout: %0d errors", errors);
      $fatal(1, "readout failed");
    end
  end

endmodule
