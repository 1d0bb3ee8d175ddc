task automatic test_two_tests_retire();
  int first_spare = 2 * NumChannels;
  int second_spare = first_spare + 1;
  int first_words[$];
  int first_bits[$];
  int second_words[$];
  int second_bits[$];
  int no_cam[$];
  int unsigned heads[$];
  int unsigned data;
  int first_fail;
  int engine[2];
  int done;
  longint total;
  longint seen;
  bit ok;

  init_roles();
  @(negedge clk);
  // seventeen stuck words overflow the fail log of both spares, which fail together
  consecutive_words(300, 17, 9, first_words, first_bits);
  consecutive_words(600, 17, 44, second_words, second_bits);
  add_stuck_words(first_spare, first_words, first_bits);
  add_stuck_words(second_spare, second_words, second_bits);
  reset_and_init();
  pcs_model_cam_open(1);
  model_reset_program(total);
  predict_failure(first_spare, first_words, first_bits, 1'b0, first_fail);
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), first_spare, first_fail, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), first_spare, 0, -1);
  predict_failure(second_spare, second_words, second_bits, 1'b0, first_fail);
  pcs_model_expect_report(hdr("PCS_CLASS_MARCH_FAIL"), second_spare, first_fail, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_RETIRE"), second_spare, 0, -1);
  pcs_model_expect_report(hdr("PCS_CLASS_NO_SPARE"), 0, 0, -1);

  configure_channels('1, hdr("PCS_LENGTH_1024"));
  moderate_traffic();
  start_sampler(150);

  wait_under_test(first_spare, 20_000, engine[0], seen);
  wait_under_test(second_spare, 2_000, engine[1], seen);
  $display("two_tests_retire: spares under test on engines %0d and %0d", engine[0], engine[1]);
  if (engine[0] != 0 || engine[1] != 1) begin
    tb_error($sformatf(
             "spares under test on engines %0d and %0d, expected 0 and 1", engine[0], engine[1]));
  end

  // both retired, engine 0's first, and the no-spare alarm once
  wait_role(second_spare, hdr("PCS_ROLE_RETIRED"), total + 40_000, ok);
  if (!ok) begin
    tb_error("second spare not retired after its first test");
  end
  wait_role(first_spare, hdr("PCS_ROLE_RETIRED"), 1000, ok);
  if (!ok) begin
    tb_error("first spare not retired after its first test");
  end
  wait_cycles(100);
  $display("two_tests_retire: spares checked for retirement by %0d", cycle);
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (!get_field(
          data, "PCS_STATUS_NO_SPARE", 1
      ) || get_field(
          data, "PCS_STATUS_RETIRED"
      ) != 2 || get_field(
          data, "PCS_STATUS_TESTING"
      ) != 0 || get_field(
          data, "PCS_STATUS_READY"
      ) != 0) begin
    tb_error($sformatf("STATUS 0x%08x after both spares failed", data));
  end
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  if (!data[hdr(
          "PCS_ALARM_MARCH_FAIL"
      )] || !data[hdr(
          "PCS_ALARM_RETIRE"
      )] || !data[hdr(
          "PCS_ALARM_NO_SPARE"
      )]) begin
    tb_error($sformatf("ALARM_STATUS 0x%02x without march_fail, retire or no_spare", data));
  end
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  if (!get_field(
          data, "PCS_ROT_STATUS_NO_SPARE", 1
      ) || get_field(
          data, "PCS_ROT_STATUS_TESTS_DONE"
      ) != 0) begin
    tb_error($sformatf("ROT_STATUS 0x%08x after both spares failed", data));
  end
  take_fifo(heads);
  check_fifo_order(heads, hdr("PCS_CLASS_RETIRE"), first_spare, second_spare,
                   "retirements of two failures ended together");
  check_cam(no_cam, "after both retirements");

  // histogramming goes on without spares
  wait_cycles(20_000);
  tests_done(done);
  if (done != 0) begin
    tb_error($sformatf("%0d tests passed with both spares retired", done));
  end
  finish_two_tests("two_tests_retire");
endtask
