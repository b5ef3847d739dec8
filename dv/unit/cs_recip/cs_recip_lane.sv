// One cs_recip instance with its expected-timing line and accuracy checks.
module cs_recip_lane #(
    parameter int unsigned IN_W = 64,
    parameter int unsigned OUT_W = 16,
    parameter real BOUND_X = 0.0,
    parameter real BOUND_MANT = 0.0
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            valid_i,
    input logic [IN_W-1:0] x_i
);

  localparam int unsigned EXPECTED_LATENCY = (OUT_W == 24) ? 7 : 4;
  localparam int unsigned EXP_W = $clog2(IN_W);

  logic                                       valid_o;
  logic        [         OUT_W-1:0]           mant_o;
  logic        [         EXP_W-1:0]           exp_o;
  logic                                       zero_o;

  logic        [EXPECTED_LATENCY:1]           expect_valid;
  logic        [EXPECTED_LATENCY:1][IN_W-1:0] expect_x;

  int unsigned                                results = 0;
  int unsigned                                errors = 0;
  real                                        worst_x = 0.0;
  real                                        worst_mant = 0.0;

  cs_recip #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .x_i    (x_i),
      .valid_o(valid_o),
      .mant_o (mant_o),
      .exp_o  (exp_o),
      .zero_o (zero_o)
  );

  initial begin
    results = 0;
    errors = 0;
    worst_x = 0.0;
    worst_mant = 0.0;
    if (u_dut.LATENCY != EXPECTED_LATENCY) begin
      $error("IN_W=%0d OUT_W=%0d: LATENCY is %0d, expected %0d", IN_W, OUT_W, u_dut.LATENCY,
             EXPECTED_LATENCY);
    end
  end

  // Expected timing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[EXPECTED_LATENCY-1:1], valid_i};
      expect_x <= {expect_x[EXPECTED_LATENCY-1:1], x_i};
    end
  end

  function automatic real to_real(logic [63:0] value);
    return real'(value[63:32]) * 4294967296.0 + real'(value[31:0]);
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic fail(string what, logic [IN_W-1:0] x);
    errors++;
    $error("IN_W=%0d OUT_W=%0d x=%0h: %s (mant %0h exp %0d zero %0b)", IN_W, OUT_W, x, what,
           mant_o, exp_o, zero_o);
  endtask

  // Exact reciprocal against the result
  task automatic check(logic [IN_W-1:0] x);
    int top;
    logic [63:0] mantissa;
    real exact_x;
    real error_x;
    real error_mant;

    results++;
    if (x == '0) begin
      if (zero_o !== 1'b1 || mant_o !== '0 || exp_o !== '0) fail("zero operand", x);
      return;
    end

    top = 0;
    for (int b = 0; b < IN_W; b++) begin
      if (x[b]) top = b;
    end
    if (top >= OUT_W - 1) mantissa = 64'(x) >> (top - (OUT_W - 1));
    else mantissa = 64'(x) << ((OUT_W - 1) - top);

    if (zero_o !== 1'b0) fail("zero flag", x);
    if (exp_o !== EXP_W'(top)) fail("exponent", x);
    if (mant_o[OUT_W-1] !== 1'b1) fail("mantissa not normalized", x);

    exact_x = to_real(64'(x));
    error_x = real'(mant_o) * exact_x / (2.0 ** (top + OUT_W)) - 1.0;
    error_mant = real'(mant_o) * to_real(mantissa) / (2.0 ** (2 * OUT_W - 1)) - 1.0;
    if (magnitude(error_x) > worst_x) worst_x = magnitude(error_x);
    if (magnitude(error_mant) > worst_mant) worst_mant = magnitude(error_mant);
    if (magnitude(error_x) > BOUND_X) fail($sformatf("relative error %g against x", error_x), x);
    if (magnitude(error_mant) > BOUND_MANT) begin
      fail($sformatf("relative error %g against the mantissa", error_mant), x);
    end
  endtask

  initial begin
    forever begin
      @(negedge clk_i);
      if (rst_ni) begin
        if (valid_o !== expect_valid[EXPECTED_LATENCY]) begin
          errors++;
          $error("IN_W=%0d OUT_W=%0d: valid_o is %b, expected %b", IN_W, OUT_W, valid_o,
                 expect_valid[EXPECTED_LATENCY]);
        end else if (valid_o) begin
          check(expect_x[EXPECTED_LATENCY]);
        end
      end
    end
  end

  function automatic void report();
    $display(
        "cs_recip IN_W=%0d OUT_W=%0d: %0d results, worst relative error 2^%0.2f against x, 2^%0.2f against the mantissa",
        IN_W, OUT_W, results, $ln(worst_x) / $ln(2.0), $ln(worst_mant) / $ln(2.0));
  endfunction

endmodule
