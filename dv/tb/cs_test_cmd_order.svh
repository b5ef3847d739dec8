// Commands against events in flight: events before the CMD write come first
class cs_test_cmd_order extends cs_test;

  logic [T_W-1:0] t_send;
  logic [T_W-1:0] t_rx;
  bit background;

  virtual function string name();
    return "cmd_order";
  endfunction

  // Sends to another aggregate for as long as the flag stays up
  task run_background(int unsigned ctx, int unsigned flow);
    while (background) begin
      if (env.send_src.items.size() < 2) begin
        t_send += 64'd2_000;
        env.send(ctx, flow, 500, t_send);
      end
      env.wait_cycles(1);
    end
  endtask

  task start_background();
    background = 1;
    fork
      run_background(32, 402);
    join_none
  endtask

  task stop_background();
    background = 0;
    env.wait_cycles(2);
  endtask

  // Events go in, are accepted, and the command follows at once
  task sends_then(int unsigned ctx, int unsigned flow, int unsigned count);
    for (int i = 0; i < count; i++) begin
      t_send += 64'd300_000;
      env.send(ctx, flow, 1500, t_send);
    end
    while (queued(ctx)) env.wait_cycles(1);
  endtask

  function bit queued(int unsigned ctx);
    foreach (env.send_src.items[i]) if (env.send_src.items[i].ctx == CTX_W'(ctx)) return 1;
    return 0;
  endfunction

  virtual task body();
    background = 0;
    open_ok(30, MODE_MBECN, 0);
    open_ok(31, MODE_MBECN, 1);
    open_ok(32, MODE_MBECN, 2);
    join_ok(30, 400);
    join_ok(31, 401);
    join_ok(32, 402);
    t_send = T0;
    t_rx = T0;
    env.send(30, 400, 1500, t_send);
    env.send(31, 401, 1500, t_send);
    env.send(32, 402, 1500, t_send);
    settle();

    // Close with sends of the aggregate in flight, traffic elsewhere going on
    start_background();
    sends_then(30, 400, 4);
    close_ok(30);
    sends_then(30, 400, 2);
    env.wait_cycles(40);

    // Reopen with receive traffic of the context in flight
    for (int i = 0; i < 6; i++) begin
      t_rx += 64'd50_000;
      env.rx(30, 4, 137, 1000, t_rx);
    end
    while (!env.rx_src.idle()) env.wait_cycles(1);
    open_ok(30, MODE_MBECN, 3);
    for (int i = 0; i < 6; i++) begin
      t_rx += 64'd50_000;
      env.rx(30, 2, 120, 1000, t_rx);
    end
    sends_then(30, 400, 3);
    env.wait_cycles(40);

    // Move a flow with its own sends in flight
    sends_then(30, 400, 4);
    join_ok(31, 400);
    sends_then(30, 400, 1);
    sends_then(31, 400, 3);
    sends_then(31, 401, 2);
    env.wait_cycles(40);

    // Rejoin to the same aggregate keeps the last deadline
    sends_then(31, 400, 4);
    join_ok(31, 400);
    sends_then(31, 400, 2);
    env.wait_cycles(40);

    // Open a new aggregate in a mode that does not pace, with feedback in flight
    for (int i = 0; i < 3; i++) begin
      t_send += 64'd1_200_000;
      env.fb(30, 100 * i, 137, t_send);
    end
    while (!env.fb_src.idle()) env.wait_cycles(1);
    open_ok(30, MODE_NOP, 3);
    sends_then(30, 400, 1);
    env.wait_cycles(40);
    stop_background();
    settle();

    // CTX_READ right behind sends of the aggregate
    sends_then(31, 401, 4);
    read_ctx(31);
    sends_then(31, 401, 1);
    read_ctx(31);
    read_ctx(32);
  endtask

endclass
