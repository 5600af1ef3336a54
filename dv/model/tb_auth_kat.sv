// Known-answer check of the model's SHA-256 and HMAC-SHA-256 against Python.
module tb_auth_kat;
  import "DPI-C" function int alb_model_auth_kat(input int seed);

  initial begin
    int seed;
    int failures;
    if (!$value$plusargs("kat_seed=%d", seed)) seed = 1;
    failures = alb_model_auth_kat(seed);
    if (failures == 0) $display("TEST PASSED");
    else $error("auth known answers: %0d checks failed", failures);
    $finish;
  end
endmodule
