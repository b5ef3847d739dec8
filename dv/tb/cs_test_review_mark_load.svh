// Marks of sends and egress_obs accepted in the first cycles after a PARAM_LOAD
class cs_test_review_mark_load extends cs_test;

  localparam int unsigned CTX = 4;
  localparam int unsigned FLOW = 12;
  localparam int unsigned PORT = 5;
  localparam int unsigned OTHER_PORT = 6;

  // A mark 1.5 * 2^27 ns old counts under fb_floor = 2^28 and reads as zero under 2^27
  localparam logic [35:0] FLOOR_WIDE = 36'd268_435_456;
  localparam logic [35:0] FLOOR_NARROW = 36'd134_217_728;
  localparam logic [T_W-1:0] MARK_AGE = 64'd201_326_592;

  logic [T_W-1:0] t;
  longint unsigned marked_after[2];
  longint unsigned sends_after[2];

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_mark_load";
  endfunction

  // A send and an egress_obs of another port in the given cycle after the acknowledge, the
  // first cycle after the swap being 1
  task send_after_swap(int unsigned offset, logic [T_W-1:0] t_send);
    @(env.sampled);
    while (!env.obs.quiesce_ack) @(env.sampled);
    env.send(CTX, FLOW, 1500, t_send, env.cycle + 64'(offset));
    env.egress(OTHER_PORT, 400, 48'(offset), 0, 0, t_send, env.cycle + 64'(offset));
  endtask

  task load(cs_param_t set);
    cs_cmd_status_e st;
    logic [15:0] violations;
    env.write_params(set);
    env.param_load(st, violations);
    if (st != CST_OK) tb_error($sformatf("PARAM_LOAD gave %s, violations 0x%04h", st.name(), violations));
  endtask

  virtual task body();
    cs_param_t sets[2];
    longint unsigned marked_before;

    sets[0] = CS_PARAM_DEFAULT;
    sets[0].fb_floor = FLOOR_WIDE;
    sets[1] = CS_PARAM_DEFAULT;
    sets[1].fb_floor = FLOOR_NARROW;
    sets[1].q_shift = 4'd3;
    open_ok(CTX, MODE_MBECN, PORT);
    join_ok(CTX, FLOW);
    t = T0;
    foreach (marked_after[i]) begin
      marked_after[i] = 0;
      sends_after[i] = 0;
    end

    // Each send must carry its first-hop mark, and each egress_rsp its mark, under the set
    // it runs in, which the model gives
    for (int round = 0; round < 16; round++) begin
      int unsigned offset = 1 + round / 4;
      int unsigned next = round % 2;
      load(sets[1 - next]);
      settle();
      t += 64'd1_000_000_000;
      env.egress(PORT, 400, 48'(round), 0, 0, t);
      settle();
      marked_before = env.sb.n_marked_send;
      fork
        send_after_swap(offset, t + MARK_AGE);
      join_none
      load(sets[next]);
      settle();
      sends_after[next]++;
      if (env.sb.n_marked_send != marked_before) marked_after[next]++;
    end

    // The model must have given the mark under the wide floor and zero under the narrow one,
    // or the sends did not meet the swap
    $display("review_mark_load: %0d of %0d sends marked under the wide floor, %0d of %0d under the narrow one",
             marked_after[0], sends_after[0], marked_after[1], sends_after[1]);
    if (marked_after[0] != sends_after[0] || marked_after[1] != 0)
      tb_error("the sends after the swap did not run under the new set in the model");
    read_ctx(CTX);
  endtask

endclass
