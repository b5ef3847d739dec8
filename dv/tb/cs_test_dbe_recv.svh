// Double-bit errors in receiver rows: a fresh estimator on an open context, or a closed one
class cs_test_dbe_recv extends cs_test_mem;

  localparam int unsigned CTX_BASE = 600;

  logic [T_W-1:0] t;

  virtual function string name();
    return "dbe_recv";
  endfunction

  task packets(int unsigned ctx, int unsigned count, logic [T_W-1:0] spacing);
    for (int i = 0; i < count; i++) begin
      t += spacing;
      env.rx(ctx, ($urandom_range(3) == 0) ? 0 : $urandom_range(80),
             $urandom_range(1) ? 0 : $urandom_range(200, 90), $urandom_range(1500, 400), t);
    end
  endtask

  // Half a window of state, so that a fresh estimator differs from the old one
  task build_state(int unsigned ctx);
    open_ok(ctx, MODE_MBECN, ctx % NUM_PORT_MAX);
    packets(ctx, 40, 64'd20_000);
    settle_rows();
  endtask

  task rx_ece_of(int unsigned ctx, output logic [ECE_W-1:0] ece);
    logic [31:0] data;
    read_ctx(ctx);
    env.read_ok(REG_RES_ECE, data);
    ece = data[28:16];
  endtask

  // One case: the flip, the packets behind it, the log and the counters
  task one_case(int unsigned ctx, logic [15:0] words, int unsigned burst, string what);
    logic [ECE_W-1:0] ece;
    build_state(ctx);
    wait_quiet(RAM_RECV, ctx);
    inject(RAM_RECV, ctx, words, '0);
    packets(ctx, burst, 64'd50);
    settle_rows();
    packets(ctx, 30, 64'd20_000);
    settle_rows();
    rx_ece_of(ctx, ece);
    $display("%s: rx_ece %0d after the restart", what, ece);
    check_log(what);
    check_ecc(what);
  endtask

  virtual task body();
    logic [ECE_W-1:0] ece;
    int unsigned ctx;
    start_mem();
    t = T0;

    // Every word alone, found by one packet and by a burst
    for (int w = 0; w < RROW_WORDS; w++) begin
      one_case(CTX_BASE + w, 16'(1) << w, 1, $sformatf("receiver word %0d", w));
      one_case(CTX_BASE + 10 + w, 16'(1) << w, 12, $sformatf("receiver word %0d, burst", w));
    end

    // The open bit survives in either copy; both lost close the context
    one_case(CTX_BASE + 20, 16'b0_0101, 1, "state and its copy lost");
    one_case(CTX_BASE + 21, 16'b1_1111, 6, "every word lost");
    one_case(CTX_BASE + 22, 16'b1_1011, 3, "every word but the copy lost");

    // Found by the scrubber, then traffic on the fresh estimator
    ctx = CTX_BASE + 30;
    build_state(ctx);
    wait_quiet(RAM_RECV, ctx, 200);
    inject(RAM_RECV, ctx, 16'b0_0010, '0, 0);
    scrub_finds(RAM_RECV, ctx, 16'b0_0010);
    settle_rows();
    rx_ece_of(ctx, ece);
    if (ece != 0)
      tb_error($sformatf("rx_ece %0d right after the scrubbed restart, expected 0", ece));
    packets(ctx, 30, 64'd20_000);
    settle_rows();
    check_log("found by the scrubber");
    check_ecc("found by the scrubber");

    // A closed receiver row stays closed
    ctx = CTX_BASE + 31;
    wait_quiet(RAM_RECV, ctx);
    inject(RAM_RECV, ctx, 16'b0_0001, '0);
    packets(ctx, 3, 64'd1_000);
    settle_rows();
    check_log("closed row");
    check_ecc("closed row");
    report_flips();
  endtask

endclass
