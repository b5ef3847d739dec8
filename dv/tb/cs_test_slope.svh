// Additive slope from the capacity code, below and above the default slope, and without a code
class cs_test_slope extends cs_test;

  localparam logic [T_W-1:0] STEP_NS = 64'd2_000_000;
  localparam int unsigned STEPS = 6;

  cs_srow_t wb_row[int unsigned];

  virtual function string name();
    return "slope";
  endfunction

  task settle_lanes(int unsigned margin = 20);
    do begin
      @(posedge env.vif.clk);
      #0.1;
    end while (!(env.sources_idle() && env.axi.idle() && env.sb.idle()));
    env.wait_cycles(margin);
  endtask

  task watch_rows();
    forever begin
      @(posedge env.vif.clk);
      if (env.obs.wb_send_valid) wb_row[int'(env.obs.wb_send_ctx)] = env.obs.wb_send_row;
    end
  endtask

  // One aggregate: an ece to end slow start, then feedback without marks every 2 ms, so each
  // step grows the rate by the probe and the additive slope only
  task probe(int unsigned ctx, logic [RATE_INT_W-1:0] rate, int unsigned cap8,
             ref logic [T_W-1:0] t);
    cs_param_t p;
    cs_srow_t prior;
    cs_srow_t next;
    logic [RATE_W-1:0] r;
    real r_in;
    real r_out;
    real dt_s;
    real a_law;
    real a_other;
    real want;
    real other;
    real tolerance;
    string what;

    p = env.sb.model.active;
    open_ok(ctx, MODE_MBECN, 0, rate);
    t += 64'd1_000;
    env.fb(ctx, 64, cap8, t);
    settle_lanes();

    for (int step = 0; step < STEPS; step++) begin
      what = $sformatf("ctx %0d, code %0d, step %0d", ctx, cap8, step);
      prior = env.sb.model.srow(ctx);
      t += STEP_NS;
      env.fb(ctx, 0, cap8, t);
      settle_lanes();
      next = env.sb.model.srow(ctx);

      // The design against the model, bit for bit
      cs_test_staleness::read_rate(env, ctx, r);
      if (r != next.r)
        tb_error($sformatf("%s: CTX_READ rate %s, the model gives %s", what,
                           cs_test_staleness::rate_text(r), cs_test_staleness::rate_text(next.r)));
      if (!wb_row.exists(ctx)) tb_error($sformatf("%s: no sender row written back", what));
      else if (wb_row[ctx].r != next.r || wb_row[ctx].r_min != next.r_min)
        tb_error($sformatf("%s: written rate %0d floor %0d, the model gives rate %0d floor %0d",
                           what, wb_row[ctx].r, wb_row[ctx].r_min, next.r, next.r_min));

      // The model against section 5 in real arithmetic: r + r dt / T_probe + a dt with
      // a = r_min while a code is live and a_def without one
      dt_s = real'(STEP_NS) / 1.0e9;
      r_in = real'(prior.r) / 65536.0;
      r_out = real'(next.r) / 65536.0;
      // The other reading is the default slope with a code (max(r_min, a_def) below it, a
      // code ignored above it), and the floor as slope without one.
      a_law = (cap8 != 0) ? real'(next.r_min) / 65536.0 : real'(p.a_def);
      a_other = (cap8 != 0) ? real'(p.a_def) : real'(next.r_min) / 65536.0;
      want = r_in * (1.0 + dt_s * 1.0e9 / real'(p.t_probe)) + a_law * dt_s;
      other = r_in * (1.0 + dt_s * 1.0e9 / real'(p.t_probe)) + a_other * dt_s;
      tolerance = 1.0e-3 * r_in * dt_s * 1.0e9 / real'(p.t_probe) + 1.0;
      if (r_out - want > tolerance || want - r_out > tolerance)
        tb_error($sformatf("%s: rate %0.3f B/s after %0.3f B/s, section 5 gives %0.3f with a = %0.1f",
                           what, r_out, r_in, want, a_law));
      if (other - want < 2.0 * tolerance && want - other < 2.0 * tolerance)
        tb_error($sformatf("%s: a = %0.1f and %0.1f give one rate, the case shows nothing", what,
                           a_law, a_other));
      if (next.t_ctrl != t) tb_error($sformatf("%s: no control step ran", what));
      if (step == STEPS - 1)
        $display("slope: ctx %0d, code %0d: floor %0.1f B/s, a = %0.1f B/s^2, rate %0.1f -> %0.1f B/s",
                 ctx, cap8, real'(next.r_min) / 65536.0, a_law, r_in, r_out);
    end

    // Where the code gives a slope under the default, the step must not take the default
    if (cap8 != 0 && (cs_test_staleness::law_decode(CAP_W'(cap8)) >> 5) < 128'(p.a_def)
        && real'(env.sb.model.srow(ctx).r_min) / 65536.0 >= real'(p.a_def))
      tb_error($sformatf("ctx %0d: floor did not settle under the default slope", ctx));
  endtask

  virtual task body();
    logic [T_W-1:0] t;

    fork
      watch_rows();
    join_none
    t = T0;

    // 10 Mbit/s (code 81): a near 39,000, under 2^16. 2^25 B/s (code 100): a near 2^20.
    probe(130, 38'd1 << 20, 81, t);
    probe(131, 38'd1 << 24, 100, t);
    probe(132, 38'd1 << 20, 0, t);
  endtask

endclass
