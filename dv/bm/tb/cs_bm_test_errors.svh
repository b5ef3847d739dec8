// One test per row of the interface's error table

// Lossy drop: counted in DROPPED, not logged
class cs_bm_test_err_lossy extends cs_bm_test;

  virtual function string name();
    return "err_lossy";
  endfunction

  virtual task body();
    cs_bm_set s = new(cfg);
    s.t_h = 100;
    s.t_h_n = 50;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) if (s.in_range(k)) begin
      s.xoff[k] = 50;
      s.xon[k] = 25;
    end
    configure(s, all_inputs());
    pause_all(1);
    env.wait_cycles(4);
    for (int n = 0; n < 16; n++) env.send(n % 2, 0, 1, 1024);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    if (env.model.lossy_drops == 0) bm_error("err_lossy: nothing was dropped");
    env.check_counters();
    env.check_log();
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Headroom overflow: a link partner that ignores PFC overruns the headroom
class cs_bm_test_err_headroom extends cs_bm_test;

  virtual function string name();
    return "err_headroom";
  endfunction

  virtual task body();
    cs_bm_set s = pfc_set(8'b0000_0010, cells_for(cfg.max_len), 0, 8'h04);
    s.t_h_n = 40;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) if (s.in_range(k)) begin
      s.xoff[k] = 40;
      s.xon[k] = 20;
    end
    configure(s, all_inputs());
    env.write_ok(REG_IRQ_ENABLE, 32'h7);
    env.source[2].ignore_pfc = 1;
    pause_all(1);
    env.wait_cycles(4);
    for (int n = 0; n < 10; n++) env.send(2, 1, 4, 2048);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    $display("err_headroom: %0d PFC requests taken, %0d packets started against XOFF, %0d headroom overflows",
             env.pfc_taken_count[2], env.source[2].started_against_pfc, env.model.headroom_ovf[2]);
    if (env.source[2].started_against_pfc == 0)
      bm_error("err_headroom: the partner started no packet while told XOFF");
    if (env.model.headroom_ovf[2] == 0) bm_error("err_headroom: no headroom overflow");
    if (env.vif.irq !== 1'b1) bm_error("err_headroom: irq_o low after a logged error");
    env.check_counters();
    env.check_log();
    env.write_ok(REG_IRQ_STATUS, 32'h1);
    env.check_register(REG_IRQ_STATUS);

    // The partner obeys again, so the XON at the end reaches it
    env.source[2].ignore_pfc = 0;
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Credit violation: a sender starts a packet without the credits for it
class cs_bm_test_err_credit extends cs_bm_test;

  virtual function string name();
    return "err_credit";
  endfunction

  virtual task body();
    cs_bm_send item;
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = pfc_set('0, 0);
    make_credit(s, 3, max_cells);
    fit_thresholds(s, cfg.num_input - 1);
    configure(s, all_inputs());
    env.source[3].credit_slack = 2 * max_cells;
    pause_all(1);
    env.wait_cycles(4);
    env.send(3, 1, 2, cfg.max_len - 1000);
    item = env.packet(3, 1, 2, 2000);
    item.ignore_credits = 1;
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    if (env.model.credit_viol[3] != 1) bm_error("err_credit: no credit violation");
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Every kind of malformed sequence on one input, each logged with its kind
class cs_bm_test_err_malformed extends cs_bm_test;

  virtual function string name();
    return "err_malformed";
  endfunction

  virtual task body();
    cs_bm_send item;
    int unsigned bad_lengths[$] = '{0, MIN_LEN - 1, cfg.max_len + 1};
    cs_bm_set s = new(cfg);
    s.t_h = 20;
    s.t_h_n = 20;
    configure(s, all_inputs());
    // A cell without sop
    item = env.packet(1, 2, 3, 500);
    item.cells = 1;
    item.sop_first = 0;
    // Lengths out of range, each on one cell, and a length out of range on
    // three cells; the input then discards up to the next sop, so the cell
    // without sop behind them is not counted again
    foreach (bad_lengths[n]) begin
      item = env.packet(1, 2, 3, bad_lengths[n]);
      item.cells = 1;
    end
    item = env.packet(1, 2, 3, 20);
    item.cells = 3;
    item = env.packet(1, 2, 3, 500);
    item.cells = 1;
    item.sop_first = 0;
    env.send(1, 2, 3, cfg.max_len);
    // Cut and long
    item = env.packet(1, 2, 3, 1000);
    item.cells = 3;
    item = env.packet(1, 2, 3, 300);
    item.cells = 4;
    // A sop inside a stored packet and inside a dropped one
    item = env.packet(1, 2, 3, 1000);
    item.cells = 2;
    item.eop_last = 0;
    env.send(1, 2, 3, 200);
    env.send(1, 2, 3, 200);
    settle();
    pause_all(1);
    env.wait_cycles(4);
    env.send(1, 0, 3, 1000);
    env.send(1, 0, 3, 1000);
    item = env.packet(1, 0, 3, 4000);
    item.cells = 2;
    item.eop_last = 0;
    env.send(1, 0, 3, 200);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(40);
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// A packet cut at its sop cell stores one cell, and the cells it did not
// store go back in the same step, so they must not raise XOFF on the way
class cs_bm_test_err_cut_xoff extends cs_bm_test;

  virtual function string name();
    return "err_cut_xoff";
  endfunction

  virtual task body();
    cs_bm_send item;
    int unsigned limit = 20;
    cs_bm_set s = pfc_set(8'b0000_0010, cells_for(cfg.max_len));
    s.t_h_n = limit;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) if (s.in_range(k)) begin
      s.xoff[k] = limit;
      s.xon[k] = limit / 2;
    end
    configure(s, all_inputs());
    pause_all(1);
    env.wait_cycles(4);

    // Priority 0 is lossy; priority 1 of the same input watches T_H_N
    item = env.packet(0, 0, 2, limit * CELL_BYTES);
    item.cells = 1;
    env.send(0, 0, 2, 64);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    if (env.pfc_taken_count[0] != 0)
      bm_error($sformatf("err_cut_xoff: %0d PFC requests of input 0 for a packet cut at its sop",
                         env.pfc_taken_count[0]));
    env.check_counters();
    env.check_log();
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Index out of range needs the small size, where priorities and ports stop at 2
class cs_bm_test_err_index extends cs_bm_test;

  virtual function string name();
    return "err_index";
  endfunction

  virtual function string size();
    return "small";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    env.send(0, 2, 0, 128);
    env.send(0, 0, 3, 128);
    env.send(1, 7, 7, 64);
    env.send(0, 1, 1, 128);
    env.send(1, 1, 0, 256);
    settle();
    env.final_check();
  endtask

endclass

// The log holds log_depth entries; further errors count in LOG_DROPPED
class cs_bm_test_err_log_full extends cs_bm_test;

  virtual function string name();
    return "err_log_full";
  endfunction

  virtual function string size();
    return "small";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    env.write_ok(REG_IRQ_ENABLE, 32'h2);
    for (int n = 0; n < cfg.log_depth + 3; n++) env.send(n % 2, 0, 1, 0);
    // Out of range on one cell each
    settle();
    if (env.vif.irq !== 1'b1) bm_error("err_log_full: irq_o low with the log overflowed");
    env.final_check();
    env.check_register(REG_LOG_DROPPED);
    for (int n = 0; n < 2; n++) begin
      cs_bm_send item = env.packet(0, 0, 1, cfg.max_len + 1);
      item.cells = 1;
    end
    settle();
    env.final_check();
  endtask

endclass

// Cells at a disabled input: discarded and counted, not logged
class cs_bm_test_err_disabled extends cs_bm_test;

  virtual function string name();
    return "err_disabled";
  endfunction

  virtual task body();
    cs_bm_send item;
    env.set_enable(all_inputs() & ~8'h24);
    env.wait_cycles(8);
    env.send(2, 0, 1, 700);
    env.send(5, 3, 1, 64);
    item = env.packet(5, 3, 1, 300);
    item.sop_first = 0;
    env.send(1, 0, 1, 700);
    settle();
    env.final_check();
    env.set_enable(all_inputs());
    env.wait_cycles(8);
    env.send(2, 0, 1, 700);
    settle();
    env.final_check();
  endtask

endclass

// pfc_rx pause times of priorities without their enable bit change nothing
class cs_bm_test_err_pfc_disabled extends cs_bm_test;

  virtual function string name();
    return "err_pfc_disabled";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    env.pfc_rx(4, 8'b1111_1011, 16'hFFFF);
    env.pfc_rx(4, 8'b0000_0100, 0);
    env.wait_cycles(4);
    // Every priority but 2 is paused now, and 2 must go on at once
    env.measure_sop = 1;
    env.sop_latency_limit = 9;
    for (int n = 0; n < 6; n++) begin
      env.send(n % cfg.num_input, 2, 4, random_length(64, 1500));
      settle();
    end
    env.measure_sop = 0;
    pause_all(0);
    settle();
    env.final_check();
  endtask

endclass
