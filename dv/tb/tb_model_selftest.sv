// Self-test of the C++ reference model against hand-computed values.
module tb_model_selftest;
  import "DPI-C" function int alb_model_selftest();

  initial begin
    int failures;
    failures = alb_model_selftest();
    if (failures == 0) $display("TEST PASSED");
    else $error("model self-test: %0d checks failed", failures);
    $finish;
  end
endmodule
