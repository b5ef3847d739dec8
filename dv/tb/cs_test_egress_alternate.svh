// Observations of different ports in consecutive cycles are never held
class cs_test_egress_alternate extends cs_test_egress_base;

  virtual function string name();
    return "egress_alternate";
  endfunction

  virtual task body();
    longint unsigned at;
    start();

    // A port may come back after one observation of another
    begin_phase();
    at = soon(6);
    observe(3, 70, 1500, 100, at);
    observe(0, 71, 1500, 100, at + 1);
    observe(3, 72, 1500, 100, at + 2);
    observe(0, 73, 1500, 100, at + 3);
    end_phase("ABAB", 0);
    check_latencies("ABAB", '{10, 10, 10, 10});

    // Two ports alternating at the full credit rate: one answer per cycle
    begin_phase();
    for (int i = 0; i < 64; i++) observe((i % 2 == 0) ? 1 : 6, $urandom_range(2000), 1500, 150);
    end_phase("two ports", 0);
    check_spacing("two ports", 64, 1);

    // Every port in turn
    begin_phase();
    for (int i = 0; i < 64; i++) observe(i % NUM_PORT_MAX, $urandom_range(2000), 1500, 150);
    end_phase("eight ports", 0);
    check_spacing("eight ports", 64, 1);

    // Alternating in compressed time, each port folding at every observation
    begin_phase();
    for (int i = 0; i < 64; i++)
      observe((i % 2 == 0) ? 4 : 5, $urandom_range(1, 3), 750_000, 550_000);
    end_phase("two ports, folds", 0);
    check_spacing("two ports, folds", 64, 1);
  endtask

endclass
