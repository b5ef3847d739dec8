// PARAM_LOAD with every queue full and scrubbing going on
class cs_test_param_load_traffic extends cs_test;

  localparam int unsigned NUM_AGG = 4;
  bit running;
  logic [DRAIN_W-1:0] drained;

  virtual function string name();
    return "param_load_traffic";
  endfunction

  virtual function longint unsigned budget();
    return 300_000;
  endfunction

  function logic [T_W-1:0] now_ns();
    return T0 + env.cycle * 64'd2_500;
  endfunction

  // Every channel kept full, timestamps with the clock
  task run_traffic();
    int unsigned i = 0;
    while (running) begin
      int unsigned a = $urandom_range(NUM_AGG - 1);
      if (env.send_src.items.size() < 2) env.send(70 + a, 800 + a, $urandom_range(1500, 64), now_ns());
      if (env.fb_src.items.size() < 2) env.fb(70 + a, $urandom_range(300), 137, now_ns());
      if (env.rx_src.items.size() < 2)
        env.rx(70 + a, $urandom_range(8), 137, $urandom_range(1500, 64), now_ns());
      if (env.egr_src.items.size() < 2) begin
        drained += DRAIN_W'($urandom_range(1500));
        env.egress(i % 8, $urandom_range(200), drained, 0, 137, now_ns());
      end
      i++;
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    cs_cmd_status_e st;
    logic [15:0] violations;
    cs_param_t sets[3];
    longint unsigned longest = 0;

    for (int a = 0; a < NUM_AGG; a++) begin
      open_ok(70 + a, MODE_MBECN, a);
      join_ok(70 + a, 800 + a);
    end
    sets[0] = CS_PARAM_DEFAULT;
    sets[1] = CS_PARAM_DEFAULT;
    sets[1].ctrl_interval = 32'd2_000_000;
    sets[1].q_shift = 4'd3;
    sets[1].b_target = 20'd12_000;
    sets[2] = CS_PARAM_DEFAULT;
    sets[2].m_shift = 4'd7;
    sets[2].est_pkts = 8'd8;
    sets[2].fold_spacing = 32'd200_000;
    drained = '0;

    running = 1;
    env.hold_on_load = 1;
    fork
      run_traffic();
    join_none
    for (int i = 0; i < 12; i++) begin
      longint unsigned taken;
      env.wait_cycles($urandom_range(400, 50));
      env.write_params(sets[(i+1)%3]);
      env.param_load(st, violations);
      taken = env.cycle - env.load_taken_cycle;
      if (taken > longest) longest = taken;
      if (st != CST_OK) tb_error($sformatf("PARAM_LOAD %0d gave %s", i, st.name()));
      env.hold_sources(0);
    end
    running = 0;
    env.hold_on_load = 0;
    settle();

    // From the write of CMD to the read that saw it done, polling included
    $display("param_load_traffic: longest load %0d cycles including the status polls", longest);
    if (longest > 150) tb_error($sformatf("a PARAM_LOAD took %0d cycles", longest));
    env.check_params(REG_PARAM_ACTIVE, sets[12%3], "active after the last load");
  endtask

endclass
