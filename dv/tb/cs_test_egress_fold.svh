// Held observations across fold boundaries in compressed time, against the model
class cs_test_egress_fold extends cs_test_egress_base;

  virtual function string name();
    return "egress_fold";
  endfunction

  virtual task body();
    longint unsigned stamped;
    int unsigned port;
    int unsigned steps[6] = '{50, 400_000, 999_999, 1_000_000, 1_000_001, 1_300_000};
    start();

    // Pairs of two busy ports at the full credit rate. The second of each
    // pair is held, and every pair of one port starts a new fold.
    begin_phase();
    stamped = env.sb.n_egr_stamped;
    for (int i = 0; i < 96; i++)
      observe((i % 4 < 2) ? 3 : 4, $urandom_range(1, 3), $urandom_range(900_000, 300_000), 600_000);
    end_phase("pairs", 48);
    if (env.sb.n_egr_stamped == stamped)
      tb_error("pairs: no egress_rsp carried a capacity code, so no window closed");

    // Three ports at random, the same port again two times in three, with
    // steps on both sides of the fold spacing and some empty queues
    begin_phase();
    port = 3;
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(1)) port = 3 + $urandom_range(2);
      observe(port, ($urandom_range(9) == 0) ? 0 : $urandom_range(1, 6), $urandom_range(
              1_200_000, 100_000), steps[$urandom_range(5)]);
    end
    end_phase("random ports");
    if (env.sb.egr_holds == hold_predicted) tb_error("random ports: no observation was held");

    // A gap past the estimator staleness, then one port back to back
    t += 64'd200_000_000;
    begin_phase();
    for (int i = 0; i < 20; i++) observe(5, 2, 1_000_000, 1_000_000);
    end_phase("after a stale gap", 19);
    check_spacing("after a stale gap", 20, 2);
  endtask

endclass
