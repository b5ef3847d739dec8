// send_req and fb_in of one aggregate in one cycle: the feedback goes first
class cs_test_same_cycle_fb_send extends cs_test;

  virtual function string name();
    return "same_cycle_fb_send";
  endfunction

  virtual task body();
    int unsigned eces[4] = '{0, 64, 300, 8160};
    int unsigned caps[4] = '{0, 130, 137, 200};
    logic [T_W-1:0] t;
    logic [T_W-1:0] t_fb;
    longint unsigned at;

    open_ok(12, MODE_MBECN, 2);
    open_ok(13, MODE_FIXED, 3, 38'd5_000_000);
    join_ok(12, 200);
    join_ok(12, 201);
    join_ok(13, 202);
    t = T0;
    t_fb = T0;
    env.send(12, 200, 1500, t);
    env.send(13, 202, 1500, t);
    settle();

    // One pair per cycle slot, with the feedback just before, at, or just after the send
    for (int i = 0; i < 36; i++) begin
      logic [T_W-1:0] t_pair;
      t += (i % 3 == 0) ? 64'd1_100_000 : 64'd50_000;
      t_pair = t;
      case (i % 3)
        0: t_pair = t - 64'd100;
        1: t_pair = t;
        default: t_pair = t + 64'd100;
      endcase
      if (t_pair < t_fb) t_pair = t_fb;
      t_fb = t_pair;
      at = soon();
      env.fb(12, eces[i%4], caps[(i/4)%4], t_fb, at);
      env.send(12, 200 + i % 2, 1500, t, at);
      settle();
      if (i % 12 == 11) read_ctx(12);
    end

    // Pairs on different aggregates in one cycle
    for (int i = 0; i < 8; i++) begin
      t += 64'd1_100_000;
      t_fb = t;
      at = soon();
      env.fb(13, eces[i%4], 137, t_fb, at);
      env.send(12, 200, 1500, t, at);
      settle();
      at = soon();
      env.fb(12, eces[(i+1)%4], 137, t_fb, at);
      env.send(13, 202, 1500, t, at);
      settle();
    end

    // A regressed fb_in in the same cycle as a send: discarded, the send unaffected
    t += 64'd1_100_000;
    at = soon();
    env.fb(12, 500, 137, t_fb - 64'd1, at);
    env.send(12, 200, 1500, t, at);
    settle();

    // Pairs in consecutive cycles, no gap between them
    at = soon();
    for (int i = 0; i < 4; i++) begin
      t += 64'd1_000_000;
      t_fb = t;
      env.fb(12, eces[i], caps[i], t_fb, at + 64'(i));
      env.send(12, 200 + i % 2, 1500, t, at + 64'(i));
    end
    settle();
    read_ctx(12);
    read_ctx(13);
  endtask

endclass
