module tb_top #(
    parameter int NumChannels = 4,
    parameter int NumSpares   = 2,
    parameter int NumWrappers = 4
);
  import tb_pkg::*;

  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int RefWords = 1024 * NumChannels;
  localparam int MemRef = 63;

  logic clk;
  logic rst_n;

  logic [NumChannels-1:0] evt_valid;
  logic [NumChannels*12-1:0] evt_bin;
  logic [NumChannels*3-1:0] evt_fine;
  logic [NumChannels-1:0] slot_start;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [127:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [3:0] m_axis_tid;
  logic [36:0] m_axis_tuser;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic [1:0] fault;
  logic irq;

  logic fuse_req;
  logic [6:0] fuse_addr;
  logic fuse_ack;
  logic [15:0] fuse_data;
  logic boot_test;
  logic boot_done;

  logic [NumBanks-1:0] bank_pwr_req;
  logic [NumBanks-1:0] bank_pwr_ret;
  logic [NumBanks-1:0] bank_pwr_ack;

  logic mtb_valid;
  logic [2:0] mtb_id;
  logic [1:0] mtb_op;
  logic [11:0] mtb_addr;
  logic [64:0] mtb_wdata;
  logic mtb_keep;
  logic [NumWrappers-1:0] mtb_own;
  logic [NumWrappers-1:0] mtb_ack;
  logic [NumWrappers-1:0] mtb_rvalid;
  logic [NumWrappers-1:0][64:0] mtb_rdata;
  logic [NumWrappers-1:0][1:0] mtb_err;

  string test_name;
  string run_name;
  longint watchdog_limit;
  int model_verbose;
  bit finished;

  initial begin
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  always @(posedge clk) begin
    tb_pkg::cycle <= tb_pkg::cycle + 1;
  end

  // boot done: first cycle seen high after each reset, then high until the next reset
  longint boot_done_cycle = -1;
  int boot_reset_run;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      boot_reset_run++;
      if (boot_reset_run > 1 && boot_done !== 1'b0) begin
        tb_error("boot_done_o high in reset");
      end
      boot_done_cycle = -1;
    end else begin
      boot_reset_run = 0;
      if ($isunknown(boot_done)) begin
        tb_error("boot_done_o unknown");
      end else if (boot_done) begin
        if (boot_done_cycle < 0) begin
          boot_done_cycle = cycle;
          pcs_model_boot_done(cycle);
        end
      end else if (boot_done_cycle >= 0) begin
        tb_error($sformatf("boot_done_o fell without a reset, high since %0d", boot_done_cycle));
        boot_done_cycle = -1;
      end
    end
  end

  pcs_mbist #(
      .NumChannels(NumChannels),
      .NumSpares  (NumSpares),
      .NumWrappers(NumWrappers)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .evt_valid_i   (evt_valid),
      .evt_bin_i     (evt_bin),
      .evt_fine_i    (evt_fine),
      .slot_start_i  (slot_start),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .fault_o       (fault),
      .irq_o         (irq),
      .fuse_req_o    (fuse_req),
      .fuse_addr_o   (fuse_addr),
      .fuse_ack_i    (fuse_ack),
      .fuse_data_i   (fuse_data),
      .boot_test_i   (boot_test),
      .boot_done_o   (boot_done),
      .bank_pwr_req_o(bank_pwr_req),
      .bank_pwr_ret_o(bank_pwr_ret),
      .bank_pwr_ack_i(bank_pwr_ack),
      .mtb_valid_o   (mtb_valid),
      .mtb_id_o      (mtb_id),
      .mtb_op_o      (mtb_op),
      .mtb_addr_o    (mtb_addr),
      .mtb_wdata_o   (mtb_wdata),
      .mtb_keep_o    (mtb_keep),
      .mtb_own_o     (mtb_own),
      .mtb_ack_i     (mtb_ack),
      .mtb_rvalid_i  (mtb_rvalid),
      .mtb_rdata_i   (mtb_rdata),
      .mtb_err_i     (mtb_err)
  );

  tb_wrap_bus #(
      .NumWrappers(NumWrappers)
  ) wrap_bus (
      .clk       (clk),
      .rst_n     (rst_n),
      .mtb_valid (mtb_valid),
      .mtb_id    (mtb_id),
      .mtb_op    (mtb_op),
      .mtb_addr  (mtb_addr),
      .mtb_wdata (mtb_wdata),
      .mtb_keep  (mtb_keep),
      .mtb_own   (mtb_own),
      .mtb_ack   (mtb_ack),
      .mtb_rvalid(mtb_rvalid),
      .mtb_rdata (mtb_rdata),
      .mtb_err   (mtb_err)
  );

  tb_fuse #(
      .ReadWords(2 * NumBanks)
  ) fuse (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (fuse_req),
      .addr (fuse_addr),
      .ack  (fuse_ack),
      .data (fuse_data)
  );

  tb_power #(
      .NumBanks(NumBanks)
  ) power (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (bank_pwr_req),
      .ret  (bank_pwr_ret),
      .ack  (bank_pwr_ack)
  );

  tb_tdc #(
      .NumChannels(NumChannels)
  ) tdc (
      .clk       (clk),
      .evt_valid (evt_valid),
      .evt_bin   (evt_bin),
      .evt_fine  (evt_fine),
      .slot_start(slot_start)
  );

  tb_axis_sink axis (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tlast (m_axis_tlast),
      .tid   (m_axis_tid),
      .tuser (m_axis_tuser)
  );

  tb_apb_master apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  tb_safety #(
      .RefWords(RefWords)
  ) safety (
      .clk      (clk),
      .rst_n    (rst_n),
      .fault    (fault),
      .irq      (irq),
      .boot_done(boot_done)
  );

  tb_monitor #(
      .NumChannels(NumChannels),
      .NumBanks   (NumBanks)
  ) monitor (
      .clk         (clk),
      .rst_n       (rst_n),
      .evt_valid   (evt_valid),
      .evt_bin     (evt_bin),
      .evt_fine    (evt_fine),
      .slot_start  (slot_start),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .bank_pwr_req(bank_pwr_req),
      .bank_pwr_ret(bank_pwr_ret),
      .bank_pwr_ack(bank_pwr_ack)
  );

  `include "tb_tasks.svh"
  `include "../tests/test_smoke.svh"
  `include "../tests/test_full_rate.svh"
  `include "../tests/test_rotation.svh"
  `include "../tests/test_backpressure.svh"
  `include "../tests/test_commit.svh"
  `include "../tests/test_dr1_drain.svh"
  `include "../tests/test_dr2_disable.svh"
  `include "../tests/test_dr4_ref_race.svh"
  `include "../tests/test_dr5_poison.svh"
  `include "../tests/test_ecc_errors.svh"
  `include "../tests/test_reset_traffic.svh"
  `include "../tests/test_random_init.svh"
  `include "../tests/test_dr8_ref_wait.svh"
  `include "../tests/test_tte.svh"
  `include "../tests/test_scrub.svh"
  `include "../tests/test_repair.svh"
  `include "../tests/test_stress.svh"
  `include "../tests/test_scrub_lock.svh"
  `include "../tests/test_tte_latch.svh"
  `include "../tests/test_tte_default.svh"
  `include "../tests/test_two_tests.svh"
  `include "../tests/test_two_tests_repair.svh"
  `include "../tests/test_two_tests_retire.svh"
  `include "../tests/test_w1c_cause.svh"
  `include "../tests/test_tte_read_through.svh"
  `include "../tests/test_tte_apb_undo.svh"
  `include "../tests/test_fuse_repair.svh"
  `include "../tests/test_fuse_corrupt.svh"
  `include "../tests/test_fuse_stuck_addr.svh"
  `include "../tests/test_fuse_all_zero.svh"
  `include "../tests/test_fuse_timeout.svh"
  `include "../tests/test_boot_apb.svh"
  `include "../tests/test_boot_status.svh"
  `include "tb_boot.svh"
  `include "../tests/test_boot_soft_row.svh"
  `include "../tests/test_boot_two_rows.svh"
  `include "../tests/test_boot_three_rows.svh"
  `include "../tests/test_boot_bad_spare.svh"
  `include "../tests/test_boot_retire_many.svh"
  `include "../tests/test_boot_reset.svh"
  `include "../tests/test_boot_rotation.svh"
  `include "../tests/test_boot_time.svh"
  `include "../tests/test_boot_cam_order.svh"
  `include "../tests/test_boot_strap_edge.svh"
  `include "../tests/test_fuse_timeout_boot.svh"
  `include "../tests/test_boot_alarm.svh"
  `include "../tests/power_tests.svh"
  `include "../tests/test_zoom_common.svh"
  `include "../tests/test_wrap_common.svh"
  `include "../tests/test_rotation_wrap.svh"

  // cycle watchdog
  always @(posedge clk) begin
    if (!finished && watchdog_limit > 0 && cycle >= watchdog_limit) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", cycle));
      end_test();
    end
  end

  initial begin
    int strap;
    rst_n = 1'b0;
    boot_test = 1'b0;
    if ($value$plusargs("boot_test=%d", strap)) begin
      boot_test = strap != 0;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("name=%s", run_name)) begin
      run_name = test_name;
    end
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = 2_000_000;
    end
    pcs_model_configure(NumChannels, NumSpares, 0);
    pcs_model_track_boot(1);
    pcs_wrap_configure(NumWrappers);
    wrap_bus.tracking = 1'b1;
    pcs_wrap_track(1);
    if ($value$plusargs("model_verbose=%d", model_verbose)) begin
      pcs_model_set_verbose(model_verbose);
    end
    $display("test %s: %0d channels, %0d spares, %0d banks", test_name, NumChannels, NumSpares,
             NumBanks);
    // each test runs as a process of its own, so that Verilator emits one function per test,
    // because gcc takes over 25 minutes on one function with every test inlined
    if (!(test_name inside {
        "smoke", "full_rate", "rotation", "backpressure", "commit", "dr1_drain", "dr2_disable",
        "dr4_ref_race", "dr5_poison", "ecc_errors", "reset_traffic", "random_init",
        "dr8_ref_wait", "tte", "scrub", "repair", "stress", "scrub_lock", "tte_latch",
        "tte_default", "two_tests", "two_tests_repair", "two_tests_retire", "w1c_cause",
        "tte_read_through", "tte_apb_undo", "fuse_repair", "fuse_corrupt", "fuse_stuck_addr",
        "fuse_all_zero", "fuse_timeout", "boot_apb", "boot_status", "boot_soft_row",
        "boot_two_rows", "boot_three_rows", "boot_bad_spare", "boot_retire_many", "boot_reset",
        "boot_rotation", "boot_time", "boot_cam_order", "boot_strap_edge", "fuse_timeout_boot",
        "boot_alarm", "rotation_wrap"
    }) && !power_test_known(
            test_name
        ) && !zoom_test_known(
            test_name
        ) && !wrap_test_known(
            test_name
        )) begin
      tb_error($sformatf("unknown test %s", test_name));
    end
    fork
      if (test_name == "smoke") test_smoke();
      if (test_name == "full_rate") test_full_rate();
      if (test_name == "rotation") test_rotation();
      if (test_name == "backpressure") test_backpressure();
      if (test_name == "commit") test_commit();
      if (test_name == "dr1_drain") test_dr1_drain();
      if (test_name == "dr2_disable") test_dr2_disable();
      if (test_name == "dr4_ref_race") test_dr4_ref_race();
      if (test_name == "dr5_poison") test_dr5_poison();
      if (test_name == "ecc_errors") test_ecc_errors();
      if (test_name == "reset_traffic") test_reset_traffic();
      if (test_name == "random_init") test_random_init();
      if (test_name == "dr8_ref_wait") test_dr8_ref_wait();
      if (test_name == "tte") test_tte();
      if (test_name == "scrub") test_scrub();
      if (test_name == "repair") test_repair();
      if (test_name == "stress") test_stress();
      if (test_name == "scrub_lock") test_scrub_lock();
      if (test_name == "tte_latch") test_tte_latch();
      if (test_name == "tte_default") test_tte_default();
      if (test_name == "two_tests") test_two_tests();
      if (test_name == "two_tests_repair") test_two_tests_repair();
      if (test_name == "two_tests_retire") test_two_tests_retire();
      if (test_name == "w1c_cause") test_w1c_cause();
      if (test_name == "tte_read_through") test_tte_read_through();
      if (test_name == "tte_apb_undo") test_tte_apb_undo();
      if (test_name == "fuse_repair") test_fuse_repair();
      if (test_name == "fuse_corrupt") test_fuse_corrupt();
      if (test_name == "fuse_stuck_addr") test_fuse_stuck_addr();
      if (test_name == "fuse_all_zero") test_fuse_all_zero();
      if (test_name == "fuse_timeout") test_fuse_timeout();
      if (test_name == "boot_apb") test_boot_apb();
      if (test_name == "boot_status") test_boot_status();
      if (test_name == "boot_soft_row") test_boot_soft_row();
      if (test_name == "boot_two_rows") test_boot_two_rows();
      if (test_name == "boot_three_rows") test_boot_three_rows();
      if (test_name == "boot_bad_spare") test_boot_bad_spare();
      if (test_name == "boot_retire_many") test_boot_retire_many();
      if (test_name == "boot_reset") test_boot_reset();
      if (test_name == "boot_rotation") test_boot_rotation();
      if (test_name == "boot_time") test_boot_time();
      if (test_name == "boot_cam_order") test_boot_cam_order();
      if (test_name == "boot_strap_edge") test_boot_strap_edge();
      if (test_name == "fuse_timeout_boot") test_fuse_timeout_boot();
      if (test_name == "boot_alarm") test_boot_alarm();
      if (test_name == "rotation_wrap") test_rotation_wrap();
      if (power_test_known(test_name)) run_power_test(test_name);
      if (zoom_test_known(test_name)) run_zoom_test(test_name);
      if (wrap_test_known(test_name)) run_wrap_test(test_name);
    join
    end_test();
  end

endmodule
