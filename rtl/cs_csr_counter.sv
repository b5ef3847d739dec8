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

  localparam int unsigned LOW_W = INCREMENT_W + 1;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;

  logic [COUNT_W-1:0] count_q;
  logic [    LOW_W:0] low_sum;
  logic [ HIGH_W-1:0] high;
  logic [ HIGH_W-1:0] high_next;
  logic               carry;

  // The increment only reaches the low bits, and their carry picks the upper
  // bits or their increment, formed ahead from the register. The increment
  // is often the last signal of its cycle.
  assign low_sum   = {1'b0, count_q[LOW_W-1:0]} + (LOW_W + 1)'(increment_i);
  assign carry     = low_sum[LOW_W];
  assign high      = count_q[COUNT_W-1:LOW_W];
  assign high_next = high + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (carry) begin
      count_q <= (high == '1) ? '1 : {high_next, low_sum[LOW_W-1:0]};
    end else begin
      count_q <= {high, low_sum[LOW_W-1:0]};
    end
  end

  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  if (INCREMENT_W + 1 >= COUNT_W) begin : g_size_check
    $error("cs_csr_counter needs INCREMENT_W + 1 < COUNT_W");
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
