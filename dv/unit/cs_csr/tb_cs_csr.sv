// Unit test of cs_csr at the default size and at a small one
module tb_cs_csr;
  import cs_pkg::*;

  localparam cs_cfg_t SMALL_CFG = '{
      num_ctx: 512,
      num_flow: 2048,
      num_port: 6,
      queue_depth: 4,
      scrub_guard: 64,
      log_depth: 6,
      stamp_w: 24
  };
  localparam longint TIMEOUT_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic default_done;
  logic small_done;
  int   default_errors;
  int   small_errors;

  always #2 clk = ~clk;

  tb_cs_csr_env #(
      .CFG (CS_CFG_DEFAULT),
      .NAME("default size")
  ) u_default (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (default_done),
      .errors_o(default_errors)
  );

  tb_cs_csr_env #(
      .CFG (SMALL_CFG),
      .NAME("small size")
  ) u_small (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (small_done),
      .errors_o(small_errors)
  );

  initial begin
    longint waited;
    waited = 0;
    repeat (3) @(negedge clk);
    start = 1'b1;
    while (!(default_done === 1'b1 && small_done === 1'b1) && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= TIMEOUT_CYCLES) begin
      $error("time-out after %0d cycles", waited);
      $display("TEST FAILED");
    end else if (default_errors + small_errors != 0) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
