// RAM errors: one corrected bit in each RAM, and double-bit errors in the
// cell link (review row B8), the packet link and the free FIFO

class cs_bm_test_memory extends cs_bm_test;

  // Taps by the RAM they sit on, found by instance path
  function cs_bm_ram_tap ram_tap(string which);
    cs_bm_ram_tap tap;
    string words[$];
    case (which)
      "link": words = '{"u_queue", "u_link_ram"};
      "packet": words = '{"u_queue", "u_pkt_ram"};
      default: words = '{"u_freelist", "u_ram"};
    endcase
    tap = find_tap(words);
    if (tap == null) begin
      foreach (taps[t]) $display("RAM tap: %s (%0d x %0d)", taps[t].path, taps[t].depth, taps[t].width);
      bm_error($sformatf("%s: no RAM tap for the %s RAM", name(), which));
    end
    return tap;
  endfunction

  // Cells through every port until the free list has handed out every address once
  task use_every_address();
    while (env.cellmem.used_count < cfg.num_cell - cfg.num_input - cfg.free_delay) begin
      for (int i = 0; i < cfg.num_input; i++) env.send(i, i % cfg.num_prio, i % cfg.num_port, 1024);
      settle();
    end
  endtask

  // A paused queue with packets of the given lengths from one input
  task queue_packets(int unsigned input_idx, int unsigned port, int unsigned prio,
                     int unsigned lengths[$]);
    env.pfc_rx(port, NUM_PRIO_MAX'(1 << prio), 16'hFFFF);
    env.wait_cycles(4);
    foreach (lengths[n]) env.send(input_idx, prio, port, lengths[n]);
    while (!env.source[input_idx].idle() || env.presented[input_idx].size() != 0) @(env.sampled);
    env.wait_cycles(20);
  endtask

endclass

class cs_bm_test_err_sbe extends cs_bm_test_memory;

  virtual function string name();
    return "err_sbe";
  endfunction

  virtual task body();
    cs_bm_ram_tap link = ram_tap("link");
    cs_bm_ram_tap packet = ram_tap("packet");
    cs_bm_ram_tap free = ram_tap("free");
    int unsigned lengths[$];
    if (link == null || packet == null || free == null) return;
    env.set_enable(all_inputs());
    use_every_address();
    lengths = '{1000, 1000, 600};
    queue_packets(1, 2, 3, lengths);
    link.arm(0, 1, 128'h1 << 4);
    packet.arm(0, 1, 128'h1 << 9);
    free.arm(0, 1, 128'h1 << 2);
    env.pfc_rx(2, 8'b0000_1000, 0);
    for (int i = 0; i < cfg.num_input; i++) env.send(i, 1, 5, 2000);
    settle();
    if (link.flipped != 1 || packet.flipped != 1 || free.flipped != 1)
      bm_error($sformatf("err_sbe: bits flipped in %0d link, %0d packet link and %0d free reads",
                         link.flipped, packet.flipped, free.flipped));
    env.model.sbe_link += link.flipped;
    env.model.sbe_pkt += packet.flipped;
    env.model.sbe_free += free.flipped;
    env.final_check();
  endtask

endclass

// B8: a double-bit error in the cell link of a packet while it is being sent.
// The packet ends there with eop and bad, its queue freezes, and the port
// goes on with its other queues.
class cs_bm_test_review_b8 extends cs_bm_test_memory;

  virtual function string name();
    return "review_b8";
  endfunction

  virtual task body();
    cs_bm_ram_tap link = ram_tap("link");
    cs_bm_packet victim;
    int unsigned lengths[$];
    int unsigned q = 8 * 1 + 2;
    if (link == null) return;
    env.set_enable(all_inputs());
    env.write_ok(REG_IRQ_ENABLE, 32'h4);
    lengths = '{1280, 700, 300};
    queue_packets(0, 1, 2, lengths);
    victim = env.model.queue[q][0];
    link.arm(victim.addrs[4], 0, 128'h3 << 1);
    env.model.link_faults.push_back(victim.addrs[4]);
    env.pfc_rx(1, 8'b0000_0100, 0);
    // The port's other queues go on
    for (int n = 0; n < 6; n++) env.send(3, 5, 1, random_length(64, 3000));
    for (int n = 0; n < 4; n++) env.send(4, 2, 6, random_length(64, 3000));
    settle();
    if (link.flipped != 1) bm_error("review_b8: the cell link word was not corrupted");
    if (!env.model.frozen[q]) bm_error("review_b8: the model did not freeze the queue");
    if (env.vif.irq !== 1'b1) bm_error("review_b8: irq_o low after a frozen queue");
    env.final_check();
    // A soft reset restarts the block
    env.soft_reset();
    for (int n = 0; n < 6; n++) env.send(0, 2, 1, random_length(64, 3000));
    settle();
    env.final_check();
    address_check();
  endtask

endclass

class cs_bm_test_err_dbe_packet extends cs_bm_test_memory;

  virtual function string name();
    return "err_dbe_packet";
  endfunction

  virtual task body();
    cs_bm_ram_tap packet = ram_tap("packet");
    cs_bm_packet head;
    int unsigned lengths[$];
    int unsigned q = 8 * 6 + 4;
    if (packet == null) return;
    env.set_enable(all_inputs());
    lengths = '{500, 900, 200, 64};
    queue_packets(2, 6, 4, lengths);
    head = env.model.queue[q][0];
    packet.arm(head.addrs[0], 0, 128'h5 << 3);
    env.model.packet_faults.push_back(head.addrs[0]);
    env.pfc_rx(6, 8'b0001_0000, 0);
    for (int n = 0; n < 6; n++) env.send(5, 1, 6, random_length(64, 3000));
    settle();
    if (packet.flipped != 1) bm_error("err_dbe_packet: the packet link word was not corrupted");
    env.final_check();
    env.soft_reset();
    settle();
    env.final_check();
  endtask

endclass

class cs_bm_test_err_dbe_free extends cs_bm_test_memory;

  virtual function string name();
    return "err_dbe_free";
  endfunction

  virtual task body();
    cs_bm_ram_tap free = ram_tap("free");
    if (free == null) return;
    env.set_enable(all_inputs());
    use_every_address();
    $display("err_dbe_free: free FIFO read armed in cycle %0d", env.cycle);
    free.arm(0, 1, 128'h3 << 5);
    for (int i = 0; i < cfg.num_input; i++) env.send(i, 0, i % cfg.num_port, 3000);
    settle();
    if (free.flipped != 1) bm_error("err_dbe_free: the free FIFO word was not corrupted");
    env.model.free_fault();
    env.final_check();
    env.soft_reset();
    settle();
    env.final_check();
    address_check();
  endtask

endclass
