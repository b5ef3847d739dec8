// Saturating event counter of the control registers.
module cs_csr_counter #(
    parameter int unsigned INCREMENT_W = 1,
    parameter int unsigned COUNT_W = 32
) (
    input  logic                   clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [INCREMENT_W-1:0] increment_i,
    output logic [    COUNT_W-1:0] count_o
);

  logic [COUNT_W-1:0] count_q;
  logic [  COUNT_W:0] sum;

  assign sum = {1'b0, count_q} + (COUNT_W + 1)'(increment_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (increment_i != '0) begin
      count_q <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
    end
  end

  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  if (INCREMENT_W >= COUNT_W) begin : g_size_check
    $error("cs_csr_counter needs INCREMENT_W < COUNT_W");
  end

  never_decreases_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> count_q >= $past(
      count_q
  ))
  else $error("counter went down");

  saturated_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && &$past(
      count_q
  ) |-> &count_q)
  else $error("counter left saturation");
`endif

endmodule
