// Formal harness of cs_rate: every control step leaves the rate inside
// [r_min_eff, r_max], and (with FV_CUT) the cut of a step is built from a
// coefficient of at most one half. Operations enter stage 4 with free rows
// and views.
module fv_rate_bounds
  import cs_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input cs_param_t                         params_i,
    input cs_derived_t                       derived_i,
    input logic                              in_valid_i,
    input cs_s_issue_t                       in_issue_i,
    input cs_srow_t                          in_srow_i,
    input cs_frow_t                          in_frow_i,
    input cs_s_mem_t                         in_mem_i,
    input logic        [       S_FWD_SEND:1] in_match_send_i,
    input logic        [       S_FWD_FLOW:1] in_match_flow_i,
    input cs_srow_t    [S_VIEW_HI:S_VIEW_LO] send_view_i
);

  logic                                         out_valid;
  cs_s_op_t                                     out_op;
  logic                                         step_valid;
  logic     [           RATE_W-1:0]             step_floor;
  logic     [           RATE_W-1:0]             step_r;
  logic     [           RATE_W-1:0]             step_r_min;
  logic     [           RATE_W-1:0]             step_lowest;
  logic     [ S_LOOP_LAST-1:S_LOOP]             step_stage_valid;
  logic     [ S_LOOP_LAST-1:S_LOOP][RATE_W-1:0] step_stage_r_min;
  cs_s_op_t [S_LOOP_LAST:S_VIEW_LO]             stage_record;
  logic     [S_LOOP_LAST:S_VIEW_LO]             stage_valid;
  logic                                         cut_valid;
  logic                                         cut_slow_start;
  logic     [                  1:0]             cut_use;
  logic     [                  1:0]             cut_half;
  logic     [                  1:0][      37:0] cut_prop;
  logic     [                  1:0][      23:0] cut_deriv;
  logic     [           RATE_W-1:0]             cut_r_in;
  logic     [                 89:0]             cut_sum;
  logic     [                 89:0]             cut_carry;

  fv_rate_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .params_i          (params_i),
      .derived_i         (derived_i),
      .in_valid_i        (in_valid_i),
      .in_issue_i        (in_issue_i),
      .in_srow_i         (in_srow_i),
      .in_frow_i         (in_frow_i),
      .in_mem_i          (in_mem_i),
      .in_match_send_i   (in_match_send_i),
      .in_match_flow_i   (in_match_flow_i),
      .send_view_i       (send_view_i),
      .rate_view_o       (),
      .out_valid_o       (out_valid),
      .out_op_o          (out_op),
      .step_valid_o      (step_valid),
      .step_floor_o      (step_floor),
      .step_r_o          (step_r),
      .step_r_min_o      (step_r_min),
      .step_lowest_o     (step_lowest),
      .step_stage_valid_o(step_stage_valid),
      .step_stage_r_min_o(step_stage_r_min),
      .cut_valid_o       (cut_valid),
      .cut_slow_start_o  (cut_slow_start),
      .cut_use_o         (cut_use),
      .cut_half_o        (cut_half),
      .cut_prop_o        (cut_prop),
      .cut_deriv_o       (cut_deriv),
      .cut_r_in_o        (cut_r_in),
      .cut_sum_o         (cut_sum),
      .cut_carry_o       (cut_carry),
      .stage_record_o    (stage_record),
      .stage_valid_o     (stage_valid),
      .stage_op_o        (),
      .stage_ctx_o       (),
      .entry_r_o         (),
      .entry_m_prev_o    (),
      .entry_r_bkt_o     (),
      .entry_t_bkt_o     ()
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // One parameter set that passes the load check, held for the whole run
  cs_param_t   params_q;
  cs_derived_t derived_q;

  always_ff @(posedge clk_i) begin
    params_q  <= params_i;
    derived_q <= derived_i;
  end

  always_comb begin
    if (started_q) assume (params_i == params_q && derived_i == derived_q);
    assume (params_i.r_min_def != '0 && params_i.r_min_def <= params_i.r_seed);
    assume (params_i.r_min_ceil < params_i.r_max && params_i.r_max <= 38'd137438953472);
    assume (params_i.m_shift >= 4'd5 && params_i.m_shift <= 4'd13);
    assume (params_i.t_ss >= 36'd262144 && params_i.t_probe >= 36'd262144);
    assume (params_i.ctrl_interval >= 32'd1000000);
    assume (params_i.ctrl_interval < params_i.bucket && params_i.bucket < params_i.idle_cap);
    // Not among the load checks, see the README
    assume (params_i.r_min_def <= params_i.r_min_ceil);
  end

  // Stored rows keep their floor in [r_min_def, r_min_ceil], which the
  // properties below show for every row the unit writes.
  logic [RATE_W-1:0] floor_low;
  logic [RATE_W-1:0] floor_high;
  logic [RATE_W-1:0] ceiling;

  assign floor_low  = RATE_W'(params_i.r_min_def) << RATE_FRAC_W;
  assign floor_high = RATE_W'(params_i.r_min_ceil) << RATE_FRAC_W;
  assign ceiling    = RATE_W'(params_i.r_max) << RATE_FRAC_W;

  localparam logic [38:0] HALF = 39'd1 << 23;

  always_comb begin
    if (rst_ni && in_valid_i) begin
      assume (in_issue_i.op inside {SOP_SEND, SOP_SKIP, SOP_FB, SOP_OPEN, SOP_CLOSE, SOP_JOIN,
          SOP_READ, SOP_SCRUB});
      if (in_issue_i.op == SOP_FB) assume (in_issue_i.ece <= ECE_IN_W'(ECE_MAX));
      assume (in_srow_i.r_min >= floor_low && in_srow_i.r_min <= floor_high);
    end
    for (int p = S_VIEW_LO; p <= S_VIEW_HI; p++) begin
      assume (send_view_i[p].r_min >= floor_low && send_view_i[p].r_min <= floor_high);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
`ifdef FV_CUT
      // The cut subtracted at stage 8 is nothing in slow start or without a
      // level, exactly r_in / 2 when the level's coefficient reaches one half,
      // and otherwise formed from a coefficient below one half. Both levels
      // are never chosen together.
      if (cut_valid) begin
        assert (!(cut_use[0] && cut_use[1]));
        if (cut_slow_start || cut_use == '0) assert (cut_sum == '0 && cut_carry == '0);
        for (int level = 0; level < 2; level++) begin
          if (!cut_slow_start && cut_use[level]) begin
            assert (cut_half[level] == (39'(cut_prop[level]) + 39'(cut_deriv[level]) >= HALF));
            if (cut_half[level]) begin
              assert (cut_sum == 90'(cut_r_in) << 23 && cut_carry == '0);
            end else begin
              assert (39'(cut_prop[level]) + 39'(cut_deriv[level]) < HALF);
            end
          end
        end
      end
`else
      // r' lies in [r_min_eff, r_max], r_min_eff the floor or the default
      if (step_valid) begin
        assert (step_r <= ceiling);
        assert (step_r >= step_floor);
        assert (step_floor == floor_low || step_floor == step_r_min);
      end
      if (out_valid) begin
        if (out_op.stepped) assert (out_op.srow.r >= floor_low && out_op.srow.r <= ceiling);
        assert (out_op.srow.r_min >= floor_low && out_op.srow.r_min <= floor_high);
      end

      // Lemmas: the floor of every row in flight is in range, and the step
      // carries the floor of the operation it belongs to
      for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) begin
        if (stage_valid[p]) begin
          assert (stage_record[p].srow.r_min >= floor_low);
          assert (stage_record[p].srow.r_min <= floor_high);
        end
      end
      for (int p = S_LOOP; p < S_LOOP_LAST; p++) begin
        assert (step_stage_valid[p] == (stage_valid[p] && stage_record[p].stepped));
        if (step_stage_valid[p]) assert (step_stage_r_min[p] == stage_record[p].srow.r_min);
      end
      assert (step_valid == (stage_valid[S_LOOP_LAST] && stage_record[S_LOOP_LAST].stepped));
      if (step_valid) assert (step_lowest == ((step_floor > ceiling) ? ceiling : step_floor));
`endif
    end
  end

endmodule
