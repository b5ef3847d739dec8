// Unit test of cs_egress: marks, the MAX and MIN combines and the capacity
// estimator against a model, with per-port link models feeding it.
module tb_cs_egress;
  import cs_pkg::*;

  localparam int LATENCY = 10;
  localparam int EST_BITS = 40;
  localparam longint unsigned EST_MAX = (64'd1 << EST_BITS) - 1;
  localparam longint unsigned BYTES_MOD = 64'd1 << DRAIN_W;
  // Relative error of the reciprocal mantissa, with margin
  localparam real RECIP_ERROR = 2.0 ** -14.5;
  localparam longint unsigned NS_SCALE = 61035;

  logic                                         clk;
  logic                                         rst_n;
  cs_param_t                                    params;
  logic           [NUM_PORT_MAX-1:0]            mark_en;
  logic           [NUM_PORT_MAX-1:0]            stamp_en;
  logic                                         in_valid;
  cs_egress_obs_t                               in_obs;
  logic                                         rsp_valid;
  cs_egress_rsp_t                               rsp;
  logic           [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark;
  logic           [NUM_PORT_MAX-1:0][  T_W-1:0] port_mark_t;

  cs_egress u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .params_i     (params),
      .mark_en_i    (mark_en),
      .stamp_en_i   (stamp_en),
      .in_valid_i   (in_valid),
      .in_obs_i     (in_obs),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .port_mark_o  (port_mark),
      .port_mark_t_o(port_mark_t)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Estimator model. The window logic is exact. The estimate is kept as an
  // interval that holds the hardware value whatever its rounding of the
  // drain rate, and the code is checked against the codes of that interval.
  // ---------------------------------------------------------------------------

  typedef struct {
    bit              open;
    logic [T_W-1:0]  t_start;
    logic [T_W-1:0]  t_fold;
    longint unsigned bytes0;
    int              q0;
    longint          observations;
    longint          empties;
    bit              known;
    longint unsigned low;
    longint unsigned high;
  } window_t;

  typedef struct {
    longint           due;
    int               port;
    logic [ECN_W-1:0] mark;
    logic [ECN_W-1:0] ecn_out;
    logic [CAP_W-1:0] pkt_cap8;
    int               code_low;
    int               code_high;
  } expect_t;

  window_t                    windows            [NUM_PORT_MAX];
  expect_t                    expected           [           $];
  logic    [       ECN_W-1:0] visible_mark       [NUM_PORT_MAX];
  logic    [         T_W-1:0] visible_t          [NUM_PORT_MAX];
  bit                         pending_mark;
  int                         pending_port;
  logic    [       ECN_W-1:0] pending_value;
  logic    [         T_W-1:0] pending_t;
  logic    [NUM_PORT_MAX-1:0] stamp_history      [longint];

  longint                     cycle;
  int                         errors;
  int                         responses;
  int                         ambiguous;
  int                         nonzero_codes;
  int                         stamps_applied;
  int                         closes;
  int                         rejections;
  int                         stale_reopens;
  int                         replacements;
  int                         refused_rises;
  int                         decays;
  int                         same_port_closes;
  int                         alternating_closes;
  int                         holds;
  longint                     port_close_cycle   [NUM_PORT_MAX];
  int                         last_close_port;
  longint                     last_close_cycle;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Code of an estimate, from the leading one and the three quarter-step
  // thresholds of the mantissa
  function automatic int encode(longint unsigned value);
    int              lead;
    longint unsigned mantissa;
    int              code;
    if (value == 0) return 1;
    lead = 63;
    while ((value >> lead) == 0) lead--;
    mantissa = (lead >= 14) ? value >> (lead - 14) : value << (14 - lead);
    code = 4 * lead;
    for (int k = 1; k < 4; k++) if (mantissa >= longint'(CAP_MANT[k])) code++;
    return (code < 1) ? 1 : code;
  endfunction

  function automatic longint unsigned decay(longint unsigned estimate, longint unsigned rate);
    return estimate - (estimate >> 4) + (rate >> 4);
  endfunction

  function automatic logic [T_W-1:0] elapsed(logic [T_W-1:0] t_now, logic [T_W-1:0] t_then);
    return (t_now >= t_then) ? t_now - t_then : '0;
  endfunction

  task automatic reopen(int port, cs_egress_obs_t obs);
    windows[port].open = 1'b1;
    windows[port].t_start = obs.t_ns;
    windows[port].bytes0 = obs.drained_bytes;
    windows[port].q0 = obs.queued;
    windows[port].observations = 0;
    windows[port].empties = 0;
  endtask

  function automatic int leading_one(longint unsigned value);
    int lead = 63;
    while (lead > 0 && (value >> lead) == 0) lead--;
    return lead;
  endfunction

  // product * 2^shift, truncated and saturated at the estimate width
  function automatic longint unsigned scale(longint unsigned product, int shift);
    if (shift < 0) return product >> -shift;
    if (shift >= EST_BITS || (product >> (EST_BITS - shift)) != 0) return EST_MAX;
    return product << shift;
  endfunction

  // Bounds of the hardware drain rate. Every step follows the documented
  // arithmetic exactly except the reciprocal, whose mantissa is only known
  // to lie within RECIP_ERROR of 2^(exp + 16) / length.
  task automatic rate_bounds(longint unsigned delta, longint unsigned length,
                             output longint unsigned low, output longint unsigned high);
    int              lead;
    int              exponent;
    longint unsigned bytes_mant;
    longint unsigned scaled;
    real             mant;
    longint unsigned mant_low;
    longint unsigned mant_high;
    if (delta == 0) begin
      low  = 0;
      high = 0;
      return;
    end
    lead = leading_one(delta);
    bytes_mant = (lead >= 15) ? delta >> (lead - 15) : delta << (15 - lead);
    scaled = (bytes_mant * NS_SCALE) >> 16;
    exponent = leading_one(length);
    mant = (2.0 ** (exponent + 16)) / real'(length);
    mant_low = longint'($floor(mant * (1.0 - RECIP_ERROR)));
    mant_high = longint'($ceil(mant * (1.0 + RECIP_ERROR)));
    if (mant_high > 65535) mant_high = 65535;
    low  = scale(scaled * mant_low, lead - exponent - 1);
    high = scale(scaled * mant_high, lead - exponent - 1);
  endtask

  // Filter step on the interval
  task automatic filter(int port, longint unsigned rate_low, longint unsigned rate_high,
                        bit both_busy);
    longint unsigned low = windows[port].low;
    longint unsigned high = windows[port].high;
    longint unsigned decay_low;
    longint unsigned decay_high;

    if (!windows[port].known || rate_low > high) begin
      if (both_busy) begin
        windows[port].known = 1'b1;
        windows[port].low   = rate_low;
        windows[port].high  = rate_high;
        replacements++;
      end else begin
        refused_rises++;
      end
      return;
    end
    decay_low  = decay(low, rate_low);
    decay_high = decay(high, rate_high);
    if (rate_high <= low) begin
      windows[port].low  = decay_low;
      windows[port].high = decay_high;
      decays++;
    end else begin
      // The compare could go either way: keep every outcome
      ambiguous++;
      if (both_busy) begin
        windows[port].low  = (rate_low < decay_low) ? rate_low : decay_low;
        windows[port].high = (rate_high > decay_high) ? rate_high : decay_high;
      end else begin
        windows[port].low  = decay_low;
        windows[port].high = (high > decay_high) ? high : decay_high;
      end
    end
  endtask

  task automatic model_observe(cs_egress_obs_t obs, longint issue,
                               logic [NUM_PORT_MAX-1:0] marking);
    int                        port = obs.port;
    bit                        fold;
    longint                    drained;
    longint unsigned           delta;
    logic            [T_W-1:0] length;
    expect_t                   item;
    int                        quanta;
    longint unsigned           rate_low;
    longint unsigned           rate_high;

    // Response of this observation: mark now, code of the older ones
    item.due = issue + LATENCY - 1;
    item.port = port;
    quanta = obs.queued >> params.q_shift;
    item.mark = marking[port] ? ECN_W'(quanta > 255 ? 255 : quanta) : '0;
    item.ecn_out = (obs.pkt_ecn > item.mark) ? obs.pkt_ecn : item.mark;
    item.pkt_cap8 = obs.pkt_cap8;
    item.code_low = windows[port].known ? encode(windows[port].low) : 0;
    item.code_high = windows[port].known ? encode(windows[port].high) : 0;
    expected.push_back(item);

    pending_mark = 1'b1;
    pending_port = port;
    pending_value = item.mark;
    pending_t = obs.t_ns;

    // Window
    fold = !windows[port].open ||
        elapsed(obs.t_ns, windows[port].t_fold) >= 64'(params.fold_spacing);
    if (!fold) begin
      windows[port].observations++;
      if (obs.queued == 0) windows[port].empties++;
      return;
    end
    windows[port].t_fold = obs.t_ns;
    length = elapsed(obs.t_ns, windows[port].t_start);
    if (!windows[port].open || length > 64'(params.est_stale)) begin
      if (windows[port].open) stale_reopens++;
      reopen(port, obs);
      return;
    end
    windows[port].observations++;
    if (obs.queued == 0) windows[port].empties++;
    drained = windows[port].q0 + windows[port].observations - obs.queued;
    if (drained < longint'(params.est_pkts)) return;
    if (8 * windows[port].empties > windows[port].observations || length == 0) begin
      rejections++;
      reopen(port, obs);
      return;
    end
    delta = (longint'(obs.drained_bytes) - longint'(windows[port].bytes0)) & (BYTES_MOD - 1);
    closes++;
    if (port_close_cycle[port] == issue - 2) same_port_closes++;
    if (last_close_cycle == issue - 1 && last_close_port != port) alternating_closes++;
    port_close_cycle[port] = issue;
    last_close_port = port;
    last_close_cycle = issue;
    rate_bounds(delta, length, rate_low, rate_high);
    filter(port, rate_low, rate_high, windows[port].q0 > 0 && obs.queued > 0);
    reopen(port, obs);
  endtask

  task automatic check_cycle();
    int code;
    logic [NUM_PORT_MAX-1:0] stamps;
    expect_t item;

    // Port marks, as of the end of the previous cycle
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      if (port_mark[p] !== visible_mark[p] || port_mark_t[p] !== visible_t[p]) begin
        fail($sformatf(
             "port %0d mark %0d at %0d, expected %0d at %0d",
             p,
             port_mark[p],
             port_mark_t[p],
             visible_mark[p],
             visible_t[p]
             ));
      end
    end
    if (pending_mark) begin
      visible_mark[pending_port] = pending_value;
      visible_t[pending_port] = pending_t;
      pending_mark = 1'b0;
    end

    if (expected.size() > 0 && expected[0].due == cycle) begin
      item   = expected.pop_front();
      stamps = stamp_history[cycle-1];
      responses++;
      if (rsp_valid !== 1'b1) begin
        fail("egress_rsp missing");
        return;
      end
      if (rsp.port !== PORT_W'(item.port) || rsp.mark !== item.mark
          || rsp.ecn_out !== item.ecn_out) begin
        fail($sformatf(
             "egress_rsp %p, expected port %0d mark %0d ecn_out %0d",
             rsp,
             item.port,
             item.mark,
             item.ecn_out
             ));
      end
      if (item.code_low != item.code_high) ambiguous++;
      if (!stamps[item.port]) begin
        if (rsp.cap8 !== '0 || rsp.cap8_out !== item.pkt_cap8) begin
          fail($sformatf(
               "stamping off: cap8 %0d cap8_out %0d, packet %0d",
               rsp.cap8,
               rsp.cap8_out,
               item.pkt_cap8
               ));
        end
      end else begin
        code = int'(rsp.cap8);
        if (code < item.code_low || code > item.code_high) begin
          fail($sformatf(
               "port %0d code %0d, expected %0d to %0d",
               item.port,
               code,
               item.code_low,
               item.code_high
               ));
        end
        if (code != 0) nonzero_codes++;
        if (code == 0 || (item.pkt_cap8 != 0 && int'(item.pkt_cap8) <= code)) begin
          if (rsp.cap8_out !== item.pkt_cap8) fail("cap8_out changed by a larger or no code");
        end else begin
          stamps_applied++;
          if (rsp.cap8_out !== CAP_W'(code)) fail("cap8_out not the MIN stamp");
        end
      end
    end else if (rsp_valid !== 1'b0) begin
      fail("egress_rsp without an observation");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Link models: a fluid queue per port draining at its capacity
  // ---------------------------------------------------------------------------

  typedef struct {
    real            capacity;
    int             size;
    real            backlog;
    real            drained;
    logic [T_W-1:0] last_t;
    real            gap_ns;
    longint         next_t;
    int             burst;
    int             burst_left;
    real            pause_ns;
    bit             active;
    bit             fixed;
  } link_t;

  link_t          links              [NUM_PORT_MAX];
  longint         now_t;
  int             issue_rate;
  bit             mark_enable_random;
  bit             enables_on;
  cs_egress_obs_t script             [           $];

  function automatic cs_egress_obs_t link_observe(int port, longint t);
    cs_egress_obs_t obs;
    real            drain;
    real            dt;
    longint         whole;
    dt = real'(t - longint'(links[port].last_t));
    drain = links[port].capacity * dt * 1.0e-9;
    if (drain > links[port].backlog) drain = links[port].backlog;
    links[port].backlog -= drain;
    links[port].drained += drain;
    links[port].last_t = t;
    whole = longint'($ceil(links[port].backlog / real'(links[port].size) - 1.0e-9));
    obs.port = PORT_W'(port);
    obs.queued = QUEUED_W'(whole > 65535 ? 65535 : whole);
    obs.drained_bytes = DRAIN_W'(longint'($floor(links[port].drained)));
    obs.pkt_ecn = ECN_W'($urandom());
    obs.pkt_cap8 = $urandom_range(3) == 0 ? '0 : CAP_W'($urandom());
    obs.t_ns = t;
    links[port].backlog += real'(links[port].size);
    return obs;
  endfunction

  // Arrivals at capacity times load over packet size, with jitter, in
  // bursts separated by pauses
  task automatic set_link(int port, real capacity, real load, int size, int burst = 0,
                          real pause_ns = 0.0);
    links[port].capacity = capacity;
    links[port].size = size;
    links[port].gap_ns = real'(size) * 1.0e9 / (capacity * load);
    links[port].burst = burst;
    links[port].burst_left = burst;
    links[port].pause_ns = pause_ns;
    links[port].active = 1'b1;
    links[port].fixed = 1'b0;
    if (links[port].next_t < now_t) links[port].next_t = now_t;
  endtask

  function automatic int next_link();
    int     port = -1;
    longint best = 0;
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      if (links[p].active && (port < 0 || links[p].next_t < best)) begin
        port = p;
        best = links[p].next_t;
      end
    end
    return port;
  endfunction

  bit             ahead_valid;
  cs_egress_obs_t ahead_obs;

  task automatic ahead(cs_egress_obs_t obs);
    ahead_valid = 1'b1;
    ahead_obs   = obs;
  endtask

  task automatic drive_next();
    int                                port;
    cs_egress_obs_t                    obs;
    real                               jitter;
    logic           [NUM_PORT_MAX-1:0] next_stamp;
    logic           [NUM_PORT_MAX-1:0] next_mark_en;
    bit                                issuing;
    int                                issuing_port;

    next_stamp   = stamp_en;
    next_mark_en = mark_en;
    if (mark_enable_random && $urandom_range(49) == 0) begin
      next_mark_en = NUM_PORT_MAX'($urandom());
      next_stamp   = NUM_PORT_MAX'($urandom()) | NUM_PORT_MAX'($urandom());
    end else if (enables_on) begin
      next_mark_en = '1;
      next_stamp   = '1;
      enables_on   = 1'b0;
    end
    mark_en  <= next_mark_en;
    stamp_en <= next_stamp;
    stamp_history[cycle+1] = next_stamp;

    // Each observation is drawn a cycle ahead of its issue, as cs_evq
    // accepts it, so the same-port hold below sees the issuing port.
    issuing = ahead_valid && rst_n;
    issuing_port = ahead_obs.port;
    in_valid <= issuing;
    in_obs   <= ahead_obs;
    if (issuing) model_observe(ahead_obs, cycle + 1, next_mark_en);
    ahead_valid = 1'b0;

    // As cs_evq, an observation of the port that issues next waits a cycle,
    // and the ones behind it wait too.
    if (rst_n && script.size() > 0) begin
      if (issuing && int'(script[0].port) == issuing_port) begin
        holds++;
        return;
      end
      obs = script.pop_front();
      if (obs.t_ns > now_t) now_t = obs.t_ns;
      ahead(obs);
      return;
    end
    port = next_link();
    if (!rst_n || port < 0 || $urandom_range(99) >= issue_rate) begin
      return;
    end
    if (issuing && port == issuing_port) begin
      holds++;
      return;
    end
    if (links[port].next_t > now_t) now_t = links[port].next_t;
    obs = link_observe(port, now_t);
    jitter = links[port].fixed ? 1.0 : 0.5 + real'($urandom_range(1000)) / 1000.0;
    links[port].next_t = now_t + longint'(links[port].gap_ns * jitter) + (links[port].fixed ? 0 : 1);
    if (links[port].burst > 0) begin
      links[port].burst_left--;
      if (links[port].burst_left == 0) begin
        links[port].burst_left = links[port].burst;
        links[port].next_t += longint'(links[port].pause_ns);
      end
    end
    ahead(obs);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      pending_mark = 1'b0;
      for (int p = 0; p < NUM_PORT_MAX; p++) begin
        windows[p] = '{default: 0};
        visible_mark[p] = '0;
        visible_t[p] = '0;
      end
      if (rsp_valid !== 1'b0) fail("egress_rsp in reset");
    end else begin
      check_cycle();
    end
    drive_next();
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic links_off();
    for (int p = 0; p < NUM_PORT_MAX; p++) links[p].active = 1'b0;
  endtask

  task automatic drain_lane();
    links_off();
    while (script.size() > 0 || ahead_valid) wait_cycles(1);
    wait_cycles(LATENCY + 4);
    if (expected.size() != 0) fail("responses outstanding");
  endtask

  task automatic check_at_least(string what, int value, int floor);
    if (value < floor) fail($sformatf("%s: %0d, expected at least %0d", what, value, floor));
    else $display("  %s: %0d", what, value);
  endtask

  // Codes of one port over a stretch of traffic, seen by the model
  function automatic int model_code(int port);
    return windows[port].known ? encode(windows[port].low) : 0;
  endfunction

  task automatic check_estimate(int port, real capacity, real tolerance);
    real low = real'(windows[port].low);
    if (!windows[port].known) fail($sformatf("port %0d has no estimate", port));
    else if (low < capacity * (1.0 - tolerance) || low > capacity * (1.0 + tolerance)) begin
      fail($sformatf("port %0d estimate %0.0f, link %0.0f", port, low, capacity));
    end
  endtask

  // Marks and their combine, with enables changing under traffic
  task automatic phase_marks();
    $display("phase: marks, MAX combine and enables");
    params.q_shift = 4'd2;
    mark_enable_random = 1'b1;
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      set_link(p, 1.0e8 * real'(p + 1), 0.8 + 0.1 * real'(p), 1000);
    end
    wait_cycles(1500);
    drain_lane();
    params.q_shift = 4'd0;
    wait_cycles(1);
    for (int p = 0; p < NUM_PORT_MAX; p++) set_link(p, 2.0e7, 3.0, 200);
    wait_cycles(600);
    drain_lane();
    params.q_shift = 4'd2;
    mark_enable_random = 1'b0;
    enables_on = 1'b1;
    wait_cycles(2);
  endtask

  // A saturated port measures its link, an idle one never gets a code
  task automatic phase_saturated();
    int replaced = replacements;
    $display("phase: 16-packet windows on a saturated port, none on an idle one");
    set_link(0, 1.25e9, 1.5, 1500);
    set_link(1, 1.0e9, 0.05, 1500);
    wait_cycles(6000);
    drain_lane();
    check_estimate(0, 1.25e9, 0.01);
    if (windows[1].known) fail("idle port has an estimate");
    check_at_least("estimates replaced", replacements - replaced, 1);
    $display("  port 0 code %0d", model_code(0));
  endtask

  // A queue that grazes empty: windows with too many empty arrivals go
  task automatic phase_grazing();
    int rejected = rejections;
    int closed = closes;
    $display("phase: 1/8 empty rejection");
    params.fold_spacing = 32'd50000;
    set_link(2, 5.0e8, 1.05, 1000, 40, 60000.0);
    wait_cycles(6000);
    drain_lane();
    check_at_least("windows rejected", rejections - rejected, 5);
    check_at_least("windows closed", closes - closed, 5);
    params.fold_spacing = CS_PARAM_DEFAULT.fold_spacing;
  endtask

  // A slower link pulls the estimate down by a sixteenth per window
  task automatic phase_decay();
    int decayed = decays;
    int first;
    $display("phase: 1/16 decay toward a lower rate");
    params.fold_spacing = 32'd100000;
    set_link(0, 1.25e9, 1.5, 1500);
    wait_cycles(500);
    first = model_code(0);
    set_link(0, 4.0e8, 1.5, 1500);
    wait_cycles(16000);
    drain_lane();
    check_at_least("decay steps", decays - decayed, 30);
    if (model_code(0) >= first) fail("estimate did not come down");
    $display("  port 0 code %0d after %0d", model_code(0), first);
    params.fold_spacing = CS_PARAM_DEFAULT.fold_spacing;
  endtask

  // Windows left open across a pause longer than est_stale are dropped
  task automatic phase_stale();
    int stale = stale_reopens;
    $display("phase: stale windows");
    params.est_stale = 36'd200000;
    set_link(3, 2.0e8, 1.5, 1000, 30, 400000.0);
    wait_cycles(2000);
    drain_lane();
    check_at_least("stale windows dropped", stale_reopens - stale, 3);
    params.est_stale = CS_PARAM_DEFAULT.est_stale;
  endtask

  // A window that opened on an empty queue may lower the estimate, never
  // raise it. The next one, backlogged at both edges, does.
  task automatic phase_rise();
    int refused = refused_rises;
    int replaced;
    $display("phase: rise only with both window edges backlogged");
    set_link(4, 1.0e8, 1.5, 1000);
    wait_cycles(3000);
    links[4].active = 1'b0;
    wait_cycles(20);
    now_t += 2_000_000;
    replaced = replacements;
    set_link(4, 6.0e8, 1.6, 1000);
    wait_cycles(6000);
    drain_lane();
    check_at_least("rises refused", refused_rises - refused, 1);
    check_at_least("rises taken", replacements - replaced, 1);
    check_estimate(4, 6.0e8, 0.02);
  endtask

  // Every observation folds and closes, on one port two cycles apart, then
  // on two ports in turns, one a cycle
  task automatic phase_back_to_back();
    int same_port = same_port_closes;
    int alternating = alternating_closes;
    $display("phase: folds on one port two cycles apart, and on two ports in turns");
    params.fold_spacing = 32'd1;
    params.est_pkts = 8'd1;
    issue_rate = 100;
    set_link(5, 1.25e9, 1.0, 1500);
    links[5].backlog = 30000.0;
    wait_cycles(400);
    set_link(5, 2.0e9, 0.9, 1500);
    wait_cycles(400);
    drain_lane();
    check_at_least("closes of one port two cycles apart", same_port_closes - same_port, 150);

    // Fixed gaps, the second port half a gap behind the first
    set_link(5, 1.25e9, 1.0, 1500);
    set_link(6, 1.25e9, 1.0, 1500);
    links[5].fixed   = 1'b1;
    links[6].fixed   = 1'b1;
    links[5].backlog = 30000.0;
    links[6].backlog = 30000.0;
    links[5].last_t  = now_t;
    links[6].last_t  = now_t;
    links[5].next_t  = now_t;
    links[6].next_t  = now_t + longint'(links[6].gap_ns / 2.0);
    wait_cycles(400);
    links[5].fixed = 1'b0;
    links[6].fixed = 1'b0;
    set_link(5, 2.0e9, 0.9, 1500);
    set_link(6, 1.0e9, 0.9, 1500);
    wait_cycles(400);
    drain_lane();
    check_at_least("closes of two ports in consecutive cycles", alternating_closes - alternating,
                   300);
    check_at_least("closes of one port two cycles apart", same_port_closes - same_port, 450);
    params.fold_spacing = CS_PARAM_DEFAULT.fold_spacing;
    params.est_pkts = CS_PARAM_DEFAULT.est_pkts;
  endtask

  task automatic apply_reset();
    drain_lane();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(1);
  endtask

  function automatic cs_egress_obs_t scripted(int port, longint t, int queued,
                                              longint unsigned drained);
    cs_egress_obs_t obs;
    obs.port = PORT_W'(port);
    obs.queued = QUEUED_W'(queued);
    obs.drained_bytes = DRAIN_W'(drained);
    obs.pkt_ecn = '0;
    obs.pkt_cap8 = '0;
    obs.t_ns = t;
    return obs;
  endfunction

  // One window of 16 observations after the opening one, 15 of them 10 ns
  // apart and the folding one at `length`. Observation i finds the queue
  // empty when bit i of `empty` is set.
  task automatic script_window(int port, longint base, longint length, logic [16:0] empty,
                               longint unsigned bytes, longint unsigned delta, bit open_first);
    if (open_first) script.push_back(scripted(port, base, 10, bytes));
    for (int i = 1; i < 16; i++) begin
      script.push_back(scripted(port, base + 10 * i, empty[i] ? 0 : 10, bytes + i));
    end
    script.push_back(scripted(port, base + length, empty[16] ? 0 : 10, bytes + delta));
  endtask

  // Windows at the edges of the rules: exactly 1/8 empty observations, a
  // window exactly est_stale long, folds exactly fold_spacing apart
  task automatic phase_edges();
    longint          base;
    longint unsigned bytes;
    $display("phase: windows at the edges of the rules");
    apply_reset();
    params.fold_spacing = 32'd1000;
    params.est_pkts = 8'd16;
    base = now_t + 10000;
    bytes = BYTES_MOD - 5000;
    // Port 7 takes a window with 2 of 16 observations empty, the folding one
    // among them, and lowers its estimate. Port 6 drops one with 3 of 16.
    script_window(7, base, 2000, 17'h0, bytes, 17200, 1'b1);
    script_window(7, base + 2000, 2000, 17'h10020, bytes + 17200, 100, 1'b0);
    script.push_back(scripted(7, base + 4001, 10, bytes + 17300));
    base += 10000;
    script_window(6, base, 2000, 17'h01208, bytes, 16000, 1'b1);
    script.push_back(scripted(6, base + 2001, 10, bytes + 16001));
    base += 10000;
    // Port 4 takes a window with 2 of 16 empty and a backlogged fold.
    script_window(4, base, 2000, 17'h00208, bytes, 16000, 1'b1);
    script.push_back(scripted(4, base + 2001, 10, bytes + 16001));
    base += 10000;
    params.est_pkts  = 8'd3;
    params.est_stale = 36'd3000;
    for (int i = 0; i <= 3; i++) script.push_back(scripted(5, base + 1000 * i, 5, 1000 * i));
    script.push_back(scripted(5, base + 3001, 5, 3001));
    script.push_back(scripted(5, base + 3002, 5, 3002));
    while (script.size() > 0) wait_cycles(1);
    drain_lane();
    if (model_code(7) != 131) fail("port 7 window with 1/8 empty not taken");
    if (windows[6].known) fail("port 6 window with more than 1/8 empty taken");
    if (model_code(4) != 131) fail("port 4 window with 1/8 empty not taken");
    if (!windows[5].known || model_code(5) != 119) fail("port 5 window of est_stale not taken");
    params = CS_PARAM_DEFAULT;
  endtask

  // Windows across multiples of 2^40 ns, where the lower parts of the
  // elapsed times borrow, and pauses longer than 2^40 ns
  task automatic phase_wide_times();
    longint          boundary;
    longint unsigned bytes = 1_000_000;
    int              closed = closes;
    int              stale = stale_reopens;
    $display("phase: windows across 2^40 ns boundaries, pauses beyond 2^40 ns");
    params.fold_spacing = 32'd1000;
    params.est_pkts = 8'd16;
    params.est_stale = 36'd3000;
    // Port 3 folds and closes 1,000 ns past the boundary.
    boundary = ((now_t >> 40) + 1) << 40;
    script_window(3, boundary - 1000, 2000, 17'h0, bytes, 17200, 1'b1);
    // Port 2 counts an observation 5 ns past the boundary without a fold,
    // then closes.
    boundary += longint'(1) << 40;
    script_window(2, boundary - 5, 2000, 17'h0, bytes, 16000, 1'b1);
    // Port 5 reopens after a pause beyond 2^40 ns, goes stale 3,001 ns later
    // across the next boundary, and port 3 goes stale after its pause.
    boundary += longint'(1) << 40;
    script.push_back(scripted(5, boundary - 100, 5, bytes));
    script.push_back(scripted(5, boundary + 2901, 5, bytes + 3001));
    script.push_back(scripted(3, boundary + 5000, 10, bytes + 40000));
    while (script.size() > 0) wait_cycles(1);
    drain_lane();
    check_at_least("windows closed across a boundary", closes - closed, 2);
    check_at_least("stale windows dropped", stale_reopens - stale, 3);
    params = CS_PARAM_DEFAULT;
  endtask

  // Rates just above and just below a code boundary, so that a small error
  // in the rate arithmetic moves the code
  task automatic phase_boundaries();
    int codes[4] = '{93, 110, 127, 140};
    $display("phase: rates at code boundaries");
    apply_reset();
    params.fold_spacing = 32'd2000;
    foreach (codes[i]) begin
      int  code = codes[i];
      int  above = 2 * i;
      int  below = 2 * i + 1;
      real boundary = real'(CAP_MANT[code%4]) * (2.0 ** (code / 4 - 14));
      int  size = (boundary < 1.0e8) ? 1000 : 1500;
      set_link(above, boundary * 1.0003, 1.5, size);
      set_link(below, boundary * 0.9997, 1.5, size);
      wait_cycles(3000);
      drain_lane();
      if (model_code(above) != code || model_code(below) != code - 1) begin
        fail($sformatf(
             "code %0d: model codes %0d and %0d", code, model_code(above), model_code(below)));
      end
    end
    params = CS_PARAM_DEFAULT;
  endtask

  // Back-to-back observations of one port, folding every other one, while
  // the estimate decays: an extra or a missing fold changes the codes.
  task automatic phase_alternate_folds();
    int decayed = decays;
    $display("phase: back-to-back observations folding every other cycle");
    params.fold_spacing = 32'd1000;
    params.est_pkts = 8'd1;
    issue_rate = 100;
    set_link(4, 6.0e8, 1.5, 1000);
    wait_cycles(1000);
    links[4].active = 1'b0;
    wait_cycles(2);
    set_link(4, 3.0e8, 1.0, 200);
    links[4].gap_ns  = 600.0;
    links[4].fixed   = 1'b1;
    links[4].backlog = 4000.0;
    wait_cycles(600);
    drain_lane();
    check_at_least("decay steps", decays - decayed, 200);
    params = CS_PARAM_DEFAULT;
  endtask

  // Everything at once on every port with short fold spacing
  task automatic phase_random(int cycles);
    $display("phase: random links");
    params.fold_spacing = 32'($urandom_range(20000, 200));
    params.est_pkts = 8'($urandom_range(20, 1));
    mark_enable_random = 1'b1;
    issue_rate = 90;
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      set_link(p, 1.0e6 * real'($urandom_range(20000, 5)), 0.7 + real'($urandom_range(100)) / 100.0,
               $urandom_range(1500, 64), $urandom_range(1) ? 0 : $urandom_range(200, 10),
               real'($urandom_range(3000000)));
      links[p].drained = real'(BYTES_MOD) - real'($urandom_range(2000000));
    end
    wait_cycles(cycles);
    drain_lane();
    mark_enable_random = 1'b0;
    params = CS_PARAM_DEFAULT;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    now_t = 1000;
    issue_rate = 100;
    last_close_port = -1;
    last_close_cycle = -10;
    for (int p = 0; p < NUM_PORT_MAX; p++) port_close_cycle[p] = -10;
    params = CS_PARAM_DEFAULT;
    mark_en = '1;
    stamp_en = '1;
    mark_enable_random = 1'b0;
    enables_on = 1'b0;
    ahead_valid = 1'b0;
    ahead_obs = '0;
    in_valid = 1'b0;
    in_obs = '0;
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      links[p] = '{default: 0};
      links[p].capacity = 1.0e9;
      links[p].size = 1000;
      links[p].gap_ns = 1000.0;
      links[p].drained = real'(BYTES_MOD) - real'($urandom_range(100000000));
    end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;

    phase_marks();
    phase_saturated();
    phase_grazing();
    phase_decay();
    phase_stale();
    phase_rise();
    phase_back_to_back();
    phase_alternate_folds();
    phase_edges();
    phase_wide_times();
    phase_boundaries();
    phase_random(20000);

    $display("responses %0d, ambiguous %0d, nonzero codes %0d, stamps applied %0d", responses,
             ambiguous, nonzero_codes, stamps_applied);
    $display("closes %0d, rejected %0d, stale %0d, replaced %0d, refused rises %0d, decays %0d",
             closes, rejections, stale_reopens, replacements, refused_rises, decays);
    $display("holds %0d, closes of one port two cycles apart %0d, of two ports in turns %0d",
             holds, same_port_closes, alternating_closes);
    check_at_least("nonzero codes", nonzero_codes, 1000);
    check_at_least("MIN stamps applied", stamps_applied, 200);
    if (ambiguous * 20 > responses) fail("too many responses with two possible codes");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
