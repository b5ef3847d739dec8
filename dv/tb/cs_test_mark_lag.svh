// First-hop mark visibility: MARK_LAG cycles, and stale marks read as zero
class cs_test_mark_lag extends cs_test;

  virtual function string name();
    return "mark_lag";
  endfunction

  virtual task body();
    logic [T_W-1:0] t_send;
    logic [T_W-1:0] t_egr;
    longint unsigned at;
    int unsigned queued;

    open_ok(20, MODE_MBECN, 4);
    open_ok(21, MODE_MBECN, 5);
    join_ok(20, 300);
    join_ok(21, 301);
    t_send = T0;
    t_egr = T0;
    env.send(20, 300, 1500, t_send);
    env.send(21, 301, 1500, t_send);
    env.egress(4, 12, 48'd1000, 0, 0, t_egr);
    settle();

    // The send in cycle N + d sees the egress_obs of cycle N only when d >= 2
    queued = 40;
    for (int round = 0; round < 3; round++)
      for (int d = -2; d <= 4; d++) begin
        queued = (queued + 36) % 1000;
        t_send += 64'd10_000;
        t_egr += 64'd10_000;
        at = soon(6);
        env.egress(4, queued, 48'(1000 + queued), 0, 0, t_egr, at);
        env.egress(5, 1000 - queued, 48'(1000 + queued), 0, 0, t_egr, at + 1);
        env.send(20, 300, 1500, t_send, at + 64'(d));
        env.send(21, 301, 1500, t_send, at + 64'(d) + 1);
        settle();
      end

    // A mark changing every second cycle, as often as one port may issue,
    // while sends follow every cycle
    at = soon(6);
    for (int i = 0; i < 24; i++) begin
      t_send += 64'd1_000;
      t_egr += 64'd1_000;
      if (i % 2 == 0) env.egress(4, 4 * i, 48'(2000 + i), 0, 0, t_egr, at + 64'(i));
      env.send(20, 300, 200, t_send, at + 64'(i));
    end
    settle();

    // A mark exactly fb_floor old still counts, one ns older reads as zero
    t_egr += 64'd10_000;
    env.egress(4, 200, 48'd5000, 0, 0, t_egr);
    settle();
    t_send = t_egr + 64'(CS_PARAM_DEFAULT.fb_floor) - 64'd1;
    env.send(20, 300, 1500, t_send);
    settle();
    t_send = t_egr + 64'(CS_PARAM_DEFAULT.fb_floor);
    env.send(20, 300, 1500, t_send);
    settle();
    t_send += 64'd1;
    env.send(20, 300, 1500, t_send);
    settle();
    t_send += 64'd10_000_000_000;
    env.send(20, 300, 1500, t_send);
    env.send(21, 301, 1500, t_send);
    settle();
    read_ctx(20);
    read_ctx(21);
  endtask

endclass
