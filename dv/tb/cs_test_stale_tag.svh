// Stale finish tags: reopens, idle time and a lost configuration word must
// never bring an old finish tag back as valid

// A 65,535-byte packet at the floor of 8,192 B/s puts F eight seconds ahead,
// so a tag that reads as valid gives the next packet a deadline near t + 8 s.
class cs_test_stale_tag extends cs_test_mem;

  localparam int unsigned BIG = 65535;
  localparam logic [RATE_INT_W-1:0] FLOOR = 38'd8192;
  localparam logic [T_W-1:0] NEAR_NS = 64'd1_000_000;
  localparam logic [T_W-1:0] FAR_NS = 64'd5_000_000_000;

  logic [T_W-1:0] t;

  // One packet that leaves F eight seconds ahead of V
  task lead_up(int unsigned ctx, int unsigned flow);
    t += 64'd1_000;
    env.send(ctx, flow, BIG, t);
    settle_rows();
  endtask

  task probe_send(int unsigned ctx, int unsigned flow);
    t += 64'd1_000;
    env.send(ctx, flow, 100, t);
    settle_rows();
  endtask

  task reopen(int unsigned ctx, int unsigned times);
    for (int i = 0; i < times; i++) begin
      close_ok(ctx);
      open_ok(ctx, MODE_FIXED, 1, FLOOR);
    end
  endtask

endclass

// 256 reopens of an aggregate while one of its flows sends nothing: an 8-bit
// epoch would come back to the value the flow holds
class cs_test_stale_tag_reopen extends cs_test_stale_tag;

  localparam int unsigned CTX = 500;
  localparam int unsigned OTHER = 501;
  localparam int unsigned IDLE = 6000;
  localparam int unsigned KEPT = 6001;

  virtual function string name();
    return "stale_tag_reopen";
  endfunction

  virtual function longint unsigned budget();
    return 1_500_000;
  endfunction

  virtual task body();
    start_mem();
    t = T0;
    open_ok(CTX, MODE_FIXED, 1, FLOOR);
    open_ok(OTHER, MODE_FIXED, 1, FLOOR);
    join_ok(CTX, IDLE);
    join_ok(OTHER, KEPT);
    lead_up(CTX, IDLE);
    lead_up(OTHER, KEPT);
    reopen(CTX, 256);
    probe_send(CTX, IDLE);
    expect_near(IDLE, t, NEAR_NS, "after 256 reopens");

    // An aggregate that was not reopened keeps its lead
    probe_send(OTHER, KEPT);
    expect_far(KEPT, t, FAR_NS, "aggregate not reopened");
    check_log("stale_tag_reopen");
  endtask

endclass

// The same at the small size, where the stamp is 7 bits and 16 flow rows
// are visited in turn by the opens. 128 reopens bring the stamp back to its
// old value, and an aggregate that outlives half the stamp range renews its
// stamp. This stands in for 2^24 opens at the full size.
class cs_test_stale_tag_stamp extends cs_test_stale_tag;

  localparam int unsigned STAMP_RANGE = 128;

  virtual function string name();
    return "stale_tag_stamp";
  endfunction

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function longint unsigned budget();
    return 600_000;
  endfunction

  virtual task body();
    logic [STAMP_W-1:0] stamp_before;
    if (env.cfg.stamp_w != 7) tb_error($sformatf("stamp width %0d, expected 7", env.cfg.stamp_w));
    start_mem();
    t = T0;

    // Wrap of the stamp through reopens of one aggregate
    open_ok(1, MODE_FIXED, 1, FLOOR);
    join_ok(1, 3);
    lead_up(1, 3);
    reopen(1, STAMP_RANGE);
    if (env.sb.model.srow(1).cfg.epoch != env.sb.model.frow(3).binding.epoch
        || !env.sb.model.frow(3).binding.lost)
      tb_error("the stamp did not come back to the flow's own, or the flow was not retired");
    probe_send(1, 3);
    expect_near(3, t, NEAR_NS, "after a full turn of the stamp");

    // A long-lived aggregate while another one is reopened: its stamp is
    // renewed and the idle flow's tag retired, and pacing goes on
    open_ok(2, MODE_FIXED, 1, FLOOR);
    join_ok(2, 5);
    join_ok(2, 6);
    lead_up(2, 5);
    // 90 more stamps: ctx 2 reads as old, and every flow row is visited while it does
    open_ok(4, MODE_FIXED, 1, FLOOR);
    reopen(4, 90);
    if (!env.sb.model.frow(5).binding.lost) tb_error("flow 5 was not retired by a visit");
    stamp_before = env.sb.model.srow(2).cfg.epoch.stamp;
    probe_send(2, 6);
    if (env.sb.model.srow(2).cfg.epoch.stamp == stamp_before)
      tb_error("ctx 2 did not renew its stamp");
    probe_send(2, 5);
    expect_near(5, t, NEAR_NS, "long-lived aggregate, idle flow");
    lead_up(2, 6);
    probe_send(2, 6);
    expect_far(6, t, FAR_NS, "long-lived aggregate after the renewal");

    // A flow that keeps sending across another renewal, checked against the model
    join_ok(2, 7);
    lead_up(2, 7);
    for (int i = 0; i < STAMP_RANGE / 2 + 8; i++) begin
      reopen(4, 1);
      if (i % 8 == 0) lead_up(2, 7);
    end
    check_log("stale_tag_stamp");
  endtask

endclass

