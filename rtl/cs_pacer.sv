// SFQ pacer of the send lane, stages 10 to 18.
// Stages 10 and 11 form the virtual-clock increment and the idle-credit burst
// from r_in in bytes per ns, which cs_rate hands on, and stage 12 selects the
// new V, so V moves in one cycle like any forwarded field. Stage 13 applies the flow's binding and finish tag and yields the
// lead s - V. The wait lead / r' comes from the reciprocal of r', started at
// stage 10, and stage 17 clamps the deadline to the flow's last one.
module cs_pacer
  import cs_pkg::*;
#(
    // Only the stamp width is read here.
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    input  logic                               clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the idle credit cap is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_param_t                          params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               in_valid_i,
    input  cs_s_op_t                           in_op_i,
    // Each home stage reads only its own range of positions.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_srow_t     [S_VIEW_HI:S_VIEW_LO] send_view_i,
    input  cs_frow_t     [F_VIEW_HI:F_VIEW_LO] flow_view_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cs_srow_t     [   S_WB_SEND:S_VINC] pacer_send_view_o,
    output cs_frow_t     [S_WB_FLOW:F_VIEW_LO] pacer_flow_view_o,
    output logic                               wb_send_valid_o,
    output logic         [          CTX_W-1:0] wb_send_ctx_o,
    output cs_srow_t                           wb_send_row_o,
    output logic                               wb_flow_valid_o,
    output logic         [         FLOW_W-1:0] wb_flow_idx_o,
    output cs_frow_t                           wb_flow_row_o,
    output logic                               send_rsp_valid_o,
    output cs_send_rsp_t                       send_rsp_o,
    output logic                               done_valid_o,
    output cs_s_done_t                         done_o,
    output logic                               err_valid_o,
    output cs_err_t                            err_o
);

  // Virtual-clock formats
  localparam int unsigned DT_W = SEND_DT_W;
  localparam int unsigned SERVICE_SHIFT = 44;  // B/ns * ns to 56.8 bytes
  localparam int unsigned IDLE_W = $bits(params_i.idle_cap);
  localparam int unsigned RATE_LOW_W = (RATE_NS_W + 1) / 2;
  localparam int unsigned SAVE_W = RATE_NS_W + DT_W;  // both products fit
  localparam int unsigned SAVE_ROWS = DT_W;  // one row per bit of dt or idle_cap
  localparam int unsigned SAVE_LEVELS = 8;  // 3:2 levels that take 40 rows to 2
  localparam int unsigned SUM_BLOCK_W = 16;
  localparam int unsigned SUM_BLOCKS = (SAVE_W + SUM_BLOCK_W - 1) / SUM_BLOCK_W;
  localparam int unsigned BYTE_FRAC_W = VT_FRAC_W;

  // Wait formats
  localparam int unsigned MANT_W = 16;
  localparam int unsigned EXP_W = $clog2(VT_W);
  localparam int unsigned RECIP_EXP_W = $clog2(RATE_W);
  localparam int unsigned FOLD_W = 2 * MANT_W;
  localparam int unsigned FACTOR_W = MANT_W + 1;  // 10^9 / r' mantissa, 17 bits
  localparam int unsigned WAIT_PRODUCT_W = MANT_W + FACTOR_W;
  localparam int unsigned SHIFT_W = 8;  // signed exponent of the wait product
  localparam int signed WAIT_BIAS = 5;
  localparam int signed SHIFT_LOW = -34;  // below this the wait rounds to 0
  localparam int signed SHIFT_HIGH = 32;  // above this the wait overflows
  localparam int unsigned PLACE_W = WAIT_PRODUCT_W + SHIFT_HIGH - SHIFT_LOW;
  localparam int unsigned PLACE_SHIFT_W = $clog2(SHIFT_HIGH - SHIFT_LOW + 1);
  localparam int unsigned FINE_W = 3;  // the place is split into bytes and bits
  localparam int unsigned FINE_N = 1 << FINE_W;
  localparam int unsigned COARSE_N = (SHIFT_HIGH - SHIFT_LOW) / FINE_N + 1;
  localparam int unsigned FINE_PLACED_W = WAIT_PRODUCT_W + FINE_N - 1;

  // round(10^9 / 2^14)
  localparam logic [MANT_W-1:0] GIGA = MANT_W'(61035);
  localparam logic [T_W-1:0] TIME_MAX = '1;

  // Nearest older operation of the same row among the set match bits
  function automatic logic [S_FWD_SEND:1] nearest_send(logic [S_FWD_SEND:1] match);
    return match & (~match + 1'b1);
  endfunction

  function automatic logic [S_FWD_FLOW:1] nearest_flow(logic [S_FWD_FLOW:1] match);
    return match & (~match + 1'b1);
  endfunction

  // One-hot picks with bit 0 for the merged row. Each home stage keeps one
  // copy of its pick per word (or half word) of the field, because a single
  // select bit would drive every bit of the row.
  function automatic logic [S_FWD_SEND:0] pick_send(logic [S_FWD_SEND:1] match);
    return {nearest_send(match), match == '0};
  endfunction

  function automatic logic [S_FWD_FLOW:0] pick_flow(logic [S_FWD_FLOW:1] match);
    return {nearest_flow(match), match == '0};
  endfunction

  function automatic logic [FROW_W-1:0] word_mask(logic [FROW_WORDS-1:0] select);
    logic [FROW_W-1:0] mask;
    for (int word = 0; word < FROW_WORDS; word++) begin
      mask[WORD_W*word+:WORD_W] = {WORD_W{select[word]}};
    end
    return mask;
  endfunction

  function automatic logic [WORD_W-1:0] half_mask(logic [1:0] select);
    return {{(WORD_W / 2) {select[1]}}, {(WORD_W / 2) {select[0]}}};
  endfunction

  typedef logic [SAVE_W-1:0] save_row_t;

  // A sum held as two rows, so that no carry runs through it yet
  typedef struct packed {
    save_row_t carry_row;
    save_row_t sum_row;
  } save_t;

  // Sum of the first count rows in carry-save form, by levels of 3:2
  // compressors. The rows are nonnegative and their total fits, so no row of
  // any level exceeds the total and no level drops a carry.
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

  // The two rows of a pair added in blocks of SUM_BLOCK_W bits, each block
  // summed for both carries in and picked by the carry out of the block
  // below. We write the adder out because synthesis builds a plain sum of
  // this width as a long carry chain.
  function automatic save_row_t pair_sum(save_t pair);
    logic [SUM_BLOCKS*SUM_BLOCK_W-1:0] a_padded;
    logic [SUM_BLOCKS*SUM_BLOCK_W-1:0] b_padded;
    // The padding above the sum is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_BLOCKS*SUM_BLOCK_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SUM_BLOCK_W:0] without_carry;
    logic [SUM_BLOCK_W:0] with_carry;
    logic carry;
    a_padded = (SUM_BLOCKS * SUM_BLOCK_W)'(pair.sum_row);
    b_padded = (SUM_BLOCKS * SUM_BLOCK_W)'(pair.carry_row);
    carry = 1'b0;
    total = '0;
    for (int block = 0; block < SUM_BLOCKS; block++) begin
      without_carry = (SUM_BLOCK_W + 1)'(a_padded[block*SUM_BLOCK_W+:SUM_BLOCK_W])
          + (SUM_BLOCK_W + 1)'(b_padded[block*SUM_BLOCK_W+:SUM_BLOCK_W]);
      with_carry = (SUM_BLOCK_W + 1)'(a_padded[block*SUM_BLOCK_W+:SUM_BLOCK_W])
          + (SUM_BLOCK_W + 1)'(b_padded[block*SUM_BLOCK_W+:SUM_BLOCK_W]) + (SUM_BLOCK_W + 1)'(1);
      total[block*SUM_BLOCK_W+:SUM_BLOCK_W] = carry ? with_carry[SUM_BLOCK_W-1:0]
          : without_carry[SUM_BLOCK_W-1:0];
      carry = carry ? with_carry[SUM_BLOCK_W] : without_carry[SUM_BLOCK_W];
    end
    return total[SAVE_W-1:0];
  endfunction

  // Late stages carry only what the wait, the clamp and the answers need
  typedef struct packed {
    cs_sop_e                 op;
    cs_status_e              status;
    cs_cause_e               cause;
    cs_source_e              source;
    logic [FLOW_W-1:0]       index;
    logic [CTX_W-1:0]        ctx;
    logic [FLOW_W-1:0] flow;
    logic [T_W-1:0]          t_ns;
    logic [ECN_W-1:0]        first_hop_mark;
    logic                    paced;
    logic [S_FWD_FLOW:1]     match_flow;
    cs_frow_t                frow;
    cs_s_done_t              done;
    logic [T_W-1:0]          deadline;
  } late_t;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  logic [S_RSP:S_VINC+1] valid_q;
  cs_s_op_t op11_q;
  cs_s_op_t op12_q;
  // The full record ends at stage 13, and some of its fields were used earlier.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_s_op_t op13_q;
  /* verilator lint_on UNUSEDSIGNAL */
  late_t [S_RSP:S_FHOME+1] late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[S_RSP-1:S_VINC+1], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: partial products of the increment and the burst, reciprocal
  // ---------------------------------------------------------------------------

  // r_in and dt arrive scaled and clipped from cs_rate. Both products are
  // built as rows of ANDs, one per bit of dt (or idle_cap), and reduced to a
  // pair by a tree of 3:2 compressors, so no multiplier encodes an operand on
  // this path. Stage 11 adds each pair. Every row reads one of two copies of
  // r_in, and each half of r_in its own copy of dt and idle_cap, so that no
  // register bit drives more than about 32 AND gates.
  if (RATE_NS_COPIES < 3) begin : g_bad_copies
    $error("cs_pacer: the products need four copies of r_in");
  end

  // Private copies of idle_cap keep the parameter register's fan-out off the
  // products. They lag by a cycle, which is safe because a parameter set is
  // swapped only after the lanes have drained.
  logic [IDLE_W-1:0] idle_cap_q;
  logic [IDLE_W-1:0] idle_cap_copy_q;

  always_ff @(posedge clk_i) begin
    idle_cap_q <= params_i.idle_cap;
    idle_cap_copy_q <= params_i.idle_cap;
  end

  save_row_t [SAVE_ROWS-1:0] increment_rows;
  save_row_t [SAVE_ROWS-1:0] service_rows;
  save_t increment_save;
  save_t service_save;

  always_comb begin
    logic [RATE_NS_W-1:0] rate;
    increment_rows = '0;
    service_rows   = '0;
    for (int row = 0; row < DT_W; row++) begin
      rate = (row < DT_W / 2) ? in_op_i.rate_ns : in_op_i.rate_ns_copy[0];
      increment_rows[row] =
          ((SAVE_W'(rate[RATE_LOW_W-1:0]) << row) & {SAVE_W{in_op_i.dt_clipped[row]}})
          | ((SAVE_W'(rate[RATE_NS_W-1:RATE_LOW_W]) << (row + RATE_LOW_W))
          & {SAVE_W{in_op_i.dt_clipped_copy[row]}});
    end
    for (int row = 0; row < IDLE_W; row++) begin
      rate = (row < IDLE_W / 2) ? in_op_i.rate_ns_copy[1] : in_op_i.rate_ns_copy[2];
      service_rows[row] =
          ((SAVE_W'(rate[RATE_LOW_W-1:0]) << row) & {SAVE_W{idle_cap_q[row]}})
          | ((SAVE_W'(rate[RATE_NS_W-1:RATE_LOW_W]) << (row + RATE_LOW_W))
          & {SAVE_W{idle_cap_copy_q[row]}});
    end
  end

  assign increment_save = carry_save(increment_rows, DT_W);
  assign service_save   = carry_save(service_rows, IDLE_W);

  save_t increment_save_q;
  save_t service_save_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      op11_q <= in_op_i;
      increment_save_q <= increment_save;
      service_save_q <= service_save;
    end
  end

  logic recip_valid;
  logic [MANT_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_exp;
  logic recip_zero;

  cs_recip #(
      .IN_W (RATE_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .x_i    (in_op_i.srow.r),
      .valid_o(recip_valid),
      .mant_o (recip_mant),
      .exp_o  (recip_exp),
      .zero_o (recip_zero)
  );

  // ---------------------------------------------------------------------------
  // Stage 11: increment r_in * dt and the idle-credit burst
  // ---------------------------------------------------------------------------

  // Both products stay below 2^101, so the increments fit in 57 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  save_row_t increment_full;
  save_row_t service_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VT_W-1:0] increment;
  logic [VT_W-1:0] service;
  logic [VT_W-1:0] packet;
  logic [VT_W-1:0] burst;

  logic [VT_W-1:0] increment_q;
  logic [VT_W-1:0] burst_q;
  logic idle_q;

  assign increment_full = pair_sum(increment_save_q);
  assign service_full = pair_sum(service_save_q);
  assign increment = VT_W'(increment_full >> SERVICE_SHIFT);
  assign service = VT_W'(service_full >> SERVICE_SHIFT);
  assign packet = VT_W'(op11_q.issue.bytes) << BYTE_FRAC_W;

  assign burst = (service > packet) ? service : packet;

  // Forwarding picks of stage 12, one stage early
  logic [S_FWD_SEND:0] vt_pick_q[3];
  logic [S_FWD_FLOW:0] idle_pick_q[FROW_WORDS];
  logic repaired_ahead_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[S_VINC+1]) begin
      op12_q <= op11_q;
      increment_q <= increment;
      burst_q <= burst;
      idle_q <= op11_q.dt_send > T_W'(idle_cap_q);
      // The operation one position ahead repaired the binding or the finish
      // word of this row at its merge, while this one was passed the bad word
      // as read. The repair sets lost, so F reads as V here.
      repaired_ahead_q <= op11_q.match_flow[1] && valid_q[S_VHOME] && op12_q.mem.flow_lost
          && op12_q.frow.binding.lost;
      for (int copy = 0; copy < 3; copy++) begin
        vt_pick_q[copy] <= pick_send(op11_q.match_send);
      end
      for (int copy = 0; copy < FROW_WORDS; copy++) begin
        idle_pick_q[copy] <= pick_flow({op11_q.match_flow[S_FWD_FLOW:2], 1'b0});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 12: home of V
  // ---------------------------------------------------------------------------

  logic [VT_W-1:0] vt_old;

  always_comb begin
    vt_old = op12_q.srow.vt & half_mask({vt_pick_q[1][0], vt_pick_q[0][0]});
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      vt_old |= send_view_i[S_VHOME+k].vt & half_mask({vt_pick_q[1][k], vt_pick_q[0][k]});
    end
  end

  // The high bits of V have their home at stage 13, so the operation at
  // position 13 still holds its merged value, which a wrap of an older send
  // may have passed by. Position 13 is therefore read from its own home
  // result, and positions 14 to 22 hold final values.
  logic [VT_HIGH_W-1:0] vt_high_old;
  logic [VT_HIGH_W-1:0] vt_high;

  always_comb begin
    vt_high_old = op12_q.srow.sig.vt_high & {VT_HIGH_W{vt_pick_q[2][0]}};
    vt_high_old |= vt_high & {VT_HIGH_W{vt_pick_q[2][1]}};
    for (int k = 2; k <= S_FWD_SEND; k++) begin
      vt_high_old |= send_view_i[S_VHOME+k].sig.vt_high & {VT_HIGH_W{vt_pick_q[2][k]}};
    end
  end

  // The idle branch reads the flow's F one stage before its home. Positions
  // 14 and up are final. The operation at position 13 can only be a FLOW_JOIN,
  // an open visiting the row, a scrub or a send of another aggregate, because
  // a same-aggregate send that old is held at issue. A join leaves F reading as
  // V for this aggregate, a visit may retire the tag, a repair at its merge
  // leaves the tag lost, and otherwise this aggregate's view of the binding
  // stays as it was.
  logic [FROW_W-1:0] idle_any;
  // The last deadline is not final here and not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_frow_t idle_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic joined_ahead;
  logic idle_stamp_old;
  logic retired_ahead;
  logic finish_valid;
  logic finish_ahead;
  logic [VT_W-1:0] finish;
  logic margin_positive;
  logic increment_short;
  logic [VT_W:0] finish_lead;
  logic finish_high_same;
  logic finish_high_next;
  logic [VT_W-1:0] past_margin;
  logic [VT_W-1:0] plain_vt;
  logic [VT_W-1:0] credit_vt;
  logic [VT_W-1:0] burst_vt;
  logic [VT_W-1:0] short_vt;
  logic [VT_W-1:0] vt_new;

  always_comb begin
    logic [FROW_WORDS-1:0] select;
    for (int copy = 0; copy < FROW_WORDS; copy++) select[copy] = idle_pick_q[copy][0];
    idle_any = op12_q.frow & word_mask(select);
    for (int k = 2; k <= S_FWD_FLOW; k++) begin
      for (int copy = 0; copy < FROW_WORDS; copy++) select[copy] = idle_pick_q[copy][k];
      idle_any |= flow_view_i[S_VHOME+k] & word_mask(select);
    end
  end

  assign idle_row = cs_frow_t'(idle_any);
  assign joined_ahead = op12_q.match_flow[1] && valid_q[S_FHOME]
      && op13_q.issue.op == SOP_JOIN && op13_q.srow.cfg.open;
  // An open at position 13 visits this flow row and may retire its tag
  assign idle_stamp_old = cs_stamp_old(
      op13_q.srow.cfg.epoch.stamp, idle_row.binding.epoch.stamp, CFG.stamp_w
  );
  assign retired_ahead = op12_q.match_flow[1] && valid_q[S_FHOME] && op13_q.issue.op == SOP_OPEN
      && idle_row.binding.bound && !idle_row.binding.lost && idle_stamp_old;
  assign finish_valid = !joined_ahead && !retired_ahead && !repaired_ahead_q
      && idle_row.binding.bound
      && !idle_row.binding.lost && idle_row.binding.ctx == op12_q.issue.ctx
      && idle_row.binding.epoch == op12_q.srow.cfg.epoch;
  assign finish = idle_row.finish;
  // Ahead on the 82-bit values, split as at stage 13 so that the high bits
  // are compared beside the 64-bit subtract
  assign finish_lead = {1'b0, finish} - {1'b0, vt_old};
  assign finish_high_same = idle_row.binding.finish_high == vt_high_old;
  assign finish_high_next = idle_row.binding.finish_high == vt_high_old + VT_HIGH_W'(1);
  assign finish_ahead = finish_valid && !finish_lead[VT_W-1]
      && (finish_lead[VT_W] ? finish_high_next : finish_high_same);

  // Candidates, formed in parallel. The compares of inc and burst read only
  // registers, so they run beside the forwarding mux of V.
  assign margin_positive = increment_q > burst_q;
  assign increment_short = increment_q < burst_q;
  assign past_margin = finish - vt_old - increment_q + burst_q;
  assign plain_vt = vt_old + increment_q;
  assign credit_vt = finish + burst_q;
  assign burst_vt = vt_old + burst_q;
  assign short_vt = increment_short ? plain_vt : burst_vt;

  always_comb begin
    vt_new = vt_old;
    if (op12_q.issue.op == SOP_OPEN) begin
      vt_new = '0;
    end else if (op12_q.advance) begin
      if (!idle_q) begin
        vt_new = plain_vt;
      end else if (!finish_ahead) begin
        vt_new = short_vt;
      end else if (margin_positive && past_margin[VT_W-1]) begin
        vt_new = credit_vt;
      end else begin
        vt_new = plain_vt;
      end
    end
  end

  logic [S_FWD_FLOW:0] flow_pick_q[FROW_WORDS];
  logic [S_FWD_SEND:1] vt_high_pick_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[S_VHOME]) begin
      op13_q <= op12_q;
      op13_q.srow.vt <= vt_new;
      vt_high_pick_q <= nearest_send(op12_q.match_send);
      for (int copy = 0; copy < FROW_WORDS; copy++) begin
        flow_pick_q[copy] <= pick_flow(op12_q.match_flow);
      end
    end
  end

  // V before this operation, for the carry into the high bits at stage 13
  logic [VT_W-1:0] vt_before_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[S_VHOME]) begin
      vt_before_q <= vt_old;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 13: home of F and the binding, sender row written back
  // ---------------------------------------------------------------------------

  logic [FROW_W-1:0] flow_any;
  cs_frow_t flow_old;
  logic [VT_W-1:0] vt;
  logic [VT_HIGH_W-1:0] vt_high_forward13;
  logic [VT_HIGH_W-1:0] vt_high_base;
  logic vt_carry;
  logic [VT_EXT_W-1:0] tag_finish;
  logic [VT_W:0] tag_lead;
  logic high_same;
  logic high_next;
  logic [VT_EXT_W-1:0] finish_tag_sum;
  logic [VT_W:0] vt_sum;
  logic [VT_EXT_W-1:0] finish_new;
  logic tag_ahead;
  logic tag_valid;
  logic visit_retire;
  logic bound_here;
  logic claim;
  logic is_send;
  logic open_send;
  logic [VT_W-1:0] bytes_scaled;
  cs_fbind_t binding_new;
  // Only open, mode and epoch are read.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_scfg_t config_now;
  /* verilator lint_on UNUSEDSIGNAL */
  late_t late13;

  always_comb begin
    logic [FROW_WORDS-1:0] select;
    for (int copy = 0; copy < FROW_WORDS; copy++) select[copy] = flow_pick_q[copy][0];
    flow_any = op13_q.frow & word_mask(select);
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      for (int copy = 0; copy < FROW_WORDS; copy++) select[copy] = flow_pick_q[copy][k];
      flow_any |= flow_view_i[S_FHOME+k] & word_mask(select);
    end
  end

  assign flow_old = cs_frow_t'(flow_any);
  assign vt = op13_q.srow.vt;

  // High bits of V: taken from the nearest older operation of the aggregate,
  // plus the carry of this operation's own V step. An open starts from zero.
  always_comb begin
    vt_high_forward13 = '0;
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      vt_high_forward13 |= send_view_i[S_FHOME+k].sig.vt_high & {VT_HIGH_W{vt_high_pick_q[k]}};
    end
  end

  always_comb begin
    if (op13_q.issue.op == SOP_OPEN) vt_high_base = '0;
    else if (vt_high_pick_q != '0) vt_high_base = vt_high_forward13;
    else vt_high_base = op13_q.srow.sig.vt_high;
  end

  assign vt_carry = op13_q.issue.op != SOP_OPEN && vt < vt_before_q;
  assign vt_high = vt_high_base + VT_HIGH_W'(vt_carry);

  // A visit by an open retires a live tag whose stamp has grown old
  assign visit_retire = flow_old.binding.bound && !flow_old.binding.lost && cs_stamp_old(
      config_now.epoch.stamp, flow_old.binding.epoch.stamp, CFG.stamp_w
  );
  assign config_now = op13_q.srow.cfg;
  assign is_send = op13_q.issue.op == SOP_SEND;
  assign open_send = is_send && op13_q.status == ST_OK;
  assign bound_here = flow_old.binding.bound && flow_old.binding.ctx == op13_q.issue.ctx;
  assign claim = !flow_old.binding.bound && flow_old.binding.lost;
  assign tag_valid = bound_here && !flow_old.binding.lost
      && flow_old.binding.epoch == config_now.epoch;

  // F is ahead when F - V on the low 64 bits is below 2^63 and the high bits
  // of F equal those of V plus the borrow. The high bits are compared beside
  // the 64-bit subtract, so that the wider tag adds only a select behind it.
  // A carry and a borrow together need V below 2^57 and the low lead below
  // 2^63, which cannot both hold, so that case never reads as ahead.
  assign tag_finish = {flow_old.binding.finish_high, flow_old.finish};
  assign tag_lead = {1'b0, flow_old.finish} - {1'b0, vt};
  assign high_same = flow_old.binding.finish_high == vt_high_base;
  assign high_next = flow_old.binding.finish_high == vt_high_base + VT_HIGH_W'(1);
  assign tag_ahead = tag_valid && !tag_lead[VT_W-1]
      && ((vt_carry ^ tag_lead[VT_W]) ? high_next : !vt_carry && high_same);
  assign bytes_scaled = VT_W'(op13_q.issue.bytes) << BYTE_FRAC_W;
  assign finish_tag_sum = tag_finish + VT_EXT_W'(bytes_scaled);
  assign vt_sum = {1'b0, vt} + (VT_W + 1)'(bytes_scaled);
  assign finish_new = tag_ahead ? finish_tag_sum
      : {vt_high_base + VT_HIGH_W'(vt_carry) + VT_HIGH_W'(vt_sum[VT_W]), vt_sum[VT_W-1:0]};

  always_comb begin
    binding_new = '0;
    binding_new.bound = 1'b1;
    binding_new.ctx = op13_q.issue.ctx;
    binding_new.epoch = config_now.epoch;
  end

  always_comb begin
    late13 = '0;
    late13.op = op13_q.issue.op;
    late13.status = op13_q.status;
    late13.cause = op13_q.cause;
    late13.ctx = op13_q.issue.ctx;
    late13.flow = op13_q.issue.flow;
    late13.t_ns = op13_q.issue.t_ns;
    late13.first_hop_mark = op13_q.first_hop_mark;
    late13.match_flow = op13_q.match_flow;
    late13.frow = flow_old;
    late13.deadline = op13_q.issue.t_ns;

    // Binding, then s = max(F, V) and F = s + bytes
    if (open_send && !(bound_here || claim)) begin
      late13.status = ST_UNBOUND;
      if (late13.cause == ERR_NONE) late13.cause = ERR_UNBOUND;
    end else if (open_send && op13_q.advance) begin
      late13.paced = 1'b1;
      late13.frow.binding = binding_new;
      late13.frow.binding.finish_high = finish_new[VT_EXT_W-1:VT_W];
      late13.frow.finish = finish_new[VT_W-1:0];
    end

    if (op13_q.issue.op == SOP_JOIN) begin
      if (config_now.open) begin
        late13.frow.binding = binding_new;
        late13.frow.binding.finish_high = vt_high;
        late13.frow.finish = vt;
      end else begin
        late13.done.status = CST_NOT_OPEN;
      end
    end

    // Sweep visit of an open
    if (op13_q.issue.op == SOP_OPEN && visit_retire) begin
      late13.frow.binding.lost = 1'b1;
    end

    // Command results
    if (op13_q.issue.op == SOP_READ) begin
      late13.done.r = op13_q.srow.r;
      late13.done.tx_ece = op13_q.srow.sig.tx_ece;
      if (!config_now.open) late13.done.regime = REGIME_CLOSED;
      else if (config_now.mode != MODE_MBECN) late13.done.regime = REGIME_UNPACED;
      else if (op13_q.srow.sig.ss_done) late13.done.regime = REGIME_AVOIDANCE;
      else late13.done.regime = REGIME_SLOW_START;
      late13.done.age_fb   = cs_elapsed(op13_q.issue.t_ns, op13_q.srow.t_fb);
      late13.done.age_loc  = cs_elapsed(op13_q.issue.t_ns, op13_q.srow.t_loc);
      late13.done.age_cap  = cs_elapsed(op13_q.issue.t_ns, op13_q.srow.t_cap);
      late13.done.age_ctrl = cs_elapsed(op13_q.issue.t_ns, op13_q.srow.t_ctrl);
    end

    // Error record
    late13.index = FLOW_W'(op13_q.issue.ctx);
    if (late13.cause == ERR_DBE) begin
      late13.source = SRC_SLANE;
      if (op13_q.mem.flow_lost && !(op13_q.mem.send_poison || op13_q.mem.cfg_lost))
        late13.index = op13_q.issue.flow;
    end else if (is_send) begin
      late13.source = SRC_SEND;
      if (late13.cause == ERR_UNBOUND) late13.index = op13_q.issue.flow;
    end else if (op13_q.issue.op == SOP_FB) begin
      late13.source = SRC_FB;
    end else begin
      late13.source = SRC_SLANE;
    end
  end

  // The lead is 0 unless F is ahead of V, and then below 2^63
  logic [VT_W-1:0] lead;
  logic [VT_W-1:0] lead_q;

  assign lead = (late13.paced && tag_ahead) ? tag_lead[VT_W-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (valid_q[S_FHOME]) begin
      late_q[S_FHOME+1] <= late13;
      lead_q <= lead;
    end
  end

  assign wb_send_valid_o = valid_q[S_WB_SEND] && !(op13_q.issue.op inside {SOP_SKIP, SOP_NONE});
  assign wb_send_ctx_o   = op13_q.issue.ctx;
  always_comb begin
    wb_send_row_o = op13_q.srow;
    wb_send_row_o.sig.vt_high = vt_high;
  end

  // ---------------------------------------------------------------------------
  // Stage 14: normalize the lead, fold 10^9 into 1/r'
  // ---------------------------------------------------------------------------

  logic [EXP_W:0][VT_W-1:0] lead_shifted;
  logic [EXP_W-1:0] lead_zeros;
  logic [FOLD_W-1:0] fold;
  logic fold_top;

  assign lead_shifted[EXP_W] = lead_q;

  for (genvar level = EXP_W - 1; level >= 0; level--) begin : g_normalize
    localparam int unsigned STEP = 1 << level;

    assign lead_zeros[level] = (lead_shifted[level+1][VT_W-1-:STEP] == '0);
    assign lead_shifted[level] = lead_zeros[level] ? lead_shifted[level+1] << STEP
        : lead_shifted[level+1];
  end

  assign fold = FOLD_W'(recip_mant) * FOLD_W'(GIGA);
  assign fold_top = fold[FOLD_W-1];

  logic [MANT_W-1:0] lead_mant_q;
  logic [EXP_W-1:0] lead_exp_q;
  logic lead_zero_q;
  logic [FACTOR_W-1:0] factor_q;
  logic fold_top_q;
  logic [RECIP_EXP_W-1:0] recip_exp_q;
  logic rate_zero_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[S_FHOME+1]) begin
      late_q[S_FHOME+2] <= late_q[S_FHOME+1];
      lead_mant_q <= lead_shifted[0][VT_W-1-:MANT_W];
      lead_exp_q <= EXP_W'(VT_W - 1) - lead_zeros;
      lead_zero_q <= (lead_q == '0);
      factor_q <= fold_top ? fold[FOLD_W-1-:FACTOR_W] : fold[FOLD_W-2-:FACTOR_W];
      fold_top_q <= fold_top;
      recip_exp_q <= recip_exp;
      rate_zero_q <= recip_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 15: wait product and its exponent
  // ---------------------------------------------------------------------------

  logic signed [SHIFT_W-1:0] wait_shift;

  assign wait_shift = SHIFT_W'(lead_exp_q) + SHIFT_W'(fold_top_q) - SHIFT_W'(recip_exp_q)
      + SHIFT_W'(WAIT_BIAS);

  // The place of the product is decoded here into a byte and a bit, one-hot,
  // so that stage 16 shifts in two levels. An underflow selects no byte and
  // places nothing.
  logic [PLACE_SHIFT_W-1:0] wait_place;
  logic [PLACE_SHIFT_W-FINE_W-1:0] wait_place_byte;
  logic wait_under;
  logic [COARSE_N-1:0] place_byte;
  logic [FINE_N-1:0] place_bit;

  assign wait_place = PLACE_SHIFT_W'(wait_shift - SHIFT_W'(SHIFT_LOW));
  assign wait_place_byte = wait_place[PLACE_SHIFT_W-1:FINE_W];
  assign wait_under = lead_zero_q || wait_shift < SHIFT_W'(SHIFT_LOW);

  always_comb begin
    for (int position = 0; position < COARSE_N; position++) begin
      place_byte[position] = !wait_under && wait_place_byte == (PLACE_SHIFT_W - FINE_W)'(position);
    end
    for (int position = 0; position < FINE_N; position++) begin
      place_bit[position] = wait_place[FINE_W-1:0] == FINE_W'(position);
    end
  end

  // Two copies of each place, one for each half of the bits it selects
  logic [WAIT_PRODUCT_W-1:0] wait_product_q;
  logic [COARSE_N-1:0] place_byte_q[2];
  logic [FINE_N-1:0] place_bit_q[2];
  logic wait_over_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[S_FHOME+2]) begin
      late_q[S_FHOME+3] <= late_q[S_FHOME+2];
      wait_product_q <= WAIT_PRODUCT_W'(lead_mant_q) * WAIT_PRODUCT_W'(factor_q);
      place_byte_q <= '{place_byte, place_byte};
      place_bit_q <= '{place_bit, place_bit};
      wait_over_q <= !lead_zero_q && (rate_zero_q || wait_shift > SHIFT_W'(SHIFT_HIGH));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 16: scale the wait and add t
  // ---------------------------------------------------------------------------

  // Bit -SHIFT_LOW of the placed product has weight 1 ns. The bit below it
  // rounds, and the top bit means the wait does not fit in 64 bits.
  logic [FINE_PLACED_W-1:0] fine_placed;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PLACE_W-1:0] placed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [T_W-1:0] wait_ns;
  logic wait_round;
  // The low bit only carries the rounding into the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [T_W+1:0] deadline_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    fine_placed = '0;
    for (int position = 0; position < FINE_N; position++) begin
      fine_placed |= (FINE_PLACED_W'(wait_product_q) << position)
          & {{(FINE_PLACED_W - FINE_PLACED_W / 2) {place_bit_q[1][position]}},
             {(FINE_PLACED_W / 2) {place_bit_q[0][position]}}};
    end
    placed = '0;
    for (int position = 0; position < COARSE_N; position++) begin
      placed |= (PLACE_W'(fine_placed) << (FINE_N * position))
          & {{(PLACE_W - PLACE_W / 2) {place_byte_q[1][position]}},
             {(PLACE_W / 2) {place_byte_q[0][position]}}};
    end
  end

  assign wait_ns = placed[-SHIFT_LOW+:T_W];
  assign wait_round = placed[-SHIFT_LOW-1];
  // The round bit enters as the carry into bit 0 of a two-input sum. An
  // operation that is not paced has a zero lead, places nothing and gets t.
  assign deadline_sum = {1'b0, late_q[S_FHOME+3].t_ns, 1'b1} + {1'b0, wait_ns, wait_round};

  // The saturation is applied at stage 17, where it joins the clamp's select
  // instead of following the carry out of the sum here.
  logic saturate_q;
  logic [S_FWD_FLOW:0] deadline_pick_q[2];

  always_ff @(posedge clk_i) begin
    if (valid_q[S_FHOME+3]) begin
      late_q[S_DHOME] <= late_q[S_FHOME+3];
      late_q[S_DHOME].deadline <= deadline_sum[T_W:1];
      saturate_q <= late_q[S_FHOME+3].paced
          && (wait_over_q || placed[PLACE_W-1] || deadline_sum[T_W+1]);
      for (int copy = 0; copy < 2; copy++) begin
        deadline_pick_q[copy] <= pick_flow(late_q[S_FHOME+3].match_flow);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 17: home of the last deadline
  // ---------------------------------------------------------------------------

  logic [T_W-1:0] deadline_old;
  late_t late17;

  always_comb begin
    deadline_old = late_q[S_DHOME].frow.last_deadline &
        half_mask({deadline_pick_q[1][0], deadline_pick_q[0][0]});
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      deadline_old |= flow_view_i[S_DHOME+k].last_deadline &
          half_mask({deadline_pick_q[1][k], deadline_pick_q[0][k]});
    end
  end

  always_comb begin
    late17 = late_q[S_DHOME];
    late17.frow.last_deadline = deadline_old;
    if (late17.paced) begin
      if (saturate_q) late17.deadline = TIME_MAX;
      else if (deadline_old > late17.deadline) late17.deadline = deadline_old;
      late17.frow.last_deadline = late17.deadline;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[S_DHOME]) begin
      late_q[S_RSP] <= late17;
    end
  end

  // The answer strobes are decoded here, so that they leave a register
  logic send_rsp_valid_q;
  logic done_valid_q;
  logic err_valid_q;
  logic wb_flow_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_rsp_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
      wb_flow_valid_q <= 1'b0;
    end else begin
      send_rsp_valid_q <= valid_q[S_DHOME] && (late17.op inside {SOP_SEND, SOP_SKIP});
      done_valid_q <= valid_q[S_DHOME]
          && (late17.op inside {SOP_OPEN, SOP_CLOSE, SOP_JOIN, SOP_READ});
      err_valid_q <= valid_q[S_DHOME] && late17.cause != ERR_NONE;
      wb_flow_valid_q <= valid_q[S_DHOME]
          && (late17.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN});
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 18: answers and the flow row written back
  // ---------------------------------------------------------------------------

  // The clamp's inputs end at stage 17.
  /* verilator lint_off UNUSEDSIGNAL */
  late_t last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last = late_q[S_RSP];

  assign send_rsp_valid_o = send_rsp_valid_q;
  assign send_rsp_o.status = last.status;
  assign send_rsp_o.ctx = last.ctx;
  assign send_rsp_o.flow = last.flow;
  assign send_rsp_o.deadline_ns = last.deadline;
  assign send_rsp_o.first_hop_mark = last.first_hop_mark;

  assign wb_flow_valid_o = wb_flow_valid_q;
  assign wb_flow_idx_o = last.flow;
  assign wb_flow_row_o = last.frow;

  assign done_o = last.done;

  assign done_valid_o = done_valid_q;

  assign err_valid_o = err_valid_q;
  assign err_o.cause = last.cause;
  assign err_o.source = last.source;
  assign err_o.index = last.index;
  assign err_o.t_ns = last.t_ns;

  // Views: position p is the operation p stages past issue
  assign pacer_send_view_o[S_VINC] = in_op_i.srow;
  assign pacer_send_view_o[S_VINC+1] = op11_q.srow;
  assign pacer_send_view_o[S_VINC+2] = op12_q.srow;
  assign pacer_send_view_o[S_WB_SEND] = op13_q.srow;

  for (genvar position = F_VIEW_LO; position <= S_WB_FLOW; position++) begin : g_flow_view
    assign pacer_flow_view_o[position] = late_q[position].frow;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      in_op_i.issue.op
  ) && in_op_i.issue.op != SOP_NONE)
  else $error("cs_pacer: operation code unknown");

  // Every answer strobe belongs to the operation at stage 18
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_rsp_valid_o || done_valid_o || err_valid_o || wb_flow_valid_o |-> valid_q[S_RSP])
  else $error("cs_pacer: answer strobe without an operation at stage 18");

  // The reciprocal of r' meets its operation at stage 14
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_valid == valid_q[S_FHOME+1])
  else $error("cs_pacer: reciprocal out of step with the lane");

  // The issue hold keeps every same-aggregate send out of the idle branch's
  // blind position
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[S_VHOME] && op12_q.advance && idle_q && op12_q.match_flow[1] && valid_q[S_FHOME]
      && op13_q.issue.op == SOP_SEND |-> op13_q.issue.ctx != op12_q.issue.ctx)
  else $error("cs_pacer: idle credit behind a send of the same aggregate");

  // A paced deadline never goes below the flow's last one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[S_DHOME] && late17.paced |-> late17.deadline >= deadline_old)
  else $error("cs_pacer: deadline below the last deadline");

  // An operation that is not paced places no wait
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[S_FHOME+3] && !late_q[S_FHOME+3].paced |-> placed == '0)
  else $error("cs_pacer: wait placed for an operation that is not paced");

  // Anything but a paced send answers at t
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_rsp_valid_o && send_rsp_o.status != ST_OK |-> send_rsp_o.deadline_ns == last.t_ns)
  else $error("cs_pacer: failed send with a deadline other than t");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_send_valid_o |-> !$isunknown(
      wb_send_row_o
  ))
  else $error("cs_pacer: sender row written back with unknown bits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_flow_valid_o |-> !$isunknown(
      wb_flow_row_o
  ))
  else $error("cs_pacer: flow row written back with unknown bits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) send_rsp_valid_o |-> !$isunknown(
      send_rsp_o
  ))
  else $error("cs_pacer: send_rsp with unknown bits");

endmodule
