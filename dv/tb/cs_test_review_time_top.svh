// Elapsed times of 2^63 ns and more, which a signed sum of the stage-4 tests must not misread
class cs_test_review_time_top extends cs_test;

  localparam logic [T_W-1:0] HALF = 64'h8000_0000_0000_0000;

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_time_top";
  endfunction

  virtual task body();
    longint unsigned at;
    logic [T_W-1:0] t[1:4];

    // Every aggregate and receiver context seeded at T0
    for (int ctx = 1; ctx <= 4; ctx++) begin
      open_ok(ctx, MODE_MBECN, ctx);
      join_ok(ctx, ctx);
      env.send(ctx, ctx, 1500, T0);
      env.rx(ctx, 3, 137, 1500, T0);
    end
    settle();

    // Gaps of 2^63 - 1, 2^63, 2^63 + 1 and 2^63 + 2^62 ns with feedback behind, then a
    // second send and rx_pkt of each as credits allow, every stream in time order
    at = soon(6);
    for (int ctx = 1; ctx <= 4; ctx++) begin
      case (ctx)
        1: t[ctx] = T0 + HALF - 64'd1;
        2: t[ctx] = T0 + HALF;
        3: t[ctx] = T0 + HALF + 64'd1;
        default: t[ctx] = T0 + HALF + (HALF >> 1);
      endcase
      env.send(ctx, ctx, 1500, t[ctx], at + 64'(ctx));
      env.rx(ctx, 5, 137, 1500, t[ctx], at + 64'(ctx));
      env.fb(ctx, 100, 150, t[ctx] + 64'd1_000, at + 64'(ctx + 1));
    end
    for (int ctx = 1; ctx <= 4; ctx++) begin
      env.send(ctx, ctx, 1500, t[4] + 64'(2_000_000 + ctx));
      env.rx(ctx, 0, 137, 1500, t[4] + 64'(3_000_000 + ctx));
    end
    settle();
    for (int ctx = 1; ctx <= 4; ctx++) read_ctx(ctx);
  endtask

endclass
