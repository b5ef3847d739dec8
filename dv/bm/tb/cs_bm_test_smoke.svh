// A few packets of every size class through every input and port
class cs_bm_test_smoke extends cs_bm_test;

  virtual function string name();
    return "smoke";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    for (int i = 0; i < cfg.num_input; i++)
      for (int n = 0; n < 4; n++)
        env.send(i, (i + n) % cfg.num_prio, (i + 2 * n) % cfg.num_port,
                 n == 0 ? 64 : n == 1 ? 128 : n == 2 ? 129 : cfg.max_len);
    settle();
    env.final_check();
    env.check_sets();
  endtask

endclass
