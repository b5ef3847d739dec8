// PARAM_LOAD with every channel still sending through the quiesce
class cs_test_param_load_live extends cs_test;

  localparam int unsigned NUM_AGG = 4;
  localparam int unsigned NUM_LOADS = 12;
  localparam int unsigned NUM_CHANNEL = 4;

  bit running;
  logic [DRAIN_W-1:0] drained;

  // Per load: transfers taken while the request was high, and per channel
  // whether credits came back right after the request fell
  int unsigned taken_in_quiesce;
  int unsigned loads_with_late_events;
  int unsigned loads_with_return[NUM_CHANNEL];
  bit returned[NUM_CHANNEL];
  int unsigned since_fall;

  virtual function string name();
    return "param_load_live";
  endfunction

  virtual function longint unsigned budget();
    return 300_000;
  endfunction

  function logic [T_W-1:0] now_ns();
    return T0 + env.cycle * 64'd2_500;
  endfunction

  // Every channel kept busy, timestamps with the clock, never held
  task run_traffic();
    int unsigned i = 0;
    while (running) begin
      int unsigned a = $urandom_range(NUM_AGG - 1);
      if (env.send_src.items.size() < 3) env.send(80 + a, 880 + a, $urandom_range(1500, 64), now_ns());
      if (env.fb_src.items.size() < 3) env.fb(80 + a, $urandom_range(300), 137, now_ns());
      if (env.rx_src.items.size() < 3)
        env.rx(80 + a, $urandom_range(8), 137, $urandom_range(1500, 64), now_ns());
      if (env.egr_src.items.size() < 3) begin
        drained += DRAIN_W'($urandom_range(1500));
        env.egress(i % 8, $urandom_range(200), drained, 0, 137, now_ns());
      end
      i++;
      env.wait_cycles(1);
    end
  endtask

  // A credit released in the cycle before the request rises shows in the first
  // quiesced cycle. Later ones must wait until the request has fallen.
  task watch_quiesce();
    bit req_before = 0;
    bit [NUM_CHANNEL-1:0] credit;
    bit [NUM_CHANNEL-1:0] taken;
    forever begin
      @(env.sampled);
      credit = {env.vif.egr_credit, env.vif.rx_credit, env.vif.fb_credit, env.vif.send_credit};
      taken = {env.vif.egr_valid, env.vif.rx_valid, env.vif.fb_valid, env.vif.send_valid};
      if (req_before && credit != '0)
        tb_error($sformatf("credit pulse 0b%04b while a PARAM_LOAD quiesce holds credits", credit));
      if (env.obs.quiesce_req) taken_in_quiesce += $countones(taken);

      // Owed credits leave one per cycle per channel once the request falls
      if (req_before && !env.obs.quiesce_req) since_fall = 1;
      else if (since_fall != 0 && since_fall < 2 * env.cfg.queue_depth) since_fall++;
      else since_fall = 0;
      if (since_fall != 0) for (int c = 0; c < NUM_CHANNEL; c++) if (credit[c]) returned[c] = 1;
      req_before = env.obs.quiesce_req;
    end
  endtask

  virtual task body();
    cs_cmd_status_e st;
    logic [15:0] violations;
    cs_param_t sets[3];
    longint unsigned longest = 0;

    for (int a = 0; a < NUM_AGG; a++) begin
      open_ok(80 + a, MODE_MBECN, a);
      join_ok(80 + a, 880 + a);
    end

    // Sets that touch every lane
    sets[0] = CS_PARAM_DEFAULT;
    sets[1] = CS_PARAM_DEFAULT;
    sets[1].ctrl_interval = 32'd2_000_000;
    sets[1].q_shift = 4'd3;
    sets[1].b_target = 20'd12_000;
    sets[1].w_min = 33'd524_288;
    sets[2] = CS_PARAM_DEFAULT;
    sets[2].m_shift = 4'd7;
    sets[2].gap_shift = 3'd3;
    sets[2].est_pkts = 8'd8;
    sets[2].fold_spacing = 32'd200_000;
    drained = '0;
    foreach (loads_with_return[c]) loads_with_return[c] = 0;
    loads_with_late_events = 0;
    since_fall = 0;

    running = 1;
    fork
      run_traffic();
      watch_quiesce();
    join_none
    for (int i = 0; i < NUM_LOADS; i++) begin
      longint unsigned taken;
      env.wait_cycles($urandom_range(400, 50));
      env.write_params(sets[(i+1)%3]);
      taken_in_quiesce = 0;
      foreach (returned[c]) returned[c] = 0;
      env.param_load(st, violations);
      taken = env.cycle - env.load_taken_cycle;
      if (taken > longest) longest = taken;
      if (st != CST_OK) tb_error($sformatf("PARAM_LOAD %0d gave %s", i, st.name()));

      // The owed credits are back within a few cycles of the completion
      env.wait_cycles(2 * env.cfg.queue_depth);
      if (taken_in_quiesce != 0) loads_with_late_events++;
      foreach (returned[c]) if (returned[c]) loads_with_return[c]++;
    end
    running = 0;
    settle();

    $display("param_load_live: longest load %0d cycles including the status polls", longest);
    $display("param_load_live: %0d of %0d loads took events while quiescing, credits returned after %0d/%0d/%0d/%0d",
             loads_with_late_events, NUM_LOADS, loads_with_return[0], loads_with_return[1],
             loads_with_return[2], loads_with_return[3]);
    if (longest > 150) tb_error($sformatf("a PARAM_LOAD took %0d cycles", longest));

    // Traffic must really have met the quiesce, or the test proves nothing
    if (loads_with_late_events < NUM_LOADS / 2)
      tb_error($sformatf("only %0d loads took events while quiescing", loads_with_late_events));
    foreach (loads_with_return[c])
      if (loads_with_return[c] == 0) tb_error($sformatf("channel %0d never had credits held", c));

    env.check_params(REG_PARAM_ACTIVE, sets[NUM_LOADS%3], "active after the last load");
    for (int a = 0; a < NUM_AGG; a++) read_ctx(80 + a);
  endtask

endclass
