// Staged and active parameter sets, the PARAM_LOAD checker and the derived
// constants.
//
// Software writes the staged set as 32 words. A check runs four shift-add
// multipliers and two restoring dividers side by side for 38 cycles, then
// compares every relation in one cycle. A commit copies the staged set and its
// derived constants into the active set. The staged set must not change from
// the start of a check to the commit, and the write port refuses it meanwhile.
module cs_csr_param
  import cs_pkg::*;
#(
    localparam int unsigned WORDS = 32,
    localparam int unsigned WORD_INDEX_W = $clog2(WORDS)
) (
    input  logic                           clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Staged set write and read of either set
    input  logic                           write_i,
    input  logic        [WORD_INDEX_W-1:0] write_index_i,
    input  logic        [            31:0] write_data_i,
    input  logic        [             3:0] write_strb_i,
    input  logic                           read_active_i,
    input  logic        [WORD_INDEX_W-1:0] read_index_i,
    output logic        [            31:0] read_data_o,
    // Check and commit
    input  logic                           check_start_i,
    output logic                           check_done_o,
    output logic        [            15:0] violations_o,
    input  logic                           commit_i,
    output cs_param_t                      params_o,
    output cs_derived_t                    derived_o
);

  typedef logic [WORDS-1:0][31:0] words_t;

  localparam logic [29:0] NS_PER_S = 30'd1000000000;
  localparam int unsigned INV_SHIFT = 50;
  localparam int unsigned QUOTIENT_W = 33;
  localparam int unsigned HORIZON_W = WIN_W + 7;

  // Relation bits, CMD_STATUS bit 16 + index
  localparam int unsigned V_GAP_HORIZON = 0;
  localparam int unsigned V_FLOOR_WINDOW = 1;
  localparam int unsigned V_TIME_ORDER = 2;
  localparam int unsigned V_FLOOR_SEED = 3;
  localparam int unsigned V_FLOOR_CEILING = 4;
  localparam int unsigned V_FLOOR_CLAMP = 5;
  localparam int unsigned V_RATE_CLAMP = 6;
  localparam int unsigned V_Q_SHIFT = 8;
  localparam int unsigned V_CTRL_INTERVAL = 9;
  localparam int unsigned V_WINDOWS = 10;
  localparam int unsigned V_RATES = 11;
  localparam int unsigned V_M_SHIFT = 12;
  localparam int unsigned V_TIME_CONSTANTS = 13;
  localparam int unsigned V_COUNTS = 14;

  // Format limits
  localparam logic [3:0] Q_SHIFT_MAX = 4'd8;
  localparam logic [3:0] M_SHIFT_MIN = 4'd5;
  localparam logic [3:0] M_SHIFT_MAX = 4'd13;
  localparam logic [31:0] CTRL_INTERVAL_MIN = 32'd1000000;
  localparam logic [WIN_W-1:0] WINDOW_MAX = WIN_W'(64'd1 << 32);
  localparam logic [RATE_INT_W-1:0] RATE_MAX = RATE_INT_W'(64'd1 << 37);
  localparam logic [35:0] TIME_CONSTANT_MIN = 36'd1 << 18;

  localparam cs_derived_t DERIVED_DEFAULT = '{
      inv_ss: 32'((64'd1 << INV_SHIFT) / 64'(CS_PARAM_DEFAULT.t_ss)),
      inv_probe: 32'((64'd1 << INV_SHIFT) / 64'(CS_PARAM_DEFAULT.t_probe)),
      k_stale: 56'(64'd4 * 64'(CS_PARAM_DEFAULT.b_target) * 64'(NS_PER_S))
  };

  // Register layout of one set
  function automatic words_t to_words(cs_param_t set);
    words_t words = '0;
    words[0][3:0] = set.q_shift;
    words[0][11:8] = set.m_shift;
    words[0][18:16] = set.gap_shift;
    words[1][19:0] = set.b_target;
    {words[3], words[2]} = 64'(set.w_init);
    {words[5], words[4]} = 64'(set.w_min);
    {words[7], words[6]} = 64'(set.w_max);
    {words[9], words[8]} = 64'(set.a_def);
    {words[11], words[10]} = 64'(set.r_min_def);
    {words[13], words[12]} = 64'(set.r_seed);
    {words[15], words[14]} = 64'(set.r_max);
    {words[17], words[16]} = 64'(set.r_min_ceil);
    {words[19], words[18]} = 64'(set.t_ss);
    {words[21], words[20]} = 64'(set.t_probe);
    words[22] = set.ctrl_interval;
    words[23] = set.idle_cap;
    {words[25], words[24]} = 64'(set.fb_floor);
    words[26] = set.bucket;
    words[27] = set.fold_spacing;
    words[28][7:0] = set.est_pkts;
    {words[30], words[29]} = 64'(set.est_stale);
    words[31][15:0] = set.mtu;
    return words;
  endfunction

  function automatic cs_param_t from_words(words_t words);
    cs_param_t set;
    set.q_shift       = words[0][3:0];
    set.m_shift       = words[0][11:8];
    set.gap_shift     = words[0][18:16];
    set.b_target      = words[1][19:0];
    set.w_init        = WIN_W'({words[3], words[2]});
    set.w_min         = WIN_W'({words[5], words[4]});
    set.w_max         = WIN_W'({words[7], words[6]});
    set.a_def         = RATE_INT_W'({words[9], words[8]});
    set.r_min_def     = RATE_INT_W'({words[11], words[10]});
    set.r_seed        = RATE_INT_W'({words[13], words[12]});
    set.r_max         = RATE_INT_W'({words[15], words[14]});
    set.r_min_ceil    = RATE_INT_W'({words[17], words[16]});
    set.t_ss          = 36'({words[19], words[18]});
    set.t_probe       = 36'({words[21], words[20]});
    set.ctrl_interval = words[22];
    set.idle_cap      = words[23];
    set.fb_floor      = 36'({words[25], words[24]});
    set.bucket        = words[26];
    set.fold_spacing  = words[27];
    set.est_pkts      = words[28][7:0];
    set.est_stale     = 36'({words[30], words[29]});
    set.mtu           = words[31][15:0];
    return set;
  endfunction

  cs_param_t                              staged_q;
  cs_param_t                              active_q;
  cs_derived_t                            derived_q;
  words_t                                 staged_words;
  words_t                                 written_words;
  words_t                                 read_words;
  logic        [           HORIZON_W-1:0] horizon;
  logic        [                     5:0] busy;
  logic                                   running_q;
  logic                                   check_done_q;
  logic        [                    15:0] violations_q;
  logic                                   results_valid_q;
  logic        [HORIZON_W+RATE_INT_W-1:0] horizon_product;
  logic        [    WIN_W+RATE_INT_W-1:0] ceiling_product;
  logic        [                    45:0] mtu_product;
  logic        [                    49:0] target_product;
  logic        [          QUOTIENT_W-1:0] ss_quotient;
  logic        [          QUOTIENT_W-1:0] probe_quotient;
  logic        [                    15:0] violations;
  cs_derived_t                            derived;

  // Staged set writes, byte by byte
  assign staged_words = to_words(staged_q);

  always_comb begin
    written_words = staged_words;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (write_strb_i[byte_index]) begin
        written_words[write_index_i][8*byte_index+:8] = write_data_i[8*byte_index+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= CS_PARAM_DEFAULT;
    end else if (write_i) begin
      staged_q <= from_words(written_words);
    end
  end

  // Reads
  assign read_words = read_active_i ? to_words(active_q) : staged_words;
  assign read_data_o = read_words[read_index_i];

  // Product and quotient engines
  assign horizon = HORIZON_W'(staged_q.w_init) << staged_q.gap_shift;

  cs_csr_mul #(
      .MULTIPLICAND_W(HORIZON_W),
      .MULTIPLIER_W  (RATE_INT_W)
  ) u_horizon_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (check_start_i),
      .multiplicand_i(horizon),
      .multiplier_i  (staged_q.r_min_def),
      .busy_o        (busy[0]),
      .product_o     (horizon_product)
  );

  cs_csr_mul #(
      .MULTIPLICAND_W(WIN_W),
      .MULTIPLIER_W  (RATE_INT_W)
  ) u_ceiling_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (check_start_i),
      .multiplicand_i(staged_q.w_max),
      .multiplier_i  (staged_q.r_min_def),
      .busy_o        (busy[1]),
      .product_o     (ceiling_product)
  );

  cs_csr_mul #(
      .MULTIPLICAND_W(30),
      .MULTIPLIER_W  (16)
  ) u_mtu_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (check_start_i),
      .multiplicand_i(NS_PER_S),
      .multiplier_i  (staged_q.mtu),
      .busy_o        (busy[2]),
      .product_o     (mtu_product)
  );

  cs_csr_mul #(
      .MULTIPLICAND_W(30),
      .MULTIPLIER_W  (20)
  ) u_target_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (check_start_i),
      .multiplicand_i(NS_PER_S),
      .multiplier_i  (staged_q.b_target),
      .busy_o        (busy[3]),
      .product_o     (target_product)
  );

  cs_csr_div #(
      .DIVISOR_W     (36),
      .QUOTIENT_W    (QUOTIENT_W),
      .DIVIDEND_SHIFT(INV_SHIFT)
  ) u_ss_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (check_start_i),
      .divisor_i (staged_q.t_ss),
      .busy_o    (busy[4]),
      .quotient_o(ss_quotient)
  );

  cs_csr_div #(
      .DIVISOR_W     (36),
      .QUOTIENT_W    (QUOTIENT_W),
      .DIVIDEND_SHIFT(INV_SHIFT)
  ) u_probe_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (check_start_i),
      .divisor_i (staged_q.t_probe),
      .busy_o    (busy[5]),
      .quotient_o(probe_quotient)
  );

  // Relations, each bit set when its relation fails
  always_comb begin
    violations = '0;
    violations[V_GAP_HORIZON] = !(horizon_product > (HORIZON_W + RATE_INT_W)'(mtu_product));
    violations[V_FLOOR_WINDOW] = !((WIN_W + RATE_INT_W)'(target_product) <= ceiling_product);
    violations[V_TIME_ORDER] = !(staged_q.ctrl_interval < staged_q.bucket
        && staged_q.bucket < staged_q.idle_cap);
    violations[V_FLOOR_SEED] = !(staged_q.r_min_def <= staged_q.r_seed);
    violations[V_FLOOR_CEILING] = !(staged_q.r_min_ceil < staged_q.r_max);
    violations[V_FLOOR_CLAMP] = !(staged_q.r_min_def <= staged_q.r_min_ceil);
    violations[V_RATE_CLAMP] = !(staged_q.r_min_def <= staged_q.r_max);
    violations[V_Q_SHIFT] = staged_q.q_shift > Q_SHIFT_MAX;
    violations[V_CTRL_INTERVAL] = staged_q.ctrl_interval < CTRL_INTERVAL_MIN;
    violations[V_WINDOWS] = !(staged_q.w_min <= staged_q.w_init
        && staged_q.w_init <= staged_q.w_max && staged_q.w_max <= WINDOW_MAX
        && staged_q.w_min != '0);
    violations[V_RATES] = staged_q.r_min_def == '0 || staged_q.r_max > RATE_MAX;
    violations[V_M_SHIFT] = staged_q.m_shift < M_SHIFT_MIN || staged_q.m_shift > M_SHIFT_MAX;
    violations[V_TIME_CONSTANTS] = staged_q.t_ss < TIME_CONSTANT_MIN
        || staged_q.t_probe < TIME_CONSTANT_MIN;
    violations[V_COUNTS] = staged_q.est_pkts == '0 || staged_q.fold_spacing == '0
        || staged_q.b_target == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q       <= 1'b0;
      check_done_q    <= 1'b0;
      violations_q    <= '0;
      results_valid_q <= 1'b0;
    end else begin
      check_done_q <= 1'b0;
      if (check_start_i) begin
        running_q       <= 1'b1;
        results_valid_q <= 1'b0;
      end else if (write_i) begin
        results_valid_q <= 1'b0;
      end else if (running_q && busy == '0) begin
        running_q       <= 1'b0;
        check_done_q    <= 1'b1;
        violations_q    <= violations;
        results_valid_q <= 1'b1;
      end
    end
  end

  assign check_done_o = check_done_q;
  assign violations_o = violations_q;

  // Derived constants. t_ss = 2^18 passes the check and gives 2^32, which is
  // clamped to 2^32 - 1 to fit the field.
  assign derived.inv_ss = ss_quotient[QUOTIENT_W-1] ? '1 : ss_quotient[31:0];
  assign derived.inv_probe = probe_quotient[QUOTIENT_W-1] ? '1 : probe_quotient[31:0];
  assign derived.k_stale = {4'b0, target_product, 2'b00};

  // Active set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= CS_PARAM_DEFAULT;
      derived_q <= DERIVED_DEFAULT;
    end else if (commit_i) begin
      active_q  <= staged_q;
      derived_q <= derived;
    end
  end

  assign params_o  = active_q;
  assign derived_o = derived_q;

  // Assertions
`ifndef SYNTHESIS
  commit_after_clean_check_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i |-> results_valid_q && violations_q == '0 && !running_q)
  else $error("commit without a clean check");

  staged_stable_while_checked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> !write_i)
  else $error("staged set written during a check");

  no_start_while_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_start_i |-> !running_q)
  else $error("check restarted while running");
`endif

endmodule
