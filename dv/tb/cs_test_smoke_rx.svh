// rx_pkt streams: onset, window close, early close, gap restart, window MIN of cap8
class cs_test_smoke_rx extends cs_test;

  virtual function string name();
    return "smoke_rx";
  endfunction

  virtual task body();
    int unsigned caps[6] = '{0, 120, 137, 140, 255, 1};
    logic [T_W-1:0] t;

    open_ok(9, MODE_MBECN, 0);
    open_ok(10, MODE_MBECN, 1);
    open_ok(11, MODE_NOP, 2);
    t = T0;

    // Unmarked packets on an idle estimate only move the last arrival
    for (int i = 0; i < 3; i++) begin
      t += 64'd10_000;
      env.rx(9, 0, 137, 1000, t);
    end

    // Onset, on an idle estimate
    t += 64'd10_000;
    env.rx(9, 3, 137, 1000, t);
    env.rx(10, 7, 100, 1000, t);
    settle();
    read_ctx(9);

    // Fast stream: closes early at twice the target bytes
    for (int i = 0; i < 80; i++) begin
      t += 64'd100_000;
      env.rx(9, $urandom_range(8), caps[$urandom_range(5)], 1000, t);
      env.rx(10, (i % 5 == 0) ? 0 : 20, caps[i%6], 1500, t + 64'd3);
    end
    settle();
    read_ctx(9);
    read_ctx(10);

    // Slow stream: closes when the window has elapsed
    for (int i = 0; i < 90; i++) begin
      t += 64'd2_000_000;
      env.rx(9, $urandom_range(3), caps[$urandom_range(5)], 64, t);
    end
    settle();
    read_ctx(9);

    // A run of unmarked packets brings the estimate to zero, then onset again
    for (int i = 0; i < 60; i++) begin
      t += 64'd100_000;
      env.rx(9, 0, 137, 1000, t);
    end
    settle();
    t += 64'd100_000;
    env.rx(9, 9, 140, 1000, t);
    settle();

    // Gap longer than four windows restarts with the raw sample
    t += 64'd2_000_000_000;
    env.rx(9, 5, 90, 1000, t);
    env.rx(10, 0, 90, 1000, t);
    t += 64'd100_000;
    env.rx(9, 5, 90, 1000, t);
    settle();
    read_ctx(9);
    read_ctx(10);

    // Back-to-back packets of one context in consecutive cycles, compressed time
    for (int i = 0; i < 40; i++) begin
      t += 64'd1_100_000;
      env.rx(10, 4 + i % 3, 137, 9000, t);
    end
    settle();

    // Closed and NOP receiver contexts
    close_ok(10);
    t += 64'd100_000;
    env.rx(10, 3, 137, 1000, t);
    env.rx(11, 3, 137, 1000, t);
    settle();
    read_ctx(10);
    read_ctx(11);
  endtask

endclass
