// Range, ece and regression checks of events in consecutive cycles on every channel
class cs_test_review_accept extends cs_test;

  localparam int unsigned CTX = 1;
  localparam int unsigned FLOW = 3;
  localparam int unsigned BAD_CTX = 9;
  localparam int unsigned BAD_FLOW = 20;

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_accept";
  endfunction

  virtual task body();
    logic [T_W-1:0] base;
    longint unsigned at;

    open_ok(CTX, MODE_MBECN, 1);
    join_ok(CTX, FLOW);
    base = T0;

    // Each line goes in the cycle after the one above. A failed check still raises the
    // channel's last time, and a regressed event never lowers it.
    for (int rep = 0; rep < 4; rep++) begin
      base += 64'd10_000_000;
      at = soon(6) + 64'(rep % 2);
      env.send(CTX, FLOW, 500, base + 1000, at);
      env.send(BAD_CTX, FLOW, 500, base + 3000, at + 1);
      env.send(CTX, FLOW, 500, base + 2000, at + 2);
      env.send(CTX, FLOW, 500, base + 3000, at + 3);
      env.fb(CTX, 40, 137, base + 1000, at);
      env.fb(CTX, 9000, 137, base + 3000, at + 1);
      env.fb(CTX, 40, 137, base + 2000, at + 2);
      env.fb(BAD_CTX, 40, 137, base + 5000, at + 3);
      env.rx(CTX, 3, 137, 500, base + 1000, at);
      env.rx(BAD_CTX, 3, 137, 500, base + 3000, at + 1);
      env.rx(CTX, 3, 137, 500, base + 2999, at + 2);
      env.rx(CTX, 3, 137, 500, base + 3000, at + 3);
      env.egress(2, 10, 48'(rep), 0, 0, base + 1000, at);
      env.egress(2, 10, 48'(rep), 0, 0, base + 999, at + 1);
      env.egress(3, 10, 48'(rep), 0, 0, base + 999, at + 2);
      env.egress(2, 10, 48'(rep), 0, 0, base + 1000, at + 3);
      settle();
      at = soon(6);
      env.send(CTX, BAD_FLOW, 500, base + 4000, at);
      env.send(CTX, FLOW, 500, base + 3500, at + 1);
      env.send(CTX, FLOW, 500, base + 4000, at + 2);
      env.fb(CTX, 40, 137, base + 4000, at + 1);
      env.fb(CTX, 40, 137, base + 3999, at + 2);
      settle();
    end
    env.check_counters();
    read_ctx(CTX);
  endtask

endclass
