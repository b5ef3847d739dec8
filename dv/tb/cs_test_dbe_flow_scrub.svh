// Double-bit errors in flow rows, found by the scrubber and by a send, with the same outcome
class cs_test_dbe_flow_scrub extends cs_test_mem;

  localparam int unsigned CTX = 500;
  localparam int unsigned BIG = 65535;
  localparam logic [T_W-1:0] NEAR_NS = 64'd1_000_000;

  logic [T_W-1:0] t;
  int unsigned by_scrub;
  int unsigned by_send;

  virtual function string name();
    return "dbe_flow_scrub";
  endfunction

  // A bound flow whose F is eight seconds ahead of V at the floor rate, and whose
  // last deadline is its own t
  task prepare(int unsigned flow);
    join_ok(CTX, flow);
    t += 64'd1_000;
    env.send(CTX, flow, BIG, t);
    settle_rows();
  endtask

  // The send after the repair takes the binding from its request with F = V,
  // and the send after it is paced from that F again
  task after_repair(int unsigned flow, string what, output logic [T_W-1:0] waits[2]);
    for (int i = 0; i < 2; i++) begin
      t += 64'd1_000;
      env.send(CTX, flow, 1000, t);
      settle_rows();
      waits[i] = last_rsp[flow].deadline_ns - t;
      if (last_rsp[flow].status != ST_OK)
        tb_error($sformatf("%s: send %0d answered %s", what, i, last_rsp[flow].status.name()));
    end
    if (waits[0] != 0)
      tb_error($sformatf("%s: first wait %0d ns, expected 0 (F = V)", what, waits[0]));
    if (waits[1] < 64'd100_000_000)
      tb_error($sformatf("%s: second wait %0d ns, expected paced from F", what, waits[1]));
    $display("%s: waits %0d ns, then %0d ns", what, waits[0], waits[1]);
  endtask

  virtual task body();
    logic [T_W-1:0] send_waits[2];
    logic [T_W-1:0] scrub_waits[2];
    start_mem();
    t = T0;
    open_ok(CTX, MODE_FIXED, 1, 38'd8192);

    // A flow the scrubber reaches a few thousand idle cycles from now
    by_scrub = (probe.scrub_flow_idx + 6000) % env.cfg.num_flow;
    by_send = (by_scrub + 7) % env.cfg.num_flow;
    prepare(by_scrub);
    prepare(by_send);

    // Found by a send first
    wait_quiet(RAM_FLOW, by_send);
    inject(RAM_FLOW, by_send, 16'b001, '0);
    after_repair(by_send, $sformatf("binding of flow %0d lost, found by a send", by_send),
                 send_waits);
    check_log("binding found by a send");
    check_ecc("binding found by a send");

    // Found by the scrubber, with the lane idle until it gets there
    wait_quiet(RAM_FLOW, by_scrub);
    inject(RAM_FLOW, by_scrub, 16'b001, '0, 0);
    scrub_finds(RAM_FLOW, by_scrub, 16'b001);
    settle_rows();
    check_log("binding found by the scrubber");
    after_repair(by_scrub, $sformatf("binding of flow %0d lost, found by the scrubber", by_scrub),
                 scrub_waits);
    check_ecc("binding found by the scrubber");
    if (scrub_waits != send_waits)
      tb_error($sformatf("waits after the scrubber's repair %0d and %0d ns, after a send's %0d and %0d ns",
                         scrub_waits[0], scrub_waits[1], send_waits[0], send_waits[1]));

    // The other words of a flow row, each alone and all together, found by sends
    for (int words = 2; words < 8; words++) begin
      int unsigned flow = 7000 + words;
      prepare(flow);
      wait_quiet(RAM_FLOW, flow);
      inject(RAM_FLOW, flow, 16'(words), '0);
      t += 64'd1_000;
      env.send(CTX, flow, 1000, t);
      t += 64'd1_000;
      env.send(CTX, flow, 1000, t);
      settle_rows();
      check_log($sformatf("flow words 0x%0h lost", words));
    end
    check_ecc("other words");
    report_flips();
  endtask

endclass
