// Control step of the rate law, stages 5 to 9 of the send lane.
// Stage 5 and the first half of the loop work out everything that does not
// depend on the rate: elapsed seconds, the growth factor, the cut of each
// candidate congestion level and the additive terms. The rate enters at
// stage 6 and r' leaves stage 9, so the loop closes in four cycles. Products
// of the rate stay in carry-save form until the one sum of stage 8.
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
  localparam int unsigned AGE_W = 40;  // ages and dt clipped to 2^40 - 1 ns
  localparam int unsigned IDLE_W = $bits(params_i.idle_cap);
  localparam int unsigned BUCKET_W = $bits(params_i.bucket);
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
  localparam int unsigned PROP_W = FULL_W + SECS_W;
  localparam int unsigned PROP_POINT = PROP_SHIFT + FULL_W - 1;  // with M aligned to 2^15
  localparam int unsigned PROP_HIGH_W = PROP_W - PROP_POINT;
  localparam int unsigned PROP_ROW_W = CUT_W - 1;  // prop rows below a halving
  localparam int unsigned CUT_ROWS = 2 * PROP_ROW_W + 1 + DERIV_W;
  localparam int unsigned RATE_INT_SHIFT = RATE_FRAC_W;
  localparam int unsigned STALE_W = RATE_INT_W + AGE_W;
  localparam int unsigned CAP_STALE_SHIFT = 4;  // capacity horizon is 16 feedback horizons
  localparam int unsigned SLOPE_SHIFT = 32;
  localparam int unsigned ADD_W = 57;
  localparam int unsigned PRODUCT_W = 88;
  localparam int unsigned WIDE_W = 64;  // r1 and r2 before the clamp
  localparam int unsigned WASH_W = WIDE_W + 3;
  localparam int unsigned BLOCK_W = 17;
  localparam int unsigned BLOCKS = (WASH_W + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned PAD_W = BLOCKS * BLOCK_W;
  localparam int unsigned SHIFT_W = 5;

  // Carry-save products
  localparam int unsigned SAVE_W = 90;
  localparam int unsigned SAVE_ROWS = 72;
  localparam int unsigned SAVE_LEVELS = 10;  // 3:2 levels that take 72 rows to 2
  localparam int unsigned PAIR_BLOCKS = (SAVE_W + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned PAIR_PAD_W = PAIR_BLOCKS * BLOCK_W;
  localparam int unsigned GROWTH_FULL_W = IDLE_W + INV_W;
  localparam int unsigned SLOPE_FULL_W = RATE_W + SECS_IDLE_W;
  localparam int unsigned DEFAULT_FULL_W = RATE_INT_W + SECS_IDLE_W;
  localparam int unsigned INCREASE_W = RATE_W + GROWTH_W;
  localparam int unsigned CUT_FULL_W = RATE_W + CUT_W;

  localparam logic [INV_NS_W-1:0] NS_TO_SECS = INV_NS_W'(INV_NS);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [SECS_W-1:0] SECS_MAX = SECS_W'((72'(AGE_MAX) * 72'(NS_TO_SECS)) >> SECS_SHIFT);
  localparam logic [CUT_W-1:0] HALF = CUT_W'(1) << (UNIT_SHIFT - 1);

  typedef logic [SAVE_W-1:0] save_row_t;

  // A sum held as two rows, so that no carry runs through it yet
  typedef struct packed {
    save_row_t carry_row;
    save_row_t sum_row;
  } save_t;

  function automatic logic [AGE_W-1:0] clip_age(logic [T_W-1:0] t_now, logic [T_W-1:0] t_then);
    logic [T_W-1:0] age;
    age = cs_elapsed(t_now, t_then);
    return (age[T_W-1:AGE_W] != '0) ? AGE_MAX : age[AGE_W-1:0];
  endfunction

  // Sum of the first count rows in carry-save form, by levels of 3:2
  // compressors. The rows are nonnegative, so no row of any level exceeds
  // the total, and both rows of the result fit wherever the total fits.
  function automatic save_t carry_save(save_row_t [SAVE_ROWS-1:0] rows, int unsigned count);
    save_row_t [SAVE_ROWS-1:0] level;
    save_row_t first;
    save_row_t second;
    save_row_t third;
    int unsigned left;
    int unsigned kept;
    level = rows;
    left  = count;
    for (int step = 0; step < SAVE_LEVELS; step++) begin
      if (left > 2) begin
        kept = 0;
        for (int unsigned group = 0; group < SAVE_ROWS / 3; group++) begin
          if (3 * group + 3 <= left) begin
            first = level[3*group];
            second = level[3*group+1];
            third = level[3*group+2];
            level[kept] = first ^ second ^ third;
            level[kept+1] = ((first & second) | (first & third) | (second & third)) << 1;
            kept += 2;
          end
        end
        for (int unsigned row = 0; row < SAVE_ROWS; row++) begin
          if (row >= left - left % 3 && row < left) begin
            level[kept] = level[row];
            kept += 1;
          end
        end
        left = kept;
      end
    end
    return '{carry_row: level[1], sum_row: level[0]};
  endfunction

  // a + b in blocks of BLOCK_W bits, each summed for both carries in and
  // picked by the carry out of the block below, for the products that leave
  // carry-save form outside the loop
  function automatic save_row_t pair_sum(save_row_t a, save_row_t b);
    logic [PAIR_PAD_W-1:0] a_padded;
    logic [PAIR_PAD_W-1:0] b_padded;
    logic [BLOCK_W:0] without_carry;
    logic [BLOCK_W:0] with_carry;
    logic carry;
    // The padding above the sum is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAIR_PAD_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    a_padded = PAIR_PAD_W'(a);
    b_padded = PAIR_PAD_W'(b);
    carry = 1'b0;
    total = '0;
    for (int block = 0; block < PAIR_BLOCKS; block++) begin
      without_carry = (BLOCK_W + 1)'(a_padded[block*BLOCK_W+:BLOCK_W])
          + (BLOCK_W + 1)'(b_padded[block*BLOCK_W+:BLOCK_W]);
      with_carry = (BLOCK_W + 1)'(a_padded[block*BLOCK_W+:BLOCK_W])
          + (BLOCK_W + 1)'(b_padded[block*BLOCK_W+:BLOCK_W]) + (BLOCK_W + 1)'(1);
      total[block*BLOCK_W+:BLOCK_W] = carry ? with_carry[BLOCK_W-1:0] : without_carry[BLOCK_W-1:0];
      carry = carry ? with_carry[BLOCK_W] : without_carry[BLOCK_W];
    end
    return total[SAVE_W-1:0];
  endfunction

  // Rows of a times b, one for each of the low count bits of b
  function automatic save_row_t [SAVE_ROWS-1:0] product_rows(save_row_t a, logic [SAVE_ROWS-1:0] b,
                                                             int unsigned count);
    save_row_t [SAVE_ROWS-1:0] rows;
    rows = '0;
    for (int unsigned row = 0; row < SAVE_ROWS; row++) begin
      if (row < count) rows[row] = (a << row) & {SAVE_W{b[row]}};
    end
    return rows;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 5
  // ---------------------------------------------------------------------------

  logic      [     IDLE_W-1:0] dt_capped;
  logic      [      INV_W-1:0] growth_inverse;
  logic      [     FULL_W-1:0] full_scale;
  logic      [      ECE_W-1:0] m_ece;
  logic      [      ECE_W-1:0] m_loc;
  logic      [     FULL_W-1:0] align_shift;
  save_t                       secs_save;
  logic      [   SECS_SHIFT:0] secs_low;
  logic      [SECS_IDLE_W-1:0] secs_capped;
  logic      [SECS_IDLE_W-1:0] secs_idle;
  logic      [SECS_IDLE_W-1:0] secs_idle_q;
  logic      [     IDLE_W-1:0] idle_cap_q;
  logic      [   BUCKET_W-1:0] bucket_q;
  save_t                       growth_save;

  save_t                       secs_idle_save;
  save_t                       secs_idle_save_q;
  // The fraction below the second is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  save_row_t                   secs_idle_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // min(m, M) << (15 - m_shift), which is at most 2^15. The proportional
  // product then has its binary point at a fixed bit for every M.
  function automatic logic [FULL_W-1:0] aligned_mark(logic [ECE_W-1:0] m, logic [FULL_W-1:0] full,
                                                     logic [FULL_W-1:0] shift);
    logic [FULL_W-1:0] mark;
    mark = (FULL_W'(m) > full) ? full : FULL_W'(m);
    return mark << shift;
  endfunction

  // The clips select after the constant products, which then start at dt.
  // secs(dt) stays a pair with the carry out of its 28 fraction bits, and
  // stage 6 takes both whole parts into the mark product.
  assign secs_save = carry_save(
      product_rows(SAVE_W'(dt_i[AGE_W-1:0]), SAVE_ROWS'(NS_TO_SECS), INV_NS_W), INV_NS_W
  );
  assign secs_low = (SECS_SHIFT + 1)'(secs_save.sum_row[SECS_SHIFT-1:0])
      + (SECS_SHIFT + 1)'(secs_save.carry_row[SECS_SHIFT-1:0]);
  assign secs_capped = SECS_IDLE_W'((64'(dt_i[IDLE_W-1:0]) * 64'(NS_TO_SECS)) >> SECS_SHIFT);
  // secs(idle_cap) takes two cycles, a pair and then its sum, and is
  // registered three cycles behind the parameters, which change only while
  // the engine is idle. Synthesis otherwise shares one multiplier between it
  // and secs(dt) behind the idle select. The private copies of idle_cap and
  // the bucket length keep the parameter registers' wires off these products
  // and sums.
  assign secs_idle_save = carry_save(
      product_rows(SAVE_W'(idle_cap_q), SAVE_ROWS'(NS_TO_SECS), INV_NS_W), INV_NS_W
  );
  assign secs_idle_full = pair_sum(secs_idle_save_q.sum_row, secs_idle_save_q.carry_row);
  assign secs_idle = SECS_IDLE_W'(secs_idle_full >> SECS_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cap_q <= '0;
      bucket_q <= '0;
      secs_idle_save_q <= '0;
      secs_idle_q <= '0;
    end else begin
      idle_cap_q <= params_i.idle_cap;
      bucket_q <= params_i.bucket;
      secs_idle_save_q <= secs_idle_save;
      secs_idle_q <= secs_idle;
    end
  end

  assign dt_capped = idle_i ? params_i.idle_cap : dt_i[IDLE_W-1:0];
  assign growth_inverse = sig_i.ss_done ? derived_i.inv_probe : derived_i.inv_ss;
  assign full_scale = FULL_W'(1) << params_i.m_shift;
  assign m_ece = sig_i.tx_ece;
  assign m_loc = ECE_W'(sig_i.tx_loc) << 5;
  assign align_shift = FULL_W'(FULL_W - 1) - FULL_W'(params_i.m_shift);

  assign growth_save = carry_save(
      product_rows(SAVE_W'(dt_capped), SAVE_ROWS'(growth_inverse), INV_W), INV_W
  );

  logic                     s6_valid;
  logic [       SECS_W-1:0] s6_secs_sum;
  logic [       SECS_W-1:0] s6_secs_carry;
  logic                     s6_secs_in;
  logic [  SECS_IDLE_W-1:0] s6_secs_dtc;
  logic [GROWTH_FULL_W-1:0] s6_growth_sum;
  logic [GROWTH_FULL_W-1:0] s6_growth_carry;
  logic [        AGE_W-1:0] s6_age_fb;
  logic [        AGE_W-1:0] s6_age_loc;
  logic [        AGE_W-1:0] s6_age_cap;
  logic [        ECE_W-1:0] s6_m_ece;
  logic [        ECE_W-1:0] s6_m_loc;
  logic [       FULL_W-1:0] s6_mark_ece;
  logic [       FULL_W-1:0] s6_mark_loc;
  logic [          T_W-1:0] s6_t;
  logic [            T_W:0] s6_bucket_reach;
  logic [       RATE_W-1:0] s6_r_min;
  logic                     s6_idle;
  logic                     s6_slow_start;
  logic                     s6_no_capacity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      if (dt_i[T_W-1:AGE_W] != '0) begin
        s6_secs_sum <= SECS_MAX;
        s6_secs_carry <= '0;
        s6_secs_in <= 1'b0;
      end else begin
        s6_secs_sum <= secs_save.sum_row[SECS_SHIFT+:SECS_W];
        s6_secs_carry <= secs_save.carry_row[SECS_SHIFT+:SECS_W];
        s6_secs_in <= secs_low[SECS_SHIFT];
      end
      s6_secs_dtc <= idle_i ? secs_idle_q : secs_capped;
      s6_growth_sum <= growth_save.sum_row[GROWTH_FULL_W-1:0];
      s6_growth_carry <= growth_save.carry_row[GROWTH_FULL_W-1:0];
      s6_age_fb <= clip_age(t_i, t_fb_i);
      s6_age_loc <= clip_age(t_i, t_loc_i);
      s6_age_cap <= clip_age(t_i, t_cap_i);
      s6_m_ece <= m_ece;
      s6_m_loc <= m_loc;
      s6_mark_ece <= aligned_mark(m_ece, full_scale, align_shift);
      s6_mark_loc <= aligned_mark(m_loc, full_scale, align_shift);
      s6_t <= t_i;
      s6_bucket_reach <= {1'b0, t_i} - (T_W + 1)'(bucket_q);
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
  logic [GROWTH_FULL_W-1:0] growth_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROWTH_FULL_W-GROWTH_SHIFT-1:0] growth_scaled;
  logic [GROWTH_W-1:0] growth;
  // The pairs fit in the product's width, and only the carry out of the
  // fraction is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  save_t prop_ece_save;
  save_t prop_loc_save;
  logic [PROP_POINT:0] prop_ece_low;
  logic [PROP_POINT:0] prop_loc_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHIFT_W-1:0] deriv_shift;
  logic [ECE_W-1:0] rise_ece;
  logic [ECE_W-1:0] rise_loc;
  logic [RATE_INT_W-1:0] r_int;
  logic [AGE_W-1:0] fb_floor;
  logic [AGE_W-1:0] cap_floor;
  logic bucket_due;
  save_t fb_age_save;
  save_t loc_age_save;
  save_t cap_age_save;
  save_t slope_save;
  save_t default_save;

  function automatic logic [ECE_W-1:0] rise(logic [ECE_W-1:0] m, logic [ECE_W-1:0] m_prev,
                                            logic [FULL_W-1:0] full);
    logic [ECE_W-1:0] up;
    up = (m > m_prev) ? m - m_prev : '0;
    return (FULL_W'(up) > full) ? ECE_W'(full) : up;
  endfunction

  // rise <= M, so the derivative cut rise << (22 - m_shift) is at most 2^22
  function automatic logic [CUT_W-1:0] deriv(logic [ECE_W-1:0] rise_value,
                                             logic [SHIFT_W-1:0] shift);
    return CUT_W'((DERIV_W + FULL_W)'(rise_value) << shift);
  endfunction

  // Aligned mark times secs(dt), from both rows of the secs pair and its
  // carry in, 33 rows
  function automatic save_t mark_save(logic [FULL_W-1:0] mark, logic [SECS_W-1:0] secs_sum,
                                      logic [SECS_W-1:0] secs_carry, logic secs_in);
    save_row_t [SAVE_ROWS-1:0] rows;
    save_row_t [SAVE_ROWS-1:0] carry_rows;
    rows = product_rows(SAVE_W'(secs_sum), SAVE_ROWS'(mark), FULL_W);
    carry_rows = product_rows(SAVE_W'(secs_carry), SAVE_ROWS'(mark), FULL_W);
    for (int unsigned row = 0; row < FULL_W; row++) begin
      rows[FULL_W+row] = carry_rows[row];
    end
    rows[2*FULL_W] = SAVE_W'(mark) & {SAVE_W{secs_in}};
    return carry_save(rows, 2 * FULL_W + 1);
  endfunction

  // Rate times age, for the staleness tests
  function automatic save_t age_save(logic [RATE_INT_W-1:0] rate, logic [AGE_W-1:0] age);
    return carry_save(product_rows(SAVE_W'(rate), SAVE_ROWS'(age), AGE_W), AGE_W);
  endfunction

  assign growth_full = s6_growth_sum + s6_growth_carry;
  assign growth_scaled = growth_full[GROWTH_FULL_W-1:GROWTH_SHIFT];
  assign growth = (growth_scaled[GROWTH_FULL_W-GROWTH_SHIFT-1:GROWTH_W] != '0) ? '1
      : growth_scaled[GROWTH_W-1:0];

  // The proportional product stays a pair. Only the carry out of its
  // fraction is resolved here, so stage 7 adds the two whole parts and this
  // bit to get exactly product >> 23.
  assign prop_ece_save = mark_save(s6_mark_ece, s6_secs_sum, s6_secs_carry, s6_secs_in);
  assign prop_loc_save = mark_save(s6_mark_loc, s6_secs_sum, s6_secs_carry, s6_secs_in);
  assign prop_ece_low = (PROP_POINT + 1)'(prop_ece_save.sum_row[PROP_POINT-1:0])
      + (PROP_POINT + 1)'(prop_ece_save.carry_row[PROP_POINT-1:0]);
  assign prop_loc_low = (PROP_POINT + 1)'(prop_loc_save.sum_row[PROP_POINT-1:0])
      + (PROP_POINT + 1)'(prop_loc_save.carry_row[PROP_POINT-1:0]);

  assign deriv_shift = SHIFT_W'(DERIV_SHIFT) - SHIFT_W'(params_i.m_shift);
  assign rise_ece = rise(s6_m_ece, m_prev_i, full_scale);
  assign rise_loc = rise(s6_m_loc, m_prev_i, full_scale);

  assign r_int = r_in_i[RATE_W-1:RATE_INT_SHIFT];
  assign fb_floor = AGE_W'(params_i.fb_floor);
  assign cap_floor = AGE_W'(params_i.fb_floor) << CAP_STALE_SHIFT;

  // elapsed(t, t_bkt) >= bucket, against t - bucket formed at stage 5
  assign bucket_due = (bucket_q == '0)
      || (!s6_bucket_reach[T_W] && s6_bucket_reach[T_W-1:0] >= t_bkt_i);

  assign fb_age_save = age_save(r_int, s6_age_fb);
  assign loc_age_save = age_save(r_int, s6_age_loc);
  assign cap_age_save = age_save(r_int, s6_age_cap);
  assign slope_save = carry_save(
      product_rows(SAVE_W'(s6_r_min), SAVE_ROWS'(s6_secs_dtc), SECS_IDLE_W), SECS_IDLE_W
  );
  assign default_save = carry_save(
      product_rows(SAVE_W'(params_i.a_def), SAVE_ROWS'(s6_secs_dtc), SECS_IDLE_W), SECS_IDLE_W
  );

  logic                      s7_valid;
  logic [        RATE_W-1:0] s7_r_in;
  logic [        RATE_W-1:0] s7_r_bkt;
  logic [           T_W-1:0] s7_t_bkt;
  logic [           T_W-1:0] s7_t;
  logic [       STALE_W-1:0] s7_fb_sum;
  logic [       STALE_W-1:0] s7_fb_carry;
  logic [       STALE_W-1:0] s7_loc_sum;
  logic [       STALE_W-1:0] s7_loc_carry;
  logic [       STALE_W-1:0] s7_cap_sum;
  logic [       STALE_W-1:0] s7_cap_carry;
  logic                      s7_fb_old;
  logic                      s7_loc_old;
  logic                      s7_cap_old;
  logic [  SLOPE_FULL_W-1:0] s7_slope_sum;
  logic [  SLOPE_FULL_W-1:0] s7_slope_carry;
  logic [DEFAULT_FULL_W-1:0] s7_default_sum;
  logic [DEFAULT_FULL_W-1:0] s7_default_carry;
  logic [      GROWTH_W-1:0] s7_growth;
  logic [   PROP_HIGH_W-1:0] s7_prop_ece_sum;
  logic [   PROP_HIGH_W-1:0] s7_prop_ece_carry;
  logic                      s7_prop_ece_in;
  logic [   PROP_HIGH_W-1:0] s7_prop_loc_sum;
  logic [   PROP_HIGH_W-1:0] s7_prop_loc_carry;
  logic                      s7_prop_loc_in;
  logic [         CUT_W-1:0] s7_deriv_ece;
  logic [         CUT_W-1:0] s7_deriv_loc;
  logic [         ECE_W-1:0] s7_m_ece;
  logic [         ECE_W-1:0] s7_m_loc;
  logic [        RATE_W-1:0] s7_r_min;
  logic                      s7_bucket_due;
  logic                      s7_idle;
  logic                      s7_slow_start;
  logic                      s7_no_capacity;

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
      s7_fb_sum <= fb_age_save.sum_row[STALE_W-1:0];
      s7_fb_carry <= fb_age_save.carry_row[STALE_W-1:0];
      s7_loc_sum <= loc_age_save.sum_row[STALE_W-1:0];
      s7_loc_carry <= loc_age_save.carry_row[STALE_W-1:0];
      s7_cap_sum <= cap_age_save.sum_row[STALE_W-1:0];
      s7_cap_carry <= cap_age_save.carry_row[STALE_W-1:0];
      s7_fb_old <= s6_age_fb > fb_floor;
      s7_loc_old <= s6_age_loc > fb_floor;
      s7_cap_old <= s6_age_cap > cap_floor;
      s7_slope_sum <= slope_save.sum_row[SLOPE_FULL_W-1:0];
      s7_slope_carry <= slope_save.carry_row[SLOPE_FULL_W-1:0];
      s7_default_sum <= default_save.sum_row[DEFAULT_FULL_W-1:0];
      s7_default_carry <= default_save.carry_row[DEFAULT_FULL_W-1:0];
      s7_growth <= growth;
      s7_prop_ece_sum <= prop_ece_save.sum_row[PROP_W-1:PROP_POINT];
      s7_prop_ece_carry <= prop_ece_save.carry_row[PROP_W-1:PROP_POINT];
      s7_prop_ece_in <= prop_ece_low[PROP_POINT];
      s7_prop_loc_sum <= prop_loc_save.sum_row[PROP_W-1:PROP_POINT];
      s7_prop_loc_carry <= prop_loc_save.carry_row[PROP_W-1:PROP_POINT];
      s7_prop_loc_in <= prop_loc_low[PROP_POINT];
      s7_deriv_ece <= deriv(rise_ece, deriv_shift);
      s7_deriv_loc <= deriv(rise_loc, deriv_shift);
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
  // Stage 7: staleness, selection and the rate products
  // ---------------------------------------------------------------------------

  // The compare is folded into the sum of the two rows. The carry out of
  // product + ~K is set exactly when product > K, so one adder does both.
  function automatic logic beyond(logic [STALE_W-1:0] sum, logic [STALE_W-1:0] carry,
                                  logic [STALE_W-1:0] limit);
    logic [STALE_W-1:0] complement;
    logic [  STALE_W:0] test;
    complement = ~limit;
    test = (STALE_W + 1)'(sum) + (STALE_W + 1)'(carry) + (STALE_W + 1)'(complement);
    return test[STALE_W];
  endfunction

  // Rate times the whole cut of one level, the proportional pair, its carry
  // in and the derivative. Below a halving each part of the pair is under
  // 2^23, so its low 23 bits are the whole part. At a halving the rows are
  // wrong and unused.
  function automatic save_t cut_save(logic [RATE_W-1:0] rate, logic [PROP_ROW_W-1:0] prop_sum,
                                     logic [PROP_ROW_W-1:0] prop_carry, logic prop_in,
                                     logic [CUT_W-1:0] deriv_value);
    save_row_t [SAVE_ROWS-1:0] rows;
    save_row_t [SAVE_ROWS-1:0] carry_rows;
    save_row_t [SAVE_ROWS-1:0] deriv_rows;
    rows = product_rows(SAVE_W'(rate), SAVE_ROWS'(prop_sum), PROP_ROW_W);
    carry_rows = product_rows(SAVE_W'(rate), SAVE_ROWS'(prop_carry), PROP_ROW_W);
    deriv_rows = product_rows(SAVE_W'(rate), SAVE_ROWS'(deriv_value), DERIV_W);
    for (int unsigned row = 0; row < PROP_ROW_W; row++) begin
      rows[PROP_ROW_W+row] = carry_rows[row];
    end
    rows[2*PROP_ROW_W] = SAVE_W'(rate) & {SAVE_W{prop_in}};
    for (int unsigned row = 0; row < DERIV_W; row++) begin
      rows[2*PROP_ROW_W+1+row] = deriv_rows[row];
    end
    return carry_save(rows, CUT_ROWS);
  endfunction

  logic [STALE_W-1:0] fb_limit;
  logic [STALE_W-1:0] cap_limit;
  logic fb_stale;
  logic loc_stale;
  logic cap_stale;
  logic use_ece;
  logic use_loc;
  logic defaults;
  logic [PROP_HIGH_W:0] prop_ece;
  logic [PROP_HIGH_W:0] prop_loc;
  logic ece_half;
  logic loc_half;
  // The products are below 2^89 and 2^73, and the shifts drop their low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOPE_FULL_W-1:0] slope_full;
  logic [DEFAULT_FULL_W-1:0] default_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADD_W-1:0] add_fresh;
  logic [ADD_W-1:0] add_default;
  save_t increase_save;
  save_t ece_cut;
  save_t loc_cut;
  save_t halving;
  save_t cut;

  assign fb_limit = STALE_W'(derived_i.k_stale);
  assign cap_limit = STALE_W'(derived_i.k_stale) << CAP_STALE_SHIFT;
  assign fb_stale = s7_fb_old && beyond(s7_fb_sum, s7_fb_carry, fb_limit);
  assign loc_stale = s7_loc_old && beyond(s7_loc_sum, s7_loc_carry, fb_limit);
  assign cap_stale = s7_cap_old && beyond(s7_cap_sum, s7_cap_carry, cap_limit);

  assign use_ece = (s7_m_ece != '0) && !fb_stale;
  assign use_loc = ((s7_m_ece == '0) || fb_stale) && (s7_m_loc != '0) && !loc_stale;
  assign defaults = cap_stale || s7_no_capacity;
  // cp + cd against a halving, with cp = product >> 23 unclamped
  assign prop_ece = (PROP_HIGH_W + 1)'(s7_prop_ece_sum) + (PROP_HIGH_W + 1)'(s7_prop_ece_carry)
      + (PROP_HIGH_W + 1)'(s7_prop_ece_in);
  assign prop_loc = (PROP_HIGH_W + 1)'(s7_prop_loc_sum) + (PROP_HIGH_W + 1)'(s7_prop_loc_carry)
      + (PROP_HIGH_W + 1)'(s7_prop_loc_in);
  assign ece_half = (prop_ece + (PROP_HIGH_W + 1)'(s7_deriv_ece)) >= (PROP_HIGH_W + 1)'(HALF);
  assign loc_half = (prop_loc + (PROP_HIGH_W + 1)'(s7_deriv_loc)) >= (PROP_HIGH_W + 1)'(HALF);

  assign slope_full = SLOPE_FULL_W'(pair_sum(SAVE_W'(s7_slope_sum), SAVE_W'(s7_slope_carry)));
  assign default_full = DEFAULT_FULL_W'(pair_sum(
      SAVE_W'(s7_default_sum), SAVE_W'(s7_default_carry)
  ));
  assign add_fresh = ADD_W'(slope_full >> SLOPE_SHIFT);
  assign add_default = ADD_W'(default_full >> (SLOPE_SHIFT - RATE_FRAC_W));

  // r_in times p and times the cut of each nonzero level, in carry-save form
  assign increase_save = carry_save(
      product_rows(SAVE_W'(s7_r_in), SAVE_ROWS'(s7_growth), GROWTH_W), GROWTH_W
  );
  assign ece_cut = cut_save(
      s7_r_in,
      s7_prop_ece_sum[PROP_ROW_W-1:0],
      s7_prop_ece_carry[PROP_ROW_W-1:0],
      s7_prop_ece_in,
      s7_deriv_ece
  );
  assign loc_cut = cut_save(
      s7_r_in,
      s7_prop_loc_sum[PROP_ROW_W-1:0],
      s7_prop_loc_carry[PROP_ROW_W-1:0],
      s7_prop_loc_in,
      s7_deriv_loc
  );

  // The cut of the chosen level, r_in << 23 when it is clamped to a halving
  always_comb begin
    halving = '{carry_row: '0, sum_row: SAVE_W'(s7_r_in) << (UNIT_SHIFT - 1)};
    cut = '0;
    if (!s7_slow_start && use_ece) begin
      cut = ece_half ? halving : ece_cut;
    end else if (!s7_slow_start && use_loc) begin
      cut = loc_half ? halving : loc_cut;
    end
  end

  logic                  s8_valid;
  logic [    RATE_W-1:0] s8_r_in;
  logic [    RATE_W-1:0] s8_r_bkt;
  logic [       T_W-1:0] s8_t_bkt;
  logic [       T_W-1:0] s8_t;
  logic [INCREASE_W-1:0] s8_increase_sum;
  logic [INCREASE_W-1:0] s8_increase_carry;
  logic [CUT_FULL_W-1:0] s8_cut_sum;
  logic [CUT_FULL_W-1:0] s8_cut_carry;
  logic [     ADD_W-1:0] s8_add_fresh;
  logic [     ADD_W-1:0] s8_add_default;
  logic                  s8_use_ece;
  logic                  s8_use_loc;
  logic                  s8_defaults;
  logic [     ECE_W-1:0] s8_m_ece;
  logic [     ECE_W-1:0] s8_m_loc;
  logic [    RATE_W-1:0] s8_r_min;
  logic                  s8_bucket_due;
  logic                  s8_idle;
  logic                  s8_slow_start;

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
      s8_increase_sum <= increase_save.sum_row[INCREASE_W-1:0];
      s8_increase_carry <= increase_save.carry_row[INCREASE_W-1:0];
      s8_cut_sum <= cut.sum_row[CUT_FULL_W-1:0];
      s8_cut_carry <= cut.carry_row[CUT_FULL_W-1:0];
      s8_add_fresh <= add_fresh;
      s8_add_default <= add_default;
      s8_use_ece <= use_ece;
      s8_use_loc <= use_loc;
      s8_defaults <= defaults;
      s8_m_ece <= s7_m_ece;
      s8_m_loc <= s7_m_loc;
      s8_r_min <= s7_r_min;
      s8_bucket_due <= s7_bucket_due;
      s8_idle <= s7_idle;
      s8_slow_start <= s7_slow_start;
    end
  end

  // a + b + c modulo 2^WASH_W. One row of 3:2 compressors, then blocks of
  // BLOCK_W bits summed for both carries in and picked by the carry out of
  // the block below. We write the adder out because synthesis built the
  // plain sums of stages 8 and 9 as long carry chains.
  function automatic logic [WASH_W-1:0] split_sum(logic [WASH_W-1:0] a, logic [WASH_W-1:0] b,
                                                  logic [WASH_W-1:0] c);
    logic [PAD_W-1:0] sum_row;
    logic [PAD_W-1:0] carry_row;
    logic [BLOCK_W:0] without_carry;
    logic [BLOCK_W:0] with_carry;
    logic carry;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    sum_row = '0;
    carry_row = '0;
    sum_row[WASH_W-1:0] = a ^ b ^ c;
    carry_row[WASH_W:1] = (a & b) | (a & c) | (b & c);
    carry = 1'b0;
    total = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      without_carry = (BLOCK_W + 1)'(sum_row[block*BLOCK_W+:BLOCK_W])
          + (BLOCK_W + 1)'(carry_row[block*BLOCK_W+:BLOCK_W]);
      with_carry = (BLOCK_W + 1)'(sum_row[block*BLOCK_W+:BLOCK_W])
          + (BLOCK_W + 1)'(carry_row[block*BLOCK_W+:BLOCK_W]) + (BLOCK_W + 1)'(1);
      total[block*BLOCK_W+:BLOCK_W] = carry ? with_carry[BLOCK_W-1:0] : without_carry[BLOCK_W-1:0];
      carry = carry ? with_carry[BLOCK_W] : without_carry[BLOCK_W];
    end
    return total[WASH_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 8: r1 = r_in * (1 + p - c) + add
  // ---------------------------------------------------------------------------

  // The cut is subtracted as ~sum + ~carry + 2, and the 2 sits in the low
  // bits of the add row, which are zero.
  logic [PRODUCT_W-1:0] add_row;
  // The fraction below the rate's LSB is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ECE_W-1:0] m_next;
  logic [RATE_W-1:0] floor_rate;
  logic [RATE_W-1:0] default_floor;
  logic [RATE_W-1:0] ceiling_rate;

  assign add_row = s8_slow_start ? PRODUCT_W'(2)
      : (PRODUCT_W'(s8_defaults ? s8_add_default : s8_add_fresh) << UNIT_SHIFT) | PRODUCT_W'(2);

  assign product = (PRODUCT_W'(s8_r_in) << UNIT_SHIFT) + PRODUCT_W'(s8_increase_sum)
      + PRODUCT_W'(s8_increase_carry) + add_row + ~PRODUCT_W'(s8_cut_sum)
      + ~PRODUCT_W'(s8_cut_carry);

  assign m_next = s8_use_ece ? s8_m_ece : (s8_use_loc ? s8_m_loc : '0);
  assign default_floor = RATE_W'(params_i.r_min_def) << RATE_FRAC_W;
  assign floor_rate = s8_defaults ? default_floor : s8_r_min;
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
  logic [WASH_W-1:0] s9_bucket_below;
  logic [WASH_W-1:0] s9_bucket_above;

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
      // Both floors are worked through and picked last, off the defaults
      // flag's fan-out.
      if (s8_defaults) begin
        s9_lowest <= (default_floor > ceiling_rate) ? ceiling_rate : default_floor;
        s9_bucket_below <= split_sum(WASH_W'(s8_r_bkt), ~(WASH_W'(default_floor) << 2), WASH_W'(1));
      end else begin
        s9_lowest <= (s8_r_min > ceiling_rate) ? ceiling_rate : s8_r_min;
        s9_bucket_below <= split_sum(WASH_W'(s8_r_bkt), ~(WASH_W'(s8_r_min) << 2), WASH_W'(1));
      end
      s9_pull <= !s8_slow_start && !s8_idle && s8_bucket_due;
      s9_restart <= s8_slow_start || s8_idle || s8_bucket_due;
      s9_bucket_above <= split_sum(
          WASH_W'(s8_r_bkt), ~((WASH_W'(ceiling_rate) << 2) + WASH_W'(4)), WASH_W'(1)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: washout and clamp
  // ---------------------------------------------------------------------------


  logic signed [WASH_W-1:0] r1_wide;
  logic signed [WASH_W-1:0] bucket_wide;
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

  // The clamp compares the unshifted sum 3 * r1 + r_bkt with 4 * lo and
  // 4 * hi + 4, so it runs beside the washout adder instead of after it.
  // r_bkt less each bound comes from stage 8, so each compare adds three rows.
  assign washed_sum = split_sum(r1_wide, r1_wide <<< 1, bucket_wide);
  assign washed_below = split_sum(r1_wide, r1_wide <<< 1, s9_bucket_below);
  assign washed_above = split_sum(r1_wide, r1_wide <<< 1, s9_bucket_above);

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
