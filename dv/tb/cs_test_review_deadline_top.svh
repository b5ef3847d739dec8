// A paced send whose deadline falls past the top of the 64-bit time range
class cs_test_review_deadline_top extends cs_test;

  localparam int unsigned CTX = 6;
  localparam int unsigned FLOW = 14;

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_deadline_top";
  endfunction

  virtual task body();
    logic [T_W-1:0] t;
    longint unsigned at;

    open_ok(CTX, MODE_FIXED, 1, 38'd1_000_000);
    join_ok(CTX, FLOW);
    env.send(CTX, FLOW, 1500, T0);
    settle();

    // At 10^6 B/s the second packet waits 1.5 ms behind the first, past 2^64 - 1
    t = 64'hFFFF_FFFF_FFFF_FFFF - 64'd500;
    at = soon(6);
    env.send(CTX, FLOW, 1500, t, at);
    env.send(CTX, FLOW, 1500, t + 64'd500, at + 1);
    settle();
    read_ctx(CTX);
  endtask

endclass
