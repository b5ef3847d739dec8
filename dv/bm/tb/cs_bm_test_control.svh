// Resets, soft resets and CONFIG_APPLY

// Traffic on every input and port, with pauses, credits and backpressure on
// the request channels, that a reset or soft reset can cut into
class cs_bm_test_traffic extends cs_bm_test;

  // Lossless priorities on the first inputs and a credit input last, as many
  // as the buffer holds with a shared pool left
  function cs_bm_set mixed_set();
    int unsigned max_cells = cells_for(cfg.max_len);
    bit roomy = cfg.num_cell >= 4096;
    cs_bm_set s = pfc_set(roomy ? 8'b0000_0110 : 8'b0000_0010, 2 * max_cells + 16, 0,
                          roomy ? 8'h0F : 8'h01);
    s.headroom_min = 2 * max_cells;
    make_credit(s, cfg.num_input - 1, max_cells + (roomy ? 8 : 0));
    fit_thresholds(s, cfg.num_input - 1);
    return s;
  endfunction

  function void traffic(int unsigned per_input, int unsigned low = 64, int unsigned high = 3000);
    for (int n = 0; n < per_input; n++)
      for (int i = 0; i < cfg.num_input; i++)
        env.send(i, $urandom_range(cfg.num_prio - 1), $urandom_range(cfg.num_port - 1),
                 random_length(low, high));
  endfunction

endclass

