// Throughput: 100,000 cells of 64 to 9,216 bytes from every input to every
// port, ports returning a credit for every cell at once. The block must take
// and send one cell per cycle.
class cs_bm_test_throughput extends cs_bm_test;

  int unsigned target_cells = 100_000;
  logic [NUM_PORT_MAX-1:0] ports = '1;
  real min_in = 0.98;
  real min_out = 0.98;

  virtual function string name();
    return "throughput";
  endfunction

  virtual function longint unsigned budget();
    return 3 * target_cells + 50_000;
  endfunction

  virtual task body();
    int unsigned cells = 0;
    longint unsigned in_first = 0;
    longint unsigned in_last = 0;
    longint unsigned out_first = 0;
    longint unsigned out_last = 0;
    real rate_in;
    real rate_out;

    env.set_enable(all_inputs());
    while (cells < target_cells) begin
      int unsigned length = random_length(64, cfg.max_len);
      int unsigned i = $urandom_range(cfg.num_input - 1);
      int unsigned p;
      do p = $urandom_range(cfg.num_port - 1); while (!ports[p]);
      env.send(i, $urandom_range(cfg.num_prio - 1), p, length);
      cells += cells_for(length);
    end

    // Rates between the first and the last tenth of the cells
    while (in_last == 0 || out_last == 0) begin
      @(env.sampled);
      if (in_first == 0 && env.enq_count >= cells / 10) in_first = env.cycle;
      if (in_last == 0 && env.enq_count >= cells * 9 / 10) in_last = env.cycle;
      if (out_first == 0 && env.deq_count >= cells / 10) out_first = env.cycle;
      if (out_last == 0 && env.deq_count >= cells * 9 / 10) out_last = env.cycle;
      if (env.quiet()) begin
        bm_error($sformatf("%s: traffic ended with %0d cells taken and %0d sent", name(),
                           env.enq_count, env.deq_count));
        return;
      end
    end
    rate_in = real'(cells * 8 / 10) / real'(in_last - in_first);
    rate_out = real'(cells * 8 / 10) / real'(out_last - out_first);
    settle();
    $display("%s: %0d cells, %0d packets dropped, %.3f cells in and %.3f cells out per cycle",
             name(), cells, env.model.lossy_drops, rate_in, rate_out);
    if (rate_in < min_in) bm_error($sformatf("%s: %.3f cells in per cycle, the target is 1", name(), rate_in));
    if (rate_out < min_out)
      bm_error($sformatf("%s: %.3f cells out per cycle, the target is %.1f", name(), rate_out,
                         min_out < 0.6 ? 0.5 : 1.0));
    if (env.model.lossy_drops != 0) bm_error($sformatf("%s: packets dropped", name()));
    env.final_check();
  endtask

endclass

