// Feeds the reference model in acceptance order and checks every answer
class cs_scoreboard;

  cs_cfg_t cfg;
  cs_model model;
  longint unsigned cycle;

  // An egress_rsp due, with the cycles of acceptance and issue
  typedef struct {
    cs_egr_exp_t     exp;
    longint unsigned accepted;
    longint unsigned issued;
  } egr_due_t;

  // A port mark that the send lane sees from the cycle after its observation issues
  typedef struct {
    longint unsigned   issued;
    logic [PORT_W-1:0] port;
    logic [ECN_W-1:0]  mark;
    logic [T_W-1:0]    t_ns;
  } mark_update_t;

  typedef struct {
    longint unsigned   accepted;
    longint unsigned   answered;
    logic [PORT_W-1:0] port;
  } egr_answer_t;

  // Answers still due
  cs_send_exp_t send_exp[$];
  cs_fb_exp_t fb_exp[$];
  egr_due_t egr_exp[$];
  cs_cmd_exp_t cmd_exp[$];

  // E-lane issue as the egress rule predicts it. An observation issues in
  // acceptance order, at most one per cycle, and is held one cycle when the
  // observation that issued in the cycle before has the same port.
  bit egr_any_issued;
  longint unsigned egr_last_issue;
  logic [PORT_W-1:0] egr_last_port;
  longint unsigned egr_holds;

  // Every egress_rsp seen, kept while a test asks for it
  bit keep_egr_answers;
  egr_answer_t egr_answers[$];

  // Port marks as the send lane sees them
  mark_update_t mark_due[$];
  cs_mark_vec_t mark_seen;
  logic [NUM_PORT_MAX-1:0][T_W-1:0] mark_t_seen;

  // Errors raised by the model
  int unsigned err_taken;
  longint unsigned err_count[NUM_SOURCE][16];
  cs_err_t err_log[$];

  // Sender rows for the write-back monitor
  cs_s_pending_t s_pending[$];
  cs_srow_t s_last_row[int unsigned];
  cs_s_wb_exp_t s_wb_exp[$];
  logic [T_W-1:0] flow_deadline[int unsigned];
  cs_r_pending_t r_pending[$];
  cs_r_pending_t r_cmd_pending[$];
  cs_rrow_t r_last_row[int unsigned];
  cs_r_wb_exp_t r_wb_exp[$];
  longint unsigned n_r_wb_checked;
  int unsigned next_fb_id;

  // A gate netlist has no lane observation points, so only the ports are checked
  bit pins_only;

  // A PARAM_LOAD that passed its check, waiting for the swap
  bit load_due;
  cs_param_t load_set;

  // Statistics
  longint unsigned n_send;
  longint unsigned n_send_ok;
  longint unsigned n_wait_checked;
  longint unsigned n_fb_in;
  longint unsigned n_rx;
  longint unsigned n_fb_out;
  longint unsigned n_ece_checked;
  longint unsigned n_egress;
  longint unsigned n_egr_rsp;
  longint unsigned n_egr_stamped;
  longint unsigned n_egr_waited;
  longint unsigned max_egr_latency;
  longint unsigned n_wb_checked;
  longint unsigned n_scrub;
  longint unsigned n_marked_send;
  longint unsigned max_send_latency;
  longint unsigned exact_send_latency;  // checked when not zero
  longint unsigned max_fb_latency;
  real max_wait_error;
  real max_ece_error;

  function new(cs_cfg_t cfg);
    this.cfg = cfg;
    model = new(cfg);
    reset();
  endfunction

  function void reset();
    model.reset();
    cycle = 0;
    send_exp.delete();
    fb_exp.delete();
    egr_exp.delete();
    cmd_exp.delete();
    s_pending.delete();
    s_last_row.delete();
    s_wb_exp.delete();
    r_pending.delete();
    r_cmd_pending.delete();
    r_last_row.delete();
    r_wb_exp.delete();
    n_r_wb_checked = 0;
    flow_deadline.delete();
    next_fb_id = 0;
    load_due = 0;
    err_log.delete();
    err_taken = model.err_q.size();
    foreach (err_count[s, c]) err_count[s][c] = 0;
    egr_any_issued = 0;
    egr_last_issue = 0;
    egr_last_port = '0;
    egr_holds = 0;
    keep_egr_answers = 0;
    egr_answers.delete();
    mark_due.delete();
    for (int p = 0; p < NUM_PORT_MAX; p++) model.port_mark(p, mark_seen[p], mark_t_seen[p]);
    n_send = 0;
    n_send_ok = 0;
    n_wait_checked = 0;
    n_fb_in = 0;
    n_rx = 0;
    n_fb_out = 0;
    n_ece_checked = 0;
    n_egress = 0;
    n_egr_rsp = 0;
    n_egr_stamped = 0;
    n_egr_waited = 0;
    max_egr_latency = 0;
    n_wb_checked = 0;
    n_scrub = 0;
    n_marked_send = 0;
    max_send_latency = 0;
    exact_send_latency = 0;
    max_fb_latency = 0;
    max_wait_error = 0.0;
    max_ece_error = 0.0;
  endfunction

  // Marks of the observations that issued before this cycle
  function void update_marks();
    while (mark_due.size() > 0 && mark_due[0].issued < cycle) begin
      mark_seen[mark_due[0].port] = mark_due[0].mark;
      mark_t_seen[mark_due[0].port] = mark_due[0].t_ns;
      void'(mark_due.pop_front());
    end
  endfunction

  // New model errors, and whether one of them is an acceptance check of the given source
  function bit take_errors(cs_source_e source);
    bit hit = 0;
    while (err_taken < model.err_q.size()) begin
      cs_err_t err = model.err_q[err_taken];
      err_taken++;
      err_log.push_back(err);
      err_count[err.source][err.cause]++;
      if (err.source == source && err.cause inside {ERR_RANGE, ERR_ECE_RANGE, ERR_REGRESS}) hit = 1;
    end
    return hit;
  endfunction

  // Every read of a receiver row clamps W to the active bounds, even on a closed row, so the
  // written W is the model's W clamped
  function cs_rrow_t rrow_read(logic [CTX_W-1:0] ctx);
    cs_rrow_t row = model.rrow(ctx);
    if (row.win < model.active.w_min) row.win = model.active.w_min;
    if (row.win > model.active.w_max) row.win = model.active.w_max;
    return row;
  endfunction

  function void note_rrow(logic [CTX_W-1:0] ctx);
    if (ctx < cfg.num_ctx && !r_last_row.exists(ctx)) r_last_row[ctx] = rrow_read(ctx);
  endfunction

  function void push_r_cmd(cs_rop_e op, logic [CTX_W-1:0] ctx, bit optional);
    cs_r_pending_t p;
    if (pins_only) return;
    p.op = op;
    p.ctx = ctx;
    p.t_ns = '0;
    p.answer = 0;
    p.id = 0;
    p.optional = optional;
    p.row = (ctx < cfg.num_ctx) ? rrow_read(ctx) : '0;
    r_cmd_pending.push_back(p);
  endfunction

  // Row of a context before the model applies an operation to it
  function void note_row(logic [CTX_W-1:0] ctx);
    if (ctx < cfg.num_ctx && !s_last_row.exists(ctx)) s_last_row[ctx] = model.srow(ctx);
  endfunction

  function void push_pending(cs_sop_e op, logic [CTX_W-1:0] ctx, logic [T_W-1:0] t_ns,
                             bit command, bit optional);
    cs_s_pending_t p;
    if (pins_only) return;
    p.op = op;
    p.ctx = ctx;
    p.t_ns = t_ns;
    p.command = command;
    p.optional = optional;
    p.row = (ctx < cfg.num_ctx) ? model.srow(ctx) : '0;
    s_pending.push_back(p);
  endfunction

  // The block swaps sets at the end of the first quiesced cycle with every
  // queue and lane empty and no transfer arriving. Later events run under the
  // new set.
  function void param_swap();
    logic [15:0] violations;
    if (!load_due) begin
      tb_error("quiesce acknowledged with no PARAM_LOAD due");
      return;
    end
    void'(model.param_load(load_set, violations));
    load_due = 0;
  endfunction

  // -------------------------------------------------------------------------
  // Acceptances, in the order of one cycle: fb_in, send_req, rx_pkt, egress_obs
  // -------------------------------------------------------------------------

  function void accept_fb(cs_fb_in_t fb);
    bit discarded;
    n_fb_in++;
    note_row(fb.ctx);
    model.fb_in(fb);
    discarded = take_errors(SRC_FB);
    if (!discarded) push_pending(SOP_FB, fb.ctx, fb.t_ns, 0, 0);
  endfunction

  function void accept_send(cs_send_req_t req);
    cs_send_exp_t exp;
    cs_send_rsp_t rsp;
    logic [T_W-1:0] last_deadline;
    cs_mode_e mode;
    n_send++;
    last_deadline = (req.flow < cfg.num_flow) ? model.frow(req.flow).last_deadline : '0;
    note_row(req.ctx);
    update_marks();
    rsp = model.send(req, mark_seen, mark_t_seen);
    void'(take_errors(SRC_SEND));
    mode = (req.ctx < cfg.num_ctx) ? model.srow(req.ctx).cfg.mode : MODE_NOP;
    exp.rsp = rsp;
    exp.req = req;
    exp.mode = mode;
    exp.cycle = cycle;
    exp.t_ns = req.t_ns;
    exp.wait_exact = model.last_wait_exact_ns;
    // A saturated deadline (2^64 - 1) carries no wait to check
    exp.check_wait = rsp.status == ST_OK && mode != MODE_NOP && rsp.deadline_ns > last_deadline
        && rsp.deadline_ns != '1;
    send_exp.push_back(exp);
    if (rsp.status == ST_OK) n_send_ok++;
    if (rsp.first_hop_mark != 0) n_marked_send++;
    if (rsp.status == ST_RANGE || rsp.status == ST_REGRESS)
      push_pending(SOP_SKIP, req.ctx, req.t_ns, 0, 0);
    else push_pending(SOP_SEND, req.ctx, req.t_ns, 0, 0);
  endfunction

  function void accept_rx(cs_rx_pkt_t pkt);
    cs_fb_exp_t exp;
    cs_r_pending_t pending;
    bit answer;
    n_rx++;
    if (pkt.ctx < cfg.num_ctx && !r_last_row.exists(pkt.ctx)) r_last_row[pkt.ctx] = rrow_read(pkt.ctx);
    model.last_ece_exact = -1.0;
    answer = model.rx_pkt(pkt, exp.fb);
    pending.op = ROP_PKT;
    pending.optional = 0;
    pending.row = pkt.ctx < cfg.num_ctx ? rrow_read(pkt.ctx) : '0;
    pending.ctx = pkt.ctx;
    pending.t_ns = pkt.t_ns;
    pending.answer = answer;
    pending.id = next_fb_id;
    if (answer) begin
      exp.cycle = cycle;
      exp.issued = 0;
      exp.issue_cycle = 0;
      exp.id = next_fb_id++;
      // The model leaves the exact mean alone on a restart, whose ece is the raw sample
      exp.ece_exact = model.last_ece_exact < 0.0 ? 32.0 * real'(pkt.ecn) : model.last_ece_exact;
      fb_exp.push_back(exp);
    end
    if (!take_errors(SRC_RX) && !pins_only) r_pending.push_back(pending);
  endfunction

  // R-lane issue: rx_pkt in acceptance order, commands, scrubs
  function void observe_r_issue(cs_r_issue_t issue);
    cs_r_pending_t pending;
    cs_r_wb_exp_t wb;
    wb.cycle = cycle + R_WB;
    wb.op = issue.op;
    wb.ctx = issue.ctx;
    case (issue.op)
      ROP_SCRUB: begin
        if (issue.ctx >= cfg.num_ctx) begin
          tb_error($sformatf("scrub of receiver row %0d, above the configured count", issue.ctx));
          return;
        end
        wb.row = r_last_row.exists(issue.ctx) ? r_last_row[issue.ctx] : rrow_read(issue.ctx);
        if (wb.row.win < model.active.w_min) wb.row.win = model.active.w_min;
        if (wb.row.win > model.active.w_max) wb.row.win = model.active.w_max;
        // The clamped W is written back and stays, which shows once a later set moves the
        // bounds. Only a closed row can take it into the model, which may be ahead of the lane.
        r_last_row[issue.ctx] = wb.row;
        if (!wb.row.state.open && !model.rrows[issue.ctx].state.open)
          model.rrows[issue.ctx].win = wb.row.win;
      end
      ROP_PKT: begin
        if (r_pending.size() == 0) begin
          tb_error($sformatf("R lane issued rx_pkt ctx %0d t_ns %0d with none pending", issue.ctx,
                             issue.t_ns));
          return;
        end
        pending = r_pending.pop_front();
        if (pending.ctx != issue.ctx || pending.t_ns != issue.t_ns)
          tb_error($sformatf("R lane issued rx_pkt ctx %0d t_ns %0d, next in acceptance order is ctx %0d t_ns %0d",
                             issue.ctx, issue.t_ns, pending.ctx, pending.t_ns));
        if (pending.answer)
          foreach (fb_exp[i])
            if (fb_exp[i].id == pending.id) begin
              fb_exp[i].issued = 1;
              fb_exp[i].issue_cycle = cycle;
            end
        wb.row = pending.row;
        r_last_row[issue.ctx] = wb.row;
      end
      ROP_OPEN, ROP_CLOSE, ROP_READ: begin
        int found = -1;
        foreach (r_cmd_pending[i]) begin
          if (r_cmd_pending[i].op == issue.op && r_cmd_pending[i].ctx == issue.ctx) begin
            found = i;
            break;
          end
          if (!r_cmd_pending[i].optional) break;
        end
        if (found < 0) begin
          tb_error($sformatf("R lane issued command %s ctx %0d that was not expected",
                             issue.op.name(), issue.ctx));
          return;
        end
        wb.row = r_cmd_pending[found].row;
        r_last_row[issue.ctx] = wb.row;
        for (int i = found; i >= 0; i--) r_cmd_pending.delete(i);
      end
      default: begin
        tb_error($sformatf("R lane issued unknown operation %0d", issue.op));
        return;
      end
    endcase
    r_wb_exp.push_back(wb);
  endfunction

  function void observe_r_wb(bit valid, logic [CTX_W-1:0] ctx, cs_rrow_t row);
    cs_r_wb_exp_t exp;
    string diff;
    while (r_wb_exp.size() > 0 && r_wb_exp[0].cycle < cycle) begin
      tb_error($sformatf("receiver row write-back of %s ctx %0d due in cycle %0d missing",
                         r_wb_exp[0].op.name(), r_wb_exp[0].ctx, r_wb_exp[0].cycle));
      void'(r_wb_exp.pop_front());
    end
    if (!valid) return;
    if (r_wb_exp.size() == 0 || r_wb_exp[0].cycle != cycle) begin
      tb_error($sformatf("receiver row write-back of ctx %0d in cycle %0d with none due", ctx, cycle));
      return;
    end
    exp = r_wb_exp.pop_front();
    if (ctx != exp.ctx) begin
      tb_error($sformatf("receiver row write-back of ctx %0d, expected ctx %0d after %s", ctx,
                         exp.ctx, exp.op.name()));
      return;
    end
    diff = rrow_diff(exp.row, row);
    n_r_wb_checked++;
    if (diff != "")
      tb_error($sformatf("receiver row of ctx %0d after %s (write-back cycle %0d) differs:%s", ctx,
                         exp.op.name(), cycle, diff));
  endfunction

  static function string rrow_diff(cs_rrow_t exp, cs_rrow_t seen);
    string text = "";
    if (seen.state.open !== exp.state.open || seen.open_copy !== exp.open_copy
        || seen.state.seeded !== exp.state.seeded)
      text = {text, $sformatf("\n  open %0d copy %0d seeded %0d, expected %0d %0d %0d",
                              seen.state.open, seen.open_copy, seen.state.seeded, exp.state.open,
                              exp.open_copy, exp.state.seeded)};
    if (seen.state.rx_ece !== exp.state.rx_ece || seen.state.wmin !== exp.state.wmin)
      text = {text, $sformatf("\n  rx_ece %0d wmin %0d, expected %0d %0d", seen.state.rx_ece,
                              seen.state.wmin, exp.state.rx_ece, exp.state.wmin)};
    if (seen.integ !== exp.integ || seen.bytes !== exp.bytes || seen.win !== exp.win)
      text = {text, $sformatf("\n  A %0d B %0d W %0d, expected %0d %0d %0d", seen.integ,
                              seen.bytes, seen.win, exp.integ, exp.bytes, exp.win)};
    if (seen.t_start !== exp.t_start || seen.t_last !== exp.t_last)
      text = {text, $sformatf("\n  t_start %0d t_last %0d, expected %0d %0d", seen.t_start,
                              seen.t_last, exp.t_start, exp.t_last)};
    return text;
  endfunction

  function void accept_egress(cs_egress_obs_t obs);
    egr_due_t due;
    mark_update_t update;
    longint unsigned issue;
    n_egress++;
    due.exp.obs = obs;
    due.exp.mark_en = model.mark_en[obs.port];
    due.exp.q_shift = model.active.q_shift;
    if (model.egress(obs, due.exp.rsp)) begin
      issue = cycle + 1;
      if (egr_any_issued && egr_last_issue >= issue) issue = egr_last_issue + 1;
      if (egr_any_issued && egr_last_issue + 1 == issue && egr_last_port == obs.port) begin
        issue++;
        egr_holds++;
      end
      egr_any_issued = 1;
      egr_last_issue = issue;
      egr_last_port = obs.port;
      if (issue != cycle + 1) n_egr_waited++;

      // egress_rsp follows the issue by E_LATENCY - 1
      due.accepted = cycle;
      due.issued = issue;
      due.exp.cycle = issue + E_LATENCY - 1;
      egr_exp.push_back(due);
      update.issued = issue;
      update.port = obs.port;
      model.port_mark(32'(obs.port), update.mark, update.t_ns);
      mark_due.push_back(update);
    end
    void'(take_errors(SRC_EGRESS));
  endfunction

  function void end_cycle();
    void'(take_errors(SRC_SEND));
  endfunction

  // A command taken by the block, applied to the model at that point of the order
  function void command(cs_cmd_e code, logic [31:0] arg0, logic [31:0] arg1, logic [31:0] rate_lo,
                        logic [31:0] rate_hi, cs_param_t staged);
    cs_cmd_exp_t exp;
    logic [CTX_W-1:0] ctx;
    logic [FLOW_W-1:0] flow;
    logic [PORT_W-1:0] port;
    logic [1:0] mode;
    logic [RATE_INT_W-1:0] rate;
    // Receiver commands of the command before that never issued
    for (int i = r_cmd_pending.size() - 1; i >= 0; i--) begin
      if (!r_cmd_pending[i].optional)
        tb_error($sformatf("command %s ctx %0d never issued to the R lane", r_cmd_pending[i].op.name(),
                           r_cmd_pending[i].ctx));
      r_cmd_pending.delete(i);
    end

    // One command at a time: the one before must have issued by now, if it was to issue
    for (int i = s_pending.size() - 1; i >= 0; i--)
      if (s_pending[i].command) begin
        if (!s_pending[i].optional)
          tb_error($sformatf("command %s ctx %0d never issued to the S lane", s_pending[i].op.name(),
                             s_pending[i].ctx));
        s_pending.delete(i);
      end
    ctx = arg0[11:0];
    port = arg0[18:16];
    mode = arg0[21:20];
    flow = arg1[13:0];
    rate = {rate_hi[5:0], rate_lo};
    exp = '{cmd: code, status: CST_OK, violations: '0, s_done: '0, r_done: '0};
    case (code)
      CMD_CTX_OPEN: begin
        note_row(ctx);
        note_rrow(ctx);
        exp.status = model.ctx_open(ctx, cs_mode_e'(mode), port, rate);
        push_pending(SOP_OPEN, ctx, '0, 1, exp.status != CST_OK);
        push_r_cmd(ROP_OPEN, ctx, exp.status != CST_OK);
      end
      CMD_CTX_CLOSE: begin
        note_row(ctx);
        note_rrow(ctx);
        exp.status = model.ctx_close(ctx);
        push_pending(SOP_CLOSE, ctx, '0, 1, exp.status != CST_OK);
        push_r_cmd(ROP_CLOSE, ctx, exp.status != CST_OK);
      end
      CMD_FLOW_JOIN: begin
        note_row(ctx);
        exp.status = model.flow_join(ctx, flow);
        push_pending(SOP_JOIN, ctx, '0, 1, exp.status != CST_OK);
      end
      CMD_CTX_READ: begin
        note_row(ctx);
        note_rrow(ctx);
        exp.status = model.ctx_read(ctx, exp.s_done, exp.r_done);
        push_pending(SOP_READ, ctx, '0, 1, exp.status != CST_OK);
        push_r_cmd(ROP_READ, ctx, exp.status != CST_OK);
      end
      CMD_PARAM_LOAD: begin
        exp.violations = model.check_param(staged);
        exp.status = (exp.violations == '0) ? CST_OK : CST_PARAM;
        load_due = exp.status == CST_OK;
        load_set = staged;
      end
      CMD_ERR_POP: exp.status = CST_OK;  // the test knows the log
      default: exp.status = CST_BAD_CMD;
    endcase
    void'(take_errors(SRC_SEND));
    cmd_exp.push_back(exp);
  endfunction

  // -------------------------------------------------------------------------
  // Answers
  // -------------------------------------------------------------------------

  function void check_send_rsp(cs_send_rsp_t rsp);
    cs_send_exp_t exp;
    longint unsigned latency;
    if (send_exp.size() == 0) begin
      tb_error($sformatf("send_rsp with none due: %p", rsp));
      return;
    end
    exp = send_exp.pop_front();
    latency = cycle - exp.cycle;
    if (latency > max_send_latency) max_send_latency = latency;
    if (exact_send_latency != 0 && latency != exact_send_latency)
      tb_error($sformatf("send_rsp %0d cycles after the send_req of cycle %0d, expected %0d", latency,
                         exp.cycle, exact_send_latency));
    if (rsp !== exp.rsp)
      tb_error($sformatf({"send_rsp mismatch (send accepted in cycle %0d, t_ns %0d)\n",
                          "  expected %s\n  seen     %s"}, exp.cycle, exp.t_ns,
                         send_rsp_text(exp.rsp), send_rsp_text(rsp)));
    if (exp.check_wait) check_wait(rsp, exp);
    check_send_rules(rsp, exp);
  endfunction

  // Rules of the interface that hold whatever the model says
  function void check_send_rules(cs_send_rsp_t rsp, cs_send_exp_t exp);
    if (rsp.ctx != exp.req.ctx || rsp.flow != exp.req.flow)
      tb_error($sformatf("send_rsp echoes ctx %0d flow %0d for a send_req of ctx %0d flow %0d",
                         rsp.ctx, rsp.flow, exp.req.ctx, exp.req.flow));
    if (rsp.status != ST_OK && rsp.deadline_ns != exp.t_ns)
      tb_error($sformatf("send_rsp %s with deadline_ns %0d, t_ns %0d", rsp.status.name(),
                         rsp.deadline_ns, exp.t_ns));
    if (rsp.status == ST_OK && exp.mode == MODE_NOP && rsp.deadline_ns != exp.t_ns)
      tb_error($sformatf("send_rsp of a NOP aggregate with deadline_ns %0d, t_ns %0d",
                         rsp.deadline_ns, exp.t_ns));
    if (rsp.status == ST_OK && exp.mode != MODE_NOP && rsp.deadline_ns < exp.t_ns)
      tb_error($sformatf("paced send_rsp with deadline_ns %0d before t_ns %0d", rsp.deadline_ns,
                         exp.t_ns));

    // Paced deadlines of one flow never decrease, across rejoins and moves
    if (rsp.status == ST_OK && exp.mode != MODE_NOP) begin
      if (flow_deadline.exists(rsp.flow) && rsp.deadline_ns < flow_deadline[rsp.flow])
        tb_error($sformatf("flow %0d deadline %0d below its earlier deadline %0d", rsp.flow,
                           rsp.deadline_ns, flow_deadline[rsp.flow]));
      flow_deadline[rsp.flow] = rsp.deadline_ns;
    end
  endfunction

  // The wait against the exact (s - V) / r', with half a ns for the rounding to whole ns
  function void check_wait(cs_send_rsp_t rsp, cs_send_exp_t exp);
    real seen;
    real error;
    real allowed;
    seen = real'(rsp.deadline_ns - exp.t_ns);
    error = seen - exp.wait_exact;
    if (error < 0.0) error = -error;
    allowed = exp.wait_exact / 4096.0 + 0.5;
    n_wait_checked++;
    if (exp.wait_exact > 1.0e6 && error / exp.wait_exact > max_wait_error)
      max_wait_error = error / exp.wait_exact;
    if (error > allowed)
      tb_error($sformatf("wait %0.3f ns, exact %0.3f ns, error %0.3f ns above %0.3f (t_ns %0d)",
                         seen, exp.wait_exact, error, allowed, exp.t_ns));
  endfunction

  function void check_fb_out(cs_fb_out_t fb);
    cs_fb_exp_t exp;
    longint unsigned latency;
    real error;
    if (fb_exp.size() == 0) begin
      tb_error($sformatf("fb_out with none due: ctx %0d ece %0d cap8 %0d", fb.ctx, fb.ece, fb.cap8));
      return;
    end
    exp = fb_exp.pop_front();
    n_fb_out++;
    latency = cycle - exp.cycle;
    if (latency > max_fb_latency) max_fb_latency = latency;
    if (!exp.issued)
      tb_error($sformatf("fb_out for the rx_pkt accepted in cycle %0d came before it issued",
                         exp.cycle));
    else if (cycle - exp.issue_cycle > 15)
      tb_error($sformatf("fb_out %0d cycles after its rx_pkt issued (accepted in cycle %0d), above 15",
                         cycle - exp.issue_cycle, exp.cycle));
    if (fb !== exp.fb)
      tb_error($sformatf("fb_out mismatch (rx_pkt in cycle %0d): expected ctx %0d ece %0d cap8 %0d, seen ctx %0d ece %0d cap8 %0d",
                         exp.cycle, exp.fb.ctx, exp.fb.ece, exp.fb.cap8, fb.ctx, fb.ece, fb.cap8));
    error = real'(fb.ece) - exp.ece_exact;
    if (error < 0.0) error = -error;
    n_ece_checked++;
    if (error > max_ece_error) max_ece_error = error;
    if (error > 1.0)
      tb_error($sformatf("ece %0d, exact %0.4f, more than 1 LSB apart (rx_pkt in cycle %0d)", fb.ece,
                         exp.ece_exact, exp.cycle));
  endfunction

  // In acceptance order, in the cycle that the predicted issue gives. An
  // answer that comes early is taken as the next one, so one timing fault
  // gives one error.
  function void check_egr_rsp(bit valid, cs_egress_rsp_t rsp);
    egr_due_t head;
    cs_egr_exp_t exp;
    longint unsigned latency;
    while (egr_exp.size() > 0 && (egr_exp[0].exp.cycle < cycle
                                  || (egr_exp[0].exp.cycle == cycle && !valid))) begin
      tb_error($sformatf("egress_rsp due in cycle %0d missing (port %0d, accepted in cycle %0d)",
                         egr_exp[0].exp.cycle, egr_exp[0].exp.rsp.port, egr_exp[0].accepted));
      void'(egr_exp.pop_front());
    end
    if (!valid) return;
    if (egr_exp.size() == 0) begin
      tb_error($sformatf("egress_rsp with none due: %s", egr_rsp_text(rsp)));
      return;
    end
    head = egr_exp.pop_front();
    exp = head.exp;
    latency = cycle - head.accepted;
    if (keep_egr_answers) egr_answers.push_back('{head.accepted, cycle, rsp.port});
    if (exp.cycle != cycle)
      tb_error($sformatf("egress_rsp in cycle %0d, %0d cycles after its egress_obs, due in cycle %0d after the issue in cycle %0d (port %0d)",
                         cycle, latency, exp.cycle, head.issued, exp.rsp.port));
    n_egr_rsp++;
    if (latency > max_egr_latency) max_egr_latency = latency;
    if (latency < E_LATENCY || latency > 64)
      tb_error($sformatf("egress_rsp %0d cycles after its egress_obs, outside %0d to 64", latency,
                         E_LATENCY));
    if (exp.rsp.cap8 != 0) n_egr_stamped++;
    if (rsp !== exp.rsp)
      tb_error($sformatf("egress_rsp mismatch in cycle %0d: expected %s, seen %s", cycle,
                         egr_rsp_text(exp.rsp), egr_rsp_text(rsp)));
    check_egress_rules(rsp, exp);
  endfunction

  // Mark, MAX and MIN combine as the interface gives them
  function void check_egress_rules(cs_egress_rsp_t rsp, cs_egr_exp_t exp);
    logic [ECN_W-1:0] mark;
    logic [CAP_W-1:0] stamp;
    mark = (exp.obs.queued >> exp.q_shift) > 255 ? 8'd255 : ECN_W'(exp.obs.queued >> exp.q_shift);
    if (!exp.mark_en) mark = '0;
    if (rsp.port != exp.obs.port || rsp.mark != mark)
      tb_error($sformatf("egress_rsp port %0d mark %0d for queued %0d on port %0d, expected mark %0d",
                         rsp.port, rsp.mark, exp.obs.queued, exp.obs.port, mark));
    if (rsp.ecn_out != (rsp.mark > exp.obs.pkt_ecn ? rsp.mark : exp.obs.pkt_ecn))
      tb_error($sformatf("egress_rsp ecn_out %0d is not MAX(%0d, %0d)", rsp.ecn_out,
                         exp.obs.pkt_ecn, rsp.mark));
    if (rsp.cap8 == 0) stamp = exp.obs.pkt_cap8;
    else if (exp.obs.pkt_cap8 == 0) stamp = rsp.cap8;
    else stamp = rsp.cap8 < exp.obs.pkt_cap8 ? rsp.cap8 : exp.obs.pkt_cap8;
    if (rsp.cap8_out != stamp)
      tb_error($sformatf("egress_rsp cap8_out %0d is not the MIN stamp of %0d with %0d",
                         rsp.cap8_out, exp.obs.pkt_cap8, rsp.cap8));
  endfunction

  // Every accepted event is answered within 64 cycles
  function void check_overdue();
    if (send_exp.size() > 0 && cycle - send_exp[0].cycle > 64) begin
      tb_error($sformatf("send_rsp for the send accepted in cycle %0d missing after 64 cycles",
                         send_exp[0].cycle));
      void'(send_exp.pop_front());
    end
    if (fb_exp.size() > 0 && cycle - fb_exp[0].cycle > 64) begin
      tb_error($sformatf("fb_out for the rx_pkt accepted in cycle %0d missing after 64 cycles",
                         fb_exp[0].cycle));
      void'(fb_exp.pop_front());
    end
    if (egr_exp.size() > 0 && cycle - egr_exp[0].accepted > 64) begin
      tb_error($sformatf("egress_rsp for the egress_obs accepted in cycle %0d missing after 64 cycles",
                         egr_exp[0].accepted));
      void'(egr_exp.pop_front());
    end
  endfunction

  // -------------------------------------------------------------------------
  // Sender row write-back
  // -------------------------------------------------------------------------

  function void observe_issue(cs_s_issue_t issue);
    cs_s_wb_exp_t wb;
    int found;
    wb.cycle = cycle + S_WB_SEND;
    wb.op = issue.op;
    wb.ctx = issue.ctx;
    wb.write = 1;
    wb.check = 1;
    case (issue.op)
      SOP_SCRUB: begin
        n_scrub++;
        if (issue.ctx >= cfg.num_ctx) begin
          tb_error($sformatf("scrub of sender row %0d, above the configured count", issue.ctx));
          return;
        end
        wb.row = s_last_row.exists(issue.ctx) ? s_last_row[issue.ctx] : model.srow(issue.ctx);
      end
      SOP_SEND, SOP_SKIP, SOP_FB: begin
        int first = -1;
        found = -1;
        foreach (s_pending[i])
          if (!s_pending[i].command) begin
            if (first < 0) first = i;
            if (s_pending[i].ctx == issue.ctx && s_pending[i].t_ns == issue.t_ns
                && (s_pending[i].op == SOP_FB) == (issue.op == SOP_FB)) begin
              found = i;
              break;
            end
          end
        if (found < 0) begin
          tb_error($sformatf("S lane issued %s ctx %0d t_ns %0d, which matches no pending event",
                             issue.op.name(), issue.ctx, issue.t_ns));
          return;
        end

        // Events ahead of it were skipped: report each once and resynchronize
        if (found != first)
          for (int i = found - 1; i >= 0; i--)
            if (!s_pending[i].command) begin
              tb_error($sformatf("S lane issued %s ctx %0d t_ns %0d ahead of %s ctx %0d t_ns %0d, accepted earlier",
                                 issue.op.name(), issue.ctx, issue.t_ns, s_pending[i].op.name(),
                                 s_pending[i].ctx, s_pending[i].t_ns));
              s_pending.delete(i);
              found--;
            end
        if (s_pending[found].op != issue.op)
          tb_error($sformatf("S lane issued %s ctx %0d t_ns %0d, expected %s", issue.op.name(),
                             issue.ctx, issue.t_ns, s_pending[found].op.name()));
        wb.row = s_pending[found].row;
        if (issue.op == SOP_SKIP) wb.write = 0;
        else s_last_row[issue.ctx] = wb.row;
        s_pending.delete(found);
      end
      SOP_OPEN, SOP_CLOSE, SOP_JOIN, SOP_READ: begin
        found = -1;
        foreach (s_pending[i])
          if (s_pending[i].command) begin
            if (s_pending[i].op == issue.op && s_pending[i].ctx == issue.ctx) begin
              found = i;
              break;
            end
            if (!s_pending[i].optional) break;
          end
        if (found < 0) begin
          tb_error($sformatf("S lane issued command %s ctx %0d that was not expected",
                             issue.op.name(), issue.ctx));
          return;
        end
        for (int i = found - 1; i >= 0; i--) if (s_pending[i].command) s_pending.delete(i);
        found = 0;
        while (!s_pending[found].command) found++;
        wb.row = s_pending[found].row;
        s_last_row[issue.ctx] = wb.row;
        s_pending.delete(found);
      end
      default: begin
        tb_error($sformatf("S lane issued unknown operation %0d", issue.op));
        return;
      end
    endcase
    if (wb.write) s_wb_exp.push_back(wb);
  endfunction

  function void observe_wb(bit valid, logic [CTX_W-1:0] ctx, cs_srow_t row);
    cs_s_wb_exp_t exp;
    while (s_wb_exp.size() > 0 && s_wb_exp[0].cycle < cycle) begin
      tb_error($sformatf("sender row write-back of %s ctx %0d due in cycle %0d missing",
                         s_wb_exp[0].op.name(), s_wb_exp[0].ctx, s_wb_exp[0].cycle));
      void'(s_wb_exp.pop_front());
    end
    if (!valid) return;
    if (s_wb_exp.size() == 0 || s_wb_exp[0].cycle != cycle) begin
      tb_error($sformatf("sender row write-back of ctx %0d in cycle %0d with none due", ctx, cycle));
      return;
    end
    exp = s_wb_exp.pop_front();
    if (ctx != exp.ctx) begin
      tb_error($sformatf("sender row write-back of ctx %0d, expected ctx %0d after %s", ctx,
                         exp.ctx, exp.op.name()));
      return;
    end
    if (exp.check) begin
      string diff = srow_diff(exp.row, row);
      n_wb_checked++;
      if (diff != "")
        tb_error($sformatf("sender row of ctx %0d after %s (write-back cycle %0d) differs:%s", ctx,
                           exp.op.name(), cycle, diff));
    end
  endfunction

  // Fields of the rate state, spare bits left out
  static function string srow_diff(cs_srow_t exp, cs_srow_t seen);
    string text = "";
    if (seen.cfg.open !== exp.cfg.open || seen.cfg.mode !== exp.cfg.mode
        || seen.cfg.port !== exp.cfg.port || seen.cfg.epoch !== exp.cfg.epoch
        || seen.cfg.seeded !== exp.cfg.seeded)
      text = {text, $sformatf("\n  cfg: expected open %0d mode %0d port %0d epoch %0d seeded %0d, seen open %0d mode %0d port %0d epoch %0d seeded %0d",
                              exp.cfg.open, exp.cfg.mode, exp.cfg.port, exp.cfg.epoch,
                              exp.cfg.seeded, seen.cfg.open, seen.cfg.mode, seen.cfg.port,
                              seen.cfg.epoch, seen.cfg.seeded)};
    if (seen.sig.ss_done !== exp.sig.ss_done || seen.sig.tx_ece !== exp.sig.tx_ece
        || seen.sig.m_prev !== exp.sig.m_prev || seen.sig.tx_loc !== exp.sig.tx_loc
        || seen.sig.tx_cap !== exp.sig.tx_cap)
      text = {text, $sformatf("\n  sig: expected ss_done %0d tx_ece %0d m_prev %0d tx_loc %0d tx_cap %0d, seen ss_done %0d tx_ece %0d m_prev %0d tx_loc %0d tx_cap %0d",
                              exp.sig.ss_done, exp.sig.tx_ece, exp.sig.m_prev, exp.sig.tx_loc,
                              exp.sig.tx_cap, seen.sig.ss_done, seen.sig.tx_ece, seen.sig.m_prev,
                              seen.sig.tx_loc, seen.sig.tx_cap)};
    if (seen.r !== exp.r)
      text = {text, $sformatf("\n  r: expected %0d, seen %0d (38.16)", exp.r, seen.r)};
    if (seen.r_min !== exp.r_min)
      text = {text, $sformatf("\n  r_min: expected %0d, seen %0d", exp.r_min, seen.r_min)};
    if (seen.r_bkt !== exp.r_bkt)
      text = {text, $sformatf("\n  r_bkt: expected %0d, seen %0d", exp.r_bkt, seen.r_bkt)};
    if (seen.vt !== exp.vt)
      text = {text, $sformatf("\n  vt: expected %0d, seen %0d (56.8)", exp.vt, seen.vt)};
    return text;
  endfunction

  // -------------------------------------------------------------------------
  // Drain
  // -------------------------------------------------------------------------

  // Scrubs never stop, so their write-backs do not count
  function bit idle();
    if (r_pending.size() > 0) return 0;
    foreach (r_wb_exp[i]) if (r_wb_exp[i].op != ROP_SCRUB) return 0;
    foreach (s_pending[i]) if (!s_pending[i].optional) return 0;
    foreach (s_wb_exp[i]) if (s_wb_exp[i].op != SOP_SCRUB) return 0;
    return send_exp.size() == 0 && fb_exp.size() == 0 && egr_exp.size() == 0;
  endfunction

  function void final_check();
    foreach (r_pending[i])
      tb_error($sformatf("rx_pkt ctx %0d t_ns %0d never issued", r_pending[i].ctx, r_pending[i].t_ns));
    foreach (s_pending[i])
      if (!s_pending[i].optional)
        tb_error($sformatf("S-lane operation %s ctx %0d t_ns %0d never issued",
                           s_pending[i].op.name(), s_pending[i].ctx, s_pending[i].t_ns));
    foreach (send_exp[i])
      tb_error($sformatf("send_rsp for the send accepted in cycle %0d never came", send_exp[i].cycle));
    foreach (fb_exp[i])
      tb_error($sformatf("fb_out for the rx_pkt accepted in cycle %0d never came", fb_exp[i].cycle));
    foreach (egr_exp[i])
      tb_error($sformatf("egress_rsp due in cycle %0d never came", egr_exp[i].exp.cycle));
    foreach (s_wb_exp[i])
      if (s_wb_exp[i].op != SOP_SCRUB)
        tb_error($sformatf("sender row write-back due in cycle %0d never came", s_wb_exp[i].cycle));
  endfunction

  function void report();
    $display("scoreboard: %0d send_req (%0d ok, %0d marked), %0d waits checked, max relative error of waits above 1 ms %g",
             n_send, n_send_ok, n_marked_send, n_wait_checked, max_wait_error);
    $display("scoreboard: %0d fb_in, %0d rx_pkt, %0d fb_out, %0d ece checked, max ece error %0.4f LSB",
             n_fb_in, n_rx, n_fb_out, n_ece_checked, max_ece_error);
    $display("scoreboard: %0d egress_obs, %0d egress_rsp (%0d with a capacity code), %0d sender rows checked, %0d scrubs",
             n_egress, n_egr_rsp, n_egr_stamped, n_wb_checked, n_scrub);
    $display("scoreboard: latency send max %0d, fb_out max %0d cycles, %0d receiver rows checked",
             max_send_latency, max_fb_latency, n_r_wb_checked);
    $display("scoreboard: egress_rsp latency max %0d cycles, %0d observations waited, %0d held cycles",
             max_egr_latency, n_egr_waited, egr_holds);
  endfunction

endclass
