// Base of the top-level tests
class cs_test;

  cs_env env;

  // Time base of the directed tests, 1 s after zero
  localparam logic [T_W-1:0] T0 = 64'd1_000_000_000;

  virtual function string name();
    return "base";
  endfunction

  // Tests that need indices above the configured counts run at the small size
  virtual function bit small_cfg();
    return 0;
  endfunction

  // Cycles the body may take after the init sweep
  virtual function longint unsigned budget();
    return 200_000;
  endfunction

  virtual task body();
  endtask

  function void bind_env(cs_env env);
    this.env = env;
  endfunction

  // Commands whose status must be OK
  task open_ok(int unsigned ctx, cs_mode_e mode, int unsigned port,
               logic [RATE_INT_W-1:0] rate = '0);
    cs_cmd_status_e st;
    env.ctx_open(ctx, mode, port, rate, st);
    if (st != CST_OK) tb_error($sformatf("CTX_OPEN of ctx %0d gave %s", ctx, st.name()));
  endtask

  task join_ok(int unsigned ctx, int unsigned flow);
    cs_cmd_status_e st;
    env.flow_join(ctx, flow, st);
    if (st != CST_OK) tb_error($sformatf("FLOW_JOIN of flow %0d to ctx %0d gave %s", flow, ctx, st.name()));
  endtask

  task close_ok(int unsigned ctx);
    cs_cmd_status_e st;
    env.ctx_close(ctx, st);
    if (st != CST_OK) tb_error($sformatf("CTX_CLOSE of ctx %0d gave %s", ctx, st.name()));
  endtask

  task read_ctx(int unsigned ctx);
    cs_cmd_status_e st;
    env.ctx_read(ctx, st);
  endtask

  // A cycle a few cycles ahead, for events that must meet in one cycle
  function longint unsigned soon(int unsigned ahead = 4);
    return env.cycle + ahead;
  endfunction

  // Wait until the environment is quiet (cs_env::quiet), then the margin
  task settle(int unsigned margin = 4);
    env.drain(margin);
  endtask

endclass
