// Receive-lane corners: onset, gaps, early close, window floor and ceiling, fb_out latency
class cs_test_rx_corners extends cs_test;

  typedef enum int unsigned {
    NO_ANSWER,
    ONSET,
    GAP,
    CLOSE_TIME,
    CLOSE_EARLY
  } outcome_e;

  // Receiver row as the receive-lane chapter defines it, W taken from the model
  typedef struct {
    bit               seeded;
    bit               ece_nonzero;
    logic [127:0]     integ;
    logic [63:0]      bytes;
    logic [T_W-1:0]   t_start;
    logic [T_W-1:0]   t_last;
    logic [CAP_W-1:0] wmin;
    logic [WIN_W-1:0] win;
  } rx_row_t;

  typedef struct {
    int unsigned      ctx;
    outcome_e         outcome;
    logic [ECE_W-1:0] raw;
    real              exact;
    logic [CAP_W-1:0] cap8;
    longint unsigned  cycle;
    bit               compressed;
  } expect_t;

  rx_row_t rx[int unsigned];
  cs_rrow_t wb_row[int unsigned];
  expect_t expected[$];
  outcome_e last_outcome;
  int unsigned packets_in_window[int unsigned];
  int unsigned last_close_packet;
  int unsigned fb_id;
  bit compressed;
  logic [T_W-1:0] t;

  // Figures
  int unsigned n_outcome[CLOSE_EARLY + 1];
  int unsigned n_fb;
  longint unsigned latency_max;
  longint unsigned latency_min;
  longint unsigned latency_sum;
  int unsigned latency_count;
  longint unsigned held_latency_max;
  int unsigned held_count;
  real worst_ece;

  virtual function string name();
    return "rx_corners";
  endfunction

  // fb_out and the receiver write-back are sampled at the edge, acceptances just after it,
  // once the model has taken them
  task watch();
    bit fb_valid;
    cs_fb_out_t fb;
    forever begin
      @(posedge env.vif.clk);
      fb_valid = env.vif.fb_out_valid;
      fb = env.vif.fb_out;
      if (env.obs.r_wb_valid) wb_row[int'(env.obs.r_wb_ctx)] = env.obs.r_wb_row;
      #0.1;
      if (fb_valid) check_fb(fb, env.cycle);
      if (env.vif.rx_valid) begin
        bit answered;
        answered = env.sb.next_fb_id != fb_id;
        fb_id = env.sb.next_fb_id;
        shadow(env.vif.rx_pkt, env.cycle, answered);
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Shadow estimator
  // -------------------------------------------------------------------------

  function void shadow(cs_rx_pkt_t pkt, longint unsigned cycle, bit answered);
    rx_row_t row;
    expect_t item;
    logic [T_W-1:0] dt;
    logic [T_W-1:0] dwell;
    logic [T_W-1:0] elapsed;
    logic [63:0] byte_sum;
    cs_param_t p;
    bit quiet;
    int unsigned ctx;

    p = env.sb.model.active;
    ctx = int'(pkt.ctx);
    if (!rx.exists(ctx)) begin
      tb_error($sformatf("rx_pkt to ctx %0d, which the test never opened", ctx));
      return;
    end
    row = rx[ctx];
    item.ctx = ctx;
    item.cycle = cycle;
    item.compressed = compressed;
    item.outcome = NO_ANSWER;
    if (!row.seeded) begin
      row.seeded = 1;
      row.t_start = pkt.t_ns;
      row.t_last = pkt.t_ns;
    end
    dt = cs_elapsed(pkt.t_ns, row.t_last);
    row.t_last = pkt.t_ns;
    quiet = !row.ece_nonzero && row.integ == 0;
    packets_in_window[ctx]++;

    if (quiet && pkt.ecn == 0) begin
      // idle estimate, arrival recorded only
    end else if (quiet || dt > (64'(row.win) << p.gap_shift)) begin
      item.outcome = quiet ? ONSET : GAP;
      item.raw = ECE_W'(32 * int'(pkt.ecn));
      item.exact = 32.0 * real'(pkt.ecn);
      item.cap8 = pkt.cap8;
      row.t_start = pkt.t_ns;
      row.integ = '0;
      row.bytes = 64'(pkt.bytes);
      row.wmin = pkt.cap8;
      row.ece_nonzero = pkt.ecn != 0;
      packets_in_window[ctx] = 0;
    end else begin
      dwell = (dt < 64'(row.win)) ? dt : 64'(row.win);
      row.integ += 128'(pkt.ecn) * 128'(dwell);
      byte_sum = row.bytes + 64'(pkt.bytes);
      row.bytes = (byte_sum > 64'hFF_FFFF) ? 64'hFF_FFFF : byte_sum;
      if (pkt.cap8 != '0 && (row.wmin == '0 || pkt.cap8 < row.wmin)) row.wmin = pkt.cap8;
      elapsed = cs_elapsed(pkt.t_ns, row.t_start);
      if (elapsed > 64'h1FF_FFFF_FFFF) elapsed = 64'h1FF_FFFF_FFFF;
      if (elapsed >= 64'(row.win)
          || (byte_sum >= 2 * 64'(p.b_target) && elapsed >= 64'(p.w_min))) begin
        item.outcome = (elapsed >= 64'(row.win)) ? CLOSE_TIME : CLOSE_EARLY;
        item.exact = 32.0 * real'(row.integ) / real'(elapsed);
        item.cap8 = row.wmin;
        row.ece_nonzero = !(64 * row.integ < 128'(elapsed));
        row.integ = '0;
        row.bytes = '0;
        row.wmin = '0;
        row.t_start = pkt.t_ns;
        last_close_packet = packets_in_window[ctx];
        packets_in_window[ctx] = 0;
      end
    end
    row.win = env.sb.model.rrow(ctx).win;
    rx[ctx] = row;
    last_outcome = item.outcome;

    if (answered != (item.outcome != NO_ANSWER))
      tb_error($sformatf("rx_pkt ctx %0d t_ns %0d: the receive-lane rules give %s, the model %s",
                         ctx, pkt.t_ns, item.outcome.name(), answered ? "answers" : "does not"));
    if (item.outcome != NO_ANSWER) begin
      n_outcome[item.outcome]++;
      expected.push_back(item);
    end
  endfunction

  // One fb_out: exact on restarts, within 1 LSB of the mean on closes, in order
  function void check_fb(cs_fb_out_t fb, longint unsigned cycle);
    expect_t item;
    longint unsigned latency;
    real error;
    if (expected.size() == 0) begin
      tb_error($sformatf("fb_out ctx %0d ece %0d with none expected", fb.ctx, fb.ece));
      return;
    end
    item = expected.pop_front();
    n_fb++;
    latency = cycle - item.cycle;
    if (item.compressed) begin
      held_count++;
      if (latency > held_latency_max) held_latency_max = latency;
    end else begin
      latency_count++;
      latency_sum += latency;
      if (latency > latency_max) latency_max = latency;
      if (latency < latency_min) latency_min = latency;
      if (latency > 16)
        tb_error($sformatf("fb_out of ctx %0d %0d cycles after its rx_pkt, above 16", fb.ctx,
                           latency));
    end
    if (fb.ctx != CTX_W'(item.ctx) || fb.cap8 != item.cap8) begin
      tb_error($sformatf("fb_out ctx %0d cap8 %0d, expected ctx %0d cap8 %0d (%s)", fb.ctx, fb.cap8,
                         item.ctx, item.cap8, item.outcome.name()));
      return;
    end
    if (item.outcome inside {ONSET, GAP}) begin
      if (fb.ece != item.raw)
        tb_error($sformatf("fb_out ctx %0d after %s: ece %0d, expected the raw %0d", fb.ctx,
                           item.outcome.name(), fb.ece, item.raw));
      return;
    end
    error = real'(fb.ece) - item.exact;
    if (error < 0.0) error = -error;
    if (error > worst_ece) worst_ece = error;
    if (error > 1.0)
      tb_error($sformatf("fb_out ctx %0d: ece %0d, exact mean %0.5f, more than 1 LSB apart", fb.ctx,
                         fb.ece, item.exact));
    else if (error >= 0.5013)
      tb_error($sformatf("fb_out ctx %0d: ece %0d, exact mean %0.5f, outside the 0.5013 LSB budget",
                         fb.ctx, fb.ece, item.exact));
    if ((fb.ece == 0) != (item.exact < 0.5))
      tb_error($sformatf("fb_out ctx %0d: ece %0d for an exact mean of %0.6f", fb.ctx, fb.ece,
                         item.exact));
  endfunction

  // Shadow, model and written row agree once the lane is quiet
  function void check_row(int unsigned ctx, string what);
    cs_rrow_t model_row;
    model_row = env.sb.model.rrow(ctx);
    if (!wb_row.exists(ctx)) begin
      tb_error($sformatf("%s: no receiver row of ctx %0d written back", what, ctx));
      return;
    end
    if (wb_row[ctx].integ != 64'(rx[ctx].integ) || wb_row[ctx].bytes != RX_BYTES_W'(rx[ctx].bytes)
        || wb_row[ctx].t_start != rx[ctx].t_start || wb_row[ctx].t_last != rx[ctx].t_last
        || wb_row[ctx].state.wmin != rx[ctx].wmin
        || (wb_row[ctx].state.rx_ece != 0) != rx[ctx].ece_nonzero
        || wb_row[ctx].win != model_row.win)
    begin
      $display("%s: receiver row of ctx %0d written as A %0d B %0d start %0d last %0d wmin %0d ece %0d W %0d",
               what, ctx, wb_row[ctx].integ, wb_row[ctx].bytes, wb_row[ctx].t_start,
               wb_row[ctx].t_last, wb_row[ctx].state.wmin, wb_row[ctx].state.rx_ece, wb_row[ctx].win);
      tb_error($sformatf("%s: the rules give A %0d B %0d start %0d last %0d wmin %0d ece %s, the model W %0d",
                         what, rx[ctx].integ, rx[ctx].bytes, rx[ctx].t_start, rx[ctx].t_last,
                         rx[ctx].wmin, rx[ctx].ece_nonzero ? "nonzero" : "zero", model_row.win));
    end
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  task open_receiver(int unsigned ctx);
    open_ok(ctx, MODE_MBECN, 0);
    rx[ctx] = '{default: '0};
    rx[ctx].win = env.sb.model.rrow(ctx).win;
    packets_in_window[ctx] = 0;
  endtask

  // One packet at an exact time, alone in the lane, and the outcome the rules give it
  task single(int unsigned ctx, int unsigned ecn, int unsigned cap8, int unsigned bytes,
              logic [T_W-1:0] at_time, outcome_e outcome, string what);
    t = at_time;
    env.rx(ctx, ecn, cap8, bytes, t);
    settle(20);
    if (last_outcome != outcome)
      tb_error($sformatf("%s: the packet at %0d gave %s, the case needs %s", what, t,
                         last_outcome.name(), outcome.name()));
  endtask

  // Packets of one context spaced in time, each alone in the lane for eight cycles so that
  // no issue hold applies
  task stream(int unsigned ctx, int unsigned count, logic [T_W-1:0] spacing, int unsigned bytes,
              int unsigned ecn_low, int unsigned ecn_high, int unsigned caps[$],
              bit spread = 0);
    longint unsigned at;
    at = soon();
    for (int i = 0; i < count; i++) begin
      t += spacing;
      env.rx(ctx, $urandom_range(ecn_high, ecn_low), caps[$urandom_range(caps.size() - 1)], bytes,
             t, spread ? at + 64'(8 * i) : 0);
    end
    settle(20);
  endtask

  // Onset on an idle estimate, a mean just below and at one half, by time
  task onset_cases(int unsigned ctx);
    logic [T_W-1:0] start;
    logic [T_W-1:0] span;
    open_receiver(ctx);
    for (int i = 0; i < 4; i++) single(ctx, 0, 120, 64, t + 64'd10_000, NO_ANSWER, "idle estimate");
    single(ctx, 5, 120, 64, t + 64'd10_000, ONSET, "onset");
    check_row(ctx, "after the onset");

    // 64 * A = E - 1: the mean is just below one half and reads as 0, so the estimate is quiet
    start = t;
    span = 64'(rx[ctx].win) + 64'd1;
    while (span % 64 != 1) span++;
    single(ctx, 1, 120, 64, start + (span - 64'd1) / 64, NO_ANSWER, "marked packet");
    single(ctx, 0, 120, 64, start + span, CLOSE_TIME, "close just below one half");
    single(ctx, 0, 120, 64, t + 64'd10_000, NO_ANSWER, "idle after a zero mean");
    single(ctx, 2, 110, 64, t + 64'd10_000, ONSET, "onset after a zero mean");

    // 64 * A = E: exactly one half, which is not zero
    start = t;
    span = 64'(rx[ctx].win);
    while (span % 64 != 0) span++;
    single(ctx, 1, 120, 64, start + span / 64, NO_ANSWER, "marked packet");
    single(ctx, 0, 100, 64, start + span, CLOSE_TIME, "close at one half");
    check_row(ctx, "after a close at one half");
  endtask

  // A packet exactly 4 W after the last one closes, one ns more restarts
  task gap_cases(int unsigned ctx, string where);
    logic [T_W-1:0] limit;
    limit = 64'(rx[ctx].win) << env.sb.model.active.gap_shift;
    single(ctx, 3, 90, 64, t + limit, CLOSE_TIME, {where, ", exactly 4 W"});
    limit = 64'(rx[ctx].win) << env.sb.model.active.gap_shift;
    single(ctx, 6, 77, 64, t + limit + 64'd1, GAP, {where, ", 4 W and one ns"});
    check_row(ctx, {where, ", after the gap"});
    single(ctx, 2, 0, 64, t + 64'd100_000, NO_ANSWER, {where, ", after the gap"});
  endtask

  // B reaches 2 * b_target after w_min, then before it
  task early_cases(int unsigned ctx);
    open_receiver(ctx);
    single(ctx, 4, 130, 1500, t + 64'd1_000, ONSET, "onset");
    for (int i = 1; i <= 21; i++)
      single(ctx, 4, 130, 1500, t + 64'd100_000, (i == 21) ? CLOSE_EARLY : NO_ANSWER,
             $sformatf("1500-byte packet %0d", i));
    for (int i = 1; i <= 11; i++)
      single(ctx, 7, 140, 9000, t + 64'd100_000, (i == 11) ? CLOSE_EARLY : NO_ANSWER,
             $sformatf("9000-byte packet %0d", i));
    check_row(ctx, "after the early closes");
  endtask

  virtual task body();
    int unsigned fast_caps[$] = '{0, 130, 140, 150};
    int unsigned slow_caps[$] = '{60, 61};
    int unsigned any_caps[$] = '{0, 120, 137};
    string line;

    fork
      watch();
    join_none
    n_fb = 0;
    n_outcome = '{default: 0};
    latency_max = 0;
    latency_min = '1;
    latency_sum = 0;
    latency_count = 0;
    held_latency_max = 0;
    held_count = 0;
    worst_ece = 0.0;
    fb_id = env.sb.next_fb_id;
    compressed = 0;
    t = T0;

    onset_cases(70);
    gap_cases(70, "initial window");

    early_cases(74);

    // Window at its floor: 90 MB/s of 9000-byte packets closes early at w_min
    open_receiver(71);
    stream(71, 500, 64'd100_000, 9000, 1, 40, fast_caps);
    check_row(71, "fast stream");
    if (rx[71].win != env.sb.model.active.w_min || wb_row[71].win != env.sb.model.active.w_min)
      tb_error($sformatf("fast stream: W %0d (written %0d), the floor is %0d", rx[71].win,
                         wb_row[71].win, env.sb.model.active.w_min));
    gap_cases(71, "window at its floor");

    // Window at its ceiling: 640 B/s closes by time once W reaches w_max
    open_receiver(72);
    stream(72, 150, 64'd100_000_000, 64, 1, 9, slow_caps, 1);
    check_row(72, "slow stream");
    if (rx[72].win != env.sb.model.active.w_max || wb_row[72].win != env.sb.model.active.w_max)
      tb_error($sformatf("slow stream: W %0d (written %0d), the ceiling is %0d", rx[72].win,
                         wb_row[72].win, env.sb.model.active.w_max));
    gap_cases(72, "window at its ceiling");

    // Compressed time: packets w_min or more apart in consecutive cycles are held at issue
    open_receiver(73);
    compressed = 1;
    stream(73, 60, 64'd2_000_000, 1500, 1, 9, any_caps);
    compressed = 0;
    check_row(73, "compressed stream");
    read_ctx(70);
    read_ctx(71);
    read_ctx(72);

    $display("rx_corners: %0d fb_out checked: %0d onsets, %0d gap restarts, %0d closes by time, %0d early closes",
             n_fb, n_outcome[ONSET], n_outcome[GAP], n_outcome[CLOSE_TIME], n_outcome[CLOSE_EARLY]);
    $display("rx_corners: worst ece error %0.5f LSB against the exact mean", worst_ece);
    $display("rx_corners: rx_pkt to fb_out %0d to %0d cycles (mean %0.2f) over %0d answers, interface limit 16",
             latency_min, latency_max, real'(latency_sum) / real'(latency_count), latency_count);
    $display("rx_corners: in compressed time, with the issue hold, up to %0d cycles over %0d answers",
             held_latency_max, held_count);
    if (n_outcome[ONSET] == 0 || n_outcome[GAP] == 0 || n_outcome[CLOSE_TIME] == 0
        || n_outcome[CLOSE_EARLY] == 0 || latency_count == 0)
      tb_error("rx_corners: a case was not reached");
  endtask

endclass
