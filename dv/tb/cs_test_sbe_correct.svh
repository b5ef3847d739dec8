// Single-bit errors in every RAM: corrected, written back, counted per read and never logged
class cs_test_sbe_correct extends cs_test_mem;

  localparam int unsigned CTX_A = 10;
  localparam int unsigned CTX_B = 11;
  localparam int unsigned FLOW_A = 100;
  localparam int unsigned FLOW_B = 101;
  localparam int unsigned FLOW_C = 102;

  logic [T_W-1:0] t;

  virtual function string name();
    return "sbe_correct";
  endfunction

  // One event that reads the row, presented right after the flip
  task touch(cs_ram_e ram, int unsigned row);
    t += 64'd250_000;
    case (ram)
      RAM_SEND: env.send(row, (row == CTX_A) ? FLOW_A : FLOW_C, 1000, t);
      RAM_FLOW: env.send((row == FLOW_C) ? CTX_B : CTX_A, row, 1000, t);
      default:  env.rx(row, $urandom_range(40), 137, 1000, t);
    endcase
  endtask

  task single(cs_ram_e ram, int unsigned row, int unsigned word, int unsigned bit_index,
              string what);
    int unsigned bits[$];
    wait_quiet(ram, row);
    bits.push_back(CODE_W * word + bit_index);
    flip_bits(ram, row, bits, 0, 1);
    tell_model(ram, row, '0, 16'(1) << word);
    touch(ram, row);
    settle(40);

    // The corrected row went back, so a second read counts nothing
    touch(ram, row);
    settle(40);
    check_ecc(what);
  endtask

  task scrubbed(cs_ram_e ram, int unsigned words);
    int unsigned row = (scrub_pointer(ram) + 400) % ram_rows(ram);
    longint unsigned start = mon_cycle;
    if (row < 200) row += 200;
    wait_quiet(ram, row);
    inject(ram, row, '0, 16'(1) << $urandom_range(words - 1), 0);
    while (flip_reads[$] == 0) begin
      env.wait_cycles(1);
      if (mon_cycle - start > 3 * ram_rows(ram)) begin
        tb_error($sformatf("the scrubber never read %s row %0d", ram.name(), row));
        break;
      end
    end
    settle_rows();
  endtask

  task expect_no_log(string what);
    cs_cmd_status_e st;
    cs_err_t err;
    logic [15:0] repeats;
    bit valid;
    env.read_check(REG_LOG_LEVEL, '0, '1, {what, ": LOG_LEVEL"});
    env.read_check(REG_STATUS, '0, 32'h0000_0038, {what, ": STATUS log and DBE bits"});
    env.read_check(REG_IRQ_STATUS, '0, '1, {what, ": IRQ_STATUS"});
    env.err_pop(st, err, repeats, valid);
    if (st != CST_EMPTY || valid)
      tb_error($sformatf("%s: ERR_POP found %s from source %0d index %0d", what, err.cause.name(),
                         err.source, err.index));
  endtask

  virtual task body();
    start_mem();
    t = T0;
    open_ok(CTX_A, MODE_MBECN, 1, 38'd2_000_000);
    open_ok(CTX_B, MODE_FIXED, 2, 38'd500_000);
    join_ok(CTX_A, FLOW_A);
    join_ok(CTX_A, FLOW_B);
    join_ok(CTX_B, FLOW_C);

    // State worth protecting in every word
    for (int i = 0; i < 40; i++) begin
      t += 64'd300_000;
      env.fb(CTX_A, $urandom_range(400), $urandom_range(1) ? 0 : 150, t);
      env.send(CTX_A, (i % 2 == 0) ? FLOW_A : FLOW_B, $urandom_range(1500, 64), t + 64'd10);
      env.send(CTX_B, FLOW_C, 1500, t + 64'd20);
      env.rx(CTX_A, $urandom_range(60), $urandom_range(200, 100), 1200, t);
      env.rx(CTX_B, 0, 0, 800, t + 64'd5);
    end
    settle(40);
    check_ecc("before any flip");

    // One flip in every word of every row kind, data and check bits alike
    for (int w = 0; w < SROW_WORDS; w++)
      single(RAM_SEND, (w % 2 == 0) ? CTX_A : CTX_B, w, $urandom_range(CODE_W - 1),
             $sformatf("sender word %0d", w));
    for (int w = 0; w < FROW_WORDS; w++) begin
      single(RAM_FLOW, FLOW_A, w, $urandom_range(WORD_W - 1), $sformatf("flow word %0d data", w));
      single(RAM_FLOW, FLOW_C, w, WORD_W + $urandom_range(CODE_W - WORD_W - 1),
             $sformatf("flow word %0d check", w));
    end
    for (int w = 0; w < RROW_WORDS; w++)
      single(RAM_RECV, (w % 2 == 0) ? CTX_A : CTX_B, w, $urandom_range(CODE_W - 1),
             $sformatf("receiver word %0d", w));
    expect_no_log("single flips");

    // Two corrected words in one row count once per read
    wait_quiet(RAM_SEND, CTX_A);
    inject(RAM_SEND, CTX_A, '0, 16'b0000_0001_0100_1000);
    touch(RAM_SEND, CTX_A);
    wait_quiet(RAM_RECV, CTX_A);
    inject(RAM_RECV, CTX_A, '0, 16'b1_0011);
    touch(RAM_RECV, CTX_A);
    settle(40);
    check_ecc("two words in one row");

    // A burst of the row's events: every read until the corrected row lands counts
    wait_quiet(RAM_SEND, CTX_A);
    inject(RAM_SEND, CTX_A, '0, 16'(1) << $urandom_range(SROW_WORDS - 1));
    for (int i = 0; i < 8; i++) begin
      t += 64'd50;
      if (i % 3 == 1) env.fb(CTX_A, 200, 0, t);
      else env.send(CTX_A, (i % 2 == 0) ? FLOW_A : FLOW_B, 700, t);
    end
    wait_quiet(RAM_RECV, CTX_B);
    inject(RAM_RECV, CTX_B, '0, 16'(1) << $urandom_range(RROW_WORDS - 1));
    for (int i = 0; i < 8; i++) begin
      t += 64'd50;
      env.rx(CTX_B, 5, 0, 300, t);
    end
    settle(40);
    check_ecc("burst behind the flip");

    // Rows that only the scrubber reads, a little ahead of its pointers. The
    // model never reads them, so it is not told.
    scrubbed(RAM_SEND, SROW_WORDS);
    scrubbed(RAM_RECV, RROW_WORDS);
    scrubbed(RAM_FLOW, FROW_WORDS);
    check_ecc("found by the scrubber");

    // Traffic goes on as the model has it
    for (int i = 0; i < 20; i++) begin
      t += 64'd1_000_000;
      env.fb(CTX_A, 100, 0, t);
      env.send(CTX_A, FLOW_A, 1500, t + 64'd1);
      env.send(CTX_B, FLOW_C, 1500, t + 64'd2);
      env.rx(CTX_A, 3, 0, 1500, t);
    end
    settle(40);
    expect_no_log("end");
    report_flips();
  endtask

endclass
