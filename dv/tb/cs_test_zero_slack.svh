// Zero-slack sources on send_req and rx_pkt: one event per cycle per lane over
// more than a scrub guard of events
class cs_test_zero_slack extends cs_test;

  localparam int unsigned NUM_AGG = 32;
  localparam int unsigned FLOWS_PER_AGG = 3;
  localparam int unsigned CTX_BASE = 1000;
  localparam int unsigned FLOW_BASE = 5000;
  localparam int unsigned AHEAD = 12;
  localparam int unsigned STARVED_S = 7;
  localparam int unsigned STARVED_R = 8;

  int unsigned events;

  bit counting;
  longint unsigned cycle;
  longint unsigned first_cycle[2];
  longint unsigned last_cycle[2];
  longint unsigned taken[2];
  longint unsigned gaps[2];
  longint unsigned first_gap[2];

  int unsigned send_agg;
  int unsigned send_left;
  int unsigned rx_agg;
  int unsigned rx_left;
  logic [DRAIN_W-1:0] drained;

  virtual function string name();
    return "zero_slack";
  endfunction

  virtual function longint unsigned budget();
    return 200_000 + 2 * longint'(events);
  endfunction

  function new();
    if (!$value$plusargs("EVENTS=%d", events)) events = 70_000;
  endfunction

  // Posedge: the transfers of the cycle that just ended. Once a lane has taken
  // its first event, every cycle until its last must take one.
  function void monitor();
    bit valid[2];
    cycle++;
    if (!counting) return;
    valid[0] = env.vif.send_valid;
    valid[1] = env.vif.rx_valid;
    for (int lane = 0; lane < 2; lane++) begin
      if (!valid[lane]) continue;
      if (taken[lane] == 0) first_cycle[lane] = cycle;
      if (taken[lane] > 0 && cycle - last_cycle[lane] > 1) begin
        if (gaps[lane] == 0) first_gap[lane] = last_cycle[lane] + 1;
        gaps[lane] += cycle - last_cycle[lane] - 1;
      end
      last_cycle[lane] = cycle;
      taken[lane]++;
    end
  endfunction

  function logic [T_W-1:0] clock_time(longint unsigned at);
    return T0 + 64'((5 * at) / 2);
  endfunction

  function void next_send(logic [T_W-1:0] t);
    if (send_left == 0) begin
      send_agg = $urandom_range(NUM_AGG - 1);
      send_left = ($urandom_range(3) == 0) ? $urandom_range(64, 4) : 1;
    end
    send_left--;
    env.send(CTX_BASE + send_agg, FLOW_BASE + FLOWS_PER_AGG * send_agg
             + $urandom_range(FLOWS_PER_AGG - 1), $urandom_range(1500, 64), t);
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

  // The sources are kept AHEAD events ahead, each stamped with the cycle in
  // which it will go, so the bus reads below cannot starve them.
  task feed();
    int unsigned sent = 0;
    int unsigned received = 0;
    logic [T_W-1:0] t_send = '0;
    logic [T_W-1:0] t_rx = '0;
    logic [T_W-1:0] t;
    while (sent < events || received < events) begin
      while (sent < events && env.send_src.items.size() < AHEAD) begin
        t = clock_time(env.cycle + env.send_src.items.size() + 1);
        if (t < t_send) t = t_send;
        t_send = t;
        next_send(t);
        sent++;
      end
      while (received < events && env.rx_src.items.size() < AHEAD) begin
        t = clock_time(env.cycle + env.rx_src.items.size() + 1);
        if (t < t_rx) t = t_rx;
        t_rx = t;
        next_rx(t);
        received++;
      end
      if (env.egr_src.items.size() == 0 && $urandom_range(3) == 0) begin
        drained += DRAIN_W'($urandom_range(1500));
        env.egress($urandom_range(NUM_PORT_MAX - 1), $urandom_range(80), drained, 0, 0,
                   clock_time(env.cycle + 1));
      end
      env.wait_cycles(1);
    end
  endtask

  // Neither lane may get a scrub slot under this traffic, so both must read as
  // starved once a guard of cycles has gone by, and neither after the traffic.
  task check_starved(logic [31:0] expected, string what);
    logic [31:0] status;
    env.read_ok(REG_STATUS, status);
    if (status[STARVED_R:STARVED_S] != expected[STARVED_R:STARVED_S])
      tb_error($sformatf("STATUS scrub starved bits %b %s, expected %b",
                         status[STARVED_R:STARVED_S], what, expected[STARVED_R:STARVED_S]));
  endtask

  virtual task body();
    longint unsigned guard = longint'(env.cfg.scrub_guard);
    logic [31:0] hold_s[2];
    logic [31:0] hold_r[2];

    if (longint'(events) <= guard)
      tb_error($sformatf("%0d events do not outlast a scrub guard of %0d", events, guard));
    cycle = 0;
    counting = 0;
    send_left = 0;
    rx_left = 0;
    drained = '0;
    foreach (taken[lane]) begin
      taken[lane] = 0;
      gaps[lane] = 0;
    end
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
    settle();
    check_starved(32'h0, "before the traffic");
    env.read_ok(REG_HOLD_S, hold_s[0]);
    env.read_ok(REG_HOLD_R, hold_r[0]);

    env.send_src.zero_slack = 1;
    env.rx_src.zero_slack = 1;
    counting = 1;
    fork
      feed();
      begin
        wait (taken[0] > guard + 64 && taken[1] > guard + 64);
        check_starved(32'h180, "after a guard of full cycles");
      end
    join
    settle(80);
    counting = 0;
    env.send_src.zero_slack = 0;
    env.rx_src.zero_slack = 0;
    check_starved(32'h0, "after the traffic");
    env.read_ok(REG_HOLD_S, hold_s[1]);
    env.read_ok(REG_HOLD_R, hold_r[1]);

    $display("zero_slack: send lane %0d events in %0d cycles, receive lane %0d in %0d cycles, scrub guard %0d",
             taken[0], last_cycle[0] - first_cycle[0] + 1, taken[1],
             last_cycle[1] - first_cycle[1] + 1, guard);
    for (int lane = 0; lane < 2; lane++) begin
      if (taken[lane] != events)
        tb_error($sformatf("%s lane: %0d events accepted, %0d offered",
                           (lane == 0) ? "send" : "receive", taken[lane], events));
      if (gaps[lane] != 0)
        tb_error($sformatf("%s lane missed %0d cycles, the first in cycle %0d",
                           (lane == 0) ? "send" : "receive", gaps[lane], first_gap[lane]));
    end
    if (hold_s[1] != hold_s[0] || hold_r[1] != hold_r[0])
      tb_error($sformatf("timestamps with the clock were held: S %0d R %0d cycles",
                         hold_s[1] - hold_s[0], hold_r[1] - hold_r[0]));
  endtask

endclass
