// Base of the top-level tests
class cs_bm_test;

  cs_bm_env env;
  cs_bm_env peer;
  cs_bm_cfg_t cfg;

  virtual function string name();
    return "base";
  endfunction

  // full, layout, small, pair, or any
  virtual function string size();
    return "any";
  endfunction

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  virtual function bit expects_watchdog();
    return 0;
  endfunction

  virtual task body();
  endtask

  function void bind_env(cs_bm_env env, cs_bm_env peer);
    this.env = env;
    this.peer = peer;
    cfg = env.cfg;
  endfunction

  // Figures of the run
  virtual function void report();
    $display("%s: %0d cells taken, %0d sent, %0d lossy and %0d lossless packets dropped, admission window: %0d decided by the drop flag, %0d guessed",
             env.name, env.enq_count, env.deq_count, env.model.lossy_drops,
             env.model.lossless_drops, env.model.window_ambiguous, env.model.window_guessed);
  endfunction

  // A set that keeps the reset values but for the changes a test makes
  function cs_bm_set current_set();
    return env.model.active.copy();
  endfunction

  function int unsigned all_inputs();
    return (1 << cfg.num_input) - 1;
  endfunction

  // Random packets of the given lengths from one input
  function void random_packets(int unsigned input_idx, int unsigned count, int unsigned low,
                               int unsigned high, logic [NUM_PRIO_MAX-1:0] prios,
                               logic [NUM_PORT_MAX-1:0] ports);
    for (int n = 0; n < count; n++) begin
      int unsigned prio;
      int unsigned port;
      do prio = $urandom_range(cfg.num_prio - 1); while (!prios[prio]);
      do port = $urandom_range(cfg.num_port - 1); while (!ports[port]);
      env.send(input_idx, prio, port, random_length(low, high));
    end
  endfunction

  task settle(longint unsigned limit = 200_000);
    env.drain(limit);
  endtask

endclass
