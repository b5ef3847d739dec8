// Window MIN of cap8 across reroutes: it resets at each close, and the sender's floor follows
class cs_test_rx_reroute extends cs_test;

  localparam int unsigned CTX = 90;

  // fb_out the window rules give, once the model says which packet closed the window
  typedef struct {
    logic [CAP_W-1:0] cap8;
    string            what;
  } expect_t;

  expect_t expected[$];
  cs_fb_out_t seen[$];
  cs_srow_t wb_row[int unsigned];
  logic [CAP_W-1:0] wmin;
  bit restart_next;
  string phase;
  int unsigned fb_id;
  logic [T_W-1:0] t;

  virtual function string name();
    return "rx_reroute";
  endfunction

  // MIN over the nonzero codes of the window; a restart takes its own code, zero included
  task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.fb_out_valid) seen.push_back(env.vif.fb_out);
      if (env.obs.wb_send_valid) wb_row[int'(env.obs.wb_send_ctx)] = env.obs.wb_send_row;
      #0.1;
      if (env.vif.rx_valid) begin
        cs_rx_pkt_t pkt;
        expect_t item;
        bit answered;
        pkt = env.vif.rx_pkt;
        answered = env.sb.next_fb_id != fb_id;
        fb_id = env.sb.next_fb_id;
        if (restart_next) begin
          wmin = pkt.cap8;
          restart_next = 0;
          if (!answered) tb_error($sformatf("%s: the restart gave no fb_out", phase));
          item = '{cap8: pkt.cap8, what: {phase, ", restart"}};
          expected.push_back(item);
        end else begin
          if (pkt.cap8 != '0 && (wmin == '0 || pkt.cap8 < wmin)) wmin = pkt.cap8;
          if (answered) begin
            item = '{cap8: wmin, what: phase};
            expected.push_back(item);
            wmin = '0;
          end
        end
      end
    end
  endtask

  function logic [CAP_W-1:0] next_close_cap(string what);
    cs_fb_out_t fb;
    expect_t item;
    if (seen.size() == 0 || expected.size() == 0) begin
      tb_error($sformatf("%s: no window closed", what));
      return '0;
    end
    fb = seen.pop_front();
    item = expected.pop_front();
    if (fb.ctx != CTX_W'(CTX) || fb.cap8 != item.cap8)
      tb_error($sformatf("%s: fb_out ctx %0d cap8 %0d, the window MIN is %0d", item.what, fb.ctx,
                         fb.cap8, item.cap8));
    return fb.cap8;
  endfunction

  // Packets 200 us apart, so a window closes early every 21 or so; the cap8 of each comes
  // from the list in turn
  task packets(int unsigned count, int unsigned caps[$], string what);
    int unsigned windows;
    windows = expected.size();
    phase = what;
    for (int i = 0; i < count; i++) begin
      t += 64'd200_000;
      env.rx(CTX, 4, caps[i%caps.size()], 1500, t);
    end
    settle(20);
    if (expected.size() != windows) tb_error($sformatf("%s: a window closed too soon", what));
  endtask

  // Run to the next close on one path
  task to_close(int unsigned caps[$], string what);
    int unsigned windows;
    windows = expected.size();
    phase = what;
    while (expected.size() == windows) begin
      t += 64'd200_000;
      env.rx(CTX, 4, caps[$urandom_range(caps.size() - 1)], 1500, t);
      settle(2);
    end
    settle(20);
  endtask

  virtual task body();
    logic [CAP_W-1:0] codes[$];
    logic [RATE_W-1:0] floor_rate;
    logic [127:0] target;
    int unsigned slow_path[$] = '{100, 0, 100};
    int unsigned fast_path[$] = '{140, 0, 141};
    int unsigned slower_path[$] = '{90, 92};
    int unsigned unknown[$] = '{0};
    cs_param_t p;

    fork
      watch();
    join_none
    fb_id = env.sb.next_fb_id;
    open_ok(CTX, MODE_MBECN, 3, 38'd1 << 24);
    t = T0;
    wmin = '0;

    // Slow path, onset, two whole windows
    restart_next = 1;
    phase = "onset";
    env.rx(CTX, 4, 100, 1500, t);
    settle(20);
    codes.push_back(next_close_cap("onset"));
    to_close(slow_path, "slow path");
    codes.push_back(next_close_cap("slow path"));
    to_close(slow_path, "slow path");
    codes.push_back(next_close_cap("slow path"));

    // Reroute to a faster path half way through a window: that window still reports the
    // slow code, the next one the fast code
    packets(5, slow_path, "slow path before the reroute");
    to_close(fast_path, "window of the reroute");
    if (next_close_cap("window of the reroute") != 100)
      tb_error("the window of the reroute must report the slow path");
    codes.push_back(100);
    to_close(fast_path, "fast path");
    if (next_close_cap("first window on the fast path") != 140)
      tb_error("the first whole window on the fast path must report its code");
    codes.push_back(140);
    to_close(fast_path, "fast path");
    codes.push_back(next_close_cap("fast path"));

    // Back to a slower path, then a window of unknown codes only
    packets(4, fast_path, "fast path before the second reroute");
    to_close(slower_path, "window of the second reroute");
    codes.push_back(next_close_cap("window of the second reroute"));
    to_close(slower_path, "slower path");
    codes.push_back(next_close_cap("slower path"));
    to_close(unknown, "unknown codes");
    if (next_close_cap("unknown codes") != 0) tb_error("a window of unknown codes must report 0");
    codes.push_back(0);

    // Gap restart with an unknown code, then the fast path: the MIN takes the first code seen
    t += 64'd10_000_000_000;
    restart_next = 1;
    phase = "gap restart";
    env.rx(CTX, 4, 0, 1500, t);
    settle(20);
    void'(next_close_cap("gap restart"));
    to_close(fast_path, "fast path after the gap");
    if (next_close_cap("fast path after the gap") != 140)
      tb_error("after a restart with an unknown code the MIN must take the fast code");
    codes.push_back(140);
    if (seen.size() != 0 || expected.size() != 0)
      tb_error($sformatf("%0d fb_out and %0d windows left over", seen.size(), expected.size()));

    // The codes fed back: each moves the sender's floor half way to its target
    p = env.sb.model.active;
    floor_rate = RATE_W'(p.r_min_def) << 16;
    foreach (codes[i]) begin
      t += 64'd1_000_000;
      env.fb(CTX, 64, int'(codes[i]), t);
      if (codes[i] != 0) begin
        target = cs_test_staleness::law_decode(codes[i]) >> 5;
        if (target < 128'(p.r_min_def)) target = 128'(p.r_min_def);
        if (target > 128'(p.r_min_ceil)) target = 128'(p.r_min_ceil);
        floor_rate = RATE_W'((128'(floor_rate) + (target << 16)) >> 1);
      end
      settle(20);
      if (!wb_row.exists(CTX) || wb_row[CTX].r_min != floor_rate)
        tb_error($sformatf("code %0d fed back: floor written %0d, expected %0d", codes[i],
                           wb_row.exists(CTX) ? wb_row[CTX].r_min : '0, floor_rate));
      else
        $display("rx_reroute: code %0d fed back, floor %s", codes[i],
                 cs_test_staleness::rate_text(floor_rate));
    end
    read_ctx(CTX);
  endtask

endclass
