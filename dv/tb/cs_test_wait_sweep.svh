// Wait accuracy over FIXED rates from r_min to r_max and leads from one byte up
class cs_test_wait_sweep extends cs_test;

  localparam int unsigned FLOWS = 3;

  typedef struct {
    int unsigned    ctx;
    int unsigned    flow;
    logic [T_W-1:0] t_ns;
    logic [VT_W-1:0] lead;
    real            exact_ns;
  } expect_t;

  // Pacer state of the aggregate under test, as the pacer chapter defines it
  logic [VT_W-1:0] vt;
  logic [T_W-1:0] t_send;
  bit seeded;
  logic [RATE_W-1:0] rate;
  logic [VT_W-1:0] finish[int unsigned];
  logic [T_W-1:0] last_deadline[int unsigned];

  expect_t expected[$];
  cs_send_rsp_t seen[$];

  // Figures
  int unsigned n_checked;
  int unsigned n_clamped;
  real worst_rel;
  real worst_rel_long;
  real worst_abs_short;
  real worst_low;
  real worst_high;
  logic [VT_W-1:0] lead_min;
  logic [VT_W-1:0] lead_max;
  bit one_byte;

  virtual function string name();
    return "wait_sweep";
  endfunction

  task watch_responses();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.send_rsp_valid) seen.push_back(env.vif.send_rsp);
    end
  endtask

  // V advance by floor(floor(r * INV_NS / 2^24) * dt / 2^44), then the start tag
  function void send(int unsigned ctx, int unsigned flow, int unsigned bytes, logic [T_W-1:0] t);
    expect_t item;
    logic [127:0] r_ns;
    logic [127:0] dt;
    logic [VT_W-1:0] lead_f;
    logic [VT_W-1:0] start;

    env.send(ctx, flow, bytes, t);
    r_ns = (128'(rate) * 128'(INV_NS)) >> 24;
    dt = seeded ? 128'(cs_elapsed(t, t_send)) : '0;
    if (dt > 128'h0FF_FFFF_FFFF) dt = 128'h0FF_FFFF_FFFF;
    vt += VT_W'((r_ns * dt) >> 44);
    seeded = 1;
    t_send = t;

    lead_f = finish[flow] - vt;
    start = lead_f[VT_W-1] ? vt : finish[flow];
    finish[flow] = start + (VT_W'(bytes) << 8);
    item.ctx = ctx;
    item.flow = flow;
    item.t_ns = t;
    item.lead = start - vt;
    item.exact_ns = real'(item.lead) / 256.0 / (real'(rate) / 65536.0) * 1.0e9;
    expected.push_back(item);
  endfunction

  // Interface bound 2^-12 * w + 0.5, and the pacer's own budget of -2^-13.78 to +2^-14.68
  function void check_responses();
    while (expected.size() > 0 && seen.size() > 0) begin
      expect_t item;
      cs_send_rsp_t rsp;
      real wait_seen;
      real error;
      real size;
      bit clamped;
      item = expected.pop_front();
      rsp = seen.pop_front();
      if (rsp.status != ST_OK || rsp.flow != FLOW_W'(item.flow)) begin
        tb_error($sformatf("send of flow %0d at %0d answered %s", item.flow, item.t_ns,
                           send_rsp_text(rsp)));
        continue;
      end
      wait_seen = real'(rsp.deadline_ns - item.t_ns);
      error = wait_seen - item.exact_ns;
      size = (error < 0.0) ? -error : error;
      clamped = last_deadline.exists(item.flow) && rsp.deadline_ns == last_deadline[item.flow]
          && real'(item.t_ns) + item.exact_ns <= real'(last_deadline[item.flow]) + 0.5
          + item.exact_ns / 4096.0;
      last_deadline[item.flow] = rsp.deadline_ns;
      if (clamped) begin
        n_clamped++;
        continue;
      end
      n_checked++;
      if (item.lead != '0 && (lead_min == '0 || item.lead < lead_min)) lead_min = item.lead;
      if (item.lead > lead_max) lead_max = item.lead;
      if (item.lead == 64'd256) one_byte = 1;
      if (size > item.exact_ns / 4096.0 + 0.5)
        tb_error($sformatf("rate %0d B/s, lead %0d/256 bytes: wait %0.1f ns, exact %0.3f ns, outside 2^-12 and 0.5 ns",
                           rate >> 16, item.lead, wait_seen, item.exact_ns));
      else if (error < -(item.exact_ns * 2.0 ** -13.78 + 0.5)
               || error > item.exact_ns * 2.0 ** -14.68 + 0.5)
        tb_error($sformatf("rate %0d B/s, lead %0d/256 bytes: wait %0.1f ns, exact %0.3f ns, outside the pacer budget",
                           rate >> 16, item.lead, wait_seen, item.exact_ns));
      if (item.exact_ns > 4096.0) begin
        if (size / item.exact_ns > worst_rel) worst_rel = size / item.exact_ns;
        if (item.exact_ns >= 16777216.0) begin
          if (size / item.exact_ns > worst_rel_long) worst_rel_long = size / item.exact_ns;
          if (error / item.exact_ns < worst_low) worst_low = error / item.exact_ns;
          if (error / item.exact_ns > worst_high) worst_high = error / item.exact_ns;
        end
      end else if (size > worst_abs_short) worst_abs_short = size;
    end
    if (expected.size() != 0 || seen.size() != 0)
      tb_error($sformatf("%0d sends without a response, %0d responses without a send",
                         expected.size(), seen.size()));
  endfunction

  function int unsigned packet_size();
    int unsigned pick;
    int unsigned sizes[7] = '{1, 2, 64, 1500, 9000, 65535, 40000};
    pick = $urandom_range(7);
    return (pick == 7) ? $urandom_range(65535, 1) : sizes[pick];
  endfunction

  // One FIXED aggregate at this rate, its flows joined, sends in consecutive cycles
  task point(int unsigned index, logic [RATE_INT_W-1:0] rate_bps, int unsigned sends,
             int unsigned bytes, ref logic [T_W-1:0] t);
    int unsigned ctx;
    int unsigned flows[FLOWS];
    ctx = 200 + index;
    open_ok(ctx, MODE_FIXED, 5, rate_bps);
    rate = RATE_W'(rate_bps) << 16;
    vt = '0;
    seeded = 0;
    foreach (flows[i]) begin
      flows[i] = 4000 + FLOWS * index + i;
      join_ok(ctx, flows[i]);
      finish[flows[i]] = '0;
    end

    // One byte behind one byte at the same time gives a lead of exactly one byte
    send(ctx, flows[0], 1, t);
    send(ctx, flows[0], 1, t);
    for (int i = 0; i < sends; i++) begin
      t += 64'($urandom_range(3));
      send(ctx, flows[$urandom_range(FLOWS - 1)], (bytes == 0) ? packet_size() : bytes, t);
    end
    settle(20);
    check_responses();

    // The operands against the model's
    if (env.sb.model.srow(ctx).vt != vt)
      tb_error($sformatf("ctx %0d: V %0d, the model holds %0d", ctx, vt, env.sb.model.srow(ctx).vt));
    foreach (flows[i])
      if (env.sb.model.frow(flows[i]).finish != finish[flows[i]])
        tb_error($sformatf("flow %0d: F %0d, the model holds %0d", flows[i], finish[flows[i]],
                           env.sb.model.frow(flows[i]).finish));
  endtask

  virtual task body();
    logic [T_W-1:0] t;
    logic [RATE_INT_W-1:0] rates[$];
    logic [RATE_INT_W-1:0] r_min;
    logic [RATE_INT_W-1:0] r_max;

    fork
      watch_responses();
    join_none
    n_checked = 0;
    n_clamped = 0;
    worst_rel = 0.0;
    worst_rel_long = 0.0;
    worst_abs_short = 0.0;
    worst_low = 0.0;
    worst_high = 0.0;
    lead_min = '0;
    lead_max = '0;
    one_byte = 0;

    // The ends, and per octave its power of two, a random point and the top
    r_min = CS_PARAM_DEFAULT.r_min_def;
    r_max = CS_PARAM_DEFAULT.r_max;
    rates.push_back(r_min);
    for (int e = 13; e < 37; e++) begin
      rates.push_back(38'd1 << e);
      rates.push_back((38'd1 << e) + RATE_INT_W'({$urandom, $urandom} % (64'd1 << e)));
      rates.push_back((38'd1 << (e + 1)) - 38'd1);
    end
    rates.push_back(r_max);

    t = T0;
    foreach (rates[i]) begin
      point(i, rates[i], 40, 0, t);
      t += 64'd1_000;
    end

    // Leads of megabytes at both ends
    point(rates.size(), r_min, 300, 65535, t);
    point(rates.size() + 1, r_max, 300, 65535, t);
    point(rates.size() + 2, 38'd1_000_000, 300, 65535, t);

    $display("wait_sweep: %0d rates from %0d to %0d B/s, %0d waits checked, %0d held by the clamp",
             rates.size() + 3, r_min, r_max, n_checked, n_clamped);
    $display("wait_sweep: leads from %0.4f to %0.1f bytes", real'(lead_min) / 256.0,
             real'(lead_max) / 256.0);
    $display("wait_sweep: worst relative error %g (2^%0.2f) above 4096 ns, %g (2^%0.2f) from 2^24 ns",
             worst_rel, $ln(worst_rel) / $ln(2.0), worst_rel_long, $ln(worst_rel_long) / $ln(2.0));
    $display("wait_sweep: from 2^24 ns, %g low to %g high; below 4096 ns, worst %0.3f ns",
             worst_low, worst_high, worst_abs_short);
    if (!one_byte) tb_error("wait_sweep: no lead of exactly one byte was checked");
  endtask

endclass