// Reset in mid-traffic, then a register read in the first cycle after it and
// a cell in the first cycle an input holds a credit
class cs_bm_test_reset_traffic extends cs_bm_test_traffic;

  virtual function string name();
    return "reset_traffic";
  endfunction

  virtual task body();
    cs_bm_axi_txn read;
    longint unsigned rise;
    for (int round = 0; round < 3; round++) begin
      configure(mixed_set(), all_inputs());
      env.pfc_ready_pct = 70;
      env.credit_ready_pct = 70;
      for (int p = 0; p < cfg.num_port; p++) env.port[p].drain_per_1000 = 300;
      traffic(40);
      env.wait_cycles($urandom_range(1500, 500));
      if (env.sources_idle()) bm_error("reset_traffic: the traffic ended before the reset");

      // Reset cuts the traffic; the read waits for the first cycle after it
      for (int i = 0; i < NUM_INPUT_MAX; i++) env.source[i].packets.delete();
      read = new(0, REG_ID, '0);
      fork
        env.reset($urandom_range(8, 2));
      join_none
      while (env.vif.rst_n !== 1'b0) @(negedge env.vif.clk);
      env.axi.submit(read, 1);
      while (env.in_reset) @(posedge env.vif.clk);
      rise = env.cycle;
      while (!read.done) @(env.sampled);
      if (read.taken_cycle != 1)
        bm_error($sformatf("reset_traffic: a read presented in the first cycle after reset was taken in cycle %0d",
                           read.taken_cycle));
      if (read.data !== BM_ID || read.resp != RESP_OKAY)
        bm_error($sformatf("reset_traffic: ID read 0x%08h in the first cycle after reset", read.data));
      env.wait_init_done();
      env.pfc_ready_pct = 100;
      env.credit_ready_pct = 100;
      // A cell in the first cycle the input holds a credit
      env.send(0, 0, 0, 64);
      while (env.source[0].channel_credits == 0) @(env.sampled);
      rise = env.cycle;
      @(env.sampled);
      if (env.source[0].cells_presented != 1 || env.source[0].last_cycle != rise + 1)
        bm_error("reset_traffic: the first cell did not go in the cycle after the first credit");
      settle();
      env.final_check();
    end
  endtask

endclass

// Soft reset in mid-traffic, then a register read and a cell in the first
// cycle after init_done rises again, and the address check
class cs_bm_test_soft_reset_traffic extends cs_bm_test_traffic;

  virtual function string name();
    return "soft_reset_traffic";
  endfunction

  virtual task body();
    cs_bm_axi_txn read;
    int unsigned credit_input = cfg.num_input - 1;
    configure(mixed_set(), all_inputs());
    for (int round = 0; round < 3; round++) begin
      env.pfc_ready_pct = 70;
      for (int p = 0; p < cfg.num_port; p++) env.port[p].drain_per_1000 = 300;
      traffic(40);
      env.wait_cycles($urandom_range(1500, 500));
      if (env.sources_idle()) bm_error("soft_reset_traffic: the traffic ended before the soft reset");
      // The credit sender stops ahead of the soft reset; the others keep going
      env.source[credit_input].hold = 1;
      while (env.source[credit_input].current != null || env.source[credit_input].on_wire.size() != 0)
        @(env.sampled);
      env.wait_cycles(8);
      // The command goes without the status polls, which would hold the AXI master
      env.write_ok(REG_CMD, BCMD_SOFT_RESET);
      while (env.vif.init_done === 1'b1) @(env.sampled);
      // Cells wait in the input queues meanwhile: the first is taken in the
      // first cycle after the rise, and answered three cycles later
      while (env.vif.init_done !== 1'b1) @(env.sampled);
      read = new(0, REG_POOL_USE, '0);
      env.axi.submit(read, 1);
      env.wait_cycles(6);
      if (env.first_enq_after_rise == 0 || env.first_enq_after_rise > env.soft_rise + 4)
        bm_error($sformatf("soft_reset_traffic: init_done rose in cycle %0d, the first enq_rsp came in cycle %0d",
                           env.soft_rise, env.first_enq_after_rise));
      while (!read.done) @(env.sampled);
      if (read.taken_cycle != env.soft_rise + 1)
        bm_error($sformatf("soft_reset_traffic: a read presented in the first cycle after init_done rose was taken %0d cycles after it",
                           read.taken_cycle - env.soft_rise));
      env.read_check(REG_CMD_STATUS, BST_OK, 32'h1FF, "CMD_STATUS after SOFT_RESET");
      env.source[credit_input].hold = 0;
      env.pfc_ready_pct = 100;
      settle();
      env.final_check();
    end
    $display("soft_reset_traffic: %0d cells discarded up to the next sop after the soft resets, %0d of them on the credit input",
             env.model.reset_skipped, env.model.reset_skipped_credit);
    if (env.model.reset_skipped_credit == 0)
      bm_error("soft_reset_traffic: no cell of the credit input was discarded after a soft reset");
    address_check();
    env.final_check();
  endtask

endclass

// CONFIG_APPLY at the edges of each check, an unknown command, and the
// staged and active sets read back
class cs_bm_test_config_edges extends cs_bm_test;

  virtual function string name();
    return "config_edges";
  endfunction

  virtual function string size();
    return "full";
  endfunction

  task expect_status(cs_bm_set s, cs_bm_status_e expected, string what);
    logic [31:0] status;
    env.write_set(s);
    env.command(BCMD_CONFIG_APPLY, status);
    if (status[7:0] != expected)
      bm_error($sformatf("config_edges: %s gave status %0d, expected %s", what, status[7:0],
                         expected.name()));
  endtask

  virtual task body();
    logic [31:0] status;
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set base = pfc_set(8'b1000_0001, max_cells, 2);
    cs_bm_set s;
    int room;

    // Pools: exactly the buffer, then one cell over
    s = base.copy();
    room = s.shared_size();
    s.reserved[8] += room;
    s.t_h = 0;
    s.t_h_n = 0;
    s.hyst_pool = 0;
    s.hyst_input = 0;
    expect_status(s, BST_XON, "pools that fill the buffer with T_H_N 0");
    s.t_h_n = 1;
    s.t_h = 1;
    expect_status(s, BST_THRESHOLD, "pools that fill the buffer with T_H 1");
    s.t_h = 0;
    s.t_h_n = 0;
    s.reserved[8] += 1;
    expect_status(s, BST_POOLS, "pools one cell over the buffer");

    // Credits: a maximum packet and one less
    s = base.copy();
    make_credit(s, 2, max_cells);
    fit_thresholds(s, cfg.num_input - 1);
    expect_status(s, BST_OK, "credits of one maximum packet");
    s.credits[8*2+5] = max_cells - 1;
    expect_status(s, BST_CREDITS, "credits one cell short");

    // Headroom at HEADROOM_MIN and one below
    s = base.copy();
    s.headroom_min = max_cells;
    expect_status(s, BST_OK, "headroom at its minimum");
    s.headroom[8*3+7] = max_cells - 1;
    fit_thresholds(s, cfg.num_input);
    expect_status(s, BST_HEADROOM, "headroom one below its minimum");

    // Thresholds: T_H at S and one over, T_H_N at T_H and one over
    s = base.copy();
    s.t_h = s.shared_size();
    s.t_h_n = s.t_h;
    expect_status(s, BST_OK, "T_H at S and T_H_N at T_H");
    s.t_h_n = s.t_h + 1;
    expect_status(s, BST_THRESHOLD, "T_H_N above T_H");
    s.t_h_n = s.t_h;
    s.t_h = s.shared_size() + 1;
    expect_status(s, BST_THRESHOLD, "T_H above S");

    // Several checks at once: the status is that of the lowest bit
    s = base.copy();
    s.xon[0] = s.xoff[0] + 1;
    s.headroom[7] = 0;
    s.headroom_min = 1;
    expect_status(s, BST_XON, "XON and HEADROOM together");

    // Busy: an enabled input whose pools change
    s = base.copy();
    fit_thresholds(s, cfg.num_input);
    env.set_enable(8'h01);
    s.reserved[1] = s.reserved[1] + 1;
    fit_thresholds(s, cfg.num_input);
    expect_status(s, BST_BUSY, "pools of an enabled input");
    env.set_enable('0);
    expect_status(s, BST_OK, "the same set with the input disabled");

    // Unknown command
    env.write_ok(REG_CMD, 32'h77);
    env.command_status = BST_BAD_CMD;
    env.read_check(REG_CMD_STATUS, BST_BAD_CMD, 32'h1FF, "CMD_STATUS after an unknown command");
    env.command_busy = 0;

    env.check_sets();
    env.set_enable(all_inputs());
    for (int n = 0; n < 16; n++) env.send(n % cfg.num_input, n % cfg.num_prio, n % cfg.num_port, 64 * (n + 1));
    settle();
    env.final_check();
  endtask

endclass
