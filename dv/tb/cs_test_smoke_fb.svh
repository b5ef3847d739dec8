// fb_in driving the rate law, read back through CTX_READ and the row write-back
class cs_test_smoke_fb extends cs_test;

  virtual function string name();
    return "smoke_fb";
  endfunction

  virtual task body();
    int unsigned eces[16] = '{0, 96, 96, 200, 512, 8160, 0, 0, 32, 1, 700, 700, 64, 0, 4000, 0};
    int unsigned caps[16] = '{137, 140, 0, 120, 137, 137, 0, 0, 200, 60, 137, 1, 255, 0, 137, 90};
    logic [T_W-1:0] t;

    open_ok(5, MODE_MBECN, 1);
    open_ok(6, MODE_FIXED, 1, 38'd2_000_000);
    open_ok(7, MODE_NOP, 3);
    join_ok(5, 100);
    join_ok(5, 101);
    join_ok(6, 102);
    join_ok(7, 103);

    // Seed, then slow start over a few control intervals
    t = T0;
    env.send(5, 100, 1500, t);
    env.send(6, 102, 1500, t);
    env.send(7, 103, 1500, t);
    settle();
    for (int i = 0; i < 10; i++) begin
      t += 64'd1_100_000;
      env.send(5, 100 + i % 2, 1000, t);
    end
    settle();
    read_ctx(5);

    // Feedback a control interval apart, with sends between
    for (int i = 0; i < 16; i++) begin
      t += 64'd1_200_000;
      env.fb(5, eces[i], caps[i], t);
      env.fb(6, eces[i], caps[i], t);
      env.fb(7, eces[i], caps[i], t);
      env.send(5, 100 + i % 2, 1500, t + 64'd500_000);
      if (i % 4 == 3) begin
        settle();
        read_ctx(5);
        read_ctx(6);
        read_ctx(7);
      end
    end
    t += 64'd500_000;

    // Feedback closer than the control interval only records
    for (int i = 0; i < 12; i++) begin
      t += 64'd200_000;
      env.fb(5, 64 * i, 137, t);
    end
    settle();
    read_ctx(5);

    // Back-to-back feedback in consecutive cycles, time compressed
    for (int i = 0; i < 8; i++) begin
      t += 64'd1_000_000;
      env.fb(5, 32 * i, 130 + i, t);
    end
    settle();
    read_ctx(5);

    // Signals age out past the staleness horizon
    t += 64'd400_000_000;
    env.send(5, 100, 1500, t);
    t += 64'd2_000_000;
    env.fb(5, 0, 0, t);
    t += 64'd2_000_000;
    env.send(5, 101, 1500, t);
    settle();
    read_ctx(5);

    // Capacity older than 16 horizons reverts the floor and slope
    t += 64'd5_000_000_000;
    env.send(5, 100, 1500, t);
    t += 64'd1_500_000;
    env.send(5, 100, 1500, t);
    settle();
    read_ctx(5);
    read_ctx(6);
    read_ctx(7);
  endtask

endclass
