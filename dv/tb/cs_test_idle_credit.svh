// Back-to-back sends after an idle gap above the idle-credit cap
class cs_test_idle_credit extends cs_test;

  virtual function string name();
    return "idle_credit";
  endfunction

  // A few sends to put finish tags ahead of V, a gap, then sends in consecutive cycles
  task round(int unsigned ctx, int unsigned flows[$], ref logic [T_W-1:0] t, input longint unsigned gap);
    longint unsigned at;
    for (int i = 0; i < 6; i++) begin
      t += 64'd1_000;
      env.send(ctx, flows[i%flows.size()], 1500, t);
    end
    settle();
    t += 64'(gap);
    at = soon();
    for (int i = 0; i < 4; i++) begin
      env.send(ctx, flows[(i/2)%flows.size()], 1500, t, at + 64'(i));
      t += 64'd3;
    end
    settle();
  endtask

  virtual task body();
    logic [T_W-1:0] t;
    int unsigned one[$] = '{600};
    int unsigned two[$] = '{610, 611};
    int unsigned slow[$] = '{620, 621};
    int unsigned floor_flows[$] = '{630, 631};

    open_ok(50, MODE_MBECN, 0, 38'd10_000_000);
    open_ok(51, MODE_MBECN, 0, 38'd10_000_000);
    open_ok(52, MODE_FIXED, 0, 38'd1);
    open_ok(53, MODE_MBECN, 0, 38'd8192);
    join_ok(50, 600);
    join_ok(51, 610);
    join_ok(51, 611);
    join_ok(52, 620);
    join_ok(52, 621);
    join_ok(53, 630);
    join_ok(53, 631);
    t = T0;

    // One flow, then two flows, at 10 MB/s
    round(50, one, t, 60_000_000);
    round(51, two, t, 60_000_000);
    round(50, one, t, 50_000_001);
    round(51, two, t, 49_999_999);

    // At the floor rate, FIXED and MBECN
    round(52, slow, t, 60_000_000);
    round(53, floor_flows, t, 60_000_000);
    round(52, slow, t, 2_000_000_000);
    round(53, floor_flows, t, 2_000_000_000);
    read_ctx(50);
    read_ctx(51);
    read_ctx(53);
  endtask

endclass
