// Double-bit errors in sender rows: poison, reseeding, recovery, and errors with events in flight
class cs_test_dbe_poison extends cs_test_mem;

  localparam int unsigned CTX_P = 300;  // found by a send
  localparam int unsigned CTX_Q = 301;  // bursts behind the error
  localparam int unsigned CTX_S = 302;  // found by the scrubber
  localparam int unsigned CTX_F = 303;  // FIXED
  localparam int unsigned FLOW_BIG = 3000;
  localparam int unsigned FLOW_P = 3001;
  localparam int unsigned FLOW_BIG2 = 3002;
  localparam int unsigned FLOW_Q0 = 3100;
  localparam int unsigned FLOW_Q1 = 3101;
  localparam int unsigned FLOW_S = 3200;
  localparam int unsigned FLOW_S_BIG = 3201;
  localparam int unsigned FLOW_F = 3300;

  // A poisoned flow's next wait is below this; an intact one of 65,535 bytes is seconds
  localparam logic [T_W-1:0] NEAR_NS = 64'd1_000_000;

  logic [T_W-1:0] t;
  logic [RATE_W-1:0] r_floor;

  virtual function string name();
    return "dbe_poison";
  endfunction

  // Feedback and a send one control interval apart
  task steps(int unsigned ctx, int unsigned flow, int unsigned count, int unsigned ece_max,
             bit capacity = 1);
    for (int i = 0; i < count; i++) begin
      t += 64'd1_000_000;
      env.fb(ctx, $urandom_range(ece_max), (capacity && i % 4 == 0) ? 150 : 0, t);
      env.send(ctx, flow, $urandom_range(1500, 200), t + 64'd50);
    end
  endtask

  task check_ages_zero(string what);
    env.read_check(REG_RES_AGE_FB_LO, '0, '1, {what, ": age of feedback"});
    env.read_check(REG_RES_AGE_LOC_LO, '0, '1, {what, ": age of local mark"});
    env.read_check(REG_RES_AGE_CAP_LO, '0, '1, {what, ": age of capacity"});
    env.read_check(REG_RES_AGE_CTRL_LO, '0, '1, {what, ": age of control step"});
    env.read_check(REG_RES_AGE_CTRL_HI, '0, '1, {what, ": age of control step"});
  endtask

  // The flow's 65,535-byte lead at rate r must be far above NEAR_NS, or the
  // check after the poison proves nothing
  function void lead_is_far(logic [RATE_W-1:0] r, string what);
    real lead_ns = 65535.0e9 / (real'(r) / 65536.0);
    if (lead_ns < 100.0 * real'(NEAR_NS))
      tb_error($sformatf("%s: the big packet leads by only %0.0f ns at the rate before the flip", what,
                         lead_ns));
  endfunction

  // Found by a send: bits 60 and 61 of t_ctrl go from 0 to 1, far in the future
  task found_by_send();
    int unsigned bits[$];
    logic [RATE_W-1:0] r;
    logic [RATE_W-1:0] r_before;

    open_ok(CTX_P, MODE_MBECN, 3, 38'd10_000);
    join_ok(CTX_P, FLOW_BIG);
    join_ok(CTX_P, FLOW_P);
    join_ok(CTX_P, FLOW_BIG2);
    steps(CTX_P, FLOW_P, 30, 300, 0);
    t += 64'd1_000;
    env.send(CTX_P, FLOW_BIG, 65535, t);
    env.send(CTX_P, FLOW_BIG2, 65535, t);
    settle_rows();
    read_rate(CTX_P, r_before);
    lead_is_far(r_before, "found by a send");
    check_log("before the flip");

    env.write_ok(REG_IRQ_ENABLE, 32'h4);
    wait_quiet(RAM_SEND, CTX_P);
    bits.push_back(CODE_W * 8 + 60);
    bits.push_back(CODE_W * 8 + 61);
    flip_bits(RAM_SEND, CTX_P, bits, 1, 0);
    tell_model(RAM_SEND, CTX_P, 16'(1) << 8, '0);
    t += 64'd1_000;
    env.send(CTX_P, FLOW_BIG, 1500, t);
    settle_rows();

    // Epoch bumped: the 65,535-byte lead of the flow is gone
    expect_near(FLOW_BIG, t, NEAR_NS, "first send after the poison");
    check_log("poison found by a send");
    check_ecc("poison found by a send");
    env.read_check(REG_STATUS, 32'h20, 32'h20, "STATUS double-bit error bit");
    env.read_check(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ_STATUS double-bit error bit");
    if (env.vif.irq !== 1'b1) tb_error("irq_o low after a double-bit error with its enable set");
    env.write_ok(REG_IRQ_STATUS, 32'h4);
    env.read_check(REG_IRQ_STATUS, '0, 32'h4, "IRQ_STATUS after its clear");
    env.read_check(REG_STATUS, '0, 32'h20, "STATUS after the clear");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) tb_error("irq_o still high after the clear");
    env.write_ok(REG_IRQ_ENABLE, 32'h0);

    // Floor rate, slow start over, every timestamp seeded by that send
    read_rate(CTX_P, r);
    if (r != r_floor)
      tb_error($sformatf("rate %0d after the poison, expected r_min_def %0d", r, r_floor));
    env.read_check(REG_RES_ECE, {2'(REGIME_AVOIDANCE), 30'd0}, 32'hC000_0000,
                   "regime after the poison");
    check_ages_zero("after the poison");

    // The other flow's finish tag reads as V too
    t += 64'd100;
    env.send(CTX_P, FLOW_BIG2, 1500, t);
    settle_rows();
    expect_near(FLOW_BIG2, t, NEAR_NS, "other flow after the poison");

    // The rate climbs again under feedback and sends, one step per interval,
    // without a capacity code that would lift the floor at once
    steps(CTX_P, FLOW_P, 20, 0, 0);
    settle_rows();
    read_rate(CTX_P, r_before);
    steps(CTX_P, FLOW_P, 20, 0, 0);
    settle_rows();
    read_rate(CTX_P, r);
    if (!(r_before > r_floor && r > r_before))
      tb_error($sformatf("rate after the poison did not climb: %0d, then %0d, floor %0d", r_before,
                         r, r_floor));
    $display("poison found by a send: rate %0d after 20 steps, %0d after 40 (38.16)", r_before, r);
  endtask

  // A burst of the aggregate's events right behind the flip: the first read
  // poisons, the rest take the poisoned row by forwarding
  task burst_behind(int unsigned round);
    int unsigned word = $urandom_range(SROW_WORDS - 1, 2);
    wait_quiet(RAM_SEND, CTX_Q);
    inject(RAM_SEND, CTX_Q, 16'(1) << word, '0);
    for (int i = 0; i < 12; i++) begin
      t += 64'd100;
      if ((i + round) % 3 == 0) env.fb(CTX_Q, $urandom_range(500), 0, t);
      else env.send(CTX_Q, (i % 2 == 0) ? FLOW_Q0 : FLOW_Q1, 1000, t);
    end
    settle_rows();
    check_log($sformatf("burst behind a flip of word %0d", word));
    check_ecc($sformatf("burst behind a flip of word %0d", word));
    steps(CTX_Q, FLOW_Q0, 3, 200);
    settle_rows();
  endtask

  // A flip after an older operation read the row: that operation's write-back
  // replaces the row, so a read in between is only counted
  task superseded();
    logic [T_W-1:0] t_older;
    int unsigned word = $urandom_range(SROW_WORDS - 1);
    wait_quiet(RAM_SEND, CTX_Q);
    t += 64'd1_000_000;
    t_older = t;
    env.send(CTX_Q, FLOW_Q0, 1200, t_older);
    forever begin
      @(probe.sampled);
      if (env.obs.s_valid && env.obs.s_issue.op == SOP_SEND && env.obs.s_issue.t_ns == t_older)
        break;
    end
    repeat (5) @(probe.sampled);
    inject(RAM_SEND, CTX_Q, 16'(1) << word, '0, 0);
    t += 64'd100;
    env.send(CTX_Q, FLOW_Q1, 1200, t);
    t += 64'd100;
    env.fb(CTX_Q, 50, 0, t);
    settle_rows();
    check_log("flip superseded by an older write-back");
    check_ecc("flip superseded by an older write-back");
    if (flip_reads[$] == 0) tb_error("no read saw the superseded flip");
    steps(CTX_Q, FLOW_Q1, 3, 200);
    settle_rows();
  endtask

  // Found by the scrubber: the next timed event seeds the row
  task found_by_scrub();
    logic [RATE_W-1:0] r;
    int unsigned word = $urandom_range(SROW_WORDS - 1, 2);
    open_ok(CTX_S, MODE_MBECN, 4, 38'd10_000);
    join_ok(CTX_S, FLOW_S);
    join_ok(CTX_S, FLOW_S_BIG);
    steps(CTX_S, FLOW_S, 10, 300, 0);
    t += 64'd1_000;
    env.send(CTX_S, FLOW_S_BIG, 65535, t);
    settle_rows();
    read_rate(CTX_S, r);
    lead_is_far(r, "found by the scrubber");
    wait_quiet(RAM_SEND, CTX_S, 200);
    inject(RAM_SEND, CTX_S, 16'(1) << word, '0, 0);
    scrub_finds(RAM_SEND, CTX_S, 16'(1) << word);
    settle_rows();
    check_log("poison found by the scrubber");
    check_ecc("poison found by the scrubber");

    t += 64'd7_000_000;
    env.fb(CTX_S, 100, 140, t);
    settle_rows();
    read_rate(CTX_S, r);
    if (r != r_floor)
      tb_error($sformatf("rate %0d after the scrubbed poison, expected %0d", r, r_floor));
    check_ages_zero("fb_in after the scrubbed poison");
    t += 64'd10;
    env.send(CTX_S, FLOW_S_BIG, 1500, t);
    settle_rows();
    expect_near(FLOW_S_BIG, t, NEAR_NS, "send after the scrubbed poison");
    steps(CTX_S, FLOW_S, 5, 0);
    settle_rows();
    read_ctx(CTX_S);
  endtask

  // A FIXED aggregate keeps its mode and paces at the floor
  task fixed_mode();
    open_ok(CTX_F, MODE_FIXED, 5, 38'd1_000_000);
    join_ok(CTX_F, FLOW_F);
    for (int i = 0; i < 5; i++) begin
      t += 64'd10_000;
      env.send(CTX_F, FLOW_F, 1500, t);
    end
    settle_rows();
    wait_quiet(RAM_SEND, CTX_F);
    inject(RAM_SEND, CTX_F, 16'(1) << $urandom_range(SROW_WORDS - 1, 2), '0);
    for (int i = 0; i < 4; i++) begin
      t += 64'd10_000;
      env.send(CTX_F, FLOW_F, 1500, t);
    end
    settle_rows();
    expect_far(FLOW_F, t, 64'd500_000_000, "FIXED at the floor after the poison");
    read_ctx(CTX_F);
    env.read_check(REG_RES_ECE, {2'(REGIME_UNPACED), 30'd0}, 32'hC000_0000, "FIXED regime");
    check_log("FIXED poison");
    check_ecc("FIXED poison");
  endtask

  virtual task body();
    start_mem();
    t = T0;
    r_floor = RATE_W'(CS_PARAM_DEFAULT.r_min_def) << RATE_FRAC_W;
    open_ok(CTX_Q, MODE_MBECN, 6, 38'd1_000_000);
    join_ok(CTX_Q, FLOW_Q0);
    join_ok(CTX_Q, FLOW_Q1);

    found_by_send();
    steps(CTX_Q, FLOW_Q0, 10, 300);
    settle_rows();
    for (int round = 0; round < 4; round++) burst_behind(round);
    superseded();
    found_by_scrub();
    fixed_mode();
    report_flips();
  endtask

endclass
