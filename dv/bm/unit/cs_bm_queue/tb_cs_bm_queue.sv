// Unit test of the queue unit with the egress scheduler, at the full size
// with RAM errors and throughput runs, and at the formal size.
module tb_cs_bm_queue;
  import cs_bm_pkg::*;

  logic clk;
  logic done  [2];
  int   errors[2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_cs_bm_queue_env #(
      .CFG         (BM_CFG_DEFAULT),
      .NAME        ("full size"),
      .INJECT      (1'b1),
      .MEASURE     (1'b1),
      .PHASE_CYCLES(3000)
  ) u_full (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_cs_bm_queue_env #(
      .CFG         (BM_CFG_FORMAL),
      .NAME        ("formal size"),
      .INJECT      (1'b0),
      .MEASURE     (1'b0),
      .PHASE_CYCLES(4000)
  ) u_formal (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  initial begin
    @(posedge clk);
    wait (done[0] && done[1]);
    if (errors[0] + errors[1] == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
