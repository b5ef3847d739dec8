// Unit testbench of the receiver estimator, with cs_ctxmem's front end modelled.
module tb_cs_rxest;

  import cs_pkg::*;
  import tb_cs_rxest_pkg::*;

  localparam int unsigned DEPTH = R_WB - R_EST;
  localparam longint unsigned TIMEOUT_CYCLES = 64'd20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  cs_param_t                          params;
  logic                               in_valid;
  cs_r_issue_t                        in_issue;
  cs_rrow_t                           in_rrow;
  cs_r_mem_t                          in_mem;
  logic        [            R_FWD:1] in_match;
  logic        [            R_FWD:1] in_near;
  logic        [            R_FWD:1] in_near_start;
  cs_rrow_t    [R_VIEW_HI:R_VIEW_LO] r_view;
  cs_rrow_t    [     R_WB:R_VIEW_LO] rx_view;
  logic                               wb_valid;
  logic        [           CTX_W-1:0] wb_ctx;
  cs_rrow_t                           wb_row;
  logic                               fb_valid;
  cs_fb_out_t                         fb;
  logic                               done_valid;
  cs_r_done_t                         done;
  logic                               err_valid;
  cs_err_t                            err;

  cs_rxest u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .params_i      (params),
      .in_valid_i    (in_valid),
      .in_issue_i    (in_issue),
      .in_rrow_i     (in_rrow),
      .in_mem_i      (in_mem),
      .in_match_i    (in_match),
      .in_near_i     (in_near),
      .in_near_start_i(in_near_start),
      .r_view_i      (r_view),
      .rx_view_o     (rx_view),
      .wb_valid_o    (wb_valid),
      .wb_ctx_o      (wb_ctx),
      .wb_row_o      (wb_row),
      .fb_out_valid_o(fb_valid),
      .fb_out_o      (fb),
      .done_valid_o  (done_valid),
      .done_o        (done),
      .err_valid_o   (err_valid),
      .err_o         (err)
  );

  // cs_ctxmem picks the nearest older operation of the row, and the nearest
  // at distance 3 and more.
  assign in_near = in_match & (~in_match + 1'b1);
  assign in_near_start = (in_match & ~R_FWD'(3)) & (~(in_match & ~R_FWD'(3)) + 1'b1);

  // ---------------------------------------------------------------------------
  // Front end: RAM, retired-row history and match flags
  // ---------------------------------------------------------------------------

  typedef struct {
    cs_r_issue_t issue;
    cs_r_mem_t   mem;
    cs_rrow_t    fresh;
  } op_t;

  typedef struct {
    op_t             op;
    longint unsigned cycle;
  } flight_t;

  cs_rrow_t ram[int unsigned];
  cs_rrow_t history_row[1:R_FWD];
  logic history_valid[1:R_FWD];
  logic [CTX_W-1:0] history_ctx[1:R_FWD];
  logic recent_valid[1:R_FWD];
  cs_r_issue_t recent[1:R_FWD];

  for (genvar p = R_VIEW_LO; p <= R_VIEW_HI; p++) begin : g_view
    if (p <= R_WB) begin : g_lane
      assign r_view[p] = rx_view[p];
    end else begin : g_history
      assign r_view[p] = history_row[p-R_WB];
    end
  end

  op_t pending[$];
  flight_t flight[$];
  cs_err_t errors_seen[longint unsigned];
  rx_model model;
  longint unsigned cycle = 0;
  longint unsigned issued = 0;
  longint unsigned holds = 0;
  int unsigned mismatches = 0;
  int unsigned bubbles_wanted = 0;
  int unsigned reset_hold = 0;

  // Packets behind a close of their row: within the hold distance, and held
  // to exactly I_R + 1 issues because they depend on its window
  longint unsigned close_cycle[int unsigned];
  logic [T_W-1:0] close_time[int unsigned];
  int unsigned behind_close_near = 0;
  int unsigned behind_close_edge = 0;

  // fb_out seen per context, for the directed checks
  cs_fb_out_t fb_log[int unsigned][$];
  cs_r_done_t done_log[int unsigned][$];

  function automatic cs_rrow_t ram_row(int unsigned ctx);
    return ram.exists(ctx) ? ram[ctx] : cs_rrow_t'('0);
  endfunction

  function automatic void mismatch(string text);
    mismatches++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic string row_text(cs_rrow_t r);
    return $sformatf(
        "open %0b/%0b seeded %0b ece %0d wmin %0d A %0d W %0d B %0d t_start %0d t_last %0d",
        r.state.open,
        r.open_copy,
        r.state.seeded,
        r.state.rx_ece,
        r.state.wmin,
        r.integ,
        r.win,
        r.bytes,
        r.t_start,
        r.t_last
    );
  endfunction

  // The issue hold of cs_evq
  function automatic bit held(op_t op);
    if (op.issue.op != ROP_PKT) return 0;
    for (int k = 1; k <= I_R; k++) begin
      if (recent_valid[k] && recent[k].op == ROP_PKT && recent[k].ctx == op.issue.ctx
          && {1'b0, recent[k].t_ns} + (T_W + 1)'(params.w_min) <= {1'b0, op.issue.t_ns}) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // A fresh estimator is only built with no operation of its row in flight.
  function automatic bit in_flight(op_t op);
    for (int k = 1; k <= R_FWD; k++) begin
      if (recent_valid[k] && recent[k].ctx == op.issue.ctx) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  task automatic observe();
    if (err_valid) begin
      if (!recent_valid[1]) mismatch("error report without an operation");
      errors_seen[cycle] = err;
    end

    if ((fb_valid || done_valid) && !wb_valid) mismatch("fb_out or done without a write-back");

    if (wb_valid) begin
      flight_t f;
      rx_expect_t e;
      if (flight.size() == 0) begin
        mismatch("write-back without an operation");
        return;
      end
      f = flight.pop_front();
      if (f.cycle + DEPTH != cycle) begin
        mismatch($sformatf("write-back after %0d cycles", cycle - f.cycle));
      end
      e = model.step(f.op.issue, f.op.mem, f.op.fresh);
      if (f.op.issue.op == ROP_PKT && close_cycle.exists(f.op.issue.ctx)) begin
        if (f.cycle - close_cycle[f.op.issue.ctx] <= I_R) behind_close_near++;
        else if (f.cycle - close_cycle[f.op.issue.ctx] == I_R + 1
                 && f.op.issue.t_ns >= close_time[f.op.issue.ctx] + params.w_min)
          behind_close_edge++;
      end
      if (e.closed) begin
        close_cycle[f.op.issue.ctx] = f.cycle;
        close_time[f.op.issue.ctx]  = f.op.issue.t_ns;
      end

      if (wb_ctx != f.op.issue.ctx)
        mismatch($sformatf("wb ctx %0d, expected %0d", wb_ctx, f.op.issue.ctx));
      if (wb_row !== e.row) begin
        mismatch($sformatf(
                 "row of op %s ctx %0d t %0d\n  got      %s\n  expected %s",
                 f.op.issue.op.name(),
                 f.op.issue.ctx,
                 f.op.issue.t_ns,
                 row_text(
                     wb_row
                 ),
                 row_text(
                     e.row
                 )
                 ));
      end

      if (fb_valid !== e.fb_valid) begin
        mismatch($sformatf(
                 "fb_out valid %b, expected %b (op %s ctx %0d t %0d)",
                 fb_valid,
                 e.fb_valid,
                 f.op.issue.op.name(),
                 f.op.issue.ctx,
                 f.op.issue.t_ns
                 ));
      end else if (fb_valid && fb !== e.fb) begin
        mismatch($sformatf(
                 "fb_out ctx %0d ece %0d cap8 %0d, expected ctx %0d ece %0d cap8 %0d",
                 fb.ctx,
                 fb.ece,
                 fb.cap8,
                 e.fb.ctx,
                 e.fb.ece,
                 e.fb.cap8
                 ));
      end
      if (fb_valid) fb_log[fb.ctx].push_back(fb);

      if (done_valid !== e.done_valid) begin
        mismatch($sformatf("done valid %b, expected %b", done_valid, e.done_valid));
      end else if (done_valid && done !== e.done) begin
        mismatch($sformatf(
                 "done %s %0d, expected %s %0d",
                 done.status.name(),
                 done.rx_ece,
                 e.done.status.name(),
                 e.done.rx_ece
                 ));
      end
      if (done_valid) done_log[f.op.issue.ctx].push_back(done);

      if (errors_seen.exists(f.cycle + 1) != e.err_valid) begin
        mismatch($sformatf(
                 "error reported %b, expected %b (op %s ctx %0d)",
                 errors_seen.exists(
                     f.cycle + 1
                 ),
                 e.err_valid,
                 f.op.issue.op.name(),
                 f.op.issue.ctx
                 ));
      end else if (e.err_valid && errors_seen[f.cycle+1] !== e.err) begin
        mismatch($sformatf(
                 "error %s/%s, expected %s/%s",
                 errors_seen[f.cycle+1].cause.name(),
                 errors_seen[f.cycle+1].source.name(),
                 e.err.cause.name(),
                 e.err.source.name()
                 ));
      end
      if (errors_seen.exists(f.cycle + 1)) errors_seen.delete(f.cycle + 1);
    end

    while (model.failures.size() > 0) mismatch(model.failures.pop_front());
  endtask

  // ---------------------------------------------------------------------------
  // Driver, one step per falling edge
  // ---------------------------------------------------------------------------

  task automatic drive();
    op_t op;
    bit  go;

    go = (pending.size() > 0) && (bubbles_wanted == 0);
    if (go) begin
      op = pending[0];
      if (held(op) || (op.mem.recv_reset && in_flight(op))) begin
        go = 0;
        holds++;
      end
    end
    if (bubbles_wanted > 0) bubbles_wanted--;

    if (go) begin
      void'(pending.pop_front());
      in_valid = 1'b1;
      in_issue = op.issue;
      in_mem   = op.mem;
      in_rrow  = op.mem.recv_reset ? op.fresh : ram_row(op.issue.ctx);
      for (int k = 1; k <= R_FWD; k++) begin
        in_match[k] = recent_valid[k] && (recent[k].ctx == op.issue.ctx);
      end
      flight.push_back('{op: op, cycle: cycle});
      issued++;
    end else begin
      // Bubbles carry noise, which the design must ignore.
      in_valid = 1'b0;
      in_issue = cs_r_issue_t'({$urandom, $urandom, $urandom, $urandom});
      in_rrow  = cs_rrow_t'({10{$urandom}});
      in_mem   = cs_r_mem_t'($urandom);
      in_match = R_FWD'($urandom);
    end

    for (int k = R_FWD; k > 1; k--) begin
      recent_valid[k] = recent_valid[k-1];
      recent[k] = recent[k-1];
    end
    recent_valid[1] = go;
    recent[1] = in_issue;
  endtask

  // The history shows each write from the cycle after it, and the RAM one
  // cycle later still, so the merged row misses exactly the writes that the
  // match flags cover.
  logic prior_valid = 1'b0;
  logic [CTX_W-1:0] prior_ctx;
  cs_rrow_t prior_row;

  task automatic advance();
    if (history_valid[1]) ram[history_ctx[1]] = history_row[1];
    for (int k = R_FWD; k > 1; k--) begin
      history_valid[k] = history_valid[k-1];
      history_ctx[k]   = history_ctx[k-1];
      history_row[k]   = history_row[k-1];
    end
    history_valid[1] = prior_valid;
    history_ctx[1] = prior_ctx;
    history_row[1] = prior_row;
    prior_valid = wb_valid;
    prior_ctx = wb_ctx;
    prior_row = wb_row;
  endtask

  always @(negedge clk) begin
    if (rst_n && reset_hold > 0) begin
      rst_n = 1'b0;
      clear_front_end();
    end else if (rst_n) begin
      observe();
      advance();
      drive();
    end else if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) begin
        rst_n = 1'b1;
        advance();
        drive();
      end
    end
    cycle++;
    if (cycle > TIMEOUT_CYCLES) begin
      $error("time-out");
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  logic [T_W-1:0] now = 64'd1_000_000;

  function automatic void push(cs_rop_e kind, int unsigned ctx, logic [ECN_W-1:0] ecn = 0,
                               logic [CAP_W-1:0] cap8 = 0, logic [BYTES_W-1:0] bytes = 0);
    op_t op;
    op.issue = '{op: kind, ctx: CTX_W'(ctx), ecn: ecn, cap8: cap8, bytes: bytes, t_ns: now};
    op.mem   = '0;
    op.fresh = '0;
    pending.push_back(op);
  endfunction

  function automatic void packet(int unsigned ctx, longint unsigned step, int unsigned ecn,
                                 int unsigned cap8 = 0, int unsigned bytes = 1000);
    now += step;
    push(ROP_PKT, ctx, ECN_W'(ecn), CAP_W'(cap8), BYTES_W'(bytes));
  endfunction

  task automatic drain();
    while (pending.size() > 0 || flight.size() > 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Parameters change only with the lane empty, as PARAM_LOAD guarantees.
  task automatic load(cs_param_t next);
    drain();
    params = next;
    model.params = next;
  endtask

  function automatic void expect_fb(int unsigned ctx, int unsigned index, int unsigned ece,
                                    int unsigned cap8, string what);
    if (fb_log[ctx].size() <= index) begin
      mismatch($sformatf("%s: fb_out %0d of ctx %0d missing", what, index, ctx));
    end else if (fb_log[ctx][index].ece != ece || fb_log[ctx][index].cap8 != cap8) begin
      mismatch($sformatf(
               "%s: fb_out %0d of ctx %0d is %0d/%0d, expected %0d/%0d",
               what,
               index,
               ctx,
               fb_log[ctx][index].ece,
               fb_log[ctx][index].cap8,
               ece,
               cap8
               ));
    end
  endfunction

  function automatic void expect_fb_count(int unsigned ctx, int unsigned count, string what);
    if (fb_log[ctx].size() != count) begin
      mismatch($sformatf(
               "%s: %0d fb_out on ctx %0d, expected %0d", what, fb_log[ctx].size(), ctx, count));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Onset on an idle estimate: ecn = 0 packets only move t_last
  task automatic test_onset();
    localparam int unsigned CTX = 1;
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 0, 137, 800);
    packet(CTX, 5000, 0, 137, 800);
    drain();
    if (model.row(CTX).bytes != 0 || model.row(CTX).t_start != now - 5000) begin
      mismatch("idle packets changed the window");
    end
    packet(CTX, 7000, 3, 137, 1024);
    push(ROP_READ, CTX);
    drain();
    expect_fb_count(CTX, 1, "onset");
    expect_fb(CTX, 0, 96, 137, "onset");
    if (done_log[CTX].size() != 2 || done_log[CTX][1].rx_ece != 96) mismatch("read after onset");
  endtask

  // A gap of exactly 4 windows is a normal packet (here a close), one more ns restarts
  task automatic test_gap();
    localparam int unsigned CTX = 2;
    longint unsigned win;
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 5, 90, 500);
    drain();
    win = model.row(CTX).win;
    packet(CTX, win << params.gap_shift, 5, 100, 500);
    drain();
    win = model.row(CTX).win;
    packet(CTX, (win << params.gap_shift) + 1, 7, 110, 500);
    drain();
    expect_fb_count(CTX, 3, "gap");
    expect_fb(CTX, 0, 160, 90, "gap onset");
    expect_fb(CTX, 1, 40, 90, "close at 4 windows");
    expect_fb(CTX, 2, 224, 110, "gap restart");
    if (model.gaps == 0) mismatch("gap restart not taken");
  endtask

  // Window close by time: a mark of 4 held for a quarter of the window, then 0
  task automatic test_close();
    localparam int unsigned CTX = 3;
    longint unsigned win;
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 1, 200, 1000);
    drain();
    win = model.row(CTX).win;
    packet(CTX, win / 4, 4, 180, 1000);
    packet(CTX, win / 2, 0, 0, 1000);
    packet(CTX, win / 4, 0, 190, 1000);
    drain();
    expect_fb_count(CTX, 2, "close");
    expect_fb(CTX, 1, 32, 180, "close");
  endtask

  // Early close at twice the target, but not closes_before w_min
  task automatic test_early();
    localparam int unsigned CTX = 4;
    int unsigned closes_before;
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 2, 0, 1500);
    for (int n = 0; n < 30; n++) packet(CTX, params.w_min / 64, 2, 0, 1500);
    drain();
    closes_before = model.closes;
    if (model.row(CTX).bytes < 2 * params.b_target) mismatch("early close closes_before w_min");
    packet(CTX, params.w_min, 2, 0, 1500);
    drain();
    if (model.closes != closes_before + 1 || model.early_closes == 0) mismatch("no early close");
    expect_fb(CTX, 1, 64, 0, "early close");
  endtask

  // The window walks to its floor at a high byte rate and to its ceiling at a low one
  task automatic test_bounds();
    localparam int unsigned FAST = 5;
    localparam int unsigned SLOW = 6;
    push(ROP_OPEN, FAST);
    packet(FAST, 100, 9, 0, 1500);
    for (int n = 0; n < 1000; n++) packet(FAST, params.w_min / 16, 9, 0, 1500);
    drain();
    if (model.row(FAST).win != params.w_min) begin
      mismatch($sformatf("fast window %0d, not at its floor", model.row(FAST).win));
    end
    push(ROP_OPEN, SLOW);
    packet(SLOW, 100, 9, 0, 100);
    for (int n = 0; n < 40; n++) begin
      drain();
      packet(SLOW, model.row(SLOW).win + 1, 9, 0, 1);
    end
    drain();
    if (model.row(SLOW).win != params.w_max) begin
      mismatch($sformatf("slow window %0d, not at its ceiling", model.row(SLOW).win));
    end
  endtask

  // A resize that lands exactly one step above the ceiling, 3 * W + W_t =
  // 4 * (w_max + 1), must clamp to w_max
  task automatic test_ceiling_edge();
    localparam int unsigned CTX = 11;
    localparam longint unsigned WIN = (64'd1 << 20) + 64'd7;
    cs_param_t saved;
    cs_param_t p;
    longint unsigned elapsed;
    longint unsigned sum;
    saved = params;
    p = params;
    p.w_min = 33'd65536;
    p.w_max = 33'd1 << 32;
    p.w_init = WIN_W'(WIN);
    load(p);
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 3, 0, 600);
    drain();
    elapsed = WIN;
    sum = 3 * WIN + model.target(elapsed, 1000);
    while (sum % 4 != 0) begin
      elapsed++;
      sum = 3 * WIN + model.target(elapsed, 1000);
    end
    p.w_max = WIN_W'(sum / 4 - 1);
    load(p);
    packet(CTX, elapsed, 3, 0, 400);
    drain();
    if (model.row(CTX).win != p.w_max) mismatch("window not clamped at the ceiling edge");
    load(saved);
  endtask

  // The MIN of nonzero capacity codes, and its reset at each close
  task automatic test_min();
    localparam int unsigned CTX = 7;
    longint unsigned win;
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 6, 160, 1000);
    drain();
    win = model.row(CTX).win;
    packet(CTX, win / 8, 6, 0, 1000);
    packet(CTX, win / 8, 6, 140, 1000);
    packet(CTX, win / 8, 6, 0, 1000);
    packet(CTX, win / 8, 6, 120, 1000);
    packet(CTX, win / 2, 6, 130, 1000);
    drain();
    win = model.row(CTX).win;
    packet(CTX, win / 4, 6, 0, 1000);
    packet(CTX, win / 4, 6, 150, 1000);
    packet(CTX, win, 6, 0, 1000);
    drain();
    win = model.row(CTX).win;
    packet(CTX, win / 2, 6, 0, 1000);
    packet(CTX, win, 6, 0, 1000);
    drain();
    expect_fb_count(CTX, 4, "window MIN");
    expect_fb(CTX, 1, 192, 120, "window MIN");
    expect_fb(CTX, 2, 192, 150, "window MIN after close");
    expect_fb(CTX, 3, 192, 0, "window MIN unknown");
  endtask

  // Exact ties 32 * A / E = n + 1/2 and their neighbours one ns away, with
  // the window pinned so that E can be chosen at issue
  task automatic test_rounding();
    localparam int unsigned CTX = 8;
    localparam longint unsigned WIN = (64'd1 << 22) + 64'd12345;
    cs_param_t saved;
    cs_param_t p;
    longint unsigned unit;
    longint unsigned lead;
    int unsigned mark;
    int unsigned half;
    int unsigned trials;
    saved = params;
    p = params;
    p.w_min = WIN_W'(WIN);
    p.w_max = WIN_W'(WIN);
    load(p);
    trials = 0;
    push(ROP_OPEN, CTX);
    for (int n = 0; n < 800; n++) begin
      mark = (n < 64) ? 1 : $urandom_range(255, 1);
      half = (n < 64) ? n % 32 : $urandom_range(32 * mark - 1, 0);
      // E = 64 * mark * unit and A = mark * (2 * half + 1) * unit
      unit = (WIN + 64 * mark - 1) / (64 * mark);
      lead = (2 * half + 1) * unit;
      if (lead >= WIN) continue;
      for (int side = -1; side <= 1; side++) begin
        packet(CTX, (WIN << params.gap_shift) + 1, 1, 0, 10);
        packet(CTX, lead, mark, 0, 10);
        packet(CTX, 64 * mark * unit - lead + side, 0, 0, 10);
        trials++;
      end
      while (pending.size() > 64) @(negedge clk);
    end
    load(saved);
    $display("rounding: %0d windows near ties, %0d resolved to the other neighbour", trials,
             model.ties_other_way);
  endtask

  // Packets to a closed row, and a double-bit error rebuilding a row
  task automatic test_errors();
    localparam int unsigned CTX = 9;
    op_t op;
    push(ROP_CLOSE, CTX);
    packet(CTX, 10, 5, 1, 100);
    push(ROP_READ, CTX);
    push(ROP_OPEN, CTX);
    packet(CTX, 10, 5, 1, 100);
    drain();
    op = '{default: '0};
    op.issue = '{
        op: ROP_PKT,
        ctx: CTX,
        ecn: 8'd2,
        cap8: 8'd50,
        bytes: 16'd100,
        t_ns: now + 10
    };
    op.mem = '{recv_sbe: 1'b0, recv_dbe: 1'b1, recv_reset: 1'b1};
    op.fresh = '0;
    op.fresh.state.open = 1'b1;
    op.fresh.open_copy = 1'b1;
    op.fresh.win = params.w_init;
    now += 10;
    pending.push_back(op);
    op.issue.t_ns = now + 10;
    op.mem = '{recv_sbe: 1'b1, recv_dbe: 1'b1, recv_reset: 1'b0};
    now += 10;
    pending.push_back(op);
    push(ROP_SCRUB, CTX);
    drain();
    // A fresh row that comes back closed reports the double-bit error only
    op.issue.t_ns = now + 10;
    op.mem = '{recv_sbe: 1'b0, recv_dbe: 1'b1, recv_reset: 1'b1};
    op.fresh.state.open = 1'b0;
    op.fresh.open_copy = 1'b0;
    now += 10;
    pending.push_back(op);
    drain();
    if (done_log[CTX].size() != 3 || done_log[CTX][1].status != CST_NOT_OPEN) begin
      mismatch("read of a closed row");
    end
  endtask

  // B saturates at 2^24 - 1 while w_min has not passed
  task automatic test_saturation();
    localparam int unsigned CTX = 10;
    push(ROP_OPEN, CTX);
    packet(CTX, 100, 3, 0, 65535);
    for (int n = 0; n < 300; n++) packet(CTX, 0, 3, 0, 65535);
    drain();
    if (model.row(CTX).bytes != BYTES_MAX) mismatch("B did not saturate");
    packet(CTX, params.w_min, 3, 0, 65535);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy sweep: windows of three packets on eight contexts, with the
  // window fixed so that its length is known at issue
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned t;
    int unsigned     ctx;
    int unsigned     ecn;
  } event_t;

  task automatic test_sweep(longint unsigned win, int unsigned windows);
    cs_param_t p;
    event_t events[$];
    longint unsigned base;
    longint unsigned first;
    longint unsigned second;
    int unsigned mark_a;
    int unsigned mark_b;

    p = params;
    p.w_min = WIN_W'(win);
    p.w_max = WIN_W'(win);
    p.w_init = WIN_W'(win);
    load(p);
    for (int c = 0; c < 8; c++) push(ROP_OPEN, 100 + c);

    for (int round = 0; round < windows / 8; round++) begin
      events.delete();
      base = now + (win << p.gap_shift) + 1;
      for (int c = 0; c < 8; c++) begin
        first = $urandom_range(0, 1) ? {$urandom, $urandom} % win : $urandom_range(8, 1);
        if (first == 0) first = 1;
        second = (win - first) + ({$urandom, $urandom} % (($urandom_range(0, 3) == 0) ? win : 64));
        mark_a = ($urandom_range(0, 7) == 0) ? 255 : $urandom_range(255, 0);
        mark_b = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(255, 0);
        events.push_back('{t: base + c, ctx: 100 + c, ecn: 1});
        events.push_back('{t: base + c + first, ctx: 100 + c, ecn: mark_a});
        events.push_back('{t: base + c + first + second, ctx: 100 + c, ecn: mark_b});
      end
      events.sort with (item.t);
      foreach (events[i]) begin
        now = events[i].t;
        push(ROP_PKT, events[i].ctx, ECN_W'(events[i].ecn), CAP_W'(events[i].ctx), 16'd100);
      end
      if (pending.size() > 256) begin
        while (pending.size() > 64) @(negedge clk);
      end
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic on few contexts: back-to-back forwarding, compressed time
  // with the issue hold, commands, double-bit errors and a reset
  // ---------------------------------------------------------------------------

  function automatic longint unsigned random_step();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 40) return $urandom_range(params.w_min / 8, 0);
    if (pick < 70) return $urandom_range(params.w_min, params.w_min / 8);
    if (pick < 92) return $urandom_range(params.w_max / 2, params.w_min);
    if (pick < 97) return $urandom_range(params.w_max, params.w_max / 2);
    return {$urandom, $urandom} % (64'(params.w_max) << 4);
  endfunction

  task automatic random_ops(int unsigned count, int unsigned contexts);
    op_t op;
    int unsigned ctx;
    int unsigned pick;
    for (int n = 0; n < count; n++) begin
      ctx  = 200 + $urandom_range(contexts - 1, 0);
      pick = $urandom_range(999, 0);
      if (pick < 15) begin
        push(ROP_OPEN, ctx);
      end else if (pick < 22) begin
        push(ROP_CLOSE, ctx);
      end else if (pick < 45) begin
        push(ROP_READ, ctx);
      end else if (pick < 65) begin
        push(ROP_SCRUB, ctx);
      end else if (pick < 70) begin
        push(ROP_NONE, ctx);
      end else if (pick < 73) begin
        op = '{default: '0};
        op.issue = '{
            op: ROP_PKT,
            ctx: CTX_W'(ctx),
            ecn: ECN_W'($urandom),
            cap8: CAP_W'($urandom),
            bytes: BYTES_W'($urandom_range(1500, 0)),
            t_ns: now
        };
        op.mem = '{recv_sbe: 1'b0, recv_dbe: 1'b1, recv_reset: 1'b1};
        op.fresh = '0;
        op.fresh.state.open = 1'b1;
        op.fresh.open_copy = 1'b1;
        op.fresh.win = params.w_init;
        pending.push_back(op);
      end else begin
        packet(ctx, ($urandom_range(3, 0) == 0) ? 0 : random_step(), ($urandom_range(2, 0
               ) == 0) ? 0 : $urandom_range(255, 0), ($urandom_range(3, 0
               ) == 0) ? 0 : $urandom_range(255, 1), ($urandom_range(19, 0
               ) == 0) ? 65535 : $urandom_range(1500, 0));
      end
      if ($urandom_range(30, 0) == 0) bubbles_wanted = $urandom_range(12, 1);
      while (pending.size() > 32) @(negedge clk);
    end
  endtask

  // The lane is reset between two falling edges. The operation then at the
  // write-back stage is lost with the others in flight.

  task automatic clear_front_end();
    flight.delete();
    errors_seen.delete();
    for (int k = R_FWD; k >= 1; k--) begin
      if (history_valid[k]) ram[history_ctx[k]] = history_row[k];
      history_valid[k] = 1'b0;
      recent_valid[k]  = 1'b0;
    end
    if (prior_valid) ram[prior_ctx] = prior_row;
    prior_valid = 1'b0;
    in_valid = 1'b0;
  endtask

  task automatic reset_in_traffic();
    repeat ($urandom_range(20, 5)) @(negedge clk);
    // An operation waits for the first cycle after reset.
    pending.delete();
    push(ROP_READ, 200);
    packet(200, 1, 4, 99, 300);
    reset_hold = 2;
    while (reset_hold > 0 || !rst_n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned sweep_windows;
    cs_param_t   p;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SWEEP=%d", sweep_windows)) sweep_windows = 24000;
    void'($urandom(seed));

    params = CS_PARAM_DEFAULT;
    model = new(params);
    in_valid = 1'b0;
    in_issue = '0;
    in_rrow = '0;
    in_mem = '0;
    in_match = '0;
    for (int k = 1; k <= R_FWD; k++) begin
      history_valid[k] = 1'b0;
      recent_valid[k] = 1'b0;
      history_row[k] = '0;
      history_ctx[k] = '0;
      recent[k] = '0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_onset();
    test_gap();
    test_close();
    test_early();
    test_bounds();
    test_min();
    test_ceiling_edge();
    test_rounding();
    test_errors();
    test_saturation();
    $display("directed cases done, %0d mismatches", mismatches);

    test_sweep(64'd1 << 20, sweep_windows);
    test_sweep(64'd45_000_017, sweep_windows);
    test_sweep((64'd1 << 32) + 64'd1234567, sweep_windows);
    $display("sweep done, %0d closes, %0d mismatches", model.closes, mismatches);

    p = CS_PARAM_DEFAULT;
    p.w_min = 33'd65536;
    p.w_max = 33'd4194304;
    p.w_init = 33'd262144;
    p.b_target = 20'd4000;
    p.gap_shift = 3'($urandom_range(7, 0));
    load(p);
    random_ops(20000, 2);
    reset_in_traffic();
    random_ops(20000, 1);
    p.w_min = 33'd1000000;
    p.w_max = 33'd2000000;
    p.gap_shift = 3'd0;
    load(p);
    random_ops(20000, 3);
    drain();

    $display("issued %0d operations, %0d held at issue", issued, holds);
    $display("closes %0d (early %0d), restarts %0d (gaps %0d), idle packets %0d", model.closes,
             model.early_closes, model.restarts, model.gaps, model.idles);
    $display("window floor %0d and ceiling %0d clamps", model.floor_hits, model.ceiling_hits);
    $display("packets behind a close: %0d within %0d issues, %0d held to exactly %0d",
             behind_close_near, I_R, behind_close_edge, I_R + 1);
    $display("worst ece error %f LSB against the exact quotient, %0d not the nearest integer",
             model.worst_ece, model.off_nearest);
    $display("worst window target error 2^%0.2f relative", $ln(model.worst_target) / $ln(2.0));

    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
