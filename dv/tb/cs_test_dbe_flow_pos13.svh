// A flow row repaired by the operation right ahead of an idle-credit send of the flow's aggregate
class cs_test_dbe_flow_pos13 extends cs_test_mem;

  localparam int unsigned CTX_X = 700;
  localparam int unsigned CTX_Y = 701;
  localparam int unsigned CTX_Z = 702;
  localparam int unsigned FLOW_Z = 9000;
  localparam logic [T_W-1:0] GAP_NS = 64'd100_000_000;

  typedef struct {
    longint unsigned cycle;
    cs_sop_e op;
    int unsigned ctx;
    int unsigned flow;
    logic [T_W-1:0] t_ns;
  } issue_t;

  logic [T_W-1:0] t;
  issue_t issues[$];
  logic [VT_W-1:0] wb_vt_x;
  logic [VT_W-1:0] vt_start;
  int unsigned cases;

  virtual function string name();
    return "dbe_flow_pos13";
  endfunction

  virtual function longint unsigned budget();
    return 1_000_000;
  endfunction

  // S-lane issues and the last V of X written back, by env.cycle at the falling edge
  task watch();
    fork
      forever begin
        @(probe.sampled);
        if (env.obs.s_valid && env.obs.s_issue.op != SOP_NONE) begin
          issues.push_back('{env.cycle, env.obs.s_issue.op, 32'(env.obs.s_issue.ctx),
                             32'(env.obs.s_issue.flow), env.obs.s_issue.t_ns});
          if (issues.size() > 4096) void'(issues.pop_front());
        end
        if (env.obs.wb_send_valid && 32'(env.obs.wb_send_ctx) == CTX_X)
          wb_vt_x = env.obs.wb_send_row.vt;
      end
    join_none
  endtask

  function int find_issue(cs_sop_e op, int unsigned ctx, logic [T_W-1:0] t_ns);
    for (int i = issues.size() - 1; i >= 0; i--)
      if (issues[i].op == op && issues[i].ctx == ctx && issues[i].t_ns == t_ns) return i;
    return -1;
  endfunction

  // Flow f of X with F = V + 20,000 B, and flow g of X with F = V + 75,000 B.
  // After the idle send g leads the serial V by 25,000 B and trails a V that
  // took the full increment of 100,000 B, and its last deadline is past.
  task prepare(int unsigned f, int unsigned g);
    join_ok(CTX_X, f);
    join_ok(CTX_X, g);
    t += 64'd1_000;
    env.send(CTX_X, f, 20_000, t);
    t += 64'd1_000;
    env.send(CTX_X, g, 65_535, t);
    t += 64'd1_000;
    env.send(CTX_X, g, 9_465, t);
    settle_rows();
  endtask

  // Word 1 of row f, bits 45 and 46, so the stored F reads 2^37 B ahead
  task flip_finish(int unsigned f, bit tell);
    int unsigned bits[$] = '{CODE_W + 45, CODE_W + 46};
    flip_bits(RAM_FLOW, f, bits, 1, 0);
    if (tell) tell_model(RAM_FLOW, f, 16'b010, '0);
  endtask

  // The idle send of X was issued one cycle after op on flow f, its V matches
  // the model in the write-back, and g's next deadline is the model's
  task check_case(int unsigned f, int unsigned g, cs_sop_e op, logic [T_W-1:0] t_idle,
                  string what);
    int index;
    logic [VT_W-1:0] vt_before;
    logic [VT_W-1:0] vt_model;
    logic [T_W-1:0] t_next;
    cs_send_rsp_t expected;
    bit found;

    index = find_issue(SOP_SEND, CTX_X, t_idle);
    if (index < 1 || issues[index-1].cycle + 1 != issues[index].cycle
        || issues[index-1].op != op || issues[index-1].flow != f)
      tb_error($sformatf("%s: the idle send of flow %0d was not issued one cycle after a %s of it",
                         what, f, op.name()));
    vt_model = env.sb.model.srow(CTX_X).vt;
    if (wb_vt_x !== vt_model)
      tb_error($sformatf("%s: V of ctx %0d written back %0d, model %0d (56.8)", what, CTX_X,
                         wb_vt_x, vt_model));
    vt_before = vt_model;

    t_next = t_idle + 64'd1_000;
    env.send(CTX_X, g, 1500, t_next);
    found = 0;
    for (int cycle = 0; cycle < 200 && !found; cycle++) begin
      @(probe.sampled);
      foreach (env.sb.send_exp[i])
        if (env.sb.send_exp[i].req.flow == FLOW_W'(g) && env.sb.send_exp[i].t_ns == t_next) begin
          expected = env.sb.send_exp[i].rsp;
          found = 1;
        end
    end
    settle_rows();
    if (expected.deadline_ns == t_next)
      tb_error($sformatf("%s: the model gives flow %0d no wait, so the check is void", what, g));
    if (!found) tb_error($sformatf("%s: no expected send_rsp for flow %0d", what, g));
    else if (!last_rsp.exists(g) || last_rsp[g] !== expected)
      tb_error($sformatf("%s: flow %0d deadline %0d ns after t, model %0d ns", what, g,
                         last_rsp.exists(g) ? last_rsp[g].deadline_ns - t_next : 0,
                         expected.deadline_ns - t_next));
    $display("%s: V step %0d B, flow %0d waits %0d ns", what, (vt_before - vt_start) >> 8, g,
             expected.deadline_ns - t_next);
    cases++;
  endtask

  // P is a send of Y on flow f, which the flip leaves bound to X and lost
  task by_send(int unsigned f, int unsigned g);
    longint unsigned at;
    prepare(f, g);
    vt_start = env.sb.model.srow(CTX_X).vt;
    wait_quiet(RAM_FLOW, f);
    flip_finish(f, 1);
    t += GAP_NS;
    at = soon();
    env.send(CTX_Y, f, 1500, t, at);
    env.send(CTX_X, f, 1500, t + 1, at + 1);
    settle_rows();
    check_case(f, g, SOP_SEND, t + 1, "repair by a send of another aggregate");
    t += 64'd2_000;
    check_log("repair by a send of another aggregate");
    check_ecc("repair by a send of another aggregate");
  endtask

  // P is the scrub of row f. The lane scrubs in every idle cycle, stepping
  // the pointers by one, so a calibration send gives the cycle its issue
  // takes relative to the cycle asked of the source.
  task by_scrub(int unsigned f, int unsigned g);
    longint unsigned at;
    int issued;
    longint signed lag;
    int unsigned rows = env.cfg.num_flow;
    int unsigned scrub_ctx;
    logic [T_W-1:0] t_probe;

    prepare(f, g);
    t += 64'd1_000;
    t_probe = t;
    at = soon(8);
    env.send(CTX_Z, FLOW_Z, 100, t_probe, at);
    settle_rows();
    issued = find_issue(SOP_SEND, CTX_Z, t_probe);
    if (issued < 1 || issues[issued-1].op != SOP_SCRUB
        || issues[issued-1].cycle + 1 != issues[issued].cycle) begin
      tb_error("scrub case: the calibration send did not follow a scrub");
      return;
    end
    lag = longint'(issues[issued].cycle) - longint'(at);
    $display("scrub case: a send asked for cycle %0d issued in cycle %0d", at,
             issues[issued].cycle);

    vt_start = env.sb.model.srow(CTX_X).vt;
    wait_quiet(RAM_FLOW, f, 400);
    flip_finish(f, 0);
    t += GAP_NS;

    // Issue the send in the cycle after the scrub of f. The model takes that
    // scrub ahead of the send, as the lane will.
    forever begin
      int unsigned ahead;
      @(probe.sampled);
      if (!(env.obs.s_valid && env.obs.s_issue.op == SOP_SCRUB)) continue;
      ahead = (f + rows - 32'(env.obs.s_issue.flow)) % rows;
      if (ahead < 16 || ahead > 300) continue;
      at = longint'(env.cycle) + ahead + 1 - lag;
      scrub_ctx = (32'(env.obs.s_issue.ctx) + ahead) % env.cfg.num_ctx;
      break;
    end
    tell_model(RAM_FLOW, f, 16'b010, '0);
    env.sb.model.scrub_send(scrub_ctx, f);
    env.sb.s_last_row[scrub_ctx] = env.sb.model.srow(scrub_ctx);
    env.send(CTX_X, f, 1500, t, at);
    settle_rows();
    check_case(f, g, SOP_SCRUB, t, "repair by the scrubber");
    t += 64'd2_000;
    check_log("repair by the scrubber");
    check_ecc("repair by the scrubber");
  endtask

  virtual task body();
    start_mem();
    watch();
    t = T0;
    // A fixed rate keeps r at 10^6 B/s, so the steps are those of the worked case
    open_ok(CTX_X, MODE_FIXED, 1, 38'd1_000_000);
    open_ok(CTX_Y, MODE_MBECN, 1, 38'd1_000_000);
    open_ok(CTX_Z, MODE_MBECN, 2, 38'd1_000_000);
    join_ok(CTX_Y, 9100);
    join_ok(CTX_Z, FLOW_Z);
    by_send(9200, 9201);
    by_scrub(9300, 9301);
    report_flips();
    if (cases != 2) tb_error($sformatf("%0d of 2 cases checked", cases));
  endtask

endclass