// The restated target of the review: two ports busy, each returning a credit
// for every cell at once, carry one cell per cycle between them. Both ports
// are paused until their queues hold a backlog, so neither runs dry while
// the rate is measured.
class cs_bm_test_review_b7 extends cs_bm_test;

  virtual function string name();
    return "review_b7";
  endfunction

  virtual function longint unsigned budget();
    return 200_000;
  endfunction

  function int unsigned queued(int unsigned port);
    int unsigned cells = 0;
    for (int p = 0; p < cfg.num_prio; p++) cells += env.model.queue_cells[8*port+p];
    return cells;
  endfunction

  virtual task body();
    longint unsigned first;
    longint unsigned sent_at_first;
    int unsigned window = 10_000;
    real rate;
    env.set_enable(all_inputs());
    env.pfc_rx(0, 8'hFF, 16'hFFFF);
    env.pfc_rx(2, 8'hFF, 16'hFFFF);
    env.wait_cycles(4);
    for (int n = 0; n < 1000; n++)
      env.send($urandom_range(cfg.num_input - 1), $urandom_range(cfg.num_prio - 1),
               $urandom_range(1) ? 0 : 2, random_length(64, cfg.max_len));
    env.watchdog_limit = 0;
    while (queued(0) < 2000 || queued(2) < 2000) @(env.sampled);
    env.pfc_rx(0, 8'hFF, 0);
    env.pfc_rx(2, 8'hFF, 0);
    env.wait_cycles(20);
    first = env.cycle;
    sent_at_first = env.deq_count;
    while (env.deq_count < sent_at_first + window) begin
      @(env.sampled);
      if (queued(0) == 0 || queued(2) == 0) begin
        bm_error("review_b7: a port ran out of cells while the rate was measured");
        break;
      end
    end
    rate = real'(env.deq_count - sent_at_first) / real'(env.cycle - first);
    $display("review_b7: %0d cells to two ports at %.3f cells per cycle", window, rate);
    if (rate < 0.99) bm_error($sformatf("review_b7: %.3f cells out per cycle, the target is 1", rate));
    for (int i = 0; i < cfg.num_input; i++) env.source[i].packets.delete();
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// One port alone: 0.5 cells per cycle
class cs_bm_test_one_port extends cs_bm_test_throughput;

  function new();
    ports = 8'b0000_0001;
    target_cells = 20_000;
    min_in = 0.0;
    min_out = 0.49;
  endfunction

  virtual function string name();
    return "one_port";
  endfunction

  virtual task body();
    // The sources offer half a cell per cycle in all, so nothing is dropped
    for (int i = 0; i < cfg.num_input; i++) env.source[i].rate_x4 = 4 * 128 / (2 * cfg.num_input) + 1;
    super.body();
  endtask

endclass

// Latency bounds: enq_rsp four cycles after an uncontended cell, a sop on deq
// by nine cycles after its eop was presented, and pfc_tx at most six cycles
// after the enq_rsp of the sop that crossed an XOFF level
class cs_bm_test_latency extends cs_bm_test;

  virtual function string name();
    return "latency";
  endfunction

  virtual task body();
    cs_bm_set s;

    // enq_rsp and deq, one packet at a time
    env.set_enable(all_inputs());
    env.exact_enq_latency = 1;
    env.measure_sop = 1;
    env.sop_latency_limit = 9;
    for (int n = 0; n < 40; n++) begin
      int unsigned length = n % 4 == 0 ? 64 : random_length(64, 2048);
      env.send(n % cfg.num_input, n % cfg.num_prio, (n / 3) % cfg.num_port, length);
      settle();
    end
    env.exact_enq_latency = 0;
    env.measure_sop = 0;
    $display("latency: enq_rsp 4 cycles after each cell, sop on deq at most %0d cycles after the eop",
             env.sop_latency_max);

    // XOFF from each of its three terms in turn: priority 3 of input 0
    // crosses its own level, the input's T_H_N, or the pool's T_H, with one
    // cell packets to a paused port
    for (int term = 0; term < 3; term++) begin
      s = pfc_set(8'b0000_1000, 200, 0, 8'h01);
      s.xoff[3] = term == 0 ? 4 : s.t_h_n;
      s.xon[3] = 0;
      if (term == 1) s.t_h_n = 4;
      if (term == 2) begin
        s.t_h = 4;
        s.t_h_n = 4;
      end
      configure(s, all_inputs());
      env.xoff_latency_max = 0;
      env.pfc_rx(5, 8'b0000_1000, 16'hFFFF);
      env.wait_cycles(4);
      for (int n = 0; n < 8; n++) begin
        env.send(0, 3, 5, 128);
        env.wait_cycles(20);
      end
      env.wait_cycles(20);
      env.pfc_rx(5, 8'b0000_1000, 0);
      settle();
      $display("latency: pfc_tx at most %0d cycles after the enq_rsp that crossed XOFF by %s (bound 6)",
               env.xoff_latency_max, term == 0 ? "the priority's level" : term == 1 ? "T_H_N" : "T_H");
      if (env.xoff_latency_max == 0) bm_error("latency: no XOFF was measured");
    end
    env.final_check();
  endtask

endclass

// Credit throughput of one credit input at 100 Gb/s with 9,216-byte packets
// and a wire of link_cycles each way. At the stated credits (bandwidth times
// the round trip with the store-and-forward time, plus two maximum packets)
// it reaches line rate; with one and a half packets its rate falls.
class cs_bm_test_credit_rate extends cs_bm_test;

  localparam int unsigned LINK_CYCLES = 100;
  // 100 Gb/s at 400 MHz is 31.25 bytes a cycle
  localparam int unsigned RATE_X4 = 125;

  virtual function string name();
    return "credit_rate";
  endfunction

  virtual function longint unsigned budget();
    return 120_000;
  endfunction

  // Cells of 9,216-byte packets per cycle at line rate, with 20 bytes of gap
  function real line_rate();
    return real'(cells_for(cfg.max_len)) * RATE_X4 / 4.0 / real'(cfg.max_len + 20);
  endfunction

  task run_at(int unsigned credits, int unsigned packets, output real rate);
    cs_bm_set s = pfc_set('0, 0);
    longint unsigned first = 0;
    longint unsigned last = 0;
    longint unsigned cells_at_first = 0;
    int unsigned max_cells = cells_for(cfg.max_len);
    make_credit(s, 0, max_cells);
    s.credits[0] = credits;
    fit_thresholds(s, cfg.num_input - 1);
    configure(s, 8'h01);
    env.source[0].rate_x4 = RATE_X4;
    env.source[0].out_delay = LINK_CYCLES;
    env.source[0].credit_delay = LINK_CYCLES;
    for (int n = 0; n < packets; n++) env.send(0, 0, 0, cfg.max_len);
    // Rate over the packets after the first few, counted at the block's input
    while (env.source[0].packets_started < packets) begin
      @(env.sampled);
      if (first == 0 && env.source[0].packets_started == 4) begin
        first = env.cycle;
        cells_at_first = env.source[0].cells_presented;
      end
    end
    last = env.cycle;
    rate = real'(env.source[0].cells_presented - cells_at_first) / real'(last - first);
    settle();
    env.final_check(0);
  endtask

  virtual task body();
    int unsigned max_cells = cells_for(cfg.max_len);
    // Round trip: the wire both ways, the packet's own store-and-forward
    // time and about twenty cycles in the block
    real round_trip = 2 * LINK_CYCLES + real'(cfg.max_len + 20) * 4 / RATE_X4 + 20;
    int unsigned stated = int'(line_rate() * round_trip) + 2 * max_cells;
    int unsigned fewer = max_cells + max_cells / 2;
    real rate_stated;
    real rate_fewer;
    run_at(stated, 24, rate_stated);
    run_at(fewer, 12, rate_fewer);
    $display("credit_rate: line rate %.4f cells per cycle; %0d credits (stated) give %.4f (%.1f %%), %0d credits give %.4f (%.1f %%)",
             line_rate(), stated, rate_stated, 100.0 * rate_stated / line_rate(), fewer, rate_fewer,
             100.0 * rate_fewer / line_rate());
    if (rate_stated < 0.95 * line_rate())
      bm_error($sformatf("credit_rate: %0d credits reach %.1f %% of line rate", stated,
                         100.0 * rate_stated / line_rate()));
    if (rate_fewer > 0.9 * line_rate())
      bm_error($sformatf("credit_rate: %0d credits still reach %.1f %% of line rate", fewer,
                         100.0 * rate_fewer / line_rate()));
  endtask

endclass

// Losslessness under congestion: PFC partners on six inputs with two
// lossless priorities each, credit senders on two, ports that drain slower
// than the inputs fill and pause now and then. No lossless packet may be
// dropped and no credit violated; at the end every address comes back.
class cs_bm_test_lossless extends cs_bm_test;

  int unsigned target_cells = 1_000_000;

  virtual function string name();
    return "lossless";
  endfunction

  virtual function longint unsigned budget();
    return 2 * target_cells + 200_000;
  endfunction

  virtual task body();
    cs_bm_set s;
    int unsigned cells = 0;
    int unsigned max_cells = cells_for(cfg.max_len);
    int unsigned credit_inputs = cfg.num_input > 2 ? 2 : 1;
    int unsigned pfc_inputs = cfg.num_input - credit_inputs;
    logic [NUM_PRIO_MAX-1:0] lossless = cfg.num_prio > 2 ? 8'b0010_1000 : 8'b0000_0010;
    longint unsigned next_pause;

    s = pfc_set(lossless, 2 * max_cells + 32);
    s.headroom_min = 2 * max_cells;
    for (int i = pfc_inputs; i < cfg.num_input; i++) make_credit(s, i, max_cells + 28);
    fit_thresholds(s, pfc_inputs);
    configure(s, all_inputs());
    for (int i = 0; i < cfg.num_input; i++) begin
      env.source[i].react_delay = 8;
      env.source[i].out_delay = 4;
      env.source[i].credit_delay = 4;
    end
    for (int p = 0; p < cfg.num_port; p++) env.port[p].drain_per_1000 = 60 + 10 * p;

    // Traffic in rounds, so the sources never hold the whole run at once
    next_pause = env.cycle + 2000;
    while (cells < target_cells) begin
      for (int i = 0; i < cfg.num_input; i++)
        while (env.source[i].backlog() < 8) begin
          int unsigned length = $urandom_range(3) == 0 ? random_length(64, 256)
                                                       : random_length(64, cfg.max_len);
          env.send(i, $urandom_range(cfg.num_prio - 1), $urandom_range(cfg.num_port - 1), length);
          cells += cells_for(length);
        end
      env.wait_cycles(16);
      if (env.cycle >= next_pause) begin
        int unsigned p = $urandom_range(cfg.num_port - 1);
        env.pfc_rx(p, lossless | 8'b0000_0001, $urandom_range(400, 50));
        next_pause = env.cycle + $urandom_range(4000, 1000);
      end
    end
    settle(500_000);
    $display("lossless: %0d cells offered, %0d taken and %0d sent by cycle %0d, %0d transitions to XOFF, %0d lossy and %0d lossless packets dropped, %0d credit violations",
             cells, env.enq_count, env.deq_count, env.cycle, env.model.acct.xoff_count.sum(),
             env.model.lossy_drops, env.model.lossless_drops, env.model.credit_viol.sum());
    if (env.enq_count != cells)
      bm_error($sformatf("lossless: %0d cells offered, %0d answered", cells, env.enq_count));
    if (env.model.lossless_drops != 0) bm_error("lossless: lossless packets were dropped");
    for (int i = 0; i < cfg.num_input; i++)
      if (env.model.credit_viol[i] != 0) bm_error($sformatf("lossless: credit violations on input %0d", i));
    env.final_check();
    address_check();
    env.final_check();
  endtask

endclass
