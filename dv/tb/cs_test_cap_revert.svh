// Capacity older than 16 horizons: defaults while stale, the kept floor moved by the next code
class cs_test_cap_revert extends cs_test;

  typedef cs_test_staleness::law_row_t law_row_t;
  typedef cs_test_staleness::law_pick_t law_pick_t;

  cs_srow_t wb_row[int unsigned];
  law_row_t law[int unsigned];

  virtual function string name();
    return "cap_revert";
  endfunction

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  task watch_rows();
    forever begin
      @(posedge env.vif.clk);
      if (env.obs.wb_send_valid) wb_row[int'(env.obs.wb_send_ctx)] = env.obs.wb_send_row;
    end
  endtask

  function law_pick_t fb_event(int unsigned ctx, int unsigned ece, int unsigned cap8,
                               logic [T_W-1:0] t, output bit stepped);
    law_pick_t pick;
    law_row_t row;
    env.fb(ctx, ece, cap8, t);
    row = law[ctx];
    stepped = cs_test_staleness::law_event(row, env.sb.model.active, t, 0, '0, ECE_IN_W'(ece),
                                           CAP_W'(cap8), pick);
    law[ctx] = row;
    return pick;
  endfunction

  // Floor the rate law gives for a capacity code on a row holding floor r_min
  function logic [RATE_W-1:0] half_way(logic [RATE_W-1:0] r_min, int unsigned cap8);
    logic [127:0] target;
    cs_param_t p;
    p = env.sb.model.active;
    target = cs_test_staleness::law_decode(CAP_W'(cap8)) >> 5;
    if (target < 128'(p.r_min_def)) target = 128'(p.r_min_def);
    if (target > 128'(p.r_min_ceil)) target = 128'(p.r_min_ceil);
    return RATE_W'((128'(r_min) + (target << 16)) >> 1);
  endfunction

  // CTX_READ and the written row against the rate law
  task check_row(int unsigned ctx, string what);
    logic [RATE_W-1:0] r;
    cs_test_staleness::read_rate(env, ctx, r);
    if (r != law[ctx].r)
      tb_error($sformatf("%s: CTX_READ rate %s, the rate law gives %s", what,
                         cs_test_staleness::rate_text(r), cs_test_staleness::rate_text(law[ctx].r)));
    if (!wb_row.exists(ctx)) begin
      tb_error($sformatf("%s: no sender row written back", what));
      return;
    end
    if (wb_row[ctx].r != law[ctx].r || wb_row[ctx].r_min != law[ctx].r_min)
      tb_error($sformatf("%s: written rate %0d floor %0d, the rate law gives rate %0d floor %0d",
                         what, wb_row[ctx].r, wb_row[ctx].r_min, law[ctx].r, law[ctx].r_min));
  endtask

  // 16 horizons in ns, max(16 * 4 * b_target / r, 16 * fb_floor), in real arithmetic
  function real cap_horizon(logic [RATE_W-1:0] r);
    real by_rate;
    real floor_ns;
    by_rate = 64.0 * real'(env.sb.model.active.b_target) / (real'(r >> 16)) * 1.0e9;
    floor_ns = 16.0 * real'(env.sb.model.active.fb_floor);
    return (by_rate > floor_ns) ? by_rate : floor_ns;
  endfunction

  // A code at t, then feedback without one exactly at or one ns past 16 horizons, then a
  // new code 1 ms later
  task edge_probe(int unsigned ctx, logic [RATE_INT_W-1:0] rate, int unsigned cap8,
                  int unsigned new_cap8, bit past, ref logic [T_W-1:0] t);
    law_row_t prior;
    law_row_t fresh;
    law_row_t stale;
    law_pick_t pick;
    logic [T_W-1:0] age;
    logic [T_W-1:0] t_step;
    logic [RATE_W-1:0] kept;
    logic [RATE_W-1:0] r;
    bit stepped;
    string what;

    open_ok(ctx, MODE_MBECN, 0, rate);
    law[ctx] = cs_test_staleness::law_open(env.sb.model.active, MODE_MBECN, rate);
    age = cs_test_staleness::floor_ns(cap_horizon(law[ctx].r)) + (past ? 64'd1 : 64'd0);
    what = $sformatf("ctx %0d at %0d B/s, code %0d aged %0d ns (%s 16 horizons)", ctx, rate, cap8,
                     age, past ? "past" : "at");

    // The code moves the floor half way up
    t += 64'd1_000;
    void'(fb_event(ctx, 200, cap8, t, stepped));
    settle(20);
    kept = law[ctx].r_min;
    if (kept != half_way(RATE_W'(env.sb.model.active.r_min_def) << 16, cap8))
      tb_error($sformatf("%s: testbench floor %0d after the first code", what, kept));
    check_row(ctx, {what, ", after the code"});

    // Feedback without a code steps: derived or default floor and slope
    t_step = t + age;
    prior = law[ctx];
    pick = fb_event(ctx, 512, 0, t_step, stepped);
    settle(20);
    check_row(ctx, what);
    fresh = prior;
    fresh.tx_ece = 512;
    fresh.ss_done = 1;
    fresh.t_fb = t_step;
    fresh.t_cap = t_step;
    stale = fresh;
    stale.tx_cap = '0;
    void'(cs_test_staleness::law_step(fresh, env.sb.model.active, t_step, prior.t_ctrl));
    void'(cs_test_staleness::law_step(stale, env.sb.model.active, t_step, prior.t_ctrl));
    cs_test_staleness::read_rate(env, ctx, r);
    if (!stepped || pick.cap_stale != past)
      tb_error($sformatf("%s: testbench rate law stepped %0d with stale capacity %0d", what,
                         stepped, pick.cap_stale));
    if (fresh.r == stale.r)
      tb_error($sformatf("%s: derived and default floor give one rate, the case shows nothing",
                         what));
    if (r != (past ? stale.r : fresh.r))
      tb_error($sformatf("%s: rate %s, expected %s with the %s floor and slope", what,
                         cs_test_staleness::rate_text(r),
                         cs_test_staleness::rate_text(past ? stale.r : fresh.r),
                         past ? "default" : "derived"));
    if (wb_row.exists(ctx) && wb_row[ctx].r_min != kept)
      tb_error($sformatf("%s: floor written as %0d, the derived %0d must be kept", what,
                         wb_row[ctx].r_min, kept));
    $display("cap_revert: %s: rate %s -> %s (%s floor and slope)", what,
             cs_test_staleness::rate_text(prior.r), cs_test_staleness::rate_text(r),
             past ? "default" : "derived");

    // A fresh code moves the floor half way from the kept value, not from the default
    t = t_step + 64'd1_000_000;
    void'(fb_event(ctx, 100, new_cap8, t, stepped));
    settle(20);
    check_row(ctx, {what, ", after the new code"});
    if (law[ctx].r_min != half_way(kept, new_cap8))
      tb_error($sformatf("%s: testbench floor %0d after the new code", what, law[ctx].r_min));
    if (wb_row.exists(ctx) && wb_row[ctx].r_min == half_way(RATE_W'(env.sb.model.active.r_min_def)
                                                            << 16, new_cap8))
      tb_error($sformatf("%s: the new code moved the floor from the default", what));
  endtask

  // Feedback every 100 ms without a code, and sends between, until the code has been stale
  // for a while, then a fresh code
  task chain(int unsigned ctx, ref logic [T_W-1:0] t);
    law_pick_t pick;
    logic [RATE_W-1:0] r_in;
    logic [T_W-1:0] t_code;
    logic [T_W-1:0] t_send;
    logic [RATE_W-1:0] lowest;
    law_row_t row;
    bit stepped;
    int first_default;
    int steps;
    string what;

    open_ok(ctx, MODE_MBECN, 0, 38'd1 << 22);
    join_ok(ctx, 3000);
    law[ctx] = cs_test_staleness::law_open(env.sb.model.active, MODE_MBECN, 38'd1 << 22);
    t += 64'd1_000;
    t_code = t;
    void'(fb_event(ctx, 400, 100, t, stepped));
    settle(20);
    first_default = -1;
    steps = 0;
    lowest = '1;
    for (int i = 0; i < 56; i++) begin
      what = $sformatf("chain ctx %0d, step %0d, capacity %0d ms old", ctx, i,
                       (t + 64'd100_000_000 - t_code) / 1_000_000);
      t += 64'd100_000_000;
      r_in = law[ctx].r;
      pick = fb_event(ctx, 400, 0, t, stepped);
      steps += stepped;
      if (stepped && pick.defaults && first_default < 0) begin
        first_default = i;
        $display("cap_revert: chain: defaults from step %0d, capacity %0d ns old, horizon %0.0f ns",
                 i, t - t_code, cap_horizon(r_in));
      end
      if (stepped && pick.defaults != (real'(t - t_code) > cap_horizon(r_in)))
        tb_error($sformatf("%s: testbench staleness disagrees with the horizon", what));
      if (law[ctx].r < lowest) lowest = law[ctx].r;
      settle(20);
      if (i % 8 == 7) check_row(ctx, what);
      else if (wb_row.exists(ctx) && (wb_row[ctx].r != law[ctx].r || wb_row[ctx].r_min != law[ctx].r_min))
        tb_error($sformatf("%s: written rate %0d floor %0d, the rate law gives rate %0d floor %0d",
                           what, wb_row[ctx].r, wb_row[ctx].r_min, law[ctx].r, law[ctx].r_min));

      // A send half way to the next feedback steps too, with the ece still fresh
      if (i % 4 == 1) begin
        t_send = t + 64'd50_000_000;
        env.send(ctx, 3000, 1500, t_send);
        row = law[ctx];
        stepped = cs_test_staleness::law_event(row, env.sb.model.active, t_send, 1, '0, '0, '0,
                                               pick);
        law[ctx] = row;
        steps += stepped;
        settle(20);
        check_row(ctx, {what, ", send"});
      end
    end
    if (first_default < 0) tb_error("chain: the capacity code never went stale");
    if (lowest >= law[ctx].r_min)
      tb_error($sformatf("chain: the rate never fell below the derived floor %s while stale",
                         cs_test_staleness::rate_text(law[ctx].r_min)));
    $display("cap_revert: chain: lowest rate %s under the derived floor %s",
             cs_test_staleness::rate_text(lowest), cs_test_staleness::rate_text(law[ctx].r_min));

    // Fresh code after the stale stretch
    t += 64'd1_000_000;
    void'(fb_event(ctx, 400, 120, t, stepped));
    settle(20);
    check_row(ctx, "chain, fresh code");
    $display("cap_revert: chain of %0d steps, rate now %s, floor %s", steps,
             cs_test_staleness::rate_text(law[ctx].r), cs_test_staleness::rate_text(law[ctx].r_min));
  endtask

  virtual task body();
    logic [T_W-1:0] t;

    fork
      watch_rows();
    join_none
    t = T0;

    // Fast rows, where 16 * fb_floor is the horizon, and slow ones, where 16 * k_stale / r is
    edge_probe(120, 38'd1 << 24, 117, 137, 0, t);
    edge_probe(121, 38'd1 << 24, 117, 137, 1, t);
    edge_probe(122, 38'd1 << 16, 90, 137, 0, t);
    edge_probe(123, 38'd1 << 16, 90, 137, 1, t);
    chain(124, t);
  endtask

endclass
