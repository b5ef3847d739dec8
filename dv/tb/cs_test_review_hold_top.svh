// Same-context holds against the top of the time range, where the threshold saturates
class cs_test_review_hold_top extends cs_test_review_hold_load;

  virtual function string name();
    return "review_hold_top";
  endfunction

  // A NOP aggregate answers deadline = t, so no deadline meets the top of the range
  virtual task body();
    open_ok(CTX, MODE_NOP, 1);
    join_ok(CTX, FLOW);
    t_send = T0;
    t_rx = T0;
    boundary(64'd1_000_000, 33'd1_048_576, 2, "one spacing apart, two cycles");

    // The threshold of the first of each pair is 2^64 - 1, which the second reaches
    t_send = 64'hFFFF_FFFF_FFFF_FFFF - 64'd500;
    t_rx = t_send;
    boundary(64'd500, 33'd500, 1, "the second at 2^64 - 1");
    boundary(64'd0, 33'd0, 1, "both at 2^64 - 1");
    boundary(64'd0, 33'd0, 2, "both at 2^64 - 1, two cycles");
    boundary(64'd0, 33'd0, 3, "both at 2^64 - 1, three cycles");
    read_ctx(CTX);
  endtask

endclass
