// Unit test of the pacer, driven at stage 10 with the lane views looped back as the top wires them.
module tb_cs_pacer;
  // The helpers take plain integers and whole records and use parts of them.
  /* verilator lint_off UNUSEDSIGNAL */
  import cs_pkg::*;
  import cs_pacer_model_pkg::*;

  localparam int unsigned SWEEP_RATES = 100;
  localparam int unsigned SWEEP_LEADS = 64;
  localparam int unsigned RANDOM_WAITS = 20000;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned DRAIN_CYCLES = 30;
  localparam int unsigned WB_SEND_DELAY = S_WB_SEND - S_VINC;
  localparam int unsigned ANSWER_DELAY = S_RSP - S_VINC;
  localparam int unsigned SEND_MERGE_AGE = S_FWD_SEND + 1;  // cycles before stage 10 a row must have been written
  localparam int unsigned FLOW_MERGE_AGE = S_FWD_FLOW + 1;
  localparam longint unsigned MS = 1000000;
  localparam real REQUIRED_BOUND = 2.0 ** -12;
  localparam real DOCUMENTED_BOUND = 2.0 ** -13.7;

  // ---------------------------------------------------------------------------
  // DUT and the views as the top builds them
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  cs_param_t params;
  logic in_valid;
  cs_s_op_t in_op;
  cs_srow_t [S_VIEW_HI:S_VIEW_LO] send_view;
  cs_frow_t [F_VIEW_HI:F_VIEW_LO] flow_view;
  cs_srow_t [S_WB_SEND:S_VINC] pacer_send_view;
  cs_frow_t [S_WB_FLOW:F_VIEW_LO] pacer_flow_view;
  logic wb_send_valid;
  logic [CTX_W-1:0] wb_send_ctx;
  cs_srow_t wb_send_row;
  logic wb_flow_valid;
  logic [FLOW_W-1:0] wb_flow_idx;
  cs_frow_t wb_flow_row;
  logic rsp_valid;
  cs_send_rsp_t rsp;
  logic done_valid;
  cs_s_done_t done;
  logic err_valid;
  cs_err_t err;

  cs_srow_t [S_FWD_SEND:1] send_history;
  cs_frow_t [S_FWD_FLOW:1] flow_history;
  cs_srow_t [S_LOOP_LAST:S_VIEW_LO] rate_junk;

  cs_pacer u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .params_i         (params),
      .in_valid_i       (in_valid),
      .in_op_i          (in_op),
      .send_view_i      (send_view),
      .flow_view_i      (flow_view),
      .pacer_send_view_o(pacer_send_view),
      .pacer_flow_view_o(pacer_flow_view),
      .wb_send_valid_o  (wb_send_valid),
      .wb_send_ctx_o    (wb_send_ctx),
      .wb_send_row_o    (wb_send_row),
      .wb_flow_valid_o  (wb_flow_valid),
      .wb_flow_idx_o    (wb_flow_idx),
      .wb_flow_row_o    (wb_flow_row),
      .send_rsp_valid_o (rsp_valid),
      .send_rsp_o       (rsp),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  always_comb begin
    for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) send_view[p] = rate_junk[p];
    for (int p = S_VINC; p <= S_WB_SEND; p++) send_view[p] = pacer_send_view[p];
    for (int j = 1; j <= S_FWD_SEND; j++) send_view[S_WB_SEND+j] = send_history[j];
    for (int p = F_VIEW_LO; p <= S_WB_FLOW; p++) flow_view[p] = pacer_flow_view[p];
    for (int j = 1; j <= S_FWD_FLOW; j++) flow_view[S_WB_FLOW+j] = flow_history[j];
  end

  function automatic logic [SROW_W-1:0] junk_srow();
    logic [SROW_W-1:0] value;
    for (int w = 0; w < SROW_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic cs_s_op_t junk_op();
    logic [$bits(cs_s_op_t)-1:0] value;
    for (int b = 0; b < $bits(cs_s_op_t); b++) value[b] = 1'($urandom);
    return value;
  endfunction

  function automatic logic [FROW_W-1:0] junk_frow();
    logic [FROW_W-1:0] value;
    for (int w = 0; w < FROW_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // Retired rows; a cycle without a write-back leaves junk
  always_ff @(posedge clk) begin
    send_history <= {send_history[S_FWD_SEND-1:1], wb_send_valid ? wb_send_row : junk_srow()};
    flow_history <= {flow_history[S_FWD_FLOW-1:1], wb_flow_valid ? wb_flow_row : junk_frow()};
    for (int p = S_VIEW_LO; p <= S_LOOP_LAST; p++) rate_junk[p] <= junk_srow();
  end

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Plan: operations at stage 10, with the answers the serial model expects
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned cycle;
    cs_s_op_t op;
  } slot_t;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    cs_srow_t row;
  } send_wb_t;

  typedef struct {
    logic [FLOW_W-1:0] flow;
    cs_frow_t row;
  } flow_wb_t;

  typedef struct {
    cs_send_rsp_t rsp;
    bit paced;
    bit exact_valid;
    real exact_ns;
    logic [T_W-1:0] t_ns;
  } rsp_t;

  typedef struct {
    int unsigned cycle;
    logic [VT_EXT_W-1:0] vt;
  } vt_entry_t;

  typedef struct {
    int unsigned cycle;
    cs_frow_t row;
  } frow_entry_t;

  slot_t plan[$];
  send_wb_t expect_wb_send[int unsigned];
  flow_wb_t expect_wb_flow[int unsigned];
  rsp_t expect_rsp[int unsigned];
  cs_s_done_t expect_done[int unsigned];
  cs_err_t expect_err[int unsigned];

  // Serial state. srow_now holds what the rate unit hands on, with the
  // model's own V. The histories give the rows as the RAM held them.
  cs_srow_t srow_now[int unsigned];
  cs_frow_t frow_now[int unsigned];
  vt_entry_t vt_history[int unsigned][$];
  frow_entry_t frow_history[int unsigned][$];
  int unsigned next_cycle;
  int unsigned last_cycle;

  int unsigned errors;
  int unsigned checked_rsp;
  int unsigned checked_waits;
  int unsigned saturated_waits;
  int unsigned clamped_sends;
  int unsigned idle_credits;
  int unsigned retired_tags;
  real worst_wait;

  function automatic bit flow_user(cs_sop_e op);
    return op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN};
  endfunction

  function automatic cs_srow_t row_of(int unsigned ctx);
    if (!srow_now.exists(ctx)) begin
      srow_now[ctx] = '0;
    end
    return srow_now[ctx];
  endfunction

  function automatic cs_frow_t frow_of(int unsigned flow);
    if (!frow_now.exists(flow)) frow_now[flow] = '0;
    return frow_now[flow];
  endfunction

  // Set a row as the RAM holds it. Nothing of it may be in flight, so it
  // counts as written long ago.
  function automatic void poke_send(int unsigned ctx, cs_srow_t row);
    srow_now[ctx] = row;
    vt_history[ctx].push_back('{cycle: 0, vt: {row.sig.vt_high, row.vt}});
  endfunction

  function automatic void poke_flow(int unsigned flow, cs_frow_t row);
    frow_now[flow] = row;
    frow_history[flow].push_back('{cycle: 0, row: row});
  endfunction

  function automatic logic [VT_EXT_W-1:0] merged_vt(int unsigned ctx, int unsigned cycle);
    for (int i = vt_history[ctx].size() - 1; i >= 0; i--) begin
      if (vt_history[ctx][i].cycle == 0 || vt_history[ctx][i].cycle + SEND_MERGE_AGE <= cycle) begin
        return vt_history[ctx][i].vt;
      end
    end
    return '0;
  endfunction

  function automatic cs_frow_t merged_frow(int unsigned flow, int unsigned cycle);
    for (int i = frow_history[flow].size() - 1; i >= 0; i--) begin
      if (frow_history[flow][i].cycle == 0 || frow_history[flow][i].cycle + FLOW_MERGE_AGE <= cycle) begin
        return frow_history[flow][i].row;
      end
    end
    return '0;
  endfunction

  function automatic cs_scfg_t open_config(cs_mode_e mode, logic [EPOCH_W-1:0] epoch);
    cs_scfg_t config_word;
    config_word = '0;
    config_word.open = 1'b1;
    config_word.mode = mode;
    config_word.port = 3'd2;
    config_word.epoch = epoch;
    config_word.seeded = 1'b1;
    return config_word;
  endfunction

  // An open, seeded aggregate at rate r with V = vt
  function automatic void make_context(int unsigned ctx, cs_mode_e mode, logic [RATE_W-1:0] r,
                                       logic [VT_W-1:0] vt, logic [T_W-1:0] t_send);
    cs_srow_t row;
    row = '0;
    row.cfg = open_config(mode, EPOCH_W'(ctx + 1));
    row.cfg_copy = row.cfg;
    row.r = r;
    row.r_min = RATE_W'(64'd8192 << 16);
    row.r_bkt = r;
    row.vt = vt;
    row.t_send = t_send;
    row.t_ctrl = t_send;
    row.t_fb = t_send;
    row.t_loc = t_send;
    row.t_cap = t_send;
    row.sig.ss_done = 1'b1;
    poke_send(ctx, row);
  endfunction

  function automatic cs_frow_t bound_row(int unsigned ctx, logic [EPOCH_W-1:0] epoch,
                                         logic [VT_EXT_W-1:0] finish,
                                         logic [T_W-1:0] last_deadline);
    cs_frow_t row;
    row = '0;
    row.binding.bound = 1'b1;
    row.binding.ctx = CTX_W'(ctx);
    row.binding.epoch = epoch;
    {row.binding.finish_high, row.finish} = finish;
    row.last_deadline = last_deadline;
    return row;
  endfunction

  function automatic logic [RATE_W-1:0] rate_of(longint unsigned bytes_per_s);
    return RATE_W'(bytes_per_s) << RATE_FRAC_W;
  endfunction

  // ---------------------------------------------------------------------------
  // One operation through the rate unit's outputs and the serial model
  // ---------------------------------------------------------------------------

  typedef struct packed {
    cs_sop_e op;
    int unsigned ctx;
    int unsigned flow;
    int unsigned bytes;
    logic [T_W-1:0] t;
    int unsigned gap;
    logic [RATE_W-1:0] new_rate;  // 0 keeps the rate
    cs_mode_e mode;
    logic [RATE_W-1:0] open_rate;
    logic [STAMP_W-1:0] open_stamp;  // 0 takes the next stamp after the aggregate's own
    cs_status_e skip_status;
    logic send_dbe;
    logic flow_dbe;
    logic [FROW_WORDS-1:0] repair_words;  // flow row words repaired at merge
  } request_t;

  function automatic request_t request(cs_sop_e op, int unsigned ctx, int unsigned flow,
                                       logic [T_W-1:0] t, int unsigned bytes = 1500,
                                       int unsigned gap = 0);
    request_t value;
    value = '0;
    value.op = op;
    value.ctx = ctx;
    value.flow = flow;
    value.t = t;
    value.bytes = bytes;
    value.gap = gap;
    value.mode = MODE_MBECN;
    value.skip_status = ST_REGRESS;
    return value;
  endfunction

  // The flow row as cs_ctxmem repairs it after uncorrectable words
  function automatic cs_frow_t repaired(cs_frow_t row, logic [FROW_WORDS-1:0] words);
    if (words[0]) row.binding = '0;
    if (words[0] || words[1]) row.binding.lost = 1'b1;
    if (words[1]) row.finish = '0;
    if (words[2]) row.last_deadline = '0;
    return row;
  endfunction

  // The issue hold: a same-context operation in the last I_S cycles with a
  // timestamp a control interval older delays this one
  function automatic int unsigned place(request_t req);
    int unsigned cycle;
    bit held;
    cycle = next_cycle + req.gap;
    if (req.op == SOP_SKIP) return cycle;
    do begin
      held = 0;
      for (int i = plan.size() - 1; i >= 0 && plan[i].cycle + I_S >= cycle; i--) begin
        if (plan[i].op.issue.op != SOP_SKIP && plan[i].op.issue.ctx == CTX_W'(req.ctx)
            && {1'b0, plan[i].op.issue.t_ns} + (T_W + 1)'(params.ctrl_interval) <= {1'b0, req.t}) begin
          held = 1;
        end
      end
      if (held) cycle++;
    end while (held);
    return cycle;
  endfunction

  function automatic void add(request_t req);
    int unsigned cycle;
    cs_s_op_t op;
    cs_srow_t row;
    cs_frow_t frow;
    cs_frow_t frow_after;
    logic [VT_EXT_W-1:0] vt;
    logic [VT_EXT_W-1:0] finish;
    logic [VT_W-1:0] increment;
    logic [VT_W-1:0] burst;
    logic [VT_W-1:0] offset;
    logic [VT_EXT_W-1:0] tag;
    logic [VT_EXT_W-1:0] start;
    logic [VT_W-1:0] lead;
    cs_epoch_t epoch;
    logic [T_W-1:0] wait_value;
    logic [T_W-1:0] deadline;
    bit saturated;
    bit tag_valid;
    bit bound_here;
    bit claim;
    bit seeding;
    rsp_t answer;
    cs_s_done_t result;
    cs_err_t record;

    cycle = place(req);
    row = row_of(req.ctx);

    // What the rate unit hands on
    op = '0;
    op.issue.op = req.op;
    op.issue.skip_status = req.skip_status;
    op.issue.ctx = CTX_W'(req.ctx);
    op.issue.flow = FLOW_W'(req.flow);
    op.issue.bytes = BYTES_W'(req.bytes);
    op.issue.t_ns = req.t;
    op.issue.mode = req.mode;
    op.issue.rate = RATE_INT_W'(req.open_rate >> RATE_FRAC_W);
    op.mem.send_dbe = req.send_dbe;
    op.mem.flow_dbe = req.flow_dbe;
    // An error that was not superseded comes with its repair.
    op.mem.send_poison = req.send_dbe;
    op.mem.flow_lost = req.flow_dbe;
    op.status = ST_OK;
    op.cause = ERR_NONE;
    op.r_in = row.r;
    seeding = 0;

    case (req.op)
      SOP_OPEN: begin
        row = '0;
        epoch = '0;
        epoch.stamp = (req.open_stamp != '0) ? req.open_stamp
            : srow_now.exists(req.ctx) ? srow_now[req.ctx].cfg.epoch.stamp + 1'b1 : STAMP_W'(1);
        row.cfg = open_config(req.mode, epoch);
        row.cfg.seeded = 1'b0;
        row.cfg_copy = row.cfg;
        row.r = req.open_rate;
        row.r_bkt = req.open_rate;
        op.r_in = req.open_rate;
      end
      SOP_CLOSE: begin
        row.cfg.open = 1'b0;
        row.cfg_copy = row.cfg;
      end
      SOP_SKIP: begin
        op.status = req.skip_status;
      end
      SOP_SEND, SOP_FB: begin
        if (!row.cfg.open) begin
          op.status = (req.op == SOP_SEND) ? ST_CLOSED : ST_OK;
          op.cause  = ERR_CLOSED;
        end else begin
          if (!row.cfg.seeded) begin
            seeding = 1;
            row.cfg.seeded = 1'b1;
            row.cfg_copy = row.cfg;
            row.t_send = req.t;
            row.t_ctrl = req.t;
            row.t_fb = req.t;
            row.t_loc = req.t;
            row.t_cap = req.t;
            op.seeded_now = 1'b1;
          end
          if (req.op == SOP_SEND) begin
            op.first_hop_mark = ECN_W'($urandom);
            if (row.cfg.mode inside {MODE_MBECN, MODE_FIXED}) begin
              op.advance = 1'b1;
              op.dt_send = seeding ? '0 : cs_elapsed(req.t, row.t_send);
              row.t_send = req.t;
            end
          end else begin
            row.sig.tx_ece = ECE_W'($urandom_range(8160, 0));
            row.t_fb = req.t;
          end
          if (req.new_rate != '0 && row.cfg.mode == MODE_MBECN && !seeding) begin
            op.stepped = 1'b1;
            row.t_ctrl = req.t;
            row.r = req.new_rate;
          end
        end
      end
      default: ;
    endcase
    if (req.send_dbe || req.flow_dbe) op.cause = ERR_DBE;
    op.rate_ns = RATE_NS_W'(rate_ns(op.r_in));
    op.dt_clipped = (op.dt_send[T_W-1:SEND_DT_W] != '0) ? '1 : op.dt_send[SEND_DT_W-1:0];
    op.rate_ns_copy = {RATE_NS_COPIES{op.rate_ns}};
    op.dt_clipped_copy = op.dt_clipped;

    op.srow = row;
    {op.srow.sig.vt_high, op.srow.vt} = merged_vt(req.ctx, cycle);
    op.frow = flow_user(req.op) ? merged_frow(req.flow, cycle) : cs_frow_t'(junk_frow());
    if (req.repair_words != '0) begin
      op.frow = repaired(op.frow, req.repair_words);
      frow_now[req.flow] = repaired(frow_of(req.flow), req.repair_words);
    end
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      for (int i = plan.size() - 1; i >= 0 && plan[i].cycle + k >= cycle; i--) begin
        if (plan[i].cycle + k == cycle && req.op != SOP_SKIP && plan[i].op.issue.op != SOP_SKIP
            && plan[i].op.issue.ctx == op.issue.ctx) begin
          op.match_send[k] = 1'b1;
        end
      end
    end
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      for (int i = plan.size() - 1; i >= 0 && plan[i].cycle + k >= cycle; i--) begin
        if (plan[i].cycle + k == cycle && flow_user(
                req.op
            ) && flow_user(
                plan[i].op.issue.op
            ) && plan[i].op.issue.flow == op.issue.flow) begin
          op.match_flow[k] = 1'b1;
        end
      end
    end
    plan.push_back('{cycle: cycle, op: op});
    next_cycle = cycle + 1;
    last_cycle = cycle;

    // Serial model: V
    vt = srow_now.exists(req.ctx) ? {srow_now[req.ctx].sig.vt_high, srow_now[req.ctx].vt} : '0;
    frow = flow_user(req.op) ? frow_of(req.flow) : '0;
    finish = {frow.binding.finish_high, frow.finish};
    if (req.op == SOP_OPEN) begin
      vt = '0;
    end else if (op.advance) begin
      increment = service(op.r_in, op.dt_send);
      if (op.dt_send > T_W'(params.idle_cap)) begin
        idle_credits++;
        burst = service(op.r_in, T_W'(params.idle_cap));
        if (burst < VT_W'(req.bytes) << 8) burst = VT_W'(req.bytes) << 8;
        tag_valid = frow.binding.bound && !frow.binding.lost
            && frow.binding.ctx == op.issue.ctx && frow.binding.epoch == row.cfg.epoch;
        offset = (tag_valid && is_ahead(finish, vt)) ? VT_W'(finish - vt) + burst : burst;
        vt = vt + VT_EXT_W'((offset < increment) ? offset : increment);
      end else begin
        vt = vt + VT_EXT_W'(increment);
      end
    end
    if (req.op != SOP_SKIP) begin
      {row.sig.vt_high, row.vt} = vt;
      srow_now[req.ctx] = row;
      vt_history[req.ctx].push_back('{cycle: cycle, vt: vt});
      expect_wb_send[cycle+WB_SEND_DELAY] = '{ctx: op.issue.ctx, row: row};
    end

    // Serial model: binding, F, wait and deadline
    frow_after = frow;
    answer.rsp = '0;
    answer.paced = 0;
    answer.exact_valid = 0;
    answer.exact_ns = 0.0;
    answer.rsp.status = op.status;
    answer.rsp.ctx = op.issue.ctx;
    answer.rsp.flow = op.issue.flow;
    answer.rsp.first_hop_mark = op.first_hop_mark;
    answer.rsp.deadline_ns = req.t;
    answer.t_ns = req.t;
    result = '0;
    record = '0;
    record.cause = op.cause;

    if (req.op == SOP_SEND && op.status == ST_OK) begin
      bound_here = frow.binding.bound && frow.binding.ctx == op.issue.ctx;
      claim = !frow.binding.bound && frow.binding.lost;
      if (!bound_here && !claim) begin
        answer.rsp.status = ST_UNBOUND;
        if (record.cause == ERR_NONE) record.cause = ERR_UNBOUND;
      end else if (op.advance) begin
        tag_valid = bound_here && !frow.binding.lost && frow.binding.epoch == row.cfg.epoch;
        tag = tag_valid ? finish : vt;
        start = is_ahead(tag, vt) ? tag : vt;
        lead = VT_W'(start - vt);
        frow_after.binding = '0;
        frow_after.binding.bound = 1'b1;
        frow_after.binding.ctx = op.issue.ctx;
        frow_after.binding.epoch = row.cfg.epoch;
        {frow_after.binding.finish_high, frow_after.finish} = start + (VT_EXT_W'(req.bytes) << 8);
        wait_ns(lead, row.r, wait_value, saturated);
        deadline = saturated ? TIME_MAX : add_saturating(req.t, wait_value);
        answer.paced = 1;
        if (frow.last_deadline > deadline) begin
          deadline = frow.last_deadline;
          clamped_sends++;
        end else if (!saturated && deadline != TIME_MAX) begin
          answer.exact_valid = 1;
          answer.exact_ns = real'(lead) / 256.0 / (real'(row.r) / 65536.0) * 1.0e9;
        end
        if (saturated || deadline == TIME_MAX) saturated_waits++;
        frow_after.last_deadline = deadline;
        answer.rsp.deadline_ns   = deadline;
      end
    end

    if (req.op == SOP_JOIN) begin
      if (row.cfg.open) begin
        frow_after.binding = '0;
        frow_after.binding.bound = 1'b1;
        frow_after.binding.ctx = op.issue.ctx;
        frow_after.binding.epoch = row.cfg.epoch;
        {frow_after.binding.finish_high, frow_after.finish} = vt;
      end else begin
        result.status = CST_NOT_OPEN;
      end
    end
    // The flow row an open visits: an old stamp retires a live tag
    if (req.op == SOP_OPEN && frow.binding.bound && !frow.binding.lost
        && cs_stamp_old(row.cfg.epoch.stamp, frow.binding.epoch.stamp, CS_CFG_DEFAULT.stamp_w)) begin
      frow_after.binding.lost = 1'b1;
      retired_tags++;
    end
    if (req.op == SOP_READ) begin
      result.r = row.r;
      result.tx_ece = row.sig.tx_ece;
      if (!row.cfg.open) result.regime = REGIME_CLOSED;
      else if (row.cfg.mode != MODE_MBECN) result.regime = REGIME_UNPACED;
      else if (row.sig.ss_done) result.regime = REGIME_AVOIDANCE;
      else result.regime = REGIME_SLOW_START;
      result.age_fb   = cs_elapsed(req.t, row.t_fb);
      result.age_loc  = cs_elapsed(req.t, row.t_loc);
      result.age_cap  = cs_elapsed(req.t, row.t_cap);
      result.age_ctrl = cs_elapsed(req.t, row.t_ctrl);
    end

    if (flow_user(req.op)) begin
      frow_now[req.flow] = frow_after;
      frow_history[req.flow].push_back('{cycle: cycle, row: frow_after});
      expect_wb_flow[cycle+ANSWER_DELAY] = '{flow : op.issue.flow, row: frow_after};
    end
    if (req.op inside {SOP_SEND, SOP_SKIP}) expect_rsp[cycle+ANSWER_DELAY] = answer;
    if (req.op inside {SOP_OPEN, SOP_CLOSE, SOP_JOIN, SOP_READ}) begin
      expect_done[cycle+ANSWER_DELAY] = result;
    end
    if (record.cause != ERR_NONE) begin
      record.t_ns  = req.t;
      record.index = FLOW_W'(req.ctx);
      if (record.cause == ERR_DBE) begin
        record.source = SRC_SLANE;
        if (req.flow_dbe && !req.send_dbe) record.index = FLOW_W'(req.flow);
      end else if (req.op == SOP_SEND) begin
        record.source = SRC_SEND;
        if (record.cause == ERR_UNBOUND) record.index = FLOW_W'(req.flow);
      end else if (req.op == SOP_FB) begin
        record.source = SRC_FB;
      end else begin
        record.source = SRC_SLANE;
      end
      expect_err[cycle+ANSWER_DELAY] = record;
    end
  endfunction

  // Shorthands
  function automatic void send(int unsigned ctx, int unsigned flow, logic [T_W-1:0] t,
                               int unsigned bytes = 1500, int unsigned gap = 0,
                               logic [RATE_W-1:0] new_rate = '0);
    request_t req;
    req = request(SOP_SEND, ctx, flow, t, bytes, gap);
    req.new_rate = new_rate;
    add(req);
  endfunction

  function automatic void command(cs_sop_e op, int unsigned ctx, int unsigned flow,
                                  logic [T_W-1:0] t, int unsigned gap = 0);
    add(request(op, ctx, flow, t, 0, gap));
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Several flows of one aggregate, spaced and back to back
  task automatic scenario_pacing();
    logic [T_W-1:0] t;
    t = 64'd5_000_000_000;
    make_context(1, MODE_MBECN, rate_of(64'd1 << 20), 64'd123456, t);
    for (int f = 1; f <= 3; f++) poke_flow(f, bound_row(1, EPOCH_W'(2), 64'd123456, 0));
    for (int n = 0; n < 40; n++) begin
      t += (n % 4 == 0) ? 64'd1000 : 64'd2;
      send(1, 1 + n % 3, t, 64 + 97 * n, (n % 5 == 0) ? 3 : 0);
    end
    // Same flow every cycle
    for (int n = 0; n < 20; n++) begin
      t += 64'd3;
      send(1, 2, t, 1500);
    end
  endtask

  // Idle credit (design review finding 2): back-to-back sends after a gap
  task automatic scenario_idle_credit();
    logic [T_W-1:0] t;
    t = 64'd9_000_000_000;
    make_context(2, MODE_MBECN, rate_of(64'd1 << 20), 64'd1000, t);
    for (int f = 10; f <= 13; f++) poke_flow(f, bound_row(2, EPOCH_W'(3), 64'd1000, 0));

    // Flow 10 builds a lead, then 60 ms of silence
    for (int n = 0; n < 8; n++) begin
      t += 64'd10;
      send(2, 10, t, 9000);
    end
    t += 60 * MS;
    send(2, 10, t, 1500, 2);
    t += 64'd3;
    send(2, 10, t, 1500);
    t += 60 * MS;
    send(2, 10, t, 1500, 2);
    t += 64'd3;
    send(2, 11, t, 1500);

    // A flow behind V gets at most one burst
    t += 70 * MS;
    send(2, 12, t, 1500, 2);
    send(2, 12, t + 1, 1500);

    // Floor rate: 1500 bytes take 183 ms, so the true service wins
    make_context(3, MODE_FIXED, rate_of(64'd8192), 64'd0, t);
    poke_flow(14, bound_row(3, EPOCH_W'(4), 64'd0, 0));
    poke_flow(15, bound_row(3, EPOCH_W'(4), 64'd0, 0));
    for (int n = 0; n < 4; n++) send(3, 14, t + 64'(n), 1500);
    for (int n = 1; n <= 4; n++) begin
      t += 64'(n) * 60 * MS;
      send(3, 14, t, 1500, 2);
      send(3, 15, t + 2, 1500);
    end

    // A join of the same flow, and a send of another aggregate on the same
    // flow, right ahead of an idle-credit send
    make_context(4, MODE_MBECN, rate_of(64'd1 << 16), 64'd0, t);
    make_context(5, MODE_MBECN, rate_of(64'd1 << 16), 64'd0, t);
    poke_flow(16, bound_row(4, EPOCH_W'(5), 64'd0, 0));
    for (int n = 0; n < 4; n++) send(4, 16, t + 64'(n), 9000);
    t += 80 * MS;
    command(SOP_JOIN, 4, 16, t, 20);
    send(4, 16, t + 1, 1500);
    for (int n = 0; n < 4; n++) send(4, 16, t + 2 + 64'(n), 9000);
    t += 80 * MS;
    send(5, 16, t, 1500, 20);
    send(4, 16, t + 1, 1500);
    t += 80 * MS;
    command(SOP_JOIN, 5, 16, t, 20);
    send(4, 16, t + 1, 1500);
  endtask

  // Deadline clamp after a rate rise and across FLOW_JOIN (finding 5)
  task automatic scenario_clamp();
    logic [T_W-1:0] t;
    t = 64'd20_000_000_000;
    make_context(6, MODE_MBECN, rate_of(64'd8192), 64'd0, t);
    make_context(7, MODE_MBECN, rate_of(64'd1 << 30), 64'd500, t);
    poke_flow(20, bound_row(6, EPOCH_W'(7), 64'd0, 0));
    send(6, 20, t, 9000, 20);
    send(6, 20, t + 1, 9000);
    t += 64'd2000;
    send(6, 20, t, 1500, 20, rate_of(64'd1 << 30));
    send(6, 20, t + 5, 1500);
    t += 64'd1000;
    command(SOP_JOIN, 6, 20, t, 20);
    send(6, 20, t + 1, 1500);
    command(SOP_JOIN, 7, 20, t + 2);
    send(7, 20, t + 3, 1500);
    send(7, 20, t + 4, 1500, 20);
    command(SOP_JOIN, 6, 20, t + 5);
    send(6, 20, t + 6, 1500);
  endtask

  // Binding errors, epoch mismatch, lost bindings, modes and commands
  task automatic scenario_binding();
    logic [T_W-1:0] t;
    request_t req;
    cs_frow_t lost_row;
    t = 64'd30_000_000_000;
    make_context(8, MODE_MBECN, rate_of(64'd1 << 24), 64'd777, t);
    make_context(9, MODE_NOP, rate_of(64'd1 << 24), 64'd999, t);
    make_context(10, MODE_FIXED, rate_of(64'd3 << 22), 64'd5000, t);
    poke_flow(30, bound_row(9, EPOCH_W'(10), 64'd99999, 0));  // bound elsewhere
    poke_flow(31, '0);  // never bound
    poke_flow(0, '0);  // visited by the open below
    poke_flow(32, bound_row(8, EPOCH_W'(3), 64'd900000, 0));  // stale epoch
    lost_row = '0;
    lost_row.binding.lost = 1'b1;  // binding lost
    poke_flow(33, lost_row);
    lost_row = bound_row(8, EPOCH_W'(9), 64'd900000, 0);
    lost_row.binding.lost = 1'b1;  // finish lost, binding kept
    poke_flow(34, lost_row);
    poke_flow(35, bound_row(9, EPOCH_W'(10), 64'd5, 0));
    poke_flow(36, bound_row(10, EPOCH_W'(11), 64'd5000, 0));

    for (int n = 0; n < 2; n++) begin
      send(8, 30, t + 10 * n, 1500, 20);
      send(8, 31, t + 10 * n + 1);
      send(8, 32, t + 10 * n + 2);
      send(8, 33, t + 10 * n + 3);
      send(8, 34, t + 10 * n + 4);
      send(9, 35, t + 10 * n + 5);
      send(9, 30, t + 10 * n + 6);
      send(10, 36, t + 10 * n + 7, 4000);
      send(10, 36, t + 10 * n + 8, 4000);
    end

    // Commands
    t += 64'd100000;
    command(SOP_READ, 8, 0, t, 20);
    command(SOP_READ, 9, 0, t);
    command(SOP_READ, 10, 0, t);
    command(SOP_CLOSE, 10, 0, t);
    command(SOP_READ, 10, 0, t);
    command(SOP_JOIN, 10, 36, t);
    send(10, 36, t + 1);
    add(request(SOP_FB, 10, 0, t + 2, 0));
    req = request(SOP_OPEN, 10, 0, t + 3, 0);
    req.mode = MODE_MBECN;
    req.open_rate = rate_of(64'd1 << 18);
    add(req);
    command(SOP_READ, 10, 0, t + 4);
    send(10, 36, t + 5);
    command(SOP_JOIN, 10, 36, t + 6);
    send(10, 36, t + 7);
    send(10, 36, t + 8);
    add(request(SOP_FB, 10, 0, t + 9, 0));
    command(SOP_SCRUB, 10, 36, t + 10);
    send(10, 36, t + 11);

    // Failed sends and memory errors
    req = request(SOP_SKIP, 8, 31, t + 12);
    add(req);
    req.skip_status = ST_RANGE;
    add(req);
    req = request(SOP_SEND, 8, 30, t + 13);
    req.flow_dbe = 1'b1;
    add(req);
    req = request(SOP_SEND, 8, 32, t + 14);
    req.send_dbe = 1'b1;
    add(req);
    req = request(SOP_SCRUB, 8, 32, t + 15);
    req.flow_dbe = 1'b1;
    add(req);
  endtask

  // Stale finish tags: a visit by an open retires a tag whose stamp is half the
  // counter range old, also one position ahead of an idle-credit send, and a
  // tag far behind V reads as behind across the 2^64 wrap of V
  task automatic scenario_stale_tags();
    logic [T_W-1:0] t;
    request_t req;
    cs_srow_t row;
    logic [VT_EXT_W-1:0] vt;
    t = 64'd35_000_000_000;
    make_context(11, MODE_MBECN, rate_of(64'd1 << 20), 64'd0, t);
    make_context(12, MODE_MBECN, rate_of(64'd1 << 20), 64'd0, t);
    make_context(13, MODE_MBECN, rate_of(64'd1 << 20), 64'd0, t);
    poke_flow(40, bound_row(11, EPOCH_W'(12), 64'd900000, 0));
    poke_flow(41, bound_row(11, EPOCH_W'(12), 64'd900000, 0));
    poke_flow(42, bound_row(11, EPOCH_W'(12), 64'd0, 0));
    send(11, 42, t, 1500, 20);
    req = request(SOP_OPEN, 12, 41, t, 0, 20);
    req.open_rate = rate_of(64'd1 << 20);
    req.open_stamp = STAMP_W'((1 << 23) - 1);
    add(req);
    req = request(SOP_OPEN, 13, 40, t, 0);
    req.open_rate = rate_of(64'd1 << 20);
    req.open_stamp = STAMP_W'(1 << 23);
    add(req);
    t += 60 * MS;
    send(11, 40, t, 1500);
    send(11, 41, t + 1, 1500, 20);
    send(11, 40, t + 2, 1500, 20);

    // V past its 2^64 wrap, and tags from before it
    make_context(14, MODE_FIXED, rate_of(64'd1 << 37), -64'd5000, t);
    poke_flow(45, bound_row(14, EPOCH_W'(15), -64'd5000, 0));
    poke_flow(46, bound_row(14, EPOCH_W'(15), -64'd5000, 0));
    for (int n = 1; n <= 4; n++) send(14, 46, t + 64'(n) * MS, 1500, 20);
    send(14, 45, t + 5 * MS, 1500, 20);
    make_context(16, MODE_MBECN, rate_of(64'd1 << 20), 64'd1000, t);
    row = srow_now[16];
    row.sig.vt_high = VT_HIGH_W'(3);
    poke_send(16, row);
    vt = {row.sig.vt_high, row.vt};
    poke_flow(48, bound_row(16, EPOCH_W'(17), vt - (VT_EXT_W'(1) << 63) - 5, 0));
    poke_flow(49, bound_row(16, EPOCH_W'(17), vt - (VT_EXT_W'(1) << 64) + 100, 0));
    poke_flow(50, bound_row(16, EPOCH_W'(17), vt + 100, 0));
    send(16, 48, t + 6 * MS, 1500, 20);
    send(16, 49, t + 6 * MS + 1, 1500);
    send(16, 50, t + 6 * MS + 2, 1500);

    // The send's own V step crosses 2^64, with F ahead after it and behind it
    make_context(17, MODE_MBECN, rate_of(64'd1 << 20), -64'd1000, t);
    make_context(18, MODE_MBECN, rate_of(64'd1 << 20), -64'd1000, t);
    poke_flow(51, bound_row(17, EPOCH_W'(18), (VT_EXT_W'(1) << 64) + 1000000000, 0));
    poke_flow(52, bound_row(18, EPOCH_W'(19), (VT_EXT_W'(1) << 64) + 100, 0));
    send(17, 51, t + 10000, 1500, 20);
    send(18, 52, t + 10000, 1500);
    send(17, 51, t + 10001, 1500);
  endtask

  // Wait accuracy over r' from 2^13 to 2^37 B/s and leads from 1 byte up
  function automatic logic [RATE_W-1:0] sweep_rate(int unsigned index);
    real exponent;
    exponent = 13.0 + 24.0 * real'(index) / real'(SWEEP_RATES - 1);
    return RATE_W'(longint'(2.0 ** (exponent + 16.0))) | RATE_W'($urandom_range(255, 0));
  endfunction

  function automatic logic [VT_W-1:0] sweep_lead(int unsigned index);
    real exponent;
    logic [VT_W-1:0] lead;
    exponent = 8.0 + 54.9 * real'(index) / real'(SWEEP_LEADS - 1);
    lead = VT_W'(longint'(2.0 ** exponent));
    return lead + VT_W'($urandom_range(255, 0));
  endfunction

  task automatic wait_point(int unsigned n, logic [RATE_W-1:0] r, logic [VT_W-1:0] lead,
                            logic [T_W-1:0] t);
    int unsigned ctx;
    int unsigned flow;
    logic [VT_EXT_W-1:0] vt;
    ctx  = 100 + n % 16;
    flow = 1000 + n % 64;
    vt   = {srow_now[ctx].sig.vt_high, srow_now[ctx].vt};
    poke_flow(flow, bound_row(ctx, srow_now[ctx].cfg.epoch, vt + lead, 0));
    send(ctx, flow, t, 1500, 0, r);
  endtask

  task automatic scenario_wait_sweep();
    logic [T_W-1:0] t;
    int unsigned n;
    t = 64'd1_000_000;
    for (int c = 0; c < 16; c++) begin
      make_context(100 + c, MODE_MBECN, rate_of(64'd1 << 20), (c % 2 == 0) ? 64'd42 : -64'd300000,
                   t);
    end
    n = 0;
    for (int i = 0; i < SWEEP_RATES; i++) begin
      for (int j = 0; j < SWEEP_LEADS; j++) begin
        wait_point(n, sweep_rate(i), sweep_lead(j), t);
        n++;
      end
    end
    for (int i = 0; i < RANDOM_WAITS; i++) begin
      wait_point(n, RATE_W'({$urandom, $urandom}) >> $urandom_range(53, 0),
                 VT_W'({$urandom, $urandom}) >> $urandom_range(63, 1), t);
      n++;
    end
    // Saturation at the end of time
    wait_point(n, rate_of(64'd8192), VT_W'(1) << 62, -64'd5);
    wait_point(n + 1, rate_of(64'd1 << 37), VT_W'(1) << 8, -64'd1);
  endtask

  // Random mix on a few aggregates and flows, forwarding at every distance
  // A join at position 13 ahead of an idle-credit send. To a closed aggregate
  // it changes nothing and the flow keeps its lead, to an open one F reads as V.
  task automatic scenario_join_position13();
    logic [T_W-1:0] t;
    logic [VT_W-1:0] vt;
    t = 64'd30_000_000_000;
    vt = 64'd1 << 30;
    make_context(60, MODE_FIXED, rate_of(64'd1_000_000), vt, t);
    make_context(62, MODE_FIXED, rate_of(64'd1_000_000), 64'd0, t);
    poke_send(61, '0);
    poke_flow(600, bound_row(60, EPOCH_W'(61), VT_EXT_W'(vt + (64'd20_000 << 8)), 0));
    poke_flow(601, bound_row(60, EPOCH_W'(61), VT_EXT_W'(vt + (64'd220_000 << 8)), 0));
    t += 100 * MS;
    command(SOP_JOIN, 61, 600, t, 20);
    send(60, 600, t + 1, 1500);
    t += 100 * MS;
    command(SOP_JOIN, 62, 601, t, 20);
    send(60, 601, t + 1, 1500);
  endtask

  // An operation at position 13 repairs a flow row at its merge, and an
  // idle-credit send right behind it gets the bad row as read. Word 1 has
  // bits 45 and 46 flipped, so F reads 2^37 B ahead unless the repair counts.
  task automatic scenario_repair_position13();
    logic [T_W-1:0] t;
    logic [VT_W-1:0] vt;
    logic [VT_EXT_W-1:0] finish;
    cs_epoch_t epoch;
    cs_frow_t row;
    request_t req;
    t = 64'd40_000_000_000;
    vt = 64'd1 << 30;
    finish = VT_EXT_W'(vt + (64'd20_000 << 8));
    make_context(71, MODE_MBECN, rate_of(64'd1_000_000), 64'd0, t);
    poke_send(72, '0);
    make_context(73, MODE_MBECN, rate_of(64'd1_000_000), 64'd0, t);

    // Each case has an aggregate of its own, ctx 80 to 85, so that a wrong V
    // shows in its own case only
    for (int x = 80; x <= 85; x++) make_context(x, MODE_MBECN, rate_of(64'd1_000_000), vt, t);

    // Finish word: a send of another aggregate, a join to a closed one, a
    // scrub and an open whose visit does not retire the tag
    for (int kind = 0; kind < 4; kind++) begin
      epoch = EPOCH_W'(81 + kind);
      row = bound_row(80 + kind, epoch, finish, 0);
      row.finish ^= VT_W'(3) << 45;
      poke_flow(700 + kind, row);
      t += 100 * MS;
      case (kind)
        0: req = request(SOP_SEND, 71, 700 + kind, t, 1500, 20);
        1: req = request(SOP_JOIN, 72, 700 + kind, t, 0, 20);
        2: req = request(SOP_SCRUB, 73, 700 + kind, t, 0, 20);
        default: begin
          req = request(SOP_OPEN, 74, 700 + kind, t, 0, 20);
          req.open_rate = rate_of(64'd1_000_000);
        end
      endcase
      req.flow_dbe = 1'b1;
      req.repair_words = 3'b010;
      add(req);
      send(80 + kind, 700 + kind, t + 1, 1500);
    end

    // Binding word: lost and a high bit of F flipped, so the row reads as a
    // live tag 20,000 B ahead, where the repair hands the flow to the sender
    epoch = EPOCH_W'(85);
    row = bound_row(84, epoch, finish, 0);
    row.binding.lost = 1'b1;
    row.binding.finish_high ^= 1'b1;
    poke_flow(704, row);
    row.binding.lost = 1'b0;
    row.binding.finish_high ^= 1'b1;
    frow_history[704][$].row = row;
    t += 100 * MS;
    req = request(SOP_SEND, 71, 704, t, 1500, 20);
    req.flow_dbe = 1'b1;
    req.repair_words = 3'b001;
    add(req);
    send(84, 704, t + 1, 1500);

    // Last-deadline word only: the tag stays valid and the flow keeps its lead
    epoch = EPOCH_W'(86);
    row = bound_row(85, epoch, finish, 64'd1 << 40);
    poke_flow(705, row);
    row.last_deadline ^= 64'd3 << 45;
    frow_history[705][$].row = row;
    t += 100 * MS;
    req = request(SOP_SEND, 71, 705, t, 1500, 20);
    req.flow_dbe = 1'b1;
    req.repair_words = 3'b100;
    add(req);
    send(85, 705, t + 1, 1500);
  endtask

  task automatic scenario_random();
    logic [T_W-1:0] t;
    request_t req;
    int unsigned pick;
    t = 64'd40_000_000_000;
    for (int c = 0; c < 3; c++) begin
      make_context(200 + c, cs_mode_e'(c == 2 ? MODE_FIXED : MODE_MBECN), rate_of(
                   64'd1 << (14 + 6 * c)), 64'(c) << 40, t);
    end
    for (int f = 0; f < 6; f++)
      poke_flow(2000 + f, bound_row(200 + f % 3, EPOCH_W'(201 + f % 3), 0, 0));
    for (int n = 0; n < RANDOM_OPS; n++) begin
      pick = $urandom_range(99, 0);
      if (pick < 2) t += 64'($urandom_range(90, 40)) * MS;
      else if (pick < 6) t += 64'($urandom_range(3, 1)) * MS;
      else t += 64'($urandom_range(40, 0));
      req = request(
          SOP_SEND,
          200 + $urandom_range(
              2, 0
          ),
          2000 + $urandom_range(
              5, 0
          ),
          t,
          $urandom_range(
              9000, 64
          ),
          ($urandom_range(
              9, 0
          ) == 0) ? $urandom_range(
              12, 1) : 0
      );
      pick = $urandom_range(99, 0);
      if (pick < 8) req.op = SOP_FB;
      else if (pick < 11) req.op = SOP_JOIN;
      else if (pick < 13) req.op = SOP_READ;
      else if (pick < 15) req.op = SOP_SCRUB;
      else if (pick < 16) req.op = SOP_SKIP;
      else if (pick < 17) req.op = SOP_CLOSE;
      else if (pick < 19) begin
        req.op = SOP_OPEN;
        req.mode = cs_mode_e'($urandom_range(2, 0));
        req.open_rate = rate_of(64'd1 << $urandom_range(37, 13));
      end
      if ($urandom_range(4, 0) == 0) begin
        req.new_rate = RATE_W'({$urandom, $urandom}) >> $urandom_range(40, 0);
      end
      add(req);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver and checker
  // ---------------------------------------------------------------------------

  int unsigned cycle_count;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic void check_outputs();
    rsp_t want;
    real  error_ns;
    real  relative;

    if (wb_send_valid != expect_wb_send.exists(cycle_count)) begin
      fail($sformatf("wb_send_valid %b", wb_send_valid));
    end else if (wb_send_valid) begin
      if (wb_send_ctx != expect_wb_send[cycle_count].ctx) fail("wb_send ctx");
      if (wb_send_row !== expect_wb_send[cycle_count].row) begin
        fail($sformatf(
             "sender row of ctx %0d: vt %0h, expected %0h",
             wb_send_ctx,
             wb_send_row.vt,
             expect_wb_send[cycle_count].row.vt
             ));
      end
    end

    if (wb_flow_valid != expect_wb_flow.exists(cycle_count)) begin
      fail($sformatf("wb_flow_valid %b", wb_flow_valid));
    end else if (wb_flow_valid) begin
      if (wb_flow_idx != expect_wb_flow[cycle_count].flow) fail("wb_flow index");
      if (wb_flow_row !== expect_wb_flow[cycle_count].row) begin
        fail($sformatf(
             "flow row %0d: %0h, expected %0h",
             wb_flow_idx,
             wb_flow_row,
             expect_wb_flow[cycle_count].row
             ));
      end
    end

    if (rsp_valid != expect_rsp.exists(cycle_count)) begin
      fail($sformatf("send_rsp_valid %b", rsp_valid));
    end else if (rsp_valid) begin
      want = expect_rsp[cycle_count];
      checked_rsp++;
      if (rsp !== want.rsp) begin
        fail($sformatf(
             "send_rsp status %0d deadline %0d, expected status %0d deadline %0d",
             rsp.status,
             rsp.deadline_ns,
             want.rsp.status,
             want.rsp.deadline_ns
             ));
      end
      if (want.exact_valid) begin
        checked_waits++;
        error_ns = real'(rsp.deadline_ns - want.t_ns) - want.exact_ns;
        if (error_ns < 0.0) error_ns = -error_ns;
        if (error_ns > REQUIRED_BOUND * want.exact_ns + 0.5) begin
          fail($sformatf("wait off by %g ns of %g ns", error_ns, want.exact_ns));
        end
        if (error_ns > DOCUMENTED_BOUND * want.exact_ns + 0.5) begin
          fail($sformatf(
               "wait off by %g ns of %g ns, past the documented bound", error_ns, want.exact_ns));
        end
        // Past 2^24 ns the half-ns rounding is below 2^-25
        if (want.exact_ns >= 16777216.0) begin
          relative = error_ns / want.exact_ns;
          if (relative > worst_wait) worst_wait = relative;
        end
      end
    end

    if (done_valid != expect_done.exists(cycle_count)) begin
      fail($sformatf("done_valid %b", done_valid));
    end else if (done_valid && done !== expect_done[cycle_count]) begin
      fail($sformatf("done %0h, expected %0h", done, expect_done[cycle_count]));
    end

    if (err_valid != expect_err.exists(cycle_count)) begin
      fail($sformatf("err_valid %b", err_valid));
    end else if (err_valid && err !== expect_err[cycle_count]) begin
      fail($sformatf("error record %0h, expected %0h", err, expect_err[cycle_count]));
    end
  endfunction

  // Drop what the reset loses: answers due at or after it
  function automatic void forget_from(int unsigned cycle);
    foreach (expect_wb_send[c]) if (c >= cycle) expect_wb_send.delete(c);
    foreach (expect_wb_flow[c]) if (c >= cycle) expect_wb_flow.delete(c);
    foreach (expect_rsp[c]) if (c >= cycle) expect_rsp.delete(c);
    foreach (expect_done[c]) if (c >= cycle) expect_done.delete(c);
    foreach (expect_err[c]) if (c >= cycle) expect_err.delete(c);
  endfunction

  task automatic run_plan();
    int unsigned index;
    index = 0;
    while (index < plan.size() || cycle_count <= last_cycle + DRAIN_CYCLES) begin
      @(negedge clk);
      check_outputs();
      if (index < plan.size() && plan[index].cycle == cycle_count) begin
        in_valid = 1'b1;
        in_op = plan[index].op;
        index++;
      end else begin
        in_valid = 1'b0;
        in_op = junk_op();
      end
      @(posedge clk);
      cycle_count++;
    end
  endtask

  initial begin
    params = CS_PARAM_DEFAULT;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_op = '0;
    errors = 0;
    checked_rsp = 0;
    checked_waits = 0;
    saturated_waits = 0;
    clamped_sends = 0;
    idle_credits = 0;
    retired_tags = 0;
    worst_wait = 0.0;
    cycle_count = 0;
    next_cycle = 1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    scenario_pacing();
    scenario_idle_credit();
    scenario_clamp();
    scenario_binding();
    scenario_stale_tags();
    scenario_join_position13();
    scenario_repair_position13();
    scenario_wait_sweep();
    scenario_random();
    run_plan();

    // Reset with operations in flight, then one in the first cycle after it
    plan.delete();
    next_cycle = cycle_count + 1;
    scenario_random_short();
    run_plan_until(cycle_count + 12);
    #1 rst_n = 1'b0;
    in_valid = 1'b0;
    forget_from(cycle_count);
    repeat (2) begin
      @(negedge clk);
      if (wb_send_valid || wb_flow_valid || rsp_valid || done_valid || err_valid) begin
        fail("answer during reset");
      end
      @(posedge clk);
      cycle_count++;
    end
    plan.delete();
    next_cycle = cycle_count;
    make_context(300, MODE_MBECN, rate_of(64'd1 << 20), 64'd0, 64'd1000);
    poke_flow(3000, bound_row(300, EPOCH_W'(301), 64'd256000, 0));
    send(300, 3000, 64'd2000);
    #1 rst_n = 1'b1;
    run_plan();

    $display(
        "cs_pacer: %0d send_rsp checked, %0d waits against the exact quotient, %0d idle credits, %0d clamped, %0d saturated, %0d tags retired",
        checked_rsp, checked_waits, idle_credits, clamped_sends, saturated_waits, retired_tags);
    $display("cs_pacer: worst wait error 2^%0.2f relative (waits of 2^24 ns and more)", $ln
             (worst_wait) / $ln(2.0));
    if (retired_tags == 0) fail("no finish tag was retired by a visit");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // A short run for the reset test
  task automatic scenario_random_short();
    logic [T_W-1:0] t;
    t = 64'd90_000_000_000;
    make_context(250, MODE_MBECN, rate_of(64'd1 << 22), 64'd0, t);
    poke_flow(2500, bound_row(250, EPOCH_W'(251), 64'd0, 0));
    for (int n = 0; n < 40; n++) send(250, 2500, t + 64'(n), 1500);
  endtask

  task automatic run_plan_until(int unsigned stop);
    int unsigned index;
    index = 0;
    while (cycle_count < stop) begin
      @(negedge clk);
      check_outputs();
      if (index < plan.size() && plan[index].cycle == cycle_count) begin
        in_valid = 1'b1;
        in_op = plan[index].op;
        index++;
      end else begin
        in_valid = 1'b0;
      end
      @(posedge clk);
      cycle_count++;
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */
endmodule
