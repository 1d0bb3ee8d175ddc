module tb_model_selftest;
  import tb_pkg::*;

  initial begin
    int failures;
    failures = pcs_model_selftest();
    if (failures == 0) begin
      $display("PASS model_selftest");
      $finish;
    end else begin
      $display("FAIL model_selftest: %0d checks of the C model failed", failures);
      $fatal(1, "model self test failed");
    end
  end

endmodule
