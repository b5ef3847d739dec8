// Reset in mid-traffic, with events and a command waiting for the first cycles after it
class cs_test_reset_traffic extends cs_test;

  virtual function string name();
    return "reset_traffic";
  endfunction

  virtual function longint unsigned budget();
    return 120_000;
  endfunction

  task traffic(int unsigned cycles, logic [T_W-1:0] t);
    for (int i = 0; i < cycles; i++) begin
      t += 64'd2_500;
      if (env.send_src.items.size() < 2) env.send(40 + i % 2, 500 + i % 3, 1000, t);
      if (env.fb_src.items.size() < 2 && i % 3 == 0) env.fb(40 + i % 2, 50, 137, t);
      if (env.rx_src.items.size() < 2) env.rx(40 + i % 2, i % 4, 137, 1000, t);
      if (env.egr_src.items.size() < 2) env.egress(i % 8, i % 64, 48'(1000 * i), 0, 0, t);
      env.wait_cycles(1);
    end
  endtask

  task setup();
    open_ok(40, MODE_MBECN, 0);
    open_ok(41, MODE_MBECN, 1);
    join_ok(40, 500);
    join_ok(40, 501);
    join_ok(41, 502);
  endtask

  virtual task body();
    cs_axi_txn first;
    logic [31:0] data;
    cs_cmd_status_e st;
    logic [T_W-1:0] t;

    setup();
    t = T0;
    traffic(300, t);

    // Reset with every channel busy; events queued for the first credits afterwards
    fork
      env.reset(8);
      begin
        env.wait_cycles(2);
        t += 64'd10_000_000;
        for (int i = 0; i < 4; i++) begin
          env.send(40, 500, 1000, t);
          env.fb(40, 10, 137, t);
          env.rx(40, 2, 137, 1000, t);
          env.egress(i, 20, 48'd1000, 0, 0, t);
        end
        first = new(0, REG_ID, '0, '0);
        env.axi.max_delay = 0;
        env.axi.submit(first);
      end
    join
    while (!first.done) env.wait_cycles(1);
    env.axi.max_delay = 3;
    if (first.resp != RESP_OKAY || first.data != ID_VALUE)
      tb_error($sformatf("ID read in the first cycle after reset: resp %0d data 0x%08h", first.resp,
                         first.data));
    env.wait_init_done();
    settle();

    // Every context is closed again
    read_ctx(40);
    read_ctx(41);
    setup();
    traffic(200, t + 64'd20_000_000);

    // Reset again, with a command written into the first cycle after it
    fork
      env.reset(3);
      begin
        env.wait_cycles(1);
        first = new(1, REG_CMD, 32'(CMD_CTX_OPEN), 4'hF);
        first.command = 1;
        env.axi.max_delay = 0;
        env.axi.submit(first);
      end
    join
    while (!first.done) env.wait_cycles(1);
    env.axi.max_delay = 3;
    if (first.resp != RESP_OKAY) tb_error($sformatf("CMD write after reset answered %0d", first.resp));
    env.wait_init_done();
    begin
      cs_cmd_exp_t exp;
      if (env.sb.cmd_exp.size() == 0) tb_error("CTX_OPEN after reset was not taken");
      else begin
        exp = env.sb.cmd_exp.pop_front();
        do env.read_ok(REG_CMD_STATUS, data); while (data[8]);
        if (data[3:0] != exp.status)
          tb_error($sformatf("CTX_OPEN after reset: status %0d, expected %s", data[3:0],
                             exp.status.name()));
      end
    end
    env.read_check(REG_CMD_ARG0, '0, '1, "CMD_ARG0 after reset");
    read_ctx(0);
    read_ctx(40);
    settle();
  endtask

endclass
