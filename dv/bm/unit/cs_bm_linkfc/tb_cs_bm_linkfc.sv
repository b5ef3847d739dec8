// Unit test of cs_bm_linkfc at the default and the formal size
module tb_cs_bm_linkfc;
  import cs_bm_pkg::*;

  localparam longint TIMEOUT_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic default_done;
  logic formal_done;
  int   default_errors;
  int   formal_errors;

  always #2 clk = ~clk;

  tb_cs_bm_linkfc_env #(
      .CFG (BM_CFG_DEFAULT),
      .NAME("default size")
  ) u_default (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (default_done),
      .errors_o(default_errors)
  );

  tb_cs_bm_linkfc_env #(
      .CFG (BM_CFG_FORMAL),
      .NAME("formal size")
  ) u_formal (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (formal_done),
      .errors_o(formal_errors)
  );

  initial begin
    longint waited;
    int seed;
    waited = 0;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    start = 1'b1;
    while (!(default_done === 1'b1 && formal_done === 1'b1) && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= TIMEOUT_CYCLES) begin
      $error("time-out after %0d cycles", waited);
      $display("TEST FAILED");
    end else if (default_errors + formal_errors != 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
