// Pipelined reciprocal, returned as a normalized mantissa and an exponent.
// The operand is normalized to an OUT_W-bit mantissa, and in the next stage
// its top fraction bits index a seed table good to about 9 bits. One Newton
// step on 16x16 products gives the 16-bit result. The 24-bit variant runs a
// second Newton step whose 24x16 product is composed of a 16x16 and an 8x16
// partial product.
module cs_recip #(
    parameter int unsigned IN_W  = 64,
    parameter int unsigned OUT_W = 16
) (
    input  logic                    clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    valid_i,
    input  logic [        IN_W-1:0] x_i,
    output logic                    valid_o,
    output logic [       OUT_W-1:0] mant_o,
    output logic [$clog2(IN_W)-1:0] exp_o,
    output logic                    zero_o
);

  localparam bit WIDE = (OUT_W == 24);
  localparam int unsigned LATENCY = WIDE ? 7 : 4;

  localparam int unsigned EXP_W = $clog2(IN_W);
  localparam int unsigned ALIGN_W = (IN_W > OUT_W) ? IN_W : OUT_W;
  localparam int unsigned COUNT_W = $clog2(ALIGN_W);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned SEED_W = 16;
  localparam int unsigned RESIDUE_W = 16;
  localparam int unsigned PRODUCT_W = 32;
  localparam int unsigned BASE_W = 23;
  localparam int unsigned REST_W = 7;

  `include "cs_recip_seed.svh"

  if (OUT_W != 16 && OUT_W != 24) begin : g_bad_out_w
    $error("cs_recip: OUT_W must be 16 or 24");
  end
  if (IN_W < 2) begin : g_bad_in_w
    $error("cs_recip: IN_W must be at least 2");
  end

  logic [LATENCY:1] valid_q;
  logic [LATENCY:1][EXP_W-1:0] exp_q;
  logic [LATENCY:1] zero_q;
  logic [LATENCY:0] stage_valid;
  logic [EXP_W-1:0] exponent;
  logic zero;
  logic [OUT_W-1:0] result;

  // Normalize
  logic [COUNT_W:0][ALIGN_W-1:0] shifted;
  logic [COUNT_W-1:0] leading_zeros;
  logic [OUT_W-1:0] mantissa;
  // The narrow variant never reads the leading one.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUT_W-1:0] s1_mantissa_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INDEX_W-1:0] index;

  assign shifted[COUNT_W] = ALIGN_W'(x_i) << (ALIGN_W - IN_W);

  for (genvar level = COUNT_W - 1; level >= 0; level--) begin : g_normalize
    localparam int unsigned STEP = 1 << level;

    assign leading_zeros[level] = (shifted[level+1][ALIGN_W-1-:STEP] == '0);
    assign shifted[level] = leading_zeros[level] ? shifted[level+1] << STEP : shifted[level+1];
  end

  assign mantissa = shifted[0][ALIGN_W-1-:OUT_W];
  assign zero = (x_i == '0);
  assign exponent = zero ? '0 : EXP_W'(IN_W - 1 - int'(leading_zeros));

  // Valid, exponent and zero flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= stage_valid[LATENCY-1:0];
    end
  end

  assign stage_valid = {valid_q, valid_i};

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      exp_q[1]  <= exponent;
      zero_q[1] <= zero;
    end
  end

  for (genvar stage = 2; stage <= LATENCY; stage++) begin : g_side
    always_ff @(posedge clk_i) begin
      if (valid_q[stage-1]) begin
        exp_q[stage]  <= exp_q[stage-1];
        zero_q[stage] <= zero_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_mantissa_q <= mantissa;
    end
  end

  // Seed lookup from the registered mantissa. The product of the top 16
  // mantissa bits and the seed is needed modulo 2^23 only, so we take the
  // table's product for the start of the entry and add the 7 bits below the
  // index times the seed. That leaves a 7x16 product behind the table.
  logic [SEED_W-1:0] seed;
  logic [BASE_W-1:0] seed_base;
  logic [REST_W-1:0] rest;
  // The narrow variant reads only the residue bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BASE_W-1:0] seed_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign index = s1_mantissa_q[OUT_W-2-:INDEX_W];
  assign seed = RECIP_SEED[index];
  assign seed_base = RECIP_BASE[index];
  assign rest = s1_mantissa_q[OUT_W-INDEX_W-2-:REST_W];
  assign seed_product = seed_base + BASE_W'(rest) * BASE_W'(seed);

  if (!WIDE) begin : g_narrow
    // Residue 2^31 - m * y0, bits 22 to 7
    localparam int unsigned RESIDUE_LSB = 7;
    localparam int unsigned ROUND_BIT = 23;
    localparam int unsigned SUM_W = SEED_W + 1;

    // The correction bits below the rounding bit are truncated.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PRODUCT_W-1:0] correction;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [RESIDUE_W-1:0] s2_residue_q;
    logic [SEED_W-1:0] s2_seed_q;
    logic [PRODUCT_W-1:ROUND_BIT] s3_correction_q;
    logic [SEED_W-1:0] s3_seed_q;
    logic [SUM_W-1:0] sum;

    // Only the residue bits are kept. The inversion stands in for the
    // negation because the missing 1 is far below the kept bits.
    always_ff @(posedge clk_i) begin
      if (stage_valid[1]) begin
        s2_residue_q <= ~seed_product[RESIDUE_LSB+:RESIDUE_W];
        s2_seed_q <= seed;
      end
    end

    // Correction y0 * residue
    assign correction = PRODUCT_W'($signed({1'b0, s2_seed_q})) * PRODUCT_W'(s2_residue_q);

    always_ff @(posedge clk_i) begin
      if (stage_valid[2]) begin
        s3_correction_q <= correction[PRODUCT_W-1:ROUND_BIT];
        s3_seed_q <= s2_seed_q;
      end
    end

    // Round and clamp
    assign sum = SUM_W'(s3_seed_q) + SUM_W'($signed(
        s3_correction_q[PRODUCT_W-1:ROUND_BIT+1]
    )) + SUM_W'(s3_correction_q[ROUND_BIT]);
    assign result = sum[SEED_W] ? '1 : sum[SEED_W-1:0];

    // Range that the seed table guarantees
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid[3] |-> sum[SEED_W] || sum[SEED_W-1]);

  end else begin : g_wide
    localparam int unsigned HIGH_W = 16;
    localparam int unsigned LOW_W = OUT_W - HIGH_W;
    localparam int unsigned ADJUST_W = 8;
    localparam int unsigned RESIDUE_LSB = 7;
    localparam int unsigned ADJUST_LSB = 24;
    // Second residue 2^39 - m * y1, held modulo 2^26 and kept from bit 10
    localparam int unsigned PARTIAL_W = 26;
    localparam int unsigned RESIDUE2_LSB = 10;
    localparam int unsigned ROUND_BIT = 20;
    localparam int unsigned SUM_W = OUT_W + 1;

    logic [LOW_W-1:0] low;
    // The product bits above the kept ones are fixed by the ranges of the
    // seed, the estimate and the residues, and the bits below are truncated.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PRODUCT_W-1:0] correction;
    logic [PARTIAL_W-1:0] partial;
    logic signed [PRODUCT_W-1:0] correction2;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LOW_W+SEED_W-1:0] low_product;
    logic signed [RESIDUE_W-1:0] s2_residue_q;
    logic [PARTIAL_W-LOW_W-1:0] s2_high_product_q;
    logic [LOW_W+SEED_W-1:0] s2_low_product_q;
    logic [SEED_W-1:0] s2_seed_q;
    logic [OUT_W-1:0] s2_mantissa_q;

    logic signed [ADJUST_W-1:0] s3_adjust_q;
    logic [PARTIAL_W-1:0] s3_partial_q;
    logic [SEED_W-1:0] s3_seed_q;
    logic [OUT_W-1:0] s3_mantissa_q;

    logic [SEED_W:0] estimate;
    logic [PARTIAL_W-LOW_W-1:0] high_adjust;
    logic signed [LOW_W+ADJUST_W-1:0] low_adjust;
    logic [SEED_W-1:0] s4_estimate_q;
    logic [PARTIAL_W-1:0] s4_partial_q;
    logic [PARTIAL_W-LOW_W-1:0] s4_high_adjust_q;
    logic signed [LOW_W+ADJUST_W-1:0] s4_low_adjust_q;

    logic signed [RESIDUE_W-1:0] s5_residue_q;
    logic [SEED_W-1:0] s5_estimate_q;

    logic [PRODUCT_W-1:ROUND_BIT] s6_correction_q;
    logic [SEED_W-1:0] s6_estimate_q;

    logic [SUM_W-1:0] sum;

    // Seed products, split at bit 8 of the mantissa. The product of the
    // top 16 bits is the shared seed product.
    assign low = s1_mantissa_q[LOW_W-1:0];
    assign low_product = (LOW_W + SEED_W)'(low) * (LOW_W + SEED_W)'(seed);

    always_ff @(posedge clk_i) begin
      if (stage_valid[1]) begin
        s2_residue_q <= ~seed_product[RESIDUE_LSB+:RESIDUE_W];
        s2_high_product_q <= seed_product[PARTIAL_W-LOW_W-1:0];
        s2_low_product_q <= low_product;
        s2_seed_q <= seed;
        s2_mantissa_q <= s1_mantissa_q;
      end
    end

    // First correction, and m * y0 modulo 2^26 beside it
    assign correction = PRODUCT_W'($signed({1'b0, s2_seed_q})) * PRODUCT_W'(s2_residue_q);

    always_ff @(posedge clk_i) begin
      if (stage_valid[2]) begin
        s3_adjust_q <= correction[ADJUST_LSB+:ADJUST_W];
        s3_partial_q <= {s2_high_product_q, LOW_W'(0)} + PARTIAL_W'(s2_low_product_q);
        s3_seed_q <= s2_seed_q;
        s3_mantissa_q <= s2_mantissa_q;
      end
    end

    // First estimate y1 = y0 + adjust, and m * adjust in two parts. The
    // adjust is truncated, not rounded, so that m * y1 is exactly the sum
    // of m * y0 and m * adjust.
    assign estimate = (SEED_W + 1)'(s3_seed_q) + (SEED_W + 1)'(s3_adjust_q);
    assign high_adjust = (PARTIAL_W - LOW_W)'($signed(
        {1'b0, s3_mantissa_q[OUT_W-1-:HIGH_W]}
    )) * (PARTIAL_W - LOW_W)'(s3_adjust_q);
    assign low_adjust = (LOW_W + ADJUST_W)'($signed(
        {1'b0, s3_mantissa_q[LOW_W-1:0]}
    )) * (LOW_W + ADJUST_W)'(s3_adjust_q);

    always_ff @(posedge clk_i) begin
      if (stage_valid[3]) begin
        s4_estimate_q <= estimate[SEED_W-1:0];
        s4_partial_q <= s3_partial_q;
        s4_high_adjust_q <= high_adjust;
        s4_low_adjust_q <= low_adjust;
      end
    end

    // Second residue
    assign partial = s4_partial_q + {s4_high_adjust_q, LOW_W'(0)} + PARTIAL_W'(s4_low_adjust_q);

    always_ff @(posedge clk_i) begin
      if (stage_valid[4]) begin
        s5_residue_q  <= ~partial[RESIDUE2_LSB+:RESIDUE_W];
        s5_estimate_q <= s4_estimate_q;
      end
    end

    // Second correction y1 * residue
    assign correction2 = PRODUCT_W'($signed({1'b0, s5_estimate_q})) * PRODUCT_W'(s5_residue_q);

    always_ff @(posedge clk_i) begin
      if (stage_valid[5]) begin
        s6_correction_q <= correction2[PRODUCT_W-1:ROUND_BIT];
        s6_estimate_q   <= s5_estimate_q;
      end
    end

    // Round and clamp
    assign sum = {1'b0, s6_estimate_q, LOW_W'(0)} + SUM_W'($signed(
        s6_correction_q[PRODUCT_W-1:ROUND_BIT+1]
    )) + SUM_W'(s6_correction_q[ROUND_BIT]);
    assign result = sum[OUT_W] ? '1 : sum[OUT_W-1:0];

    // Ranges that the seed table and the error bound guarantee
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid[3] |-> !estimate[SEED_W] && estimate[SEED_W-1]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid[6] |-> sum[OUT_W] || sum[OUT_W-1]);

  end

  // Output register
  always_ff @(posedge clk_i) begin
    if (stage_valid[LATENCY-1]) begin
      mant_o <= zero_q[LATENCY-1] ? '0 : result;
    end
  end

  assign valid_o = valid_q[LATENCY];
  assign exp_o   = exp_q[LATENCY];
  assign zero_o  = zero_q[LATENCY];

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> ##LATENCY !valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {mant_o, exp_o, zero_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !zero_o |-> mant_o[OUT_W-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && zero_o |-> mant_o == '0 && exp_o == '0);

endmodule
