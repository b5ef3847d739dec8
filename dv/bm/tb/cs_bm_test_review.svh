// Tests of the review rows of the buffer manager's plan

// B1: cut short, run long, sop inside a packet and a zero-length sop on every
// input, then every address back and the counters at zero
class cs_bm_test_review_b1 extends cs_bm_test;

  virtual function string name();
    return "review_b1";
  endfunction

  virtual task body();
    cs_bm_send item;
    env.set_enable(all_inputs());
    for (int i = 0; i < cfg.num_input; i++) begin
      int unsigned prio = i % cfg.num_prio;
      int unsigned port = (i + 1) % cfg.num_port;
      // Cut short: 5 cells of 8, eop on the fifth
      item = env.packet(i, prio, port, 1000);
      item.cells = 5;
      // Run long: 5 cells of 3, eop on the fifth
      item = env.packet(i, prio, port, 300);
      item.cells = 5;
      // A new sop inside a packet, whose own cells are then discarded
      item = env.packet(i, prio, port, 1000);
      item.cells = 5;
      item.eop_last = 0;
      env.send(i, prio, port, 700);
      // Zero length, then a sop and eop on one cell of a longer packet, and
      // a one-cell packet run long from its sop
      env.send(i, prio, port, 0);
      item = env.packet(i, prio, port, 600);
      item.cells = 1;
      item = env.packet(i, prio, port, 100);
      item.cells = 3;
      // A good packet behind them all
      env.send(i, prio, port, 500);
    end
    settle();
    env.final_check();
    address_check();
    env.final_check();
  endtask

endclass

