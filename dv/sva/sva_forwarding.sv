// forwarding proof on cs_rate, simulation form: the stage-4 fields and the
// rate loop fields of every sender row leaving stage 9, and the loop fields
// a step takes at stage 6, equal a serial update of a shadow row
module sva_forwarding
  import cs_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input cs_param_t                  params_i,
    input logic                       in_valid_i,
    input cs_s_issue_t                in_issue_i,
    input cs_srow_t                   in_srow_i,
    input cs_s_mem_t                  in_mem_i,
    input logic        [S_FWD_SEND:1] in_match_send_i,
    input logic                       out_valid_i,
    input cs_s_op_t                   out_op_i,

    // A step entering the loop at stage 6 and the loop fields it takes
    input logic                       entry_valid_i,
    input logic        [  RATE_W-1:0] entry_r_i,
    input logic        [   ECE_W-1:0] entry_m_prev_i,
    input logic        [  RATE_W-1:0] entry_r_bkt_i,
    input logic        [     T_W-1:0] entry_t_bkt_i
);

  localparam int unsigned LOOP_LEN = S_VINC - S_LOOP;

  typedef struct packed {
    cs_srow_t         row;
    logic             advance;
    logic             stepped;
    logic             seeded_now;
    logic [ECN_W-1:0] first_hop_mark;
    cs_status_e       status;
    logic [T_W-1:0]   dt_send;
  } serial_t;

  // The stage-4 fields of a row. m_prev belongs to the rate loop.
  function automatic cs_srow_t group(cs_srow_t row);
    cs_srow_t kept;
    kept            = '0;
    kept.cfg        = row.cfg;
    kept.cfg_copy   = row.cfg_copy;
    kept.cfg.epoch  = '0;  // from the engine-wide stamp counter, not modelled here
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

  function automatic logic [RATE_INT_W-1:0] capacity(logic [CAP_W-1:0] code, cs_param_t params);
    logic [127:0] decoded;
    decoded = (128'(CAP_MANT[code[1:0]]) << code[CAP_W-1:2]) >> 19;
    if (decoded < 128'(params.r_min_def)) decoded = 128'(params.r_min_def);
    if (decoded > 128'(params.r_min_ceil)) decoded = 128'(params.r_min_ceil);
    return RATE_INT_W'(decoded);
  endfunction

  // The rate loop fields of a row
  function automatic cs_srow_t loop_group(cs_srow_t row);
    cs_srow_t kept;
    kept            = '0;
    kept.r          = row.r;
    kept.sig.m_prev = row.sig.m_prev;
    kept.r_bkt      = row.r_bkt;
    kept.t_bkt      = row.t_bkt;
    return kept;
  endfunction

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

  // Loop fields after an operation that runs no step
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

  function automatic serial_t apply(cs_srow_t stored, cs_s_issue_t issue, cs_param_t params);
    serial_t             result;
    logic                open;
    logic                seeding;
    logic    [ECN_W-1:0] mark;
    logic    [ RATE_W:0] floor_sum;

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

  // Shadow rows. A context is learned from a merged row that no operation in
  // flight replaces (after a reset, a poison or a lost configuration word),
  // and from then on only serial updates move it.
  cs_srow_t shadow    [int unsigned];
  cs_srow_t loop_shadow[int unsigned];
  cs_srow_t loop_expected;
  cs_srow_t loop_before;
  cs_srow_t entry_row;
  logic     [LOOP_LEN-1:0] entry_valid_q;
  cs_srow_t [LOOP_LEN-1:0] entry_row_q;
  logic     in_touch;
  logic     learn;
  logic     out_touch;
  logic     known;
  serial_t  expected;

  assign in_touch = in_valid_i && !(in_issue_i.op inside {SOP_NONE, SOP_SKIP});
  assign learn = in_touch && in_match_send_i == '0 && (!shadow.exists(
      int'(in_issue_i.ctx)
  ) || in_mem_i.send_poison || in_mem_i.cfg_lost);
  assign out_touch = out_valid_i && !(out_op_i.issue.op inside {SOP_NONE, SOP_SKIP});

  always_comb begin
    known = out_touch && shadow.exists(int'(out_op_i.issue.ctx));
    expected = known ? apply(shadow[int'(out_op_i.issue.ctx)], out_op_i.issue, params_i) : '0;
    loop_before = known ? loop_shadow[int'(out_op_i.issue.ctx)] : '0;
    loop_expected = out_op_i.stepped ? loop_group(out_op_i.srow)
        : apply_loop(loop_before, out_op_i, params_i);
    entry_row = '0;
    entry_row.r = entry_r_i;
    entry_row.sig.m_prev = entry_m_prev_i;
    entry_row.r_bkt = entry_r_bkt_i;
    entry_row.t_bkt = entry_t_bkt_i;
  end

  // A step's own result is taken into the shadow as it leaves, and what it
  // took at loop entry is compared then, with the shadow of the row before it
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= {entry_valid_q[LOOP_LEN-2:0], entry_valid_i};
      entry_row_q   <= {entry_row_q[LOOP_LEN-2:0], entry_row};
    end
  end

  // The learned row is the state before an operation still in the pipeline,
  // so it is applied when that operation leaves stage 9, like every other.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow.delete();
      loop_shadow.delete();
    end else begin
      if (known) begin
        shadow[int'(out_op_i.issue.ctx)] = expected.row;
        loop_shadow[int'(out_op_i.issue.ctx)] = loop_expected;
      end
      if (learn) begin
        shadow[int'(in_issue_i.ctx)] = group(in_srow_i);
        loop_shadow[int'(in_issue_i.ctx)] = loop_group(in_srow_i);
      end
    end
  end

  forwarding_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) known |-> group(
      out_op_i.srow
  ) == expected.row)
  else
    $error(
        "ctx %0d op %0d: stage-4 fields differ from the serial update",
        out_op_i.issue.ctx,
        out_op_i.issue.op
    );

  forwarding_flags_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      known |-> out_op_i.advance == expected.advance && out_op_i.stepped == expected.stepped
      && out_op_i.seeded_now == expected.seeded_now
      && out_op_i.first_hop_mark == expected.first_hop_mark
      && out_op_i.status == expected.status && out_op_i.dt_send == expected.dt_send)
  else
    $error(
        "ctx %0d op %0d: decision differs from the serial update",
        out_op_i.issue.ctx,
        out_op_i.issue.op
    );

  forwarding_loop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      known && !out_op_i.stepped |-> loop_group(out_op_i.srow) == loop_expected
      && out_op_i.r_in == loop_expected.r)
  else
    $error(
        "ctx %0d op %0d: loop fields differ from the serial update",
        out_op_i.issue.ctx,
        out_op_i.issue.op
    );

  forwarding_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      known && out_op_i.stepped |-> entry_valid_q[LOOP_LEN-1]
      && entry_row_q[LOOP_LEN-1] == loop_before && out_op_i.r_in == loop_before.r)
  else
    $error(
        "ctx %0d: the step took loop fields that differ from the serial row",
        out_op_i.issue.ctx
    );

endmodule

bind cs_rate sva_forwarding u_sva_forwarding (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .params_i       (params_i),
    .in_valid_i     (in_valid_i),
    .in_issue_i     (in_issue_i),
    .in_srow_i      (in_srow_i),
    .in_mem_i       (in_mem_i),
    .in_match_send_i(in_match_send_i),
    .out_valid_i    (out_valid_o),
    .out_op_i       (out_op_o),
    .entry_valid_i  (valid_q[S_LOOP] && stage_q[S_LOOP].stepped),
    .entry_r_i      (u_step.r_in_i),
    .entry_m_prev_i (u_step.m_prev_i),
    .entry_r_bkt_i  (u_step.r_bkt_i),
    .entry_t_bkt_i  (u_step.t_bkt_i)
);
