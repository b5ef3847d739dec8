// Open packets that end as stalled, and the cells around the limit

// Input 0's partner obeys PFC and sends the sop of a three-cell packet of
// lossless priority 0, and nothing more of it. Every XOFF level sits at the
// pool size, so only the packet's own cells hold the XOFF: its headroom with
// T_H_N at 2, or its shared use at T_H_N = 3 with no headroom.
class cs_bm_test_stall_headroom extends cs_bm_test;

  typedef struct {
    longint unsigned cycle;
    bit xoff;
  } request_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned input_idx;
    logic [ADDR_W-1:0] addr;
    bit drop;
  } answer_t;

  localparam int unsigned OPEN_CELLS = 3;
  localparam int unsigned REFRESH_NS = 3000;
  // A packet appended to an idle port reaches deq within this many cycles
  localparam int unsigned DEQ_MARGIN = 16;

  bit in_shared_pool = 0;
  // Input whose PFC requests are noted
  int unsigned watched = 0;
  int unsigned stall;
  longint unsigned sop_rsp;
  logic [ADDR_W-1:0] sop_addr;
  longint unsigned bad_deq;
  request_t requests[$];
  answer_t answers[$];
  cs_bm_deq_t delivered[$];
  longint unsigned delivered_at[$];
  longint unsigned noted;

  virtual function string name();
    return "stall_headroom";
  endfunction

  function cs_bm_set stall_set(int unsigned t_h_n);
    cs_bm_set s = new(cfg);
    s.lossless[0] = 8'h01;
    s.headroom[0] = in_shared_pool ? 0 : OPEN_CELLS + 1;
    s.t_h = s.shared_size();
    s.t_h_n = t_h_n;
    s.hyst_input = 0;
    s.pause_quanta = 1000;
    s.refresh_ns = REFRESH_NS;
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (s.in_range(k)) begin
        s.xoff[k] = s.t_h;
        s.xon[k] = s.t_h;
      end
    return s;
  endfunction

  // What the watched input and the ports saw in this cycle, once, from
  // whichever of the monitor and the test gets there first
  function void note();
    if (env.cycle == noted) return;
    noted = env.cycle;
    if (env.vif.deq_valid) begin
      delivered.push_back(env.vif.deq);
      delivered_at.push_back(env.cycle);
      if (env.vif.deq.bad && bad_deq == 0) bad_deq = env.cycle;
    end
    if (env.vif.pfc_tx_valid[watched] && env.vif.pfc_tx_ready[watched])
      requests.push_back('{env.cycle, pause_vector(env.vif.pfc_tx[watched]) != 0});
    if (env.vif.enq_rsp_valid)
      answers.push_back('{env.cycle, env.vif.enq_rsp.input_idx, env.vif.enq_rsp.addr,
                          env.vif.enq_rsp.drop});
  endfunction

  static function logic [NUM_PRIO_MAX-1:0] pause_vector(cs_bm_pfc_t frame);
    logic [NUM_PRIO_MAX-1:0] vector;
    for (int p = 0; p < NUM_PRIO_MAX; p++) vector[p] = frame.pause_time[p] != 0;
    return vector;
  endfunction

  // Register accesses wait on their own, so a monitor keeps the notes
  task monitor();
    forever begin
      @(env.sampled);
      note();
    end
  endtask

  task start_notes();
    noted = 0;
    fork
      monitor();
    join_none
  endtask

  task step();
    @(env.sampled);
    note();
  endtask

  task steps(longint unsigned count);
    repeat (count) step();
  endtask

  // First taken request of the given state from cycle on, or 0
  function longint unsigned request_from(longint unsigned cycle, bit xoff);
    foreach (requests[r]) if (requests[r].cycle >= cycle && requests[r].xoff == xoff) return requests[r].cycle;
    return 0;
  endfunction

  // Index of the first answer to input i from index from on, or -1
  function int answer_of(int unsigned i, int unsigned from);
    for (int a = from; a < answers.size(); a++) if (answers[a].input_idx == i) return a;
    return -1;
  endfunction

  // Wait for the next answer to input i after the first answers.size() of them
  task next_answer(int unsigned i, int unsigned from, longint unsigned limit, output int found);
    found = answer_of(i, from);
    while (found < 0 && env.cycle < limit) begin
      step();
      found = answer_of(i, from);
    end
  endtask

  // The sop of input i without its other cells, stored
  task open_sop(int unsigned i, int unsigned prio, int unsigned port, output bit ok,
                input int unsigned length = OPEN_CELLS * CELL_BYTES);
    cs_bm_send item;
    int found;
    int unsigned from = answers.size();
    ok = 0;
    item = env.packet(i, prio, port, length);
    item.cells = 1;
    item.eop_last = 0;
    next_answer(i, from, env.cycle + 40, found);
    if (found < 0) begin
      bm_error($sformatf("%s: no enq_rsp for the open packet's sop on input %0d", name(), i));
      return;
    end
    if (answers[found].drop) begin
      bm_error($sformatf("%s: the open packet's sop on input %0d was dropped", name(), i));
      return;
    end
    sop_rsp = answers[found].cycle;
    sop_addr = answers[found].addr;
    ok = 1;
  endtask

  // The open packet of input 0 and the XOFF request it raises
  task open_packet(output bit ok);
    start_notes();
    open_sop(0, 0, 0, ok);
    if (!ok) return;
    ok = 0;
    while (request_from(sop_rsp, 1) == 0 && env.cycle < sop_rsp + 20) step();
    if (request_from(sop_rsp, 1) == 0) begin
      bm_error($sformatf("%s: no XOFF request for priority 0 after the open packet's sop", name()));
      return;
    end
    ok = 1;
  endtask

  // The cycle in which the count reaches STALL after an enq_rsp in cycle
  // last_rsp with no cell after it, and the bound of the append
  function longint unsigned stall_end(longint unsigned last_rsp);
    return last_rsp + stall - 3;
  endfunction

  function longint unsigned stall_bound(longint unsigned last_rsp);
    return last_rsp + stall + 8 + cfg.num_input;
  endfunction

  // The open packet ends as stalled between earliest and latest: its stored
  // cell comes out bad, and the XOFF ends
  task expect_cut(longint unsigned earliest, longint unsigned latest);
    longint unsigned xon;
    while (bad_deq == 0 && env.cycle <= latest + DEQ_MARGIN) step();
    if (bad_deq == 0) begin
      bm_error($sformatf("%s: the open packet was not cut by cycle %0d (sop enq_rsp in cycle %0d, STALL %0d); MALFORMED(0) reads as below",
                         name(), latest + DEQ_MARGIN, sop_rsp, stall));
      env.read_check(REG_MALFORMED, 1, '1, "MALFORMED(0)");
      return;
    end
    if (bad_deq < earliest)
      bm_error($sformatf("%s: the open packet left on deq in cycle %0d, before its stall could end it (cycle %0d)",
                         name(), bad_deq, earliest));
    while (request_from(earliest, 0) == 0 && env.cycle <= bad_deq + 40) step();
    xon = request_from(earliest, 0);
    if (xon == 0) bm_error($sformatf("%s: no XON request after the cut", name()));
    $display("%s: sop enq_rsp in cycle %0d, first XOFF request in %0d, bad packet on deq in %0d, XON in %0d; the count reaches STALL in %0d, bound %0d",
             name(), sop_rsp, request_from(sop_rsp, 1), bad_deq, xon, earliest, latest);
  endtask

  // The bad packet carries the stored sop, and the partner's next packet
  // follows it intact
  function void check_delivered(int unsigned next_length, int unsigned stored = 1);
    int unsigned bad_cells = 0;
    int unsigned good = 0;
    foreach (delivered[d]) begin
      cs_bm_deq_t taken = delivered[d];
      if (taken.bad) begin
        bad_cells++;
        if (bad_cells == 1 && (taken.addr != sop_addr || !taken.sop || taken.length != OPEN_CELLS * CELL_BYTES))
          bm_error($sformatf("%s: bad cell %s, expected the open sop at address %0d", name(),
                             deq_text(taken), sop_addr));
        if (taken.eop != (bad_cells == stored))
          bm_error($sformatf("%s: bad cell %0d of %0d with eop %0d", name(), bad_cells, stored, taken.eop));
      end else if (taken.sop && taken.eop && taken.length == next_length && bad_cells == stored) good++;
    end
    if (bad_cells != stored)
      bm_error($sformatf("%s: %0d bad cells on deq, expected %0d", name(), bad_cells, stored));
    if (good != 1)
      bm_error($sformatf("%s: the partner's next packet was delivered %0d times after the bad one",
                         name(), good));
  endfunction

  // Counters and the log after the cut, from the interface
  task check_cut_registers(int unsigned i = 0);
    logic [12:0] k4 = 13'(4 * 8 * i);
    env.read_check(REG_HEADROOM_USE + k4, 0, '1, $sformatf("HEADROOM_USE(%0d,0)", i));
    env.read_check(REG_INPUT_SHARED + 13'(4 * i), 0, '1, $sformatf("INPUT_SHARED(%0d)", i));
    env.read_check(REG_OCCUPANCY + k4, 0, '1, $sformatf("OCCUPANCY(%0d,0)", i));
    env.read_check(REG_MALFORMED + 13'(4 * i), 1, '1, $sformatf("MALFORMED(%0d)", i));
    env.read_check(REG_LOG_LEVEL, 1, '1, "LOG_LEVEL");
    env.read_check(REG_LOG_INFO, {1'b1, 3'd0, 4'(BERR_MALFORMED), 1'b0, 3'(MAL_STALL), 1'b0, 3'(i), 1'b0, 3'd0, 12'd0},
                   32'h8F77_7000, "LOG_INFO");
  endtask

  // Refreshes that fit between the first XOFF request and the bound
  function void check_refreshes(longint unsigned xoff, longint unsigned latest);
    longint unsigned allowed = (latest + DEQ_MARGIN - xoff) * env.step_ps / (1000 * REFRESH_NS);
    if (env.refreshes > allowed)
      bm_error($sformatf("%s: %0d refreshes of the XOFF, at most %0d fit before the bound", name(),
                         env.refreshes, allowed));
  endfunction

  task finish(longint unsigned limit);
    while ((!env.sources_idle() || env.presented[0].size() > 0) && env.cycle < limit) step();
    steps(40);
  endtask

  virtual task body();
    bit ok;
    longint unsigned xoff;
    stall = cfg.stall_cycles;
    configure(stall_set(in_shared_pool ? OPEN_CELLS : OPEN_CELLS - 1), all_inputs());
    open_packet(ok);
    if (!ok) return;
    xoff = request_from(sop_rsp, 1);

    // The next packet waits for the pause to take hold, then for the XON
    env.send(0, 0, 0, 64, env.cycle + env.source[0].react_delay + 2);
    expect_cut(stall_end(sop_rsp), stall_bound(sop_rsp));
    if (bad_deq == 0) return;
    check_refreshes(xoff, stall_bound(sop_rsp));
    finish(stall_bound(sop_rsp) + 200);
    check_delivered(64);
    check_cut_registers();
    settle();
    env.final_check();
  endtask

endclass

// The same with the open packet's cells in the shared pool at T_H_N
class cs_bm_test_stall_shared extends cs_bm_test_stall_headroom;

  function new();
    in_shared_pool = 1;
  endfunction

  virtual function string name();
    return "stall_shared";
  endfunction

endclass


// A cell of the open packet presented in the last cycle that keeps it,
// STALL - 4 cycles after the enq_rsp of the cell before, twice: both are
// stored and the packet ends good at its eop
class cs_bm_test_stall_cell extends cs_bm_test_stall_headroom;

  // Cycles from an enq_rsp to the presentation of the next cell
  int unsigned lead = 4;

  virtual function string name();
    return "stall_cell";
  endfunction

  // Cells of the open packet from index on, the first presented in cycle at
  function cs_bm_send rest_of_packet(int unsigned i, int unsigned index, longint unsigned at,
                                     int unsigned cells = 1);
    cs_bm_send item = env.packet(i, 0, 0, OPEN_CELLS * CELL_BYTES, at);
    item.cells = cells;
    item.sop_first = 0;
    item.eop_last = index + cells == OPEN_CELLS;
    item.ignore_pause = 1;
    return item;
  endfunction

  // Cell index presented in cycle rsp + STALL - lead; the answer must come
  // four cycles later, with the expected drop flag
  task continue_packet(int unsigned index, bit drop, inout longint unsigned rsp);
    longint unsigned at = rsp + stall - lead;
    int unsigned from = answers.size();
    int found;
    void'(rest_of_packet(0, index, at));
    next_answer(0, from, at + 40, found);
    rsp = 0;
    if (found < 0) begin
      bm_error($sformatf("%s: no enq_rsp for cell %0d of the open packet", name(), index));
      return;
    end
    rsp = answers[found].cycle;
    if (rsp != at + 4)
      bm_error($sformatf("%s: cell %0d answered in cycle %0d, 4 cycles after its presentation in %0d was due",
                         name(), index, rsp, at));
    if (answers[found].drop != drop)
      bm_error($sformatf("%s: cell %0d of the open packet, presented %0d cycles after the enq_rsp before, has drop %0d, expected %0d",
                         name(), index, stall - lead, answers[found].drop, drop));
  endtask

  virtual task body();
    bit ok;
    longint unsigned rsp;
    stall = cfg.stall_cycles;
    configure(stall_set(OPEN_CELLS - 1), all_inputs());
    start_notes();
    open_sop(0, 0, 0, ok);
    if (!ok) return;
    rsp = sop_rsp;
    for (int c = 1; c < OPEN_CELLS && rsp != 0; c++) continue_packet(c, 0, rsp);
    if (rsp == 0) return;
    $display("%s: the open packet's cells answered in cycles %0d to %0d, STALL %0d", name(), sop_rsp,
             rsp, stall);

    // Whole and good, and the XON lets the next packet through
    env.send(0, 0, 0, 64);
    finish(rsp + 400);
    if (bad_deq != 0) bm_error($sformatf("%s: a bad cell on deq in cycle %0d", name(), bad_deq));
    if (delivered.size() != OPEN_CELLS + 1)
      bm_error($sformatf("%s: %0d cells on deq, expected %0d", name(), delivered.size(), OPEN_CELLS + 1));
    if (request_from(rsp, 0) == 0) bm_error($sformatf("%s: no XON after the packet ended", name()));
    env.read_check(REG_MALFORMED, 0, '1, "MALFORMED(0)");
    env.read_check(REG_LOG_LEVEL, 0, '1, "LOG_LEVEL");
    settle();
    env.final_check();
  endtask

endclass

// The second cell presented one cycle later, STALL - 3 cycles after the
// sop's enq_rsp: it and the eop behind it are discarded without a count,
// and the sop leaves as a one-cell bad packet
class cs_bm_test_stall_cell_late extends cs_bm_test_stall_cell;

  function new();
    lead = 3;
  endfunction

  virtual function string name();
    return "stall_cell_late";
  endfunction

  virtual task body();
    bit ok;
    longint unsigned rsp;
    int found;
    int unsigned from;
    stall = cfg.stall_cycles;
    configure(stall_set(OPEN_CELLS - 1), all_inputs());
    start_notes();
    open_sop(0, 0, 0, ok);
    if (!ok) return;
    rsp = sop_rsp;
    from = answers.size();
    void'(rest_of_packet(0, 1, rsp + stall - lead, OPEN_CELLS - 1));
    for (int c = 1; c < OPEN_CELLS; c++) begin
      next_answer(0, from, rsp + stall + 40, found);
      if (found < 0) begin
        bm_error($sformatf("%s: no enq_rsp for cell %0d of the open packet", name(), c));
        return;
      end
      if (!answers[found].drop)
        bm_error($sformatf("%s: cell %0d, presented from %0d cycles after the sop's enq_rsp, was stored",
                           name(), c, stall - lead));
      if (c == 1 && answers[found].cycle != rsp + stall - lead + 4)
        bm_error($sformatf("%s: cell 1 answered in cycle %0d, expected %0d", name(),
                           answers[found].cycle, rsp + stall - lead + 4));
      from = found + 1;
    end
    env.send(0, 0, 0, 64, env.cycle + env.source[0].react_delay + 2);
    expect_cut(stall_end(sop_rsp), stall_bound(sop_rsp));
    if (bad_deq == 0) return;
    finish(stall_bound(sop_rsp) + 400);
    check_delivered(64);
    check_cut_registers();
    settle();
    env.final_check();
  endtask

endclass

// Input 0 is a PFC input with every priority lossy, and its open packet
// fills the shared pool to T_H, which holds the lossless priority 0 of input
// 1 in XOFF. The stall releases the two unstored cells, input 1 gets its XON
// before the stored sop leaves, and input 1's waiting packet goes through.
class cs_bm_test_stall_lossy extends cs_bm_test_stall_headroom;

  function new();
    watched = 1;
  endfunction

  virtual function string name();
    return "stall_lossy";
  endfunction

  virtual task body();
    bit ok;
    longint unsigned xoff;
    longint unsigned xon;
    cs_bm_set s = stall_set(OPEN_CELLS);
    stall = cfg.stall_cycles;
    s.lossless[0] = 8'h00;
    s.headroom[0] = 0;
    s.lossless[1] = 8'h01;
    s.headroom[8] = OPEN_CELLS + 1;
    s.t_h = OPEN_CELLS;
    configure(s, all_inputs());
    start_notes();
    open_sop(0, 0, 0, ok);
    if (!ok) return;
    while (request_from(sop_rsp, 1) == 0 && env.cycle < sop_rsp + 20) step();
    xoff = request_from(sop_rsp, 1);
    if (xoff == 0) begin
      bm_error($sformatf("%s: no XOFF request on input 1 with the pool at T_H", name()));
      return;
    end
    if (env.pfc_taken_count[0] != 0)
      bm_error($sformatf("%s: %0d PFC requests on input 0, which has no lossless priority", name(),
                         env.pfc_taken_count[0]));

    // Input 1's packet waits for the XON
    env.send(1, 0, 1, 64, env.cycle + env.source[1].react_delay + 2);
    while (request_from(xoff + 1, 0) == 0 && env.cycle <= stall_bound(sop_rsp) + 40) step();
    xon = request_from(xoff + 1, 0);
    if (xon == 0) begin
      bm_error($sformatf("%s: no XON on input 1 by cycle %0d (sop enq_rsp in cycle %0d, STALL %0d)",
                         name(), env.cycle, sop_rsp, stall));
      env.read_check(REG_MALFORMED, 1, '1, "MALFORMED(0)");
      return;
    end
    if (xon < stall_end(sop_rsp))
      bm_error($sformatf("%s: XON on input 1 in cycle %0d, before the count reached STALL in %0d",
                         name(), xon, stall_end(sop_rsp)));
    $display("%s: sop enq_rsp in cycle %0d, input 1 XOFF in %0d and XON in %0d, bad packet on deq in %0d; the count reaches STALL in %0d, bound %0d",
             name(), sop_rsp, xoff, xon, bad_deq, stall_end(sop_rsp), stall_bound(sop_rsp));
    while (bad_deq == 0 && env.cycle <= stall_bound(sop_rsp) + DEQ_MARGIN) step();
    if (bad_deq == 0) bm_error($sformatf("%s: the stored sop never left as a bad packet", name()));
    finish(stall_bound(sop_rsp) + 400);
    check_delivered(64);
    check_cut_registers();
    settle();
    env.final_check();
  endtask

endclass

// Input 0 is a credit input whose sender breaks off after the sop of a
// three-cell packet. The stall ends the packet, and the other two cells,
// sent after the limit, are discarded silently with their credits returned.
class cs_bm_test_stall_credit extends cs_bm_test_stall_cell;

  virtual function string name();
    return "stall_credit";
  endfunction

  virtual task body();
    bit ok;
    int found;
    int unsigned from;
    cs_bm_set s = new(cfg);
    stall = cfg.stall_cycles;
    make_credit(s, 0, cells_for(cfg.max_len));
    fit_thresholds(s, cfg.num_input - 1);
    configure(s, all_inputs());
    start_notes();
    open_sop(0, 0, 0, ok);
    if (!ok) return;
    from = answers.size();
    void'(rest_of_packet(0, 1, stall_bound(sop_rsp) - 4, OPEN_CELLS - 1));
    for (int c = 1; c < OPEN_CELLS; c++) begin
      next_answer(0, from, stall_bound(sop_rsp) + 40, found);
      if (found < 0) begin
        bm_error($sformatf("%s: no enq_rsp for cell %0d of the open packet", name(), c));
        return;
      end
      if (!answers[found].drop) bm_error($sformatf("%s: cell %0d after the limit was stored", name(), c));
      from = found + 1;
    end
    while (bad_deq == 0 && env.cycle <= stall_bound(sop_rsp) + DEQ_MARGIN) step();
    if (bad_deq == 0) begin
      bm_error($sformatf("%s: the open packet was not cut by cycle %0d (sop enq_rsp in cycle %0d, STALL %0d)",
                         name(), env.cycle, sop_rsp, stall));
      env.read_check(REG_MALFORMED, 1, '1, "MALFORMED(0)");
      return;
    end
    if (bad_deq < stall_end(sop_rsp))
      bm_error($sformatf("%s: the open packet left on deq in cycle %0d, before its stall could end it (cycle %0d)",
                         name(), bad_deq, stall_end(sop_rsp)));
    $display("%s: sop enq_rsp in cycle %0d, bad packet on deq in %0d; the count reaches STALL in %0d, bound %0d",
             name(), sop_rsp, bad_deq, stall_end(sop_rsp), stall_bound(sop_rsp));

    // Every credit back, and the next packet admitted on them
    env.send(0, 0, 0, 64);
    finish(stall_bound(sop_rsp) + 400);
    check_delivered(64);
    check_cut_registers();
    env.read_check(REG_CREDIT_VIOL, 0, '1, "CREDIT_VIOL(0)");
    settle();
    env.final_check();
  endtask

endclass

// INPUT_ENABLE is cleared while input 0 is inside its stored packet, and its
// sender stops: the packet ends as stalled like on an enabled input
class cs_bm_test_stall_disabled extends cs_bm_test_stall_cell;

  virtual function string name();
    return "stall_disabled";
  endfunction

  virtual task body();
    bit ok;
    longint unsigned disabled;
    cs_bm_set s = new(cfg);
    stall = cfg.stall_cycles;
    fit_thresholds(s, cfg.num_input);
    configure(s, all_inputs());
    start_notes();
    open_sop(0, 0, 0, ok);
    if (!ok) return;

    // The write goes out at once, so that even at STALL = 8 it lands
    // before the count runs out
    fork
      begin
        logic [1:0] resp;
        env.write(REG_INPUT_ENABLE, 32'(all_inputs() & ~1), resp, 1);
      end
    join_none
    while (env.model.enable[0] && env.cycle < sop_rsp + 40) step();
    disabled = env.cycle;
    if (disabled >= stall_end(sop_rsp))
      bm_error($sformatf("%s: INPUT_ENABLE written in cycle %0d, after the count reached STALL in %0d",
                         name(), disabled, stall_end(sop_rsp)));
    while (bad_deq == 0 && env.cycle <= stall_bound(sop_rsp) + DEQ_MARGIN) step();
    if (bad_deq == 0) begin
      bm_error($sformatf("%s: the open packet was not cut by cycle %0d (sop enq_rsp in cycle %0d, STALL %0d)",
                         name(), env.cycle, sop_rsp, stall));
      env.read_check(REG_MALFORMED, 1, '1, "MALFORMED(0)");
      return;
    end
    if (bad_deq < stall_end(sop_rsp))
      bm_error($sformatf("%s: the open packet left on deq in cycle %0d, before its stall could end it (cycle %0d)",
                         name(), bad_deq, stall_end(sop_rsp)));
    $display("%s: sop enq_rsp in cycle %0d, input disabled by cycle %0d, bad packet on deq in %0d; the count reaches STALL in %0d, bound %0d",
             name(), sop_rsp, disabled, bad_deq, stall_end(sop_rsp), stall_bound(sop_rsp));
    steps(40);
    env.read_check(REG_DISABLED_DROPS, 0, '1, "DISABLED_DROPS(0)");

    // Enabled again, the input takes a packet as usual
    env.set_enable(all_inputs());
    env.send(0, 0, 0, 64);
    finish(env.cycle + 400);
    check_delivered(64);
    check_cut_registers();
    settle();
    env.final_check();
  endtask

endclass

// Every input presents the sop of a three-cell packet in the same cycle and
// then stops. The takes follow one per cycle, so the counts reach STALL in
// successive cycles, and each packet must leave bad by its own bound.
class cs_bm_test_stall_inputs extends cs_bm_test_stall_cell;

  virtual function string name();
    return "stall_inputs";
  endfunction

  virtual task body();
    cs_bm_send item;
    cs_bm_set s = new(cfg);
    longint unsigned at;
    longint unsigned last = 0;
    longint unsigned rsp[NUM_INPUT_MAX];
    logic [ADDR_W-1:0] addr[NUM_INPUT_MAX];
    int found;
    stall = cfg.stall_cycles;
    fit_thresholds(s, cfg.num_input);
    configure(s, all_inputs());
    start_notes();
    at = env.cycle + 4;
    for (int i = 0; i < cfg.num_input; i++) begin
      item = env.packet(i, 0, i % cfg.num_port, OPEN_CELLS * CELL_BYTES, at);
      item.cells = 1;
      item.eop_last = 0;
    end
    for (int i = 0; i < cfg.num_input; i++) begin
      next_answer(i, 0, at + 40, found);
      if (found < 0 || answers[found].drop) begin
        bm_error($sformatf("%s: the sop of input %0d was not stored", name(), i));
        return;
      end
      rsp[i] = answers[found].cycle;
      addr[i] = answers[found].addr;
      if (stall_bound(rsp[i]) > last) last = stall_bound(rsp[i]);
    end
    while (env.cycle <= last + DEQ_MARGIN + cfg.num_input) step();

    // Each stored sop once on deq, bad, no earlier than its count allows and
    // by its bound
    for (int i = 0; i < cfg.num_input; i++) begin
      int seen = 0;
      foreach (delivered[d])
        if (delivered[d].addr == addr[i] && delivered[d].sop) begin
          seen++;
          if (!delivered[d].bad || !delivered[d].eop)
            bm_error($sformatf("%s: input %0d's packet left as %s", name(), i, deq_text(delivered[d])));
          if (delivered_at[d] < stall_end(rsp[i]) || delivered_at[d] > stall_bound(rsp[i]) + DEQ_MARGIN + cfg.num_input)
            bm_error($sformatf("%s: input %0d's bad packet on deq in cycle %0d, outside %0d to %0d",
                               name(), i, delivered_at[d], stall_end(rsp[i]),
                               stall_bound(rsp[i]) + DEQ_MARGIN + cfg.num_input));
        end
      if (seen != 1)
        bm_error($sformatf("%s: input %0d's stored sop left %0d times by cycle %0d (enq_rsp in cycle %0d)",
                           name(), i, seen, env.cycle, rsp[i]));
    end
    $display("%s: %0d sops answered in cycles %0d to %0d, %0d cells on deq by cycle %0d", name(),
             cfg.num_input, rsp[0], rsp[cfg.num_input-1], delivered.size(), env.cycle);
    for (int i = 0; i < cfg.num_input; i++)
      env.read_check(REG_MALFORMED + 13'(4 * i), 1, '1, $sformatf("MALFORMED(%0d)", i));
    env.read_check(REG_POOL_USE, 0, '1, "POOL_USE");
    settle();
    env.final_check();
  endtask

endclass
