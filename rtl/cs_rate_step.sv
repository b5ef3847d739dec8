// Control step of the rate law, stages 5 to 9 of the send lane.
// Stage 5 and the first half of the loop work out everything that does not
// depend on the rate: elapsed seconds, the growth factor, the cut of each
// candidate congestion level and the additive terms. The rate enters at
// stage 6 and r' leaves stage 9, so the loop closes in four cycles.
module cs_rate_step
  import cs_pkg::*;
(
    input  logic                     clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rate-law fields of the parameter set are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_param_t                params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cs_derived_t              derived_i,
    // stage 5
    input  logic                     step_i,
    input  logic        [   T_W-1:0] t_i,
    input  logic        [   T_W-1:0] dt_i,
    input  logic                     idle_i,
    // m_prev and the spare bits are not part of the step's input.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_ssig_t                 sig_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   T_W-1:0] t_fb_i,
    input  logic        [   T_W-1:0] t_loc_i,
    input  logic        [   T_W-1:0] t_cap_i,
    input  logic        [RATE_W-1:0] r_min_i,
    // stage 6, loop entry
    input  logic        [RATE_W-1:0] r_in_i,
    input  logic        [ ECE_W-1:0] m_prev_i,
    input  logic        [RATE_W-1:0] r_bkt_i,
    input  logic        [   T_W-1:0] t_bkt_i,
    // stage 9, loop exit
    output logic        [RATE_W-1:0] r_in_o,
    output logic        [RATE_W-1:0] r_o,
    output logic        [ ECE_W-1:0] m_prev_o,
    output logic        [RATE_W-1:0] r_bkt_o,
    output logic        [   T_W-1:0] t_bkt_o
);

  // Formats
  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned AGE_W = 40;  // ages and dt clipped to 2^40 - 1 ns
  localparam int unsigned IDLE_W = $bits(params_i.idle_cap);
  localparam int unsigned INV_W = $bits(derived_i.inv_ss);
  localparam int unsigned INV_NS_W = 31;
  localparam int unsigned SECS_SHIFT = 28;
  localparam int unsigned SECS_W = 44;  // 12.32 s
  localparam int unsigned SECS_IDLE_W = 35;  // seconds of a 32-bit time
  localparam int unsigned GROWTH_SHIFT = 26;
  localparam int unsigned GROWTH_W = 32;  // p, 8.24
  localparam int unsigned UNIT_SHIFT = 24;  // factors are Q24
  localparam int unsigned CUT_W = 24;
  localparam int unsigned DERIV_W = 23;
  localparam int unsigned DERIV_SHIFT = 22;  // derivative gain 1/4 of M
  localparam int unsigned PROP_SHIFT = 8;  // 12.32 s to Q24
  localparam int unsigned FULL_W = 16;  // M = 2^m_shift
  localparam int unsigned RATE_INT_SHIFT = RATE_FRAC_W;
  localparam int unsigned STALE_W = RATE_INT_W + AGE_W;
  localparam int unsigned CAP_STALE_SHIFT = 4;  // capacity horizon is 16 feedback horizons
  localparam int unsigned SLOPE_SHIFT = 32;
  localparam int unsigned ADD_W = 57;
  localparam int unsigned PRODUCT_W = 88;
  localparam int unsigned WIDE_W = 64;  // r1 and r2 before the clamp
  localparam int unsigned WASH_W = WIDE_W + 3;
  localparam int unsigned SHIFT_W = 5;

  localparam logic [INV_NS_W-1:0] NS_TO_SECS = INV_NS_W'(INV_NS);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [CUT_W-1:0] HALF = CUT_W'(1) << (UNIT_SHIFT - 1);

  function automatic logic [AGE_W-1:0] clip_age(logic [T_W-1:0] t_now, logic [T_W-1:0] t_then);
    logic [T_W-1:0] age;
    age = cs_elapsed(t_now, t_then);
    return (age[T_W-1:AGE_W] != '0) ? AGE_MAX : age[AGE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 5
  // ---------------------------------------------------------------------------

  logic [ AGE_W-1:0] dt_clip;
  logic [IDLE_W-1:0] dt_capped;
  logic [ INV_W-1:0] growth_inverse;
  logic [FULL_W-1:0] full_scale;
  logic [ ECE_W-1:0] m_ece;
  logic [ ECE_W-1:0] m_loc;

  assign dt_clip = (dt_i[T_W-1:AGE_W] != '0) ? AGE_MAX : dt_i[AGE_W-1:0];
  assign dt_capped = idle_i ? params_i.idle_cap : dt_i[IDLE_W-1:0];
  assign growth_inverse = sig_i.ss_done ? derived_i.inv_probe : derived_i.inv_ss;
  assign full_scale = FULL_W'(1) << params_i.m_shift;
  assign m_ece = sig_i.tx_ece;
  assign m_loc = ECE_W'(sig_i.tx_loc) << 5;

  logic                                       s6_valid;
  logic [     SECS_W-1:0]                     s6_secs_dt;
  logic [SECS_IDLE_W-1:0]                     s6_secs_dtc;
  logic [            1:0][IDLE_W+DIGIT_W-1:0] s6_growth_rows;
  logic [      AGE_W-1:0]                     s6_age_fb;
  logic [      AGE_W-1:0]                     s6_age_loc;
  logic [      AGE_W-1:0]                     s6_age_cap;
  logic [      ECE_W-1:0]                     s6_m_ece;
  logic [      ECE_W-1:0]                     s6_m_loc;
  logic [      ECE_W-1:0]                     s6_mark_ece;
  logic [      ECE_W-1:0]                     s6_mark_loc;
  logic [        T_W-1:0]                     s6_t;
  logic [          T_W:0]                     s6_bucket_reach;
  logic [     RATE_W-1:0]                     s6_slope;
  logic [     RATE_W-1:0]                     s6_r_min;
  logic                                       s6_idle;
  logic                                       s6_slow_start;
  logic                                       s6_no_capacity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      s6_secs_dt  <= SECS_W'((72'(dt_clip) * 72'(NS_TO_SECS)) >> SECS_SHIFT);
      s6_secs_dtc <= SECS_IDLE_W'((64'(dt_capped) * 64'(NS_TO_SECS)) >> SECS_SHIFT);
      for (int digit = 0; digit < 2; digit++) begin
        s6_growth_rows[digit] <= (IDLE_W + DIGIT_W)'(dt_capped)
            * (IDLE_W + DIGIT_W)'(growth_inverse[DIGIT_W*digit+:DIGIT_W]);
      end
      s6_age_fb <= clip_age(t_i, t_fb_i);
      s6_age_loc <= clip_age(t_i, t_loc_i);
      s6_age_cap <= clip_age(t_i, t_cap_i);
      s6_m_ece <= m_ece;
      s6_m_loc <= m_loc;
      s6_mark_ece <= (FULL_W'(m_ece) > full_scale) ? ECE_W'(full_scale) : m_ece;
      s6_mark_loc <= (FULL_W'(m_loc) > full_scale) ? ECE_W'(full_scale) : m_loc;
      s6_t <= t_i;
      s6_bucket_reach <= {1'b0, t_i} - (T_W + 1)'(params_i.bucket);
      s6_slope <= (r_min_i > (RATE_W'(params_i.a_def) << RATE_FRAC_W)) ? r_min_i
          : RATE_W'(params_i.a_def) << RATE_FRAC_W;
      s6_r_min <= r_min_i;
      s6_idle <= idle_i;
      s6_slow_start <= !sig_i.ss_done;
      s6_no_capacity <= (sig_i.tx_cap == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: loop entry
  // ---------------------------------------------------------------------------

  // The low bits of the growth product fall below the Q24 grid.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IDLE_W+INV_W-1:0] growth_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDLE_W+INV_W-GROWTH_SHIFT-1:0] growth_scaled;
  logic [GROWTH_W-1:0] growth;
  logic [ECE_W+SECS_W-1:0] prop_ece_full;
  logic [ECE_W+SECS_W-1:0] prop_loc_full;
  logic [ECE_W+SECS_W-1:0] prop_ece_scaled;
  logic [ECE_W+SECS_W-1:0] prop_loc_scaled;
  logic [SHIFT_W-1:0] prop_shift;
  logic [CUT_W-1:0] prop_ece;
  logic [CUT_W-1:0] prop_loc;
  logic [ECE_W-1:0] rise_ece;
  logic [ECE_W-1:0] rise_loc;
  logic [RATE_INT_W-1:0] r_int;
  logic [AGE_W-1:0] fb_floor;
  logic [AGE_W-1:0] cap_floor;
  logic bucket_due;

  function automatic logic [ECE_W-1:0] rise(logic [ECE_W-1:0] m, logic [ECE_W-1:0] m_prev,
                                            logic [FULL_W-1:0] full);
    logic [ECE_W-1:0] up;
    up = (m > m_prev) ? m - m_prev : '0;
    return (FULL_W'(up) > full) ? ECE_W'(full) : up;
  endfunction

  // Proportional cut, clamped to a halving
  function automatic logic [CUT_W-1:0] clamp_half(logic [ECE_W+SECS_W-1:0] cut);
    return (cut > (ECE_W + SECS_W)'(HALF)) ? HALF : cut[CUT_W-1:0];
  endfunction

  assign growth_full = (IDLE_W + INV_W)'(s6_growth_rows[0])
      + ((IDLE_W + INV_W)'(s6_growth_rows[1]) << DIGIT_W);
  assign growth_scaled = growth_full[IDLE_W+INV_W-1:GROWTH_SHIFT];
  assign growth = (growth_scaled[IDLE_W+INV_W-GROWTH_SHIFT-1:GROWTH_W] != '0) ? '1
      : growth_scaled[GROWTH_W-1:0];

  assign prop_ece_full = (ECE_W + SECS_W)'(s6_mark_ece) * (ECE_W + SECS_W)'(s6_secs_dt);
  assign prop_loc_full = (ECE_W + SECS_W)'(s6_mark_loc) * (ECE_W + SECS_W)'(s6_secs_dt);
  assign prop_shift = SHIFT_W'(PROP_SHIFT) + SHIFT_W'(params_i.m_shift);
  assign prop_ece_scaled = prop_ece_full >> prop_shift;
  assign prop_loc_scaled = prop_loc_full >> prop_shift;
  assign prop_ece = clamp_half(prop_ece_scaled);
  assign prop_loc = clamp_half(prop_loc_scaled);

  assign rise_ece = rise(s6_m_ece, m_prev_i, full_scale);
  assign rise_loc = rise(s6_m_loc, m_prev_i, full_scale);

  assign r_int = r_in_i[RATE_W-1:RATE_INT_SHIFT];
  assign fb_floor = AGE_W'(params_i.fb_floor);
  assign cap_floor = AGE_W'(params_i.fb_floor) << CAP_STALE_SHIFT;

  // elapsed(t, t_bkt) >= bucket, against t - bucket formed at stage 5
  assign bucket_due = (params_i.bucket == '0)
      || (!s6_bucket_reach[T_W] && s6_bucket_reach[T_W-1:0] >= t_bkt_i);

  // Rate times age, one row per 16-bit digit of the age
  function automatic logic [2:0][RATE_INT_W+DIGIT_W-1:0] age_rows(logic [RATE_INT_W-1:0] rate,
                                                                  logic [AGE_W-1:0] age);
    logic [2:0][RATE_INT_W+DIGIT_W-1:0] rows;
    for (int digit = 0; digit < 3; digit++) begin
      rows[digit] = (RATE_INT_W + DIGIT_W)'(rate)
          * (RATE_INT_W + DIGIT_W)'(DIGIT_W'(age >> (DIGIT_W * digit)));
    end
    return rows;
  endfunction

  logic                                        s7_valid;
  logic [  RATE_W-1:0]                         s7_r_in;
  logic [  RATE_W-1:0]                         s7_r_bkt;
  logic [     T_W-1:0]                         s7_t_bkt;
  logic [     T_W-1:0]                         s7_t;
  logic [         2:0][RATE_INT_W+DIGIT_W-1:0] s7_fb_rows;
  logic [         2:0][RATE_INT_W+DIGIT_W-1:0] s7_loc_rows;
  logic [         2:0][RATE_INT_W+DIGIT_W-1:0] s7_cap_rows;
  logic                                        s7_fb_old;
  logic                                        s7_loc_old;
  logic                                        s7_cap_old;
  logic [         2:0][    RATE_W+DIGIT_W-1:0] s7_slope_rows;
  logic [         2:0][RATE_INT_W+DIGIT_W-1:0] s7_default_rows;
  logic [GROWTH_W-1:0]                         s7_growth;
  logic [   CUT_W-1:0]                         s7_prop_ece;
  logic [   CUT_W-1:0]                         s7_prop_loc;
  logic [   ECE_W-1:0]                         s7_rise_ece;
  logic [   ECE_W-1:0]                         s7_rise_loc;
  logic [   ECE_W-1:0]                         s7_m_ece;
  logic [   ECE_W-1:0]                         s7_m_loc;
  logic [  RATE_W-1:0]                         s7_r_min;
  logic                                        s7_bucket_due;
  logic                                        s7_idle;
  logic                                        s7_slow_start;
  logic                                        s7_no_capacity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid) begin
      s7_r_in <= r_in_i;
      s7_r_bkt <= r_bkt_i;
      s7_t_bkt <= t_bkt_i;
      s7_t <= s6_t;
      s7_fb_rows <= age_rows(r_int, s6_age_fb);
      s7_loc_rows <= age_rows(r_int, s6_age_loc);
      s7_cap_rows <= age_rows(r_int, s6_age_cap);
      s7_fb_old <= s6_age_fb > fb_floor;
      s7_loc_old <= s6_age_loc > fb_floor;
      s7_cap_old <= s6_age_cap > cap_floor;
      for (int digit = 0; digit < 3; digit++) begin
        s7_slope_rows[digit] <= (RATE_W + DIGIT_W)'(s6_slope)
            * (RATE_W + DIGIT_W)'(DIGIT_W'(s6_secs_dtc >> (DIGIT_W * digit)));
        s7_default_rows[digit] <= (RATE_INT_W + DIGIT_W)'(params_i.a_def)
            * (RATE_INT_W + DIGIT_W)'(DIGIT_W'(s6_secs_dtc >> (DIGIT_W * digit)));
      end
      s7_growth <= growth;
      s7_prop_ece <= prop_ece;
      s7_prop_loc <= prop_loc;
      s7_rise_ece <= rise_ece;
      s7_rise_loc <= rise_loc;
      s7_m_ece <= s6_m_ece;
      s7_m_loc <= s6_m_loc;
      s7_r_min <= s6_r_min;
      s7_bucket_due <= bucket_due;
      s7_idle <= s6_idle;
      s7_slow_start <= s6_slow_start;
      s7_no_capacity <= s6_no_capacity;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: staleness and the rate products
  // ---------------------------------------------------------------------------

  // The compare is folded into the sum of the rows. The carry out of
  // product + ~K is set exactly when product > K, so one adder does both.
  function automatic logic beyond(logic [2:0][RATE_INT_W+DIGIT_W-1:0] rows,
                                  logic [STALE_W-1:0] limit);
    logic [STALE_W-1:0] complement;
    logic [  STALE_W:0] test;
    complement = ~limit;
    test = (STALE_W + 1)'(rows[0]) + ((STALE_W + 1)'(rows[1]) << DIGIT_W)
        + ((STALE_W + 1)'(rows[2]) << (2 * DIGIT_W)) + (STALE_W + 1)'(complement);
    return test[STALE_W];
  endfunction

  logic [STALE_W-1:0] fb_limit;
  logic [STALE_W-1:0] cap_limit;
  logic fb_stale;
  logic loc_stale;
  logic cap_stale;
  logic [RATE_W+INV_W+DIGIT_W-1:0] slope_sum;
  logic [RATE_INT_W+INV_W+DIGIT_W-1:0] default_sum;
  logic [ADD_W-1:0] add_fresh;
  logic [ADD_W-1:0] add_default;
  logic [CUT_W-1:0] deriv_ece;
  logic [CUT_W-1:0] deriv_loc;
  logic [SHIFT_W-1:0] deriv_shift;

  assign fb_limit = STALE_W'(derived_i.k_stale);
  assign cap_limit = STALE_W'(derived_i.k_stale) << CAP_STALE_SHIFT;
  assign fb_stale = s7_fb_old && beyond(s7_fb_rows, fb_limit);
  assign loc_stale = s7_loc_old && beyond(s7_loc_rows, fb_limit);
  assign cap_stale = s7_cap_old && beyond(s7_cap_rows, cap_limit);

  assign slope_sum = (RATE_W + INV_W + DIGIT_W)'(s7_slope_rows[0])
      + ((RATE_W + INV_W + DIGIT_W)'(s7_slope_rows[1]) << DIGIT_W)
      + ((RATE_W + INV_W + DIGIT_W)'(s7_slope_rows[2]) << (2 * DIGIT_W));
  assign default_sum = (RATE_INT_W + INV_W + DIGIT_W)'(s7_default_rows[0])
      + ((RATE_INT_W + INV_W + DIGIT_W)'(s7_default_rows[1]) << DIGIT_W)
      + ((RATE_INT_W + INV_W + DIGIT_W)'(s7_default_rows[2]) << (2 * DIGIT_W));
  assign add_fresh = ADD_W'(slope_sum >> SLOPE_SHIFT);
  assign add_default = ADD_W'(default_sum >> (SLOPE_SHIFT - RATE_FRAC_W));

  // rise <= M, so the derivative cut is at most 2^22 and fits its field
  assign deriv_shift = SHIFT_W'(DERIV_SHIFT) - SHIFT_W'(params_i.m_shift);
  assign deriv_ece = CUT_W'((DERIV_W + FULL_W)'(s7_rise_ece) << deriv_shift);
  assign deriv_loc = CUT_W'((DERIV_W + FULL_W)'(s7_rise_loc) << deriv_shift);

  localparam int unsigned ROW_W = RATE_W + DIGIT_W;
  localparam int unsigned DERIV_ROW_W = RATE_W + DERIV_W - 1;

  function automatic logic [1:0][ROW_W-1:0] rate_rows(logic [RATE_W-1:0] rate,
                                                      logic [2*DIGIT_W-1:0] factor);
    logic [1:0][ROW_W-1:0] rows;
    rows[0] = ROW_W'(rate) * ROW_W'(factor[0+:DIGIT_W]);
    rows[1] = ROW_W'(rate) * ROW_W'(factor[DIGIT_W+:DIGIT_W]);
    return rows;
  endfunction

  // Rate times the derivative cut, formed as rate * rise and shifted by
  // 22 - m_shift. The result stays below 2^76 because rise <= M.
  function automatic logic [DERIV_ROW_W-1:0] rate_rise(
      logic [RATE_W-1:0] rate, logic [ECE_W-1:0] rise_value, logic [SHIFT_W-1:0] shift);
    logic [RATE_W+ECE_W-1:0] product;
    product = (RATE_W + ECE_W)'(rate) * (RATE_W + ECE_W)'(rise_value);
    return DERIV_ROW_W'((RATE_W + DERIV_W + ECE_W)'(product) << shift);
  endfunction

  logic                              s8_valid;
  logic [     RATE_W-1:0]            s8_r_in;
  logic [     RATE_W-1:0]            s8_r_bkt;
  logic [        T_W-1:0]            s8_t_bkt;
  logic [        T_W-1:0]            s8_t;
  logic [            1:0][ROW_W-1:0] s8_growth_rows;
  logic [            1:0][ROW_W-1:0] s8_ece_rows;
  logic [            1:0][ROW_W-1:0] s8_loc_rows;
  logic [DERIV_ROW_W-1:0]            s8_ece_deriv;
  logic [DERIV_ROW_W-1:0]            s8_loc_deriv;
  logic                              s8_ece_half;
  logic                              s8_loc_half;
  logic                              s8_use_ece;
  logic                              s8_use_loc;
  logic                              s8_defaults;
  logic [      ADD_W-1:0]            s8_add_fresh;
  logic [      ADD_W-1:0]            s8_add_default;
  logic [      ECE_W-1:0]            s8_m_ece;
  logic [      ECE_W-1:0]            s8_m_loc;
  logic [     RATE_W-1:0]            s8_r_min;
  logic                              s8_bucket_due;
  logic                              s8_idle;
  logic                              s8_slow_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid <= 1'b0;
    end else begin
      s8_valid <= s7_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid) begin
      s8_r_in <= s7_r_in;
      s8_r_bkt <= s7_r_bkt;
      s8_t_bkt <= s7_t_bkt;
      s8_t <= s7_t;
      s8_growth_rows <= rate_rows(s7_r_in, s7_growth);
      s8_ece_rows <= rate_rows(s7_r_in, (2 * DIGIT_W)'(s7_prop_ece));
      s8_loc_rows <= rate_rows(s7_r_in, (2 * DIGIT_W)'(s7_prop_loc));
      s8_ece_deriv <= rate_rise(s7_r_in, s7_rise_ece, deriv_shift);
      s8_loc_deriv <= rate_rise(s7_r_in, s7_rise_loc, deriv_shift);
      s8_ece_half <= (deriv_ece + s7_prop_ece) >= HALF;
      s8_loc_half <= (deriv_loc + s7_prop_loc) >= HALF;
      s8_use_ece <= (s7_m_ece != '0) && !fb_stale;
      s8_use_loc <= ((s7_m_ece == '0) || fb_stale) && (s7_m_loc != '0) && !loc_stale;
      s8_defaults <= cap_stale || s7_no_capacity;
      s8_add_fresh <= add_fresh;
      s8_add_default <= add_default;
      s8_m_ece <= s7_m_ece;
      s8_m_loc <= s7_m_loc;
      s8_r_min <= s7_r_min;
      s8_bucket_due <= s7_bucket_due;
      s8_idle <= s7_idle;
      s8_slow_start <= s7_slow_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: r1 = r_in * (1 + p - c) + add
  // ---------------------------------------------------------------------------

  logic [PRODUCT_W-1:0] cut_row_low;
  logic [PRODUCT_W-1:0] cut_row_high;
  logic [PRODUCT_W-1:0] cut_row_deriv;
  logic [PRODUCT_W-1:0] add_row;
  // The fraction below the rate's LSB is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ECE_W-1:0] m_next;
  logic [RATE_W-1:0] floor_rate;
  logic [RATE_W-1:0] ceiling_rate;

  always_comb begin
    cut_row_low   = '0;
    cut_row_high  = '0;
    cut_row_deriv = '0;
    if (!s8_slow_start && s8_use_ece) begin
      if (s8_ece_half) begin
        cut_row_low = PRODUCT_W'(s8_r_in) << (UNIT_SHIFT - 1);
      end else begin
        cut_row_low   = PRODUCT_W'(s8_ece_rows[0]);
        cut_row_high  = PRODUCT_W'(s8_ece_rows[1]) << DIGIT_W;
        cut_row_deriv = PRODUCT_W'(s8_ece_deriv);
      end
    end else if (!s8_slow_start && s8_use_loc) begin
      if (s8_loc_half) begin
        cut_row_low = PRODUCT_W'(s8_r_in) << (UNIT_SHIFT - 1);
      end else begin
        cut_row_low   = PRODUCT_W'(s8_loc_rows[0]);
        cut_row_high  = PRODUCT_W'(s8_loc_rows[1]) << DIGIT_W;
        cut_row_deriv = PRODUCT_W'(s8_loc_deriv);
      end
    end
  end

  assign add_row = s8_slow_start ? '0
      : PRODUCT_W'(s8_defaults ? s8_add_default : s8_add_fresh) << UNIT_SHIFT;

  assign product = (PRODUCT_W'(s8_r_in) << UNIT_SHIFT) + PRODUCT_W'(s8_growth_rows[0])
      + (PRODUCT_W'(s8_growth_rows[1]) << DIGIT_W) + add_row - cut_row_low - cut_row_high
      - cut_row_deriv;

  assign m_next = s8_use_ece ? s8_m_ece : (s8_use_loc ? s8_m_loc : '0);
  assign floor_rate = s8_defaults ? RATE_W'(params_i.r_min_def) << RATE_FRAC_W : s8_r_min;
  assign ceiling_rate = RATE_W'(params_i.r_max) << RATE_FRAC_W;

  logic              s9_valid;
  logic [WIDE_W-1:0] s9_r1;
  logic [RATE_W-1:0] s9_r_in;
  logic [RATE_W-1:0] s9_r_bkt;
  logic [   T_W-1:0] s9_t_bkt;
  logic [   T_W-1:0] s9_t;
  logic [ ECE_W-1:0] s9_m_next;
  logic [RATE_W-1:0] s9_floor;
  logic [RATE_W-1:0] s9_lowest;
  logic              s9_pull;
  logic              s9_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid <= 1'b0;
    end else begin
      s9_valid <= s8_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s8_valid) begin
      s9_r1 <= product[UNIT_SHIFT+:WIDE_W];
      s9_r_in <= s8_r_in;
      s9_r_bkt <= s8_r_bkt;
      s9_t_bkt <= s8_t_bkt;
      s9_t <= s8_t;
      s9_m_next <= m_next;
      s9_floor <= floor_rate;
      s9_lowest <= (floor_rate > ceiling_rate) ? ceiling_rate : floor_rate;
      s9_pull <= !s8_slow_start && !s8_idle && s8_bucket_due;
      s9_restart <= s8_slow_start || s8_idle || s8_bucket_due;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: washout and clamp
  // ---------------------------------------------------------------------------

  logic signed [WASH_W-1:0] r1_wide;
  logic signed [WASH_W-1:0] bucket_wide;
  logic signed [WASH_W-1:0] floor_quad;
  logic signed [WASH_W-1:0] ceiling_quad;
  logic signed [WASH_W-1:0] washed_sum;
  logic signed [WASH_W-1:0] washed_below;
  logic signed [WASH_W-1:0] washed_above;
  // r2 is used only when it is at most r_max, which fits the rate field.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDE_W-1:0] r2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic below;
  logic above;

  assign r1_wide = WASH_W'(s9_r1);
  assign bucket_wide = WASH_W'(s9_r_bkt);
  assign floor_quad = WASH_W'(s9_floor) << 2;
  assign ceiling_quad = (WASH_W'(ceiling_rate) << 2) + WASH_W'(4);

  // The clamp compares the unshifted sum 3 * r1 + r_bkt with 4 * lo and
  // 4 * hi + 4, so it runs beside the washout adder instead of after it.
  assign washed_sum = r1_wide + (r1_wide <<< 1) + bucket_wide;
  assign washed_below = r1_wide + (r1_wide <<< 1) + bucket_wide - floor_quad;
  assign washed_above = r1_wide + (r1_wide <<< 1) + bucket_wide - ceiling_quad;

  assign r2 = s9_pull ? WIDE_W'(washed_sum >>> 2) : s9_r1;
  assign below = s9_pull ? washed_below[WASH_W-1] : (s9_r1 < WIDE_W'(s9_floor));
  assign above = s9_pull ? !washed_above[WASH_W-1] : (s9_r1 > WIDE_W'(ceiling_rate));

  assign r_o = below ? s9_lowest : (above ? ceiling_rate : r2[RATE_W-1:0]);
  assign r_in_o = s9_r_in;
  assign m_prev_o = s9_m_next;
  assign r_bkt_o = s9_restart ? r_o : s9_r_bkt;
  assign t_bkt_o = s9_restart ? s9_t : s9_t_bkt;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // No cut takes more than half of the rate
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s9_valid |-> s9_r1 >= WIDE_W'(s9_r_in >> 1))
  else $error("cs_rate_step: cut beyond a halving");

  // The new rate never exceeds the ceiling
  assert property (@(posedge clk_i) disable iff (!rst_ni) s9_valid |-> r_o <= ceiling_rate)
  else $error("cs_rate_step: rate above r_max");

  // The candidate levels are exclusive
  assert property (@(posedge clk_i) disable iff (!rst_ni) s8_valid |-> !(s8_use_ece && s8_use_loc))
  else $error("cs_rate_step: two congestion levels selected");

endmodule
