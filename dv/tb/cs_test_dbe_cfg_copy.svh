// Double-bit errors in the two copies of the sender configuration word
class cs_test_dbe_cfg_copy extends cs_test_mem;

  localparam int unsigned PORT_MARKED = 2;
  localparam int unsigned FLOW_BASE = 4000;

  // At the floor of 8,192 B/s a 65,535-byte packet puts F eight seconds ahead
  localparam logic [T_W-1:0] NEAR_NS = 64'd1_000_000;
  localparam logic [T_W-1:0] FAR_NS = 64'd5_000_000_000;
  localparam int unsigned BIG = 65535;

  logic [T_W-1:0] t;

  virtual function string name();
    return "dbe_cfg_copy";
  endfunction

  function int unsigned flow_of(int unsigned ctx, int unsigned index);
    return FLOW_BASE + 10 * (ctx - 400) + index;
  endfunction

  // A mark on the port, fresh for the sends that follow
  task mark_port(int unsigned port);
    env.egress(port, 24, 48'd1000, 0, 0, t);
    settle();
  endtask

  task flip_cfg(int unsigned ctx, logic [15:0] words);
    wait_quiet(RAM_SEND, ctx);
    inject(RAM_SEND, ctx, words, '0);
  endtask

  // One copy lost: the aggregate keeps its mode, port, epoch and rate
  task one_copy(int unsigned ctx, cs_mode_e mode, int unsigned port, int unsigned word);
    logic [RATE_W-1:0] r_before;
    logic [RATE_W-1:0] r_after;
    logic [31:0] ece_before;
    string what = $sformatf("%s ctx %0d, word %0d lost", mode.name(), ctx, word);
    open_ok(ctx, mode, port, 38'd200_000);
    join_ok(ctx, flow_of(ctx, 0));
    join_ok(ctx, flow_of(ctx, 1));
    mark_port(port);
    for (int i = 0; i < 6; i++) begin
      t += 64'd20_000;
      env.send(ctx, flow_of(ctx, i % 2), 1500, t);
    end
    settle_rows();
    read_rate(ctx, r_before);
    env.read_ok(REG_RES_ECE, ece_before);

    flip_cfg(ctx, 16'(1) << word);
    for (int i = 0; i < 6; i++) begin
      t += 64'd20_000;
      env.send(ctx, flow_of(ctx, i % 2), 1500, t);
    end
    settle_rows();
    read_rate(ctx, r_after);
    env.read_check(REG_RES_ECE, ece_before, 32'hC000_0000, {what, ": regime"});
    if (r_after != r_before) tb_error($sformatf("%s: rate %0d, was %0d", what, r_after, r_before));
    if (last_rsp[flow_of(ctx, 1)].status != ST_OK)
      tb_error($sformatf("%s: send answered %s", what, last_rsp[flow_of(ctx, 1)].status.name()));
    if (last_rsp[flow_of(ctx, 1)].first_hop_mark == 0)
      tb_error($sformatf("%s: the mark of port %0d is gone from the answers", what, port));
    if (mode == MODE_NOP && last_rsp[flow_of(ctx, 1)].deadline_ns != t)
      tb_error($sformatf("%s: a NOP send was paced", what));
    check_log(what);
    check_ecc(what);
  endtask

  // Both copies lost: closed, and every later event of it fails or is discarded
  task both_copies(int unsigned ctx);
    cs_cmd_status_e st;
    string what = $sformatf("ctx %0d, both copies lost", ctx);
    open_ok(ctx, MODE_MBECN, 3, 38'd300_000);
    join_ok(ctx, flow_of(ctx, 0));
    for (int i = 0; i < 4; i++) begin
      t += 64'd500_000;
      env.fb(ctx, 100, 0, t);
      env.send(ctx, flow_of(ctx, 0), 1000, t + 64'd1);
    end
    settle_rows();
    flip_cfg(ctx, 16'b11);
    t += 64'd1_000;
    env.send(ctx, flow_of(ctx, 0), 1000, t);
    settle_rows();
    if (last_rsp[flow_of(ctx, 0)].status != ST_CLOSED)
      tb_error($sformatf("%s: send answered %s, expected ST_CLOSED", what,
                         last_rsp[flow_of(ctx, 0)].status.name()));
    t += 64'd1_000;
    env.send(ctx, flow_of(ctx, 0), 1000, t);
    env.fb(ctx, 100, 0, t);
    settle_rows();
    check_log(what);
    check_ecc(what);
    read_ctx(ctx);
    env.flow_join(ctx, flow_of(ctx, 1), st);
    if (st != CST_NOT_OPEN) tb_error($sformatf("%s: FLOW_JOIN gave %s", what, st.name()));
    check_log({what, ", later events"});
  endtask

  // A flow eight seconds ahead of V: one copy lost keeps the epoch and F; a
  // reopen then makes F read as V. With both copies lost the epoch is gone,
  // and the reopen still takes a stamp that the flow does not hold.
  task review_case(int unsigned ctx, logic [15:0] words);
    int unsigned kept = flow_of(ctx, 0);
    int unsigned moved = flow_of(ctx, 1);
    int unsigned other = flow_of(ctx, 2);
    string what = $sformatf("ctx %0d opened once, words 0x%0h lost", ctx, words);
    open_ok(ctx, MODE_FIXED, 4, 38'd8192);
    join_ok(ctx, kept);
    join_ok(ctx, moved);
    join_ok(ctx, other);
    t += 64'd1_000;
    env.send(ctx, kept, BIG, t);
    env.send(ctx, moved, BIG, t);
    settle_rows();
    flip_cfg(ctx, words);
    t += 64'd1_000;
    env.send(ctx, other, 100, t);
    settle_rows();
    if (words == 16'b01) begin
      t += 64'd1_000;
      env.send(ctx, kept, 100, t);
      settle_rows();
      expect_far(kept, t, FAR_NS, {what, ": no reopen"});
    end
    open_ok(ctx, MODE_FIXED, 4, 38'd8192);
    t += 64'd1_000;
    env.send(ctx, moved, 100, t);
    settle_rows();
    expect_near(moved, t, NEAR_NS, {what, ", reopened"});
    check_log(what);
    check_ecc(what);
  endtask

  virtual task body();
    start_mem();
    t = T0;
    one_copy(400, MODE_MBECN, PORT_MARKED, 0);
    one_copy(401, MODE_MBECN, 6, 1);
    one_copy(402, MODE_FIXED, 5, 0);
    one_copy(403, MODE_NOP, 1, 1);
    both_copies(404);
    review_case(405, 16'b01);
    review_case(406, 16'b11);
    report_flips();
  endtask

endclass
