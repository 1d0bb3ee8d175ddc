module tb_wrap_test;
  import pcs_pkg::*;

  localparam int NumWrappers = 4;
  localparam int ErrorLimit = 30;
  localparam longint CycleLimit = 400_000;

  // geometry of the bench's wrappers: 64 x 64, 128 x 32, 64 x 16, 128 x 8
  localparam int WordsLog2[NumWrappers] = '{6, 7, 6, 7};
  localparam int Width[NumWrappers] = '{64, 32, 16, 8};
  localparam int RowLog2[NumWrappers] = '{3, 4, 2, 5};

  // pipeline stages per signal group, unequal: request, ownership, acknowledge, answer, error
  localparam int StagesRequest[NumWrappers] = '{0, 4, 2, 1};
  localparam int StagesOwn[NumWrappers] = '{1, 3, 4, 0};
  localparam int StagesAck[NumWrappers] = '{2, 2, 0, 4};
  localparam int StagesAnswer[NumWrappers] = '{3, 1, 3, 2};
  localparam int StagesError[NumWrappers] = '{4, 0, 1, 3};

  localparam logic [MaxWrappers*WrapLog2Width-1:0] ParamWordsLog2 = {
    4'd6, 4'd6, 4'd6, 4'd6, 4'd7, 4'd6, 4'd7, 4'd6
  };
  localparam logic [MaxWrappers*WrapWidthWidth-1:0] ParamWidth = {
    7'd8, 7'd8, 7'd8, 7'd8, 7'd8, 7'd16, 7'd32, 7'd64
  };
  localparam logic [MaxWrappers*WrapLog2Width-1:0] ParamRowLog2 = {
    4'd3, 4'd3, 4'd3, 4'd3, 4'd5, 4'd2, 4'd4, 4'd3
  };

  logic clk = 1'b0;
  logic rst_n;
  longint now = 0;
  int errors = 0;
  longint checks = 0;
  string phase = "start";
  bit use_tte = 1'b1;

  always #5 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(string message);
    errors++;
    $display("mismatch at cycle %0d, %s: %s", now, phase, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_wrap_test: %0d mismatches", errors);
      $fatal(1, "tb_wrap_test stopped");
    end
  endfunction

  function automatic void expect_equal(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // device under test
  pcs_cfg_if cfg ();
  pcs_wrap_if wrap ();
  pcs_err_if march_err ();
  pcs_err_if tte_err ();
  pcs_err_if err ();

  logic                        mtb_valid;
  mtb_id_t                     mtb_id;
  mtb_op_e                     mtb_op;
  mtb_addr_t                   mtb_addr;
  mtb_data_t                   mtb_wdata;
  logic                        mtb_keep;
  logic      [NumWrappers-1:0] mtb_own;
  logic      [NumWrappers-1:0] mtb_ack;
  logic      [NumWrappers-1:0] mtb_rvalid;
  mtb_data_t [NumWrappers-1:0] mtb_rdata;
  mtb_err_t  [NumWrappers-1:0] mtb_err;

  wrap_cfg_t                   wrap_cfg      [NumWrappers];
  logic      [           15:0] grant_timeout;

  always_comb begin
    cfg.rotation_enable = 1'b0;
    cfg.tte_enable = 1'b0;
    cfg.scrub_enable = 1'b0;
    for (int index = 0; index < MaxElements; index++) begin
      cfg.march_program[index] = default_march_element(index);
      cfg.tte_program[index]   = default_tte_element(index);
    end
    cfg.march_last = DefaultMarchLast;
    cfg.march_backgrounds = DefaultMarchBackgrounds;
    cfg.tte_last = DefaultTteLast;
    cfg.tte_backgrounds = DefaultTteBackgrounds;
    cfg.scrub_interval = '0;
    cfg.wrap = '0;
    for (int number = 0; number < NumWrappers; number++) cfg.wrap[number] = wrap_cfg[number];
    cfg.wrap_grant_timeout = grant_timeout;
  end

  pcs_wrap_test #(
      .NumWrappers  (NumWrappers),
      .WrapWordsLog2(ParamWordsLog2),
      .WrapWidth    (ParamWidth),
      .WrapRowLog2  (ParamRowLog2)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_done_i (1'b1),
      .cfg         (cfg),
      .program_cfg (cfg),
      .wrap        (wrap),
      .march_err   (march_err),
      .tte_err     (tte_err),
      .err         (err),
      .mtb_valid_o (mtb_valid),
      .mtb_id_o    (mtb_id),
      .mtb_op_o    (mtb_op),
      .mtb_addr_o  (mtb_addr),
      .mtb_wdata_o (mtb_wdata),
      .mtb_keep_o  (mtb_keep),
      .mtb_own_o   (mtb_own),
      .mtb_ack_i   (mtb_ack),
      .mtb_rvalid_i(mtb_rvalid),
      .mtb_rdata_i (mtb_rdata),
      .mtb_err_i   (mtb_err)
  );

  // wrappers behind their stages; the stages and the wrappers keep running through a block reset
  logic     model_rst_n;

  int       user_delay      [NumWrappers];
  bit       user_never      [NumWrappers];
  bit       bad_descriptor  [NumWrappers];
  bit       drop_reads      [NumWrappers];
  int       descriptor_delay[NumWrappers];
  int       ack_early_after [NumWrappers];
  int       ack_late_hold   [NumWrappers];
  bit       stray           [NumWrappers];
  mtb_err_t err_pulse       [NumWrappers];
  int       stuck_word      [NumWrappers];
  int       stuck_bit       [NumWrappers];
  int       other_stuck_word[NumWrappers];
  int       other_stuck_bit [NumWrappers];
  int       grants          [NumWrappers];
  int       descriptors     [NumWrappers];
  int       reads           [NumWrappers];
  int       writes          [NumWrappers];
  int       releases        [NumWrappers];
  int       releases_kept   [NumWrappers];

  localparam int RequestWidth = 1 + MtbIdWidth + 2 + MtbAddrWidth + MtbDataWidth + 1;

  for (genvar number = 0; number < NumWrappers; number++) begin : g_wrapper
    logic      [RequestWidth-1:0] request;
    logic                         valid;
    mtb_id_t                      id;
    mtb_op_e                      op;
    mtb_addr_t                    addr;
    mtb_data_t                    wdata;
    logic                         keep;
    logic                         own;
    logic                         ack;
    logic                         rvalid;
    mtb_data_t                    rdata;
    mtb_err_t                     error;

    tb_wrap_stages #(
        .Width (RequestWidth),
        .Stages(StagesRequest[number])
    ) u_request (
        .clk  (clk),
        .rst_n(model_rst_n),
        .d    ({mtb_valid, mtb_id, mtb_op, mtb_addr, mtb_wdata, mtb_keep}),
        .q    (request)
    );

    assign valid = request[RequestWidth-1];
    assign id = request[RequestWidth-2-:MtbIdWidth];
    assign op = mtb_op_e'(request[RequestWidth-2-MtbIdWidth-:2]);
    assign addr = request[MtbDataWidth+1+:MtbAddrWidth];
    assign wdata = request[1+:MtbDataWidth];
    assign keep = request[0];

    tb_wrap_stages #(
        .Width (1),
        .Stages(StagesOwn[number])
    ) u_own (
        .clk  (clk),
        .rst_n(model_rst_n),
        .d    (mtb_own[number]),
        .q    (own)
    );

    tb_wrap_stages #(
        .Width (1),
        .Stages(StagesAck[number])
    ) u_ack (
        .clk  (clk),
        .rst_n(model_rst_n),
        .d    (ack),
        .q    (mtb_ack[number])
    );

    tb_wrap_stages #(
        .Width (1 + MtbDataWidth),
        .Stages(StagesAnswer[number])
    ) u_answer (
        .clk  (clk),
        .rst_n(model_rst_n),
        .d    ({rvalid, rdata}),
        .q    ({mtb_rvalid[number], mtb_rdata[number]})
    );

    tb_wrap_stages #(
        .Width (MtbErrWidth),
        .Stages(StagesError[number])
    ) u_error (
        .clk  (clk),
        .rst_n(model_rst_n),
        .d    (error),
        .q    (mtb_err[number])
    );

    tb_wrap_model #(
        .Number   (number),
        .WordsLog2(WordsLog2[number]),
        .Width    (Width[number]),
        .RowLog2  (RowLog2[number])
    ) u_model (
        .clk             (clk),
        .rst_n           (model_rst_n),
        .valid_i         (valid),
        .id_i            (id),
        .op_i            (op),
        .addr_i          (addr),
        .wdata_i         (wdata),
        .keep_i          (keep),
        .own_i           (own),
        .ack_o           (ack),
        .rvalid_o        (rvalid),
        .rdata_o         (rdata),
        .err_o           (error),
        .user_delay      (user_delay[number]),
        .user_never      (user_never[number]),
        .bad_descriptor  (bad_descriptor[number]),
        .drop_reads      (drop_reads[number]),
        .descriptor_delay(descriptor_delay[number]),
        .ack_early_after (ack_early_after[number]),
        .ack_late_hold   (ack_late_hold[number]),
        .stray           (stray[number]),
        .err_pulse       (err_pulse[number]),
        .stuck_word      (stuck_word[number]),
        .stuck_bit       (stuck_bit[number]),
        .other_stuck_word(other_stuck_word[number]),
        .other_stuck_bit (other_stuck_bit[number]),
        .grants          (grants[number]),
        .descriptors     (descriptors[number]),
        .reads           (reads[number]),
        .writes          (writes[number]),
        .releases        (releases[number]),
        .releases_kept   (releases_kept[number])
    );
  end

  // array access of the wrapper models, by number
  function automatic void fill_random(int number);
    case (number)
      0: g_wrapper[0].u_model.fill_random();
      1: g_wrapper[1].u_model.fill_random();
      2: g_wrapper[2].u_model.fill_random();
      default: g_wrapper[3].u_model.fill_random();
    endcase
  endfunction

  function automatic int changed_words(int number);
    case (number)
      0: return g_wrapper[0].u_model.changed_words();
      1: return g_wrapper[1].u_model.changed_words();
      2: return g_wrapper[2].u_model.changed_words();
      default: return g_wrapper[3].u_model.changed_words();
    endcase
  endfunction

  function automatic int uncleared_words(int number);
    case (number)
      0: return g_wrapper[0].u_model.uncleared_words();
      1: return g_wrapper[1].u_model.uncleared_words();
      2: return g_wrapper[2].u_model.uncleared_words();
      default: return g_wrapper[3].u_model.uncleared_words();
    endcase
  endfunction

  // bus rules seen at the block's ports, after every reset edge as well
  longint                   own_fall          [NumWrappers];
  longint                   own_rise          [NumWrappers];
  longint                   reset_end = 0;
  int                       own_rises         [NumWrappers];
  int                       own_high_short    [NumWrappers];
  int                       own_high_long     [NumWrappers];
  bit                       first_pending     [NumWrappers];
  bit                       released_since    [NumWrappers];
  int                       ops_in_grant      [NumWrappers];
  logic   [NumWrappers-1:0] own_prev = '0;
  int                       own_width_min = 0;
  int                       own_width_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_end <= now + 1;
      own_prev  <= '0;
    end else begin
      checks++;
      if (!$onehot0(mtb_own)) fail($sformatf("two requests at once: %b", mtb_own));
      if (!mtb_valid && {mtb_id, mtb_op, mtb_addr, mtb_wdata, mtb_keep} != '0) begin
        fail("request fields not zero without an operation");
      end
      if (mtb_valid && mtb_keep && mtb_op != MtbRelease)
        fail("keep with an operation other than a release");
      if (wrap.busy != (mtb_own != '0)) fail("busy differs from the requests");
      if (wrap.owned && !mtb_own[wrap.owned_id[1:0]]) fail("owned wrapper not requested");
      if (mtb_valid) begin
        if (int'(mtb_id) >= NumWrappers || !mtb_own[mtb_id]) begin
          fail($sformatf("operation %0d to wrapper %0d, which is not requested", mtb_op, mtb_id));
        end else begin
          if (first_pending[mtb_id] && mtb_op != MtbDescriptor) begin
            fail($sformatf("first operation of a grant of %0d is %0d", mtb_id, mtb_op));
          end
          if (released_since[mtb_id]) fail($sformatf("operation after the release to %0d", mtb_id));
          first_pending[mtb_id] <= 1'b0;
          if (mtb_op == MtbRelease) released_since[mtb_id] <= 1'b1;
        end
      end
      for (int number = 0; number < NumWrappers; number++) begin
        if (mtb_own[number] && !own_prev[number]) begin
          // the drain window after a fall and after reset: 32 cycles
          if (now - own_fall[number] <= MtbDrainCycles || now - reset_end < MtbDrainCycles) begin
            fail($sformatf(
                 "request to %0d %0d cycles after its fall", number, now - own_fall[number]));
          end
          own_rise[number] <= now;
          own_rises[number] <= own_rises[number] + 1;
          first_pending[number] <= 1'b1;
          released_since[number] <= 1'b0;
        end
        if (!mtb_own[number] && own_prev[number]) begin
          own_fall[number] <= now;
          if (own_width_min != 0 && (now - own_rise[number] < own_width_min ||
                                     now - own_rise[number] > own_width_max)) begin
            fail($sformatf("request to %0d lasted %0d cycles", number, now - own_rise[number]));
          end
        end
      end
      own_prev <= mtb_own;
    end
  end

  // lowest and highest word of the test reads and writes to each wrapper since the phase start
  int op_low [NumWrappers];
  int op_high[NumWrappers];

  always @(posedge clk) begin
    if (rst_n && mtb_valid && int'(mtb_id) < NumWrappers &&
        (mtb_op == MtbRead || mtb_op == MtbWrite)) begin
      if (int'(mtb_addr) < op_low[mtb_id]) op_low[mtb_id] <= int'(mtb_addr);
      if (int'(mtb_addr) > op_high[mtb_id]) op_high[mtb_id] <= int'(mtb_addr);
    end
  end

  // cycles from a descriptor read to its answer, and from a release to the acknowledge seen low,
  // at the block's ports
  longint descriptor_issue [NumWrappers];
  bit     descriptor_open  [NumWrappers];
  int     descriptor_cycles[NumWrappers];
  longint release_issue    [NumWrappers];
  bit     release_open     [NumWrappers];
  int     ack_fall_cycles  [NumWrappers];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int number = 0; number < NumWrappers; number++) begin
        descriptor_open[number] <= 1'b0;
        release_open[number] <= 1'b0;
      end
    end else begin
      for (int number = 0; number < NumWrappers; number++) begin
        if (descriptor_open[number] && mtb_rvalid[number]) begin
          descriptor_cycles[number] <= int'(now - descriptor_issue[number]);
          descriptor_open[number]   <= 1'b0;
        end
        if (release_open[number] && !mtb_ack[number]) begin
          ack_fall_cycles[number] <= int'(now - release_issue[number]);
          release_open[number] <= 1'b0;
        end
      end
      if (mtb_valid && int'(mtb_id) < NumWrappers && mtb_op == MtbDescriptor) begin
        descriptor_issue[mtb_id] <= now;
        descriptor_open[mtb_id]  <= 1'b1;
      end
      if (mtb_valid && int'(mtb_id) < NumWrappers && mtb_op == MtbRelease) begin
        release_issue[mtb_id] <= now;
        release_open[mtb_id]  <= 1'b1;
      end
    end
  end

  // reports of the controller, with the engines' reports counted apart
  typedef struct packed {
    err_class_e err_class;
    mem_id_t    mem;
    check_t     syndrome;
  } report_t;

  report_t reports            [$];
  report_t engine_log         [$];
  longint  report_cycles      [$];
  int      engine_reports = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err.valid) begin
        reports.push_back('{err_class: err.err_class, mem: err.mem, syndrome: err.syndrome});
        report_cycles.push_back(now);
        checks++;
        if (err.addr != '0) fail("controller report with an address");
      end
      if (march_err.valid || tte_err.valid) engine_reports++;
      if (march_err.valid) begin
        engine_log.push_back('{err_class: march_err.err_class, mem: march_err.mem,
                             syndrome: check_t'(march_err.addr)});
      end
    end
  end

  // expected reports of a phase, compared as a multiset
  report_t expected[$];

  function automatic void expect_report(err_class_e err_class, int number, check_t syndrome,
                                        int count);
    for (int index = 0; index < count; index++) begin
      expected.push_back('{err_class: err_class, mem: MemIdWrapperBase + mem_id_t'(number),
                         syndrome: syndrome});
    end
  endfunction

  function automatic void compare_reports();
    report_t missing[$];
    report_t extra  [$];
    extra = reports;
    foreach (expected[index]) begin
      int found[$];
      found = extra.find_first_index(item) with (item == expected[index]);
      if (found.size() == 0) begin
        missing.push_back(expected[index]);
      end else begin
        extra.delete(found[0]);
      end
    end
    checks++;
    foreach (missing[index]) begin
      fail($sformatf(
           "report class %0d mem %h syndrome %0d missing",
           missing[index].err_class,
           missing[index].mem,
           missing[index].syndrome
           ));
    end
    foreach (extra[index]) begin
      fail($sformatf(
           "report class %0d mem %h syndrome %0d not expected",
           extra[index].err_class,
           extra[index].mem,
           extra[index].syndrome
           ));
    end
    expected.delete();
    reports.delete();
    report_cycles.delete();
  endfunction

  // register views at the start of a phase, for the deltas
  logic [NumWrappers-1:0][31:0] done_start;
  logic [NumWrappers-1:0][31:0] fails_start;
  logic [NumWrappers-1:0][31:0] errors_start;
  int grants_start[NumWrappers];
  int descriptors_start[NumWrappers];
  int releases_start[NumWrappers];
  int kept_start[NumWrappers];
  int rises_start[NumWrappers];
  int reads_start[NumWrappers];
  int writes_start[NumWrappers];

  function automatic void phase_start(string name);
    phase = name;
    $display("cycle %0d: %s", now, name);
    for (int number = 0; number < NumWrappers; number++) begin
      done_start[number] = wrap.done[number];
      fails_start[number] = wrap.fails[number];
      errors_start[number] = wrap.errors[number];
      grants_start[number] = grants[number];
      descriptors_start[number] = descriptors[number];
      releases_start[number] = releases[number];
      kept_start[number] = releases_kept[number];
      rises_start[number] = own_rises[number];
      reads_start[number] = reads[number];
      writes_start[number] = writes[number];
      op_low[number] = 1 << MtbAddrWidth;
      op_high[number] = -1;
    end
    reports.delete();
    report_cycles.delete();
    expected.delete();
  endfunction

  function automatic int delta_field(logic [31:0] now_word, logic [31:0] start_word, bit high);
    return high ? int'(now_word[31:16]) - int'(start_word[31:16]) :
        int'(now_word[15:0]) - int'(start_word[15:0]);
  endfunction

  function automatic void set_mode(int number, wrap_mode_e mode, int deadline);
    wrap_cfg[number].mode = mode;
    wrap_cfg[number].skip_pause = 1'b1;
    wrap_cfg[number].deadline = 16'(deadline);
  endfunction

  function automatic void knobs_default();
    for (int number = 0; number < NumWrappers; number++) begin
      user_delay[number] = 3 + number;
      user_never[number] = 1'b0;
      bad_descriptor[number] = 1'b0;
      drop_reads[number] = 1'b0;
      descriptor_delay[number] = 0;
      ack_early_after[number] = 0;
      ack_late_hold[number] = 0;
      stray[number] = 1'b0;
      err_pulse[number] = '0;
      stuck_word[number] = -1;
      stuck_bit[number] = 0;
      other_stuck_word[number] = -1;
      other_stuck_bit[number] = 0;
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // every mode off, then the controller idle and every window over
  task automatic settle();
    for (int number = 0; number < NumWrappers; number++) set_mode(number, WrapOff, 0);
    wait_cycles(2);
    while (wrap.busy) @(posedge clk);
    wait_cycles(MtbDrainCycles + 16);
  endtask

  task automatic run_until(string what, int limit, ref bit done_flag);
    longint start;
    start = now;
    while (!done_flag && now - start < limit) @(posedge clk);
    if (!done_flag) fail($sformatf("%s not reached within %0d cycles", what, limit));
  endtask

  // status field of a wrapper
  function automatic logic [31:0] status_of(int number);
    return wrap.status[number];
  endfunction

  // transparent mode on wrapper 1 (two segments) until the grant of the given segment is owned,
  // then a new mode in force in that cycle
  task automatic transparent_mode_change(int segment, wrap_mode_e new_mode);
    int segments;
    int first_word;
    segments   = 1 << (WordsLog2[1] - 6);
    first_word = 64 * segment;
    fill_random(1);
    phase_start($sformatf("mode change in the grant of segment %0d", segment));
    set_mode(1, WrapTransparent, 0);
    while (status_of(1) [15:8] != 8'(segment) && now < CycleLimit) @(posedge clk);
    while (status_of(1) [2:0] != 3'd2 && now < CycleLimit) @(posedge clk);
    phase_start($sformatf("mode change in the grant of segment %0d", segment));
    expect_equal(status_of(1) [15:8], segment, "segment of the owned grant");
    set_mode(1, new_mode, 0);
    while (wrap.busy && now < CycleLimit) @(posedge clk);
    expect_equal(delta_field(wrap.done[1], done_start[1], 0), 1, "segments done by the grant");
    expect_equal(delta_field(wrap.done[1], done_start[1], 1), (segment == segments - 1) ? 1 : 0,
                 "sweeps done by the grant");
    expect_equal(releases_kept[1] - kept_start[1], 1, "the grant's release kept the contents");
    expect_equal(op_low[1], first_word, "lowest word tested by the grant");
    expect_equal(op_high[1], first_word + 63, "highest word tested by the grant");
    expect_equal(wrap.active[1][1:0], WrapTransparent, "mode latched for the grant");
    expect_equal(status_of(1) [15:8], 0, "segment after the grant");
    expect_equal(changed_words(1), 0, "words of 1 changed");
    settle();
    expect_equal(status_of(1) [15:8], 0, "segment after the mode change");
    compare_reports();
  endtask

  // one march grant of a wrapper whose descriptor answer comes the given number of cycles after
  // its issue; an answer in cycle t+32 of a read issued in cycle t is in time, and one in t+33
  // is a response timeout
  task automatic descriptor_answer_at(int number, int cycles);
    phase_start($sformatf("descriptor answer after %0d cycles", cycles));
    descriptor_delay[number]  = cycles - (StagesRequest[number] + 3 + StagesAnswer[number]);
    descriptor_cycles[number] = -1;
    set_mode(number, WrapMarch, 0);
    while (releases[number] - releases_start[number] < 1 && now < CycleLimit) @(posedge clk);
    set_mode(number, WrapOff, 0);
    settle();
    descriptor_delay[number] = 0;
    expect_equal(descriptor_cycles[number], cycles,
                 "cycles from the descriptor read to its answer");
    expect_equal(releases[number] - releases_start[number], 1, "releases");
    expect_equal(releases_kept[number] - kept_start[number], 0, "releases with keep");
    if (cycles <= MtbResponseLimit) begin
      expect_equal(delta_field(wrap.done[number], done_start[number], 0), 1, "tests done");
      expect_equal(delta_field(wrap.done[number], done_start[number], 1), 1, "tests passed");
      expect_equal(delta_field(wrap.errors[number], errors_start[number], 1), 0, "protocol errors");
    end else begin
      expect_report(ErrWrapProtocol, number, WrapErrTimeout, 1);
      expect_equal(delta_field(wrap.done[number], done_start[number], 0), 0, "tests done");
      expect_equal(delta_field(wrap.errors[number], errors_start[number], 1), 1, "protocol errors");
      expect_equal(status_of(number) [19:16], WrapErrTimeout, "last error");
    end
    compare_reports();
  endtask

  // one march grant of a wrapper whose acknowledge falls at its ports the given number of cycles
  // after the release; the limit is 32 cycles, and 32 itself is left out, because the
  // specification counts to the fall seen, which may be read at the ports or one register later
  task automatic ack_fall_at(int number, int cycles);
    phase_start($sformatf("acknowledge falling %0d cycles after the release", cycles));
    ack_late_hold[number]   = cycles - (StagesRequest[number] + 3 + StagesAck[number]);
    ack_fall_cycles[number] = -1;
    set_mode(number, WrapMarch, 0);
    while (releases[number] - releases_start[number] < 1 && now < CycleLimit) @(posedge clk);
    set_mode(number, WrapOff, 0);
    settle();
    ack_late_hold[number] = 0;
    expect_equal(ack_fall_cycles[number], cycles,
                 "cycles from the release to the acknowledge fall");
    expect_equal(releases[number] - releases_start[number], 1, "releases");
    expect_equal(delta_field(wrap.done[number], done_start[number], 0), 1, "tests done");
    expect_equal(delta_field(wrap.done[number], done_start[number], 1), 1, "tests passed");
    if (cycles < MtbAckFallLimit) begin
      expect_equal(delta_field(wrap.errors[number], errors_start[number], 1), 0, "protocol errors");
    end else begin
      expect_report(ErrWrapProtocol, number, WrapErrAckLate, 1);
      expect_equal(delta_field(wrap.errors[number], errors_start[number], 1), 1, "protocol errors");
      expect_equal(status_of(number) [19:16], WrapErrAckLate, "last error");
    end
    compare_reports();
  endtask

  bit reached;

  initial begin
    if ($test$plusargs("no_tte")) use_tte = 1'b0;
    knobs_default();
    for (int number = 0; number < NumWrappers; number++) begin
      set_mode(number, WrapOff, 0);
      own_fall[number] = -1000;
      own_rise[number] = 0;
      own_rises[number] = 0;
      first_pending[number] = 1'b0;
      released_since[number] = 1'b0;
    end
    grant_timeout = 16'd0;
    model_rst_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(4);
    model_rst_n = 1'b1;
    wait_cycles(2);
    rst_n = 1'b1;
    for (int number = 0; number < NumWrappers; number++) fill_random(number);

    // grants in turn: march on 0 and 2, transparent on 1 and 3, one sweep each
    phase_start("grants");
    set_mode(0, WrapMarch, 0);
    set_mode(2, WrapMarch, 0);
    if (use_tte) begin
      set_mode(1, WrapTransparent, 0);
      set_mode(3, WrapTransparent, 0);
    end
    while (!(releases[0] >= 2 && releases[2] >= 2 &&
             (!use_tte || (releases[1] >= 2 && releases[3] >= 2))) && now < 200_000) begin
      @(posedge clk);
    end
    settle();
    foreach (WordsLog2[number]) begin
      int granted;
      granted = grants[number] - grants_start[number];
      if (number == 0 || number == 2 || use_tte) begin
        expect_true(granted >= 2, $sformatf("wrapper %0d granted %0d times", number, granted));
        expect_equal(releases[number] - releases_start[number], granted, $sformatf(
                     "releases of %0d", number));
        expect_equal(descriptors[number] - descriptors_start[number], granted, $sformatf(
                     "descriptor reads of %0d", number));
        expect_equal(delta_field(wrap.done[number], done_start[number], 0), granted, $sformatf(
                     "tests done of %0d", number));
        expect_equal(delta_field(wrap.fails[number], fails_start[number], 0), 0, $sformatf(
                     "failures of %0d", number));
        expect_equal(delta_field(wrap.errors[number], errors_start[number], 1), 0, $sformatf(
                     "protocol errors of %0d", number));
      end
      if (number == 0 || number == 2) begin
        expect_equal(releases_kept[number] - kept_start[number], 0, $sformatf(
                     "march releases of %0d with keep", number));
        expect_equal(delta_field(wrap.done[number], done_start[number], 1), granted, $sformatf(
                     "march tests of %0d passed", number));
        expect_equal(uncleared_words(number), 0, $sformatf("words of %0d not cleared", number));
        expect_equal(status_of(number) [5], 0, $sformatf("last kept of %0d", number));
      end else if (use_tte) begin
        expect_equal(releases_kept[number] - kept_start[number], granted, $sformatf(
                     "transparent releases of %0d with keep", number));
        expect_equal(delta_field(wrap.done[number], done_start[number], 1),
                     granted / (1 << (WordsLog2[number] - 6)), $sformatf("sweeps of %0d", number));
        expect_equal(changed_words(number), 0, $sformatf("words of %0d changed", number));
        expect_equal(status_of(number) [5], 1, $sformatf("last kept of %0d", number));
      end
      expect_equal(status_of(number) [2:0], 0, $sformatf("state of %0d", number));
    end
    // values latched at the last request: march with pauses skipped and no deadline
    expect_equal(wrap.active[0], 32'h5, "latched configuration of wrapper 0");
    if (use_tte) expect_equal(wrap.active[1], 32'h6, "latched configuration of wrapper 1");
    expect_equal(engine_reports, 0, "engine reports of fault-free wrappers");
    compare_reports();

    // a wrong descriptor ends each grant with a release without keep
    phase_start("descriptor");
    bad_descriptor[2] = 1'b1;
    set_mode(2, WrapMarch, 0);
    while (descriptors[2] - descriptors_start[2] < 3 && now < CycleLimit) @(posedge clk);
    settle();
    bad_descriptor[2] = 1'b0;
    begin
      int answered;
      answered = descriptors[2] - descriptors_start[2];
      expect_true(answered >= 3, "descriptor grants");
      expect_report(ErrWrapProtocol, 2, WrapErrDescriptor, answered);
      expect_equal(delta_field(wrap.errors[2], errors_start[2], 1), answered,
                   "protocol errors after wrong descriptors");
      expect_equal(releases[2] - releases_start[2], answered, "releases after wrong descriptors");
      expect_equal(releases_kept[2] - kept_start[2], 0, "releases with keep");
      expect_equal(reads[2] - reads_start[2] + writes[2] - writes_start[2], 0,
                   "test operations after a wrong descriptor");
      expect_equal(delta_field(wrap.done[2], done_start[2], 0), 0, "tests done");
      expect_equal(status_of(2) [19:16], WrapErrDescriptor, "last error");
    end
    compare_reports();

    // grant timeout and withdrawal: the request lasts the timeout, nothing is logged
    phase_start("grant timeout");
    grant_timeout = 16'd40;
    user_never[3] = 1'b1;
    own_width_min = 40;
    own_width_max = 43;
    set_mode(3, WrapMarch, 0);
    while (own_rises[3] - rises_start[3] < 3 && now < CycleLimit) @(posedge clk);
    settle();
    own_width_min = 0;
    user_never[3] = 1'b0;
    expect_equal(delta_field(wrap.errors[3], errors_start[3], 0), own_rises[3] - rises_start[3],
                 "grant timeouts");
    expect_equal(descriptors[3] - descriptors_start[3], 0, "descriptor reads without a grant");
    compare_reports();

    // an acknowledge that arrives after the withdrawal falls in the drain window
    phase_start("late acknowledge");
    user_delay[1] = 36;
    set_mode(1, WrapMarch, 0);
    while (own_rises[1] - rises_start[1] < 3 && now < CycleLimit) @(posedge clk);
    settle();
    user_delay[1] = 4;
    expect_equal(delta_field(wrap.errors[1], errors_start[1], 0), own_rises[1] - rises_start[1],
                 "grant timeouts with a late acknowledge");
    expect_true(grants[1] - grants_start[1] >= 3, "late acknowledges given");
    expect_equal(descriptors[1] - descriptors_start[1], 0,
                 "descriptor reads after a late acknowledge");
    expect_equal(delta_field(wrap.errors[1], errors_start[1], 1), 0, "protocol errors");
    compare_reports();
    grant_timeout = 16'd0;

    // reads that are never answered
    phase_start("response timeout");
    drop_reads[0] = 1'b1;
    set_mode(0, WrapMarch, 0);
    while (grants[0] - grants_start[0] < 2 && now < CycleLimit) @(posedge clk);
    while (wrap.busy) @(posedge clk);
    settle();
    drop_reads[0] = 1'b0;
    begin
      int granted;
      granted = grants[0] - grants_start[0];
      expect_report(ErrWrapProtocol, 0, WrapErrTimeout, granted);
      expect_equal(releases[0] - releases_start[0], granted, "releases after a timeout");
      expect_equal(releases_kept[0] - kept_start[0], 0, "releases with keep");
      expect_equal(delta_field(wrap.done[0], done_start[0], 0), 0, "tests done");
      expect_equal(status_of(0) [19:16], WrapErrTimeout, "last error");
    end
    compare_reports();

    // an answer with nothing outstanding, then one in the drain window
    phase_start("stray answer");
    @(posedge clk);
    stray[2] = 1'b1;
    @(posedge clk);
    stray[2] = 1'b0;
    wait_cycles(20);
    expect_report(ErrWrapProtocol, 2, WrapErrStray, 1);
    grant_timeout = 16'd40;
    user_never[2] = 1'b1;
    set_mode(2, WrapMarch, 0);
    while (!mtb_own[2]) @(posedge clk);
    while (mtb_own[2]) @(posedge clk);
    set_mode(2, WrapOff, 0);
    wait_cycles(4);
    stray[2] = 1'b1;
    @(posedge clk);
    stray[2] = 1'b0;
    settle();
    user_never[2] = 1'b0;
    grant_timeout = 16'd0;
    expect_equal(delta_field(wrap.errors[2], errors_start[2], 1), 1, "protocol errors");
    compare_reports();

    // the user drops the acknowledge in mid-test
    phase_start("acknowledge early");
    ack_early_after[2] = 30;
    set_mode(2, WrapMarch, 0);
    while (grants[2] - grants_start[2] < 2 && now < CycleLimit) @(posedge clk);
    while (wrap.busy) @(posedge clk);
    settle();
    ack_early_after[2] = 0;
    begin
      int granted;
      granted = grants[2] - grants_start[2];
      expect_report(ErrWrapProtocol, 2, WrapErrAckEarly, granted);
      expect_equal(delta_field(wrap.done[2], done_start[2], 0), 0, "tests done");
    end
    compare_reports();

    // the acknowledge stays up after the release; the test itself completed
    phase_start("acknowledge late");
    ack_late_hold[2] = 60;
    set_mode(2, WrapMarch, 0);
    while (releases[2] - releases_start[2] < 1 && now < CycleLimit) @(posedge clk);
    set_mode(2, WrapOff, 0);
    while (wrap.busy) @(posedge clk);
    settle();
    ack_late_hold[2] = 0;
    expect_report(ErrWrapProtocol, 2, WrapErrAckLate, 1);
    expect_equal(delta_field(wrap.done[2], done_start[2], 0), 1, "tests done");
    expect_equal(status_of(2) [19:16], WrapErrAckLate, "last error");
    compare_reports();

    // answers and acknowledge falls on either side of their limits
    descriptor_answer_at(0, MtbResponseLimit);
    descriptor_answer_at(0, MtbResponseLimit + 1);
    ack_fall_at(2, MtbAckFallLimit - 1);
    ack_fall_at(2, MtbAckFallLimit + 1);

    // error reports of every wrapper reaching the block in one cycle
    phase_start("errors at once");
    begin
      longint target;
      target = now + 10;
      while (now < target + 8) begin
        for (int number = 0; number < NumWrappers; number++) begin
          // the model registers its report, then the stages
          err_pulse[number] = (now == target - 1 - StagesError[number]) ?
              {1'b1, number == 1 || number == 3} : '0;
        end
        @(posedge clk);
      end
      for (int number = 0; number < NumWrappers; number++) err_pulse[number] = '0;
      wait_cycles(20);
      for (int number = 0; number < NumWrappers; number++) begin
        expect_report(ErrWrapRead, number, '0, 1);
        expect_equal(delta_field(wrap.fails[number], fails_start[number], 1), 1, $sformatf(
                     "read errors of %0d", number));
      end
      expect_report(ErrWrapProtocol, 1, WrapErrOwnedAccess, 1);
      expect_report(ErrWrapProtocol, 3, WrapErrOwnedAccess, 1);
      // one a cycle, and each kind within three cycles of the first report
      expect_equal(report_cycles.size(), 6, "reports");
      if (report_cycles.size() == 6) begin
        expect_equal(report_cycles[5] - report_cycles[0], 5, "cycles of the six reports");
        expect_true(
            (reports[0].err_class == ErrWrapProtocol ||
                     reports[1].err_class == ErrWrapProtocol ||
                     reports[2].err_class == ErrWrapProtocol) &&
                    (reports[0].err_class == ErrWrapRead || reports[1].err_class == ErrWrapRead ||
                     reports[2].err_class == ErrWrapRead),
            "both kinds within three reports");
      end
    end
    compare_reports();

    // an access-while-owned report during a grant ends the test
    phase_start("owned access");
    set_mode(0, WrapMarch, 0);
    while (reads[0] - reads_start[0] < 20 && now < CycleLimit) @(posedge clk);
    err_pulse[0] = 2'b01;
    @(posedge clk);
    err_pulse[0] = '0;
    set_mode(0, WrapOff, 0);
    while (wrap.busy) @(posedge clk);
    settle();
    expect_report(ErrWrapProtocol, 0, WrapErrOwnedAccess, 1);
    expect_equal(delta_field(wrap.done[0], done_start[0], 0), 0, "tests done");
    expect_equal(releases[0] - releases_start[0], 1, "releases");
    expect_equal(releases_kept[0] - kept_start[0], 0, "releases with keep");
    compare_reports();

    // a user that never grants: overdue once, between one and two units of a two-unit deadline
    phase_start("overdue");
    grant_timeout = 16'd40;
    user_never[3] = 1'b1;
    set_mode(3, WrapMarch, 2);
    begin
      longint start;
      start = now;
      while (reports.size() == 0 && now - start < 3000) @(posedge clk);
      expect_true(reports.size() == 1, "overdue report");
      if (reports.size() == 1) begin
        expect_true(now - start >= 1024 && now - start <= 2048 + 8, $sformatf(
                    "overdue after %0d cycles", now - start));
      end
      expect_equal(status_of(3) [3], 1, "overdue bit");
      wait_cycles(2200);
      expect_equal(status_of(3) [3], 1, "overdue bit held");
    end
    settle();
    expect_equal(status_of(3) [3], 0, "overdue bit after the mode change");
    user_never[3] = 1'b0;
    grant_timeout = 16'd0;
    expect_report(ErrWrapOverdue, 3, '0, 1);
    compare_reports();

    // stuck bits in two words found by the march through the bus: the engine reports both words
    // of its fail log, in the order of the ascending read element that finds them, and the last
    // one reported is the last failing word
    phase_start("march failure");
    engine_log.delete();
    stuck_word[2] = 37;
    stuck_bit[2] = 5;
    other_stuck_word[2] = 12;
    other_stuck_bit[2] = 3;
    set_mode(2, WrapMarch, 0);
    while (releases[2] - releases_start[2] < 1 && now < CycleLimit) @(posedge clk);
    settle();
    stuck_word[2] = -1;
    other_stuck_word[2] = -1;
    expect_equal(delta_field(wrap.done[2], done_start[2], 0), 1, "tests done");
    expect_equal(delta_field(wrap.done[2], done_start[2], 1), 0, "tests passed");
    expect_equal(delta_field(wrap.fails[2], fails_start[2], 0), 1, "tests failed");
    expect_equal(status_of(2) [4], 1, "last failed");
    expect_equal(wrap.last_fail[2], {1'b1, 19'd0, 12'd37}, "last failing word");
    expect_equal(engine_log.size(), 2, "march fail reports");
    if (engine_log.size() == 2) begin
      expect_true(
          engine_log[0].err_class == ErrMarchFail &&
                  engine_log[0].mem == MemIdWrapperBase + 2 && engine_log[0].syndrome == 12,
          "first march fail report of word 12 of wrapper 2");
      expect_true(
          engine_log[1].err_class == ErrMarchFail &&
                  engine_log[1].mem == MemIdWrapperBase + 2 && engine_log[1].syndrome == 37,
          "second march fail report of word 37 of wrapper 2");
    end
    compare_reports();

    // a transparent segment ended by a protocol error is taken again
    if (use_tte) begin
      phase_start("segment abort");
      begin
        logic [7:0] segment_before;
        segment_before = status_of(1) [15:8];
        ack_early_after[1] = 40;
        set_mode(1, WrapTransparent, 0);
        while (grants[1] - grants_start[1] < 2 && now < CycleLimit) @(posedge clk);
        while (wrap.busy) @(posedge clk);
        ack_early_after[1] = 0;
        wait_cycles(2);
        expect_report(ErrWrapProtocol, 1, WrapErrAckEarly, grants[1] - grants_start[1]);
        expect_equal(status_of(1) [15:8], segment_before, "segment after aborted segments");
        expect_equal(delta_field(wrap.done[1], done_start[1], 0), 0, "segments done");
        expect_equal(status_of(1) [5], 0, "last kept after an abort");
        while (releases_kept[1] - kept_start[1] < 1 && now < CycleLimit) @(posedge clk);
        expect_equal(status_of(1) [15:8], 1, "segment after the first kept segment");
        set_mode(1, WrapOff, 0);
        while (wrap.busy) @(posedge clk);
        // the mode in force is off now, so the segment number returns to 0
        expect_equal(delta_field(wrap.done[1], done_start[1], 0), releases_kept[1] - kept_start[1],
                     "segments done after the abort");
        expect_equal(status_of(1) [15:8], 0, "segment after the mode change");
        expect_equal(status_of(1) [5], 1, "last kept");
        settle();
      end
      compare_reports();
    end

    // a mode change committed while a transparent grant is owned: the grant completes on its own
    // segment, and the segment number returns to 0 for the next grant
    if (use_tte) begin
      transparent_mode_change(1, WrapOff);
      transparent_mode_change(0, WrapMarch);
    end

    // block reset with reads in flight: the answers fall in the drain window after the reset
    phase_start("block reset");
    set_mode(0, WrapMarch, 0);
    while (reads[0] - reads_start[0] < 40 && now < CycleLimit) @(posedge clk);
    rst_n = 1'b0;
    set_mode(0, WrapOff, 0);
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(3);
    expect_equal(status_of(0) [2:0], 4, "drain state after reset");
    wait_cycles(100);
    expect_equal(wrap.errors[0], 0, "errors after reset");
    compare_reports();

    if (errors == 0 && checks > 100) begin
      $display("PASS tb_wrap_test (%0d checks, %0d cycles)", checks, now);
      $finish;
    end else begin
      $display("FAIL tb_wrap_test: %0d mismatches, %0d checks", errors, checks);
      $fatal(1, "tb_wrap_test failed");
    end
  end

  initial begin
    wait (now >= CycleLimit);
    $display("FAIL tb_wrap_test: watchdog at cycle %0d in %s", now, phase);
    $fatal(1, "watchdog");
  end
endmodule
