// Mean mark of a closing receiver window, ece = 32 * A / elapsed rounded to
// nearest. The elapsed time enters first and goes to the wide reciprocal. A
// arrives two cycles later and is scaled by the exponent of the elapsed time,
// so that the product with the 24-bit mantissa lands at a fixed binary point.
// The zero flag is the exact compare 64 * A < elapsed and decides ece = 0.
module cs_rxest_mean
  import cs_pkg::*;
#(
    parameter  int unsigned ELAPSED_W   = 41,
    localparam int unsigned INTEG_DELAY = 2,
    localparam int unsigned LATENCY     = 8
) (
    input  logic                 clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 start_i,
    input  logic [ELAPSED_W-1:0] elapsed_i,
    input  logic [  INTEG_W-1:0] integ_i,
    input  logic                 zero_i,
    output logic [    ECE_W-1:0] ece_o
);

  localparam int unsigned RECIP_W = 24;
  localparam int unsigned RECIP_LATENCY = 7;
  localparam int unsigned EXP_W = $clog2(ELAPSED_W);
  localparam int unsigned NORM_STEPS = $clog2(ELAPSED_W);
  localparam int unsigned NORM_W = 1 << NORM_STEPS;

  // A is scaled to A * 2^(SCALE - e), below 2^32 whenever A <= 255 * elapsed.
  // The product with the mantissa then carries ece at bit PRODUCT_POINT.
  localparam int unsigned SCALE = 23;
  localparam int unsigned SCALED_W = 32;
  localparam int unsigned WIDE_W = INTEG_W + SCALE;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned LOW_W = RECIP_W - HALF_W;
  localparam int unsigned PRODUCT_W = SCALED_W + RECIP_W;
  localparam int unsigned PRODUCT_POINT = SCALE + RECIP_W - 5;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - PRODUCT_POINT + 1;
  localparam logic [PRODUCT_W:0] HALF_LSB = (PRODUCT_W + 1)'(1) << (PRODUCT_POINT - 1);

  localparam int unsigned SCALE_STAGE = INTEG_DELAY;
  localparam int unsigned PRODUCT_STAGE = RECIP_LATENCY;

  if (RECIP_W - HALF_W != 8) begin : g_digit_check
    $error("cs_rxest_mean: the low mantissa part must be one byte");
  end
  if (LATENCY != RECIP_LATENCY + 1) begin : g_latency_check
    $error("cs_rxest_mean: LATENCY must follow the reciprocal");
  end

  // Wide reciprocal of the elapsed time
  logic               recip_valid;
  logic [RECIP_W-1:0] recip_mant;
  logic [  EXP_W-1:0] recip_exp;
  logic               recip_zero;

  cs_recip #(
      .IN_W (ELAPSED_W),
      .OUT_W(RECIP_W)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start_i),
      .x_i    (elapsed_i),
      .valid_o(recip_valid),
      .mant_o (recip_mant),
      .exp_o  (recip_exp),
      .zero_o (recip_zero)
  );

  // Exponent of the elapsed time, by halving steps
  logic [NORM_STEPS:1][NORM_W-1:0] norm;
  logic [NORM_STEPS-1:0] leading_zeros;
  logic [EXP_W-1:0] exponent;

  assign norm[NORM_STEPS] = NORM_W'(elapsed_i) << (NORM_W - ELAPSED_W);

  for (genvar level = NORM_STEPS - 1; level >= 0; level--) begin : g_normalize
    localparam int unsigned STEP = 1 << level;

    assign leading_zeros[level] = (norm[level+1][NORM_W-1-:STEP] == '0);
    if (level > 0) begin : g_shift
      assign norm[level] = leading_zeros[level] ? norm[level+1] << STEP : norm[level+1];
    end
  end

  assign exponent = EXP_W'(ELAPSED_W - 1 - int'(leading_zeros));

  logic [SCALE_STAGE:1][EXP_W-1:0] exponent_q;

  always_ff @(posedge clk_i) begin
    exponent_q <= {exponent_q[SCALE_STAGE-1:1], exponent};
  end

  // Scale A
  logic [WIDE_W-1:0] wide;
  logic [PRODUCT_STAGE:SCALE_STAGE+1][SCALED_W-1:0] scaled_q;
  logic [LATENCY:SCALE_STAGE+1] overflow_q;
  logic [LATENCY:SCALE_STAGE+1] zero_q;

  assign wide = {integ_i, SCALE'(0)} >> exponent_q[SCALE_STAGE];

  always_ff @(posedge clk_i) begin
    scaled_q   <= {scaled_q[PRODUCT_STAGE-1:SCALE_STAGE+1], wide[SCALED_W-1:0]};
    overflow_q <= {overflow_q[LATENCY-1:SCALE_STAGE+1], |wide[WIDE_W-1:SCALED_W]};
    zero_q     <= {zero_q[LATENCY-1:SCALE_STAGE+1], zero_i};
  end

  // value * 8-bit digit in carry-save form, the low bits of both words
  localparam int unsigned DIGIT_W = CSA_DIGIT_W;
  localparam int unsigned DIGIT_PRODUCT_W = HALF_W + DIGIT_W;

  if (HALF_W > CSA_VALUE_W) begin : g_value_check
    $error("cs_rxest_mean: the partial products do not fit the carry-save function");
  end

  function automatic logic [1:0][DIGIT_PRODUCT_W-1:0] carry_save(logic [DIGIT_W-1:0] digit,
                                                                 logic [HALF_W-1:0] value);
    // Only the low bits carry the product.
    /* verilator lint_off UNUSEDSIGNAL */
    cs_csa_t words;
    /* verilator lint_on UNUSEDSIGNAL */
    words = cs_carry_save(digit, CSA_VALUE_W'(value));
    return {words[1][DIGIT_PRODUCT_W-1:0], words[0][DIGIT_PRODUCT_W-1:0]};
  endfunction

  // Partial products of the scaled A and the mantissa. All four leave in
  // carry-save form, one pair of words per mantissa byte, because a resolved
  // product misses the clock behind the reciprocal. The rounding stage adds
  // all the words in one sum.
  logic [HALF_W-1:0] scaled_high;
  logic [HALF_W-1:0] scaled_low;
  logic [HALF_W-1:0] mant_high;
  logic [LOW_W-1:0] mant_low;
  logic [3:0][DIGIT_PRODUCT_W-1:0] high_high_q;
  logic [3:0][DIGIT_PRODUCT_W-1:0] low_high_q;
  logic [1:0][DIGIT_PRODUCT_W-1:0] high_low_q;
  logic [1:0][DIGIT_PRODUCT_W-1:0] low_low_q;
  logic elapsed_zero_q;

  assign scaled_high = scaled_q[PRODUCT_STAGE][SCALED_W-1-:HALF_W];
  assign scaled_low = scaled_q[PRODUCT_STAGE][HALF_W-1:0];
  assign mant_high = recip_mant[RECIP_W-1-:HALF_W];
  assign mant_low = recip_mant[LOW_W-1:0];

  always_ff @(posedge clk_i) begin
    high_high_q <= {
      carry_save(mant_high[HALF_W-1-:DIGIT_W], scaled_high),
      carry_save(mant_high[DIGIT_W-1:0], scaled_high)
    };
    low_high_q <= {
      carry_save(mant_high[HALF_W-1-:DIGIT_W], scaled_low),
      carry_save(mant_high[DIGIT_W-1:0], scaled_low)
    };
    high_low_q <= carry_save(mant_low, scaled_high);
    low_low_q <= carry_save(mant_low, scaled_low);
    elapsed_zero_q <= recip_zero;
  end

  // Round half up and saturate. The exact zero test overrides the rounded
  // value at both ends of the 0/1 boundary, so rx_ece == 0 always agrees
  // with the compare that the idle test forwards.
  logic [ PRODUCT_W-1:0] product;
  logic [QUOTIENT_W-1:0] rounded;

  assign product = (PRODUCT_W'(high_high_q[0]) << (HALF_W + LOW_W))
      + (PRODUCT_W'(high_high_q[1]) << (HALF_W + LOW_W))
      + (PRODUCT_W'(high_high_q[2]) << (HALF_W + LOW_W + DIGIT_W))
      + (PRODUCT_W'(high_high_q[3]) << (HALF_W + LOW_W + DIGIT_W))
      + (PRODUCT_W'(high_low_q[0]) << HALF_W)
      + (PRODUCT_W'(high_low_q[1]) << HALF_W)
      + (PRODUCT_W'(low_high_q[0]) << LOW_W)
      + (PRODUCT_W'(low_high_q[1]) << LOW_W)
      + (PRODUCT_W'(low_high_q[2]) << (LOW_W + DIGIT_W))
      + (PRODUCT_W'(low_high_q[3]) << (LOW_W + DIGIT_W))
      + PRODUCT_W'(low_low_q[0])
      + PRODUCT_W'(low_low_q[1]);
  assign rounded = QUOTIENT_W'(({1'b0, product} + HALF_LSB) >> PRODUCT_POINT);

  always_comb begin
    if (zero_q[LATENCY] || elapsed_zero_q) begin
      ece_o = '0;
    end else if (overflow_q[LATENCY] || rounded > QUOTIENT_W'(ECE_MAX)) begin
      ece_o = ECE_W'(ECE_MAX);
    end else if (rounded == '0) begin
      ece_o = ECE_W'(1);
    end else begin
      ece_o = ECE_W'(rounded);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  recip_exponent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recip_valid && !recip_zero |-> recip_exp == $past(
      exponent, RECIP_LATENCY
  ))
  else $error("reciprocal exponent differs from the local normalize");

  // The carry-save words add up to the products of the registered operands.
  logic [HALF_W-1:0] scaled_high_q;
  logic [HALF_W-1:0] scaled_low_q;
  logic [HALF_W-1:0] mant_high_q;
  logic [ LOW_W-1:0] mant_low_q;

  always_ff @(posedge clk_i) begin
    scaled_high_q <= scaled_high;
    scaled_low_q  <= scaled_low;
    mant_high_q   <= mant_high;
    mant_low_q    <= mant_low;
  end

  function automatic logic [2*HALF_W:0] total(logic [3:0][DIGIT_PRODUCT_W-1:0] words);
    return ((2 * HALF_W + 1)'(words[0]) + (2 * HALF_W + 1)'(words[1]))
        + (((2 * HALF_W + 1)'(words[2]) + (2 * HALF_W + 1)'(words[3])) << DIGIT_W);
  endfunction

  partial_products_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {scaled_high_q, scaled_low_q, mant_high_q, mant_low_q}
  ) |-> total(
      high_high_q
  ) == (2 * HALF_W + 1)'(scaled_high_q * mant_high_q) && total(
      low_high_q
  ) == (2 * HALF_W + 1)'(scaled_low_q * mant_high_q) && (2 * HALF_W + 1)'(high_low_q[0]) +
      (2 * HALF_W + 1)'(high_low_q[1]) == (2 * HALF_W + 1)'(scaled_high_q * mant_low_q) &&
      (2 * HALF_W + 1)'(low_low_q[0]) + (2 * HALF_W + 1)'(low_low_q[1]) ==
      (2 * HALF_W + 1)'(scaled_low_q * mant_low_q))
  else $error("carry-save partial products differ from the products");

  recip_timing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ##RECIP_LATENCY recip_valid)
  else $error("reciprocal result missing");
`endif

endmodule
