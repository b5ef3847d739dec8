// Observations of one port in consecutive cycles: the hold, its counter and the credits
class cs_test_egress_same_port extends cs_test_egress_base;

  virtual function string name();
    return "egress_same_port";
  endfunction

  virtual task body();
    longint unsigned at;
    longint unsigned marked;
    logic [T_W-1:0] t_send;
    start();

    // Two of one port: the second is held once and answered a cycle late
    begin_phase();
    at = soon(6);
    observe(2, 40, 1500, 100, at);
    observe(2, 41, 1500, 100, at + 1);
    end_phase("pair", 1);
    check_latencies("pair", '{10, 11});

    // Three in a row: each waits for the one before, two held cycles
    begin_phase();
    at = soon(6);
    observe(2, 10, 1500, 100, at);
    observe(2, 900, 1500, 100, at + 1);
    observe(2, 12, 1500, 100, at + 2);
    end_phase("triple", 2);
    check_latencies("triple", '{10, 11, 12});

    // Another port behind a held pair waits its turn but is not held
    begin_phase();
    at = soon(6);
    observe(2, 20, 1500, 100, at);
    observe(2, 21, 1500, 100, at + 1);
    observe(7, 22, 1500, 100, at + 2);
    end_phase("pair then another port", 1);
    check_latencies("pair then another port", '{10, 11, 11});

    // A pair of each of two ports: the second of each is held
    begin_phase();
    at = soon(6);
    observe(2, 30, 1500, 100, at);
    observe(2, 31, 1500, 100, at + 1);
    observe(7, 32, 1500, 100, at + 2);
    observe(7, 33, 1500, 100, at + 3);
    end_phase("two pairs", 2);
    check_latencies("two pairs", '{10, 11, 11, 12});

    // A one-cycle gap after a held pair does not help the third, whose
    // predecessor issued in the cycle before its own first chance
    begin_phase();
    at = soon(6);
    observe(4, 50, 1500, 100, at);
    observe(4, 51, 1500, 100, at + 1);
    observe(4, 52, 1500, 100, at + 3);
    end_phase("pair then gap", 2);
    check_latencies("pair then gap", '{10, 11, 11});

    // One port with a one-cycle gap between observations is never held
    begin_phase();
    at = soon(6);
    for (int i = 0; i < 32; i++) observe(5, $urandom_range(1200), 1500, 300, at + 64'(2 * i));
    end_phase("one-cycle gaps", 0);
    check_spacing("one-cycle gaps", 32, 2);

    // Back to back at the full credit rate: the queue stays full, every
    // observation after the first is held once, and an answer comes every
    // second cycle. The credit checks of the pin interface see every credit.
    begin_phase();
    for (int i = 0; i < 64; i++) observe(2, $urandom_range(2000), $urandom_range(1500, 64), 200);
    end_phase("back to back", 63);
    check_spacing("back to back", 64, 2);

    // The same in compressed time, a fold at every observation
    begin_phase();
    for (int i = 0; i < 48; i++) observe(6, $urandom_range(1, 3), 1500 * 1000, 1_100_000);
    end_phase("back to back, folds", 47);
    check_spacing("back to back, folds", 48, 2);

    // A send every cycle while its port is observed back to back. Each send
    // sees the marks of the observations issued before its own cycle, so the
    // marks of held observations arrive late.
    open_ok(40, MODE_MBECN, 2);
    join_ok(40, 400);
    settle();
    begin_phase();
    marked = env.sb.n_marked_send;
    at = soon(6);
    t_send = t;
    observe(2, 200, 1500, 100, at);
    for (int i = 1; i < 16; i++) observe(2, 16 * i + 8, 1500, 100);
    for (int i = 0; i < 48; i++) begin
      t_send += 64'd1_000;
      env.send(40, 400, 200, t_send, at + 64'(i));
    end
    end_phase("sends behind held observations", 15);
    if (env.sb.n_marked_send == marked) tb_error("no send carried a first-hop mark");
  endtask

endclass
