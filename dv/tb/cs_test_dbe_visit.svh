// Double-bit errors in the flow row that a CTX_OPEN visits, placed while the open is in flight
class cs_test_dbe_visit extends cs_test_mem;

  localparam int unsigned CTX = 600;
  localparam int unsigned OPENED = 610;
  localparam int unsigned BIG = 65535;
  localparam logic [RATE_INT_W-1:0] FLOOR = 38'd8192;
  localparam logic [T_W-1:0] FAR_NS = 64'd5_000_000_000;
  localparam int unsigned ISSUE_LIMIT = 3000;

  logic [T_W-1:0] t;
  int unsigned opens;
  int unsigned cases;

  virtual function string name();
    return "dbe_visit";
  endfunction

  virtual function longint unsigned budget();
    return 1_000_000;
  endfunction

  // The row the next open visits, bound to CTX with F eight seconds ahead of V
  task prepare(output int unsigned flow);
    flow = 32'(probe.visit_flow_idx);
    join_ok(CTX, flow);
    t += 64'd1_000;
    env.send(CTX, flow, BIG, t);
    settle_rows();
  endtask

  // Open the next context and flip the given words of the row it visits. With
  // delay 0 the bits flip in the cycle the open issues, ahead of its RAM read,
  // and the model learns of them. With a later cycle they flip after the read
  // and before the open writes the row back, which must leave no trace.
  task open_with_flip(int unsigned flow, logic [15:0] words, int unsigned delay, string what);
    int unsigned ctx = OPENED + opens;
    opens++;
    wait_quiet(RAM_FLOW, flow);
    if (delay == 0) tell_model(RAM_FLOW, flow, words, '0);
    fork
      open_ok(ctx, MODE_FIXED, 2, FLOOR);
      begin
        int unsigned cycles = 0;
        bit issued = 0;
        while (!issued && cycles < ISSUE_LIMIT) begin
          @(probe.sampled);
          cycles++;
          issued = env.obs.s_valid && env.obs.s_issue.op == SOP_OPEN
              && 32'(env.obs.s_issue.ctx) == ctx;
        end
        if (!issued) tb_error($sformatf("%s: the open of ctx %0d never issued", what, ctx));
        else if (32'(probe.visit_flow_idx) != flow)
          tb_error($sformatf("%s: the open of ctx %0d visits flow %0d, expected %0d", what, ctx,
                             probe.visit_flow_idx, flow));
        repeat (delay) @(probe.sampled);
        inject(RAM_FLOW, flow, words, '0, 0);
      end
    join
    settle_rows();
  endtask

  // The model's log since the last check holds exactly the entries due here
  function void expect_entry(int unsigned flow, bit due, string what);
    int unsigned found = 0;
    for (int i = logged; i < env.sb.err_log.size(); i++) begin
      cs_err_t err = env.sb.err_log[i];
      if (err.cause == ERR_DBE && err.source == SRC_SLANE && 32'(err.index) == flow) found++;
      else
        tb_error($sformatf("%s: the model logged %s from source %0d index %0d", what,
                           err.cause.name(), err.source, err.index));
    end
    if (found != 32'(due))
      tb_error($sformatf("%s: %0d ERR_DBE entries of the S lane with index %0d, expected %0d",
                         what, found, flow, due));
  endfunction

  // Two sends of the flow after the open. A lost binding or finish word makes
  // the first read F as V and the second wait behind it again. Otherwise the
  // first still waits behind the F of the big packet.
  task after_open(int unsigned flow, bit tag_lost, string what);
    logic [T_W-1:0] waits[2];
    for (int i = 0; i < 2; i++) begin
      t += 64'd1_000;
      env.send(CTX, flow, 1000, t);
      settle_rows();
      if (!last_rsp.exists(flow) || last_rsp[flow].status != ST_OK) begin
        tb_error($sformatf("%s: send %0d on flow %0d was not answered OK", what, i, flow));
        return;
      end
      waits[i] = last_rsp[flow].deadline_ns - t;
    end
    if (tag_lost && waits[0] != 0)
      tb_error($sformatf("%s: first wait %0d ns, expected 0 (F reads as V)", what, waits[0]));
    if (tag_lost && waits[1] < 64'd100_000_000)
      tb_error($sformatf("%s: second wait %0d ns, expected paced from the new F", what,
                         waits[1]));
    if (!tag_lost && waits[0] < FAR_NS)
      tb_error($sformatf("%s: first wait %0d ns, expected the F of the big packet", what,
                         waits[0]));
    $display("%s: waits %0d ns, then %0d ns", what, waits[0], waits[1]);
  endtask

  task run_case(logic [15:0] words, int unsigned delay, bit tag_lost, string what);
    int unsigned flow;
    prepare(flow);
    open_with_flip(flow, words, delay, what);
    settle(70);
    expect_entry(flow, delay == 0, what);
    check_log(what);
    check_ecc(what);
    after_open(flow, tag_lost, what);
    check_log({what, ", sends after the open"});
    check_ecc({what, ", sends after the open"});
    cases++;
  endtask

  virtual task body();
    start_mem();
    t = T0;
    open_ok(CTX, MODE_FIXED, 1, FLOOR);

    run_case(16'b001, 0, 1, "binding word lost at the visit");
    run_case(16'b010, 0, 1, "finish word lost at the visit");
    run_case(16'b100, 0, 0, "last deadline lost at the visit");
    run_case(16'b111, 0, 1, "whole row lost at the visit");
    run_case(16'b011, 4, 0, "flip after the visit's read");

    report_flips();
    if (cases != 5) tb_error($sformatf("%0d of 5 cases checked", cases));
  endtask

endclass
