// egress_obs: marks, enables, the capacity estimator and the MAX and MIN combine
class cs_test_smoke_egress extends cs_test;

  logic [DRAIN_W-1:0] drained[NUM_PORT_MAX];
  logic [T_W-1:0] t;

  virtual function string name();
    return "smoke_egress";
  endfunction

  function void observe(int unsigned port, int unsigned queued, int unsigned bytes,
                        int unsigned pkt_ecn, int unsigned pkt_cap8);
    drained[port] += DRAIN_W'(bytes);
    env.egress(port, queued, drained[port], pkt_ecn, pkt_cap8, t);
  endfunction

  // A backlogged port draining bytes every step
  task busy_period(int unsigned port, int unsigned steps, int unsigned step_ns, int unsigned bytes,
                   int unsigned queued, int unsigned empty_every = 0);
    for (int i = 0; i < steps; i++) begin
      int unsigned q = queued + $urandom_range(3);
      if (empty_every != 0 && i % empty_every == 0) q = 0;
      t += 64'(step_ns);
      observe(port, q, bytes, $urandom_range(40), $urandom_range(255));
    end
  endtask

  virtual task body();
    t = T0;
    foreach (drained[p]) drained[p] = DRAIN_W'($urandom);
    drained[5] = 48'hFFFF_FFFF_0000;

    // Marks across the range, saturating at 255
    for (int i = 0; i < 64; i++) begin
      int unsigned queued;
      case (i % 4)
        0: queued = $urandom_range(3);
        1: queued = $urandom_range(100);
        2: queued = $urandom_range(1100, 1000);
        default: queued = $urandom_range(65535);
      endcase
      t += 64'd1_000;
      observe(i % 8, queued, 0, $urandom_range(255), $urandom_range(255));
    end
    env.drain();

    // Enables per port, used from the observation after the write
    env.set_enables(8'h0F, 8'hF0);
    for (int i = 0; i < 32; i++) begin
      t += 64'd1_000;
      observe(i % 8, 50 + i, 0, i, 100 + i);
    end
    env.drain();
    env.set_enables(8'hFF, 8'hFF);

    // Busy periods: the estimate rises, is stamped, and decays
    busy_period(3, 400, 50_000, 1500, 30);
    busy_period(5, 300, 60_000, 1000, 20);
    busy_period(4, 300, 50_000, 1500, 10, 4);
    env.drain();
    busy_period(3, 200, 50_000, 700, 30);
    busy_period(3, 40, 400_000, 1500, 2);
    env.drain();

    // Back-to-back folds on one port, time compressed
    for (int i = 0; i < 60; i++) begin
      t += 64'd1_100_000;
      observe(6, 40, 30_000, 0, 200);
    end
    env.drain();

    // A gap past the estimator staleness reopens the window
    t += 64'd200_000_000;
    busy_period(3, 100, 50_000, 1500, 30);
    busy_period(6, 100, 50_000, 1500, 30);
    env.drain();

    // Stamping off for one busy port
    env.set_enables(8'hFF, 8'hF7);
    busy_period(3, 20, 50_000, 1500, 30);
    env.drain();
    env.set_enables(8'hFF, 8'hFF);
    busy_period(3, 20, 50_000, 1500, 30);
  endtask

endclass
