// Random traffic on all four channels with commands between, everything checked
class cs_test_random_mix extends cs_test;

  localparam int unsigned NUM_AGG = 8;
  localparam int unsigned FLOWS_PER_AGG = 3;

  int unsigned ctx_of[NUM_AGG];
  int unsigned flows[NUM_AGG][$];
  int unsigned events;
  int unsigned generated;
  longint unsigned ns_per_cycle;
  logic [T_W-1:0] t_offset;
  int unsigned rate_pct[4];

  // What the command thread keeps out of the traffic while a command runs
  bit blocked[NUM_AGG];
  bit lane_s_paused;
  bit egress_paused;
  bit running;
  bit commands_done;

  int unsigned burst_agg;
  int unsigned burst_left;
  int unsigned queued[NUM_PORT_MAX];
  logic [DRAIN_W-1:0] drained[NUM_PORT_MAX];

  virtual function string name();
    return "random_mix";
  endfunction

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  function logic [T_W-1:0] now_ns();
    return T0 + t_offset + env.cycle * ns_per_cycle;
  endfunction

  // An aggregate for the next event: the burst one, or any that is not blocked
  function int pick_agg();
    int unsigned a;
    if (burst_left > 0 && !blocked[burst_agg]) begin
      burst_left--;
      return burst_agg;
    end
    if ($urandom_range(99) < 20) begin
      burst_agg = $urandom_range(NUM_AGG - 1);
      burst_left = $urandom_range(16, 4);
    end
    for (int tries = 0; tries < 8; tries++) begin
      a = $urandom_range(NUM_AGG - 1);
      if (!blocked[a]) return a;
    end
    return -1;
  endfunction

  // Now and then any context at all: closed at the full size, out of range at the small one
  function int unsigned stray_ctx(int unsigned a);
    int unsigned ctx;
    if ($urandom_range(99) != 0) return ctx_of[a];
    ctx = $urandom_range(4095);
    foreach (ctx_of[i]) if (ctx_of[i] == ctx) return ctx_of[a];
    return ctx;
  endfunction

  function logic [T_W-1:0] event_time();
    logic [T_W-1:0] t = now_ns();
    if ($urandom_range(199) == 0) t -= 64'($urandom_range(5000, 1));
    return t;
  endfunction

  function void gen_send();
    int a = pick_agg();
    int unsigned flow;
    int unsigned bytes;
    if (a < 0 || lane_s_paused) return;
    case ($urandom_range(19))
      0: flow = flows[(a+1)%NUM_AGG].size() > 0 ? flows[(a+1)%NUM_AGG][0] : 0;
      1: flow = $urandom_range(16383);
      default: flow = flows[a].size() > 0 ? flows[a][$urandom_range(flows[a].size() - 1)] : 0;
    endcase
    bytes = ($urandom_range(49) == 0) ? 9000 : $urandom_range(1500, 64);
    env.send(stray_ctx(a), flow, bytes, event_time());
    generated++;
  endfunction

  function void gen_fb();
    int a = pick_agg();
    int unsigned ece;
    int unsigned cap8;
    if (a < 0 || lane_s_paused) return;
    case ($urandom_range(19))
      0, 1, 2, 3, 4, 5, 6, 7: ece = 0;
      8, 9, 10, 11, 12, 13, 14, 15: ece = $urandom_range(600);
      16, 17, 18: ece = $urandom_range(8160, 600);
      default: ece = $urandom_range(65535, 8161);
    endcase
    cap8 = $urandom_range(1) ? 0 : $urandom_range(200, 80);
    env.fb(stray_ctx(a), ece, cap8, event_time());
    generated++;
  endfunction

  function void gen_rx();
    int a = pick_agg();
    if (a < 0) return;
    env.rx(stray_ctx(a), $urandom_range(1) ? 0 : $urandom_range(30, 1),
           $urandom_range(1) ? 0 : $urandom_range(200, 80), $urandom_range(1500, 64), event_time());
    generated++;
  endfunction

  function void gen_egress();
    int unsigned port;
    if (egress_paused) return;
    port = $urandom_range(NUM_PORT_MAX - 1);
    queued[port] = queued[port] + $urandom_range(10);
    queued[port] = (queued[port] > 5) ? queued[port] - 5 : 0;
    if (queued[port] > 2000) queued[port] = 2000;
    drained[port] += DRAIN_W'($urandom_range(1500));
    env.egress(port, queued[port], drained[port], $urandom_range(60), $urandom_range(255),
               event_time());
    generated++;
  endfunction

  function bit agg_queued(int unsigned a);
    foreach (env.send_src.items[i]) if (env.send_src.items[i].ctx == CTX_W'(ctx_of[a])) return 1;
    foreach (env.fb_src.items[i]) if (env.fb_src.items[i].ctx == CTX_W'(ctx_of[a])) return 1;
    foreach (env.rx_src.items[i]) if (env.rx_src.items[i].ctx == CTX_W'(ctx_of[a])) return 1;
    return 0;
  endfunction

  task block_agg(int unsigned a);
    blocked[a] = 1;
    while (agg_queued(a)) env.wait_cycles(1);
  endtask

  task pause_lane_s();
    lane_s_paused = 1;
    while (!(env.send_src.idle() && env.fb_src.idle())) env.wait_cycles(1);
  endtask

  // One command now and then, with the traffic it meets kept out
  task run_commands();
    cs_cmd_status_e st;
    logic [15:0] violations;
    while (running) begin
      int unsigned a = $urandom_range(NUM_AGG - 1);
      env.wait_cycles($urandom_range(600, 200));
      if (!running) break;
      case ($urandom_range(9))
        0, 1, 2: begin
          block_agg(a);
          pause_lane_s();
          read_ctx(ctx_of[a]);
          lane_s_paused = 0;
          blocked[a] = 0;
        end
        3, 4: begin
          block_agg(a);
          close_ok(ctx_of[a]);
          blocked[a] = 0;
          env.wait_cycles($urandom_range(100, 20));
          block_agg(a);
          open_ok(ctx_of[a], random_mode(), $urandom_range(NUM_PORT_MAX - 1),
                  $urandom_range(3) == 0 ? 38'($urandom) : '0);
          blocked[a] = 0;
        end
        5, 6: begin
          int unsigned b = (a + 1 + $urandom_range(NUM_AGG - 2)) % NUM_AGG;
          if (flows[a].size() > 1) begin
            int unsigned flow;
            block_agg(a);
            block_agg(b);
            flow = flows[a].pop_front();
            join_ok(ctx_of[b], flow);
            flows[b].push_back(flow);
            blocked[a] = 0;
            blocked[b] = 0;
          end
        end
        7: begin
          egress_paused = 1;
          while (!env.egr_src.idle() || env.sb.egr_exp.size() > 0) env.wait_cycles(1);
          env.set_enables(8'($urandom_range(255) | 8'h81), 8'($urandom_range(255)));
          egress_paused = 0;
        end
        8: begin
          cs_param_t p = CS_PARAM_DEFAULT;
          lane_s_paused = 1;
          egress_paused = 1;
          foreach (blocked[i]) blocked[i] = 1;
          while (!env.sources_idle()) env.wait_cycles(1);
          p.ctrl_interval = 32'($urandom_range(3_000_000, 1_000_000));
          p.b_target = 20'($urandom_range(30_000, 8_000));
          p.q_shift = 4'($urandom_range(4));
          p.m_shift = 4'($urandom_range(11, 7));
          env.write_params(p);
          env.param_load(st, violations);
          lane_s_paused = 0;
          egress_paused = 0;
          foreach (blocked[i]) blocked[i] = 0;
        end
        default: begin
          block_agg(a);
          block_agg((a + 1) % NUM_AGG);
          pause_lane_s();
          read_ctx(ctx_of[a]);
          read_ctx(ctx_of[(a+1)%NUM_AGG]);
          lane_s_paused = 0;
          blocked[a] = 0;
          blocked[(a+1)%NUM_AGG] = 0;
        end
      endcase
    end
    commands_done = 1;
  endtask

  function cs_mode_e random_mode();
    case ($urandom_range(9))
      0: return MODE_NOP;
      1: return MODE_FIXED;
      default: return MODE_MBECN;
    endcase
  endfunction

  virtual task body();
    int unsigned pick;
    int unsigned per_agg;
    int unsigned speeds[4] = '{3, 2_500, 25_000, 250_000};
    int unsigned used[int unsigned];

    if (!$value$plusargs("EVENTS=%d", events)) events = 4000;
    ns_per_cycle = speeds[$urandom_range(3)];
    void'($value$plusargs("NS_PER_CYCLE=%d", ns_per_cycle));
    t_offset = 0;
    foreach (rate_pct[i]) rate_pct[i] = $urandom_range(95, 30);
    env.set_throttle($urandom_range(40));
    $display("random_mix: %0d events, %0d ns per cycle, rates %0d %0d %0d %0d", events,
             ns_per_cycle, rate_pct[0], rate_pct[1], rate_pct[2], rate_pct[3]);

    // Aggregates, their flows and the port state
    for (int a = 0; a < NUM_AGG; a++) begin
      do pick = $urandom_range(env.cfg.num_ctx - 1); while (used.exists(pick));
      used[pick] = 1;
      ctx_of[a] = pick;
      blocked[a] = 0;
    end
    used.delete();
    per_agg = env.cfg.num_flow / NUM_AGG < FLOWS_PER_AGG ? env.cfg.num_flow / NUM_AGG : FLOWS_PER_AGG;
    for (int a = 0; a < NUM_AGG; a++) begin
      open_ok(ctx_of[a], random_mode(), $urandom_range(NUM_PORT_MAX - 1),
              $urandom_range(3) == 0 ? 38'($urandom) : '0);
      for (int f = 0; f < per_agg; f++) begin
        do pick = $urandom_range(env.cfg.num_flow - 1); while (used.exists(pick));
        used[pick] = 1;
        flows[a].push_back(pick);
        join_ok(ctx_of[a], pick);
      end
    end
    foreach (queued[p]) begin
      queued[p] = $urandom_range(100);
      drained[p] = DRAIN_W'({$urandom, $urandom});
    end
    lane_s_paused = 0;
    egress_paused = 0;
    burst_left = 0;
    generated = 0;

    // Traffic, with commands alongside
    running = 1;
    commands_done = 0;
    fork
      run_commands();
    join_none
    while (generated < events) begin
      env.wait_cycles(1);
      if ($urandom_range(1999) == 0) t_offset += 64'd60_000_000;
      if (env.send_src.items.size() == 0 && $urandom_range(99) < rate_pct[0]) gen_send();
      if (env.fb_src.items.size() == 0 && $urandom_range(99) < rate_pct[1] / 3) gen_fb();
      if (env.rx_src.items.size() == 0 && $urandom_range(99) < rate_pct[2]) gen_rx();
      if (env.egr_src.items.size() == 0 && $urandom_range(99) < rate_pct[3] / 2) gen_egress();
    end
    running = 0;
    while (!commands_done) env.wait_cycles(1);
    settle();
    for (int a = 0; a < NUM_AGG; a++) read_ctx(ctx_of[a]);
  endtask

endclass
