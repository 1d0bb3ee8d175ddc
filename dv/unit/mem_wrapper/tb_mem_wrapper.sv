module tb_mem_wrapper;
  import pcs_pkg::*;
  import pcs_sram_fault_pkg::*;

  // 256 x 33 stored bits, over the flop limit, so the array is the memory cell model
  localparam int unsigned Words = 256;
  localparam int unsigned Width = 32;
  localparam int unsigned RowWords = 16;
  localparam int unsigned Number = 5;
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned StoreWidth = Width + 1;
  localparam mem_id_t MemId = MemIdWrapperBase + mem_id_t'(Number);
  localparam int unsigned RandomCycles = 40_000;
  localparam longint CycleLimit = 200_000;
  localparam int ErrorLimit = 20;

  typedef logic [Width-1:0] data_t;
  typedef logic [StoreWidth-1:0] store_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef enum int {
    PhaseWait,
    PhaseIdle,
    PhaseGrant
  } phase_e;

  logic clk = 1'b0;
  logic rst_n;
  longint now = 0;
  int errors = 0;
  longint checks = 0;
  string case_name = "reset";

  always #5 clk = ~clk;

  always @(posedge clk) begin
    now <= now + 1;
    if (now > CycleLimit) begin
      $display("FAIL tb_mem_wrapper: watchdog after %0d cycles", now);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("mismatch at cycle %0d, %s: %s", now, case_name, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL tb_mem_wrapper: %0d mismatches", errors);
      $fatal(1, "tb_mem_wrapper stopped");
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // device under test
  logic rd_en;
  addr_t rd_addr;
  data_t rd_data;
  logic rd_error;
  logic wr_en;
  addr_t wr_addr;
  data_t wr_data;
  logic test_req;
  logic test_ack;
  logic owned;
  logic lost;
  logic lost_clear;
  logic bus_valid;
  mtb_id_t bus_id;
  mtb_op_e bus_op;
  mtb_addr_t bus_addr;
  mtb_data_t bus_wdata;
  logic bus_keep;
  logic bus_own;
  logic bus_ack;
  logic bus_rvalid;
  mtb_data_t bus_rdata;
  mtb_err_t bus_err;

  pcs_mem_wrapper #(
      .Words   (Words),
      .Width   (Width),
      .RowWords(RowWords),
      .Number  (Number)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rd_en_i     (rd_en),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (rd_data),
      .rd_error_o  (rd_error),
      .wr_en_i     (wr_en),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .test_req_o  (test_req),
      .test_ack_i  (test_ack),
      .owned_o     (owned),
      .lost_o      (lost),
      .lost_clear_i(lost_clear),
      .mtb_valid_i (bus_valid),
      .mtb_id_i    (bus_id),
      .mtb_op_i    (bus_op),
      .mtb_addr_i  (bus_addr),
      .mtb_wdata_i (bus_wdata),
      .mtb_keep_i  (bus_keep),
      .mtb_own_i   (bus_own),
      .mtb_ack_o   (bus_ack),
      .mtb_rvalid_o(bus_rvalid),
      .mtb_rdata_o (bus_rdata),
      .mtb_err_o   (bus_err)
  );

  // a second wrapper on the same request bus, small enough for the flop array
  localparam int unsigned SmallWords = 64;
  localparam int unsigned SmallWidth = 48;
  localparam int unsigned SmallRowWords = 8;
  localparam int unsigned SmallNumber = 3;

  typedef logic [SmallWidth-1:0] small_data_t;
  typedef logic [$clog2(SmallWords)-1:0] small_addr_t;

  logic s_rd_en;
  small_addr_t s_rd_addr;
  small_data_t s_rd_data;
  logic s_rd_error;
  logic s_wr_en;
  small_addr_t s_wr_addr;
  small_data_t s_wr_data;
  logic s_test_req;
  logic s_test_ack;
  logic s_owned;
  logic s_lost;
  logic s_lost_clear;
  logic s_own;
  logic s_ack;
  logic s_rvalid;
  mtb_data_t s_rdata;
  mtb_err_t s_err;

  pcs_mem_wrapper #(
      .Words   (SmallWords),
      .Width   (SmallWidth),
      .RowWords(SmallRowWords),
      .Number  (SmallNumber)
  ) dut_small (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rd_en_i     (s_rd_en),
      .rd_addr_i   (s_rd_addr),
      .rd_data_o   (s_rd_data),
      .rd_error_o  (s_rd_error),
      .wr_en_i     (s_wr_en),
      .wr_addr_i   (s_wr_addr),
      .wr_data_i   (s_wr_data),
      .test_req_o  (s_test_req),
      .test_ack_i  (s_test_ack),
      .owned_o     (s_owned),
      .lost_o      (s_lost),
      .lost_clear_i(s_lost_clear),
      .mtb_valid_i (bus_valid),
      .mtb_id_i    (bus_id),
      .mtb_op_i    (bus_op),
      .mtb_addr_i  (bus_addr),
      .mtb_wdata_i (bus_wdata),
      .mtb_keep_i  (bus_keep),
      .mtb_own_i   (s_own),
      .mtb_ack_o   (s_ack),
      .mtb_rvalid_o(s_rvalid),
      .mtb_rdata_o (s_rdata),
      .mtb_err_o   (s_err)
  );

  // reference model, stepped at every rising edge from the inputs of the ending cycle; its
  // registers hold the values of the cycle that follows
  bit m_ready = 0;
  store_t m_mem[Words];
  bit m_own;
  bit m_valid;
  mtb_id_t m_id;
  mtb_op_e m_op;
  mtb_addr_t m_addr;
  mtb_data_t m_wdata;
  bit m_keep;
  phase_e m_phase;
  bit m_req;
  bit m_owned;
  bit m_written;
  bit m_lost;
  bit m_user_read;
  bit m_user_check;
  bit m_user_blocked;
  data_t m_user_data;
  bit m_user_error;
  bit m_stage_valid;
  mtb_data_t m_stage_data;
  bit m_ack;
  bit m_rvalid;
  mtb_data_t m_rdata;
  mtb_err_t m_err;

  // event counts, so that the run shows it reached every case
  int n_grants = 0;
  int n_keep = 0;
  int n_lost_release = 0;
  int n_lost_exit = 0;
  int n_responses = 0;
  int n_blocked = 0;
  int n_read_errors = 0;
  int n_resets = 0;
  int n_collisions = 0;

  function automatic mtb_data_t descriptor();
    mtb_data_t value;
    value = '0;
    value[3:0] = 4'($clog2(Words));
    value[10:4] = 7'(Width);
    value[14:11] = 4'($clog2(RowWords));
    value[17:15] = 3'(Number);
    value[18] = 1'b1;
    return value;
  endfunction

  function automatic bit parity_of_address(int unsigned addr);
    return ^addr_t'(addr);
  endfunction

  function automatic store_t user_word(data_t data, int unsigned addr);
    return {(^data) ^ parity_of_address(addr), data};
  endfunction

  function automatic void model_reset();
    m_own = 1;
    m_valid = 0;
    m_phase = PhaseWait;
    m_req = 0;
    m_owned = 0;
    m_written = 0;
    m_lost = 1;
    m_user_read = 0;
    m_user_check = 0;
    m_user_blocked = 0;
    m_user_error = 0;
    m_stage_valid = 0;
    m_ack = 0;
    m_rvalid = 0;
    m_rdata = '0;
    m_err = '0;
  endfunction

  function automatic void model_step();
    bit addressed;
    bit do_read;
    bit do_write;
    bit do_descriptor;
    bit do_release;
    bit owned_next;
    bit leave;
    bit lost_set;
    int unsigned test_word;
    phase_e phase_next;
    store_t read_word;

    if (!rst_n) begin
      model_reset();
      return;
    end

    addressed = m_owned && m_valid && m_id == mtb_id_t'(Number);
    do_read = addressed && m_op == MtbRead;
    do_write = addressed && m_op == MtbWrite;
    do_descriptor = addressed && m_op == MtbDescriptor;
    do_release = addressed && m_op == MtbRelease;
    test_word = int'(m_addr) % Words;

    // ownership: the request to the user rises with the acknowledge low, owned follows one
    // cycle after both are high, and every end of a grant takes effect in the next cycle
    phase_next = m_phase;
    case (m_phase)
      PhaseWait: if (!m_own) phase_next = PhaseIdle;
      PhaseIdle: if (m_own && !test_ack) phase_next = PhaseGrant;
      default: begin
        if (!m_own) phase_next = PhaseIdle;
        else if (do_release || (m_owned && !test_ack)) phase_next = PhaseWait;
      end
    endcase
    owned_next = m_phase == PhaseGrant && phase_next == PhaseGrant && test_ack;
    leave = m_owned && !owned_next && !(do_release && m_keep);
    lost_set = (do_release && !m_keep) || (leave && (m_written || do_write));
    if (do_release && !m_keep) n_lost_release++;
    if (leave && !do_release && (m_written || do_write)) n_lost_exit++;
    if (do_release && m_keep) n_keep++;
    if (owned_next && !m_owned) n_grants++;

    // output register
    m_rvalid = m_stage_valid;
    m_rdata = m_stage_valid ? m_stage_data : '0;
    m_err[MtbErrOwnedAccess] = m_owned && (rd_en || wr_en);
    m_err[MtbErrReadCheck] = m_user_check && m_user_error;
    if (m_err[MtbErrOwnedAccess]) n_blocked++;
    if (m_err[MtbErrReadCheck]) n_read_errors++;

    // array: reads see the contents before this cycle's write, and a read that meets a write
    // of the same word returns undefined data without a check
    m_stage_valid = do_read || do_descriptor;
    m_stage_data  = do_descriptor ? descriptor() : mtb_data_t'(m_mem[test_word]);
    if (m_stage_valid) n_responses++;
    m_user_read = rd_en && !m_owned;
    m_user_blocked = rd_en && m_owned;
    m_user_check = m_user_read && !(wr_en && wr_addr == rd_addr);
    if (m_user_read && !m_user_check) n_collisions++;
    if (m_user_read) begin
      read_word = m_mem[rd_addr];
      m_user_data = read_word[Width-1:0];
      m_user_error = (^read_word) ^ parity_of_address(rd_addr);
    end else begin
      m_user_data  = '0;
      m_user_error = 0;
    end
    if (do_write) m_mem[test_word] = m_wdata[StoreWidth-1:0];
    if (wr_en && !m_owned) m_mem[wr_addr] = user_word(wr_data, wr_addr);

    m_written = owned_next && (m_written || do_write);
    m_lost = lost_set || (m_lost && !lost_clear);
    m_owned = owned_next;
    m_ack = owned_next;
    m_phase = phase_next;
    m_req = phase_next == PhaseGrant;

    // bus input register
    m_own = bus_own;
    m_valid = bus_valid;
    m_id = bus_id;
    m_op = bus_op;
    m_addr = bus_addr;
    m_wdata = bus_wdata;
    m_keep = bus_keep;
  endfunction

  always @(posedge clk) begin
    if (m_ready) model_step();
  end

  // outputs against the model in the middle of every cycle, after the inputs have settled
  always @(negedge clk) begin
    if (m_ready && rst_n) begin
      checks++;
      if (test_req !== m_req) fail($sformatf("test_req %b, expected %b", test_req, m_req));
      if (owned !== m_owned) fail($sformatf("owned %b, expected %b", owned, m_owned));
      if (lost !== m_lost) fail($sformatf("lost %b, expected %b", lost, m_lost));
      if (bus_ack !== m_ack) fail($sformatf("mtb_ack %b, expected %b", bus_ack, m_ack));
      if (bus_rvalid !== m_rvalid) begin
        fail($sformatf("mtb_rvalid %b, expected %b", bus_rvalid, m_rvalid));
      end else if (m_rvalid && bus_rdata !== m_rdata) begin
        fail($sformatf("mtb_rdata %h, expected %h", bus_rdata, m_rdata));
      end
      if (bus_err !== m_err) fail($sformatf("mtb_err %b, expected %b", bus_err, m_err));
      if (rd_error !== (m_user_check && m_user_error)) begin
        fail($sformatf("rd_error %b, expected %b", rd_error, m_user_check && m_user_error));
      end
      if ((m_user_check || m_user_blocked) && rd_data !== m_user_data) begin
        fail($sformatf("rd_data %h, expected %h", rd_data, m_user_data));
      end
    end
  end

  // stimulus, set shortly after each rising edge and taken at the next one
  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #2;
      bus_valid = 0;
      rd_en = 0;
      wr_en = 0;
      lost_clear = 0;
    end
  endtask

  task automatic bus_send(mtb_op_e op, int unsigned addr = 0, mtb_data_t wdata = '0, bit keep = 0,
                          int unsigned id = Number);
    bus_valid = 1;
    bus_op = op;
    bus_addr = mtb_addr_t'(addr);
    bus_wdata = wdata;
    bus_keep = keep;
    bus_id = mtb_id_t'(id);
    step();
  endtask

  task automatic user_write(int unsigned addr, data_t data);
    wr_en   = 1;
    wr_addr = addr_t'(addr);
    wr_data = data;
    step();
  endtask

  task automatic user_read(int unsigned addr);
    rd_en   = 1;
    rd_addr = addr_t'(addr);
    step();
  endtask

  // waits for the response of the last operation and returns it
  task automatic bus_response(output mtb_data_t data);
    int waited = 0;
    @(negedge clk);
    while (!bus_rvalid && waited < 8) begin
      step();
      @(negedge clk);
      waited++;
    end
    expect_true(bus_rvalid, "no response");
    data = bus_rdata;
    step();
  endtask

  task automatic wrapper_reset(int cycles = 1);
    rst_n = 0;
    n_resets++;
    step(cycles);
    rst_n = 1;
  endtask

  // the block asks, the user acknowledges in the cycle after the request, and the grant is
  // owned once both are seen
  task automatic grant();
    bus_own = 1;
    wait_request("request to the user");
    test_ack = 1;
    step();
    expect_true(owned, "owned after the acknowledge");
    step(2);
    expect_true(bus_ack, "mtb_ack after the grant");
  endtask

  task automatic finish_release(bit keep);
    bus_send(MtbRelease, 0, '0, keep);
    step(2);
    expect_true(!bus_ack && !test_req && !owned, "released");
    test_ack = 0;
    bus_own  = 0;
    step(2);
  endtask

  task automatic wait_request(string what);
    int waited = 0;
    while (test_req !== 1'b1 && waited < 8) begin
      step();
      waited++;
    end
    expect_true(test_req === 1'b1, what);
  endtask

  function automatic data_t random_data();
    return data_t'({$urandom, $urandom});
  endfunction

  // directed cases

  task automatic case_user_only();
    data_t data;
    case_name = "user before any grant";
    expect_true(lost, "lost set by reset");
    lost_clear = 1;
    step();
    expect_true(!lost, "lost cleared by the user");
    for (int word = 0; word < 8; word++) user_write(word, data_t'(32'h1000_0000 + word * 3));
    for (int word = 0; word < 8; word++) begin
      user_read(word);
      @(negedge clk);
      expect_true(rd_data == data_t'(32'h1000_0000 + word * 3) && !rd_error, "user read back");
    end
    step(2);
  endtask

  task automatic case_grant_keep();
    mtb_data_t answer;
    case_name = "grant, descriptor, reads, writes, release with keep";
    bus_own   = 1;
    wait_request("request to the user");
    // user writes between request and acknowledge are performed
    user_write(20, 32'hcafe_0020);
    user_write(21, 32'hcafe_0021);
    test_ack = 1;
    step();
    expect_true(owned, "owned");
    bus_send(MtbDescriptor);
    bus_response(answer);
    expect_true(answer == descriptor(), $sformatf("descriptor %h", answer));
    bus_send(MtbRead, 20);
    bus_response(answer);
    expect_true(answer == mtb_data_t'(user_word(32'hcafe_0020, 20)), "test read of a user word");
    // back-to-back operations, responses in order
    bus_send(MtbWrite, 30, mtb_data_t'({1'b1, 32'h5555_aaaa}));
    bus_send(MtbRead, 21);
    bus_send(MtbDescriptor);
    bus_send(MtbRead, 30);
    bus_send(MtbRead, 20, '0, 0, (Number + 1) % 8);
    step(4);
    expect_true(!lost, "lost clear while owned");
    finish_release(1);
    expect_true(!lost, "lost clear after a release with keep");
    user_read(30);
    @(negedge clk);
    expect_true(rd_data == 32'h5555_aaaa && rd_error == (1 ^ (^32'h5555_aaaa) ^ parity_of_address(30
                )), "user read of a test write");
    user_read(20);
    @(negedge clk);
    expect_true(rd_data == 32'hcafe_0020 && !rd_error, "user write before the acknowledge kept");
    step();
  endtask

  task automatic case_release_lost();
    case_name = "release without keep";
    grant();
    bus_send(MtbRead, 3);
    finish_release(0);
    expect_true(lost, "lost after a release without keep");
    lost_clear = 1;
    step();
    // test operations after the release are ignored until the next grant
    case_name = "operations after the release";
    grant();
    bus_send(MtbRelease, 0, '0, 1);
    bus_send(MtbWrite, 40, mtb_data_t'(33'h1_0000_0000));
    bus_send(MtbRead, 40);
    step(4);
    expect_true(!bus_rvalid && !lost, "nothing performed after the release");
    test_ack = 0;
    bus_own  = 0;
    step(2);
  endtask

  task automatic case_withdrawal();
    case_name = "withdrawal and late acknowledge";
    bus_own   = 1;
    wait_request("request to the user");
    step(3);
    bus_own = 0;
    step(3);
    expect_true(!test_req, "request dropped on withdrawal");
    // the late acknowledge arrives and is still high when the block asks again
    test_ack = 1;
    step(2);
    bus_own = 1;
    bus_send(MtbWrite, 50, '0);
    step(6);
    expect_true(!test_req && !owned && !bus_ack, "stale acknowledge starts nothing");
    test_ack = 0;
    wait_request("request once the acknowledge is low");
    test_ack = 1;
    step();
    expect_true(owned, "owned after a fresh acknowledge");
    // withdrawn while owned after a test write
    bus_send(MtbWrite, 51, '0);
    bus_own = 0;
    step();
    expect_true(owned, "owned until the low request is registered");
    step();
    expect_true(!owned && lost, "lost with the end of ownership after a withdrawal");
    test_ack   = 0;
    lost_clear = 1;
    step(2);
  endtask

  task automatic case_ack_dropped();
    case_name  = "acknowledge dropped in mid-test";
    lost_clear = 1;
    step();
    grant();
    bus_send(MtbWrite, 60, mtb_data_t'(33'h0_1234_5678));
    step();
    test_ack = 0;
    step();
    // user read in the next cycle is performed
    user_read(61);
    @(negedge clk);
    expect_true(!owned && lost, "array back and lost after the drop");
    expect_true(bus_err == '0, "read after the drop not reported");
    // a new acknowledge while the block still asks gives no second grant
    test_ack = 1;
    bus_send(MtbRead, 60);
    step(4);
    expect_true(!owned && !bus_rvalid && !bus_ack, "no grant until the request falls");
    test_ack = 0;
    bus_own  = 0;
    step(3);
  endtask

  task automatic case_owned_access();
    mtb_data_t answer;
    case_name = "user access while owned";
    user_write(70, 32'h0000_7070);
    grant();
    wr_en   = 1;
    wr_addr = 70;
    wr_data = 32'hdead_dead;
    rd_en   = 1;
    rd_addr = 70;
    step();
    @(negedge clk);
    expect_true(bus_err[MtbErrOwnedAccess] && rd_data == '0 && !rd_error, "access while owned");
    step();
    bus_send(MtbRead, 70);
    bus_response(answer);
    expect_true(answer == mtb_data_t'(user_word(32'h0000_7070, 70)), "blocked write not performed");
    finish_release(1);
  endtask

  task automatic case_read_check();
    case_name = "functional read check";
    user_write(80, 32'h0f0f_0f0f);
    step();
    sram_flip(MemId, 80, sram_word_t'(1) << 7);
    m_mem[80][7] = !m_mem[80][7];
    user_read(80);
    @(negedge clk);
    expect_true(rd_error && rd_data == 32'h0f0f_0f8f, "read check failure flagged");
    step();
    @(negedge clk);
    expect_true(bus_err[MtbErrReadCheck], "read check failure reported");
    step();
    @(negedge clk);
    expect_true(!bus_err[MtbErrReadCheck], "one-cycle report");
    // the check bit alone
    sram_flip(MemId, 80, sram_word_t'(1) << Width);
    m_mem[80][Width] = !m_mem[80][Width];
    sram_flip(MemId, 80, sram_word_t'(1) << 7);
    m_mem[80][7] = !m_mem[80][7];
    user_read(80);
    @(negedge clk);
    expect_true(rd_error && rd_data == 32'h0f0f_0f0f, "check bit failure flagged");
    step();
  endtask

  // reset in each handshake state, then a user read in the first cycle after it
  task automatic reset_then_read(string state_name);
    case_name = {"wrapper reset ", state_name};
    wrapper_reset(1 + $urandom_range(1));
    user_read(90);
    @(negedge clk);
    expect_true(!owned && !test_req && lost && rd_data == 32'h0000_9090 && !rd_error,
                "read after reset");
    step();
  endtask

  task automatic case_resets();
    user_write(90, 32'h0000_9090);
    step();
    reset_then_read("idle");
    // request seen, not yet acknowledged
    bus_own = 1;
    step(4);
    reset_then_read("requested");
    // the request is still high after the reset, so it is ignored until it falls
    step(6);
    expect_true(!test_req, "request before reset ignored");
    bus_own = 0;
    step(3);
    bus_own = 1;
    wait_request("request after the request fell");
    test_ack = 1;
    step(2);
    bus_send(MtbWrite, 91, '0);
    reset_then_read("owned");
    test_ack = 0;
    bus_own  = 0;
    step(3);
    grant();
    bus_send(MtbRelease, 0, '0, 1);
    step();
    reset_then_read("released");
    test_ack = 0;
    bus_own  = 0;
    step(3);
    grant();
    reset_then_read("owned, acknowledge held");
    bus_send(MtbRead, 90);
    step(4);
    expect_true(!bus_rvalid, "operations after a reset ignored");
    test_ack = 0;
    bus_own  = 0;
    step(3);
    lost_clear = 1;
    step();
  endtask

  function automatic small_data_t small_pattern(int unsigned word);
    return small_data_t'({32'h5a00_0000 + word * 32'h0101_0101, 16'h3c00 + 16'(word)});
  endfunction

  function automatic logic [SmallWidth:0] small_word(small_data_t data, int unsigned addr);
    return {(^data) ^ (^small_addr_t'(addr)), data};
  endfunction

  // the flop array, its own number and descriptor, and operations for one wrapper that the
  // other ignores while both see the same request bus
  task automatic case_small();
    mtb_data_t expected;
    mtb_data_t raw;
    case_name = "second wrapper";
    expect_true(s_lost && !s_test_req && !s_owned, "second wrapper out of reset");
    s_lost_clear = 1;
    step();
    s_lost_clear = 0;
    for (int word = 0; word < 8; word++) begin
      s_wr_en   = 1;
      s_wr_addr = small_addr_t'(word);
      s_wr_data = small_pattern(word);
      step();
      s_wr_en = 0;
    end
    for (int word = 0; word < 8; word++) begin
      s_rd_en   = 1;
      s_rd_addr = small_addr_t'(word);
      step();
      s_rd_en = 0;
      @(negedge clk);
      expect_true(s_rd_data == small_pattern(word) && !s_rd_error, "second wrapper read back");
    end

    s_own = 1;
    for (int waited = 0; waited < 8 && !s_test_req; waited++) step();
    expect_true(s_test_req && !test_req, "request to the second wrapper's user only");
    s_test_ack = 1;
    step();
    expect_true(s_owned && !owned, "second wrapper owned");
    expected = '0;
    expected[3:0] = 4'($clog2(SmallWords));
    expected[10:4] = 7'(SmallWidth);
    expected[14:11] = 4'($clog2(SmallRowWords));
    expected[17:15] = 3'(SmallNumber);
    expected[18] = 1'b1;
    bus_send(MtbDescriptor, 0, '0, 0, SmallNumber);
    step(2);
    @(negedge clk);
    expect_true(s_rvalid && s_rdata == expected && !bus_rvalid, "second wrapper's descriptor");
    step();
    bus_send(MtbRead, 2, '0, 0, SmallNumber);
    step(2);
    @(negedge clk);
    expect_true(s_rvalid && s_rdata == mtb_data_t'(small_word(small_pattern(2), 2)),
                "raw test read of the flop array");
    step();
    // a raw write with the check bit inverted, then a release with keep
    raw = mtb_data_t'(small_word(48'h1234_5678_9abc, 3));
    raw[SmallWidth] = !raw[SmallWidth];
    bus_send(MtbWrite, 3, raw, 0, SmallNumber);
    bus_send(MtbRelease, 0, '0, 1, SmallNumber);
    step(2);
    expect_true(!s_owned && !s_test_req && !s_ack && !s_lost, "second wrapper released with keep");
    s_test_ack = 0;
    s_own = 0;
    step();
    s_rd_en   = 1;
    s_rd_addr = 3;
    step();
    s_rd_en = 0;
    @(negedge clk);
    expect_true(s_rd_data == 48'h1234_5678_9abc && s_rd_error, "check bit written raw");
    step();
    @(negedge clk);
    expect_true(s_err == 2'b10, "second wrapper reports the read check failure");
    step(2);
  endtask

  // free traffic against the model: both sides break the protocol now and then
  task automatic case_random();
    case_name = "random traffic";
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      if ($urandom_range(39) == 0) bus_own = !bus_own;
      if (test_req && !test_ack && $urandom_range(3) == 0) test_ack = 1;
      else if (!test_req && test_ack && $urandom_range(3) == 0) test_ack = 0;
      else if ($urandom_range(299) == 0) test_ack = !test_ack;
      bus_valid = $urandom_range(1);
      bus_op = mtb_op_e'($urandom_range(3) == 3 && $urandom_range(7) != 0 ? 0 : $urandom_range(3));
      bus_id = $urandom_range(4) == 0 ? mtb_id_t'($urandom) : mtb_id_t'(Number);
      bus_addr = $urandom_range(15) == 0 ? mtb_addr_t'($urandom) : mtb_addr_t'($urandom_range(31));
      bus_wdata = mtb_data_t'({$urandom, $urandom, $urandom});
      bus_keep = $urandom_range(1);
      rd_en = $urandom_range(2) == 0;
      rd_addr = addr_t'($urandom_range(31));
      wr_en = $urandom_range(3) == 0;
      wr_addr = addr_t'($urandom_range(31));
      if (rd_en && wr_en && rd_addr == wr_addr && $urandom_range(1) != 0) wr_addr = wr_addr + 1'b1;
      wr_data = random_data();
      lost_clear = $urandom_range(19) == 0;
      if ($urandom_range(199) == 0) begin
        int unsigned word = $urandom_range(31);
        int unsigned bit_index = $urandom_range(Width);
        sram_flip(MemId, word, sram_word_t'(1) << bit_index);
        m_mem[word][bit_index] = !m_mem[word][bit_index];
      end
      rst_n = $urandom_range(999) != 0;
      if (!rst_n) n_resets++;
      @(posedge clk);
      #2;
    end
    rst_n = 1;
    bus_valid = 0;
    rd_en = 0;
    wr_en = 0;
    lost_clear = 0;
    step(4);
  endtask

  initial begin
    rst_n = 0;
    bus_valid = 0;
    bus_id = '0;
    bus_op = MtbRead;
    bus_addr = '0;
    bus_wdata = '0;
    bus_keep = 0;
    bus_own = 0;
    rd_en = 0;
    rd_addr = '0;
    wr_en = 0;
    wr_addr = '0;
    wr_data = '0;
    test_ack = 0;
    lost_clear = 0;
    s_rd_en = 0;
    s_rd_addr = '0;
    s_wr_en = 0;
    s_wr_addr = '0;
    s_wr_data = '0;
    s_test_ack = 0;
    s_lost_clear = 0;
    s_own = 0;
    step();
    expect_true(sram_exists(MemId), "array is the memory cell model");
    for (int word = 0; word < Words; word++) m_mem[word] = store_t'(sram_peek(MemId, word));
    model_reset();
    m_ready = 1;
    step(2);
    rst_n = 1;
    step(3);

    case_user_only();
    case_grant_keep();
    case_release_lost();
    case_withdrawal();
    case_ack_dropped();
    case_owned_access();
    case_read_check();
    case_resets();
    case_small();
    case_random();

    $display("grants %0d, kept %0d, lost by release %0d, lost by exit %0d, responses %0d",
             n_grants, n_keep, n_lost_release, n_lost_exit, n_responses);
    $display("blocked accesses %0d, read check failures %0d, resets %0d, same-word reads %0d",
             n_blocked, n_read_errors, n_resets, n_collisions);
    expect_true(n_grants > 100 && n_keep > 10 && n_lost_release > 10 && n_lost_exit > 10,
                "random traffic reached every ownership case");
    expect_true(n_blocked > 10 && n_read_errors > 10 && n_resets > 10 && n_collisions > 10,
                "random traffic reached every error case");
    $display("checks %0d, errors %0d, cycles %0d", checks, errors, now);
    if (errors == 0) begin
      $display("PASS tb_mem_wrapper");
    end else begin
      $display("FAIL tb_mem_wrapper: %0d mismatches", errors);
      $fatal(1, "tb_mem_wrapper failed");
    end
    $finish;
  end

endmodule
