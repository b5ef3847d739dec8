// Rate-law unit of the send lane, stages 4 to 9. Stage 4 takes the fields
// homed there from the nearest older operation of the same row, records the
// operation's signals, seeds a fresh row and decides whether a control step
// runs, which cs_rate_step then carries out. An operation that runs no step
// picks up r, m_prev and the bucket at stage 9, where every older operation
// is final. Beside the loop, r_in is scaled to bytes per ns for the pacer.
module cs_rate
  import cs_pkg::*;
#(
    // Only the stamp width is read here.
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    input  logic                                clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rate-law fields of the parameter set are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_param_t                           params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cs_derived_t                         derived_i,
    input  logic                                in_valid_i,
    input  cs_s_issue_t                         in_issue_i,
    input  cs_srow_t                            in_srow_i,
    input  cs_frow_t                            in_frow_i,
    input  cs_s_mem_t                           in_mem_i,
    input  logic        [         S_FWD_SEND:1] in_match_send_i,
    input  logic        [         S_FWD_FLOW:1] in_match_flow_i,
    // Positions past 19 belong to later home stages.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_srow_t    [  S_VIEW_HI:S_VIEW_LO] send_view_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cs_srow_t    [S_LOOP_LAST:S_VIEW_LO] rate_view_o,
    output logic                                out_valid_o,
    output cs_s_op_t                            out_op_o
);

  localparam int unsigned LOOP_LEN = S_VINC - S_LOOP;  // cycles from r_in to r'
  localparam int unsigned CTRL_INTERVAL_W = $bits(params_i.ctrl_interval);
  localparam int unsigned IDLE_CAP_W = $bits(params_i.idle_cap);
  localparam logic [S_FWD_SEND:1] ENTRY_MASK = {
    {(S_FWD_SEND - LOOP_LEN + 1) {1'b1}}, {(LOOP_LEN - 1) {1'b0}}
  };

  if (LOOP_LEN != I_S + 1) begin : g_bad_loop
    $error("cs_rate: the rate loop must close within the issue hold");
  end

  // The early rate in bytes per ns takes a stage to select and two to scale
  if (LOOP_LEN < 4) begin : g_short_loop
    $error("cs_rate: the rate loop is too short to scale r_in beside it");
  end

  // Stage registers: element p holds the operation p stages past issue
  logic [S_VINC:S_VIEW_LO] valid_q;
  cs_s_op_t stage_q[S_VINC:S_VIEW_LO];

  // Nearest older operation of the same row among the set match bits
  function automatic logic [S_FWD_SEND:1] nearest(logic [S_FWD_SEND:1] match);
    return match & (~match + 1'b1);
  endfunction

  // min(max(rate, low), high), with both compares made on the rate itself.
  // Crossed bounds give high, as the nested form does.
  function automatic logic [RATE_INT_W-1:0] clamp_rate(
      logic [RATE_INT_W-1:0] rate, logic [RATE_INT_W-1:0] low, logic [RATE_INT_W-1:0] high);
    if (rate < low) return (low > high) ? high : low;
    if (rate > high) return high;
    return rate;
  endfunction

  // Sign of a + b + c + 1, or + 2 with plus_two, on MARGIN_W bits. One row of
  // 3:2 compressors takes the three rows to two, the free low bit of the
  // carry row takes the second 1, and blocks of MARGIN_BLOCK_W bits are
  // summed for both carries in and picked by the carry out of the block
  // below. Synthesis otherwise builds the sum as two carry chains in a row.
  localparam int unsigned MARGIN_W = T_W + 2;
  localparam int unsigned MARGIN_BLOCK_W = 17;
  localparam int unsigned MARGIN_BLOCKS = (MARGIN_W + MARGIN_BLOCK_W - 1) / MARGIN_BLOCK_W;
  localparam int unsigned MARGIN_PAD_W = MARGIN_BLOCKS * MARGIN_BLOCK_W;

  function automatic logic margin_sign(logic [MARGIN_W-1:0] a, logic [MARGIN_W-1:0] b,
                                       logic [MARGIN_W-1:0] c, logic plus_two);
    logic [MARGIN_W-1:0] parity;
    logic [MARGIN_W-1:0] majority;
    logic [MARGIN_PAD_W-1:0] sum_row;
    logic [MARGIN_PAD_W-1:0] carry_row;
    // Only the sign is read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MARGIN_PAD_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MARGIN_BLOCK_W:0] without_carry;
    logic [MARGIN_BLOCK_W:0] with_carry;
    logic carry;
    parity = a ^ b ^ c;
    majority = (a & b) | (a & c) | (b & c);
    sum_row = MARGIN_PAD_W'(parity);
    carry_row = MARGIN_PAD_W'({majority, plus_two});
    carry = 1'b1;
    total = '0;
    for (int block = 0; block < MARGIN_BLOCKS; block++) begin
      without_carry = (MARGIN_BLOCK_W + 1)'(sum_row[block*MARGIN_BLOCK_W+:MARGIN_BLOCK_W])
          + (MARGIN_BLOCK_W + 1)'(carry_row[block*MARGIN_BLOCK_W+:MARGIN_BLOCK_W]);
      with_carry = (MARGIN_BLOCK_W + 1)'(sum_row[block*MARGIN_BLOCK_W+:MARGIN_BLOCK_W])
          + (MARGIN_BLOCK_W + 1)'(carry_row[block*MARGIN_BLOCK_W+:MARGIN_BLOCK_W])
          + (MARGIN_BLOCK_W + 1)'(1);
      total[block*MARGIN_BLOCK_W+:MARGIN_BLOCK_W] = carry ? with_carry[MARGIN_BLOCK_W-1:0]
          : without_carry[MARGIN_BLOCK_W-1:0];
      carry = carry ? with_carry[MARGIN_BLOCK_W] : without_carry[MARGIN_BLOCK_W];
    end
    return total[MARGIN_W-1];
  endfunction

  // decode(cap8) / 32, clamped to the derived-floor range
  localparam int unsigned MANT_W = $bits(CAP_MANT[0]);
  localparam int unsigned DECODE_W = MANT_W + 63;
  localparam int unsigned CAP_SHIFT = 14 + 5;

  function automatic logic [RATE_INT_W-1:0] capacity_target(
      logic [CAP_W-1:0] code, logic [RATE_INT_W-1:0] low, logic [RATE_INT_W-1:0] high);
    // The mantissa's fraction and the divide by 32 are shifted out.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DECODE_W-1:0] decoded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [DECODE_W-CAP_SHIFT-1:0] target;
    decoded = DECODE_W'(CAP_MANT[code[1:0]]) << code[CAP_W-1:2];
    target  = decoded[DECODE_W-1:CAP_SHIFT];
    if (target < (DECODE_W - CAP_SHIFT)'(low)) return (low > high) ? high : low;
    if (target > (DECODE_W - CAP_SHIFT)'(high)) return high;
    return RATE_INT_W'(target);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 4: forwarding of the stage-4 fields
  // ---------------------------------------------------------------------------

  logic [S_FWD_SEND:1] record_pick;
  logic [SROW_W-1:0] record_any;
  // Each mux below feeds only some fields of the row.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_srow_t record_source;
  /* verilator lint_on UNUSEDSIGNAL */
  cs_srow_t held;

  assign record_pick = nearest(in_match_send_i);

  always_comb begin
    record_any = '0;
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      record_any |= send_view_i[S_COEF+k] & {SROW_W{record_pick[k]}};
    end
  end

  assign record_source = (record_pick != '0) ? cs_srow_t'(record_any) : in_srow_i;

  // r, r_bkt and t_bkt stay as merged until stage 6 or 9. m_prev travels
  // with the signal word and is replaced there too.
  always_comb begin
    held = in_srow_i;
    held.cfg = record_source.cfg;
    held.cfg_copy = record_source.cfg_copy;
    held.sig = record_source.sig;
    held.r_min = record_source.r_min;
    held.t_fb = record_source.t_fb;
    held.t_loc = record_source.t_loc;
    held.t_cap = record_source.t_cap;
    held.t_ctrl = record_source.t_ctrl;
    held.t_send = record_source.t_send;
    held.pad_r = '0;
    held.pad_min = '0;
    held.pad_bkt = '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: record, seed and decide
  // ---------------------------------------------------------------------------

  logic [T_W-1:0] t_now;
  logic is_open;
  logic is_timed;
  logic seeding;
  logic [ECN_W-1:0] port_mark;
  logic ctrl_short;
  logic idle_short;
  logic step_due;
  logic idle_gap;
  logic [RATE_INT_W-1:0] open_rate;
  logic [RATE_INT_W-1:0] cap_target;
  // The halving drops bit 0.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RATE_W:0] floor_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  cs_scfg_t open_cfg;
  cs_s_op_t recorded;

  // Epoch stamps: one counter for the whole engine, stepped by every open and
  // every renewal. An open aggregate whose stamp has grown old, or whose
  // poison count has wrapped, takes a fresh stamp before its flows can bind
  // to the old one again. A scrub renews only after a poison, so that it
  // writes an intact row back unchanged.
  logic [STAMP_W-1:0] stamp_q;
  logic [STAMP_W-1:0] stamp_fresh;
  logic stamp_old;
  logic stamp_aged;
  logic poisons_wrapped;
  logic renew;
  logic stamp_take;

  assign stamp_fresh = cs_stamp_next(stamp_q, CFG.stamp_w);
  assign stamp_old = cs_stamp_old(stamp_q, held.cfg.epoch.stamp, CFG.stamp_w);
  assign stamp_aged = in_issue_i.op != SOP_SCRUB && stamp_old;
  assign poisons_wrapped = in_mem_i.send_poison && held.cfg.epoch.poisons == '0;
  assign renew = !(in_issue_i.op inside {SOP_NONE, SOP_SKIP, SOP_OPEN}) && held.cfg.open
      && (stamp_aged || poisons_wrapped);
  assign stamp_take = in_valid_i && (in_issue_i.op == SOP_OPEN || renew);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else if (stamp_take) begin
      stamp_q <= stamp_fresh;
    end
  end
  logic [T_W-1:0] recorded_dt;
  logic recorded_idle;

  assign t_now = in_issue_i.t_ns;
  assign is_open = held.cfg.open;
  assign is_timed = is_open && (in_issue_i.op inside {SOP_SEND, SOP_FB});
  assign seeding = is_timed && !held.cfg.seeded;
  assign port_mark = in_issue_i.marks[held.cfg.port];

  // Private copies of the two intervals keep the parameter registers' wires
  // off the tests below. They lag by a cycle, which is safe because a
  // parameter set is swapped only after the lanes have drained.
  logic [CTRL_INTERVAL_W-1:0] ctrl_interval_q;
  logic [IDLE_CAP_W-1:0] idle_cap_q;

  always_ff @(posedge clk_i) begin
    ctrl_interval_q <= params_i.ctrl_interval;
    idle_cap_q <= params_i.idle_cap;
  end

  // Each test is the sign of t - t_ctrl - interval (less one more for the
  // idle test), so the time, the interval and the forwarded t_ctrl meet in
  // one sum. t_ctrl is never negative, so a sum at or above 0 also means that
  // t is at least the interval.
  assign ctrl_short = margin_sign(
      MARGIN_W'(t_now), ~MARGIN_W'(held.t_ctrl), ~MARGIN_W'(ctrl_interval_q), 1'b1
  );
  assign idle_short = margin_sign(
      MARGIN_W'(t_now), ~MARGIN_W'(held.t_ctrl), ~MARGIN_W'(idle_cap_q), 1'b0
  );
  assign step_due = (ctrl_interval_q == '0) || !ctrl_short;
  assign idle_gap = !idle_short;

  always_comb begin
    unique case (in_issue_i.mode)
      MODE_MBECN: begin
        open_rate = clamp_rate(
          (in_issue_i.rate != '0) ? in_issue_i.rate : params_i.r_seed,
          params_i.r_min_def,
          params_i.r_max
        );
      end
      MODE_FIXED: open_rate = clamp_rate(in_issue_i.rate, params_i.r_min_def, params_i.r_max);
      default: open_rate = params_i.r_seed;
    endcase
  end

  assign cap_target = capacity_target(in_issue_i.cap8, params_i.r_min_def, params_i.r_min_ceil);

  // r_min + ((target - r_min) >>> 1) is the floor of the mean
  assign floor_sum  = (RATE_W + 1)'(held.r_min) + ((RATE_W + 1)'(cap_target) << RATE_FRAC_W);

  always_comb begin
    open_cfg = '0;
    open_cfg.open = 1'b1;
    open_cfg.mode = in_issue_i.mode;
    open_cfg.port = in_issue_i.port;
    open_cfg.epoch.stamp = stamp_fresh;
  end

  always_comb begin
    recorded = '0;
    recorded.issue = in_issue_i;
    recorded.srow = held;
    if (renew) begin
      recorded.srow.cfg.epoch = '{stamp: stamp_fresh, poisons: '0};
      recorded.srow.cfg_copy.epoch = recorded.srow.cfg.epoch;
    end
    recorded.frow = in_frow_i;
    recorded.mem = in_mem_i;
    recorded.match_send = in_match_send_i;
    recorded.match_flow = in_match_flow_i;
    recorded.status = ST_OK;
    recorded.cause = ERR_NONE;
    recorded_dt = cs_elapsed(t_now, held.t_ctrl);
    recorded_idle = idle_gap;

    unique case (in_issue_i.op)
      SOP_OPEN: begin
        recorded.srow = '0;
        recorded.srow.cfg = open_cfg;
        recorded.srow.cfg_copy = open_cfg;
        recorded.srow.r = RATE_W'(open_rate) << RATE_FRAC_W;
        recorded.srow.r_bkt = RATE_W'(open_rate) << RATE_FRAC_W;
        recorded.srow.r_min = RATE_W'(params_i.r_min_def) << RATE_FRAC_W;
      end
      SOP_CLOSE: begin
        recorded.srow.cfg.open = 1'b0;
        recorded.srow.cfg_copy = recorded.srow.cfg;
      end
      SOP_SKIP: begin
        recorded.srow   = in_srow_i;
        recorded.status = in_issue_i.skip_status;
      end
      default: ;
    endcase

    // Commands carry no time, so the first timed event seeds the row
    if (seeding) begin
      recorded.srow.cfg.seeded = 1'b1;
      recorded.srow.cfg_copy = recorded.srow.cfg;
      recorded.srow.t_send = t_now;
      recorded.srow.t_ctrl = t_now;
      recorded.srow.t_fb = t_now;
      recorded.srow.t_loc = t_now;
      recorded.srow.t_cap = t_now;
      recorded.seeded_now = 1'b1;
    end

    // First-hop mark
    if (in_issue_i.op == SOP_SEND) begin
      if (is_open) begin
        recorded.first_hop_mark = port_mark;
        if (port_mark != '0) begin
          recorded.srow.sig.tx_loc = port_mark;
          recorded.srow.sig.ss_done = 1'b1;
          recorded.srow.t_loc = t_now;
        end
        if (held.cfg.mode inside {MODE_MBECN, MODE_FIXED}) begin
          recorded.advance = 1'b1;
          recorded.srow.t_send = t_now;
          recorded.dt_send = seeding ? '0 : cs_elapsed(t_now, held.t_send);
        end
      end else begin
        recorded.status = ST_CLOSED;
        recorded.cause  = ERR_CLOSED;
      end
    end

    // Feedback and capacity
    if (in_issue_i.op == SOP_FB) begin
      if (is_open) begin
        recorded.srow.sig.tx_ece = ECE_W'(in_issue_i.ece);
        recorded.srow.t_fb = t_now;
        if (in_issue_i.ece != '0) recorded.srow.sig.ss_done = 1'b1;
        if (in_issue_i.cap8 != '0) begin
          recorded.srow.r_min = floor_sum[RATE_W:1];
          recorded.srow.sig.tx_cap = in_issue_i.cap8;
          recorded.srow.t_cap = t_now;
        end
      end else begin
        recorded.cause = ERR_CLOSED;
      end
    end

    // Control step, at most once per control interval
    if (is_timed && held.cfg.seeded && held.cfg.mode == MODE_MBECN && step_due) begin
      recorded.stepped = 1'b1;
      recorded.srow.t_ctrl = t_now;
    end

    // A superseded error sets only send_dbe or flow_dbe and is counted, not logged
    if (in_mem_i.send_poison || in_mem_i.cfg_lost || in_mem_i.flow_lost) begin
      recorded.cause = ERR_DBE;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  logic [T_W-1:0] dt_q;
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[S_LOOP_LAST:S_VIEW_LO], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      stage_q[S_VIEW_LO] <= recorded;
    end
    if (in_valid_i && recorded.stepped) begin
      dt_q   <= recorded_dt;
      idle_q <= recorded_idle;
    end
  end

  for (genvar stage = S_VIEW_LO + 1; stage <= S_LOOP_LAST; stage++) begin : g_carry
    always_ff @(posedge clk_i) begin
      if (valid_q[stage-1]) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  for (genvar position = S_VIEW_LO; position <= S_LOOP_LAST; position++) begin : g_view
    assign rate_view_o[position] = stage_q[position].srow;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: loop entry
  // ---------------------------------------------------------------------------

  // A stepping operation takes the loop fields only from older operations
  // whose loop has finished. The issue hold keeps every older operation that
  // writes them out of the nearer positions.
  cs_srow_t entry_own;
  logic [S_FWD_SEND:1] entry_pick;
  logic [SROW_W-1:0] entry_any;
  /* verilator lint_off UNUSEDSIGNAL */
  cs_srow_t entry_source;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_own  = stage_q[S_LOOP].srow;
  assign entry_pick = nearest(stage_q[S_LOOP].match_send & ENTRY_MASK);

  always_comb begin
    entry_any = '0;
    for (int k = LOOP_LEN; k <= S_FWD_SEND; k++) begin
      entry_any |= send_view_i[S_LOOP+k] & {SROW_W{entry_pick[k]}};
    end
  end

  assign entry_source = (entry_pick != '0) ? cs_srow_t'(entry_any) : entry_own;

  // ---------------------------------------------------------------------------
  // Stages 6 to 9: r_in in bytes per ns
  // ---------------------------------------------------------------------------

  // The pacer multiplies r_in in bytes per ns by dt at stage 10, so the
  // scaling runs here. A stepping operation, CTX_OPEN and a skip take r_in at
  // loop entry, and so does any other operation whose nearest older operation
  // of the row is at least LOOP_LEN positions ahead. The scaled rates of the
  // nearer ones (positions 10 to 12 at stage 9) are picked at stage 9.
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_W = (RATE_W + SLICES - 1) / SLICES;
  localparam int unsigned SCALED_SLICE_W = SLICE_W + NS_SCALE_W;
  localparam int unsigned SCALED_W = RATE_W + NS_SCALE_W;

  logic [RATE_W-1:0] early_rate;
  logic [SLICES*SLICE_W-1:0] early_rate_q;
  logic [SCALED_SLICE_W-1:0] early_part_q[SLICES];
  // The low bits fall below the LSB of the scaled rate.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCALED_W-1:0] early_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RATE_NS_W-1:0] early_ns_q[S_LOOP_LAST:S_LOOP+3];

  assign early_rate = (stage_q[S_LOOP].issue.op inside {SOP_OPEN, SOP_SKIP}) ? entry_own.r
      : entry_source.r;

  always_comb begin
    early_scaled = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      early_scaled += SCALED_W'(early_part_q[slice]) << (SLICE_W * slice);
    end
  end

  // Slices of r times INV_NS, then their sum
  always_ff @(posedge clk_i) begin
    if (valid_q[S_LOOP]) begin
      early_rate_q <= (SLICES * SLICE_W)'(early_rate);
    end
    if (valid_q[S_LOOP+1]) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        early_part_q[slice] <= SCALED_SLICE_W'(early_rate_q[SLICE_W*slice+:SLICE_W])
            * SCALED_SLICE_W'(INV_NS);
      end
    end
    if (valid_q[S_LOOP+2]) begin
      early_ns_q[S_LOOP+3] <= early_scaled[RATE_NS_SHIFT+:RATE_NS_W];
    end
  end

  for (genvar stage = S_LOOP + 4; stage <= S_LOOP_LAST; stage++) begin : g_early_ns
    always_ff @(posedge clk_i) begin
      if (valid_q[stage-1]) begin
        early_ns_q[stage] <= early_ns_q[stage-1];
      end
    end
  end

  logic [RATE_W-1:0] step_r_in;
  logic [RATE_W-1:0] step_r;
  logic [ECE_W-1:0] step_m_prev;
  logic [RATE_W-1:0] step_r_bkt;
  logic [T_W-1:0] step_t_bkt;

  cs_rate_step u_step (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .params_i (params_i),
      .derived_i(derived_i),
      .step_i   (valid_q[S_VIEW_LO] && stage_q[S_VIEW_LO].stepped),
      .t_i      (stage_q[S_VIEW_LO].issue.t_ns),
      .dt_i     (dt_q),
      .idle_i   (idle_q),
      .sig_i    (stage_q[S_VIEW_LO].srow.sig),
      .t_fb_i   (stage_q[S_VIEW_LO].srow.t_fb),
      .t_loc_i  (stage_q[S_VIEW_LO].srow.t_loc),
      .t_cap_i  (stage_q[S_VIEW_LO].srow.t_cap),
      .r_min_i  (stage_q[S_VIEW_LO].srow.r_min),
      .r_in_i   (entry_source.r),
      .m_prev_i (entry_source.sig.m_prev),
      .r_bkt_i  (entry_source.r_bkt),
      .t_bkt_i  (entry_source.t_bkt),
      .r_in_o   (step_r_in),
      .r_o      (step_r),
      .m_prev_o (step_m_prev),
      .r_bkt_o  (step_r_bkt),
      .t_bkt_o  (step_t_bkt)
  );

  // ---------------------------------------------------------------------------
  // Stage 9: loop exit
  // ---------------------------------------------------------------------------

  cs_s_op_t exit_op;
  logic [S_FWD_SEND:1] exit_pick;
  logic [SROW_W-1:0] exit_any;
  /* verilator lint_off UNUSEDSIGNAL */
  cs_srow_t exit_source;
  /* verilator lint_on UNUSEDSIGNAL */

  assign exit_op   = stage_q[S_LOOP_LAST];
  assign exit_pick = nearest(exit_op.match_send);

  always_comb begin
    exit_any = '0;
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      exit_any |= send_view_i[S_LOOP_LAST+k] & {SROW_W{exit_pick[k]}};
    end
  end

  assign exit_source = (exit_pick != '0) ? cs_srow_t'(exit_any) : exit_op.srow;

  // Scaled r' of the operations at positions 10 to 12. Position 10 is scaled
  // in this cycle from a private copy of the output row's r, because the
  // output register also feeds the views and the reciprocal.
  logic [RATE_W-1:0] exit_rate_q;
  logic [RATE_NS_W-1:0] exit_ns;
  logic [RATE_NS_W-1:0] exit_ns_q[S_LOOP_LAST+LOOP_LEN-1:S_VINC+1];
  logic exit_takes_near;
  logic [LOOP_LEN-1:1] near_pick;
  logic [RATE_NS_W-1:0] near_ns;

  assign exit_ns = cs_rate_ns(exit_rate_q);
  assign exit_takes_near = !exit_op.stepped && !(exit_op.issue.op inside {SOP_OPEN, SOP_SKIP});
  assign near_pick = exit_takes_near ? exit_pick[LOOP_LEN-1:1] : '0;

  always_comb begin
    near_ns = early_ns_q[S_LOOP_LAST];
    for (int k = 2; k < LOOP_LEN; k++) begin
      if (near_pick[k]) near_ns = exit_ns_q[S_LOOP_LAST+k];
    end
  end

  // Past position 11 the copies move every cycle. A copy is read only for a
  // matched, and so valid, operation, which was loaded at position 11.
  always_ff @(posedge clk_i) begin
    if (valid_q[S_VINC]) begin
      exit_ns_q[S_VINC+1] <= exit_ns;
    end
    for (int position = S_VINC + 2; position < S_LOOP_LAST + LOOP_LEN; position++) begin
      exit_ns_q[position] <= exit_ns_q[position-1];
    end
  end

  cs_s_op_t finished;

  always_comb begin
    finished = exit_op;
    finished.r_in = exit_op.srow.r;
    if (exit_op.stepped) begin
      finished.srow.r = step_r;
      finished.srow.sig.m_prev = step_m_prev;
      finished.srow.r_bkt = step_r_bkt;
      finished.srow.t_bkt = step_t_bkt;
      finished.r_in = step_r_in;
    end else if (!(exit_op.issue.op inside {SOP_OPEN, SOP_SKIP})) begin
      finished.srow.r = exit_source.r;
      finished.srow.sig.m_prev = exit_source.sig.m_prev;
      finished.srow.r_bkt = exit_source.r_bkt;
      finished.srow.t_bkt = exit_source.t_bkt;
      finished.r_in = exit_source.r;
      if (exit_op.seeded_now) finished.srow.t_bkt = exit_op.issue.t_ns;
    end
    finished.rate_ns = near_pick[1] ? exit_ns : near_ns;
    finished.dt_clipped = (exit_op.dt_send[T_W-1:SEND_DT_W] != '0) ? '1
        : exit_op.dt_send[SEND_DT_W-1:0];
    finished.rate_ns_copy = {RATE_NS_COPIES{finished.rate_ns}};
    finished.dt_clipped_copy = finished.dt_clipped;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[S_LOOP_LAST]) begin
      stage_q[S_VINC] <= finished;
      exit_rate_q <= finished.srow.r;
    end
  end

  assign out_valid_o = valid_q[S_VINC];
  assign out_op_o = stage_q[S_VINC];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The scaled rate belongs to r_in
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[S_VINC] |-> stage_q[S_VINC].rate_ns == cs_rate_ns(
      stage_q[S_VINC].r_in
  ))
  else $error("cs_rate: r_in in bytes per ns differs from r_in");

  // Operations arrive fully known
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(in_issue_i.op))
  else $error("cs_rate: operation code unknown");

  // cs_evq discards an ece above the range
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_issue_i.op == SOP_FB |-> in_issue_i.ece <= ECE_IN_W'(ECE_MAX))
  else $error("cs_rate: ece out of range");

  // A poisoned row is built only when no older operation of the row is in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_mem_i.send_poison |-> in_match_send_i == '0)
  else $error("cs_rate: poisoned row with an older operation in flight");

  // Only an open, seeded MBECN row steps, and only on a send or fb_in
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[S_VIEW_LO] && stage_q[S_VIEW_LO].stepped |->
      stage_q[S_VIEW_LO].srow.cfg.open && stage_q[S_VIEW_LO].srow.cfg.mode == MODE_MBECN
      && !stage_q[S_VIEW_LO].seeded_now && stage_q[S_VIEW_LO].issue.op inside {SOP_SEND, SOP_FB})
  else $error("cs_rate: step on a row that cannot step");

  // Issue hold: no older operation of the row that writes the loop fields is
  // still inside the loop when a step enters it.
  for (genvar k = 1; k < LOOP_LEN; k++) begin : g_hold
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[S_LOOP] && stage_q[S_LOOP].stepped && stage_q[S_LOOP].match_send[k] |->
        !stage_q[S_LOOP+k].stepped && !stage_q[S_LOOP+k].seeded_now
        && stage_q[S_LOOP+k].issue.op != SOP_OPEN)
    else $error("cs_rate: step entered the loop behind a writer at distance %0d", k);
  end

endmodule
