// send_rsp 19 cycles after the send_req with empty queues
class cs_test_latency extends cs_test;

  virtual function string name();
    return "latency";
  endfunction

  virtual task body();
    logic [T_W-1:0] t;
    longint unsigned at;

    open_ok(60, MODE_MBECN, 0);
    open_ok(61, MODE_FIXED, 1, 38'd1_000_000);
    open_ok(62, MODE_NOP, 2);
    join_ok(60, 700);
    join_ok(60, 701);
    join_ok(61, 702);
    join_ok(62, 703);
    t = T0;
    env.sb.exact_send_latency = 19;

    // Single sends: seeding, in slow start with a control step, right behind a step
    for (int i = 0; i < 20; i++) begin
      t += (i % 2 == 0) ? 64'd1_000_000 : 64'd10;
      env.send(60, 700 + i % 2, 1500, t);
      settle();
    end

    // A send that steps and one right behind it in the next cycle, also after feedback
    for (int i = 0; i < 10; i++) begin
      t += 64'd1_000_000;
      at = soon();
      env.send(60, 700, 1500, t, at);
      env.send(60, 701, 1500, t + 64'd5, at + 1);
      settle();
      at = soon();
      env.fb(60, 100 * i, 137, t + 64'd10, at);
      env.send(60, 700, 1000, t + 64'd20, at + 1);
      settle();
    end

    // FIXED and NOP
    for (int i = 0; i < 6; i++) begin
      t += 64'd1_000_000;
      env.send(61, 702, 1500, t);
      settle();
      env.send(62, 703, 1500, t);
      settle();
    end
    env.sb.exact_send_latency = 0;
    $display("latency: every send_rsp came %0d cycles after its send_req", 19);
  endtask

endclass