// B2: two lossless priorities of one input, one to a paused port and one
// draining. XON for the paused one waits for its headroom to empty, and no
// lossless packet is dropped.
class cs_bm_test_review_b2 extends cs_bm_test;

  virtual function string name();
    return "review_b2";
  endfunction

  virtual task body();
    cs_bm_set s = pfc_set(8'b0000_1010, 2 * cells_for(cfg.max_len) + 40, 0, 8'h01);
    s.t_h_n = s.t_h / 4;
    for (int p = 0; p < cfg.num_prio; p++) begin
      s.xoff[p] = s.t_h_n;
      s.xon[p] = s.t_h_n / 2;
    end
    configure(s, all_inputs());
    env.source[0].react_delay = 30;
    env.pfc_rx(2, 8'b0000_1000, 16'hFFFF);
    env.wait_cycles(4);
    for (int n = 0; n < 200; n++) begin
      env.send(0, 1, 1, random_length(64, 384));
      env.send(0, 3, 2, random_length(64, 384));
    end
    // Priority 1 drains; priority 3 stays in XOFF while its headroom holds cells
    env.watchdog_limit = 0;
    env.wait_cycles(30_000);
    env.model.settle();
    $display("review_b2: input 0 holds %0d cells of priority 3 (%0d in headroom), XOFF 0x%02h",
             env.model.acct.occ[3], env.model.acct.hdr[3], env.model.acct.xoff_vector(0));
    if (env.model.acct.hdr[3] == 0) bm_error("review_b2: priority 3 never used its headroom");
    if (!env.model.acct.xoff[3]) bm_error("review_b2: priority 3 is not in XOFF");
    env.pfc_rx(2, 8'b0000_1000, 0);
    env.watchdog_limit = 20_000;
    settle();
    if (env.model.lossless_drops != 0) bm_error("review_b2: lossless packets were dropped");
    env.final_check();
  endtask

endclass

// B3: credits of a credit input must cover a maximum packet, and with exactly
// that many a sender moves maximum packets one at a time
class cs_bm_test_review_b3 extends cs_bm_test;

  virtual function string name();
    return "review_b3";
  endfunction

  virtual task body();
    logic [31:0] status;
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = pfc_set('0, 0);
    make_credit(s, 1, max_cells);
    s.credits[8+2] = max_cells - 1;
    fit_thresholds(s, cfg.num_input - 1);
    env.set_enable('0);
    env.write_set(s);
    env.command(BCMD_CONFIG_APPLY, status);
    if (status[7:0] != BST_CREDITS) bm_error($sformatf("review_b3: status %0d, expected BST_CREDITS", status[7:0]));
    s.credits[8+2] = max_cells;
    fit_thresholds(s, cfg.num_input - 1);
    configure(s, 8'h03);
    for (int n = 0; n < 6; n++) env.send(1, n % cfg.num_prio, n % cfg.num_port, cfg.max_len);
    for (int n = 0; n < 4; n++) env.send(0, 0, 1, cfg.max_len);
    settle();
    if (env.model.credit_viol[1] != 0) bm_error("review_b3: credit violations");
    env.final_check();
  endtask

endclass

// B4: CONFIG_APPLY under load with a set that shrinks the shared pool below
// its use (busy, not applied), and one that fits
class cs_bm_test_review_b4 extends cs_bm_test;

  virtual function string name();
    return "review_b4";
  endfunction

  virtual task body();
    logic [31:0] status;
    cs_bm_set s = new(cfg);
    int unsigned last = cfg.num_input - 1;
    int unsigned use_cells;
    int unsigned max_cells = cells_for(cfg.max_len);

    // Fill the pool to about three fifths from the other inputs, with every queue paused
    env.set_enable(all_inputs() & ~(1 << last));
    pause_all(1);
    env.wait_cycles(4);
    use_cells = 0;
    while (use_cells < s.t_h * 3 / 5) begin
      int unsigned i = $urandom_range(last - 1);
      int unsigned length = random_length(64, 1024);
      env.send(i, 0, i % cfg.num_port, length);
      use_cells += cells_for(length);
    end
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(16);
    env.wait_cycles(32);
    env.model.settle();
    use_cells = env.model.acct.pool;

    // The last input becomes a credit input whose credits leave less than the use
    make_credit(s, last, max_cells);
    s.t_h = s.shared_size();
    s.t_h_n = s.t_h / cfg.num_input;
    if (s.shared_size() >= int'(use_cells))
      bm_error($sformatf("review_b4: the pool holds %0d cells, %0d would still fit", use_cells,
                         s.shared_size()));
    env.write_set(s);
    env.command(BCMD_CONFIG_APPLY, status);
    if (status[7:0] != BST_BUSY) bm_error($sformatf("review_b4: status %0d, expected BST_BUSY", status[7:0]));
    env.check_register(REG_SHARED_SIZE);

    // Reserved cells of the last input that still leave room for the use
    s = new(cfg);
    for (int p = 0; p < cfg.num_prio; p++) s.reserved[8*last+p] = (s.buffer_pools() - use_cells) / (cfg.num_prio + 1);
    s.t_h = s.shared_size();
    s.t_h_n = s.t_h / cfg.num_input;
    env.apply(s);
    env.check_register(REG_SHARED_SIZE);
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// B5: a credit input disabled, resized and enabled under traffic with a
// sender that keeps its own count; then a soft reset under traffic, followed
// by the address check
class cs_bm_test_review_b5 extends cs_bm_test;

  virtual function string name();
    return "review_b5";
  endfunction

  function void traffic(int unsigned count);
    for (int n = 0; n < count; n++)
      for (int i = 0; i < cfg.num_input; i++)
        env.send(i, $urandom_range(cfg.num_prio - 1), $urandom_range(cfg.num_port - 1),
                 random_length(64, 4000));
  endfunction

  virtual task body();
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = pfc_set('0, 0);
    make_credit(s, 0, max_cells + 20);
    fit_thresholds(s, cfg.num_input - 1);
    configure(s, all_inputs());
    for (int p = 0; p < cfg.num_port; p++) env.port[p].drain_per_1000 = 200;
    traffic(20);

    // The sender stops, its cells leave, the input is disabled and resized
    env.wait_cycles(3000);
    env.source[0].hold = 1;
    begin
      int unsigned input_cells;
      do begin
        env.wait_cycles(8);
        env.model.settle();
        input_cells = 0;
        for (int p = 0; p < cfg.num_prio; p++) input_cells += env.model.acct.occ[p];
      end while (input_cells != 0 || env.presented[0].size() != 0 || env.source[0].current != null
                 || env.source[0].on_wire.size() != 0);
    end
    env.set_enable(all_inputs() & ~1);
    env.wait_cycles(8);
    for (int p = 0; p < cfg.num_prio; p++) s.credits[p] = max_cells + 8;
    fit_thresholds(s, cfg.num_input - 1);
    env.apply(s);
    env.set_enable(all_inputs());
    env.source[0].hold = 0;
    traffic(10);
    settle();
    if (env.model.credit_viol.sum() != 0) bm_error("review_b5: credit violations after the resize");
    env.final_check();

    // Soft reset in mid-traffic, the credit sender held meanwhile
    traffic(20);
    env.wait_cycles(2000);
    env.source[0].hold = 1;
    env.wait_cycles(400);
    env.soft_reset();
    env.source[0].hold = 0;
    settle();
    env.final_check();
    address_check();
    env.final_check();
  endtask

endclass

// B6: the XON levels at the edges of their checks, then traffic that reaches
// XOFF with XON equal to XOFF and the input hysteresis equal to T_H_N
class cs_bm_test_review_b6 extends cs_bm_test;

  virtual function string name();
    return "review_b6";
  endfunction

  task expect_status(cs_bm_set s, cs_bm_status_e expected, string what);
    logic [31:0] status;
    env.write_set(s);
    env.command(BCMD_CONFIG_APPLY, status);
    if (status[7:0] != expected)
      bm_error($sformatf("review_b6: %s gave status %0d, expected %s", what, status[7:0],
                         expected.name()));
  endtask

  virtual task body();
    cs_bm_set s = pfc_set(8'b0000_0100, 2 * cells_for(cfg.max_len), 0, 8'h03);
    cs_bm_set edge_set;
    env.set_enable('0);
    edge_set = s.copy();
    edge_set.xoff[8+2] = 0;
    edge_set.xon[8+2] = 0;
    expect_status(edge_set, BST_XON, "XOFF 0");
    edge_set = s.copy();
    edge_set.xon[8+2] = edge_set.xoff[8+2] + 1;
    expect_status(edge_set, BST_XON, "XON above XOFF");
    edge_set = s.copy();
    edge_set.t_h_n = 0;
    expect_status(edge_set, BST_XON, "T_H_N 0");
    edge_set = s.copy();
    edge_set.hyst_input = edge_set.t_h_n + 1;
    expect_status(edge_set, BST_XON, "HYST_INPUT above T_H_N");
    edge_set = s.copy();
    edge_set.hyst_pool = edge_set.t_h + 1;
    expect_status(edge_set, BST_XON, "HYST_POOL above T_H");

    // At the edges: every level reachable
    s.xoff[8+2] = 1;
    s.xon[8+2] = 1;
    s.xon[2] = s.xoff[2];
    s.hyst_input = s.t_h_n;
    s.hyst_pool = s.t_h;
    configure(s, all_inputs());
    env.pfc_rx(3, 8'b0000_0100, 16'hFFFF);
    env.wait_cycles(4);
    for (int n = 0; n < 20; n++) begin
      env.send(0, 2, 3, random_length(64, 2000));
      env.send(1, 2, 3, random_length(64, 2000));
    end
    env.watchdog_limit = 0;
    env.wait_cycles(4000);
    env.model.settle();
    if (!env.model.acct.xoff[2] || !env.model.acct.xoff[8+2])
      bm_error("review_b6: the inputs did not reach XOFF");
    env.pfc_rx(3, 8'b0000_0100, 0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// A lossless packet whose shared part does not fit goes to headroom while
// none of the XOFF terms holds: the pool sits a few cells below T_H, kept
// there by a lossy input whose queue is paused. The link partner of the
// lossless input obeys PFC, yet it is never paused, so its headroom runs
// out and lossless packets are dropped. The run fails while the XOFF terms
// leave headroom use out.
class cs_bm_test_headroom_without_xoff extends cs_bm_test;

  virtual function string name();
    return "headroom_without_xoff";
  endfunction

  virtual task body();
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = pfc_set(8'b0000_0010, 2 * max_cells + 32, 0, 8'h01);
    s.t_h = 200;
    s.t_h_n = 200;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) if (s.in_range(k)) begin
      s.xoff[k] = 200;
      s.xon[k] = 100;
    end
    configure(s, all_inputs());
    // Input 1 fills the pool to T_H less 5 cells through a paused queue
    env.pfc_rx(2, 8'b0000_0001, 16'hFFFF);
    env.wait_cycles(4);
    for (int n = 0; n < 5; n++) env.send(1, 0, 2, 39 * 128);
    while (!env.source[1].idle()) @(env.sampled);
    env.wait_cycles(20);
    // Input 0 sends maximum lossless packets to a paused port
    env.pfc_rx(3, 8'b0000_0010, 16'hFFFF);
    env.wait_cycles(4);
    for (int n = 0; n < 5; n++) env.send(0, 1, 3, cfg.max_len);
    env.watchdog_limit = 0;
    while (!env.source[0].idle()) @(env.sampled);
    env.wait_cycles(40);
    env.model.settle();
    $display("headroom_without_xoff: pool %0d of T_H %0d, headroom use %0d of %0d, XOFF 0x%02h, %0d lossless packets dropped",
             env.model.acct.pool, s.t_h, env.model.acct.hdr[1], s.headroom[1],
             env.model.acct.xoff_vector(0), env.model.lossless_drops);
    if (env.model.lossless_drops != 0)
      bm_error("headroom_without_xoff: lossless packets dropped although the link partner obeys PFC");
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// PFC refresh: an XOFF held far longer than the pause it sends. The partner
// resumes when a pause runs out, so each refresh must come before that, or
// the headroom overflows.
class cs_bm_test_pfc_refresh extends cs_bm_test;

  virtual function string name();
    return "pfc_refresh";
  endfunction

  virtual task body();
    int unsigned hold_cycles = 20_000;
    cs_bm_set s = pfc_set(8'b0000_0100, 2 * cells_for(cfg.max_len) + 16, 0, 8'h01);
    s.xoff[2] = 8;
    s.xon[2] = 0;
    s.pause_quanta = 100;
    s.refresh_ns = 400;
    configure(s, all_inputs());
    env.source[0].quantum_ns = 6;
    env.pfc_rx(3, 8'b0000_0100, 16'hFFFF);
    env.wait_cycles(4);
    for (int n = 0; n < 200; n++) env.send(0, 2, 3, 256);
    env.watchdog_limit = 0;
    env.wait_cycles(hold_cycles);
    $display("pfc_refresh: %0d requests repeated in %0d ns with a refresh interval of %0d ns",
             env.refreshes, hold_cycles * 5 / 2, s.refresh_ns);
    if (env.refreshes < hold_cycles * 5 / 2 / s.refresh_ns - 2)
      bm_error("pfc_refresh: too few refreshes");
    if (env.model.lossless_drops != 0) bm_error("pfc_refresh: lossless packets were dropped");
    env.pfc_rx(3, 8'b0000_0100, 0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass
