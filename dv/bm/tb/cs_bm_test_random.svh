// Random configurations and traffic with malformed packets, pauses,
// backpressure on every request channel and register reads in between
class cs_bm_test_random_mix extends cs_bm_test_traffic;

  int unsigned packets_per_input = 200;
  // Also cut and overlong packets that show at their sop cell
  bit sop_faults = 0;
  // Senders that leave a packet open for about STALL cycles
  bit stall_breaks = 0;

  virtual function string name();
    return "random_mix";
  endfunction

  virtual function longint unsigned budget();
    return 1_500_000;
  endfunction

  // Credit inputs, lossless priorities and reserved cells drawn while the
  // buffer leaves an eighth of itself to the shared pool
  function cs_bm_set random_set();
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = new(cfg);
    int budget = int'(s.buffer_pools()) - int'(cfg.num_cell / 8);
    int unsigned pfc_inputs = 0;
    for (int i = 0; i < cfg.num_input; i++) begin
      int unsigned credits = max_cells + $urandom_range(40);
      if ($urandom_range(4) == 0 && budget >= int'(cfg.num_prio * credits)) begin
        make_credit(s, i, credits);
        budget -= cfg.num_prio * credits;
        continue;
      end
      pfc_inputs++;
      for (int p = 0; p < cfg.num_prio; p++) begin
        int unsigned headroom = 2 * max_cells + $urandom_range(32);
        if ($urandom_range(3) == 0 && budget >= 4) begin
          s.reserved[8*i+p] = $urandom_range(4);
          budget -= s.reserved[8*i+p];
        end
        if ($urandom_range(5) == 0 && budget >= int'(headroom)) begin
          s.lossless[i][p] = 1;
          s.headroom[8*i+p] = headroom;
          budget -= headroom;
        end
      end
    end
    fit_thresholds(s, pfc_inputs);
    s.headroom_min = $urandom_range(3) == 0 ? 2 * max_cells : 0;
    s.hyst_pool = $urandom_range(s.t_h / 8);
    s.hyst_input = $urandom_range(s.t_h_n / 4);
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (s.in_range(k)) begin
        s.xoff[k] = $urandom_range(s.t_h_n, s.t_h_n / 2 + 1);
        s.xon[k] = $urandom_range(s.xoff[k]);
      end
    s.refresh_ns = $urandom_range(20_000, 2_000);
    for (int p = 0; p < cfg.num_port; p++) s.port_quantum[p] = $urandom_range(12, 1);
    return s;
  endfunction

  // A packet, now and then malformed
  function void random_packet(int unsigned i);
    cs_bm_send item;
    int unsigned kind = $urandom_range(99);
    int unsigned length = $urandom_range(2) == 0 ? random_length(64, 300)
                                                 : random_length(64, cfg.max_len);
    item = env.packet(i, $urandom_range(cfg.num_prio - 1), $urandom_range(cfg.num_port - 1), length);
    if (kind < 2 && item.cells > (sop_faults ? 1 : 2))
      item.cells = $urandom_range(item.cells - 1, sop_faults ? 1 : 2);
    else if (kind >= 2 && kind < 4 && (sop_faults || item.cells > 1))
      item.cells = item.cells + $urandom_range(3, 1);
    else if (kind >= 4 && kind < 6 && item.cells > 2) begin
      item.cells = $urandom_range(item.cells - 1, 2);
      item.eop_last = 0;
    end else if (kind < 7) begin
      item.length = $urandom_range(1) ? $urandom_range(MIN_LEN - 1) : cfg.max_len + $urandom_range(100, 1);
      item.cells = 1;
    end else if (kind < 8) begin
      item.sop_first = 0;
      item.cells = 1;
    end
    if (stall_breaks && kind >= 8 && kind < 14 && item.cells > 1) begin
      item.cells = $urandom_range(item.cells - 1, 1);
      item.eop_last = 0;
    end
    // The gap spans the limit, so both sides of it come up
    if (stall_breaks && !item.eop_last) item.gap_after = cfg.stall_cycles + $urandom_range(16) - 8;
  endfunction

  virtual task body();
    cs_bm_set s = random_set();
    logic [31:0] data;
    configure(s, all_inputs());
    env.pfc_ready_pct = $urandom_range(100, 50);
    env.credit_ready_pct = $urandom_range(100, 50);
    for (int i = 0; i < cfg.num_input; i++) begin
      env.source[i].throttle_pct = $urandom_range(30);
      env.source[i].react_delay = $urandom_range(10, 1);
      env.source[i].out_delay = $urandom_range(4);
      env.source[i].credit_delay = $urandom_range(4);
    end
    for (int p = 0; p < cfg.num_port; p++) begin
      env.port[p].drain_per_1000 = $urandom_range(1000, 80);
      env.port[p].set_depth($urandom_range(64, 8));
    end
    for (int n = 0; n < packets_per_input; n++)
      for (int i = 0; i < cfg.num_input; i++) random_packet(i);
    // A good packet last, so no input ends inside a packet
    for (int i = 0; i < cfg.num_input; i++) env.send(i, 0, 0, 64);

    // Pauses and register reads while the traffic runs
    while (!env.sources_idle()) begin
      env.wait_cycles($urandom_range(800, 100));
      if ($urandom_range(3) == 0)
        env.pfc_rx($urandom_range(cfg.num_port - 1), NUM_PRIO_MAX'($urandom),
                   $urandom_range(1) ? $urandom_range(300) : 0);
      if ($urandom_range(1) == 0) env.read_ok(13'($urandom_range(16'h1A1F) & ~3), data);
    end
    pause_all(0);
    settle(400_000);
    env.final_check();
  endtask

endclass

// The same mixes with packets cut at their sop or running past a one-cell
// length. The other mixes leave these out so that their seeds keep the
// stimulus they had.
class cs_bm_test_random_mix_sop_faults extends cs_bm_test_random_mix;

  function new();
    sop_faults = 1;
  endfunction

  virtual function string name();
    return "random_mix_sop_faults";
  endfunction

endclass

// The mixes with 6 % more packets left open, after each of which the sender
// waits STALL - 8 to STALL + 8 cycles from the presentation of its last cell.
// Packets cut at their sop are left out, so that F6 does not hide the stall.
class cs_bm_test_random_mix_stall extends cs_bm_test_random_mix;

  function new();
    stall_breaks = 1;
  endfunction

  virtual function string name();
    return "random_mix_stall";
  endfunction

endclass

// Two blocks as in the two-switch case of the flow-control tutorial: each
// has a local source on input 0 that sends everything to the other block
// through port 1, and a link input 1 whose traffic goes to its local sink on
// port 0. The link inputs have no reserved cells.
class cs_bm_test_deadlock extends cs_bm_test;

  localparam int unsigned LOCAL = 0;
  localparam int unsigned LINK = 1;
  localparam int unsigned PRIO = 3;

  bit partitioned = 1;
  longint unsigned run_cycles = 60_000;
  longint unsigned delivered[2][$];
  longint unsigned start;

  virtual function string name();
    return "deadlock_partition";
  endfunction

  virtual function string size();
    return "pair";
  endfunction

  virtual function longint unsigned budget();
    return run_cycles + 200_000;
  endfunction

  function cs_bm_set pair_set();
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = new(cfg);
    for (int i = 0; i < 2; i++) begin
      s.lossless[i][PRIO] = 1;
      s.headroom[8*i+PRIO] = 2 * max_cells + 48;
    end
    s.t_h = s.shared_size();
    s.t_h_n = partitioned ? s.t_h / 2 : s.t_h;
    s.hyst_pool = s.t_h / 8;
    s.hyst_input = s.t_h_n / 8;
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (s.in_range(k)) begin
        s.xoff[k] = s.t_h_n;
        s.xon[k] = s.t_h_n / 2;
      end
    return s;
  endfunction

  task setup(cs_bm_env block);
    cs_bm_set s = pair_set();
    block.set_enable('0);
    block.apply(s);
    block.set_enable(8'h03);
    block.source[LOCAL].react_delay = 8;
    // The link partner of input 1 is the other block's port 1, which the
    // pause stops; packets already on the wire still arrive
    block.source[LINK].ignore_pfc = 1;
    block.peer_linked[LINK] = 1;
    block.peer_link[LINK] = LINK;
    block.pfc_link_delay = 20;
    // 100 Gb/s links, and a local sink that keeps up
    block.port[LINK].set_depth(32);
    block.port[LINK].drain_per_1000 = 244;
    block.port[LINK].keep_drained = 1;
    block.port[LOCAL].drain_per_1000 = 1000;
    block.watchdog_limit = 5_000;
  endtask

  // Whole packets that left port 1 of one block arrive at input 1 of the other
  int unsigned link_cells[2];
  cs_bm_deq_t link_first[2];

  function void forward(int unsigned side);
    cs_bm_env from = side == 0 ? env : peer;
    cs_bm_env to = side == 0 ? peer : env;
    while (from.port[LINK].drained.size() > 0) begin
      cs_bm_deq_t d = from.port[LINK].drained.pop_front();
      if (d.sop) begin
        link_first[side] = d;
        link_cells[side] = 0;
      end
      link_cells[side]++;
      if (d.eop) begin
        cs_bm_send item = to.packet(LINK, link_first[side].prio, LOCAL, link_first[side].length);
        item.cells = link_cells[side];
      end
    end
  endfunction

  function void offer(cs_bm_env block);
    while (block.source[LOCAL].backlog() < 16)
      block.send(LOCAL, PRIO, LINK, random_length(64, 2048));
  endfunction

  virtual task body();
    longint unsigned sink_before[2];
    setup(env);
    setup(peer);
    start = env.cycle;
    sink_before[0] = 0;
    sink_before[1] = 0;
    while (env.cycle < start + run_cycles && !env.watchdog_fired && !peer.watchdog_fired) begin
      @(env.sampled);
      forward(0);
      forward(1);
      offer(env);
      offer(peer);
      if ((env.cycle - start) % 10_000 == 0) begin
        delivered[0].push_back(env.port[LOCAL].cells_received - sink_before[0]);
        delivered[1].push_back(peer.port[LOCAL].cells_received - sink_before[1]);
        sink_before[0] = env.port[LOCAL].cells_received;
        sink_before[1] = peer.port[LOCAL].cells_received;
      end
    end
    conclude();
  endtask

  virtual task conclude();
    if (env.watchdog_fired || peer.watchdog_fired) begin
      bm_error("deadlock_partition: the blocks stopped with partitioning on");
      $display("%s", env.state_text());
      $display("%s", peer.state_text());
      return;
    end
    foreach (delivered[b]) begin
      string text = "";
      for (int w = 0; w < delivered[b].size(); w++) text = {text, $sformatf(" %0d", delivered[b][w])};
      $display("deadlock_partition: cells delivered to the local sink of block %0d in each 10,000 cycles:%s",
               b, text);
    end
    $display("deadlock_partition: lossless packets dropped %0d and %0d", env.model.lossless_drops,
             peer.model.lossless_drops);
    foreach (delivered[b, w])
      if (delivered[b][w] == 0)
        bm_error($sformatf("deadlock_partition: block %0d delivered nothing in window %0d", b, w));

    // Both sides empty, every address back
    env.source[LOCAL].packets.delete();
    peer.source[LOCAL].packets.delete();
    while (!(env.quiet() && peer.quiet())) begin
      @(env.sampled);
      forward(0);
      forward(1);
      if (env.cycle > start + run_cycles + 100_000) begin
        bm_error({"deadlock_partition: the pair did not drain:", env.why_not_quiet(),
                  peer.why_not_quiet()});
        return;
      end
    end
    env.wait_cycles(40);
    env.final_check();
    peer.final_check();
  endtask

endclass

// The same pair with the partition limit raised to the whole pool: the local
// sources fill both buffers with traffic for the other block, both pause
// their link inputs, and nothing moves again. The run passes when the
// watchdog reports that stop, and fails if it never comes.
class cs_bm_test_deadlock_watchdog extends cs_bm_test_deadlock;

  function new();
    partitioned = 0;
  endfunction

  virtual function string name();
    return "deadlock_watchdog";
  endfunction

  virtual function bit expects_watchdog();
    return 1;
  endfunction

  virtual task conclude();
    if (!env.watchdog_fired && !peer.watchdog_fired) begin
      bm_error($sformatf("deadlock_watchdog: no deadlock in %0d cycles with T_H_N at T_H", run_cycles));
      return;
    end
    $display("%s", env.state_text());
    $display("%s", peer.state_text());
    $display("deadlock_watchdog: the watchdog reported the stop as expected; pools %0d and %0d of %0d, link input XOFF 0x%02h and 0x%02h, link queues %0d and %0d packets",
             env.model.acct.pool, peer.model.acct.pool, env.model.active.t_h,
             env.model.acct.xoff_vector(LINK), peer.model.acct.xoff_vector(LINK),
             env.model.queue[8*LINK+PRIO].size(), peer.model.queue[8*LINK+PRIO].size());
    if (!env.model.acct.xoff[8*LINK+PRIO] || !peer.model.acct.xoff[8*LINK+PRIO])
      bm_error("deadlock_watchdog: the stop is not the deadlock, a link input is not in XOFF");
  endtask

endclass
