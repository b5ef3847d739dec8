// Open packets that end as stalled, and the cases where the count restarts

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
    logic [ADDR_W-1:0] addr;
    bit drop;
  } answer_t;

  localparam int unsigned OPEN_CELLS = 3;
  localparam int unsigned REFRESH_NS = 3000;
  // A packet appended to an idle port reaches deq within this many cycles
  localparam int unsigned DEQ_MARGIN = 16;

  bit in_shared_pool = 0;
  int unsigned stall;
  longint unsigned sop_rsp;
  logic [ADDR_W-1:0] sop_addr;
  longint unsigned bad_deq;
  request_t requests[$];
  answer_t answers[$];
  cs_bm_deq_t delivered[$];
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

  // What input 0 and the ports saw in this cycle, once, from whichever of
  // the monitor and the test gets there first
  function void note();
    if (env.cycle == noted) return;
    noted = env.cycle;
    if (env.vif.deq_valid) begin
      delivered.push_back(env.vif.deq);
      if (env.vif.deq.bad && bad_deq == 0) bad_deq = env.cycle;
    end
    if (env.vif.pfc_tx_valid[0] && env.vif.pfc_tx_ready[0])
      requests.push_back('{env.cycle, env.vif.pfc_tx[0].pause_time[0] != 0});
    if (env.vif.enq_rsp_valid && env.vif.enq_rsp.input_idx == 0)
      answers.push_back('{env.cycle, env.vif.enq_rsp.addr, env.vif.enq_rsp.drop});
  endfunction

  // Register accesses wait on their own, so a monitor keeps the notes
  task monitor();
    forever begin
      @(env.sampled);
      note();
    end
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

  // The sop without its other cells, and the XOFF request it raises
  task open_packet(output bit ok);
    cs_bm_send item;
    longint unsigned start = env.cycle;
    int unsigned answered = answers.size();
    ok = 0;
    noted = 0;
    fork
      monitor();
    join_none
    item = env.packet(0, 0, 0, OPEN_CELLS * CELL_BYTES);
    item.cells = 1;
    item.eop_last = 0;
    sop_rsp = 0;
    while (answers.size() == answered && env.cycle < start + 40) step();
    if (answers.size() > answered) begin
      sop_rsp = answers[answered].cycle;
      sop_addr = answers[answered].addr;
      if (answers[answered].drop) bm_error($sformatf("%s: the open packet was dropped", name()));
    end
    if (sop_rsp == 0) begin
      bm_error($sformatf("%s: no enq_rsp for the open packet's sop", name()));
      return;
    end
    while (request_from(sop_rsp, 1) == 0 && env.cycle < sop_rsp + 20) step();
    if (request_from(sop_rsp, 1) == 0) begin
      bm_error($sformatf("%s: no XOFF request for priority 0 after the open packet's sop", name()));
      return;
    end
    ok = 1;
  endtask

  // The end of the cut's window at the pins
  function longint unsigned window_end(longint unsigned last_rsp, longint unsigned xoff);
    return (xoff > last_rsp ? xoff : last_rsp) + stall + 8;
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
    while (request_from(bad_deq - DEQ_MARGIN, 0) == 0 && env.cycle <= bad_deq + 40) step();
    xon = request_from(bad_deq - DEQ_MARGIN, 0);
    if (xon == 0) bm_error($sformatf("%s: no XON request after the cut", name()));
    else if (xon < earliest)
      bm_error($sformatf("%s: XON in cycle %0d, before the cut could come (cycle %0d)", name(), xon,
                         earliest));
    $display("%s: sop enq_rsp in cycle %0d, first XOFF request in %0d, bad packet on deq in %0d, XON in %0d; window of the cut %0d to %0d",
             name(), sop_rsp, request_from(sop_rsp, 1), bad_deq, xon, earliest, latest);
  endtask

  // The bad packet carries the stored sop, and the partner's next packet
  // follows it intact
  function void check_delivered(int unsigned next_length);
    int unsigned bad_cells = 0;
    int unsigned good = 0;
    foreach (delivered[d]) begin
      cs_bm_deq_t taken = delivered[d];
      if (taken.bad) begin
        bad_cells++;
        if (taken.addr != sop_addr || !taken.sop || !taken.eop || taken.length != OPEN_CELLS * CELL_BYTES)
          bm_error($sformatf("%s: bad cell %s, expected the open sop at address %0d", name(),
                             deq_text(taken), sop_addr));
      end else if (taken.sop && taken.eop && taken.length == next_length && bad_cells == 1) good++;
    end
    if (bad_cells != 1) bm_error($sformatf("%s: %0d bad cells on deq, expected 1", name(), bad_cells));
    if (good != 1)
      bm_error($sformatf("%s: the partner's next packet was delivered %0d times after the bad one",
                         name(), good));
  endfunction

  // Counters and the log after the cut, from the interface
  task check_cut_registers();
    env.read_check(REG_HEADROOM_USE, 0, '1, "HEADROOM_USE(0,0)");
    env.read_check(REG_INPUT_SHARED, 0, '1, "INPUT_SHARED(0)");
    env.read_check(REG_OCCUPANCY, 0, '1, "OCCUPANCY(0,0)");
    env.read_check(REG_MALFORMED, 1, '1, "MALFORMED(0)");
    env.read_check(REG_LOG_LEVEL, 1, '1, "LOG_LEVEL");
    env.read_check(REG_LOG_INFO, {1'b1, 3'd0, 4'(BERR_MALFORMED), 1'b0, 3'(MAL_STALL), 1'b0, 3'd0, 1'b0, 3'd0, 12'd0},
                   32'h8F77_7000, "LOG_INFO");
  endtask

  // Refreshes that fit between the first XOFF request and the end of the window
  function void check_refreshes(longint unsigned xoff, longint unsigned latest);
    longint unsigned allowed = (latest + DEQ_MARGIN - xoff) * env.step_ps / (1000 * REFRESH_NS);
    if (env.refreshes > allowed)
      bm_error($sformatf("%s: %0d refreshes of the XOFF, at most %0d fit in the window", name(),
                         env.refreshes, allowed));
  endfunction

  virtual task body();
    bit ok;
    longint unsigned xoff;
    longint unsigned latest;
    stall = cfg.stall_cycles;
    configure(stall_set(in_shared_pool ? OPEN_CELLS : OPEN_CELLS - 1), all_inputs());
    open_packet(ok);
    if (!ok) return;
    xoff = request_from(sop_rsp, 1);

    // The next packet waits for the pause to take hold, then for the XON
    env.send(0, 0, 0, 64, env.cycle + env.source[0].react_delay + 2);
    latest = window_end(sop_rsp, xoff);
    expect_cut(sop_rsp + stall, latest);
    if (bad_deq == 0) return;
    check_refreshes(xoff, latest);
    while ((!env.sources_idle() || env.presented[0].size() > 0) && env.cycle < latest + 200) step();
    steps(40);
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

// A cell of the open packet taken shortly before the limit starts the count
// again, twice, and the packet then ends at its eop as usual
class cs_bm_test_stall_cell extends cs_bm_test_stall_headroom;

  // The cell is taken this many cycles before the earliest stalled limit
  localparam int unsigned LEAD = 4;

  virtual function string name();
    return "stall_cell";
  endfunction

  // Cell index of the open packet, presented so that its enq_rsp comes
  // LEAD cycles before STALL cycles after the last one
  task continue_packet(int unsigned index, inout longint unsigned rsp);
    cs_bm_send item = env.packet(0, 0, 0, OPEN_CELLS * CELL_BYTES, rsp + stall - LEAD - 4);
    longint unsigned previous = rsp;
    int unsigned answered = answers.size();
    item.cells = 1;
    item.sop_first = 0;
    item.eop_last = index + 1 == OPEN_CELLS;
    item.ignore_pause = 1;
    rsp = 0;
    while (answers.size() == answered && env.cycle < previous + stall + 40) step();
    if (answers.size() > answered) begin
      rsp = answers[answered].cycle;
      if (answers[answered].drop)
        bm_error($sformatf("%s: cell %0d of the open packet, answered %0d cycles after the cell before, was discarded",
                           name(), index, rsp - previous));
    end
    if (rsp == 0) bm_error($sformatf("%s: no enq_rsp for cell %0d of the open packet", name(), index));
    else if (env.pfc_taken_vector[0] != 8'h01)
      bm_error($sformatf("%s: priority 0 left XOFF before cell %0d came", name(), index));
  endtask

  virtual task body();
    bit ok;
    longint unsigned rsp;
    stall = cfg.stall_cycles;
    configure(stall_set(OPEN_CELLS - 1), all_inputs());
    open_packet(ok);
    if (!ok) return;
    rsp = sop_rsp;
    for (int c = 1; c < OPEN_CELLS && rsp != 0; c++) continue_packet(c, rsp);
    if (rsp == 0) return;
    $display("%s: the open packet's cells answered in cycles %0d to %0d, STALL %0d", name(), sop_rsp,
             rsp, stall);

    // Whole and good, and the XON lets the next packet through
    env.send(0, 0, 0, 64);
    while ((!env.sources_idle() || env.presented[0].size() > 0) && env.cycle < rsp + 400) step();
    steps(40);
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

// With the packet open in the shared pool, a higher T_H_N ends the XOFF for
// longer than STALL, and nothing is cut. T_H_N back at 3 raises the XOFF
// again, and the cut comes STALL cycles after it.
class cs_bm_test_stall_xon extends cs_bm_test_stall_headroom;

  function new();
    in_shared_pool = 1;
  endfunction

  virtual function string name();
    return "stall_xon";
  endfunction

  virtual task body();
    bit ok;
    longint unsigned xon;
    longint unsigned xoff;
    longint unsigned latest;
    cs_bm_set s;
    stall = cfg.stall_cycles;
    s = stall_set(OPEN_CELLS);
    configure(s, all_inputs());
    open_packet(ok);
    if (!ok) return;

    // XON for twice STALL while the packet stays open
    s.t_h_n = 2 * OPEN_CELLS;
    env.apply(s);
    while (request_from(sop_rsp, 0) == 0 && env.cycle < sop_rsp + stall) step();
    xon = request_from(sop_rsp, 0);
    if (xon == 0 || xon >= sop_rsp + stall - 8) begin
      bm_error($sformatf("%s: no XON within %0d cycles of the sop", name(), stall - 8));
      return;
    end
    steps(2 * stall);
    if (bad_deq != 0) bm_error($sformatf("%s: a bad cell on deq in cycle %0d during the XON", name(), bad_deq));
    env.read_check(REG_MALFORMED, 0, '1, "MALFORMED(0) during the XON");
    env.read_check(REG_INPUT_SHARED, OPEN_CELLS, '1, "INPUT_SHARED(0) during the XON");

    // XOFF again, and the cut from STALL cycles after it
    s.t_h_n = OPEN_CELLS;
    env.apply(s);
    while (request_from(xon + 1, 1) == 0 && env.cycle < xon + 3 * stall) step();
    xoff = request_from(xon + 1, 1);
    if (xoff == 0) begin
      bm_error($sformatf("%s: no XOFF after T_H_N came back to %0d", name(), OPEN_CELLS));
      return;
    end
    latest = window_end(sop_rsp, xoff);
    expect_cut(xoff + stall - 8, latest);
    if (bad_deq == 0) return;
    env.send(0, 0, 0, 64);
    while ((!env.sources_idle() || env.presented[0].size() > 0) && env.cycle < latest + 400) step();
    steps(40);
    check_delivered(64);
    check_cut_registers();
    settle();
    env.final_check();
  endtask

endclass
