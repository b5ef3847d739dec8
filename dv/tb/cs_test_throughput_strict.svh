// One send_req and one rx_pkt accepted in every cycle, and the compressed-time figure
class cs_test_throughput_strict extends cs_test;

  localparam int unsigned NUM_AGG = 32;
  localparam int unsigned FLOWS_PER_AGG = 3;
  localparam int unsigned CTX_BASE = 1000;
  localparam int unsigned FLOW_BASE = 5000;
  localparam int unsigned WARM_UP = 16;
  localparam int unsigned COMPRESSED_EVENTS = 2000;

  int unsigned events;

  // Acceptance per cycle while a phase runs
  bit counting;
  longint unsigned cycle;
  longint unsigned first_cycle[2];
  longint unsigned last_cycle[2];
  longint unsigned taken[2];
  longint unsigned stalls[2];
  longint unsigned first_stall[2];

  // Bursts of one aggregate, and of one flow inside it
  int unsigned send_agg;
  int unsigned send_left;
  int unsigned send_flow;
  bit send_same_flow;
  int unsigned rx_agg;
  int unsigned rx_left;
  logic [T_W-1:0] t_send;
  logic [T_W-1:0] t_rx;
  logic [T_W-1:0] t_egr;
  logic [DRAIN_W-1:0] drained;

  virtual function string name();
    return "throughput_strict";
  endfunction

  virtual function longint unsigned budget();
    return 300_000 + 2 * longint'(events);
  endfunction

  function new();
    if (!$value$plusargs("EVENTS=%d", events)) events = 100_000;
  endfunction

  // Posedge: the transfers of the cycle that just ended. A gap in the middle of
  // a phase, after the first WARM_UP cycles, is a stall.
  function void monitor();
    bit valid[2];
    cycle++;
    if (!counting) return;
    valid[0] = env.vif.send_valid;
    valid[1] = env.vif.rx_valid;
    for (int lane = 0; lane < 2; lane++) begin
      if (valid[lane]) begin
        if (taken[lane] == 0) first_cycle[lane] = cycle;
        if (taken[lane] > 0 && cycle - last_cycle[lane] > 1
            && last_cycle[lane] >= first_cycle[lane] + WARM_UP) begin
          if (stalls[lane] == 0) first_stall[lane] = last_cycle[lane] + 1;
          stalls[lane] += cycle - last_cycle[lane] - 1;
        end
        last_cycle[lane] = cycle;
        taken[lane]++;
      end
    end
  endfunction

  function void start_count();
    for (int lane = 0; lane < 2; lane++) begin
      taken[lane] = 0;
      stalls[lane] = 0;
      first_cycle[lane] = 0;
      last_cycle[lane] = 0;
      first_stall[lane] = 0;
    end
    counting = 1;
  endfunction

  // Time of an event presented in the given cycle, 2.5 ns per cycle
  function logic [T_W-1:0] clock_time(longint unsigned at);
    return T0 + 64'((5 * at) / 2);
  endfunction

  function void next_send(logic [T_W-1:0] t);
    int unsigned bytes;
    if (send_left == 0) begin
      send_agg = $urandom_range(NUM_AGG - 1);
      send_left = ($urandom_range(3) == 0) ? $urandom_range(64, 4) : 1;
      send_same_flow = $urandom_range(1);
      send_flow = $urandom_range(FLOWS_PER_AGG - 1);
    end
    send_left--;
    if (!send_same_flow) send_flow = $urandom_range(FLOWS_PER_AGG - 1);
    bytes = ($urandom_range(31) == 0) ? 9000 : $urandom_range(1500, 64);
    env.send(CTX_BASE + send_agg, FLOW_BASE + FLOWS_PER_AGG * send_agg + send_flow, bytes, t);
  endfunction

  function void next_rx(logic [T_W-1:0] t);
    if (rx_left == 0) begin
      rx_agg = $urandom_range(NUM_AGG - 1);
      rx_left = ($urandom_range(3) == 0) ? $urandom_range(64, 4) : 1;
    end
    rx_left--;
    env.rx(CTX_BASE + rx_agg, ($urandom_range(3) == 0) ? $urandom_range(40) : 0,
           $urandom_range(1) ? 0 : $urandom_range(220, 60), $urandom_range(1500, 64), t);
  endfunction

  // Timestamps that advance with the clock: every cycle must take one event per lane
  task with_the_clock();
    logic [31:0] hold_s[2];
    logic [31:0] hold_r[2];
    int unsigned sent = 0;
    int unsigned received = 0;
    env.read_ok(REG_HOLD_S, hold_s[0]);
    env.read_ok(REG_HOLD_R, hold_r[0]);
    t_send = 0;
    t_rx = 0;
    start_count();
    while (sent < events || received < events) begin
      logic [T_W-1:0] t;

      // Keep the sources ahead, each event stamped with the cycle it should go in
      while (sent < events && env.send_src.items.size() < 3) begin
        t = clock_time(env.cycle + env.send_src.items.size() + 1);
        if (t < t_send) t = t_send;
        t_send = t;
        next_send(t);
        sent++;
      end
      while (received < events && env.rx_src.items.size() < 3) begin
        t = clock_time(env.cycle + env.rx_src.items.size() + 1);
        if (t < t_rx) t = t_rx;
        t_rx = t;
        next_rx(t);
        received++;
      end
      if (env.egr_src.items.size() == 0 && $urandom_range(3) == 0) begin
        drained += DRAIN_W'($urandom_range(1500));
        t_egr = clock_time(env.cycle + 1);
        env.egress($urandom_range(NUM_PORT_MAX - 1), $urandom_range(80), drained, 0, 0, t_egr);
      end
      env.wait_cycles(1);
    end
    settle(80);
    counting = 0;
    env.read_ok(REG_HOLD_S, hold_s[1]);
    env.read_ok(REG_HOLD_R, hold_r[1]);

    $display("throughput with the clock: send lane %0d events in %0d cycles, receive lane %0d in %0d cycles",
             taken[0], last_cycle[0] - first_cycle[0] + 1, taken[1], last_cycle[1] - first_cycle[1] + 1);
    $display("throughput with the clock: %0.5f send_req and %0.5f rx_pkt per cycle, %0d and %0d stall cycles, hold cycles S %0d R %0d",
             real'(taken[0]) / real'(last_cycle[0] - first_cycle[0] + 1),
             real'(taken[1]) / real'(last_cycle[1] - first_cycle[1] + 1), stalls[0], stalls[1],
             hold_s[1] - hold_s[0], hold_r[1] - hold_r[0]);
    if (taken[0] != events || taken[1] != events)
      tb_error($sformatf("%0d send_req and %0d rx_pkt accepted, %0d each were offered", taken[0],
                         taken[1], events));
    for (int lane = 0; lane < 2; lane++)
      if (stalls[lane] != 0)
        tb_error($sformatf("%s lane missed %0d cycles after warm-up, the first in cycle %0d",
                           (lane == 0) ? "send" : "receive", stalls[lane], first_stall[lane]));
    if (hold_s[1] != hold_s[0] || hold_r[1] != hold_r[0])
      tb_error($sformatf("timestamps with the clock were held: S %0d R %0d cycles",
                         hold_s[1] - hold_s[0], hold_r[1] - hold_r[0]));
  endtask

  // One aggregate, consecutive events a control interval (S) or w_min (R) apart
  task compressed();
    logic [31:0] hold_s[2];
    logic [31:0] hold_r[2];
    real send_rate;
    real rx_rate;
    env.read_ok(REG_HOLD_S, hold_s[0]);
    env.read_ok(REG_HOLD_R, hold_r[0]);
    start_count();
    for (int i = 0; i < COMPRESSED_EVENTS; i++) begin
      t_send += 64'(CS_PARAM_DEFAULT.ctrl_interval);
      t_rx += 64'(CS_PARAM_DEFAULT.w_min);
      env.send(CTX_BASE, FLOW_BASE + i % FLOWS_PER_AGG, 1000, t_send);
      env.rx(CTX_BASE, (i % 5 == 0) ? 20 : 0, 150, 1000, t_rx);
    end
    settle(80);
    counting = 0;
    env.read_ok(REG_HOLD_S, hold_s[1]);
    env.read_ok(REG_HOLD_R, hold_r[1]);
    send_rate = real'(taken[0]) / real'(last_cycle[0] - first_cycle[0] + 1);
    rx_rate = real'(taken[1]) / real'(last_cycle[1] - first_cycle[1] + 1);
    $display("throughput in compressed time: %0.4f send_req and %0.4f rx_pkt per cycle, hold cycles S %0d R %0d over %0d events each",
             send_rate, rx_rate, hold_s[1] - hold_s[0], hold_r[1] - hold_r[0], COMPRESSED_EVENTS);
  endtask

  virtual task body();
    cycle = 0;
    counting = 0;
    send_left = 0;
    rx_left = 0;
    drained = '0;
    fork
      forever begin
        @(posedge env.vif.clk);
        monitor();
      end
    join_none

    for (int a = 0; a < NUM_AGG; a++) begin
      cs_mode_e mode = (a % 8 == 7) ? MODE_NOP : (a % 8 == 6) ? MODE_FIXED : MODE_MBECN;
      open_ok(CTX_BASE + a, mode, a % NUM_PORT_MAX, (mode == MODE_FIXED) ? 38'd5_000_000 : 38'd0);
      for (int f = 0; f < FLOWS_PER_AGG; f++) join_ok(CTX_BASE + a, FLOW_BASE + FLOWS_PER_AGG * a + f);
    end
    with_the_clock();
    compressed();
  endtask

endclass
