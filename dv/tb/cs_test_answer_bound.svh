// Worst case for the 64-cycle answer bound: full queues, every event held, commands and scrubs
class cs_test_answer_bound extends cs_test;

  bit running;

  virtual function string name();
    return "answer_bound";
  endfunction

  virtual function bit small_cfg();
    return 1;
  endfunction

  // A command with records in both lanes now and then, on a context the traffic leaves alone
  task run_commands();
    while (running) begin
      env.wait_cycles($urandom_range(20, 5));
      open_ok(6, MODE_MBECN, 1);
      join_ok(6, 9);
    end
  endtask

  virtual task body();
    logic [T_W-1:0] t;
    longint unsigned send_max;
    longint unsigned fb_max;

    open_ok(1, MODE_MBECN, 0);
    join_ok(1, 1);
    join_ok(1, 2);
    t = T0;

    // One context, every event a control interval after the one before, so each is held
    running = 1;
    fork
      run_commands();
    join_none
    for (int i = 0; i < 1500; i++) begin
      if (env.send_src.items.size() < 2) begin
        t += 64'(CS_PARAM_DEFAULT.ctrl_interval);
        env.send(1, 1 + i % 2, 1500, t);
      end
      if (env.fb_src.items.size() < 2) begin
        t += 64'(CS_PARAM_DEFAULT.ctrl_interval);
        env.fb(1, $urandom_range(200), 137, t);
      end
      if (env.rx_src.items.size() < 2) begin
        t += 64'(CS_PARAM_DEFAULT.w_min);
        env.rx(1, $urandom_range(1) ? 0 : $urandom_range(20), 137, 1500, t);
      end
      env.wait_cycles(1);
    end
    running = 0;
    settle();
    send_max = env.sb.max_send_latency;
    fb_max = env.sb.max_fb_latency;
    $display("answer_bound: longest send_rsp %0d cycles, longest fb_out %0d cycles after acceptance",
             send_max, fb_max);
  endtask

endclass
