// Fed-back ece and local mark just inside and just past the staleness horizon
class cs_test_staleness extends cs_test;

  // Rate state of one aggregate, as the rate-law chapter defines it
  typedef struct {
    cs_mode_e          mode;
    bit                seeded;
    bit                ss_done;
    logic [ECE_W-1:0]  tx_ece;
    logic [ECE_W-1:0]  m_prev;
    logic [ECN_W-1:0]  tx_loc;
    logic [CAP_W-1:0]  tx_cap;
    logic [RATE_W-1:0] r;
    logic [RATE_W-1:0] r_min;
    logic [RATE_W-1:0] r_bkt;
    logic [T_W-1:0]    t_ctrl;
    logic [T_W-1:0]    t_fb;
    logic [T_W-1:0]    t_loc;
    logic [T_W-1:0]    t_cap;
    logic [T_W-1:0]    t_bkt;
  } law_row_t;

  // What the last step of law_step chose, for the directed checks
  typedef struct {
    bit fb_stale;
    bit loc_stale;
    bit cap_stale;
    bit defaults;
    int unsigned level;  // 0 ECE, 1 LOC, 2 NONE
  } law_pick_t;

  cs_srow_t wb_row[int unsigned];
  law_row_t law[int unsigned];
  int unsigned flow_of[int unsigned];

  virtual function string name();
    return "staleness";
  endfunction

  // -------------------------------------------------------------------------
  // Rate law, exact integer arithmetic
  // -------------------------------------------------------------------------

  static function logic [127:0] law_secs(logic [T_W-1:0] ns);
    logic [127:0] clipped;
    clipped = (ns > 64'hFF_FFFF_FFFF) ? 128'h0FF_FFFF_FFFF : 128'(ns);
    return (clipped * 128'(INV_NS)) >> 28;
  endfunction

  static function logic [127:0] law_age(logic [T_W-1:0] t_now, logic [T_W-1:0] t_then);
    logic [T_W-1:0] age;
    age = cs_elapsed(t_now, t_then);
    return (age > 64'hFF_FFFF_FFFF) ? 128'h0FF_FFFF_FFFF : 128'(age);
  endfunction

  static function logic [127:0] law_decode(logic [CAP_W-1:0] code);
    return (128'(CAP_MANT[code%4]) << (code >> 2)) >> 14;
  endfunction

  static function logic [127:0] law_k_stale(cs_param_t p);
    return 128'(p.b_target) * 128'd4_000_000_000;
  endfunction

  static function law_row_t law_open(cs_param_t p, cs_mode_e mode, logic [RATE_INT_W-1:0] rate);
    law_row_t row;
    logic [RATE_INT_W-1:0] initial_rate;
    initial_rate = (mode == MODE_MBECN && rate == '0 || mode == MODE_NOP) ? p.r_seed : rate;
    if (mode != MODE_NOP) begin
      if (initial_rate < p.r_min_def) initial_rate = p.r_min_def;
      if (initial_rate > p.r_max) initial_rate = p.r_max;
    end
    row = '{mode: mode, default: '0};
    row.r = RATE_W'(initial_rate) << RATE_FRAC_W;
    row.r_bkt = row.r;
    row.r_min = RATE_W'(p.r_min_def) << RATE_FRAC_W;
    return row;
  endfunction

  // One control step on a row whose signals are recorded
  static function law_pick_t law_step(inout law_row_t row, input cs_param_t p,
                                      input logic [T_W-1:0] t,
                                      input logic [T_W-1:0] t_ctrl_before);
    law_pick_t pick;
    logic [127:0] dt;
    logic [127:0] dtc;
    logic [127:0] inv;
    logic [127:0] growth;
    logic [127:0] big_m;
    logic [127:0] level;
    logic [127:0] mark;
    logic [127:0] cp;
    logic [127:0] rise;
    logic [127:0] cut;
    logic [127:0] mult;
    logic [127:0] r_int;
    logic [127:0] slope;
    logic [127:0] add;
    logic [127:0] low;
    logic [127:0] high;
    logic signed [129:0] r1;
    logic signed [129:0] r2;
    logic signed [129:0] r_next;
    bit slow_start;
    bit restart;

    dt = 128'(cs_elapsed(t, t_ctrl_before));
    dtc = (dt < 128'(p.idle_cap)) ? dt : 128'(p.idle_cap);
    slow_start = !row.ss_done;
    inv = 128'(p.t_ss);
    if (!slow_start) inv = 128'(p.t_probe);
    inv = (128'd1 << 50) / inv;
    if (inv > 128'hFFFF_FFFF) inv = 128'hFFFF_FFFF;
    growth = (dtc * inv) >> 26;
    if (growth > 128'hFFFF_FFFF) growth = 128'hFFFF_FFFF;

    // Staleness against the rate entering the step
    r_int = 128'(row.r) >> 16;
    pick.fb_stale = law_age(t, row.t_fb) > 128'(p.fb_floor)
        && r_int * law_age(t, row.t_fb) > law_k_stale(p);
    pick.loc_stale = law_age(t, row.t_loc) > 128'(p.fb_floor)
        && r_int * law_age(t, row.t_loc) > law_k_stale(p);
    pick.cap_stale = law_age(t, row.t_cap) > 16 * 128'(p.fb_floor)
        && r_int * law_age(t, row.t_cap) > 16 * law_k_stale(p);

    // Level
    if (row.tx_ece != '0 && !pick.fb_stale) begin
      pick.level = 0;
      level = 128'(row.tx_ece);
    end else if (row.tx_loc != '0 && !pick.loc_stale) begin
      pick.level = 1;
      level = 32 * 128'(row.tx_loc);
    end else begin
      pick.level = 2;
      level = '0;
    end

    // Cut: proportional plus derivative, clamped to a halving
    big_m = 128'd1 << p.m_shift;
    mark = (level < big_m) ? level : big_m;
    cp = (mark * law_secs(64'(dt))) >> (8 + p.m_shift);
    if (cp > (128'd1 << 23)) cp = 128'd1 << 23;
    rise = (level > 128'(row.m_prev)) ? level - 128'(row.m_prev) : '0;
    if (rise > big_m) rise = big_m;
    cut = (rise << (22 - p.m_shift)) + cp;
    if (cut > (128'd1 << 23)) cut = 128'd1 << 23;
    if (slow_start) cut = '0;
    mult = (128'd1 << 24) + growth - cut;
    row.m_prev = ECE_W'(level);

    // Capacity floor and slope, or the defaults
    pick.defaults = pick.cap_stale || row.tx_cap == '0;
    slope = pick.defaults ? 128'(p.a_def) << 16 : 128'(row.r_min);
    add = slow_start ? '0 : (slope * law_secs(64'(dtc))) >> 32;
    low = pick.defaults ? 128'(p.r_min_def) << 16 : 128'(row.r_min);
    high = 128'(p.r_max) << 16;
    r1 = 130'(((128'(row.r) * mult) >> 24) + add);

    // Washout
    restart = 1;
    r2 = r1;
    if (!slow_start && dt <= 128'(p.idle_cap)) begin
      if (cs_elapsed(t, row.t_bkt) >= 64'(p.bucket)) r2 = r1 + (($signed(130'(row.r_bkt)) - r1) >>> 2);
      else restart = 0;
    end

    // Clamp
    r_next = r2;
    if (r_next < $signed(130'(low))) r_next = 130'(low);
    if (r_next > $signed(130'(high))) r_next = 130'(high);
    row.r = RATE_W'(r_next);
    if (restart) begin
      row.r_bkt = row.r;
      row.t_bkt = t;
    end
    row.t_ctrl = t;
    return pick;
  endfunction

  // A send (is_send) or fb_in on an open row: seed, record, and step when due
  static function bit law_event(inout law_row_t row, input cs_param_t p, input logic [T_W-1:0] t,
                                input bit is_send, input logic [ECN_W-1:0] mark,
                                input logic [ECE_IN_W-1:0] ece, input logic [CAP_W-1:0] cap8,
                                output law_pick_t pick);
    logic [127:0] target;
    logic [T_W-1:0] t_ctrl_before;
    bit seeded_before;

    seeded_before = row.seeded;
    if (!row.seeded) begin
      row.seeded = 1;
      row.t_ctrl = t;
      row.t_fb = t;
      row.t_loc = t;
      row.t_cap = t;
      row.t_bkt = t;
    end
    t_ctrl_before = row.t_ctrl;

    if (is_send) begin
      if (mark != '0) begin
        row.tx_loc = mark;
        row.t_loc = t;
        row.ss_done = 1;
      end
    end else begin
      row.tx_ece = ECE_W'(ece);
      row.t_fb = t;
      if (ece != '0) row.ss_done = 1;
      if (cap8 != '0) begin
        target = law_decode(cap8) >> 5;
        if (target < 128'(p.r_min_def)) target = 128'(p.r_min_def);
        if (target > 128'(p.r_min_ceil)) target = 128'(p.r_min_ceil);
        row.r_min = RATE_W'((128'(row.r_min) + (target << 16)) >> 1);
        row.tx_cap = cap8;
        row.t_cap = t;
      end
    end

    pick = '{default: 0};
    pick.level = 3;
    if (row.mode != MODE_MBECN || !seeded_before
        || cs_elapsed(t, t_ctrl_before) < 64'(p.ctrl_interval))
      return 0;
    pick = law_step(row, p, t, t_ctrl_before);
    return 1;
  endfunction

  // CTX_READ, checked against the model by the environment, and the rate it returned
  static task read_rate(cs_env env, int unsigned ctx, output logic [RATE_W-1:0] r);
    cs_cmd_status_e st;
    logic [31:0] low;
    logic [31:0] high;
    env.ctx_read(ctx, st);
    if (st != CST_OK) tb_error($sformatf("CTX_READ of ctx %0d gave %s", ctx, st.name()));
    env.read_ok(REG_RES_R_LO, low);
    env.read_ok(REG_RES_R_HI, high);
    r = {high[21:0], low};
  endtask

  static function string rate_text(logic [RATE_W-1:0] r);
    return $sformatf("%0d (%0.3f B/s)", r, real'(r) / 65536.0);
  endfunction

  // Sender rows as the lane writes them back
  task watch_rows();
    forever begin
      @(posedge env.vif.clk);
      if (env.obs.wb_send_valid) wb_row[int'(env.obs.wb_send_ctx)] = env.obs.wb_send_row;
    end
  endtask

  // -------------------------------------------------------------------------
  // Stimulus and checks
  // -------------------------------------------------------------------------

  // The worked example of the rate-law chapter, so the checks below stand on the text
  function void check_worked_example();
    law_row_t row;
    law_pick_t pick;
    logic [T_W-1:0] t;
    t = T0;
    row = law_open(CS_PARAM_DEFAULT, MODE_MBECN, 38'd1 << 20);
    row.seeded = 1;
    row.ss_done = 1;
    row.tx_ece = 256;
    row.t_fb = t;
    row.t_loc = t;
    row.t_cap = t;
    row.t_bkt = t - 64'd1_000_000;
    pick = law_step(row, CS_PARAM_DEFAULT, t, t - 64'd1_000_000);
    if (row.r != 54'd60_108_069_175)
      tb_error($sformatf("testbench rate law gives %0d on the worked example, the text 60108069175",
                         row.r));
  endfunction

  task open_probe(int unsigned ctx, cs_mode_e mode, int unsigned port,
                  logic [RATE_INT_W-1:0] rate);
    open_ok(ctx, mode, port, rate);
    join_ok(ctx, 2000 + ctx);
    flow_of[ctx] = 2000 + ctx;
    law[ctx] = law_open(env.sb.model.active, mode, rate);
  endtask

  function void fb_event(int unsigned ctx, int unsigned ece, int unsigned cap8, logic [T_W-1:0] t);
    law_pick_t pick;
    law_row_t row;
    env.fb(ctx, ece, cap8, t);
    row = law[ctx];
    void'(law_event(row, env.sb.model.active, t, 0, '0, ECE_IN_W'(ece), CAP_W'(cap8), pick));
    law[ctx] = row;
  endfunction

  function law_pick_t send_event(int unsigned ctx, int unsigned mark, logic [T_W-1:0] t,
                                 output bit stepped);
    law_pick_t pick;
    law_row_t row;
    env.send(ctx, flow_of[ctx], 1500, t);
    row = law[ctx];
    stepped = law_event(row, env.sb.model.active, t, 1, ECN_W'(mark), '0, '0, pick);
    law[ctx] = row;
    return pick;
  endfunction

  // Rate read back and written back against the rate law
  task check_rate(int unsigned ctx, string what, output logic [RATE_W-1:0] r);
    read_rate(env, ctx, r);
    if (r != law[ctx].r)
      tb_error($sformatf("%s: CTX_READ rate %s, the rate law gives %s", what, rate_text(r),
                         rate_text(law[ctx].r)));
    if (!wb_row.exists(ctx)) tb_error($sformatf("%s: no sender row written back", what));
    else begin
      if (wb_row[ctx].r != law[ctx].r)
        tb_error($sformatf("%s: written rate %s, the rate law gives %s", what,
                           rate_text(wb_row[ctx].r), rate_text(law[ctx].r)));
      if (wb_row[ctx].r_min != law[ctx].r_min)
        tb_error($sformatf("%s: written floor %s, the rate law gives %s", what,
                           rate_text(wb_row[ctx].r_min), rate_text(law[ctx].r_min)));
    end
  endtask

  // Horizon max(4 * b_target / r, fb_floor) in ns, in real arithmetic
  function real horizon(logic [RATE_INT_W-1:0] rate);
    real by_rate;
    real floor_ns;
    by_rate = 4.0 * real'(env.sb.model.active.b_target) / real'(rate) * 1.0e9;
    floor_ns = real'(env.sb.model.active.fb_floor);
    return (by_rate > floor_ns) ? by_rate : floor_ns;
  endfunction

  static function logic [T_W-1:0] floor_ns(real ns);
    longint unsigned whole;
    whole = longint'(ns);
    if (real'(whole) > ns) whole--;
    return whole;
  endfunction

  // One signal recorded at t, one control step at t + age. A cut must follow exactly when
  // the age is inside the horizon.
  task probe(int unsigned ctx, cs_mode_e mode, logic [RATE_INT_W-1:0] rate, bit local_mark,
             int unsigned strength, bit past, ref logic [T_W-1:0] t,
             ref logic [T_W-1:0] t_egress);
    law_pick_t pick;
    law_row_t prior;
    law_row_t with_signal;
    law_row_t without_signal;
    logic [T_W-1:0] age;
    logic [T_W-1:0] t_step;
    logic [RATE_W-1:0] r;
    logic [31:0] data;
    int unsigned port;
    bit stepped;
    string what;

    port = local_mark ? 1 + ctx % 4 : 7;
    age = floor_ns(horizon(rate)) + (past ? 64'd1 : 64'd0);
    what = $sformatf("ctx %0d %s at %0d B/s, %s %0d aged %0d ns (%s the horizon)", ctx,
                     mode.name(), rate, local_mark ? "local mark" : "ece", strength, age,
                     past ? "past" : "inside");
    open_probe(ctx, mode, port, rate);

    // The signal: a mark on the port (queued / 4), or an ece fed back
    t += 64'd1_000;
    if (local_mark) begin
      t_egress = t;
      env.egress(port, 4 * strength, 48'd1_000, 0, 0, t_egress);
      settle(20);
      void'(send_event(ctx, strength, t, stepped));
      settle(20);
      env.egress(port, 0, 48'd2_000, 0, 0, t_egress);
    end else begin
      fb_event(ctx, strength, 0, t);
    end
    settle(20);

    // The step
    t_step = t + age;
    prior = law[ctx];
    pick = send_event(ctx, 0, t_step, stepped);
    settle(20);
    check_rate(ctx, what, r);
    read_check_age(local_mark ? REG_RES_AGE_LOC_LO : REG_RES_AGE_FB_LO, age, what);
    t = t_step;

    if (mode != MODE_MBECN) begin
      if (law[ctx].r != prior.r) tb_error($sformatf("%s: rate law stepped a %s row", what, mode.name()));
      return;
    end
    if (!stepped) begin
      tb_error($sformatf("%s: no control step", what));
      return;
    end

    // The rate the step gives with the signal used and with it ignored
    with_signal = prior;
    with_signal.t_fb = t_step;
    with_signal.t_loc = t_step;
    without_signal = prior;
    without_signal.tx_ece = '0;
    without_signal.tx_loc = '0;
    void'(law_step(with_signal, env.sb.model.active, t_step, prior.t_ctrl));
    void'(law_step(without_signal, env.sb.model.active, t_step, prior.t_ctrl));
    if (with_signal.r >= without_signal.r)
      tb_error($sformatf("%s: a fresh signal gives no cut (%s against %s)", what,
                         rate_text(with_signal.r), rate_text(without_signal.r)));
    if (pick.level != (past ? 2 : (local_mark ? 1 : 0)))
      tb_error($sformatf("%s: testbench rate law picked level %0d", what, pick.level));
    if (r != (past ? without_signal.r : with_signal.r))
      tb_error($sformatf("%s: rate %s, expected %s (signal %s)", what, rate_text(r),
                         rate_text(past ? without_signal.r : with_signal.r),
                         past ? "ignored" : "used"));
    $display("staleness: %s: rate %s -> %s, cut %s", what, rate_text(prior.r), rate_text(r),
             (r < without_signal.r) ? "yes" : "no");
  endtask

  task read_check_age(logic [11:0] addr, logic [T_W-1:0] age, string what);
    env.read_check(addr, age[31:0], '1, {what, ", age low word"});
    env.read_check(addr + 12'h4, age[63:32], '1, {what, ", age high word"});
  endtask

  virtual task body();
    logic [T_W-1:0] t;
    logic [T_W-1:0] t_egress;
    logic [RATE_INT_W-1:0] high_rate;
    logic [RATE_INT_W-1:0] floor_rate;

    fork
      watch_rows();
    join_none
    check_worked_example();
    high_rate = 38'd1 << 30;
    floor_rate = CS_PARAM_DEFAULT.r_min_def;
    t = T0;
    t_egress = T0;

    // ece, then the local mark, at 2^30 B/s and at the floor
    probe(100, MODE_MBECN, high_rate, 0, 96, 0, t, t_egress);
    probe(101, MODE_MBECN, high_rate, 0, 96, 1, t, t_egress);
    probe(102, MODE_MBECN, high_rate, 1, 3, 0, t, t_egress);
    probe(103, MODE_MBECN, high_rate, 1, 3, 1, t, t_egress);
    probe(104, MODE_MBECN, floor_rate, 0, 96, 0, t, t_egress);
    probe(105, MODE_MBECN, floor_rate, 0, 96, 1, t, t_egress);
    probe(106, MODE_MBECN, floor_rate, 1, 3, 0, t, t_egress);
    probe(107, MODE_MBECN, floor_rate, 1, 3, 1, t, t_egress);

    // At the floor an ece of 1 cuts less than the slope adds, so the cut shows above the floor
    probe(111, MODE_MBECN, floor_rate, 0, 1, 0, t, t_egress);
    probe(112, MODE_MBECN, floor_rate, 0, 1, 1, t, t_egress);

    // FIXED records the signals and keeps its rate
    probe(108, MODE_FIXED, high_rate, 0, 96, 0, t, t_egress);
    probe(109, MODE_FIXED, high_rate, 0, 96, 1, t, t_egress);
    probe(110, MODE_FIXED, floor_rate, 1, 3, 1, t, t_egress);
  endtask

endclass
