// Self-test of the reference model against hand and real-arithmetic values
module tb_cs_model;

  import cs_pkg::*;
  import cs_model_pkg::*;

  int unsigned failures = 0;
  int unsigned checks = 0;

  // Checks

  function automatic void expect_eq(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      failures++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endfunction

  function automatic void expect_true(string what, bit ok);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  function automatic real log2_of(real x);
    return $ln(x) / $ln(2.0);
  endfunction

  `include "tb_cs_model_recip.svh"
  `include "tb_cs_model_ctrl.svh"
  `include "tb_cs_model_egress.svh"
  `include "tb_cs_model_recv.svh"
  `include "tb_cs_model_send.svh"

  initial begin
    test_recip();
    test_cap_decode();
    test_param_load();
    test_egress();
    test_recv();
    test_pacer_math();
    test_rate_law();
    test_pacer();
    test_marks_and_memory();
    test_random_invariants();

    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
