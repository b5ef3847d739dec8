// One send_req and one rx_pkt per cycle, sustained, with same-aggregate bursts
class cs_test_throughput extends cs_test;

  localparam int unsigned NUM_AGG = 8;
  int unsigned events;

  virtual function string name();
    return "throughput";
  endfunction

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  // Full-rate traffic for the given cycles; step_ns is the time between events of one stream
  task run_phase(string label, int unsigned cycles, longint unsigned step_ns, real required);
    longint unsigned start_cycle;
    longint unsigned sends;
    longint unsigned rxs;
    logic [31:0] hold_s0;
    logic [31:0] hold_r0;
    logic [31:0] hold_s1;
    logic [31:0] hold_r1;
    logic [T_W-1:0] t;
    logic [DRAIN_W-1:0] drained;
    int unsigned burst_agg;
    int unsigned burst_left;
    real send_rate;
    real rx_rate;

    env.read_ok(REG_HOLD_S, hold_s0);
    env.read_ok(REG_HOLD_R, hold_r0);
    t = T0 + 64'(env.cycle) * 64'd2_500;
    drained = '0;
    burst_left = 0;
    sends = env.sb.n_send;
    rxs = env.sb.n_rx;
    start_cycle = env.cycle;
    for (int i = 0; i < cycles; i++) begin
      int unsigned a;
      if (burst_left == 0) begin
        burst_agg = $urandom_range(NUM_AGG - 1);
        burst_left = $urandom_range(3) == 0 ? $urandom_range(64, 8) : 1;
      end
      burst_left--;
      a = burst_agg;
      t += 64'(step_ns);
      if (env.send_src.items.size() < 3) env.send(80 + a, 900 + a, $urandom_range(1500, 64), t);
      if (env.rx_src.items.size() < 3)
        env.rx(80 + a, $urandom_range(4) == 0 ? $urandom_range(20) : 0, 137, $urandom_range(1500, 64),
               t);
      if (env.egr_src.items.size() < 2 && i % 4 == 0) begin
        drained += DRAIN_W'($urandom_range(1500));
        env.egress(a % 8, $urandom_range(100), drained, 0, 0, t);
      end
      env.wait_cycles(1);
    end
    sends = env.sb.n_send - sends;
    rxs = env.sb.n_rx - rxs;
    send_rate = real'(sends) / real'(env.cycle - start_cycle);
    rx_rate = real'(rxs) / real'(env.cycle - start_cycle);
    settle();
    env.read_ok(REG_HOLD_S, hold_s1);
    env.read_ok(REG_HOLD_R, hold_r1);
    $display("throughput %s: %0d cycles, send_req %0.4f per cycle, rx_pkt %0.4f per cycle, hold cycles S %0d R %0d",
             label, env.cycle - start_cycle, send_rate, rx_rate, hold_s1 - hold_s0,
             hold_r1 - hold_r0);
    if (send_rate < required || rx_rate < required)
      tb_error($sformatf("throughput %s below %0.3f per cycle", label, required));
  endtask

  virtual task body();
    if (!$value$plusargs("EVENTS=%d", events)) events = 100_000;
    for (int a = 0; a < NUM_AGG; a++) begin
      open_ok(80 + a, MODE_MBECN, a);
      join_ok(80 + a, 900 + a);
    end

    // Timestamps with the clock: one event per cycle on each lane, no hold
    run_phase("with the clock", events / 2, 3, 0.995);

    // Compressed time: events of one aggregate a control interval apart pay the hold
    run_phase("compressed", 4000, 1_000_000, 0.0);
  endtask

endclass