// A flow idle while its aggregate serves more than 2^55 bytes. The busy flow
// sends every 3.8 s at a fixed 2^37 B/s, the largest rate the parameter check
// allows, under an idle cap of 2^32 - 1 ns, so every send moves V by 2^38.9
// bytes. The control interval goes above the spacing, so that the issue hold
// does not slow the sends down. 70,000 sends put V 0.507 * 2^64 past the idle
// flow's F, where a compare modulo 2^64 would read F as 2^55 bytes ahead, a
// wait of three days. V crossing 2^64 is left to the unit test of cs_pacer,
// because it takes twice as many sends.
class cs_test_stale_tag_idle extends cs_test_stale_tag;

  localparam int unsigned CTX = 510;
  localparam int unsigned IDLE = 2000;
  localparam int unsigned BUSY = 2001;
  localparam int unsigned LATE = 2002;
  localparam int unsigned TURNS = 70_000;
  localparam logic [T_W-1:0] SPACING_NS = 64'd3_800_000_000;

  cs_param_t params;

  virtual function string name();
    return "stale_tag_idle";
  endfunction

  virtual function longint unsigned budget();
    return 600_000;
  endfunction

  // The sends go out in batches of 250, because the testbench's source and
  // scoreboard slow down with thousands of events waiting
  task busy(int unsigned turns);
    for (int i = 0; i < turns; i++) begin
      t += SPACING_NS;
      env.send(CTX, BUSY, 64, t);
      if (i % 250 == 249) env.drain(4, 20_000);
      if (i % 10000 == 9999) $display("stale_tag_idle: %0d sends of the busy flow", i + 1);
    end
    env.drain(40, 20_000);
  endtask

  virtual task body();
    cs_cmd_status_e st;
    logic [15:0] violations;
    logic [VT_EXT_W-1:0] vt_past;

    start_mem();
    params = CS_PARAM_DEFAULT;
    params.idle_cap = 32'hFFFF_FFFF;
    params.bucket = 32'd4_000_000_000;
    params.ctrl_interval = 32'd3_900_000_000;
    params.r_max = 38'd137_438_953_472;
    env.write_params(params);
    env.param_load(st, violations);
    if (st != CST_OK) tb_error($sformatf("PARAM_LOAD gave %s, violations 0x%0h", st.name(),
                                         violations));
    t = T0;
    open_ok(CTX, MODE_FIXED, 1, params.r_max);
    join_ok(CTX, IDLE);
    join_ok(CTX, BUSY);
    join_ok(CTX, LATE);
    t += 64'd1_000;
    env.send(CTX, IDLE, 1500, t);
    env.send(CTX, LATE, 1500, t);
    settle_rows();

    busy(TURNS);
    vt_past = {env.sb.model.srow(CTX).sig.vt_high, env.sb.model.srow(CTX).vt}
        - {env.sb.model.frow(IDLE).binding.finish_high, env.sb.model.frow(IDLE).finish};
    if (vt_past <= (VT_EXT_W'(1) << 63) || vt_past >= (VT_EXT_W'(1) << 64))
      tb_error($sformatf("V is 0x%0h past F, expected between 2^63 and 2^64", vt_past));
    probe_send(CTX, IDLE);
    expect_near(IDLE, t, 64'd0, "V 0.507 * 2^64 past F");

    // Back-to-back packets still queue behind each other
    t += 64'd1_000;
    env.send(CTX, LATE, BIG, t);
    env.send(CTX, LATE, 100, t);
    settle_rows();
    expect_far(LATE, t, 64'd100, "second packet after the busy run");
    check_log("stale_tag_idle");
  endtask

endclass

// Double-bit errors in both copies of the configuration word close the
// aggregate and lose its epoch. The reopens after it must not hand out an
// epoch that an old flow row still holds.
class cs_test_stale_tag_cfg extends cs_test_stale_tag;

  localparam int unsigned CTX = 520;
  localparam int unsigned FLOW_FIRST = 6200;
  localparam int unsigned FLOW_THIRD = 6201;
  localparam int unsigned SPARE = 6202;

  virtual function string name();
    return "stale_tag_cfg";
  endfunction

  task lose_config();
    wait_quiet(RAM_SEND, CTX);
    inject(RAM_SEND, CTX, 16'b11, '0);
    probe_send(CTX, SPARE);
    if (last_rsp[SPARE].status != ST_CLOSED)
      tb_error($sformatf("send after the lost configuration answered %s",
                         last_rsp[SPARE].status.name()));
  endtask

  virtual task body();
    start_mem();
    t = T0;

    // Flow bound in the first open
    open_ok(CTX, MODE_FIXED, 4, FLOOR);
    join_ok(CTX, FLOW_FIRST);
    join_ok(CTX, SPARE);
    lead_up(CTX, FLOW_FIRST);
    lose_config();
    open_ok(CTX, MODE_FIXED, 4, FLOOR);
    probe_send(CTX, FLOW_FIRST);
    expect_near(FLOW_FIRST, t, NEAR_NS, "first reopen after the loss");

    // Flow bound in the third open, then as many reopens after the loss
    reopen(CTX, 1);
    join_ok(CTX, FLOW_THIRD);
    join_ok(CTX, SPARE);
    lead_up(CTX, FLOW_THIRD);
    lose_config();
    open_ok(CTX, MODE_FIXED, 4, FLOOR);
    reopen(CTX, 2);
    probe_send(CTX, FLOW_THIRD);
    expect_near(FLOW_THIRD, t, NEAR_NS, "third reopen after the loss");
    check_log("stale_tag_cfg");
    check_ecc("stale_tag_cfg");
  endtask

endclass
