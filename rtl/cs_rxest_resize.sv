// Window resize at a receiver window close. The target window b_target *
// elapsed / B comes from the normalized product b_target * elapsed times the
// narrow reciprocal of B, and W moves a quarter of the way toward it inside
// [w_min, w_max]. The elapsed time enters one cycle before B and W.
module cs_rxest_resize
  import cs_pkg::*;
#(
    parameter  int unsigned ELAPSED_W   = 41,
    localparam int unsigned TARGET_W    = 20,
    localparam int unsigned BYTES_DELAY = 1,
    localparam int unsigned LATENCY     = 6
) (
    input  logic                  clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  TARGET_W-1:0] target_i,
    input  logic [     WIN_W-1:0] win_min_i,
    input  logic [     WIN_W-1:0] win_max_i,
    input  logic                  start_i,
    input  logic [ ELAPSED_W-1:0] elapsed_i,
    input  logic [RX_BYTES_W-1:0] bytes_i,
    input  logic [     WIN_W-1:0] win_i,
    output logic [     WIN_W-1:0] win_o
);

  localparam int unsigned RECIP_W = 16;
  localparam int unsigned RECIP_LATENCY = 4;
  localparam int unsigned RECIP_EXP_W = $clog2(RX_BYTES_W);
  localparam int unsigned HALF_W = 16;
  localparam int unsigned NUMER_W = TARGET_W + ELAPSED_W;
  localparam int unsigned NORM_STEPS = 6;
  localparam int unsigned NORM_W = 1 << NORM_STEPS;
  localparam int unsigned PRODUCT_W = 2 * HALF_W;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned TARGET_WIN_W = WIN_W + 2;
  localparam int unsigned SUM_W = TARGET_WIN_W + 1;
  localparam int unsigned LIMIT_W = TARGET_WIN_W + 2;
  localparam int unsigned SHIFT_LOW = 2 * PRODUCT_W - TARGET_WIN_W - 1;
  localparam int unsigned SHIFT_N = 2 * PRODUCT_W - SHIFT_LOW;

  localparam int unsigned NORM_STAGE = 2;
  localparam int unsigned LIMIT_STAGE = 3;
  localparam int unsigned PRODUCT_STAGE = BYTES_DELAY + RECIP_LATENCY;
  localparam int unsigned SHIFT_STAGE = PRODUCT_STAGE + 1;

  if (LATENCY != SHIFT_STAGE) begin : g_latency_check
    $error("cs_rxest_resize: LATENCY must follow the reciprocal");
  end

  // Numerator b_target * elapsed from 16-bit pieces
  localparam int unsigned TARGET_HIGH_W = TARGET_W - HALF_W;
  localparam int unsigned ELAPSED_HIGH_W = ELAPSED_W - 2 * HALF_W;

  logic [TARGET_HIGH_W-1:0] target_high;
  logic [HALF_W-1:0] target_low;
  logic [ELAPSED_HIGH_W-1:0] elapsed_high;
  logic [HALF_W-1:0] elapsed_mid;
  logic [HALF_W-1:0] elapsed_low;
  logic [2*HALF_W-1:0] low_low_q;
  logic [2*HALF_W-1:0] low_mid_q;
  logic [HALF_W+ELAPSED_HIGH_W-1:0] low_high_q;
  logic [TARGET_HIGH_W+HALF_W-1:0] high_low_q;
  logic [TARGET_HIGH_W+HALF_W-1:0] high_mid_q;
  logic [TARGET_HIGH_W+ELAPSED_HIGH_W-1:0] high_high_q;

  assign target_high  = target_i[TARGET_W-1-:TARGET_HIGH_W];
  assign target_low   = target_i[HALF_W-1:0];
  assign elapsed_high = elapsed_i[ELAPSED_W-1-:ELAPSED_HIGH_W];
  assign elapsed_mid  = elapsed_i[2*HALF_W-1:HALF_W];
  assign elapsed_low  = elapsed_i[HALF_W-1:0];

  always_ff @(posedge clk_i) begin
    low_low_q   <= target_low * elapsed_low;
    low_mid_q   <= target_low * elapsed_mid;
    low_high_q  <= target_low * elapsed_high;
    high_low_q  <= target_high * elapsed_low;
    high_mid_q  <= target_high * elapsed_mid;
    high_high_q <= target_high * elapsed_high;
  end

  logic [NUMER_W-1:0] numer_q;

  always_ff @(posedge clk_i) begin
    numer_q <= NUMER_W'(low_low_q)
        + (NUMER_W'(low_mid_q) << HALF_W)
        + (NUMER_W'(low_high_q) << (2 * HALF_W))
        + (NUMER_W'(high_low_q) << HALF_W)
        + (NUMER_W'(high_mid_q) << (2 * HALF_W))
        + (NUMER_W'(high_high_q) << (3 * HALF_W));
  end

  // Normalize the numerator to a 16-bit mantissa. Its low bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NORM_STEPS:0][NORM_W-1:0] norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NORM_STEPS-1:0] leading_zeros;

  assign norm[NORM_STEPS] = NORM_W'(numer_q);

  for (genvar level = NORM_STEPS - 1; level >= 0; level--) begin : g_normalize
    localparam int unsigned STEP = 1 << level;

    assign leading_zeros[level] = (norm[level+1][NORM_W-1-:STEP] == '0);
    assign norm[level] = leading_zeros[level] ? norm[level+1] << STEP : norm[level+1];
  end

  logic [HALF_W-1:0] numer_mant_q;
  logic [NORM_STEPS-1:0] numer_zeros_q;

  always_ff @(posedge clk_i) begin
    numer_mant_q  <= norm[0][NORM_W-1-:HALF_W];
    numer_zeros_q <= leading_zeros;
  end

  // Narrow reciprocal of B
  logic                   start_q;
  logic                   recip_valid;
  logic [    RECIP_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_exp;
  logic                   recip_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_i;
    end
  end

  cs_recip #(
      .IN_W (RX_BYTES_W),
      .OUT_W(RECIP_W)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start_q),
      .x_i    (bytes_i),
      .valid_o(recip_valid),
      .mant_o (recip_mant),
      .exp_o  (recip_exp),
      .zero_o (recip_zero)
  );

  // Window and the clamp limits on 3 * W + W_t
  logic [LIMIT_STAGE:NORM_STAGE][WIN_W-1:0] win_q;
  logic [SHIFT_STAGE:LIMIT_STAGE+1][TARGET_WIN_W-1:0] triple_q;
  logic [SHIFT_STAGE:LIMIT_STAGE+1][LIMIT_W-1:0] low_limit_q;
  logic [SHIFT_STAGE:LIMIT_STAGE+1][LIMIT_W-1:0] high_limit_q;
  logic [TARGET_WIN_W-1:0] triple;
  logic [LIMIT_W-1:0] win_once;
  logic [LIMIT_W-1:0] win_twice;

  // The limits subtract W and 2 * W rather than the triple, so that each is
  // one sum.
  assign triple = TARGET_WIN_W'(win_q[LIMIT_STAGE]) * 3;
  assign win_once = LIMIT_W'(win_q[LIMIT_STAGE]);
  assign win_twice = LIMIT_W'(win_q[LIMIT_STAGE]) << 1;

  always_ff @(posedge clk_i) begin
    win_q <= {win_q[LIMIT_STAGE-1:NORM_STAGE], win_i};
    triple_q <= {triple_q[SHIFT_STAGE-1:LIMIT_STAGE+1], triple};
    low_limit_q <= {
      low_limit_q[SHIFT_STAGE-1:LIMIT_STAGE+1], (LIMIT_W'(win_min_i) << 2) - win_once - win_twice
    };
    high_limit_q <= {
      high_limit_q[SHIFT_STAGE-1:LIMIT_STAGE+1],
      (LIMIT_W'(win_max_i) << 2) + LIMIT_W'(4) - win_once - win_twice
    };
  end

  // Carry the numerator to the reciprocal result
  logic [PRODUCT_STAGE:NORM_STAGE+1][HALF_W-1:0] numer_mant_d;
  logic [PRODUCT_STAGE:NORM_STAGE+1][NORM_STEPS-1:0] numer_zeros_d;

  assign numer_mant_d[NORM_STAGE+1]  = numer_mant_q;
  assign numer_zeros_d[NORM_STAGE+1] = numer_zeros_q;

  for (genvar stage = NORM_STAGE + 2; stage <= PRODUCT_STAGE; stage++) begin : g_carry
    always_ff @(posedge clk_i) begin
      numer_mant_d[stage]  <= numer_mant_d[stage-1];
      numer_zeros_d[stage] <= numer_zeros_d[stage-1];
    end
  end

  // Product and its binary point. W_t = product * 2^(e_P - e_B - 31), and
  // the right shift of product * 2^32 is s = 63 - e_P + e_B. Both mantissas
  // are normalized, so the product is 0 or at least 2^30, and every s below
  // SHIFT_LOW saturates W_t. Only the shifts from SHIFT_LOW to 63 are decoded
  // one-hot, so that the last stage shifts in one level. A shift of 64 and
  // more selects nothing.
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_N-1:0] shift_select;
  logic               shift_low;

  assign shift = SHIFT_W'(numer_zeros_d[PRODUCT_STAGE]) + SHIFT_W'(recip_exp);
  assign shift_low = shift < SHIFT_W'(SHIFT_LOW);

  always_comb begin
    for (int position = 0; position < SHIFT_N; position++) begin
      shift_select[position] = shift == SHIFT_W'(SHIFT_LOW + position);
    end
  end

  logic [PRODUCT_W-1:0] product_q;
  logic [SHIFT_N-1:0] shift_select_q;
  logic shift_low_q;
  logic bytes_zero_q;

  always_ff @(posedge clk_i) begin
    product_q <= numer_mant_d[PRODUCT_STAGE] * recip_mant;
    shift_select_q <= shift_select;
    shift_low_q <= shift_low;
    bytes_zero_q <= recip_zero;
  end

  // Quarter step and clamp
  logic [2*PRODUCT_W-1:0] widened;
  logic [2*PRODUCT_W-1:0] aligned;
  logic [TARGET_WIN_W-1:0] target_win;
  logic saturated;
  logic [SUM_W-1:0] sum;

  always_comb begin
    widened = {product_q, PRODUCT_W'(0)};
    aligned = '0;
    for (int position = 0; position < SHIFT_N; position++) begin
      aligned |= (widened >> (SHIFT_LOW + position)) & {(2 * PRODUCT_W) {shift_select_q[position]}};
    end
  end

  // A target of 2^35 or more, saturated, always ends at w_max, because 3 * W
  // plus it is at least 4 * (w_max + 1) unless W = 0 and w_max = 2^33 - 1,
  // where the quarter step gives w_max as well. The saturation therefore
  // selects w_max beside the compares instead of feeding them.
  assign target_win = aligned[TARGET_WIN_W-1:0];
  assign saturated = bytes_zero_q || shift_low_q || aligned[2*PRODUCT_W-1:TARGET_WIN_W] != '0;
  assign sum = SUM_W'(triple_q[SHIFT_STAGE]) + SUM_W'(target_win);

  always_comb begin
    if (saturated) begin
      win_o = win_max_i;
    end else if ($signed({2'b00, target_win}) < $signed(low_limit_q[SHIFT_STAGE])) begin
      win_o = win_min_i;
    end else if ($signed({2'b00, target_win}) >= $signed(high_limit_q[SHIFT_STAGE])) begin
      win_o = win_max_i;
    end else begin
      win_o = WIN_W'(sum >> 2);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  recip_timing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q |-> ##RECIP_LATENCY recip_valid)
  else $error("reciprocal result missing");

  // Results of operations that started since the last reset
  logic [LATENCY:1] result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) result_valid_q <= '0;
    else result_valid_q <= {result_valid_q[LATENCY-1:1], start_i};
  end

  product_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_q[LATENCY] && !bytes_zero_q && shift_low_q
      |-> product_q >= (PRODUCT_W'(1) << (PRODUCT_W - 2)))
  else $error("a product below 2^30 was taken as saturated");

  window_bounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      start_i, LATENCY
  ) && win_min_i <= win_max_i |-> win_o >= win_min_i && win_o <= win_max_i)
  else $error("resized window outside its bounds");
`endif

endmodule
