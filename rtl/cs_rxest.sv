// Receiver estimator, stages 4 to the write-back of the R lane. Each packet of
// an open receiver row adds its mark, weighted by its dwell time, to the
// integral A of the window, and an onset, a gap restart or a window close
// emits fb_out. Each field is taken at its home stage from the nearest older
// operation of the same row, so back-to-back packets update serially.
module cs_rxest
  import cs_pkg::*;
#(
    // Every size here comes from cs_pkg, the configuration is not needed.
    /* verilator lint_off UNUSEDPARAM */
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                              clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only b_target, the window bounds and gap_shift are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_param_t                         params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              in_valid_i,
    input  cs_r_issue_t                       in_issue_i,
    input  cs_rrow_t                          in_rrow_i,
    // A corrected single-bit error is counted in cs_ctxmem.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_r_mem_t                         in_mem_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [            R_FWD:1] in_match_i,
    input  logic        [            R_FWD:1] in_near_i,
    input  logic        [            R_FWD:1] in_near_start_i,
    // Positions up to R_WB are our own stage registers, read directly.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_rrow_t    [R_VIEW_HI:R_VIEW_LO] r_view_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cs_rrow_t    [     R_WB:R_VIEW_LO] rx_view_o,
    output logic                              wb_valid_o,
    output logic        [          CTX_W-1:0] wb_ctx_o,
    output cs_rrow_t                          wb_row_o,
    output logic                              fb_out_valid_o,
    output cs_fb_out_t                        fb_out_o,
    output logic                              done_valid_o,
    output cs_r_done_t                        done_o,
    output logic                              err_valid_o,
    output cs_err_t                           err_o
);

  // Stages and home stages
  localparam int unsigned FIRST = R_VIEW_LO;
  localparam int unsigned TIME_HOME = R_EST;
  localparam int unsigned DWELL = R_EST + 1;
  localparam int unsigned WINDOW_HOME = R_EST + 2;
  localparam int unsigned RESIZE_LATENCY = 6;
  localparam int unsigned MEAN_LATENCY = 8;
  localparam int unsigned WIN_HOME = DWELL + RESIZE_LATENCY;
  localparam int unsigned ECE_HOME = DWELL + MEAN_LATENCY;

  // Widths
  localparam int unsigned ELAPSED_W = 41;
  localparam int unsigned QUOTA_W = ELAPSED_W - 5;
  localparam int unsigned PRODUCT_W = CSA_W;
  localparam int unsigned MARK_SHIFT = 5;

  // t_start is final past the window home stage, so the elapsed time of a
  // close can be taken at stage 4 from distances of 3 and more.
  localparam logic [R_FWD:1] START_FINAL = ~R_FWD'((1 << (WINDOW_HOME - R_EST)) - 1);

  // W is final past its home stage, which the window read at stage 5 sees
  // from distances of I_R + 1 and more.
  localparam logic [R_FWD:1] WIN_FINAL = ~R_FWD'((1 << (WIN_HOME - DWELL)) - 1);

  if (WIN_HOME > DWELL + I_R) begin : g_hold_check
    $error("cs_rxest: the resized window lands after the issue hold ends");
  end
  if (ECN_W != CSA_DIGIT_W || WIN_W > CSA_VALUE_W) begin : g_product_check
    $error("cs_rxest: the dwell product does not fit the carry-save function");
  end
  if (ECE_HOME >= R_WB || R_WB > 15) begin : g_stage_check
    $error("cs_rxest: rx_ece home or write-back out of range");
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [R_FWD:1] nearest(logic [R_FWD:1] match);
    return match & (~match + 1'b1);
  endfunction

  // Row of the nearest older operation of the same row, else our own
  function automatic cs_rrow_t select_row(cs_rrow_t own, logic [R_FWD:1] pick,
                                          cs_rrow_t [R_FWD:1] older);
    logic [RROW_W-1:0] bits;
    bits = (pick == '0) ? own : '0;
    for (int k = 1; k <= R_FWD; k++) begin
      bits = bits | (older[k] & {RROW_W{pick[k]}});
    end
    return cs_rrow_t'(bits);
  endfunction

  function automatic logic select_bit(logic own, logic [R_FWD:1] pick, logic [R_FWD:1] older);
    return (pick == '0) ? own : |(pick & older);
  endfunction

  function automatic logic [WIN_W-1:0] clamp_window(logic [WIN_W-1:0] win, logic [WIN_W-1:0] low,
                                                    logic [WIN_W-1:0] high);
    if (win < low) return low;
    if (win > high) return high;
    return win;
  endfunction

  // MIN of capacity codes, 0 is unknown
  function automatic logic [CAP_W-1:0] min_code(logic [CAP_W-1:0] a, logic [CAP_W-1:0] b);
    if (a == '0) return b;
    if (b == '0 || a < b) return a;
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers and the forwarding view
  // ---------------------------------------------------------------------------

  logic        [        R_WB:FIRST]            valid_q;
  cs_r_issue_t [        R_WB:FIRST]            issue_q;
  logic        [    ECE_HOME:FIRST][  R_FWD:1] match_q;
  cs_rrow_t    [        R_WB:FIRST]            row_q;
  logic        [        R_WB:FIRST]            opened_q;
  logic        [        R_WB:FIRST]            packet_q;
  logic        [ WINDOW_HOME:FIRST]            seed_q;
  logic        [ WINDOW_HOME:DWELL][  T_W-1:0] start_spec_q;
  logic        [R_WB:WINDOW_HOME+1]            estimate_zero_q;
  logic        [R_WB:WINDOW_HOME+1]            integ_zero_q;
  logic        [R_WB:WINDOW_HOME+1]            restart_q;
  logic        [R_WB:WINDOW_HOME+1]            close_q;
  logic        [R_WB:WINDOW_HOME+1][CAP_W-1:0] report_cap_q;

  // The last home stage reads up to ECE_HOME + R_FWD. The zero flags are
  // read at the window home only.
  localparam int unsigned VIEW_END = ECE_HOME + R_FWD;
  localparam int unsigned FLAG_END = WINDOW_HOME + R_FWD;

  cs_rrow_t [        VIEW_END:FIRST] view;
  logic     [FLAG_END:WINDOW_HOME+1] estimate_zero_view;
  logic     [FLAG_END:WINDOW_HOME+1] integ_zero_view;

  for (genvar p = FIRST; p <= VIEW_END; p++) begin : g_view
    if (p <= R_WB) begin : g_own
      assign view[p] = row_q[p];
    end else begin : g_history
      assign view[p] = r_view_i[p];
    end
  end

  for (genvar p = WINDOW_HOME + 1; p <= FLAG_END; p++) begin : g_flag_view
    if (p <= R_WB) begin : g_own
      assign estimate_zero_view[p] = estimate_zero_q[p];
      assign integ_zero_view[p] = integ_zero_q[p];
    end else begin : g_history
      assign estimate_zero_view[p] = (r_view_i[p].state.rx_ece == '0);
      assign integ_zero_view[p] = (r_view_i[p].integ == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: open, seeded and t_last
  // ---------------------------------------------------------------------------

  cs_rrow_t merged;
  // Each home stage reads only its own fields of the forwarded row.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_rrow_t time_row;
  cs_rrow_t start_row;
  /* verilator lint_on UNUSEDSIGNAL */
  cs_rrow_t time_next;
  logic is_packet;
  logic row_open;
  logic packet;
  logic seeding;
  logic [T_W-1:0] since_last;
  logic [T_W-1:0] elapsed_full;
  logic [ELAPSED_W-1:0] elapsed;

  // A window outside the active bounds, left by a parameter load, is clamped
  // as the row is read.
  always_comb begin
    merged = in_rrow_i;
    merged.win = clamp_window(in_rrow_i.win, params_i.w_min, params_i.w_max);
  end

  // cs_ctxmem picks the nearest older operations for this stage.
  assign time_row = select_row(merged, in_near_i, view[TIME_HOME+R_FWD:TIME_HOME+1]);
  assign start_row = select_row(merged, in_near_start_i, view[TIME_HOME+R_FWD:TIME_HOME+1]);

  assign is_packet = (in_issue_i.op == ROP_PKT);
  assign row_open = time_row.state.open;
  assign packet = is_packet && row_open;
  assign seeding = packet && !time_row.state.seeded;

  assign since_last = seeding ? '0 : cs_elapsed(in_issue_i.t_ns, time_row.t_last);
  assign elapsed_full = cs_elapsed(in_issue_i.t_ns, start_row.t_start);
  assign elapsed = (elapsed_full[T_W-1:ELAPSED_W] != '0) ? '1 : elapsed_full[ELAPSED_W-1:0];

  always_comb begin
    time_next = merged;
    time_next.pad = '0;
    time_next.state.spare = '0;
    time_next.state.open = row_open;
    time_next.state.seeded = time_row.state.seeded;
    time_next.t_last = time_row.t_last;
    if (in_issue_i.op == ROP_OPEN) begin
      time_next.state.open = 1'b1;
      time_next.state.seeded = 1'b0;
      time_next.t_last = '0;
      time_next.win = clamp_window(params_i.w_init, params_i.w_min, params_i.w_max);
    end else if (in_issue_i.op == ROP_CLOSE) begin
      time_next.state.open = 1'b0;
    end else if (packet) begin
      time_next.state.seeded = 1'b1;
      time_next.t_last = in_issue_i.t_ns;
    end
    time_next.open_copy = time_next.state.open;
  end

  // Stage 4 results
  logic dbe_q;
  logic refused_q;
  logic [T_W-1:0] since_last_q;
  logic [ELAPSED_W-1:0] elapsed_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      dbe_q <= in_mem_i.recv_dbe && in_mem_i.recv_reset;
      refused_q <= is_packet && !row_open;
      since_last_q <= since_last;
      elapsed_q <= elapsed;
      start_spec_q[DWELL] <= start_row.t_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: window, dwell product and the window tests
  // ---------------------------------------------------------------------------

  // Only W is read from the selected row.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_rrow_t win_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIN_W-1:0] win_use;
  logic short_gap;
  logic [1:0][PRODUCT_W-1:0] gap_product;
  logic [1:0][PRODUCT_W-1:0] win_product;
  logic [ECN_W-1:0] dwell_ecn;

  // Only a final W may decide a packet. A non-final one belongs to a close
  // less than I_R + 1 issues ahead, and then the issue hold guarantees that
  // no test of this packet depends on it.
  assign win_row = select_row(
      row_q[DWELL], nearest(match_q[DWELL] & WIN_FINAL), view[DWELL+R_FWD:DWELL+1]
  );
  assign win_use = win_row.win;

  assign dwell_ecn = issue_q[DWELL].ecn;
  assign short_gap = (since_last_q[T_W-1:WIN_W] == '0) && (since_last_q[WIN_W-1:0] <= win_use);
  // The dwell product leaves this stage in carry-save form, and its carry
  // chain is the one of the sum of A in stage 6. A product resolved here
  // misses the clock.
  assign gap_product = cs_carry_save(dwell_ecn, since_last_q[WIN_W-1:0]);
  assign win_product = cs_carry_save(dwell_ecn, win_use);

  logic [WIN_W-1:0] win_use_q;
  logic [1:0][PRODUCT_W-1:0] dwell_product_q;
  logic dwell_zero_q;
  logic gap_q;
  logic late_q;
  logic past_floor_q;
  logic [QUOTA_W-1:0] quota_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[DWELL]) begin
      win_use_q <= win_use;
      dwell_product_q <= short_gap ? gap_product : win_product;
      dwell_zero_q <= (dwell_ecn == '0)
          || (short_gap ? (since_last_q[WIN_W-1:0] == '0) : (win_use == '0));
      gap_q <= since_last_q > (T_W'(win_use) << params_i.gap_shift);
      late_q <= elapsed_q >= ELAPSED_W'(win_use);
      past_floor_q <= elapsed_q >= ELAPSED_W'(params_i.w_min);
      quota_q <= QUOTA_W'(({1'b0, elapsed_q} + (ELAPSED_W + 1)'(63)) >> 6);
      start_spec_q[WINDOW_HOME] <= start_spec_q[DWELL];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: window decision, A, B, t_start, the MIN and the zero flags
  // ---------------------------------------------------------------------------

  // Only the packet fields and the window fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_r_issue_t home_issue;
  cs_rrow_t home_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [R_FWD:1] home_pick;
  cs_rrow_t window_next;
  logic estimate_zero_in;
  logic integ_zero_in;
  logic quiet;
  logic marked;
  logic idle;
  logic restart;
  logic normal;
  logic close;
  logic start_known;
  logic [RX_BYTES_W:0] bytes_sum;
  logic [RX_BYTES_W-1:0] bytes_acc;
  logic enough_bytes;
  logic [INTEG_W-1:0] integ_acc;
  logic quiet_close;
  logic [CAP_W-1:0] cap_acc;
  logic estimate_zero_next;
  logic integ_zero_next;

  assign home_issue = issue_q[WINDOW_HOME];
  assign home_pick = nearest(match_q[WINDOW_HOME]);
  assign home_row = select_row(
      row_q[WINDOW_HOME], home_pick, view[WINDOW_HOME+R_FWD:WINDOW_HOME+1]
  );
  assign estimate_zero_in = select_bit(
      row_q[WINDOW_HOME].state.rx_ece == '0,
      home_pick,
      estimate_zero_view[WINDOW_HOME+R_FWD:WINDOW_HOME+1]
  );
  assign integ_zero_in = select_bit(
      row_q[WINDOW_HOME].integ == '0, home_pick, integ_zero_view[WINDOW_HOME+R_FWD:WINDOW_HOME+1]
  );

  // Packet cases
  assign quiet = estimate_zero_in && integ_zero_in;
  assign marked = (home_issue.ecn != '0);
  assign idle = packet_q[WINDOW_HOME] && quiet && !marked;
  assign restart = packet_q[WINDOW_HOME] && (quiet ? marked : gap_q);
  assign normal = packet_q[WINDOW_HOME] && !quiet && !gap_q;

  // Window sums
  assign bytes_sum = {1'b0, home_row.bytes} + (RX_BYTES_W + 1)'(home_issue.bytes);
  assign bytes_acc = bytes_sum[RX_BYTES_W] ? '1 : bytes_sum[RX_BYTES_W-1:0];
  assign enough_bytes = bytes_sum >= (RX_BYTES_W + 1)'({params_i.b_target, 1'b0});
  assign integ_acc = home_row.integ + INTEG_W'(dwell_product_q[0]) + INTEG_W'(dwell_product_q[1]);
  assign cap_acc = min_code(home_row.state.wmin, home_issue.cap8);

  // The window tests of stage 5 used the elapsed time since the t_start
  // known at stage 4. A younger t_start means a restart less than I_R + 1
  // issues ahead, so this packet cannot close.
  assign start_known = (home_row.t_start == start_spec_q[WINDOW_HOME]);
  assign close = normal && !seed_q[WINDOW_HOME] && start_known
      && (late_q || (past_floor_q && enough_bytes));

  // ece rounds to 0 exactly when 64 * A < elapsed
  assign quiet_close = ({1'b0, home_row.integ} + (INTEG_W + 1)'(dwell_product_q[0])
      + (INTEG_W + 1)'(dwell_product_q[1])) < (INTEG_W + 1)'(quota_q);

  always_comb begin
    window_next = row_q[WINDOW_HOME];
    window_next.integ = home_row.integ;
    window_next.bytes = home_row.bytes;
    window_next.t_start = seed_q[WINDOW_HOME] ? home_issue.t_ns : home_row.t_start;
    window_next.state.wmin = home_row.state.wmin;
    estimate_zero_next = estimate_zero_in;
    integ_zero_next = integ_zero_in;

    if (home_issue.op == ROP_OPEN) begin
      window_next.integ = '0;
      window_next.bytes = '0;
      window_next.t_start = '0;
      window_next.state.wmin = '0;
      window_next.state.rx_ece = '0;
      estimate_zero_next = 1'b1;
      integ_zero_next = 1'b1;
    end else if (restart) begin
      window_next.integ = '0;
      window_next.bytes = RX_BYTES_W'(home_issue.bytes);
      window_next.t_start = home_issue.t_ns;
      window_next.state.wmin = home_issue.cap8;
      window_next.state.rx_ece = ECE_W'(home_issue.ecn) << MARK_SHIFT;
      estimate_zero_next = !marked;
      integ_zero_next = 1'b1;
    end else if (close) begin
      window_next.integ = '0;
      window_next.bytes = '0;
      window_next.t_start = home_issue.t_ns;
      window_next.state.wmin = '0;
      estimate_zero_next = quiet_close;
      integ_zero_next = 1'b1;
    end else if (normal) begin
      window_next.integ = integ_acc;
      window_next.bytes = bytes_acc;
      window_next.state.wmin = cap_acc;
      integ_zero_next = integ_zero_in && dwell_zero_q;
    end
  end

  logic [INTEG_W-1:0] integ_close_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[WINDOW_HOME]) begin
      integ_close_q <= integ_acc;
      estimate_zero_q[WINDOW_HOME+1] <= estimate_zero_next;
      integ_zero_q[WINDOW_HOME+1] <= integ_zero_next;
      restart_q[WINDOW_HOME+1] <= restart;
      close_q[WINDOW_HOME+1] <= close;
      report_cap_q[WINDOW_HOME+1] <= restart ? home_issue.cap8 : cap_acc;
    end
  end

  // ---------------------------------------------------------------------------
  // Resize and mean beside the lane
  // ---------------------------------------------------------------------------

  logic [WIN_W-1:0] resized_win;
  logic [ECE_W-1:0] mean_ece;

  cs_rxest_resize #(
      .ELAPSED_W(ELAPSED_W)
  ) u_resize (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .target_i (params_i.b_target),
      .win_min_i(params_i.w_min),
      .win_max_i(params_i.w_max),
      .start_i  (valid_q[DWELL]),
      .elapsed_i(elapsed_q),
      .bytes_i  (bytes_acc),
      .win_i    (win_use_q),
      .win_o    (resized_win)
  );

  cs_rxest_mean #(
      .ELAPSED_W(ELAPSED_W)
  ) u_mean (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (valid_q[DWELL]),
      .elapsed_i(elapsed_q),
      .integ_i  (integ_close_q),
      .zero_i   (estimate_zero_q[WINDOW_HOME+1]),
      .ece_o    (mean_ece)
  );

  // ---------------------------------------------------------------------------
  // W home stage and rx_ece home stage
  // ---------------------------------------------------------------------------

  cs_rrow_t win_next;
  cs_rrow_t ece_next;
  // Only W and rx_ece are read from the selected rows.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_rrow_t win_older;
  cs_rrow_t ece_older;
  /* verilator lint_on UNUSEDSIGNAL */

  assign win_older = select_row(
      row_q[WIN_HOME], nearest(match_q[WIN_HOME]), view[WIN_HOME+R_FWD:WIN_HOME+1]
  );
  assign ece_older = select_row(
      row_q[ECE_HOME], nearest(match_q[ECE_HOME]), view[ECE_HOME+R_FWD:ECE_HOME+1]
  );

  always_comb begin
    win_next = row_q[WIN_HOME];
    if (close_q[WIN_HOME]) begin
      win_next.win = resized_win;
    end else if (issue_q[WIN_HOME].op != ROP_OPEN) begin
      win_next.win = win_older.win;
    end
  end

  always_comb begin
    ece_next = row_q[ECE_HOME];
    if (close_q[ECE_HOME]) begin
      ece_next.state.rx_ece = mean_ece;
    end else if (!restart_q[ECE_HOME] && issue_q[ECE_HOME].op != ROP_OPEN) begin
      ece_next.state.rx_ece = ece_older.state.rx_ece;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  cs_rrow_t [R_WB:FIRST] row_next;

  assign row_next[FIRST] = time_next;

  for (genvar p = FIRST + 1; p <= R_WB; p++) begin : g_row_next
    if (p == WINDOW_HOME + 1) begin : g_window
      assign row_next[p] = window_next;
    end else if (p == WIN_HOME + 1) begin : g_win
      assign row_next[p] = win_next;
    end else if (p == ECE_HOME + 1) begin : g_ece
      assign row_next[p] = ece_next;
    end else begin : g_pass
      assign row_next[p] = row_q[p-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[R_WB-1:FIRST], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      issue_q[FIRST] <= in_issue_i;
      match_q[FIRST] <= in_match_i;
      row_q[FIRST] <= row_next[FIRST];
      opened_q[FIRST] <= row_open;
      packet_q[FIRST] <= packet;
      seed_q[FIRST] <= seeding;
    end
  end

  for (genvar p = FIRST + 1; p <= R_WB; p++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (valid_q[p-1]) begin
        issue_q[p]  <= issue_q[p-1];
        row_q[p]    <= row_next[p];
        opened_q[p] <= opened_q[p-1];
        packet_q[p] <= packet_q[p-1];
      end
    end

    if (p <= ECE_HOME) begin : g_match
      always_ff @(posedge clk_i) begin
        if (valid_q[p-1]) match_q[p] <= match_q[p-1];
      end
    end

    if (p <= WINDOW_HOME) begin : g_seed
      always_ff @(posedge clk_i) begin
        if (valid_q[p-1]) seed_q[p] <= seed_q[p-1];
      end
    end

    if (p > WINDOW_HOME + 1) begin : g_flags
      always_ff @(posedge clk_i) begin
        if (valid_q[p-1]) begin
          estimate_zero_q[p] <= estimate_zero_q[p-1];
          integ_zero_q[p] <= integ_zero_q[p-1];
          restart_q[p] <= restart_q[p-1];
          close_q[p] <= close_q[p-1];
          report_cap_q[p] <= report_cap_q[p-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign rx_view_o = row_q;

  assign wb_valid_o = valid_q[R_WB];
  assign wb_ctx_o = issue_q[R_WB].ctx;
  assign wb_row_o = row_q[R_WB];

  assign fb_out_valid_o = valid_q[R_WB] && (restart_q[R_WB] || close_q[R_WB]);
  assign fb_out_o = '{
          ctx: issue_q[R_WB].ctx,
          ece: row_q[R_WB].state.rx_ece,
          cap8: report_cap_q[R_WB]
      };

  assign done_valid_o = valid_q[R_WB] && (issue_q[R_WB].op inside {ROP_OPEN, ROP_CLOSE, ROP_READ});
  assign done_o = '{
          status: (issue_q[R_WB].op == ROP_READ && !opened_q[R_WB]) ? CST_NOT_OPEN : CST_OK,
          rx_ece: row_q[R_WB].state.rx_ece
      };

  assign err_valid_o = valid_q[DWELL] && (dbe_q || refused_q);
  assign err_o = '{
          cause: dbe_q ? ERR_DBE : ERR_CLOSED,
          source: dbe_q ? SRC_RLANE : SRC_RX,
          index: FLOW_W'(issue_q[DWELL].ctx),
          t_ns: issue_q[DWELL].t_ns
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_q, in_valid_i}))
  else $error("valid unknown");

  near_picks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_near_i == nearest(
      in_match_i
  ) && in_near_start_i == nearest(
      in_match_i & START_FINAL
  ))
  else $error("nearest older operations differ from the match vector");

  reset_row_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_mem_i.recv_reset |-> in_match_i == '0)
  else $error("a fresh estimator was built with an older operation of its row in flight");

  one_case_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[WINDOW_HOME] |-> $onehot0(
      {idle, restart, normal}
  ) && (!close || normal))
  else $error("packet cases overlap");

  flags_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_o |-> estimate_zero_q[R_WB] == (wb_row_o.state.rx_ece == '0)
      && integ_zero_q[R_WB] == (wb_row_o.integ == '0)
      && wb_row_o.open_copy == wb_row_o.state.open)
  else $error("written row disagrees with its forwarded flags");

  window_bounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_o && params_i.w_min <= params_i.w_max
      |-> wb_row_o.win >= params_i.w_min && wb_row_o.win <= params_i.w_max)
  else $error("written window outside its bounds");

  dwell_product_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[DWELL] |->
      (PRODUCT_W + 1)'(gap_product[0]) + (PRODUCT_W + 1)'(gap_product[1])
      == (PRODUCT_W + 1)'(dwell_ecn) * (PRODUCT_W + 1)'(since_last_q[WIN_W-1:0])
      && (PRODUCT_W + 1)'(win_product[0]) + (PRODUCT_W + 1)'(win_product[1])
      == (PRODUCT_W + 1)'(dwell_ecn) * (PRODUCT_W + 1)'(win_use))
  else $error("carry-save dwell product differs from the product");

  ece_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fb_out_valid_o |-> fb_out_o.ece <= ECE_W'(ECE_MAX))
  else $error("ece above ECE_MAX");

  // The issue hold that the window resize relies on: no packet follows a
  // packet of its row within I_R issues when it is w_min or more later.
  for (genvar k = 1; k <= I_R; k++) begin : g_hold
    issue_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && is_packet && in_match_i[k] && issue_q[TIME_HOME+k].op == ROP_PKT
        |-> {1'b0, in_issue_i.t_ns} < {1'b0, issue_q[TIME_HOME+k].t_ns}
        + (T_W + 1)'(params_i.w_min))
    else $error("packet issued inside the hold of an older packet of its row");
  end
`endif

endmodule
