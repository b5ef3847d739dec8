// S lane: pacer arithmetic

task automatic test_pacer_math();
  cs_model model;
  logic [64:0] wait_value;
  real worst_low = 0.0;
  real worst_high = 0.0;

  model = new(CS_CFG_FORMAL);

  // Worked wait: 1,500 bytes at 2^20 B/s
  wait_value = cs_model::wait_ns(64'd384000, 54'd1 << 36);
  expect_eq("wait of 1,500 bytes at 2^20 B/s", wait_value, 1_430_484);
  expect_eq("wait of a zero lead", cs_model::wait_ns('0, 54'd1 << 36), 0);
  expect_eq("wait at a zero rate saturates", cs_model::wait_ns(64'd256, '0) >> 64, 1);

  // Wait sweep over r' from 2^13 to 2^37 B/s and leads from 1 byte to 2^55 bytes
  for (int k = 0; k < 40000; k++) begin
    logic [RATE_W-1:0] rate = RATE_W'(64'({$urandom, $urandom}) >> (10 + $urandom % 27))
        | (RATE_W'(1) << 29);
    logic [VT_W-1:0] lead = VT_W'(64'({$urandom, $urandom}) >> ($urandom % 56)) | 64'd256;
    real exact;
    real error;
    if (rate > (RATE_W'(1) << 53)) rate = RATE_W'(1) << 53;
    exact = real'(lead) / 256.0 / (real'(rate) / 65536.0) * 1.0e9;
    wait_value = cs_model::wait_ns(lead, rate);
    if (exact >= 2.0 ** 63) begin
      if (exact > 2.0 ** 64 * 1.001)
        expect_eq($sformatf("wait of %0d at %0d saturates", lead, rate), wait_value >> 64, 1);
      continue;
    end
    expect_eq($sformatf("wait of %0d at %0d fits", lead, rate), wait_value >> 64, 0);
    error = real'(wait_value[63:0]) - exact;
    expect_true($sformatf("wait %0d of lead %0d at %0d, exact %f", wait_value, lead, rate, exact),
                error >= -(exact * 2.0 ** -13.78) - 0.5 && error <= exact * 2.0 ** -14.68 + 0.5);
    expect_true("wait outside 2^-12", error <= exact * 2.0 ** -12 + 0.5
                && error >= -(exact * 2.0 ** -12) - 0.5);
    if (exact > 2.0 ** 24) begin
      if (error / exact < worst_low) worst_low = error / exact;
      if (error / exact > worst_high) worst_high = error / exact;
    end
  end
  $display("pacer: wait error from -2^%0.2f to +2^%0.2f", log2_of(-worst_low),
           log2_of(worst_high));

  // V increment: below the exact r * dt by at most 2^-30 relative plus 1.1 LSB
  for (int k = 0; k < 20000; k++) begin
    logic [RATE_W-1:0] rate = RATE_W'(64'({$urandom, $urandom}) >> (10 + $urandom % 40));
    logic [T_W-1:0] dt = 64'({$urandom, $urandom}) >> (24 + $urandom % 40);
    real exact = real'(rate) / 65536.0 * real'(dt) / 1.0e9 * 256.0;
    logic [VT_W-1:0] inc = model.v_increment(rate, dt);
    expect_true($sformatf("increment %0d of %0d over %0d, exact %f", inc, rate, dt, exact),
                real'(inc) <= exact + 1e-6 * exact + 1e-9
                && real'(inc) >= exact * (1.0 - 2.0 ** -30) - 1.1 - 1e-9 * exact);
  end
  // By hand: r_ns = 2^12 * INV_NS = 4,722,366,480,384, then times dt over 2^44
  expect_eq("increment of 2^20 B/s over 1 ms", model.v_increment(54'd1 << 36, 64'd1_000_000),
            268_435);
  expect_eq("burst of 50 ms at 2^20 B/s", model.v_burst(54'd1 << 36, 16'd1500), 13_421_772);
  expect_eq("burst of one packet at the floor", model.v_burst(54'd1 << 29, 16'd9000),
            64'd9000 << 8);
endtask

// Requests with every first-hop mark at zero
function automatic cs_send_rsp_t send_plain(cs_model model, int unsigned ctx, int unsigned flow,
                                            int unsigned bytes, longint unsigned t_ns);
  cs_send_req_t req;
  cs_mark_vec_t marks = '0;
  logic [NUM_PORT_MAX-1:0][T_W-1:0] mark_times = '0;
  req.ctx = CTX_W'(ctx);
  req.flow = FLOW_W'(flow);
  req.bytes = BYTES_W'(bytes);
  req.t_ns = t_ns;
  return model.send(req, marks, mark_times);
endfunction

function automatic void feedback(cs_model model, int unsigned ctx, int unsigned ece,
                                 int unsigned cap8, longint unsigned t_ns);
  cs_fb_in_t fb;
  fb.ctx = CTX_W'(ctx);
  fb.ece = ECE_IN_W'(ece);
  fb.cap8 = CAP_W'(cap8);
  fb.t_ns = t_ns;
  model.fb_in(fb);
endfunction

function automatic real rate_of(cs_model model, int unsigned ctx);
  return real'(model.srow(ctx).r) / 65536.0;
endfunction

task automatic test_rate_law();
  cs_model model;
  cs_s_done_t s_done;
  cs_r_done_t r_done;
  longint unsigned t;
  real expected;
  real rate_before;

  model = new(CS_CFG_FORMAL);

  // One step at 2^20 B/s with ece = 256 over 1 ms: 917,176.35 B/s in 38.16
  expect_eq("open MBECN", model.ctx_open(1, MODE_MBECN, 0, 38'd1 << 20), CST_OK);
  t = 64'd10_000_000;
  void'(send_plain(model, 1, 0, 100, t));
  expect_eq("seeding send sets t_ctrl", model.srow(1).t_ctrl, t);
  expect_eq("seeding send keeps r", model.srow(1).r, 54'd1 << 36);
  feedback(model, 1, 256, 0, t + 1_000_000);
  expect_eq("worked example r'", model.srow(1).r, 64'd60_108_069_175);
  expected = 1048576.0 * (1.0 - 0.125 - 256.0 * 0.001 / 512.0 + 0.001 / 8.0) + 65536.0 * 0.001;
  expect_true($sformatf("worked example %f B/s against %f", rate_of(model, 1), expected),
              rate_of(model, 1) > expected - 0.1 && rate_of(model, 1) < expected + 0.1);
  expect_eq("m_prev after the step", model.srow(1).sig.m_prev, 256);
  expect_eq("slow start over", model.srow(1).sig.ss_done, 1);

  // Slow start over 20 ms of 1 ms steps: r * (1 + 1/20)^20
  expect_eq("open at the seed", model.ctx_open(2, MODE_MBECN, 1, '0), CST_OK);
  t = 64'd20_000_000;
  void'(send_plain(model, 2, 1, 100, t));
  for (int k = 1; k <= 20; k++) void'(send_plain(model, 2, 1, 100, t + 1_000_000 * k));
  expected = 65536.0 * ((1.0 + 838860.0 / 16777216.0) ** 20);
  $display("rate law: slow start to %f B/s, (1 + 1/20)^20 gives %f", rate_of(model, 2),
           65536.0 * (1.05 ** 20));
  expect_true("slow start against the exact product",
              rate_of(model, 2) > expected - 0.01 && rate_of(model, 2) <= expected);
  expect_true("slow start against (1 + 1/20)^20",
              rate_of(model, 2) / (65536.0 * (1.05 ** 20)) > 0.99999);
  expect_eq("still in slow start", model.srow(2).sig.ss_done, 0);
  expect_eq("bucket restarts in slow start", model.srow(2).t_bkt, t + 20_000_000);

  // A full cut after 1 s is clamped to a halving, plus 50 ms of probe and slope
  rate_before = rate_of(model, 2);
  feedback(model, 2, 8160, 0, t + 64'd1_020_000_000);
  expected = rate_before * (0.5 + 0.05 / 8.0) + 65536.0 * 0.05;
  expect_true($sformatf("halving clamp %f against %f", rate_of(model, 2), expected),
              rate_of(model, 2) / expected > 1.0 - 1e-6 && rate_of(model, 2) / expected < 1.0);

  // Capacity code moves the floor half way toward decode(cap8) / 32, which is
  // 19,484 * 2^20 / 32 = 638,451,712 B/s, and the next step lifts the rate to it
  feedback(model, 2, 0, 137, t + 64'd1_021_000_000);
  expect_eq("r_min after cap8 137", model.srow(2).r_min, 54'd319_229_952 << 16);
  expect_eq("tx_cap", model.srow(2).sig.tx_cap, 137);
  expect_true("rate lifted to the new floor", rate_of(model, 2) == 319_229_952.0);

  // Staleness at 2^30 B/s: the floor of 2^28 ns holds
  for (int past = 0; past < 2; past++) begin
    int unsigned ctx = 3 + past;
    void'(model.ctx_open(ctx, MODE_MBECN, 0, 38'd1 << 30));
    t = 64'd30_000_000_000;
    void'(send_plain(model, ctx, 2 + past, 100, t));
    feedback(model, ctx, 100, 0, t + 1_000_000);
    void'(send_plain(model, ctx, 2 + past, 100, t + 1_000_000 + (64'd1 << 28) + past));
    expect_eq($sformatf("m_prev %0d ns past the fast horizon", past), model.srow(ctx).sig.m_prev,
              past ? 0 : 100);
  end

  // Staleness at the floor: the horizon is 4 * 16,000 / 2^13 = 7.8125 s
  for (int past = 0; past < 2; past++) begin
    int unsigned ctx = 5 + past;
    void'(model.ctx_open(ctx, MODE_MBECN, 0, 38'd8192));
    t = 64'd40_000_000_000;
    void'(send_plain(model, ctx, 4 + past, 100, t));
    feedback(model, ctx, 8160, 0, t + 1_000_000);
    expect_eq("at the floor", model.srow(ctx).r, 54'd8192 << 16);
    void'(send_plain(model, ctx, 4 + past, 100, t + 1_000_000 + 64'd7_812_500_000 + past));
    expect_eq($sformatf("m_prev %0d ns past the floor horizon", past), model.srow(ctx).sig.m_prev,
              past ? 0 : 8160);
  end

  // CTX_READ: rate, regime and ages against the newest S-lane time
  expect_eq("read status", model.ctx_read(2, s_done, r_done), CST_OK);
  expect_eq("read r", s_done.r, model.srow(2).r);
  expect_eq("read regime", s_done.regime, REGIME_AVOIDANCE);
  expect_eq("read age of feedback", s_done.age_fb,
            64'd40_000_000_000 + 1_000_000 + 64'd7_812_500_001 - (64'd20_000_000 + 64'd1_021_000_000));
  expect_eq("read of a closed context", model.ctx_read(7, s_done, r_done), CST_NOT_OPEN);
  expect_eq("closed regime", s_done.regime, REGIME_CLOSED);
  expect_eq("read out of range", model.ctx_read(8, s_done, r_done), CST_BAD_INDEX);
endtask

task automatic test_pacer();
  cs_model model;
  cs_send_rsp_t rsp;
  longint unsigned t;
  longint unsigned wait_sum;
  real exact;

  model = new(CS_CFG_FORMAL);
  void'(model.ctx_open(1, MODE_FIXED, 0, 38'd1 << 20));
  expect_eq("join", model.flow_join(1, 3), CST_OK);
  expect_eq("join to a closed aggregate", model.flow_join(2, 3), CST_NOT_OPEN);

  // Back-to-back 1,500-byte packets at 2^20 B/s queue 1,430,511 ns apart
  t = 64'd1_000_000;
  rsp = send_plain(model, 1, 3, 1500, t);
  expect_eq("first packet goes now", rsp.deadline_ns, t);
  expect_eq("status", rsp.status, ST_OK);
  for (int k = 1; k <= 5; k++) begin
    rsp = send_plain(model, 1, 3, 1500, t + k);
    exact = 1500.0 * k / 1048576.0 * 1.0e9;
    wait_sum = rsp.deadline_ns - (t + k);
    expect_true($sformatf("exact wait %f of packet %0d against %f", model.last_wait_exact_ns, k,
                          exact), model.last_wait_exact_ns > exact - 2.0 * k
                                  && model.last_wait_exact_ns <= exact);
    expect_true($sformatf("wait %0d of packet %0d against %f", wait_sum, k,
                          model.last_wait_exact_ns),
                real'(wait_sum) <= model.last_wait_exact_ns * (1.0 + 2.0 ** -12) + 0.5
                && real'(wait_sum) >= model.last_wait_exact_ns * (1.0 - 2.0 ** -12) - 0.5);
  end
  expect_eq("finish tag after six packets", model.frow(3).finish, 6 * 384_000);
  expect_eq("last deadline", model.frow(3).last_deadline, rsp.deadline_ns);

  // A newly joined flow starts at V and goes at once
  void'(model.flow_join(1, 4));
  rsp = send_plain(model, 1, 4, 1500, t + 10);
  expect_true("joined flow starts at V", rsp.deadline_ns - (t + 10) < 5);

  // After 60 ms idle the clock advances by the lead plus one burst only
  void'(model.ctx_open(2, MODE_FIXED, 1, 38'd1 << 20));
  void'(model.flow_join(2, 5));
  t = 64'd100_000_000;
  rsp = send_plain(model, 2, 5, 1500, t);
  expect_eq("V before the gap", model.srow(2).vt, 0);
  expect_eq("F before the gap", model.frow(5).finish, 384_000);
  rsp = send_plain(model, 2, 5, 1500, t + 60_000_000);
  expect_eq("idle credit: lead 384,000 plus a 50 ms burst", model.srow(2).vt,
            64'd384_000 + 64'd13_421_772);
  expect_eq("idle credit: packet goes now", rsp.deadline_ns, t + 60_000_000);
  rsp = send_plain(model, 2, 5, 1500, t + 60_000_001);
  expect_true("after the credit the next packet queues one packet time",
              rsp.deadline_ns - (t + 60_000_001) > 1_430_000
              && rsp.deadline_ns - (t + 60_000_001) < 1_430_600);

  // NOP answers t and leaves V alone; closed and unbound fail
  void'(model.ctx_open(3, MODE_NOP, 2, '0));
  void'(model.flow_join(3, 6));
  rsp = send_plain(model, 3, 6, 1500, t + 70_000_000);
  expect_eq("NOP deadline", rsp.deadline_ns, t + 70_000_000);
  expect_eq("NOP V", model.srow(3).vt, 0);
  model.err_q.delete();
  rsp = send_plain(model, 4, 6, 1500, t + 70_000_001);
  expect_eq("closed status", rsp.status, ST_CLOSED);
  rsp = send_plain(model, 2, 6, 1500, t + 70_000_002);
  expect_eq("unbound status", rsp.status, ST_UNBOUND);
  expect_eq("unbound deadline", rsp.deadline_ns, t + 70_000_002);
  expect_true("unbound send still advanced V", model.srow(2).vt > 64'd13_805_772);
  rsp = send_plain(model, 9, 6, 1500, t + 70_000_003);
  expect_eq("range status", rsp.status, ST_RANGE);
  rsp = send_plain(model, 2, 5, 1500, t);
  expect_eq("regress status", rsp.status, ST_REGRESS);
  expect_eq("regress deadline", rsp.deadline_ns, t);
  feedback(model, 2, 8161, 0, t + 80_000_000);
  expect_eq("five errors", model.err_q.size(), 5);
  if (model.err_q.size() == 5) begin
    expect_eq("closed", model.err_q[0].cause, ERR_CLOSED);
    expect_eq("unbound", model.err_q[1].cause, ERR_UNBOUND);
    expect_eq("unbound index", model.err_q[1].index, 6);
    expect_eq("range", model.err_q[2].cause, ERR_RANGE);
    expect_eq("regress", model.err_q[3].cause, ERR_REGRESS);
    expect_eq("ece range", model.err_q[4].cause, ERR_ECE_RANGE);
    expect_eq("ece range source", model.err_q[4].source, SRC_FB);
  end

  // A double-bit error in the sender row poisons the aggregate
  model.err_q.delete();
  model.corrupt_send(2, 13'b1000);
  rsp = send_plain(model, 2, 5, 1500, t + 90_000_000);
  expect_eq("poison logged", model.err_q.size(), 1);
  if (model.err_q.size() == 1) begin
    expect_eq("poison cause", model.err_q[0].cause, ERR_DBE);
    expect_eq("poison source", model.err_q[0].source, SRC_SLANE);
    expect_eq("poison index", model.err_q[0].index, 2);
  end
  expect_eq("poisoned rate", model.srow(2).r, 54'd8192 << 16);
  expect_eq("poisoned V", model.srow(2).vt, 0);
  expect_eq("poisoned row seeded again", model.srow(2).t_ctrl, t + 90_000_000);
  expect_eq("poisoned slow start over", model.srow(2).sig.ss_done, 1);
  expect_eq("poison keeps the mode", model.srow(2).cfg.mode, MODE_FIXED);
  expect_eq("finish tag reads as V", rsp.deadline_ns, model.frow(5).last_deadline);
  model.corrupt_send(2, 13'b11);
  rsp = send_plain(model, 2, 5, 1500, t + 91_000_000);
  expect_eq("lost configuration closes", rsp.status, ST_CLOSED);
endtask

task automatic test_marks_and_memory();
  cs_model model;
  cs_send_req_t req;
  cs_send_rsp_t rsp;
  cs_mark_vec_t marks;
  logic [NUM_PORT_MAX-1:0][T_W-1:0] mark_times;
  cs_fb_out_t fb;
  longint unsigned t;

  model = new(CS_CFG_FORMAL);
  void'(model.ctx_open(1, MODE_MBECN, 5, '0));
  void'(model.flow_join(1, 2));

  // A port mark exactly fb_floor old still counts, one ns older it reads as zero
  t = 64'd1_000_000_000;
  marks = '0;
  mark_times = '0;
  marks[5] = 8'd7;
  marks[4] = 8'd9;
  mark_times[5] = t - 64'd268_435_456;
  mark_times[4] = t;
  req.ctx = 1;
  req.flow = 2;
  req.bytes = 1000;
  req.t_ns = t;
  rsp = model.send(req, marks, mark_times);
  expect_eq("mark fb_floor old", rsp.first_hop_mark, 7);
  expect_eq("mark recorded", model.srow(1).sig.tx_loc, 7);
  expect_eq("mark ends slow start", model.srow(1).sig.ss_done, 1);
  req.t_ns = t + 1;
  rsp = model.send(req, marks, mark_times);
  expect_eq("mark older than fb_floor", rsp.first_hop_mark, 0);
  expect_eq("zero mark keeps tx_loc", model.srow(1).sig.tx_loc, 7);

  // Flow binding lost: the next send takes the binding from its request
  model.err_q.delete();
  model.corrupt_flow(2, 3'b001);
  rsp = send_plain(model, 1, 2, 1000, t + 2);
  expect_eq("lost binding is retaken", rsp.status, ST_OK);
  expect_eq("flow DBE logged with the flow index", model.err_q.size(), 1);
  if (model.err_q.size() == 1) begin
    expect_eq("flow DBE cause", model.err_q[0].cause, ERR_DBE);
    expect_eq("flow DBE index", model.err_q[0].index, 2);
  end
  expect_eq("binding retaken", model.frow(2).binding.bound, 1);
  expect_eq("binding not lost", model.frow(2).binding.lost, 0);
  expect_eq("DBE_FLOW", model.dbe_count[RAM_FLOW], 1);

  // A scrub finds a lost last deadline and restarts it at zero
  model.corrupt_flow(2, 3'b100);
  model.scrub_send(1, 2);
  expect_eq("last deadline lost", model.frow(2).last_deadline, 0);

  // Single-bit errors are counted only
  model.err_q.delete();
  model.corrupt_send(1, '0, 13'b100);
  void'(send_plain(model, 1, 2, 1000, t + 3));
  expect_eq("SBE_SEND", model.sbe_count[RAM_SEND], 1);
  expect_eq("SBE not logged", model.err_q.size(), 0);

  // Receiver double-bit error: fresh estimator, open kept from the second copy
  void'(model.rx_pkt(packet(1, 4, 0, 1000, t), fb));
  model.corrupt_recv(1, 5'b00001);
  expect_eq("fresh estimator answers nothing for ecn 0",
            model.rx_pkt(packet(1, 0, 0, 1000, t + 10), fb), 0);
  expect_eq("fresh estimator open", model.rrow(1).state.open, 1);
  expect_eq("fresh estimator seeded by the packet", model.rrow(1).t_start, t + 10);
  expect_eq("fresh estimator quiet", model.rrow(1).state.rx_ece, 0);
  expect_eq("receiver DBE source", model.err_q[model.err_q.size() - 1].source, SRC_RLANE);
  expect_eq("DBE_RECV", model.dbe_count[RAM_RECV], 1);
endtask

// Random traffic against the invariants of the rate law and the pacer
task automatic test_random_invariants();
  cs_model model;
  cs_send_rsp_t rsp;
  cs_s_done_t s_done;
  cs_r_done_t r_done;
  cs_fb_out_t fb;
  logic [T_W-1:0] last_deadline[16];
  longint unsigned t;
  int unsigned paced = 0;

  model = new(CS_CFG_FORMAL);
  foreach (last_deadline[f]) last_deadline[f] = '0;
  for (int c = 0; c < 8; c++)
    void'(model.ctx_open(c, cs_mode_e'(c % 3), c % 8, 38'(($urandom % 3) << (10 + $urandom % 20))));
  for (int f = 0; f < 16; f++) void'(model.flow_join(f % 8, f));

  t = 64'd1_000_000;
  for (int k = 0; k < 30000; k++) begin
    int unsigned ctx = $urandom % 8;
    int unsigned flow = $urandom % 16;
    case ($urandom % 8)
      0: t += 64'($urandom % 100_000_000);
      1, 2: t += 64'($urandom % 2_000_000);
      default: t += 64'($urandom % 3);
    endcase
    case ($urandom % 20)
      0: void'(model.flow_join(ctx, flow));
      1: if ($urandom % 10 == 0) void'(model.ctx_open(ctx, cs_mode_e'($urandom % 3), ctx, '0));
      2, 3, 4: feedback(model, ctx, ($urandom % 4 == 0) ? $urandom % 8161 : 0,
                        ($urandom % 4 == 0) ? $urandom % 160 : 0, t);
      5: void'(model.rx_pkt(packet(ctx, $urandom % 40, $urandom % 160, 64 + $urandom % 9000, t),
                            fb));
      6: void'(model.ctx_read(ctx, s_done, r_done));
      default: begin
        if ($urandom % 8 != 0) ctx = model.frow(flow).binding.ctx;
        rsp = send_plain(model, ctx, flow, 64 + $urandom % 9000, t);
        expect_true("deadline before t", rsp.deadline_ns >= t);
        // A NOP aggregate answers t whatever the flow's last deadline
        if (rsp.status == ST_OK && model.srow(ctx).cfg.mode != MODE_NOP) begin
          expect_true($sformatf("flow %0d deadline went back", flow),
                      rsp.deadline_ns >= last_deadline[flow]);
          last_deadline[flow] = rsp.deadline_ns;
          if (rsp.deadline_ns > t) paced++;
        end
      end
    endcase
    for (int c = 0; c < 8; c++) begin
      cs_srow_t row = model.srow(c);
      if (row.cfg.open && row.cfg.mode != MODE_NOP) begin
        expect_true("rate below the default floor",
                    row.r >= RATE_W'(model.active.r_min_def) << 16);
        expect_true("rate above r_max", row.r <= RATE_W'(model.active.r_max) << 16);
        expect_true("r_min below its floor", row.r_min >= RATE_W'(model.active.r_min_def) << 16);
      end
    end
  end
  $display("random: %0d paced sends that waited", paced);
  expect_true("random traffic paced nothing", paced > 1000);
endtask
