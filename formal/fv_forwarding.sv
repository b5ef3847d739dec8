// Formal harness of cs_rate: forwarded fields of a sender row equal a serial
// application of the same updates to a shadow row of one watched aggregate
// among the 8. The stage-4 fields are compared by default and the rate loop
// fields (r, m_prev, r_bkt, t_bkt) with FV_LOOP. The sender RAM is modelled for
// the watched row, and positions 10 to 23 of the view are a delay line of the
// rows cs_rate hands on, which is what cs_pacer and the retired-row history
// hold for these fields.
module fv_forwarding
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
    input logic        [       S_FWD_FLOW:1] in_match_flow_i,
    input cs_srow_t    [S_VIEW_HI:S_VIEW_LO] view_fill_i,
    input logic        [          CTX_W-1:0] watch_ctx_i
);

  localparam int unsigned NUM_CTX = CS_CFG_FORMAL.num_ctx;
  localparam int unsigned LINE_LO = S_VINC + 1;  // 11
  localparam int unsigned RATE_STAGES = S_VINC - S_COEF;  // stages 5 to 10

  // ---------------------------------------------------------------------------
  // Stage-4 fields and their serial update
  // ---------------------------------------------------------------------------

`ifdef FV_LOOP
  // The row with every field outside the rate loop group cleared
  function automatic cs_srow_t group(cs_srow_t row);
    cs_srow_t kept;
    kept            = '0;
    kept.r          = row.r;
    kept.sig.m_prev = row.sig.m_prev;
    kept.r_bkt      = row.r_bkt;
    kept.t_bkt      = row.t_bkt;
    return kept;
  endfunction

  function automatic cs_srow_t with_group(cs_srow_t fill, cs_srow_t row);
    cs_srow_t view;
    view            = fill;
    view.r          = row.r;
    view.sig.m_prev = row.sig.m_prev;
    view.r_bkt      = row.r_bkt;
    view.t_bkt      = row.t_bkt;
    return view;
  endfunction
`else
  // The row with every field outside the stage-4 group cleared. m_prev travels
  // in the signal word but belongs to the rate loop, and the high bits of V
  // to the pacer. The epoch is taken from a stamp counter shared by every
  // aggregate, which this harness does not model, so it is left out too.
  function automatic cs_srow_t group(cs_srow_t row);
    cs_srow_t kept;
    kept            = '0;
    kept.cfg        = row.cfg;
    kept.cfg_copy   = row.cfg_copy;
    kept.cfg.epoch  = '0;
    kept.cfg_copy.epoch = '0;
    kept.sig        = row.sig;
    kept.sig.m_prev = '0;
    kept.sig.vt_high = '0;
    kept.r_min      = row.r_min;
    kept.t_fb       = row.t_fb;
    kept.t_loc      = row.t_loc;
    kept.t_cap      = row.t_cap;
    kept.t_ctrl     = row.t_ctrl;
    kept.t_send     = row.t_send;
    return kept;
  endfunction

  // The group of row over the free fields of fill
  function automatic cs_srow_t with_group(cs_srow_t fill, cs_srow_t row);
    cs_srow_t view;
    view          = fill;
    view.cfg      = row.cfg;
    view.cfg_copy = row.cfg_copy;
    view.sig      = row.sig;
    view.r_min    = row.r_min;
    view.t_fb     = row.t_fb;
    view.t_loc    = row.t_loc;
    view.t_cap    = row.t_cap;
    view.t_ctrl   = row.t_ctrl;
    view.t_send   = row.t_send;
    return view;
  endfunction

