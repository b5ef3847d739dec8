// A floor-rate flow with deadlines far ahead rejoins and moves between aggregates
class cs_test_flow_move extends cs_test;

  localparam int unsigned SLOW = 140;     // FIXED at 8,192 B/s
  localparam int unsigned FAST = 141;     // FIXED at 1 MB/s
  localparam int unsigned ADAPT = 142;    // MBECN from r_seed
  localparam int unsigned UNPACED = 143;  // NOP
  localparam int unsigned MOVER = 1400;
  localparam int unsigned STAYER = 1401;

  // Sends and their time, in acceptance order, waiting for their responses
  typedef struct {
    int unsigned    ctx;
    int unsigned    flow;
    logic [T_W-1:0] t_ns;
    bit             first_after_join;
  } sent_t;

  sent_t sent[$];
  cs_send_rsp_t seen[$];
  cs_mode_e mode_of[int unsigned];
  logic [T_W-1:0] last_paced[int unsigned];
  bit joined[int unsigned];
  int unsigned bound_to[int unsigned];
  logic [T_W-1:0] t;
  int unsigned n_clamped;
  int unsigned n_paced;

  virtual function string name();
    return "flow_move";
  endfunction

  task watch_responses();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.send_rsp_valid) seen.push_back(env.vif.send_rsp);
    end
  endtask

  task open_aggregate(int unsigned ctx, cs_mode_e mode, logic [RATE_INT_W-1:0] rate);
    open_ok(ctx, mode, 5, rate);
    mode_of[ctx] = mode;
  endtask

  // The next send of the flow starts at V, so only the clamp can keep its deadline up
  task join_flow(int unsigned ctx, int unsigned flow);
    join_ok(ctx, flow);
    joined[flow] = 1;
    bound_to[flow] = ctx;
  endtask

  function void send(int unsigned ctx, int unsigned flow, int unsigned bytes,
                     longint unsigned spacing = 1_000);
    sent_t item;
    t += 64'(spacing);
    env.send(ctx, flow, bytes, t);
    item.ctx = ctx;
    item.flow = flow;
    item.t_ns = t;
    item.first_after_join = joined.exists(flow) && joined[flow];
    joined[flow] = 0;
    sent.push_back(item);
  endfunction

  // Paced deadlines of a flow never decrease; a NOP aggregate answers t_ns and leaves them
  task check_responses();
    settle(20);
    while (sent.size() > 0 && seen.size() > 0) begin
      sent_t item;
      cs_send_rsp_t rsp;
      logic [T_W-1:0] last;
      item = sent.pop_front();
      rsp = seen.pop_front();
      if (rsp.status != ST_OK || rsp.flow != FLOW_W'(item.flow) || rsp.ctx != CTX_W'(item.ctx)) begin
        tb_error($sformatf("send of flow %0d on ctx %0d at %0d answered %s", item.flow, item.ctx,
                           item.t_ns, send_rsp_text(rsp)));
        continue;
      end
      if (mode_of[item.ctx] == MODE_NOP) begin
        if (rsp.deadline_ns != item.t_ns)
          tb_error($sformatf("NOP send of flow %0d at %0d: deadline %0d", item.flow, item.t_ns,
                             rsp.deadline_ns));
        continue;
      end
      last = last_paced.exists(item.flow) ? last_paced[item.flow] : '0;
      n_paced++;
      if (rsp.deadline_ns < last)
        tb_error($sformatf("flow %0d on ctx %0d at %0d: deadline %0d before the last one, %0d",
                           item.flow, item.ctx, item.t_ns, rsp.deadline_ns, last));
      if (item.first_after_join) begin
        logic [T_W-1:0] floor_deadline;
        floor_deadline = (last > item.t_ns) ? last : item.t_ns;
        if (rsp.deadline_ns != floor_deadline)
          tb_error($sformatf("flow %0d, first send on ctx %0d after FLOW_JOIN at %0d: deadline %0d, expected %0d",
                             item.flow, item.ctx, item.t_ns, rsp.deadline_ns, floor_deadline));
        if (last > item.t_ns) n_clamped++;
      end
      last_paced[item.flow] = rsp.deadline_ns;
    end
    if (sent.size() != 0 || seen.size() != 0)
      tb_error($sformatf("%0d sends without a response, %0d responses without a send", sent.size(),
                         seen.size()));
  endtask

  // Deadlines of the mover run out to about 1.3 s ahead at the floor rate
  task load_slow();
    if (bound_to[MOVER] != SLOW) join_flow(SLOW, MOVER);
    for (int i = 0; i < 8; i++) send(SLOW, MOVER, 1400, 10);
    send(SLOW, STAYER, 1000);
    check_responses();
    $display("flow_move: flow %0d has deadlines %0.3f s ahead on ctx %0d", MOVER,
             real'(last_paced[MOVER] - t) / 1.0e9, SLOW);
  endtask

  virtual task body();
    fork
      watch_responses();
    join_none
    n_clamped = 0;
    n_paced = 0;
    open_aggregate(SLOW, MODE_FIXED, CS_PARAM_DEFAULT.r_min_def);
    open_aggregate(FAST, MODE_FIXED, 38'd1_000_000);
    open_aggregate(ADAPT, MODE_MBECN, 38'd0);
    open_aggregate(UNPACED, MODE_NOP, 38'd0);
    join_flow(SLOW, MOVER);
    join_flow(SLOW, STAYER);
    join_flow(FAST, 1402);
    t = T0;

    // Rejoin to the same aggregate
    load_slow();
    join_flow(SLOW, MOVER);
    send(SLOW, MOVER, 1400);
    send(SLOW, MOVER, 1400, 5);
    send(SLOW, STAYER, 1000);
    check_responses();

    // Move to a faster aggregate: its deadlines stay at the last one until t catches up
    load_slow();
    join_flow(FAST, MOVER);
    for (int i = 0; i < 10; i++) begin
      send(FAST, MOVER, 1500, 3);
      send(FAST, 1402, 1500, 3);
    end
    check_responses();
    for (int i = 0; i < 6; i++) send(FAST, MOVER, 1500, 400_000_000);
    check_responses();

    // Through a NOP aggregate and back to the floor-rate one
    load_slow();
    join_flow(UNPACED, MOVER);
    send(UNPACED, MOVER, 1500);
    send(UNPACED, MOVER, 1500);
    check_responses();
    join_flow(SLOW, MOVER);
    send(SLOW, MOVER, 1500);
    send(SLOW, MOVER, 1500);
    check_responses();

    // Move to MBECN, then the aggregate it left is reopened and the flow goes back
    load_slow();
    join_flow(ADAPT, MOVER);
    for (int i = 0; i < 4; i++) send(ADAPT, MOVER, 1500, 2_000_000);
    check_responses();
    open_aggregate(SLOW, MODE_FIXED, 38'd20_000);
    join_flow(SLOW, MOVER);
    for (int i = 0; i < 4; i++) send(SLOW, MOVER, 1500);
    check_responses();

    // Reopen with the flow still bound: its finish tag reads as V, its last deadline stays
    load_slow();
    open_aggregate(SLOW, MODE_FIXED, CS_PARAM_DEFAULT.r_min_def);
    joined[MOVER] = 1;
    send(SLOW, MOVER, 1500);
    send(SLOW, MOVER, 1500);
    check_responses();

    // Back and forth in quick succession
    for (int i = 0; i < 6; i++) begin
      join_flow((i % 2 == 0) ? FAST : SLOW, MOVER);
      send((i % 2 == 0) ? FAST : SLOW, MOVER, 1500, 100);
      send((i % 2 == 0) ? FAST : SLOW, MOVER, 1500, 100);
      check_responses();
    end
    read_ctx(SLOW);
    read_ctx(FAST);
    read_ctx(ADAPT);

    $display("flow_move: %0d paced deadlines checked, %0d first sends after a join held at the last deadline",
             n_paced, n_clamped);
    if (n_clamped < 5) tb_error("flow_move: too few first sends were held by the last deadline");
  endtask

endclass
