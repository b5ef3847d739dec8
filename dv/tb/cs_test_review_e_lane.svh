// The E-lane issue rule and the marks of held observations, seen at the ports
class cs_test_review_e_lane extends cs_test;

  localparam logic [11:0] REG_HOLD_E = 12'h0B0;
  localparam int unsigned CTX_A = 5;
  localparam int unsigned CTX_B = 6;
  localparam int unsigned FLOW_A = 5;
  localparam int unsigned FLOW_B = 6;
  localparam int unsigned PORT_A = 2;
  localparam int unsigned PORT_B = 3;

  // Issue rule of the specification, applied to the observations in acceptance order
  bit have_last;
  logic [T_W-1:0] last_accepted_t;
  longint unsigned last_issue;
  int unsigned last_port;
  longint unsigned rsp_due[$];
  int unsigned rsp_port[$];
  longint unsigned accept_cycle[$];
  longint unsigned held_cycles;
  longint unsigned held_seen;
  longint unsigned rsp_checked;
  longint unsigned worst_wait;

  // Marks as the E lane publishes them, per port in issue order, and the marks the
  // sends of the two aggregates must carry
  longint unsigned mark_issue[NUM_PORT_MAX][$];
  logic [ECN_W-1:0] mark_value[NUM_PORT_MAX][$];
  logic [T_W-1:0] mark_t[NUM_PORT_MAX][$];
  logic [ECN_W-1:0] send_mark[$];
  longint unsigned send_cycle[$];
  longint unsigned marks_checked;

  // Stimulus state per port
  logic [T_W-1:0] t;
  int unsigned queued[NUM_PORT_MAX];
  logic [DRAIN_W-1:0] drained[NUM_PORT_MAX];

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_e_lane";
  endfunction

  function void clear_rule();
    have_last = 0;
    last_accepted_t = '0;
    last_issue = 0;
    last_port = 0;
    rsp_due.delete();
    rsp_port.delete();
    accept_cycle.delete();
    held_cycles = 0;
    foreach (mark_issue[p]) begin
      mark_issue[p].delete();
      mark_value[p].delete();
      mark_t[p].delete();
    end
    send_mark.delete();
    send_cycle.delete();
  endfunction

  // An observation accepted in cycle c issues in c + 1 at the earliest, after the one
  // before it, and a cycle later again when that one has its port and issued in the
  // cycle just before. The answer follows its issue by E_LATENCY - 1 cycles.
  function void accepted(cs_egress_obs_t obs, longint unsigned cycle);
    int unsigned port = obs.port;
    longint unsigned issue;
    int unsigned mark;

    // A regressed observation is discarded and never reaches the lane
    if (obs.t_ns < last_accepted_t) return;
    last_accepted_t = obs.t_ns;

    issue = cycle + 1;
    if (have_last && issue <= last_issue) issue = last_issue + 1;
    if (have_last && port == last_port && issue == last_issue + 1) begin
      issue++;
      held_cycles++;
    end
    if (issue - cycle - 1 > worst_wait) worst_wait = issue - cycle - 1;
    have_last = 1;
    last_issue = issue;
    last_port = port;
    mark = obs.queued >> env.sb.model.active.q_shift;
    mark_issue[port].push_back(issue);
    mark_value[port].push_back(ECN_W'(mark > 255 ? 255 : mark));
    mark_t[port].push_back(obs.t_ns);
    rsp_due.push_back(issue + E_LATENCY - 1);
    rsp_port.push_back(port);
    accept_cycle.push_back(cycle);
  endfunction

  task watch();
    forever begin
      @(env.sampled);
      if (env.in_reset) begin
        clear_rule();
        continue;
      end
      if (env.vif.egr_rsp_valid) begin
        if (rsp_due.size() == 0)
          tb_error($sformatf("egress_rsp of port %0d in cycle %0d with no observation due",
                             env.vif.egr_rsp.port, env.cycle));
        else begin
          longint unsigned due = rsp_due.pop_front();
          int unsigned port = rsp_port.pop_front();
          longint unsigned at = accept_cycle.pop_front();
          rsp_checked++;
          if (due != env.cycle || port != env.vif.egr_rsp.port)
            tb_error($sformatf({"egress_rsp of port %0d in cycle %0d, expected port %0d in cycle %0d",
                                " (accepted in cycle %0d)"}, env.vif.egr_rsp.port, env.cycle, port,
                               due, at));
        end
      end
      if (rsp_due.size() > 0 && rsp_due[0] < env.cycle) begin
        tb_error($sformatf("egress_rsp of port %0d due in cycle %0d missing", rsp_port[0], rsp_due[0]));
        void'(rsp_due.pop_front());
        void'(rsp_port.pop_front());
        void'(accept_cycle.pop_front());
      end
      if (env.vif.send_rsp_valid) check_mark(env.vif.send_rsp);
      if (env.vif.send_valid) send_accepted(env.vif.send_req, env.cycle);
      if (env.vif.egr_valid) accepted(env.vif.egr_obs, env.cycle);
    end
  endtask

  // A send accepted in cycle c carries the mark of the last observation of its port
  // that issued in c - 1 or before, unless that one is more than fb_floor older
  function void send_accepted(cs_send_req_t req, longint unsigned cycle);
    int unsigned port = req.ctx == CTX_A ? PORT_A : PORT_B;
    logic [ECN_W-1:0] mark = '0;
    for (int i = mark_issue[port].size() - 1; i >= 0; i--)
      if (mark_issue[port][i] <= cycle - 1) begin
        if (req.t_ns <= mark_t[port][i] + 64'(env.sb.model.active.fb_floor)) mark = mark_value[port][i];
        break;
      end
    send_mark.push_back(mark);
    send_cycle.push_back(cycle);
  endfunction

  function void check_mark(cs_send_rsp_t rsp);
    logic [ECN_W-1:0] mark;
    longint unsigned cycle;
    if (send_mark.size() == 0) return;
    mark = send_mark.pop_front();
    cycle = send_cycle.pop_front();
    marks_checked++;
    if (rsp.first_hop_mark != mark)
      tb_error($sformatf("send of ctx %0d accepted in cycle %0d carries mark %0d, the issued marks give %0d",
                         rsp.ctx, cycle, rsp.first_hop_mark, mark));
  endfunction

  // One observation of a port, the queue shrinking by 15 so that a fold closes a window
  function void observe(int unsigned port, longint unsigned at = 0, int unsigned step_ns = 1_100_000);
    t += 64'(step_ns);
    if (queued[port] < 40) queued[port] = 1000;
    else queued[port] -= 15;
    drained[port] += DRAIN_W'($urandom_range(200_000, 20_000));
    env.egress(port, queued[port], drained[port], $urandom_range(30), $urandom_range(255), t, at);
  endfunction

  // Four observations of one port from a cycle shortly after the request rises, spending
  // the held credits, so that held observations meet the drain
  task burst_after_request(int unsigned start);
    @(env.sampled);
    while (!env.obs.quiesce_req) @(env.sampled);
    for (int k = 0; k < 4; k++) begin
      t += 64'd100;
      env.egress(PORT_A, 40 * (k + 1), drained[PORT_A], 0, 0, t, env.cycle + 64'(start + k));
    end
  endtask

  task check_hold_count(string where);
    logic [31:0] data;
    env.read_ok(REG_HOLD_E, data);
    if (64'(data) != held_cycles)
      tb_error($sformatf("%s: HOLD_E reads %0d, the issue rule gives %0d held cycles", where, data,
                         held_cycles));
    held_seen = data;
  endtask

  virtual task body();
    longint unsigned at;

    clear_rule();
    rsp_checked = 0;
    worst_wait = 0;
    marks_checked = 0;
    t = T0;
    foreach (queued[p]) queued[p] = 1000;
    foreach (drained[p]) drained[p] = DRAIN_W'({$urandom, $urandom});
    fork
      watch();
    join_none

    open_ok(CTX_A, MODE_MBECN, PORT_A);
    open_ok(CTX_B, MODE_MBECN, PORT_B);
    join_ok(CTX_A, FLOW_A);
    join_ok(CTX_B, FLOW_B);
    check_hold_count("after reset");

    // One port, observations 1, 2 and 3 cycles apart, each of them folding
    for (int rep = 0; rep < 24; rep++) observe(PORT_A);
    settle();
    for (int spacing = 2; spacing <= 3; spacing++) begin
      at = soon(6);
      for (int rep = 0; rep < 24; rep++) observe(PORT_A, at + 64'(spacing * rep));
      settle();
    end

    // Gaps below the fold spacing between folds, on the same port back to back
    for (int rep = 0; rep < 48; rep++) observe(PORT_A, 0, (rep % 3 == 0) ? 1_100_000 : 50_000);
    settle();
    check_hold_count("one port");

    // Two ports in every order the source gives, at full rate
    for (int rep = 0; rep < 200; rep++) observe($urandom_range(1) ? PORT_A : PORT_B);
    settle();
    for (int rep = 0; rep < 100; rep++) observe((rep % 4 < 2) ? PORT_A : PORT_B);
    settle();
    check_hold_count("two ports");

    // A regressed observation between two others is discarded and holds nothing
    for (int rep = 0; rep < 3; rep++) begin
      int unsigned middle = rep == 1 ? PORT_B : PORT_A;
      int unsigned last = rep == 2 ? PORT_B : PORT_A;
      at = soon(6);
      t += 64'd1_000;
      env.egress(PORT_A, 100, drained[PORT_A], 0, 0, t, at);
      env.egress(middle, 100, drained[middle], 0, 0, t - 64'd500, at + 1);
      t += 64'd1_000;
      env.egress(last, 100, drained[last], 0, 0, t, at + 2);
      settle();
    end
    check_hold_count("regressions");

    // Marks of held observations: four of one port back to back, then one of the other
    // port behind them, and a send of either port's aggregate in every cycle
    for (int rep = 0; rep < 4; rep++) begin
      at = soon(8);
      for (int k = 0; k < 4; k++) begin
        t += 64'd100;
        env.egress(PORT_A, 4 * (20 + 10 * rep + k), drained[PORT_A], 0, 0, t, at + 64'(k));
      end
      t += 64'd100;
      env.egress(PORT_B, 4 * (60 + rep), drained[PORT_B], 0, 0, t, at + 64'd5);
      for (int k = 0; k < 16; k++) begin
        t += 64'd10;
        if ((k + rep) % 2 == 0) env.send(CTX_A, FLOW_A, 200, t, at + 64'(k));
        else env.send(CTX_B, FLOW_B, 200, t, at + 64'(k));
      end
      settle();
    end
    check_hold_count("marks");

    // Held observations in a PARAM_LOAD drain run under the old set and its q_shift
    for (int rep = 0; rep < 8; rep++) begin
      cs_param_t set = CS_PARAM_DEFAULT;
      cs_cmd_status_e st;
      logic [15:0] violations;
      set.q_shift = 4'(2 + rep % 2);
      env.write_params(set);
      fork
        burst_after_request(1 + rep / 2);
      join_none
      env.param_load(st, violations);
      if (st != CST_OK) tb_error($sformatf("PARAM_LOAD gave %s", st.name()));
      settle();
    end
    check_hold_count("loads");

    // Reset with held observations queued, then the same port at the first credits
    for (int rep = 0; rep < 12; rep++) observe(PORT_A);
    fork
      env.reset(6);
      begin
        env.wait_cycles(3);
        for (int rep = 0; rep < 6; rep++) observe(PORT_A);
      end
    join
    clear_rule();
    env.wait_init_done();
    settle();
    check_hold_count("after the second reset");

    $display("review_e_lane: %0d egress_rsp cycles checked, %0d held cycles, longest wait %0d cycles, %0d marks checked",
             rsp_checked, held_seen, worst_wait, marks_checked);
    if (marks_checked < 64) tb_error($sformatf("only %0d marks checked", marks_checked));
    if (rsp_due.size() != 0) tb_error($sformatf("%0d egress_rsp never came", rsp_due.size()));
  endtask

endclass
