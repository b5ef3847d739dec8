// Sends on MBECN, FIXED and NOP aggregates
class cs_test_smoke_send extends cs_test;

  virtual function string name();
    return "smoke_send";
  endfunction

  virtual task body();
    int unsigned ctxs[3];
    cs_mode_e modes[3] = '{MODE_MBECN, MODE_FIXED, MODE_NOP};
    int unsigned flows[3][3];
    logic [T_W-1:0] t;

    // The last row of each RAM, and the same indices as at full size where they fit
    ctxs = '{37, 1000 % env.cfg.num_ctx, env.cfg.num_ctx - 1};
    flows = '{'{912, 913, 914}, '{0, env.cfg.num_flow - 1, 5000 % env.cfg.num_flow}, '{77, 78, 79}};

    open_ok(ctxs[0], MODE_MBECN, 2, 0);
    open_ok(ctxs[1], MODE_FIXED, 5, 38'd1_000_000);
    open_ok(ctxs[2], MODE_NOP, 7, 0);
    for (int c = 0; c < 3; c++) for (int f = 0; f < 3; f++) join_ok(ctxs[c], flows[c][f]);

    // One send per aggregate first, which seeds its timestamps
    t = T0;
    for (int c = 0; c < 3; c++) env.send(ctxs[c], flows[c][0], 1500, t);
    settle();

    // Mixed stream, some same-time bursts on one aggregate
    for (int i = 0; i < 300; i++) begin
      int unsigned c = $urandom_range(2);
      int unsigned f = $urandom_range(2);
      if ($urandom_range(3) != 0) t += 64'($urandom_range(5000));
      env.send(ctxs[c], flows[c][f], $urandom_range(1500, 64), t);
      if (i % 100 == 99) begin
        settle();
        for (int k = 0; k < 3; k++) read_ctx(ctxs[k]);
      end
    end
    settle();

    // A long pause, then a burst on one flow and one on all flows
    t += 64'd3_000_000;
    for (int i = 0; i < 12; i++) env.send(ctxs[0], flows[0][0], 1500, t);
    for (int i = 0; i < 12; i++) env.send(ctxs[0], flows[0][i%3], 1000, t + 64'(i));
    settle();
    for (int k = 0; k < 3; k++) read_ctx(ctxs[k]);
  endtask

endclass
