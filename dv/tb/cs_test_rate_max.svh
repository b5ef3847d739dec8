// Control steps that climb into r_max, in slow start and past it
class cs_test_rate_max extends cs_test;

  localparam int unsigned CTX = 41;
  localparam int unsigned FLOW = 941;

  // 1 MB/s, so slow start gets there in about 60 steps and the additive slope
  // in a few hundred
  localparam logic [RATE_INT_W-1:0] R_MAX = 38'd1 << 20;
  localparam logic [RATE_W-1:0] CEILING = RATE_W'(R_MAX) << RATE_FRAC_W;
  localparam int unsigned MAX_STEPS = 3000;

  logic [T_W-1:0] t;
  int unsigned steps;

  virtual function string name();
    return "rate_max";
  endfunction

  function logic [RATE_W-1:0] model_rate();
    return env.sb.model.srow(CTX).r;
  endfunction

  // One send a control interval after the last, so every send steps
  task step(int unsigned count);
    for (int i = 0; i < count; i++) begin
      t += 64'(env.sb.model.active.ctrl_interval);
      env.send(CTX, FLOW, 1500, t);
      steps++;
    end
    settle();
  endtask

  // Steps in batches until the model's rate sits at the ceiling
  task climb(string phase);
    int unsigned start = steps;
    while (model_rate() != CEILING && steps - start < MAX_STEPS) step(20);
    if (model_rate() != CEILING)
      tb_error($sformatf("%s: rate %0d after %0d steps, r_max not reached", phase,
                         model_rate() >> RATE_FRAC_W, steps - start));
    else $display("rate_max: %s reached r_max after at most %0d steps", phase, steps - start);

    // A few more steps above the ceiling, then CTX_READ against the model
    step(5);
    if (model_rate() != CEILING) tb_error($sformatf("%s: rate left r_max", phase));
    read_ctx(CTX);
    env.read_check(REG_RES_R_LO, CEILING[31:0], '1, {phase, ": r at r_max"});
    env.read_check(REG_RES_R_HI, 32'(CEILING[53:32]), 32'h003F_FFFF, {phase, ": r at r_max"});
  endtask

  virtual task body();
    cs_param_t p = CS_PARAM_DEFAULT;
    cs_cmd_status_e st;
    logic [15:0] violations;

    p.r_max = R_MAX;
    p.r_min_ceil = R_MAX >> 1;
    p.a_def = 38'd1 << 20;
    env.write_params(p);
    env.param_load(st, violations);
    if (st != CST_OK) tb_error($sformatf("PARAM_LOAD of the low ceiling gave %s", st.name()));

    open_ok(CTX, MODE_MBECN, 0);
    join_ok(CTX, FLOW);
    t = T0;
    steps = 0;

    // Slow start from r_seed, no signal at all
    step(1);
    climb("slow start");

    // A mark ends slow start and cuts, then the probe and the slope climb back
    t += 64'd100_000;
    env.fb(CTX, 256, 0, t);
    step(1);
    if (model_rate() >= CEILING) tb_error("the mark did not cut the rate");
    climb("congestion avoidance");
  endtask

endclass
