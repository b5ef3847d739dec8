// ece over its whole range, with means at and beside every kind of half LSB
class cs_test_ece_sweep extends cs_test;

  localparam int unsigned CONTEXTS = 8;
  localparam int unsigned FIRST_CTX = 80;
  localparam longint unsigned SPAN = 64'd1 << 20;  // every window closes at exactly w_min

  typedef struct {
    int unsigned      ctx;
    bit               onset;
    logic [127:0]     integ;
    logic [CAP_W-1:0] cap8;
  } expect_t;

  typedef struct {
    logic [T_W-1:0]     t_ns;
    int unsigned        ctx;
    int unsigned        ecn;
    int unsigned        bytes;
    bit                 answer;
    expect_t            item;
  } packet_t;

  expect_t expected[$];
  bit quiet[int unsigned];

  // Figures
  int unsigned n_windows;
  int unsigned n_onsets;
  int unsigned n_near_half;
  int unsigned n_other_neighbour;
  real worst;
  real worst_mean;
  int unsigned worst_ece;
  int unsigned lowest_nonzero;
  int unsigned highest;

  virtual function string name();
    return "ece_sweep";
  endfunction

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.fb_out_valid) check_fb(env.vif.fb_out);
    end
  endtask

  // The mean 32 * A / 2^20 of one window
  function void check_fb(cs_fb_out_t fb);
    expect_t item;
    real exact;
    real error;
    if (expected.size() == 0) begin
      tb_error($sformatf("fb_out ctx %0d ece %0d with none expected", fb.ctx, fb.ece));
      return;
    end
    item = expected.pop_front();
    if (fb.ctx != CTX_W'(item.ctx) || fb.cap8 != item.cap8) begin
      tb_error($sformatf("fb_out ctx %0d cap8 %0d, expected ctx %0d cap8 %0d", fb.ctx, fb.cap8,
                         item.ctx, item.cap8));
      return;
    end
    if (item.onset) begin
      n_onsets++;
      if (fb.ece != 32)
        tb_error($sformatf("fb_out ctx %0d: onset with ecn 1 gave ece %0d", fb.ctx, fb.ece));
      return;
    end
    n_windows++;
    exact = 32.0 * real'(item.integ) / real'(SPAN);
    error = real'(fb.ece) - exact;
    if (error < 0.0) error = -error;
    if (error > worst) begin
      worst = error;
      worst_mean = exact;
      worst_ece = int'(fb.ece);
    end
    if (fb.ece != 0 && int'(fb.ece) < lowest_nonzero) lowest_nonzero = int'(fb.ece);
    if (int'(fb.ece) > highest) highest = int'(fb.ece);
    if (exact - $floor(exact) > 0.49 && exact - $floor(exact) < 0.51) n_near_half++;
    if (real'(fb.ece) != $floor(exact + 0.5)) begin
      n_other_neighbour++;
      if (exact - $floor(exact) < 0.4987 || exact - $floor(exact) > 0.5013)
        tb_error($sformatf("ctx %0d: ece %0d for %0.6f, which is not within 0.0013 of a tie",
                           fb.ctx, fb.ece, exact));
    end
    if (error > 1.0)
      tb_error($sformatf("ctx %0d: ece %0d, exact mean %0.6f, more than 1 LSB apart", fb.ctx, fb.ece,
                         exact));
    else if (error >= 0.5013)
      tb_error($sformatf("ctx %0d: ece %0d, exact mean %0.6f, outside the 0.5013 LSB budget",
                         fb.ctx, fb.ece, exact));
    if ((fb.ece == 0) != (exact < 0.5))
      tb_error($sformatf("ctx %0d: ece %0d for an exact mean of %0.6f", fb.ctx, fb.ece, exact));
  endfunction

  // -------------------------------------------------------------------------
  // Windows
  // -------------------------------------------------------------------------

  // A window from start to start + 2^20 whose integral is exactly integ. The first packet
  // carries a and dwells dt1, the second a + 1 for dt2, the closing one c for 1 ns, so
  // A = a * (2^20 - 1) + dt2 + c. The first packet is large, so B passes 2 * b_target and the
  // window closes at w_min whatever W is.
  function void plan_window(int unsigned ctx, logic [T_W-1:0] start, logic [127:0] integ,
                            ref packet_t plan[$]);
    packet_t packet;
    longint unsigned a;
    longint unsigned rest;
    longint unsigned dt1;
    longint unsigned dt2;
    longint unsigned c;
    longint unsigned low;
    longint unsigned high;
    int unsigned b;

    packet.ctx = ctx;
    packet.answer = 0;
    packet.item.ctx = ctx;
    packet.item.onset = 0;
    packet.item.cap8 = CAP_W'(120 + ctx % CONTEXTS);

    // Onset first on a quiet estimate, and the window starts there
    if (quiet[ctx]) begin
      packet.t_ns = start;
      packet.ecn = 1;
      packet.bytes = 64;
      packet.answer = 1;
      packet.item.onset = 1;
      plan.push_back(packet);
      packet.answer = 0;
      packet.item.onset = 0;
    end

    a = longint'(integ / 128'(SPAN));
    if (integ == '0) begin
      b = 0;
      dt2 = SPAN / 2;
      c = 0;
    end else if (a >= 255) begin
      a = 255;
      b = 255;
      dt2 = SPAN / 2;
      c = 255;
    end else begin
      b = int'(a) + 1;
      rest = longint'(integ - 128'(a) * 128'(SPAN - 1));
      low = (rest > SPAN - 2) ? rest - (SPAN - 2) : 0;
      high = (rest - 1 < 255) ? rest - 1 : 255;
      c = low + longint'($urandom_range(int'(high - low)));
      dt2 = rest - c;
    end
    dt1 = SPAN - 1 - dt2;

    packet.t_ns = start + dt1;
    packet.ecn = int'(a);
    packet.bytes = 65535;
    plan.push_back(packet);
    packet.t_ns = start + dt1 + dt2;
    packet.ecn = b;
    packet.bytes = 64;
    plan.push_back(packet);
    packet.t_ns = start + SPAN;
    packet.ecn = int'(c);
    packet.bytes = 64;
    packet.answer = 1;
    packet.item.integ = 128'(a) * 128'(dt1) + 128'(b) * 128'(dt2) + 128'(c);
    if (packet.item.integ != integ)
      tb_error($sformatf("ece_sweep: window planned with A %0d instead of %0d", packet.item.integ,
                         integ));
    plan.push_back(packet);
    quiet[ctx] = 64 * integ < 128'(SPAN);
  endfunction

  // A window of four to six packets with random marks and dwells
  function void plan_mix(int unsigned ctx, logic [T_W-1:0] start, ref packet_t plan[$]);
    packet_t packet;
    longint unsigned at;
    longint unsigned step;
    int unsigned count;
    logic [127:0] integ;

    if (quiet[ctx]) begin
      packet.ctx = ctx;
      packet.t_ns = start;
      packet.ecn = 1;
      packet.bytes = 64;
      packet.answer = 1;
      packet.item = '{ctx: ctx, onset: 1, integ: '0, cap8: CAP_W'(120 + ctx % CONTEXTS)};
      plan.push_back(packet);
    end
    count = $urandom_range(6, 4);
    at = 0;
    integ = '0;
    for (int i = 0; i < count; i++) begin
      packet.ctx = ctx;
      packet.bytes = (i == 0) ? 65535 : 64;
      packet.ecn = ($urandom_range(3) == 0) ? 0 : $urandom_range(255);
      if (i == count - 1) step = SPAN - at;
      else step = 64'($urandom_range(int'((SPAN - 1 - at) / 64'(count - i)), 1));
      at += step;
      integ += 128'(packet.ecn) * 128'(step);
      packet.t_ns = start + at;
      packet.answer = i == count - 1;
      packet.item = '{ctx: ctx, onset: 0, integ: integ, cap8: CAP_W'(120 + ctx % CONTEXTS)};
      plan.push_back(packet);
    end
    quiet[ctx] = 64 * integ < 128'(SPAN);
  endfunction

  // Push one round of windows on every context in time order
  task push_round(ref packet_t plan[$]);
    plan.sort(p) with (p.t_ns);
    foreach (plan[i]) begin
      env.rx(plan[i].ctx, plan[i].ecn, 120 + plan[i].ctx % CONTEXTS, plan[i].bytes, plan[i].t_ns);
      if (plan[i].answer) expected.push_back(plan[i].item);
    end
    plan.delete();
  endtask

  virtual task body();
    packet_t plan[$];
    logic [127:0] targets[$];
    logic [T_W-1:0] start;
    logic [127:0] tie;

    fork
      watch();
    join_none
    n_windows = 0;
    n_onsets = 0;
    n_near_half = 0;
    n_other_neighbour = 0;
    worst = 0.0;
    worst_mean = 0.0;
    worst_ece = 0;
    lowest_nonzero = '1;
    highest = 0;

    for (int i = 0; i < CONTEXTS; i++) begin
      open_ok(FIRST_CTX + i, MODE_MBECN, 0);
      quiet[FIRST_CTX + i] = 1;
    end

    // A = 32768 * x for a mean x: every tie n + 1/2 up to 100 and then every 23rd, each with its
    // neighbours one unit of A away, whole numbers, the ends and random means
    for (int n = 0; n < 8160; n += (n < 100) ? 1 : 23) begin
      tie = 128'(2 * n + 1) * 128'd16384;
      targets.push_back(tie - 1);
      targets.push_back(tie);
      targets.push_back(tie + 1);
    end
    for (int n = 0; n <= 8160; n += 97) targets.push_back(128'(n) * 128'd32768);
    targets.push_back('0);
    targets.push_back(128'd1);
    targets.push_back(128'd16383);
    targets.push_back(128'd16384);
    targets.push_back(128'd255 * 128'(SPAN));
    targets.push_back(128'd255 * 128'(SPAN) - 1);
    targets.push_back(128'd8159 * 128'd32768 + 128'd16384);
    for (int i = 0; i < 400; i++) targets.push_back(128'({$urandom, $urandom} % (255 * SPAN + 1)));
    targets.shuffle();

    // Rounds of eight windows, one per context, all starting together
    start = T0;
    while (targets.size() > 0) begin
      for (int i = 0; i < CONTEXTS && targets.size() > 0; i++) begin
        if ($urandom_range(9) == 0) plan_mix(FIRST_CTX + i, start, plan);
        else plan_window(FIRST_CTX + i, start, targets.pop_front(), plan);
      end
      push_round(plan);
      start += SPAN;
      while (env.rx_src.items.size() > 64) env.wait_cycles(8);
    end
    settle(20);
    if (expected.size() != 0) tb_error($sformatf("%0d fb_out never came", expected.size()));
    for (int i = 0; i < CONTEXTS; i++) read_ctx(FIRST_CTX + i);

    $display("ece_sweep: %0d onsets on a quiet estimate", n_onsets);
    $display("ece_sweep: %0d windows, %0d within 0.01 of a half LSB, %0d rounded to the other neighbour of a tie",
             n_windows, n_near_half, n_other_neighbour);
    $display("ece_sweep: ece from %0d to %0d seen, worst error %0.6f LSB (ece %0d for %0.6f)",
             lowest_nonzero, highest, worst, worst_ece, worst_mean);
    if (lowest_nonzero != 1 || highest != ECE_MAX) tb_error("ece_sweep: the ends of the range were not reached");
  endtask

endclass
