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
    int unsigned slack = 0;
    $display("%s: %0d cells taken, %0d sent, %0d lossy and %0d lossless packets dropped, %0d PFC requests repeated as refresh, admission window: %0d decided by the drop flag, %0d guessed",
             env.name, env.enq_count, env.deq_count, env.model.lossy_drops,
             env.model.lossless_drops, env.refreshes, env.model.window_ambiguous,
             env.model.window_guessed);
    foreach (env.model.acct.xoff_slack[k]) slack += env.model.acct.xoff_slack[k];
    if (env.model.stall_cuts != 0)
      $display("%s: %0d open packets ended as stalled, %0d of them appended at the bound, %0d sop decisions guessed, %0d XOFF rises either way",
               env.name, env.model.stall_cuts, env.model.stall_late, env.model.stall_guessed, slack);
    if (peer != null)
      $display("%s: %0d cells taken, %0d sent, %0d PFC requests repeated as refresh", peer.name,
               peer.enq_count, peer.deq_count, peer.refreshes);
  endfunction

  function int unsigned all_inputs();
    return (1 << cfg.num_input) - 1;
  endfunction

  task settle(longint unsigned limit = 200_000);
    env.drain(limit);
  endtask

  // Every input PFC, the given ones with the lossless priorities, each with headroom
  // cells and the given reserved cells, on the reset thresholds scaled to the pool
  function cs_bm_set pfc_set(logic [NUM_PRIO_MAX-1:0] lossless, int unsigned headroom,
                             int unsigned reserved = 0, logic [NUM_INPUT_MAX-1:0] inputs = '1);
    cs_bm_set s = new(cfg);
    int size;
    for (int i = 0; i < cfg.num_input; i++) begin
      s.lossless[i] = inputs[i] ? lossless & NUM_PRIO_MAX'((1 << cfg.num_prio) - 1) : '0;
      for (int p = 0; p < cfg.num_prio; p++) begin
        s.reserved[8*i+p] = reserved;
        s.headroom[8*i+p] = s.lossless[i][p] ? headroom : 0;
      end
    end
    size = s.shared_size();
    s.t_h = size;
    s.t_h_n = size / cfg.num_input;
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (s.in_range(k)) begin
        s.xoff[k] = s.t_h_n;
        s.xon[k] = s.t_h_n / 2;
      end
    return s;
  endfunction

  // Input i as a credit input with the given credits on every priority
  function void make_credit(cs_bm_set s, int unsigned i, int unsigned credits);
    s.credit_mode[i] = 1;
    s.lossless[i] = '0;
    for (int p = 0; p < cfg.num_prio; p++) begin
      s.reserved[8*i+p] = 0;
      s.headroom[8*i+p] = 0;
      s.credits[8*i+p] = credits;
    end
  endfunction

  // Thresholds follow the shared pool that the allocations leave
  function void fit_thresholds(cs_bm_set s, int unsigned pfc_inputs);
    int size = s.shared_size();
    s.t_h = size;
    s.t_h_n = size / (pfc_inputs == 0 ? 1 : pfc_inputs);
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (s.in_range(k)) begin
        s.xoff[k] = s.t_h_n;
        s.xon[k] = s.t_h_n / 2;
      end
  endfunction

  // Apply a set with every input disabled, then enable the given inputs and
  // let the sources of credit inputs keep count
  task configure(cs_bm_set s, logic [NUM_INPUT_MAX-1:0] enables);
    env.set_enable('0);
    env.apply(s);
    for (int i = 0; i < cfg.num_input; i++) env.source[i].credit_mode = s.credit_mode[i];
    env.set_enable(enables);
    env.wait_cycles(2 * cfg.num_prio + 8);
  endtask

  // Pause every queue of every port for as long as a pause runs, or end it
  function void pause_all(bit on);
    for (int p = 0; p < cfg.num_port; p++)
      env.pfc_rx(p, NUM_PRIO_MAX'((1 << cfg.num_prio) - 1), on ? 16'hFFFF : 0);
  endfunction

  // Every address comes back: with every queue paused, one-cell lossy
  // packets from every input fill the reset set's shared pool, which takes
  // every address but those held ahead by the inputs and the delay line. The
  // cell memory catches an address handed out twice, and the model every
  // admission that differs.
  task address_check();
    cs_bm_set s = new(cfg);
    int unsigned per_input = s.t_h_n + 4;
    configure(s, all_inputs());
    pause_all(1);
    env.wait_cycles(4);
    for (int n = 0; n < per_input; n++)
      for (int i = 0; i < cfg.num_input; i++) env.send(i, 0, n % cfg.num_port, 64);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(16);
    env.wait_cycles(64);
    env.model.settle();
    if (env.model.acct.pool != s.t_h_n * cfg.num_input)
      bm_error($sformatf("address check: the pool holds %0d cells, expected %0d", env.model.acct.pool,
                         s.t_h_n * cfg.num_input));
    $display("address check: %0d cells stored at once, %0d distinct addresses seen over the run",
             env.cellmem.stored(), env.cellmem.used_count);
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
  endtask

endclass
