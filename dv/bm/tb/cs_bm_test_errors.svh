// One test per row of the interface's error table

// Lossy drop: counted in DROPPED, not logged
class cs_bm_test_err_lossy extends cs_bm_test;

  virtual function string name();
    return "err_lossy";
  endfunction

  virtual task body();
    cs_bm_set s = new(cfg);
    s.t_h = 100;
    s.t_h_n = 50;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) if (s.in_range(k)) begin
      s.xoff[k] = 50;
      s.xon[k] = 25;
    end
    configure(s, all_inputs());
    pause_all(1);
    env.wait_cycles(4);
    for (int n = 0; n < 16; n++) env.send(n % 2, 0, 1, 1024);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    if (env.model.lossy_drops == 0) bm_error("err_lossy: nothing was dropped");
    env.check_counters();
    env.check_log();
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Headroom overflow: a link partner that ignores PFC overruns the headroom
class cs_bm_test_err_headroom extends cs_bm_test;

  virtual function string name();
    return "err_headroom";
  endfunction

  virtual task body();
    cs_bm_set s = pfc_set(8'b0000_0010, cells_for(cfg.max_len), 0, 8'h04);
    s.t_h_n = 40;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) if (s.in_range(k)) begin
      s.xoff[k] = 40;
      s.xon[k] = 20;
    end
    configure(s, all_inputs());
    env.write_ok(REG_IRQ_ENABLE, 32'h7);
    env.source[2].ignore_pfc = 1;
    pause_all(1);
    env.wait_cycles(4);
    for (int n = 0; n < 10; n++) env.send(2, 1, 4, 2048);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    $display("err_headroom: %0d PFC requests taken, %0d packets started against XOFF, %0d headroom overflows",
             env.pfc_taken_count[2], env.source[2].started_against_pfc, env.model.headroom_ovf[2]);
    if (env.source[2].started_against_pfc == 0)
      bm_error("err_headroom: the partner started no packet while told XOFF");
    if (env.model.headroom_ovf[2] == 0) bm_error("err_headroom: no headroom overflow");
    if (env.vif.irq !== 1'b1) bm_error("err_headroom: irq_o low after a logged error");
    env.check_counters();
    env.check_log();
    env.write_ok(REG_IRQ_STATUS, 32'h1);
    env.check_register(REG_IRQ_STATUS);

    // The partner obeys again, so the XON at the end reaches it
    env.source[2].ignore_pfc = 0;
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Credit violation: a sender starts a packet without the credits for it
class cs_bm_test_err_credit extends cs_bm_test;

  virtual function string name();
    return "err_credit";
  endfunction

  virtual task body();
    cs_bm_send item;
    int unsigned max_cells = cells_for(cfg.max_len);
    cs_bm_set s = pfc_set('0, 0);
    make_credit(s, 3, max_cells);
    fit_thresholds(s, cfg.num_input - 1);
    configure(s, all_inputs());
    env.source[3].credit_slack = 2 * max_cells;
    pause_all(1);
    env.wait_cycles(4);
    env.send(3, 1, 2, cfg.max_len - 1000);
    item = env.packet(3, 1, 2, 2000);
    item.ignore_credits = 1;
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(20);
    if (env.model.credit_viol[3] != 1) bm_error("err_credit: no credit violation");
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// Every kind of malformed sequence on one input, each logged with its kind
class cs_bm_test_err_malformed extends cs_bm_test;

  virtual function string name();
    return "err_malformed";
  endfunction

  virtual task body();
    cs_bm_send item;
    int unsigned bad_lengths[$] = '{0, MIN_LEN - 1, cfg.max_len + 1};
    cs_bm_set s = new(cfg);
    s.t_h = 20;
    s.t_h_n = 20;
    configure(s, all_inputs());
    // A cell without sop
    item = env.packet(1, 2, 3, 500);
    item.cells = 1;
    item.sop_first = 0;
    // Lengths out of range, each on one cell, and a length out of range on
    // three cells; the input then discards up to the next sop, so the cell
    // without sop behind them is not counted again
    foreach (bad_lengths[n]) begin
      item = env.packet(1, 2, 3, bad_lengths[n]);
      item.cells = 1;
    end
    item = env.packet(1, 2, 3, 20);
    item.cells = 3;
    item = env.packet(1, 2, 3, 500);
    item.cells = 1;
    item.sop_first = 0;
    env.send(1, 2, 3, cfg.max_len);
    // Cut and long
    item = env.packet(1, 2, 3, 1000);
    item.cells = 3;
    item = env.packet(1, 2, 3, 300);
    item.cells = 4;
    // A sop inside a stored packet and inside a dropped one
    item = env.packet(1, 2, 3, 1000);
    item.cells = 2;
    item.eop_last = 0;
    env.send(1, 2, 3, 200);
    env.send(1, 2, 3, 200);
    settle();
    pause_all(1);
    env.wait_cycles(4);
    env.send(1, 0, 3, 1000);
    env.send(1, 0, 3, 1000);
    item = env.packet(1, 0, 3, 4000);
    item.cells = 2;
    item.eop_last = 0;
    env.send(1, 0, 3, 200);
    env.watchdog_limit = 0;
    while (!env.sources_idle()) env.wait_cycles(8);
    env.wait_cycles(40);
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    env.final_check();
  endtask

endclass

// A packet cut at its sop cell is decided for all of its cells and then
// counts only its stored cell, in the pool the decision took it from, in one
// update, so no read, peak or XOFF condition may see the other cells
class cs_bm_test_err_cut_xoff extends cs_bm_test;

  localparam int unsigned LOSSY = 0;
  localparam int unsigned LOSSLESS = 1;
  localparam int unsigned PORT = 0;
  localparam int unsigned POLLS = 24;

  virtual function string name();
    return "err_cut_xoff";
  endfunction

  virtual task body();
    int unsigned sizes[$] = '{2, 3, cells_for(cfg.max_len)};
    env.port[PORT].keep_drained = 1;
    for (int m = 0; m <= 2; m++) foreach (sizes[s]) lossy_case(m, sizes[s]);
    for (int m = 0; m <= 2; m++) foreach (sizes[s]) lossless_case(m, sizes[s]);
    held_headroom_case();
    held_shared_case();
    reserved_case();
    address_check();
    env.final_check();
  endtask

  // Every level above the partition limit, so only T_H_N can raise XOFF
  function void levels_above(cs_bm_set s);
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (s.in_range(k)) begin
        s.xoff[k] = s.t_h_n + 1;
        s.xon[k] = s.t_h_n;
      end
  endfunction

  // Read addr back to back and return the highest value seen
  task poll(logic [12:0] addr, output int unsigned highest);
    logic [31:0] data;
    logic [1:0] resp;
    highest = 0;
    repeat (POLLS) begin
      env.read(addr, data, resp, 1);
      if (resp != RESP_OKAY)
        bm_error($sformatf("err_cut_xoff: read of 0x%04h answered %0d", addr, resp));
      if (data > highest) highest = data;
    end
  endtask

  task wait_stored();
    while (!env.sources_idle()) env.wait_cycles(1);
    env.wait_cycles(12);
  endtask

  // The cut packet leaves as one cell with sop, eop and bad, behind the
  // others of its port
  function void check_drained(int unsigned prio, int unsigned length, int unsigned cells,
                              string label);
    int unsigned found = 0;
    if (env.port[PORT].drained.size() != cells)
      bm_error($sformatf("err_cut_xoff %s: port %0d sent %0d cells, expected %0d", label, PORT,
                         env.port[PORT].drained.size(), cells));
    foreach (env.port[PORT].drained[c]) begin
      cs_bm_deq_t d = env.port[PORT].drained[c];
      if (d.prio != prio || !d.sop || d.length != length) continue;
      found++;
      if (!d.eop || !d.bad)
        bm_error($sformatf("err_cut_xoff %s: the cut packet left as %s", label, deq_text(d)));
    end
    if (found != 1)
      bm_error($sformatf("err_cut_xoff %s: %0d cells of the cut packet left, expected 1", label,
                         found));
    env.port[PORT].drained.delete();
  endfunction

  // m one-cell lossy packets held in the shared pool, then a lossy n-cell
  // packet cut at its sop with T_H_N at m + n, which priority 1 watches
  task lossy_case(int unsigned m, int unsigned n);
    cs_bm_send item;
    logic [31:0] xoff_before;
    longint unsigned pfc_before;
    int unsigned highest;
    string label = $sformatf("lossy m %0d n %0d", m, n);
    logic [12:0] xoff_count = REG_XOFF_COUNT + 13'(4 * LOSSLESS);
    cs_bm_set s = pfc_set(8'b0000_0010, cells_for(cfg.max_len) + 2, 0, 8'h01);
    s.t_h_n = m + n;
    levels_above(s);
    configure(s, all_inputs());
    env.pfc_rx(PORT, 8'b0000_0001, 16'hFFFF);
    env.wait_cycles(4);
    env.watchdog_limit = 0;

    // Held cells
    for (int c = 0; c < m; c++) env.send(0, LOSSY, PORT, MIN_LEN);
    wait_stored();
    env.read_check(REG_INPUT_SHARED, m, '1, $sformatf("INPUT_SHARED(0) before, %s", label));
    env.read_ok(xoff_count, xoff_before);
    env.check_register(xoff_count);
    pfc_before = env.pfc_taken_count[0];

    // Cut at its sop
    item = env.packet(0, LOSSY, PORT, n * CELL_BYTES);
    item.cells = 1;
    poll(REG_INPUT_SHARED, highest);
    wait_stored();
    if (highest > m + 1)
      bm_error($sformatf("err_cut_xoff %s: INPUT_SHARED(0) read %0d, at most %0d allowed", label,
                         highest, m + 1));
    env.read_check(REG_INPUT_SHARED, m + 1, '1, $sformatf("INPUT_SHARED(0) after, %s", label));
    env.read_check(xoff_count, xoff_before, '1, $sformatf("XOFF_COUNT(0,1), %s", label));
    if (env.pfc_taken_count[0] != pfc_before)
      bm_error($sformatf("err_cut_xoff %s: %0d PFC requests of input 0", label,
                         env.pfc_taken_count[0] - pfc_before));
    env.check_register(REG_OCCUPANCY + 13'(4 * LOSSY));
    env.check_register(REG_SHARED_USE + 13'(4 * LOSSY));
    env.check_register(REG_POOL_USE);
    env.check_register(REG_MALFORMED);
    env.check_log();
    $display("err_cut_xoff %s: INPUT_SHARED(0) at most %0d over %0d reads", label, highest, POLLS);

    // Release
    env.pfc_rx(PORT, 8'b0000_0001, 0);
    env.watchdog_limit = 20_000;
    settle();
    check_drained(LOSSY, n * CELL_BYTES, m + 1, label);
    env.final_check();
  endtask

  // The same cut on the lossless priority, which the shared pool cannot take
  // once one lossy cell fills T_H_N, so it goes to headroom behind m one-cell
  // packets there. HEADROOM(0,1) is m + n, and the peak sees only m + 1.
  task lossless_case(int unsigned m, int unsigned n);
    cs_bm_send item;
    logic [31:0] xoff_before;
    int unsigned highest;
    string label = $sformatf("lossless m %0d n %0d", m, n);
    logic [12:0] k4 = 13'(4 * LOSSLESS);
    cs_bm_set s = pfc_set(8'b0000_0010, m + n, 0, 8'h01);
    s.t_h_n = 1;
    levels_above(s);
    configure(s, all_inputs());
    // A soft reset clears HEADROOM_PEAK, so each case reads its own peak
    env.soft_reset();
    env.pfc_rx(PORT, 8'b0000_0011, 16'hFFFF);
    env.wait_cycles(4);
    env.watchdog_limit = 0;

    // The partner keeps sending into headroom through the XOFF of T_H_N
    env.source[0].ignore_pfc = 1;
    env.send(0, LOSSY, PORT, MIN_LEN);
    wait_stored();
    for (int c = 0; c < m; c++) env.send(0, LOSSLESS, PORT, MIN_LEN);
    wait_stored();
    env.read_check(REG_HEADROOM_USE + k4, m, '1, $sformatf("HEADROOM_USE(0,1) before, %s", label));
    env.read_ok(REG_XOFF_COUNT + k4, xoff_before);
    env.check_register(REG_XOFF_COUNT + k4);

    // Cut at its sop
    item = env.packet(0, LOSSLESS, PORT, n * CELL_BYTES);
    item.cells = 1;
    poll(REG_HEADROOM_USE + k4, highest);
    wait_stored();
    if (highest > m + 1)
      bm_error($sformatf("err_cut_xoff %s: HEADROOM_USE(0,1) read %0d, at most %0d allowed", label,
                         highest, m + 1));
    env.read_check(REG_HEADROOM_USE + k4, m + 1, '1, $sformatf("HEADROOM_USE(0,1) after, %s",
                                                               label));
    env.read_check(REG_HEADROOM_PEAK + k4, m + 1, '1, $sformatf("HEADROOM_PEAK(0,1), %s", label));
    env.read_check(REG_OCCUPANCY + k4, m + 1, '1, $sformatf("OCCUPANCY(0,1), %s", label));
    env.read_check(REG_INPUT_SHARED, 1, '1, $sformatf("INPUT_SHARED(0), %s", label));
    env.read_check(REG_XOFF_COUNT + k4, xoff_before, '1, $sformatf("XOFF_COUNT(0,1), %s", label));
    env.check_register(REG_HEADROOM_PEAK + k4);
    env.check_register(REG_DROPPED + k4);
    env.check_register(REG_HEADROOM_OVF);
    env.check_log();
    $display("err_cut_xoff %s: HEADROOM_USE(0,1) at most %0d over %0d reads", label, highest,
             POLLS);

    // Release; the partner obeys again, so the XON reaches it
    env.source[0].ignore_pfc = 0;
    env.pfc_rx(PORT, 8'b0000_0011, 0);
    env.watchdog_limit = 20_000;
    settle();
    check_drained(LOSSLESS, n * CELL_BYTES, m + 2, label);
    env.final_check();
  endtask

  // The cases below cut a 20-cell packet of priority 3 at the layout and full
  // sizes, and the largest packet of priority 1 at the small size
  function int unsigned lossless_prio();
    return cfg.num_prio >= 4 ? 3 : cfg.num_prio - 1;
  endfunction

  function int unsigned cut_cells();
    return cfg.num_prio >= 4 ? 20 : cells_for(cfg.max_len);
  endfunction

  // Priority prio of every input lossless, with headroom on input 0 only
  function cs_bm_set watched_set(int unsigned prio, int unsigned headroom);
    cs_bm_set s = pfc_set(NUM_PRIO_MAX'(1 << prio), headroom);
    for (int i = 1; i < cfg.num_input; i++) s.headroom[8*i+prio] = 0;
    return s;
  endfunction

  // Cells of prio to port from inputs 1 up, a few per packet and input in turn
  function void fill(int unsigned prio, int unsigned port, int unsigned cells);
    int unsigned chunk = cells_for(cfg.max_len) < 8 ? cells_for(cfg.max_len) : 8;
    int unsigned input_idx = 1;
    while (cells > 0) begin
      int unsigned size = cells < chunk ? cells : chunk;
      env.send(input_idx, prio, port, size * CELL_BYTES);
      cells -= size;
      input_idx = input_idx + 1 < cfg.num_input ? input_idx + 1 : 1;
    end
  endfunction

  task start_case(cs_bm_set s, int unsigned prio);
    levels_above(s);
    configure(s, all_inputs());
    env.soft_reset();
    env.pfc_rx(PORT, NUM_PRIO_MAX'((1 << cfg.num_prio) - 1), 16'hFFFF);
    env.pfc_rx(1, NUM_PRIO_MAX'(1 | (1 << prio)), 16'hFFFF);
    env.wait_cycles(4);
    env.watchdog_limit = 0;
    env.source[0].ignore_pfc = 1;
  endtask

  task note_flow_control(int unsigned prio, output longint unsigned taken[NUM_INPUT_MAX],
                         output logic [31:0] xoff_count[NUM_INPUT_MAX]);
    for (int i = 0; i < cfg.num_input; i++) begin
      taken[i] = env.pfc_taken_count[i];
      env.read_ok(REG_XOFF_COUNT + 13'(4 * (8 * i + prio)), xoff_count[i]);
    end
  endtask

  // Only input 0 may send PFC, and only when its priority went to XOFF
  task check_flow_control(int unsigned prio, longint unsigned taken[NUM_INPUT_MAX],
                          logic [31:0] xoff_count[NUM_INPUT_MAX], bit new_xoff, string label);
    for (int i = 0; i < cfg.num_input; i++) begin
      int unsigned more = i == 0 && new_xoff;
      if (env.pfc_taken_count[i] != taken[i] + more)
        bm_error($sformatf("err_cut_xoff %s: %0d PFC requests of input %0d, expected %0d", label,
                           env.pfc_taken_count[i] - taken[i], i, more));
      env.read_check(REG_XOFF_COUNT + 13'(4 * (8 * i + prio)), xoff_count[i] + more, '1,
                     $sformatf("XOFF_COUNT(%0d,%0d), %s", i, prio, label));
    end
  endtask

  task check_counts(int unsigned prio, int unsigned pool, int unsigned shared,
                    int unsigned headroom, int unsigned input_shared, int unsigned occupancy,
                    int unsigned peak, string label);
    logic [12:0] k4 = 13'(4 * prio);
    env.read_check(REG_POOL_USE, pool, '1, $sformatf("POOL_USE, %s", label));
    env.read_check(REG_SHARED_USE + k4, shared, '1, $sformatf("SHARED_USE(0,%0d), %s", prio,
                                                              label));
    env.read_check(REG_HEADROOM_USE + k4, headroom, '1, $sformatf("HEADROOM_USE(0,%0d), %s", prio,
                                                                  label));
    env.read_check(REG_INPUT_SHARED, input_shared, '1, $sformatf("INPUT_SHARED(0), %s", label));
    env.read_check(REG_OCCUPANCY + k4, occupancy, '1, $sformatf("OCCUPANCY(0,%0d), %s", prio,
                                                                label));
    env.read_check(REG_HEADROOM_PEAK + k4, peak, '1, $sformatf("HEADROOM_PEAK(0,%0d), %s", prio,
                                                               label));
    env.check_register(REG_POOL_USE);
    env.check_register(REG_SHARED_USE + k4);
    env.check_register(REG_HEADROOM_USE + k4);
    env.check_register(REG_OCCUPANCY + k4);
    env.check_register(REG_HEADROOM_PEAK + k4);
  endtask

  task end_case(int unsigned prio, int unsigned held, string label);
    env.source[0].ignore_pfc = 0;
    pause_all(0);
    env.watchdog_limit = 20_000;
    settle();
    check_drained(prio, cut_cells() * CELL_BYTES, held + 1, label);
    env.final_check();
  endtask

  // Headroom cells of (0,p) from a packet that the full pool refused, then
  // a packet cut at its sop that the pool takes once other cells have left.
  // Its stored cell joins the shared pool and the headroom cells stay, so
  // the pool stays one cell past T_H - n and no input goes to XOFF.
  task held_headroom_case();
    longint unsigned taken[NUM_INPUT_MAX];
    logic [31:0] xoff_count[NUM_INPUT_MAX];
    int unsigned highest;
    bit big = cfg.num_prio >= 4;
    int unsigned prio = lossless_prio();
    int unsigned n = cut_cells();
    int unsigned held = big ? 19 : 3;
    int unsigned extra = big ? 10 : 2;
    string label = $sformatf("held headroom %0d, n %0d", held, n);
    cs_bm_set s = watched_set(prio, big ? 100 : 8);
    s.t_h = big ? 200 : 12;
    s.t_h_n = big ? 100 : 12;
    start_case(s, prio);

    // The pool past T_H - held, then held cells into headroom
    fill(0, 1, s.t_h - n);
    fill(prio, 1, extra);
    wait_stored();
    env.send(0, prio, PORT, held * CELL_BYTES);
    wait_stored();
    env.read_check(REG_HEADROOM_USE + 13'(4 * prio), held, '1,
                   $sformatf("HEADROOM_USE(0,%0d) before, %s", prio, label));

    // The extra cells leave, so the pool takes exactly n more
    env.pfc_rx(1, NUM_PRIO_MAX'(1 << prio), 0);
    while (env.model.queue[8+prio].size() > 0) env.wait_cycles(1);
    env.wait_cycles(8);
    env.read_check(REG_POOL_USE, s.t_h - n, '1, $sformatf("POOL_USE before, %s", label));
    note_flow_control(prio, taken, xoff_count);

    // Cut at its sop
    send_cut(prio, n);
    poll(REG_POOL_USE, highest);
    wait_stored();
    if (highest > s.t_h - n + 1)
      bm_error($sformatf("err_cut_xoff %s: POOL_USE read %0d, at most %0d allowed", label, highest,
                         s.t_h - n + 1));
    check_counts(prio, s.t_h - n + 1, 1, held, 1, held + 1, held, label);
    check_flow_control(prio, taken, xoff_count, 0, label);
    $display("err_cut_xoff %s: POOL_USE at most %0d over %0d reads", label, highest, POLLS);
    end_case(prio, held, label);
  endtask

  // Shared cells of (0,p), then a packet cut at its sop that T_H_N sends to
  // headroom. Its stored cell is the only headroom cell and the shared cells
  // stay.
  task held_shared_case();
    longint unsigned taken[NUM_INPUT_MAX];
    logic [31:0] xoff_count[NUM_INPUT_MAX];
    int unsigned highest;
    bit big = cfg.num_prio >= 4;
    int unsigned prio = lossless_prio();
    int unsigned n = cut_cells();
    int unsigned held = big ? 19 : 3;
    string label = $sformatf("held shared %0d, n %0d", held, n);
    cs_bm_set s = watched_set(prio, big ? 100 : 8);
    s.t_h_n = held + n - 1;
    start_case(s, prio);

    env.send(0, prio, PORT, held * CELL_BYTES);
    wait_stored();
    env.read_check(REG_SHARED_USE + 13'(4 * prio), held, '1,
                   $sformatf("SHARED_USE(0,%0d) before, %s", prio, label));
    note_flow_control(prio, taken, xoff_count);

    // Cut at its sop, and XOFF from the headroom cell
    send_cut(prio, n);
    poll(REG_HEADROOM_USE + 13'(4 * prio), highest);
    wait_stored();
    if (highest > 1)
      bm_error($sformatf("err_cut_xoff %s: HEADROOM_USE(0,%0d) read %0d, at most 1 allowed", label,
                         prio, highest));
    check_counts(prio, held, held, 1, held, held + 1, 1, label);
    check_flow_control(prio, taken, xoff_count, 1, label);
    $display("err_cut_xoff %s: HEADROOM_USE(0,%0d) at most %0d over %0d reads", label, prio,
             highest, POLLS);
    end_case(prio, held, label);
  endtask

  // Part of MIN(0,p) in use, then a packet cut at its sop whose remainder
  // would just reach T_H_N. The decision takes reserved cells, so the stored
  // cell is a reserved one and neither pool moves.
  task reserved_case();
    longint unsigned taken[NUM_INPUT_MAX];
    logic [31:0] xoff_count[NUM_INPUT_MAX];
    int unsigned highest;
    bit big = cfg.num_prio >= 4;
    int unsigned prio = lossless_prio();
    int unsigned n = cut_cells();
    int unsigned reserved = big ? 10 : 3;
    int unsigned held = big ? 4 : 1;
    string label = $sformatf("reserved %0d of %0d, n %0d", held, reserved, n);
    cs_bm_set s = watched_set(prio, big ? 100 : 8);
    s.reserved[prio] = reserved;
    s.t_h = s.shared_size();
    s.t_h_n = n - (reserved - held);
    start_case(s, prio);

    env.send(0, prio, PORT, held * CELL_BYTES);
    wait_stored();
    env.read_check(REG_OCCUPANCY + 13'(4 * prio), held, '1,
                   $sformatf("OCCUPANCY(0,%0d) before, %s", prio, label));
    note_flow_control(prio, taken, xoff_count);

    send_cut(prio, n);
    poll(REG_OCCUPANCY + 13'(4 * prio), highest);
    wait_stored();
    if (highest > held + 1)
      bm_error($sformatf("err_cut_xoff %s: OCCUPANCY(0,%0d) read %0d, at most %0d allowed", label,
                         prio, highest, held + 1));
    check_counts(prio, 0, 0, 0, 0, held + 1, 0, label);
    check_flow_control(prio, taken, xoff_count, 0, label);
    $display("err_cut_xoff %s: OCCUPANCY(0,%0d) at most %0d over %0d reads", label, prio, highest,
             POLLS);
    end_case(prio, held, label);
  endtask

  function void send_cut(int unsigned prio, int unsigned n);
    cs_bm_send item = env.packet(0, prio, PORT, n * CELL_BYTES);
    item.cells = 1;
  endfunction

endclass

// Index out of range needs the small size, where priorities and ports stop at 2
class cs_bm_test_err_index extends cs_bm_test;

  virtual function string name();
    return "err_index";
  endfunction

  virtual function string size();
    return "small";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    env.send(0, 2, 0, 128);
    env.send(0, 0, 3, 128);
    env.send(1, 7, 7, 64);
    env.send(0, 1, 1, 128);
    env.send(1, 1, 0, 256);
    settle();
    env.final_check();
  endtask

endclass

// The log holds log_depth entries; further errors count in LOG_DROPPED
class cs_bm_test_err_log_full extends cs_bm_test;

  virtual function string name();
    return "err_log_full";
  endfunction

  virtual function string size();
    return "small";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    env.write_ok(REG_IRQ_ENABLE, 32'h2);
    for (int n = 0; n < cfg.log_depth + 3; n++) env.send(n % 2, 0, 1, 0);
    // Out of range on one cell each
    settle();
    if (env.vif.irq !== 1'b1) bm_error("err_log_full: irq_o low with the log overflowed");
    env.final_check();
    env.check_register(REG_LOG_DROPPED);
    for (int n = 0; n < 2; n++) begin
      cs_bm_send item = env.packet(0, 0, 1, cfg.max_len + 1);
      item.cells = 1;
    end
    settle();
    env.final_check();
  endtask

endclass

// Cells at a disabled input: discarded and counted, not logged
class cs_bm_test_err_disabled extends cs_bm_test;

  virtual function string name();
    return "err_disabled";
  endfunction

  virtual task body();
    cs_bm_send item;
    env.set_enable(all_inputs() & ~8'h24);
    env.wait_cycles(8);
    env.send(2, 0, 1, 700);
    env.send(5, 3, 1, 64);
    item = env.packet(5, 3, 1, 300);
    item.sop_first = 0;
    env.send(1, 0, 1, 700);
    settle();
    env.final_check();
    env.set_enable(all_inputs());
    env.wait_cycles(8);
    env.send(2, 0, 1, 700);
    settle();
    env.final_check();
  endtask

endclass

// pfc_rx pause times of priorities without their enable bit change nothing
class cs_bm_test_err_pfc_disabled extends cs_bm_test;

  virtual function string name();
    return "err_pfc_disabled";
  endfunction

  virtual task body();
    env.set_enable(all_inputs());
    env.pfc_rx(4, 8'b1111_1011, 16'hFFFF);
    env.pfc_rx(4, 8'b0000_0100, 0);
    env.wait_cycles(4);
    // Every priority but 2 is paused now, and 2 must go on at once
    env.measure_sop = 1;
    env.sop_latency_limit = 9;
    for (int n = 0; n < 6; n++) begin
      env.send(n % cfg.num_input, 2, 4, random_length(64, 1500));
      settle();
    end
    env.measure_sop = 0;
    pause_all(0);
    settle();
    env.final_check();
  endtask

endclass