`endif

  typedef struct packed {
    cs_srow_t         row;
    logic             advance;
    logic             stepped;
    logic             seeded_now;
    logic [ECN_W-1:0] first_hop_mark;
    cs_status_e       status;
    logic [T_W-1:0]   dt_send;
  } serial_t;

  // decode(cap8) / 32, clamped to [r_min_def, r_min_ceil]. The widest
  // decoded value is below 2^78.
  localparam int unsigned DECODE_W = $bits(CAP_MANT[0]) + 63;

  function automatic logic [RATE_INT_W-1:0] capacity(logic [CAP_W-1:0] code, cs_param_t params);
    logic [DECODE_W-1:0] decoded;
    decoded = (DECODE_W'(CAP_MANT[code[1:0]]) << code[CAP_W-1:2]) >> 19;
    if (decoded < DECODE_W'(params.r_min_def)) decoded = DECODE_W'(params.r_min_def);
    if (decoded > DECODE_W'(params.r_min_ceil)) decoded = DECODE_W'(params.r_min_ceil);
    return RATE_INT_W'(decoded);
  endfunction

  // One operation applied to the stored row, as the rate-law chapter
  // describes stage 4
  function automatic serial_t apply(cs_srow_t stored, cs_s_issue_t issue, cs_param_t params);
    serial_t result;
    logic    open;
    logic    seeding;
    logic    [ECN_W-1:0] mark;
    logic    [RATE_W:0] floor_sum;

    result     = '0;
    result.row = stored;
    open       = stored.cfg.open;
    seeding    = open && issue.op inside {SOP_SEND, SOP_FB} && !stored.cfg.seeded;

    if (issue.op == SOP_OPEN) begin
      result.row           = '0;
      result.row.cfg.open  = 1'b1;
      result.row.cfg.mode  = issue.mode;
      result.row.cfg.port  = issue.port;
      result.row.cfg.epoch = '0;
      result.row.cfg_copy  = result.row.cfg;
      result.row.r_min     = RATE_W'(params.r_min_def) << RATE_FRAC_W;
    end
    if (issue.op == SOP_CLOSE) begin
      result.row.cfg.open = 1'b0;
      result.row.cfg_copy = result.row.cfg;
    end

    if (seeding) begin
      result.row.cfg.seeded = 1'b1;
      result.row.cfg_copy   = result.row.cfg;
      result.row.t_send     = issue.t_ns;
      result.row.t_ctrl     = issue.t_ns;
      result.row.t_fb       = issue.t_ns;
      result.row.t_loc      = issue.t_ns;
      result.row.t_cap      = issue.t_ns;
      result.seeded_now     = 1'b1;
    end

    if (issue.op == SOP_SEND) begin
      if (open) begin
        mark = issue.marks[stored.cfg.port];
        result.first_hop_mark = mark;
        if (mark != '0) begin
          result.row.sig.tx_loc  = mark;
          result.row.sig.ss_done = 1'b1;
          result.row.t_loc       = issue.t_ns;
        end
        if (stored.cfg.mode inside {MODE_MBECN, MODE_FIXED}) begin
          result.advance    = 1'b1;
          result.row.t_send = issue.t_ns;
          result.dt_send    = seeding ? '0 : cs_elapsed(issue.t_ns, stored.t_send);
        end
      end else begin
        result.status = ST_CLOSED;
      end
    end

    if (issue.op == SOP_FB && open) begin
      result.row.sig.tx_ece = ECE_W'(issue.ece);
      result.row.t_fb       = issue.t_ns;
      if (issue.ece != '0) result.row.sig.ss_done = 1'b1;
      if (issue.cap8 != '0) begin
        floor_sum = (RATE_W + 1)'(stored.r_min) +
            ((RATE_W + 1)'(capacity(issue.cap8, params)) << RATE_FRAC_W);
        result.row.r_min = floor_sum[RATE_W:1];
        result.row.sig.tx_cap = issue.cap8;
        result.row.t_cap = issue.t_ns;
      end
    end

    // At most one control step per control interval
    if (open && issue.op inside {SOP_SEND, SOP_FB} && stored.cfg.seeded
        && stored.cfg.mode == MODE_MBECN
        && cs_elapsed(
            issue.t_ns, stored.t_ctrl
        ) >= T_W'(params.ctrl_interval)) begin
      result.stepped    = 1'b1;
      result.row.t_ctrl = issue.t_ns;
    end

    result.row = group(result.row);
    return result;
  endfunction

`ifdef FV_LOOP
  // Rate of a fresh row, the command's rate (r_seed if none) clamped to
  // [r_min_def, r_max]. Crossed bounds give r_max.
  function automatic logic [RATE_W-1:0] open_rate(cs_s_issue_t issue, cs_param_t params);
    logic [RATE_INT_W-1:0] rate;
    rate = params.r_seed;
    if (issue.mode == MODE_MBECN && issue.rate != '0) rate = issue.rate;
    if (issue.mode == MODE_FIXED) rate = issue.rate;
    if (issue.mode inside {MODE_MBECN, MODE_FIXED}) begin
      if (rate < params.r_min_def) rate = params.r_min_def;
      if (rate > params.r_max) rate = params.r_max;
    end
    return RATE_W'(rate) << RATE_FRAC_W;
  endfunction

  // The loop fields after an operation that runs no step. A step's own
  // result is the design's, so a stepped operation leaves them unchanged here
  // and the shadow takes its result when it leaves stage 9.
  function automatic cs_srow_t apply_loop(cs_srow_t stored, cs_s_op_t op, cs_param_t params);
    cs_srow_t result;
    result = stored;
    if (op.issue.op == SOP_OPEN) begin
      result       = '0;
      result.r     = open_rate(op.issue, params);
      result.r_bkt = result.r;
    end else if (op.seeded_now) begin
      result.t_bkt = op.issue.t_ns;
    end
    return result;
  endfunction

`endif
  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                        touch;
  cs_srow_t                                    merged;
  logic     [         S_FWD_SEND:1]            match_send;
  cs_srow_t [  S_VIEW_HI:S_VIEW_LO]            send_view;
  cs_srow_t [S_LOOP_LAST:S_VIEW_LO]            rate_view;
  logic                                        out_valid;
  cs_s_op_t                                    out_op;
  cs_s_op_t [S_LOOP_LAST:S_VIEW_LO]            stage_record;
  logic     [S_LOOP_LAST:S_VIEW_LO]            stage_valid;
  cs_sop_e  [S_LOOP_LAST:S_VIEW_LO]            stage_op;
  logic     [S_LOOP_LAST:S_VIEW_LO][CTX_W-1:0] stage_ctx;
  logic     [             RATE_W-1:0]            entry_r;
  logic     [              ECE_W-1:0]            entry_m_prev;
  logic     [             RATE_W-1:0]            entry_r_bkt;
  logic     [                T_W-1:0]            entry_t_bkt;
  cs_srow_t                                    entry_row;

  // Loop fields that a step takes at stage 6
  always_comb begin
    entry_row            = '0;
    entry_row.r          = entry_r;
    entry_row.sig.m_prev = entry_m_prev;
    entry_row.r_bkt      = entry_r_bkt;
    entry_row.t_bkt      = entry_t_bkt;
  end

  fv_rate_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .params_i          (params_i),
      .derived_i         (derived_i),
      .in_valid_i        (in_valid_i),
      .in_issue_i        (in_issue_i),
      .in_srow_i         (merged),
      .in_frow_i         (in_frow_i),
      .in_mem_i          ('0),
      .in_match_send_i   (match_send),
      .in_match_flow_i   (in_match_flow_i),
      .send_view_i       (send_view),
      .rate_view_o       (rate_view),
      .out_valid_o       (out_valid),
      .out_op_o          (out_op),
      .step_valid_o      (),
      .step_floor_o      (),
      .step_r_o          (),
      .step_r_min_o      (),
      .step_lowest_o     (),
      .step_stage_valid_o(),
      .step_stage_r_min_o(),
      .cut_valid_o       (),
      .cut_slow_start_o  (),
      .cut_use_o         (),
      .cut_half_o        (),
      .cut_prop_o        (),
      .cut_deriv_o       (),
      .cut_r_in_o        (),
      .cut_sum_o         (),
      .cut_carry_o       (),
      .stage_record_o    (stage_record),
      .stage_valid_o     (stage_valid),
      .stage_op_o        (stage_op),
      .stage_ctx_o       (stage_ctx),
      .entry_r_o         (entry_r),
      .entry_m_prev_o    (entry_m_prev),
      .entry_r_bkt_o     (entry_r_bkt),
      .entry_t_bkt_o     (entry_t_bkt)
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

  // One legal parameter set and one watched aggregate for the whole run
  cs_param_t               params_q;
  cs_derived_t             derived_q;
  logic        [CTX_W-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    params_q  <= params_i;
    derived_q <= derived_i;
    watch_q   <= watch_ctx_i;
  end

  always_comb begin
    if (started_q) begin
      assume (params_i == params_q && derived_i == derived_q);
      assume (watch_ctx_i == watch_q);
    end
    assume (32'(watch_ctx_i) < NUM_CTX);
    assume (params_i.r_min_def != '0 && params_i.r_min_def <= params_i.r_seed);
    assume (params_i.r_min_ceil < params_i.r_max && params_i.r_max <= 38'd137438953472);
    assume (params_i.ctrl_interval >= 32'd1000000);
    assume (params_i.ctrl_interval < params_i.bucket && params_i.bucket < params_i.idle_cap);
  end

  // Operations as cs_evq and cs_ctxmem hand them on, without RAM errors
  assign touch = in_valid_i && !(in_issue_i.op inside {SOP_NONE, SOP_SKIP});

  always_comb begin
    if (rst_ni && in_valid_i) begin
      assume (in_issue_i.op inside {SOP_SEND, SOP_SKIP, SOP_FB, SOP_OPEN, SOP_CLOSE, SOP_JOIN,
          SOP_READ, SOP_SCRUB});
      if (touch) assume (32'(in_issue_i.ctx) < NUM_CTX);
      if (in_issue_i.op == SOP_FB) assume (in_issue_i.ece <= ECE_IN_W'(ECE_MAX));
    end
  end

  // ---------------------------------------------------------------------------
  // Rows after cs_rate: delay line, write-back and the watched RAM row
  // ---------------------------------------------------------------------------

  logic     [S_VIEW_HI:LINE_LO]            line_valid_q;
  cs_sop_e  [S_VIEW_HI:LINE_LO]            line_op_q;
  logic     [S_VIEW_HI:LINE_LO][CTX_W-1:0] line_ctx_q;
  cs_srow_t [S_VIEW_HI:LINE_LO]            line_row_q;
  logic                                    out_touch;
  logic     [S_VIEW_HI:LINE_LO]            line_touch;
  cs_srow_t                                stored_q;

  assign out_touch = out_valid && !(out_op.issue.op inside {SOP_NONE, SOP_SKIP});

  always_comb begin
    for (int p = LINE_LO; p <= S_VIEW_HI; p++) begin
      line_touch[p] = line_valid_q[p] && !(line_op_q[p] inside {SOP_NONE, SOP_SKIP});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_op_q    <= {(S_VIEW_HI - LINE_LO + 1) {SOP_NONE}};
      line_ctx_q   <= '0;
      line_row_q   <= '0;
      stored_q     <= '0;
    end else begin
      line_valid_q <= {line_valid_q[S_VIEW_HI-1:LINE_LO], out_valid};
      line_op_q    <= {line_op_q[S_VIEW_HI-1:LINE_LO], out_op.issue.op};
      line_ctx_q   <= {line_ctx_q[S_VIEW_HI-1:LINE_LO], out_op.issue.ctx};
      line_row_q   <= {line_row_q[S_VIEW_HI-1:LINE_LO], group(out_op.srow)};
      if (line_touch[S_WB_SEND] && line_ctx_q[S_WB_SEND] == watch_q) begin
        stored_q <= line_row_q[S_WB_SEND];
      end
    end
  end

  // The merged row of the watched aggregate is its RAM row when the operation
  // reaches stage 4. A write-back between its merge and stage 4 comes from an
  // operation among its match flags, and then the merged fields are not used.
  always_comb begin
    merged = in_srow_i;
    if (in_issue_i.ctx == watch_q) merged = with_group(in_srow_i, stored_q);
  end

  // Views as cs_top wires them, the fields outside the group left free
  always_comb begin
    for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) send_view[p] = rate_view[p];
    send_view[S_VINC] = with_group(view_fill_i[S_VINC], out_op.srow);
    for (int p = LINE_LO; p <= S_VIEW_HI; p++) begin
      send_view[p] = with_group(view_fill_i[p], line_row_q[p]);
    end
  end

  // Match flags, from the operations that entered stage 4 before this one
  logic [S_FWD_SEND:1]            trail_touch_q;
  logic [S_FWD_SEND:1][CTX_W-1:0] trail_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trail_touch_q <= '0;
      trail_ctx_q   <= '0;
    end else begin
      trail_touch_q <= {trail_touch_q[S_FWD_SEND-1:1], touch};
      trail_ctx_q   <= {trail_ctx_q[S_FWD_SEND-1:1], in_issue_i.ctx};
    end
  end

  always_comb begin
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      match_send[k] = touch && trail_touch_q[k] && trail_ctx_q[k] == in_issue_i.ctx;
    end
  end

`ifdef FV_LOOP
  // ---------------------------------------------------------------------------
  // Shadow row of the watched aggregate, updated one operation at a time
  // ---------------------------------------------------------------------------

  localparam int unsigned LOOP_LEN = S_VINC - S_LOOP;

  function automatic logic touched(logic valid, cs_sop_e op);
    return valid && !(op inside {SOP_NONE, SOP_SKIP});
  endfunction

  cs_srow_t shadow_q;
  cs_srow_t expected;
  logic     watched;

  assign watched = out_touch && out_op.issue.ctx == watch_q;

  always_comb begin
    expected = group(out_op.srow);
    if (!out_op.stepped) expected = apply_loop(shadow_q, out_op, params_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow_q <= '0;
    else if (watched) shadow_q <= expected;
  end

  // Issue hold of cs_evq, as cs_rate asserts it: no older operation of the
  // row that writes the loop fields is inside the loop when a step enters it
  always_comb begin
    if (rst_ni && stage_valid[S_LOOP] && stage_record[S_LOOP].stepped) begin
      for (int k = 1; k < LOOP_LEN; k++) begin
        if (stage_record[S_LOOP].match_send[k]) begin
          assume (!stage_record[S_LOOP+k].stepped && !stage_record[S_LOOP+k].seeded_now
              && stage_record[S_LOOP+k].issue.op != SOP_OPEN);
        end
      end
    end
  end

  // Properties: an operation that runs no step leaves stage 9 with the serial
  // loop fields and the rate before it as r_in, and a step enters the loop
  // with the serial loop fields
  cs_srow_t chain;

  always_comb begin
    chain = watched ? expected : shadow_q;
    for (int p = S_LOOP_LAST; p > S_LOOP; p--) begin
      if (touched(stage_valid[p], stage_op[p]) && stage_ctx[p] == watch_q) begin
        chain = apply_loop(chain, stage_record[p], params_i);
      end
    end
  end

  always_comb begin
    if (rst_ni && watched && !out_op.stepped) begin
      assert (group(out_op.srow) == expected);
      assert (out_op.r_in == expected.r);
    end
    if (rst_ni && touched(stage_valid[S_LOOP], stage_op[S_LOOP]) && stage_ctx[S_LOOP] == watch_q
        && stage_record[S_LOOP].stepped) begin
      assert (entry_row == chain);
    end
  end

  // State lemmas
  logic     newer_line;
  logic     newer_history;
  logic     near;
  logic     found;
  cs_srow_t carried;
  cs_srow_t expected_carried;

  always_comb begin
    if (rst_ni) begin
      // The newest row of the watched aggregate past stage 10 is the shadow,
      // and the newest written one is the RAM row
      newer_line    = 1'b0;
      newer_history = 1'b0;
      for (int p = LINE_LO; p <= S_VIEW_HI; p++) begin
        if (line_touch[p] && line_ctx_q[p] == watch_q) begin
          if (!newer_line) assert (line_row_q[p] == shadow_q);
          if (p > S_WB_SEND && !newer_history) assert (line_row_q[p] == stored_q);
          newer_line = 1'b1;
          if (p > S_WB_SEND) newer_history = 1'b1;
        end
        if (p == S_WB_SEND && !newer_line) assert (stored_q == shadow_q);
      end
      for (int p = LINE_LO; p <= S_VIEW_HI; p++) assert (line_row_q[p] == group(line_row_q[p]));
      assert (shadow_q == group(shadow_q) && stored_q == group(stored_q));

      // An operation in stages 5 to 9 carries its merged r, r_bkt and t_bkt,
      // which are the shadow's while no older operation of the aggregate has
      // left stage 9 since its merge. An open carries its fresh row.
      for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) begin
        if (touched(stage_valid[p], stage_op[p]) && stage_ctx[p] == watch_q) begin
          near = 1'b0;
          for (int k = 1; k <= S_FWD_SEND; k++) begin
            if (p + k >= S_VINC && stage_record[p].match_send[k]) near = 1'b1;
          end
          carried = group(stage_record[p].srow);
          carried.sig.m_prev = '0;
          expected_carried = shadow_q;
          expected_carried.sig.m_prev = '0;
          if (stage_op[p] == SOP_OPEN) begin
            assert (group(stage_record[p].srow) == apply_loop(shadow_q, stage_record[p], params_i));
          end else if (!near) begin
            assert (carried == expected_carried);
          end
        end
      end

      // m_prev came with the signal word at stage 4: from the merged row when
      // no older operation of the aggregate was in flight, else from the
      // nearest one, as its record while it was in stages 5 to 9 and as its
      // final row once it had left them
      for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) begin
        if (touched(stage_valid[p], stage_op[p]) && stage_ctx[p] == watch_q
            && stage_op[p] != SOP_OPEN) begin
          found = 1'b0;
          for (int k = 1; k <= S_FWD_SEND; k++) begin
            if (!found && stage_record[p].match_send[k]) begin
              found = 1'b1;
              if (p + k <= S_LOOP_LAST) begin
                assert (stage_record[p].srow.sig.m_prev == stage_record[p+k].srow.sig.m_prev);
              end else if (S_COEF + k >= S_VINC) begin
                assert (stage_record[p].srow.sig.m_prev == line_row_q[p+k].sig.m_prev);
              end
            end
          end
          if (!found) assert (stage_record[p].srow.sig.m_prev == shadow_q.sig.m_prev);
        end
      end

      // The match flags of the stages name the operations ahead
      for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) begin
        if (touched(stage_valid[p], stage_op[p])) begin
          for (int k = 1; k <= S_FWD_SEND; k++) begin
            if (p + k <= S_LOOP_LAST) begin
              assert (stage_record[p].match_send[k] == (touched(stage_valid[p+k], stage_op[p+k])
                  && stage_ctx[p+k] == stage_ctx[p]));
            end else if (p + k == S_VINC) begin
              assert (stage_record[p].match_send[k] == (out_touch
                  && out_op.issue.ctx == stage_ctx[p]));
            end else begin
              assert (stage_record[p].match_send[k] == (line_touch[p+k]
                  && line_ctx_q[p+k] == stage_ctx[p]));
            end
          end
        end
      end

      // The trail matches the stages and the delay line
      for (int k = 1; k < RATE_STAGES; k++) begin
        assert (trail_touch_q[k] == (stage_valid[S_COEF+k]
            && !(stage_op[S_COEF+k] inside {SOP_NONE, SOP_SKIP})));
        if (trail_touch_q[k]) assert (trail_ctx_q[k] == stage_ctx[S_COEF+k]);
      end
      assert (trail_touch_q[RATE_STAGES] == out_touch);
      if (out_touch) assert (trail_ctx_q[RATE_STAGES] == out_op.issue.ctx);
      for (int k = RATE_STAGES + 1; k <= S_FWD_SEND; k++) begin
        assert (trail_touch_q[k] == line_touch[S_COEF+k]);
        if (trail_touch_q[k]) assert (trail_ctx_q[k] == line_ctx_q[S_COEF+k]);
      end
      for (int k = 1; k <= S_FWD_SEND; k++) begin
        if (trail_touch_q[k]) assert (32'(trail_ctx_q[k]) < NUM_CTX);
      end
    end
  end


`else
  // ---------------------------------------------------------------------------
  // Shadow row of the watched aggregate, updated one operation at a time
  // ---------------------------------------------------------------------------

  cs_srow_t shadow_q;
  serial_t  expected;
  logic     watched;

  assign watched  = out_touch && out_op.issue.ctx == watch_q;
  assign expected = apply(shadow_q, out_op.issue, params_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shadow_q <= '0;
    else if (watched) shadow_q <= expected.row;
  end

  // Properties
  always_comb begin
    if (rst_ni && watched) begin
      assert (group(out_op.srow) == expected.row);
      assert (out_op.advance == expected.advance);
      assert (out_op.stepped == expected.stepped);
      assert (out_op.seeded_now == expected.seeded_now);
      assert (out_op.first_hop_mark == expected.first_hop_mark);
      assert (out_op.status == expected.status);
      assert (out_op.dt_send == expected.dt_send);
    end
  end

  // State lemmas
  logic     newer_line;
  logic     newer_history;
  cs_srow_t chain;
  serial_t  link;

  always_comb begin
    if (rst_ni) begin
      // The newest row of the watched aggregate past stage 10 is the shadow,
      // and the newest written one is the RAM row
      newer_line    = 1'b0;
      newer_history = 1'b0;
      for (int p = LINE_LO; p <= S_VIEW_HI; p++) begin
        if (line_touch[p] && line_ctx_q[p] == watch_q) begin
          if (!newer_line) assert (line_row_q[p] == shadow_q);
          if (p > S_WB_SEND && !newer_history) assert (line_row_q[p] == stored_q);
          newer_line = 1'b1;
          if (p > S_WB_SEND) newer_history = 1'b1;
        end
        if (p == S_WB_SEND && !newer_line) assert (stored_q == shadow_q);
      end
      for (int p = LINE_LO; p <= S_VIEW_HI; p++) assert (line_row_q[p] == group(line_row_q[p]));
      assert (shadow_q == group(shadow_q) && stored_q == group(stored_q));

      // Each operation of the watched aggregate in stages 5 to 9 already
      // carries the serial update of the row left by the older ones
      chain = shadow_q;
      if (watched) chain = group(out_op.srow);
      for (int p = S_LOOP_LAST; p >= S_VIEW_LO; p--) begin
        if (stage_valid[p] && !(stage_op[p] inside {SOP_NONE, SOP_SKIP})
            && stage_ctx[p] == watch_q) begin
          link = apply(chain, stage_record[p].issue, params_i);
          assert (group(stage_record[p].srow) == link.row);
          assert (stage_record[p].advance == link.advance);
          assert (stage_record[p].stepped == link.stepped);
          assert (stage_record[p].seeded_now == link.seeded_now);
          assert (stage_record[p].first_hop_mark == link.first_hop_mark);
          assert (stage_record[p].status == link.status);
          assert (stage_record[p].dt_send == link.dt_send);
          chain = link.row;
        end
      end

      // The trail matches the stages and the delay line
      for (int k = 1; k < RATE_STAGES; k++) begin
        assert (trail_touch_q[k] == (stage_valid[S_COEF+k]
            && !(stage_op[S_COEF+k] inside {SOP_NONE, SOP_SKIP})));
        if (trail_touch_q[k]) assert (trail_ctx_q[k] == stage_ctx[S_COEF+k]);
      end
      assert (trail_touch_q[RATE_STAGES] == out_touch);
      if (out_touch) assert (trail_ctx_q[RATE_STAGES] == out_op.issue.ctx);
      for (int k = RATE_STAGES + 1; k <= S_FWD_SEND; k++) begin
        assert (trail_touch_q[k] == line_touch[S_COEF+k]);
        if (trail_touch_q[k]) assert (trail_ctx_q[k] == line_ctx_q[S_COEF+k]);
      end
      for (int k = 1; k <= S_FWD_SEND; k++) begin
        if (trail_touch_q[k]) assert (32'(trail_ctx_q[k]) < NUM_CTX);
      end
    end
  end

`endif

endmodule
