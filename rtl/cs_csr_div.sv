// Restoring divider for the derived constants, floor(2^DIVIDEND_SHIFT / d).
//
// One quotient bit is formed per cycle by a compare and subtract. Only the
// last QUOTIENT_W steps of the long division are run, starting from the
// partial remainder 2^(DIVIDEND_SHIFT - QUOTIENT_W), which is exact when that
// value is below the divisor. The checker refuses smaller divisors, and the
// result for them is meaningless. The divisor is registered at the start, so
// the step reads it from a register of its own.
module cs_csr_div #(
    parameter int unsigned DIVISOR_W = 36,
    parameter int unsigned QUOTIENT_W = 33,
    parameter int unsigned DIVIDEND_SHIFT = 50
) (
    input  logic                  clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  start_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  busy_o,
    output logic [QUOTIENT_W-1:0] quotient_o
);

  localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1);
  localparam logic [DIVISOR_W-1:0] FIRST_REMAINDER = DIVISOR_W'(1) << (DIVIDEND_SHIFT - QUOTIENT_W);

  logic [ DIVISOR_W-1:0] divisor_q;
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [    STEP_W-1:0] steps_left_q;
  logic [   DIVISOR_W:0] shifted;
  logic [ DIVISOR_W+1:0] difference;
  logic                  fits;

  // The dividend bits brought down here are all zero
  assign shifted    = {remainder_q, 1'b0};
  assign difference = {1'b0, shifted} - {2'b00, divisor_q};

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      divisor_q <= divisor_i;
    end
  end
  assign fits = !difference[DIVISOR_W+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q  <= '0;
      quotient_q   <= '0;
      steps_left_q <= '0;
    end else if (start_i) begin
      remainder_q  <= FIRST_REMAINDER;
      quotient_q   <= '0;
      steps_left_q <= STEP_W'(QUOTIENT_W);
    end else if (steps_left_q != '0) begin
      remainder_q  <= fits ? difference[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      quotient_q   <= {quotient_q[QUOTIENT_W-2:0], fits};
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  assign busy_o     = steps_left_q != '0;
  assign quotient_o = quotient_q;

  // Assertions
`ifndef SYNTHESIS
  if (DIVIDEND_SHIFT < QUOTIENT_W || DIVIDEND_SHIFT - QUOTIENT_W >= DIVISOR_W
      || QUOTIENT_W < 2) begin : g_size_check
    $error("cs_csr_div: the first partial remainder must fit the divisor width");
  end

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("divider restarted while busy");
`endif

endmodule
