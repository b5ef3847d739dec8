// Shift-add multiplier for the parameter check, one multiplier bit a cycle.
//
// The product register starts with the multiplier in its low bits. Each step
// adds the multiplicand to the upper half when the low bit is set and shifts
// the whole register right, so the adder is only as wide as the multiplicand.
// The addend of each step (the multiplicand or zero) is registered one step
// ahead, from the bit that will be the low bit, so the step is an add of two
// registers. The multiplicand must stay stable until busy_o falls.
module cs_csr_mul #(
    parameter int unsigned MULTIPLICAND_W = 40,
    parameter int unsigned MULTIPLIER_W = 38,
    localparam int unsigned PRODUCT_W = MULTIPLICAND_W + MULTIPLIER_W
) (
    input  logic                      clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      start_i,
    input  logic [MULTIPLICAND_W-1:0] multiplicand_i,
    input  logic [  MULTIPLIER_W-1:0] multiplier_i,
    output logic                      busy_o,
    output logic [     PRODUCT_W-1:0] product_o
);

  localparam int unsigned STEP_W = $clog2(MULTIPLIER_W + 1);

  logic [     PRODUCT_W-1:0] product_q;
  logic [MULTIPLICAND_W-1:0] addend_q;
  logic [        STEP_W-1:0] steps_left_q;
  logic [  MULTIPLICAND_W:0] upper_sum;

  assign upper_sum = {1'b0, product_q[PRODUCT_W-1:MULTIPLIER_W]} + {1'b0, addend_q};

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      addend_q <= multiplier_i[0] ? multiplicand_i : '0;
    end else if (steps_left_q != '0) begin
      addend_q <= product_q[1] ? multiplicand_i : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q    <= '0;
      steps_left_q <= '0;
    end else if (start_i) begin
      product_q    <= PRODUCT_W'(multiplier_i);
      steps_left_q <= STEP_W'(MULTIPLIER_W);
    end else if (steps_left_q != '0) begin
      product_q    <= {upper_sum, product_q[MULTIPLIER_W-1:1]};
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  assign busy_o    = steps_left_q != '0;
  assign product_o = product_q;

  // Assertions
`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("multiplier restarted while busy");

  addend_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> addend_q == (product_q[0] ? multiplicand_i : '0))
  else $error("step addend differs from the low bit");
`endif

endmodule
