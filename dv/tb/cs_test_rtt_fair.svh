// Closed loop: two aggregates of 1 ms and 20 ms RTT share one 10 Mbit/s bottleneck
import cs_loop_pkg::*;

class cs_test_rtt_fair extends cs_test;

  localparam int unsigned NUM_AGG = 2;
  localparam int unsigned PKT_BYTES = 1000;
  localparam real BOTTLENECK_RATE = 1.25e6;
  localparam real ACCESS_RATE = 1.25e8;
  localparam real CORE_RATE = 1.25e7;
  localparam int unsigned BOTTLENECK_PORT = 2;
  localparam int unsigned HOME_PORT = 0;
  localparam longint unsigned RUN_NS = 64'd30_000_000_000;
  localparam longint unsigned SETTLE_NS = 64'd10_000_000_000;
  localparam longint unsigned TRACE_NS = 64'd1_000_000_000;
  localparam real RATE_TOLERANCE = 0.10;
  localparam real QUEUE_TOLERANCE = 0.25;
  localparam longint unsigned STALL_CYCLES = 2000;

  // Aggregates
  int unsigned rtt_us[NUM_AGG] = '{1_000, 20_000};
  int unsigned tx_ctx[NUM_AGG] = '{37, 38};
  int unsigned rx_ctx[NUM_AGG] = '{1037, 1038};
  // One flow each: the pacer gives every backlogged flow the whole rate of its aggregate, so two
  // greedy flows would send at twice the rate the law controls
  int unsigned flow_count[NUM_AGG] = '{1, 1};
  int unsigned first_flow[NUM_AGG] = '{912, 920};

  // Network
  cs_loop_calendar calendar;
  cs_loop_port bottleneck;
  cs_loop_hop access[NUM_AGG];
  cs_loop_hop core;
  cs_loop_link path[NUM_AGG][$];
  longint unsigned prop_ns[NUM_AGG][$];
  cs_loop_sender senders[$];
  cs_loop_delay feedback[NUM_AGG];
  int unsigned next_id;

  // Answers still due from the block, in the order they will come
  typedef struct {
    int unsigned     agg;
    longint unsigned t_ns;
    bit              issued;
    longint unsigned issue_cycle;
  } rx_due_t;

  int unsigned send_due[$];
  longint unsigned send_due_t[$];
  cs_loop_packet egress_due[$];
  rx_due_t rx_due[$];

  // Run
  longint unsigned t_start;
  longint unsigned t_settle;
  longint unsigned t_end;
  longint unsigned cycle;
  longint unsigned idle_cycles;
  longint unsigned events;

  // Rate state seen in the sender rows the block writes back
  real r_now[NUM_AGG];
  real a_now[NUM_AGG];
  longint unsigned t_row[NUM_AGG];
  real r_area[NUM_AGG];
  real a_area[NUM_AGG];

  // Trace of each simulated second
  longint unsigned trace_bytes[NUM_AGG];
  real trace_area;
  longint unsigned fb_stamped;

  virtual function string name();
    return "rtt_fair";
  endfunction

  virtual function longint unsigned budget();
    return 2_500_000;
  endfunction

  // -------------------------------------------------------------------------
  // Set-up
  // -------------------------------------------------------------------------

  function void build();
    longint unsigned drained;
    calendar = new();
    next_id = 0;
    fb_stamped = 0;
    trace_area = 0.0;

    // The byte counter of the port wraps about 13 s into the run
    drained = (64'd1 << DRAIN_W) - 64'd16_000_000 - 64'($urandom_range(1_000_000));
    bottleneck = new("bottleneck", BOTTLENECK_PORT, BOTTLENECK_RATE, drained);
    core = new("core", CORE_RATE);

    // Half of each RTT lies on the forward path, split around the bottleneck, and half on the
    // reverse path
    for (int a = 0; a < NUM_AGG; a++) begin
      longint unsigned one_way = 64'(rtt_us[a]) * 500;
      access[a] = new($sformatf("access%0d", a), ACCESS_RATE);
      path[a].push_back(access[a]);
      prop_ns[a].push_back(one_way / 2);
      path[a].push_back(bottleneck);
      prop_ns[a].push_back(0);
      path[a].push_back(core);
      prop_ns[a].push_back(one_way - one_way / 2);
      feedback[a] = new(a, one_way);
      for (int f = 0; f < flow_count[a]; f++) begin
        cs_loop_sender s = new(a, tx_ctx[a], first_flow[a] + f, PKT_BYTES);
        senders.push_back(s);
      end
      r_now[a] = 0.0;
      a_now[a] = 0.0;
      t_row[a] = 0;
      r_area[a] = 0.0;
      a_area[a] = 0.0;
      trace_bytes[a] = 0;
    end
  endfunction

  task open_all();
    for (int a = 0; a < NUM_AGG; a++) begin
      open_ok(tx_ctx[a], MODE_MBECN, HOME_PORT);
      open_ok(rx_ctx[a], MODE_MBECN, HOME_PORT);
      for (int f = 0; f < flow_count[a]; f++) join_ok(tx_ctx[a], first_flow[a] + f);
    end
  endtask

  // -------------------------------------------------------------------------
  // Event loop
  // -------------------------------------------------------------------------

  // An event waits while an answer that can schedule an earlier one is still due
  function bit blocked(cs_loop_event ev);
    if (send_due.size() > 0 && send_due_t[0] < ev.t_ns) return 1;
    foreach (rx_due[i]) if (rx_due[i].t_ns + feedback[rx_due[i].agg].delay_ns < ev.t_ns) return 1;
    if (ev.pkt != null && ev.pkt.mark_due) return 1;
    return 0;
  endfunction

  function bit pending();
    return send_due.size() > 0 || egress_due.size() > 0 || rx_due.size() > 0;
  endfunction

  function bit finished();
    cs_loop_event ev = calendar.peek();
    return !pending() && (ev == null || ev.t_ns > t_end);
  endfunction

  function void dispatch();
    forever begin
      cs_loop_event ev = calendar.peek();
      if (ev == null || ev.t_ns > t_end || blocked(ev)) return;
      void'(calendar.pop());
      handle(ev);
      events++;
      idle_cycles = 0;
    end
  endfunction

  function void handle(cs_loop_event ev);
    case (ev.kind)
      EV_SEND: begin
        cs_loop_sender s = senders[ev.index];
        env.send(s.ctx, s.flow, s.bytes, ev.t_ns);
        send_due.push_back(ev.index);
        send_due_t.push_back(ev.t_ns);
      end
      EV_ARRIVE: arrive(ev.pkt, ev.t_ns);
      EV_RECEIVE: begin
        rx_due_t due = '{agg: ev.pkt.agg, t_ns: ev.t_ns, issued: 0, issue_cycle: 0};
        env.rx(rx_ctx[ev.pkt.agg], ev.pkt.ecn, ev.pkt.cap8, ev.pkt.bytes, ev.t_ns);
        rx_due.push_back(due);
      end
      EV_FEEDBACK: env.fb(tx_ctx[ev.index], ev.ece, ev.cap8, ev.t_ns);
      EV_METER: begin
        bottleneck.start_meter(ev.t_ns);
        foreach (senders[i]) senders[i].window(t_settle, t_end);
      end
      EV_TRACE: trace(ev);
      default: tb_error($sformatf("loop event of unknown kind %0d", ev.kind));
    endcase
  endfunction

  function void arrive(cs_loop_packet pkt, longint unsigned t);
    cs_loop_link link = path[pkt.agg][pkt.stage];
    cs_loop_hop hop;
    cs_loop_event next;
    longint unsigned t_depart;
    longint unsigned t_next;

    if ($cast(hop, link)) begin
      t_depart = hop.forward(pkt, t);
    end else begin
      longint unsigned drained = bottleneck.drained_at(t);
      int unsigned found = bottleneck.enqueue(t, pkt.bytes, t_depart);
      if (found > 65535) found = 65535;
      env.egress(bottleneck.port, found, DRAIN_W'(drained), pkt.ecn, pkt.cap8, t);
      bottleneck.observed++;
      pkt.mark_due = 1;
      egress_due.push_back(pkt);
    end

    t_next = t_depart + prop_ns[pkt.agg][pkt.stage];
    pkt.stage++;
    if (pkt.stage == path[pkt.agg].size()) next = new(t_next, EV_RECEIVE, pkt.agg, pkt);
    else next = new(t_next, EV_ARRIVE, pkt.agg, pkt);
    calendar.schedule(next);
  endfunction

  // A packet leaves its sender at the deadline, and the flow asks for the next one
  function void leave(int unsigned index, longint unsigned t);
    cs_loop_sender s = senders[index];
    cs_loop_packet pkt = new(next_id++, s.agg, s.flow, s.bytes, t);
    cs_loop_event ev;
    s.sent(t);
    trace_bytes[s.agg] += 64'(s.bytes);
    ev = new(t, EV_ARRIVE, s.agg, pkt);
    calendar.schedule(ev);
    ev = new(t, EV_SEND, index);
    calendar.schedule(ev);
  endfunction

  // -------------------------------------------------------------------------
  // Answers of the block, sampled at the rising edge
  // -------------------------------------------------------------------------

  function void sample();
    if (env.vif.send_rsp_valid) take_send_rsp(env.vif.send_rsp);
    if (env.vif.egr_rsp_valid) take_egr_rsp(env.vif.egr_rsp);
    if (env.obs.r_valid && env.obs.r_issue.op == ROP_PKT) take_r_issue(env.obs.r_issue);
    if (env.vif.fb_out_valid) take_fb_out(env.vif.fb_out);
    while (rx_due.size() > 0 && rx_due[0].issued && rx_due[0].issue_cycle + 64'(R_WB) <= cycle) begin
      void'(rx_due.pop_front());
      idle_cycles = 0;
    end
    if (env.obs.wb_send_valid)
      for (int a = 0; a < NUM_AGG; a++)
        if (env.obs.wb_send_ctx == CTX_W'(tx_ctx[a])) take_row(a, env.obs.wb_send_row);
  endfunction

  function void take_send_rsp(cs_send_rsp_t rsp);
    int unsigned index;
    longint unsigned t;
    longint unsigned deadline;
    if (send_due.size() == 0) begin
      tb_error("send_rsp with no send of the loop due");
      return;
    end
    index = send_due.pop_front();
    t = send_due_t.pop_front();
    deadline = rsp.deadline_ns;
    idle_cycles = 0;
    if (rsp.status != ST_OK || rsp.ctx != CTX_W'(senders[index].ctx)
        || rsp.flow != FLOW_W'(senders[index].flow))
      tb_error($sformatf("loop send of ctx %0d flow %0d at %0d answered %s", senders[index].ctx,
                         senders[index].flow, t, send_rsp_text(rsp)));
    if (deadline < t) begin
      tb_error($sformatf("deadline %0d before the send at %0d", deadline, t));
      deadline = t;
    end
    leave(index, deadline);
  endfunction

  function void take_egr_rsp(cs_egress_rsp_t rsp);
    cs_loop_packet pkt;
    if (egress_due.size() == 0) begin
      tb_error("egress_rsp with no observation of the loop due");
      return;
    end
    pkt = egress_due.pop_front();
    if (rsp.port != PORT_W'(bottleneck.port))
      tb_error($sformatf("egress_rsp for port %0d, expected %0d", rsp.port, bottleneck.port));
    pkt.ecn = 32'(rsp.ecn_out);
    pkt.cap8 = 32'(rsp.cap8_out);
    pkt.mark_due = 0;
    if (rsp.mark != 0) bottleneck.marked++;
    idle_cycles = 0;
  endfunction

  function void take_r_issue(cs_r_issue_t issue);
    foreach (rx_due[i])
      if (!rx_due[i].issued) begin
        if (issue.ctx != CTX_W'(rx_ctx[rx_due[i].agg]) || issue.t_ns != rx_due[i].t_ns)
          tb_error($sformatf("R lane issued ctx %0d t_ns %0d, the loop expected ctx %0d t_ns %0d",
                             issue.ctx, issue.t_ns, rx_ctx[rx_due[i].agg], rx_due[i].t_ns));
        rx_due[i].issued = 1;
        rx_due[i].issue_cycle = cycle;
        return;
      end
    tb_error($sformatf("R lane issued rx_pkt ctx %0d t_ns %0d with none of the loop due", issue.ctx,
                       issue.t_ns));
  endfunction

  // fb_out leaves R_WB cycles after the issue of the packet that closes or restarts a window
  function void take_fb_out(cs_fb_out_t fb);
    foreach (rx_due[i])
      if (rx_due[i].issued && rx_due[i].issue_cycle + 64'(R_WB) == cycle) begin
        int unsigned agg = rx_due[i].agg;
        if (fb.ctx != CTX_W'(rx_ctx[agg])) break;
        calendar.schedule(feedback[agg].carry(rx_due[i].t_ns, 32'(fb.ece), 32'(fb.cap8)));
        if (fb.cap8 != 0) fb_stamped++;
        return;
      end
    tb_error($sformatf("fb_out ctx %0d ece %0d matches no rx_pkt issued %0d cycles before", fb.ctx,
                       fb.ece, R_WB));
  endfunction

  // Slope in force for the row's next step, as the rate law picks it
  function real slope(cs_srow_t row, longint unsigned t);
    cs_param_t p = CS_PARAM_DEFAULT;
    real age = t > row.t_cap ? real'(t - row.t_cap) : 0.0;
    real r_int = real'(row.r >> RATE_FRAC_W);
    real k_stale = 4.0 * real'(p.b_target) * 1.0e9;
    bit stale = age > 16.0 * real'(p.fb_floor) && r_int * age > 16.0 * k_stale;
    real r_min = real'(row.r_min) / 65536.0;
    if (stale || row.sig.tx_cap == 0) return real'(p.a_def);
    return r_min;
  endfunction

  // Time integral of r and a over the meter window, piecewise constant between operations
  function void integrate_rate(int unsigned agg, longint unsigned t);
    longint unsigned lo = t_row[agg] > t_settle ? t_row[agg] : t_settle;
    longint unsigned hi = t < t_end ? t : t_end;
    if (hi > lo) begin
      r_area[agg] += r_now[agg] * real'(hi - lo);
      a_area[agg] += a_now[agg] * real'(hi - lo);
    end
    if (t > t_row[agg]) t_row[agg] = t;
  endfunction

  function void take_row(int unsigned agg, cs_srow_t row);
    longint unsigned t = row.t_send > row.t_fb ? row.t_send : row.t_fb;
    integrate_rate(agg, t);
    r_now[agg] = real'(row.r) / 65536.0;
    a_now[agg] = slope(row, t);
  endfunction

  function void trace(cs_loop_event ev);
    string text = $sformatf("loop %2d s:", ev.index);
    real area;
    void'(bottleneck.occupancy(ev.t_ns));
    area = bottleneck.area_total - trace_area;
    trace_area = bottleneck.area_total;
    for (int a = 0; a < NUM_AGG; a++) begin
      text = {text, $sformatf(" | %0d ms %8.0f B/s, r %8.0f, ece %4d", rtt_us[a] / 1000,
                              real'(trace_bytes[a]) * 1.0e9 / real'(TRACE_NS), r_now[a],
                              feedback[a].last_ece)};
      trace_bytes[a] = 0;
    end
    $display("%s | queue %5.1f", text, area / real'(TRACE_NS));
  endfunction

  // -------------------------------------------------------------------------
  // Test
  // -------------------------------------------------------------------------

  static function string signed_percent(real fraction);
    if (fraction < 0.0) return $sformatf("-%0.1f %%", -100.0 * fraction);
    return $sformatf("+%0.1f %%", 100.0 * fraction);
  endfunction

  task run_loop();
    cs_loop_event ev;
    t_start = T0;
    t_settle = T0 + SETTLE_NS;
    t_end = T0 + RUN_NS;
    foreach (senders[i]) begin
      ev = new(t_start, EV_SEND, i);
      calendar.schedule(ev);
    end
    ev = new(t_settle, EV_METER);
    calendar.schedule(ev);
    for (int s = 1; 64'(s) * TRACE_NS <= RUN_NS; s++) begin
      ev = new(t_start + 64'(s) * TRACE_NS, EV_TRACE, s);
      calendar.schedule(ev);
    end

    cycle = 0;
    idle_cycles = 0;
    events = 0;
    forever begin
      dispatch();
      if (finished()) break;
      @(posedge env.vif.clk);
      cycle++;
      idle_cycles++;
      sample();
      if (idle_cycles > STALL_CYCLES) begin
        tb_error($sformatf("loop stalled for %0d cycles with %0d sends, %0d observations and %0d packets due",
                           STALL_CYCLES, send_due.size(), egress_due.size(), rx_due.size()));
        return;
      end
    end
  endtask

  virtual task body();
    real window_s;
    real rate[NUM_AGG];
    real r_mean[NUM_AGG];
    real a_mean[NUM_AGG];
    real standing;
    real q_star;
    real spread;
    real q_error;
    int status;
    string python;
    string command;
    logic [31:0] data;

    build();
    open_all();
    run_loop();
    settle();

    // Both aggregates must have left slow start
    for (int a = 0; a < NUM_AGG; a++) begin
      read_ctx(tx_ctx[a]);
      env.read_ok(REG_RES_ECE, data);
      if (data[31:30] != REGIME_AVOIDANCE)
        tb_error($sformatf("ctx %0d ends in regime %0d, not congestion avoidance", tx_ctx[a],
                           data[31:30]));
      if (feedback[a].carried == 0) tb_error($sformatf("ctx %0d never got feedback", tx_ctx[a]));
    end
    if (fb_stamped == 0) tb_error("no feedback carried a capacity code");

    // Figures over the meter window
    window_s = real'(t_end - t_settle) / 1.0e9;
    standing = bottleneck.mean_occupancy(t_end);
    q_star = 64.0 / (real'(CS_PARAM_DEFAULT.t_probe) / 1.0e9);
    for (int a = 0; a < NUM_AGG; a++) begin
      rate[a] = 0.0;
      foreach (senders[i]) if (senders[i].agg == a) rate[a] += real'(senders[i].counted) / window_s;
      integrate_rate(a, t_end);
      r_mean[a] = r_area[a] / real'(t_end - t_settle);
      a_mean[a] = a_area[a] / real'(t_end - t_settle);
      q_star += 64.0 * a_mean[a] / r_mean[a] / real'(NUM_AGG);
    end
    spread = rate[0] > rate[1] ? rate[0] / rate[1] - 1.0 : rate[1] / rate[0] - 1.0;
    q_error = standing / q_star - 1.0;

    $display("rtt_fair: %0d loop events in %0d cycles, %0d packets, %0d feedbacks, %0d observations (%0d marked), peak queue %0d",
             events, cycle, next_id, feedback[0].carried + feedback[1].carried,
             bottleneck.observed, bottleneck.marked, bottleneck.peak);
    for (int a = 0; a < NUM_AGG; a++)
      $display("rtt_fair: RTT %2d ms: mean rate %9.0f B/s, mean paced r %9.0f B/s, slope a %7.0f B/s^2",
               rtt_us[a] / 1000, rate[a], r_mean[a], a_mean[a]);
    $display("rtt_fair: rates %0.1f %% apart (limit %0.0f %%), queue %0.2f packets, q* %0.2f packets, %s (limit %0.0f %%)",
             100.0 * spread, 100.0 * RATE_TOLERANCE, standing, q_star, signed_percent(q_error),
             100.0 * QUEUE_TOLERANCE);

    // The floating-point model of the same loop, side by side
    if (!$value$plusargs("PYTHON=%s", python)) python = "python3";
    command = $sformatf({"%s scripts/loop_check.py --rtt-ms %0.3f %0.3f --capacity-bps %0.1f",
                         " --size %0d --seconds %0.3f --settle %0.3f --design-rates %0.1f %0.1f",
                         " --design-queue %0.4f --design-q-star %0.4f"}, python,
                        real'(rtt_us[0]) / 1000.0, real'(rtt_us[1]) / 1000.0,
                        8.0 * BOTTLENECK_RATE, PKT_BYTES, real'(RUN_NS) / 1.0e9,
                        real'(SETTLE_NS) / 1.0e9, rate[0], rate[1], standing, q_star);
    $fflush();
    status = $system(command);
    if (status != 0) tb_error($sformatf("loop_check.py failed with status %0d", status));

    if (spread > RATE_TOLERANCE)
      tb_error($sformatf("mean rates %0.0f and %0.0f B/s are %0.1f %% apart", rate[0], rate[1],
                         100.0 * spread));
    if (q_error > QUEUE_TOLERANCE || q_error < -QUEUE_TOLERANCE)
      tb_error($sformatf("standing queue %0.2f packets is %s off q* %0.2f", standing,
                         signed_percent(q_error), q_star));
  endtask

endclass
