// Errors on every channel in every cycle while the log stays full: counters, merging, drops,
// the order of the log and the 64-cycle bound
class cs_test_error_flood_full extends cs_test_mem;

  localparam int unsigned CTX_OPEN_A = 700;
  localparam int unsigned CTX_OPEN_B = 701;
  localparam int unsigned CTX_CLOSED = 750;
  localparam int unsigned FLOW_A = 7100;
  localparam int unsigned FLOW_B = 7101;
  localparam int unsigned NUM_REPORTER = 6;
  localparam int unsigned REGRESS_ROUND = 200;
  localparam int unsigned MIXED_ROUND = 400;
  localparam int unsigned BOUND = 64;
  localparam logic [T_W-1:0] T_LOW = 64'd500_000_000;

  // Timestamps: the largest accepted so far, and a low run for regressions
  logic [T_W-1:0] t_high[4];
  logic [T_W-1:0] t_low[4];

  // Staging registers and FIFO as the control chapter describes them, fed with
  // the reports that reach the control block
  bit stage_valid[NUM_REPORTER];
  cs_err_t stage_entry[NUM_REPORTER];
  int unsigned stage_count[NUM_REPORTER];
  int unsigned pointer;
  int unsigned fifo_level;
  bit fifo_limited;
  cs_err_t moved[$];
  int unsigned moved_count[$];
  int unsigned dropped;
  int unsigned offered;
  longint unsigned offered_by[NUM_SOURCE][16];

  // Accepted events of each channel and the cycle each one was answered or counted
  bit measuring;
  longint unsigned cycle;
  longint unsigned accept_cycle[4][$];
  logic [FLOW_W-1:0] accept_index[4][$];
  logic [T_W-1:0] accept_t[4][$];
  bit accept_answered[4][$];
  longint signed done_cycle[4][$];
  logic [T_W-1:0] seen_high[4];
  int unsigned next_send_rsp;
  int unsigned next_egr_rsp;

  virtual function string name();
    return "error_flood_full";
  endfunction

  // -------------------------------------------------------------------------
  // Log model
  // -------------------------------------------------------------------------

  function void log_cycle(bit valid[NUM_REPORTER], cs_err_t report[NUM_REPORTER]);
    int mover = -1;
    if (!fifo_limited || fifo_level < env.cfg.log_depth) begin
      for (int k = 0; k < NUM_REPORTER; k++) begin
        int unsigned r = (pointer + k) % NUM_REPORTER;
        if (stage_valid[r]) begin
          mover = r;
          break;
        end
      end
    end
    if (mover >= 0) begin
      moved.push_back(stage_entry[mover]);
      moved_count.push_back(stage_count[mover]);
      stage_valid[mover] = 0;
      fifo_level++;
      pointer = (mover + 1) % NUM_REPORTER;
    end
    for (int r = 0; r < NUM_REPORTER; r++) begin
      if (!valid[r] || report[r].cause inside {ERR_NONE, ERR_SBE}) continue;
      offered++;
      offered_by[report[r].source][report[r].cause]++;
      if (!stage_valid[r]) begin
        stage_valid[r] = 1;
        stage_entry[r] = report[r];
        stage_count[r] = 1;
      end else if (stage_entry[r].cause == report[r].cause
                   && stage_entry[r].source == report[r].source) begin
        if (stage_count[r] < 65535) stage_count[r]++;
      end else dropped++;
    end
  endfunction

  // The staged entries that move on once software frees slots
  function void log_drain();
    bit none[NUM_REPORTER];
    cs_err_t nothing[NUM_REPORTER];
    fifo_limited = 0;
    for (int i = 0; i < NUM_REPORTER; i++) none[i] = 0;
    for (int i = 0; i < NUM_REPORTER; i++) log_cycle(none, nothing);
  endfunction

  // -------------------------------------------------------------------------
  // Monitor: reports, acceptances and answers of the cycle that just ended
  // -------------------------------------------------------------------------

  function void monitor();
    bit valid[NUM_REPORTER];
    cs_err_t report[NUM_REPORTER];
    cycle++;
    if (env.vif.rst_n !== 1'b1) return;
    for (int s = 0; s < 4; s++) begin
      valid[s] = probe.evq_err_valid[s];
      report[s] = probe.evq_err[s];
    end
    valid[SRC_SLANE] = probe.s_err_valid;
    report[SRC_SLANE] = probe.s_err;
    valid[SRC_RLANE] = probe.r_err_valid;
    report[SRC_RLANE] = probe.r_err;
    log_cycle(valid, report);
    if (!measuring) return;

    if (env.vif.send_valid) accept(SRC_SEND, 32'(env.vif.send_req.ctx), env.vif.send_req.t_ns, 1);
    if (env.vif.fb_valid) accept(SRC_FB, 32'(env.vif.fb_in.ctx), env.vif.fb_in.t_ns, 0);
    if (env.vif.rx_valid) accept(SRC_RX, 32'(env.vif.rx_pkt.ctx), env.vif.rx_pkt.t_ns, 0);
    if (env.vif.egr_valid)
      accept(SRC_EGRESS, 32'(env.vif.egr_obs.port), env.vif.egr_obs.t_ns,
             env.vif.egr_obs.t_ns >= seen_high[SRC_EGRESS]);
    for (int r = 0; r < NUM_REPORTER; r++) if (valid[r]) counted(report[r]);

    // Answers come in acceptance order among the events that get one
    if (env.vif.send_rsp_valid) answer(SRC_SEND, next_send_rsp);
    if (env.vif.egr_rsp_valid) answer(SRC_EGRESS, next_egr_rsp);
  endfunction

  function void accept(int unsigned channel, int unsigned index, logic [T_W-1:0] t_ns,
                       bit answered);
    accept_cycle[channel].push_back(cycle);
    accept_index[channel].push_back(FLOW_W'(index));
    accept_t[channel].push_back(t_ns);
    accept_answered[channel].push_back(answered);
    done_cycle[channel].push_back(-1);
    if (t_ns > seen_high[channel]) seen_high[channel] = t_ns;
  endfunction

  function void answer(int unsigned channel, inout int unsigned next);
    while (next < accept_answered[channel].size() && !accept_answered[channel][next]) next++;
    if (next >= accept_answered[channel].size()) begin
      tb_error($sformatf("answer on channel %0d in cycle %0d with none due", channel, cycle));
      return;
    end
    if (done_cycle[channel][next] < 0) done_cycle[channel][next] = cycle;
    next++;
  endfunction

  // A report reads in its counter two cycles after it reaches the control block
  function void counted(cs_err_t report);
    int unsigned channel = report.source;
    if (report.cause inside {ERR_NONE, ERR_SBE} || channel > SRC_EGRESS) return;
    for (int i = 0; i < accept_cycle[channel].size(); i++)
      if (done_cycle[channel][i] < 0 && accept_t[channel][i] == report.t_ns
          && accept_index[channel][i] == report.index) begin
        done_cycle[channel][i] = cycle + 2;
        return;
      end
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  function logic [T_W-1:0] above(int unsigned channel);
    t_high[channel] += 64'($urandom_range(3, 1));
    return t_high[channel];
  endfunction

  function logic [T_W-1:0] below(int unsigned channel);
    t_low[channel] += 64'd1;
    return t_low[channel];
  endfunction

  function void flood_event(bit mixed);
    int unsigned pick = $urandom_range(9);
    int unsigned closed = CTX_CLOSED + $urandom_range(9);

    // send_req: regressed, to a closed aggregate, or paced
    if (!mixed || pick < 4) env.send(CTX_OPEN_A, FLOW_A, 500, below(SRC_SEND));
    else if (pick < 7) env.send(closed, FLOW_A, 500, above(SRC_SEND));
    else if (pick < 9) env.send(CTX_OPEN_A, FLOW_A, 500, above(SRC_SEND));
    else env.send(CTX_OPEN_B, FLOW_B, 500, above(SRC_SEND));

    // fb_in: regressed, to a closed aggregate, or ece out of range
    pick = $urandom_range(9);
    if (!mixed || pick < 4) env.fb(CTX_OPEN_A, 100, 0, below(SRC_FB));
    else if (pick < 7) env.fb(closed, 100, 0, above(SRC_FB));
    else env.fb(CTX_OPEN_B, 9000, 0, above(SRC_FB));

    // rx_pkt: regressed or to a closed receiver context
    pick = $urandom_range(9);
    if (!mixed || pick < 5) env.rx(CTX_OPEN_A, 10, 0, 1000, below(SRC_RX));
    else env.rx(closed, 10, 0, 1000, above(SRC_RX));

    // egress_obs: regressed or answered
    pick = $urandom_range(9);
    if (!mixed || pick < 5) env.egress($urandom_range(7), 3, 48'd100, 0, 0, below(SRC_EGRESS));
    else env.egress($urandom_range(7), 3, 48'd100, 0, 0, above(SRC_EGRESS));
  endfunction

  // -------------------------------------------------------------------------
  // Checks after the flood
  // -------------------------------------------------------------------------

  task check_bound();
    longint unsigned worst[4];
    int unsigned events = 0;
    for (int channel = 0; channel < 4; channel++) begin
      worst[channel] = 0;
      for (int i = 0; i < accept_cycle[channel].size(); i++) begin
        longint unsigned latency;
        events++;
        if (done_cycle[channel][i] < 0) begin
          tb_error($sformatf("channel %0d event of cycle %0d (index %0d, t_ns %0d) was neither answered nor counted",
                             channel, accept_cycle[channel][i], accept_index[channel][i],
                             accept_t[channel][i]));
          continue;
        end
        latency = done_cycle[channel][i] - accept_cycle[channel][i];
        if (latency > worst[channel]) worst[channel] = latency;
        if (latency > BOUND)
          tb_error($sformatf("channel %0d event of cycle %0d (t_ns %0d) answered or counted after %0d cycles",
                             channel, accept_cycle[channel][i], accept_t[channel][i], latency));
      end
    end
    $display("flood: %0d events accepted, worst cycles to answer or count: send %0d, fb %0d, rx %0d, egress %0d",
             events, worst[0], worst[1], worst[2], worst[3]);
  endtask

  task check_log_order(int unsigned dropped_before);
    cs_cmd_status_e st;
    cs_err_t err;
    logic [15:0] repeats;
    logic [31:0] data;
    bit valid;
    int unsigned total = 0;
    int unsigned popped = 0;

    env.read_check(REG_LOG_LEVEL, env.cfg.log_depth, '1, "LOG_LEVEL after the flood");
    env.read_check(REG_STATUS, 32'h18, 32'h18, "STATUS log and drop bits after the flood");
    env.read_check(REG_IRQ_STATUS, 32'h3, 32'h3, "IRQ_STATUS after the flood");
    env.read_ok(REG_LOG_DROPPED, data);
    if (data - dropped_before != dropped)
      tb_error($sformatf("LOG_DROPPED went up by %0d, the staging rules drop %0d", data - dropped_before,
                         dropped));

    log_drain();
    forever begin
      env.err_pop(st, err, repeats, valid);
      if (st == CST_EMPTY) break;
      if (popped >= moved.size()) begin
        tb_error($sformatf("log entry %0d (%s source %0d index %0d count %0d) beyond the %0d expected",
                           popped, err.cause.name(), err.source, err.index, repeats, moved.size()));
      end else if (err !== moved[popped] || repeats != moved_count[popped]) begin
        tb_error($sformatf("log entry %0d: %s source %0d index %0d t_ns %0d count %0d, expected %s source %0d index %0d t_ns %0d count %0d",
                           popped, err.cause.name(), err.source, err.index, err.t_ns, repeats,
                           moved[popped].cause.name(), moved[popped].source, moved[popped].index,
                           moved[popped].t_ns, moved_count[popped]));
      end
      total += repeats;
      popped++;
      if (popped > moved.size() + 8) break;
    end
    if (popped != moved.size())
      tb_error($sformatf("log gave %0d entries, expected %0d", popped, moved.size()));
    if (total + dropped != offered)
      tb_error($sformatf("entries count %0d errors and %0d were dropped, but %0d were offered", total,
                         dropped, offered));
    $display("flood: %0d errors offered, %0d entries standing for %0d of them, %0d dropped", offered,
             popped, total, dropped);
  endtask

  virtual task body();
    logic [31:0] dropped_before;
    int unsigned model_before;
    start_mem();
    cycle = 0;
    measuring = 0;
    pointer = 0;
    fifo_limited = 0;
    fork
      forever begin
        @(posedge env.vif.clk);
        monitor();
      end
    join_none

    open_ok(CTX_OPEN_A, MODE_MBECN, 1, 38'd50_000_000);
    open_ok(CTX_OPEN_B, MODE_FIXED, 2, 38'd20_000_000);
    join_ok(CTX_OPEN_A, FLOW_A);
    join_ok(CTX_OPEN_B, FLOW_B);

    // Each channel's largest time first, so that the low run regresses
    for (int channel = 0; channel < 4; channel++) begin
      t_high[channel] = T0 + 64'd1_000_000;
      t_low[channel] = T_LOW;
      seen_high[channel] = 0;
    end
    env.send(CTX_OPEN_A, FLOW_A, 500, t_high[SRC_SEND]);
    env.fb(CTX_OPEN_A, 0, 0, t_high[SRC_FB]);
    env.rx(CTX_OPEN_A, 0, 0, 500, t_high[SRC_RX]);
    env.egress(0, 0, 48'd0, 0, 0, t_high[SRC_EGRESS]);
    check_log("before the flood");
    env.read_ok(REG_LOG_DROPPED, dropped_before);

    // The log model starts empty with the FIFO in force
    moved.delete();
    moved_count.delete();
    fifo_level = 0;
    fifo_limited = 1;
    dropped = 0;
    offered = 0;
    foreach (offered_by[s, c]) offered_by[s][c] = 0;
    for (int channel = 0; channel < 4; channel++) seen_high[channel] = t_high[channel];
    next_send_rsp = 0;
    next_egr_rsp = 0;
    model_before = env.sb.err_log.size();
    measuring = 1;

    for (int i = 0; i < REGRESS_ROUND; i++) flood_event(0);
    for (int i = 0; i < MIXED_ROUND; i++) flood_event(1);
    settle(100);
    measuring = 0;

    if (offered != env.sb.err_log.size() - model_before)
      tb_error($sformatf("%0d errors reached the log, the model raised %0d", offered,
                         env.sb.err_log.size() - model_before));
    check_bound();
    env.check_counters();
    check_log_order(dropped_before);
    logged = env.sb.err_log.size();
    env.read_check(REG_LOG_LEVEL, '0, '1, "LOG_LEVEL after the pops");
    env.read_check(REG_STATUS, '0, 32'h8, "STATUS log bit after the pops");
  endtask

endclass
