// Idle credit at the floor rate: gaps around the 50 ms cap, then sends in consecutive cycles
class cs_test_floor_idle extends cs_test;

  typedef cs_test_staleness::law_row_t law_row_t;
  typedef cs_test_staleness::law_pick_t law_pick_t;

  // A send as the idle-credit rule sees it, in real arithmetic
  typedef struct {
    int unsigned    ctx;
    int unsigned    flow;
    logic [T_W-1:0] t_ns;
    real            wait_ns;
    real            slack_ns;
    bit             idle;
  } expect_t;

  law_row_t law[int unsigned];
  real vt[int unsigned];
  real vt_error[int unsigned];
  logic [T_W-1:0] t_send[int unsigned];
  real finish[int unsigned];
  bit finish_valid[int unsigned];
  int unsigned ctx_of[int unsigned];

  expect_t expected[$];
  cs_send_rsp_t seen[$];
  logic [T_W-1:0] last_deadline[int unsigned];

  int unsigned n_plain;
  int unsigned n_idle;
  int unsigned n_owed;
  int unsigned n_one_packet;
  int unsigned n_checked;
  real worst_margin;

  virtual function string name();
    return "floor_idle";
  endfunction

  task watch_responses();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.send_rsp_valid) seen.push_back(env.vif.send_rsp);
    end
  endtask

  // -------------------------------------------------------------------------
  // Shadow pacer
  // -------------------------------------------------------------------------

  task open_aggregate(int unsigned ctx, cs_mode_e mode, logic [RATE_INT_W-1:0] rate);
    open_ok(ctx, mode, 6, rate);
    law[ctx] = cs_test_staleness::law_open(env.sb.model.active, mode, rate);
    vt[ctx] = 0.0;
    vt_error[ctx] = 0.0;
    foreach (ctx_of[flow]) if (ctx_of[flow] == ctx) finish_valid[flow] = 0;
  endtask

  task join_flow(int unsigned ctx, int unsigned flow);
    join_ok(ctx, flow);
    ctx_of[flow] = ctx;
    finish[flow] = vt[ctx];
    finish_valid[flow] = 1;
  endtask

  // V advance, start tag and wait of one send, pushed in acceptance order
  function void send(int unsigned ctx, int unsigned flow, int unsigned bytes, logic [T_W-1:0] t,
                     longint unsigned at = 0);
    expect_t item;
    law_pick_t pick;
    law_row_t row;
    real r_in;
    real r_out;
    real dt;
    real inc;
    real service;
    real burst;
    real owed;
    real start;
    real lead;
    real idle_cap;
    bit seeded;

    env.send(ctx, flow, bytes, t, at);
    idle_cap = real'(env.sb.model.active.idle_cap);
    r_in = real'(law[ctx].r) / 65536.0;
    seeded = law[ctx].seeded;
    row = law[ctx];
    void'(cs_test_staleness::law_event(row, env.sb.model.active, t, 1, '0, '0, '0, pick));
    law[ctx] = row;
    r_out = real'(row.r) / 65536.0;
    dt = seeded ? real'(cs_elapsed(t, t_send[ctx])) : 0.0;
    t_send[ctx] = t;

    // Each increment is short of the exact service by up to 1.1 LSB and 2^-30
    inc = r_in * dt / 1.0e9;
    item.idle = dt > idle_cap;
    if (!item.idle) begin
      vt[ctx] += inc;
      n_plain++;
    end else begin
      service = r_in * idle_cap / 1.0e9;
      burst = (service > real'(bytes)) ? service : real'(bytes);
      owed = (finish_valid[flow] && finish[flow] > vt[ctx]) ? finish[flow] - vt[ctx] : 0.0;
      n_idle++;
      if (service < real'(bytes)) n_one_packet++;
      if (owed + burst < inc) begin
        vt[ctx] += owed + burst;
        n_owed++;
      end else vt[ctx] += inc;
      vt_error[ctx] += 1.1 / 256.0;
    end
    vt_error[ctx] += 1.1 / 256.0 + inc / 1073741824.0;

    // Start tag and wait
    start = (finish_valid[flow] && finish[flow] > vt[ctx]) ? finish[flow] : vt[ctx];
    lead = start - vt[ctx];
    finish[flow] = start + real'(bytes);
    finish_valid[flow] = 1;
    item.ctx = ctx;
    item.flow = flow;
    item.t_ns = t;
    item.wait_ns = lead / r_out * 1.0e9;
    item.slack_ns = item.wait_ns / 4096.0 + 1.0 + 2.0 * vt_error[ctx] / r_out * 1.0e9;
    expected.push_back(item);
  endfunction

  // Every deadline against the rule, with the per-flow clamp on the deadlines seen
  function void check_responses();
    while (expected.size() > 0 && seen.size() > 0) begin
      expect_t item;
      cs_send_rsp_t rsp;
      real low;
      real high;
      real clamp;
      real deadline;
      item = expected.pop_front();
      rsp = seen.pop_front();
      if (rsp.status != ST_OK || rsp.ctx != CTX_W'(item.ctx) || rsp.flow != FLOW_W'(item.flow)) begin
        tb_error($sformatf("send_rsp %s for the send of ctx %0d flow %0d at %0d",
                           send_rsp_text(rsp), item.ctx, item.flow, item.t_ns));
        continue;
      end
      clamp = last_deadline.exists(item.flow) ? real'(last_deadline[item.flow]) : 0.0;
      low = real'(item.t_ns) + item.wait_ns - item.slack_ns;
      high = real'(item.t_ns) + item.wait_ns + item.slack_ns;
      if (low < clamp) low = clamp;
      if (high < clamp) high = clamp;
      deadline = real'(rsp.deadline_ns);
      n_checked++;
      if (deadline < low || deadline > high)
        tb_error($sformatf("ctx %0d flow %0d at %0d%s: deadline %0d, rule %0.1f (wait %0.1f ns, slack %0.1f ns, last deadline %0.0f)",
                           item.ctx, item.flow, item.t_ns, item.idle ? " after idling" : "",
                           rsp.deadline_ns, real'(item.t_ns) + item.wait_ns, item.wait_ns,
                           item.slack_ns, clamp));
      else if (item.slack_ns > 0.0) begin
        real off;
        off = deadline - real'(item.t_ns) - item.wait_ns;
        if (off < 0.0) off = -off;
        if (deadline > clamp && off / item.slack_ns > worst_margin) worst_margin = off / item.slack_ns;
      end
      last_deadline[item.flow] = rsp.deadline_ns;
    end
    if (expected.size() != 0 || seen.size() != 0)
      tb_error($sformatf("%0d sends without a response, %0d responses without a send",
                         expected.size(), seen.size()));
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  // Owed service on two flows, the second owed three packets, a gap, then four sends in
  // consecutive cycles: the first flow twice, the second, and a third that never sent. The
  // credit is the first flow's lead plus a burst, so the second flow is still owed afterwards
  // and its wait shows where V went.
  task round(int unsigned ctx, int unsigned flows[3], int unsigned bytes, longint unsigned gap,
             ref logic [T_W-1:0] t);
    longint unsigned at;
    send(ctx, flows[0], bytes, t);
    for (int i = 1; i <= 3; i++) send(ctx, flows[1], bytes, t + 64'(1_000 * i));
    t += 64'd3_000;
    settle(20);
    check_responses();

    t += 64'(gap);
    at = soon();
    send(ctx, flows[0], bytes, t, at);
    send(ctx, flows[0], bytes, t + 64'd3, at + 1);
    send(ctx, flows[1], bytes, t + 64'd6, at + 2);
    send(ctx, flows[2], bytes, t + 64'd9, at + 3);
    t += 64'd9;
    settle(20);
    check_responses();
  endtask

  virtual task body();
    logic [T_W-1:0] t;
    logic [RATE_INT_W-1:0] floor_rate;
    longint unsigned gaps[4] = '{50_000_000, 50_000_001, 60_000_000, 2_000_000_000};
    int unsigned sizes[2] = '{1500, 64};
    int unsigned fixed_flows[3] = '{1300, 1301, 1302};
    int unsigned mbecn_flows[3] = '{1310, 1311, 1312};

    fork
      watch_responses();
    join_none
    n_plain = 0;
    n_idle = 0;
    n_owed = 0;
    n_one_packet = 0;
    n_checked = 0;
    worst_margin = 0.0;
    floor_rate = CS_PARAM_DEFAULT.r_min_def;

    // FIXED stays at the floor. MBECN is reopened at the floor before each round, and its
    // first send after the gap steps in slow start.
    open_aggregate(130, MODE_FIXED, floor_rate);
    open_aggregate(131, MODE_MBECN, floor_rate);
    foreach (fixed_flows[i]) join_flow(130, fixed_flows[i]);
    foreach (mbecn_flows[i]) join_flow(131, mbecn_flows[i]);
    t = T0;
    foreach (sizes[s])
      foreach (gaps[g]) begin
        round(130, fixed_flows, sizes[s], gaps[g], t);
        open_aggregate(131, MODE_MBECN, floor_rate);
        round(131, mbecn_flows, sizes[s], gaps[g], t);
      end

    // Idle again after the FIXED aggregate has run up a long lead on one flow
    for (int i = 0; i < 12; i++) send(130, fixed_flows[0], 1500, t + 64'(i));
    t += 64'd20;
    settle(20);
    check_responses();
    round(130, fixed_flows, 1500, 60_000_000, t);
    round(130, fixed_flows, 1500, 2_000_000_000, t);
    read_ctx(130);
    read_ctx(131);

    $display("floor_idle: %0d deadlines checked against the rule, worst error %0.3f of the slack",
             n_checked, worst_margin);
    $display("floor_idle: %0d plain advances, %0d idle credits, %0d of them the owed lead and a burst",
             n_plain, n_idle, n_owed);
    $display("floor_idle: %0d idle credits with a burst of one packet", n_one_packet);
    if (n_owed == 0 || n_owed == n_idle || n_one_packet == 0 || n_one_packet == n_idle)
      tb_error("floor_idle: an idle-credit case was not reached");
  endtask

endclass
