// Discarded and failed events: statuses, counters and the log
class cs_test_errors_basic extends cs_test;

  int unsigned logged;  // model errors already matched against the log

  virtual function string name();
    return "errors_basic";
  endfunction

  virtual function bit small_cfg();
    return 1;
  endfunction

  // Pop every entry the model raised since the last call and match it, in any order
  task check_log(string what);
    cs_cmd_status_e st;
    cs_err_t err;
    cs_err_t expected[$];
    logic [15:0] repeats;
    bit valid;
    settle(70);
    while (logged < env.sb.err_log.size()) begin
      expected.push_back(env.sb.err_log[logged]);
      logged++;
    end
    while (expected.size() > 0) begin
      int found = -1;
      env.err_pop(st, err, repeats, valid);
      if (st != CST_OK || !valid) begin
        tb_error($sformatf("%s: ERR_POP gave %s, valid %0d, expected %s from source %0d", what,
                           st.name(), valid, expected[0].cause.name(), expected[0].source));
        return;
      end
      foreach (expected[i])
        if (err === expected[i]) begin
          found = i;
          break;
        end
      if (found < 0) begin
        tb_error($sformatf("%s: log entry cause %0d source %0d index %0d t_ns %0d not expected; next expected cause %0d source %0d index %0d t_ns %0d",
                           what, err.cause, err.source, err.index, err.t_ns, expected[0].cause,
                           expected[0].source, expected[0].index, expected[0].t_ns));
        void'(expected.pop_front());
      end else expected.delete(found);
      if (repeats != 1)
        tb_error($sformatf("%s: single log entry shows a count of %0d", what, repeats));
    end
    env.err_pop(st, err, repeats, valid);
    if (st != CST_EMPTY) tb_error($sformatf("%s: ERR_POP after the last entry gave %s", what, st.name()));
    env.read_check(REG_LOG_LEVEL, '0, '1, {what, ": LOG_LEVEL"});
    env.check_counters();
  endtask

  virtual task body();
    logic [T_W-1:0] t_send;
    logic [T_W-1:0] t_fb;
    logic [T_W-1:0] t_rx;
    logic [T_W-1:0] t_egr;

    logged = 0;
    open_ok(1, MODE_MBECN, 0);
    open_ok(2, MODE_MBECN, 1);
    join_ok(1, 1);
    join_ok(1, 2);
    join_ok(2, 3);
    t_send = T0;
    t_fb = T0;
    t_rx = T0;
    t_egr = T0;
    env.send(1, 1, 1500, t_send);
    env.send(2, 3, 1500, t_send);
    check_log("setup");

    // send_req: closed, unbound, bound elsewhere, out of range
    t_send += 64'd1000;
    env.send(3, 5, 1500, t_send);
    check_log("send to a closed ctx");
    env.send(1, 4, 1500, t_send);
    check_log("send on an unbound flow");
    env.send(1, 3, 1500, t_send);
    check_log("send on a flow of another ctx");
    env.send(8, 1, 1500, t_send);
    check_log("send to ctx 8");
    env.send(4095, 1, 1500, t_send);
    check_log("send to ctx 4095");
    env.send(1, 16, 1500, t_send);
    check_log("send on flow 16");

    // fb_in: range, ece range, closed
    t_fb += 64'd1000;
    env.fb(8, 10, 137, t_fb);
    check_log("fb_in to ctx 8");
    env.fb(1, 8161, 137, t_fb);
    check_log("fb_in with ece 8161");
    env.fb(1, 65535, 137, t_fb);
    check_log("fb_in with ece 65535");
    env.fb(1, 8160, 137, t_fb);
    check_log("fb_in with ece 8160");
    env.fb(3, 10, 137, t_fb);
    check_log("fb_in to a closed ctx");

    // rx_pkt: range and closed
    t_rx += 64'd1000;
    env.rx(8, 1, 137, 1000, t_rx);
    check_log("rx_pkt to ctx 8");
    env.rx(3, 1, 137, 1000, t_rx);
    check_log("rx_pkt to a closed ctx");

    // Timestamp regression on each channel, and the last accepted time kept as the largest
    t_send += 64'd1000;
    env.send(1, 1, 1500, t_send);
    env.send(1, 1, 1500, t_send - 64'd1);
    env.send(1, 2, 1500, t_send - 64'd500);
    env.send(1, 1, 1500, t_send);
    check_log("send_req regression");
    t_fb += 64'd1000;
    env.fb(1, 10, 137, t_fb);
    env.fb(1, 20, 137, t_fb - 64'd1);
    env.fb(1, 30, 137, t_fb);
    check_log("fb_in regression");
    t_rx += 64'd1000;
    env.rx(1, 1, 137, 1000, t_rx);
    env.rx(1, 2, 137, 1000, t_rx - 64'd1);
    env.rx(1, 3, 137, 1000, t_rx);
    check_log("rx_pkt regression");
    t_egr += 64'd1000;
    env.egress(1, 10, 48'd100, 0, 0, t_egr);
    env.egress(1, 10, 48'd100, 0, 0, t_egr - 64'd1);
    env.egress(2, 10, 48'd100, 0, 0, t_egr);
    check_log("egress_obs regression");

    // Errors of different sources together, fewer than the log holds
    t_send += 64'd1000;
    t_fb += 64'd1000;
    t_rx += 64'd1000;
    env.send(3, 5, 1500, t_send, soon(6));
    env.fb(9, 10, 137, t_fb, soon(6));
    env.rx(3, 1, 137, 1000, t_rx, soon(6));
    check_log("three sources in one cycle");

    // A flood past the log depth: counters count all, the log drops
    for (int i = 0; i < 12; i++) begin
      t_send += 64'd10;
      env.send(3, 5, 64, t_send);
      env.fb(8 + i, 10, 137, t_fb);
      env.rx(3, 1, 137, 64, t_rx);
    end
    settle(70);
    env.check_counters();
    begin
      logic [31:0] level;
      logic [31:0] dropped;
      env.read_ok(REG_LOG_LEVEL, level);
      env.read_ok(REG_LOG_DROPPED, dropped);
      if (level > CS_CFG_FORMAL.log_depth)
        tb_error($sformatf("LOG_LEVEL %0d above the log depth", level));
      $display("flood: log level %0d, dropped %0d", level, dropped);
      env.read_check(REG_STATUS, 32'h08, 32'h08, "STATUS log bit after the flood");
    end
  endtask

endclass
