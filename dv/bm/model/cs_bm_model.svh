// Transaction model of the buffer manager. It takes the cells in the order of
// their enq_rsp and the cells that leave on deq, and keeps the occupancy, the
// queues, the counters, the error log and the credits owed. Admission follows
// the block inside the window that the interface allows around a release.
class cs_bm_model;

  typedef struct {
    longint unsigned cycle;
    int unsigned     input_idx;
    int unsigned     prio;
  } release_t;

  cs_bm_cfg_t cfg;
  cs_bm_set staged;
  cs_bm_set active;
  cs_bm_acct acct;
  bit [NUM_INPUT_MAX-1:0] enable;

  // Inputs
  cs_bm_in_state_e state[NUM_INPUT_MAX];
  cs_bm_packet current[NUM_INPUT_MAX];
  longint unsigned packet_serial;
  // Packet and cell index that the last stored cell joined. A cell without
  // sop can complete the packet before it, whose tag it then takes.
  longint unsigned stored_packet;
  int unsigned stored_index;
  // Discarding up to the next sop after a soft reset, which returns no credit
  bit reset_skip[NUM_INPUT_MAX];

  // Stall of an open packet. The limit is exact at the pins, so the model
  // decides the end in the cycle the count reaches STALL. The append and the
  // release land anywhere up to the bound, so they wait in stall_packet until
  // the pins show them or the bound has passed.
  longint unsigned last_rsp[NUM_INPUT_MAX];
  cs_bm_packet stall_packet[NUM_INPUT_MAX];
  longint unsigned stall_from[NUM_INPUT_MAX];
  longint unsigned stall_bound[NUM_INPUT_MAX];
  longint unsigned stall_cuts;
  longint unsigned stall_late;
  longint unsigned stall_guessed;
  bit debug_stall;

  // Queues
  cs_bm_packet queue[NUM_QUEUE_MAX][$];
  int unsigned queue_cells[NUM_QUEUE_MAX];
  bit frozen[NUM_QUEUE_MAX];

  // Egress
  bit in_packet[NUM_PORT_MAX];
  cs_bm_packet sending[NUM_PORT_MAX];
  int unsigned sent_index[NUM_PORT_MAX];
  longint unsigned last_eop[NUM_PORT_MAX];
  cs_bm_pause_t pauses[NUM_QUEUE_MAX][$];
  logic [ADDR_W-1:0] link_faults[$];
  logic [ADDR_W-1:0] packet_faults[$];
  longint unsigned t_ns_at[8];
  longint unsigned now;

  // Releases that a later admission may or may not count
  release_t pending[$];
  int unsigned window_choice;
  longint unsigned window_ambiguous;
  longint unsigned window_guessed;

  // Counters
  longint unsigned admitted[NUM_QUEUE_MAX];
  longint unsigned dropped[NUM_QUEUE_MAX];
  longint unsigned headroom_ovf[NUM_INPUT_MAX];
  longint unsigned credit_viol[NUM_INPUT_MAX];
  longint unsigned malformed[NUM_INPUT_MAX];
  longint unsigned disabled_drops[NUM_INPUT_MAX];
  longint unsigned sbe_link;
  longint unsigned sbe_pkt;
  longint unsigned sbe_free;
  longint unsigned dbe_link;
  longint unsigned dbe_pkt;
  longint unsigned dbe_free;
  longint unsigned lost_cells;
  // Cells of frozen queues, which stay stored until a soft reset
  longint unsigned frozen_cells;
  cs_bm_log_entry_t log[$];
  // The first entry that found the log full while it held a stall's entry
  // that the block may not have logged yet
  cs_bm_log_entry_t log_spare;
  bit log_spare_valid;
  longint unsigned log_dropped;
  logic [2:0] irq_status;
  logic [2:0] irq_enable;

  // Credits owed to a credit input, per input and priority
  int owed[NUM_QUEUE_MAX];

  // Totals for the tests
  longint unsigned lossless_drops;
  longint unsigned lossy_drops;
  longint unsigned reset_skipped;
  longint unsigned reset_skipped_credit;

  function new(cs_bm_cfg_t cfg);
    this.cfg = cfg;
    staged = new(cfg);
    active = new(cfg);
    acct = new();
    reset();
  endfunction

  // -------------------------------------------------------------------------
  // Reset and soft reset
  // -------------------------------------------------------------------------

  function void reset();
    staged.reset_values();
    active.reset_values();
    enable = '0;
    irq_status = '0;
    irq_enable = '0;
    for (int q = 0; q < NUM_QUEUE_MAX; q++) pauses[q].delete();
    for (int p = 0; p < NUM_PORT_MAX; p++) last_eop[p] = 0;
    packet_serial = 0;
    lossless_drops = 0;
    lossy_drops = 0;
    reset_skipped = 0;
    reset_skipped_credit = 0;
    window_choice = 0;
    window_ambiguous = 0;
    window_guessed = 0;
    stall_cuts = 0;
    stall_late = 0;
    stall_guessed = 0;
    debug_stall = $test$plusargs("DEBUG");
    clear_state(IN_BETWEEN);
  endfunction

  // SOFT_RESET keeps both sets, the enables, the pauses and the port credits
  function void soft_reset();
    clear_state(IN_SKIP);
    for (int i = 0; i < NUM_INPUT_MAX; i++) reset_skip[i] = 1;
  endfunction

  function void clear_state(cs_bm_in_state_e input_state);
    acct.clear();
    acct.eval_all(active);
    for (int i = 0; i < NUM_INPUT_MAX; i++) begin
      state[i] = input_state;
      reset_skip[i] = 0;
      current[i] = null;
      headroom_ovf[i] = 0;
      credit_viol[i] = 0;
      malformed[i] = 0;
      disabled_drops[i] = 0;
      acct.changed[i] = 1;
      last_rsp[i] = 0;
      stall_packet[i] = null;
      stall_from[i] = 0;
      stall_bound[i] = 0;
    end
    for (int q = 0; q < NUM_QUEUE_MAX; q++) begin
      queue[q].delete();
      queue_cells[q] = 0;
      frozen[q] = 0;
      admitted[q] = 0;
      dropped[q] = 0;
      owed[q] = 0;
    end
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      in_packet[p] = 0;
      sending[p] = null;
      sent_index[p] = 0;
    end
    link_faults.delete();
    packet_faults.delete();
    pending.delete();
    sbe_link = 0;
    sbe_pkt = 0;
    sbe_free = 0;
    dbe_link = 0;
    dbe_pkt = 0;
    dbe_free = 0;
    lost_cells = 0;
    frozen_cells = 0;
    log.delete();
    log_spare_valid = 0;
    log_dropped = 0;
  endfunction

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------

  // CONFIG_APPLY at the cycle of the switch: the check bits, and the set
  // applied when they are clear
  function logic [5:0] config_apply();
    logic [5:0] bits = staged.static_checks();
    int size = staged.shared_size();
    for (int i = 0; i < cfg.num_input; i++) begin
      if (!staged.input_changed(active, i)) continue;
      if (enable[i]) bits[CHECK_BUSY] = 1;
      for (int p = 0; p < cfg.num_prio; p++) if (acct.occ[8*i+p] != 0) bits[CHECK_BUSY] = 1;
    end
    if (acct.pool > size) bits[CHECK_BUSY] = 1;
    if (bits == 0) begin
      active = staged.copy();
      acct.eval_all(active);
      for (int i = 0; i < NUM_INPUT_MAX; i++) acct.changed[i] = 1;
    end
    return bits;
  endfunction

  static function cs_bm_status_e status_of(logic [5:0] bits);
    for (int b = 0; b < 6; b++) if (bits[b]) return cs_bm_status_e'(b + 1);
    return BST_OK;
  endfunction

  // Inputs whose enable rose get their credits with set
  function logic [NUM_INPUT_MAX-1:0] set_enable(logic [NUM_INPUT_MAX-1:0] value);
    logic [NUM_INPUT_MAX-1:0] rising;
    value &= NUM_INPUT_MAX'((1 << cfg.num_input) - 1);
    rising = value & ~enable;
    enable = value;
    return rising;
  endfunction

  // -------------------------------------------------------------------------
  // Cells
  // -------------------------------------------------------------------------

  function void log_error(cs_bm_err_e code, cs_bm_malformed_e kind, int unsigned where,
                          int unsigned prio, bit prio_known, int unsigned count = 0,
                          bit count_known = 0);
    cs_bm_log_entry_t entry;
    entry.code = code;
    entry.kind = kind;
    entry.where = where;
    entry.prio = prio;
    entry.prio_known = prio_known;
    entry.count = count;
    entry.count_known = count_known;
    entry.cycle = now;
    entry.latest = now;
    if (log.size() >= cfg.log_depth) begin
      foreach (log[e])
        if (!log_spare_valid && log[e].latest >= now && log[e].latest > log[e].cycle) begin
          log_spare = entry;
          log_spare_valid = 1;
        end
      log_dropped++;
      irq_status[1] = 1;
    end else begin
      log.push_back(entry);
      irq_status[0] = 1;
    end
  endfunction

  function void count_malformed(int unsigned i, cs_bm_malformed_e kind, int unsigned prio,
                                bit prio_known);
    malformed[i]++;
    log_error(BERR_MALFORMED, kind, i, prio, prio_known);
  endfunction

  // A discarded cell of a credit input that was not a credit violation
  function void discard_credit(int unsigned i, int unsigned prio);
    if (active.credit_mode[i] && enable[i] && prio < cfg.num_prio) owed[8*i+prio]++;
  endfunction

  // The stored cells of input i's packet join their queue. A packet cut at
  // its sop was counted with its stored cell only, so nothing goes back.
  function void append(int unsigned i, bit bad, longint unsigned cycle, bit cut_at_sop = 0);
    cs_bm_packet packet = current[i];
    int unsigned q = 8 * packet.port + packet.prio;
    packet.bad = bad;
    packet.appended = cycle;
    // The cells reserved and never stored go back
    if (!cut_at_sop)
      for (int c = packet.addrs.size(); c < packet.cells; c++)
        acct.release_cell(active, i, packet.prio);
    queue[q].push_back(packet);
    queue_cells[q] += packet.addrs.size();
    current[i] = null;
  endfunction

  // Admission of a sop, following the block within the window: releases
  // pending from the last two cycles may count or not, and seen_drop picks
  // among the outcomes that differ. Each release counts wholly before or
  // wholly after the sop's update.
  function bit admit(int unsigned i, int unsigned p, int unsigned n, bit seen_drop,
                     bit cut_at_sop);
    cs_bm_acct trial[$];
    cs_bm_admission_t decision[$];
    int unsigned fits[$];
    int unsigned chosen;
    bit differ;
    for (int m = 0; m <= pending.size(); m++) begin
      cs_bm_acct a = acct.copy();
      for (int r = 0; r < m; r++) a.release_cell(active, pending[r].input_idx, pending[r].prio);
      decision.push_back(a.decide(active, i, p, n));
      a.apply(active, i, p, n, decision[m], cut_at_sop);
      trial.push_back(a);
      if (a.admitted(decision[m]) == !seen_drop) fits.push_back(m);
    end
    if (fits.size() == 0) begin
      chosen = window_choice <= pending.size() ? window_choice : pending.size();
    end else begin
      chosen = fits[0];
      foreach (fits[f]) if (fits[f] == window_choice) chosen = window_choice;
      if (fits.size() < trial.size()) window_choice = chosen;
      // Do the outcomes that fit leave different counters once every release is in?
      differ = 0;
      foreach (fits[f]) begin
        cs_bm_acct x = trial[fits[f]].copy();
        cs_bm_acct y = trial[chosen].copy();
        for (int r = fits[f]; r < pending.size(); r++)
          x.release_cell(active, pending[r].input_idx, pending[r].prio);
        for (int r = chosen; r < pending.size(); r++)
          y.release_cell(active, pending[r].input_idx, pending[r].prio);
        if (!x.same(y)) differ = 1;
      end
      if (fits.size() < trial.size()) window_ambiguous++;
      if (differ) window_guessed++;
    end
    acct = trial[chosen];
    for (int r = 0; r < chosen; r++) void'(pending.pop_front());
    return record_decision(i, p, decision[chosen]);
  endfunction

  function bit record_decision(int unsigned i, int unsigned p, cs_bm_admission_t d);
    int unsigned k = 8 * i + p;
    if (acct.admitted(d)) begin
      admitted[k]++;
      return 1;
    end
    dropped[k]++;
    case (d.kind)
      DROP_LOSSY: lossy_drops++;
      DROP_HEADROOM: begin
        lossless_drops++;
        if (lossless_drops <= 10) $display("model: lossless drop of input %0d priority %0d: XOFF %0d, headroom %0d of %0d, shared %0d, input shared %0d of %0d, pool %0d of %0d",
                 i, p, acct.xoff[k], acct.hdr[k], active.headroom[k], acct.shr[k],
                 acct.in_shared[i], active.t_h_n, acct.pool, active.t_h);
        headroom_ovf[i]++;
        log_error(BERR_HEADROOM, MAL_NONE, i, p, 1);
      end
      DROP_CREDIT: begin
        credit_viol[i]++;
        log_error(BERR_CREDIT, MAL_NONE, i, p, 1);
      end
      default: ;
    endcase
    return 0;
  endfunction

  // A taken cell as its enq_rsp shows it. Returns the drop flag the block
  // must have given; seen_drop only chooses inside the admission window.
  function bit take(cs_bm_cell_rec_t c, bit seen_drop, logic [ADDR_W-1:0] addr,
                    longint unsigned cycle);
    int unsigned i = c.input_idx;
    int unsigned n;
    cs_bm_packet packet;

    stall_before_take(c, seen_drop, cycle);
    last_rsp[i] = cycle;

    // Cells of a packet in progress
    if (state[i] == IN_STORED) begin
      packet = current[i];
      if (c.sop) begin
        count_malformed(i, MAL_SOP_INSIDE, c.prio, 1);
        discard_credit(i, c.prio);
        append(i, 1, cycle);
        state[i] = IN_SKIP;
        return 1;
      end
      packet.addrs.push_back(addr);
      stored_packet = packet.id;
      stored_index = packet.addrs.size() - 1;
      if (c.eop) begin
        if (packet.addrs.size() < packet.cells) count_malformed(i, MAL_CUT, c.prio, 1);
        append(i, packet.addrs.size() < packet.cells, cycle);
        state[i] = IN_BETWEEN;
      end else if (packet.addrs.size() == packet.cells) begin
        count_malformed(i, MAL_LONG, c.prio, 1);
        append(i, 1, cycle);
        state[i] = IN_SKIP;
      end
      return 0;
    end
    if (state[i] == IN_DROPPED) begin
      if (c.sop) begin
        count_malformed(i, MAL_SOP_INSIDE, c.prio, 1);
        discard_credit(i, c.prio);
        state[i] = IN_SKIP;
      end else if (c.eop) state[i] = IN_BETWEEN;
      return 1;
    end

    // Between packets, or discarding up to the next sop
    if (c.sop) reset_skip[i] = 0;
    if (!c.sop) begin
      if (state[i] == IN_SKIP) begin
        if (!reset_skip[i]) discard_credit(i, c.prio);
        else begin
          reset_skipped++;
          if (active.credit_mode[i] && enable[i]) reset_skipped_credit++;
        end
      end else if (!enable[i]) disabled_drops[i]++;
      else begin
        count_malformed(i, MAL_NO_SOP, c.prio, 1);
        discard_credit(i, c.prio);
      end
      return 1;
    end
    state[i] = IN_BETWEEN;
    if (!enable[i]) begin
      disabled_drops[i]++;
      return 1;
    end
    if (c.length < MIN_LEN || c.length > cfg.max_len) begin
      count_malformed(i, MAL_LENGTH, c.prio, 1);
      discard_credit(i, c.prio);
      state[i] = IN_SKIP;
      return 1;
    end
    if (c.port >= cfg.num_port || c.prio >= cfg.num_prio) begin
      count_malformed(i, MAL_INDEX, c.prio, 1);
      discard_credit(i, c.prio < cfg.num_prio ? c.prio : 0);
      state[i] = IN_SKIP;
      return 1;
    end
    n = (c.length + CELL_BYTES - 1) / CELL_BYTES;
    if (!admit(i, c.prio, n, seen_drop, c.eop && n > 1)) begin
      state[i] = c.eop ? IN_BETWEEN : IN_DROPPED;
      return 1;
    end
    packet = new();
    packet.input_idx = i;
    packet.prio = c.prio;
    packet.port = c.port;
    packet.length = c.length;
    packet.cells = n;
    packet.id = c.packet;
    packet.bad = 0;
    current[i] = packet;
    state[i] = IN_STORED;
    packet.addrs.push_back(addr);
    stored_packet = packet.id;
    stored_index = 0;
    if (c.eop) begin
      if (n > 1) count_malformed(i, MAL_CUT, c.prio, 1);
      append(i, n > 1, cycle, n > 1);
      state[i] = IN_BETWEEN;
    end else if (n == 1) begin
      count_malformed(i, MAL_LONG, c.prio, 1);
      append(i, 1, cycle);
      state[i] = IN_SKIP;
    end
    return 0;
  endfunction

  // Releases older than the window are in every later decision
  function void end_cycle(longint unsigned cycle);
    while (pending.size() > 0 && pending[0].cycle + 1 <= cycle) begin
      acct.release_cell(active, pending[0].input_idx, pending[0].prio);
      void'(pending.pop_front());
    end
    acct.eval_dirty(active);
  endfunction

  // Apply every release at once, for checks at rest
  function void settle();
    for (int i = 0; i < cfg.num_input; i++) stall_apply(i, 64'hFFFF_FFFF_FFFF_FFF0, "a check at rest");
    end_cycle(64'hFFFF_FFFF_FFFF_FFF0);
  endfunction


  // -------------------------------------------------------------------------
  // Open packets that end as stalled
  // -------------------------------------------------------------------------

  function longint unsigned stall_decided_at(int unsigned i);
    return last_rsp[i] + cfg.stall_cycles - 3;
  endfunction

  // The count reaches STALL unless a cell of the input was presented by
  // E + STALL - 4, E being the last enq_rsp. first_presented is the cycle of
  // the oldest cell on its way per input, or all ones.
  function void stall_cycle(longint unsigned cycle, longint unsigned first_presented[NUM_INPUT_MAX]);
    for (int i = 0; i < cfg.num_input; i++)
      if (stall_packet[i] != null && cycle >= stall_bound[i] + 3) begin
        stall_late++;
        stall_apply(i, cycle, "the bound");
      end
    for (int i = 0; i < cfg.num_input; i++) begin
      if (state[i] != IN_STORED || current[i] == null) continue;
      if (cycle < stall_decided_at(i) || first_presented[i] < stall_decided_at(i)) continue;
      stall_decide(i, cycle);
    end
  endfunction

  // Later cells find the input discarding up to the next sop; the error is
  // counted and logged now, and the append and release wait
  function void stall_decide(int unsigned i, longint unsigned cycle);
    int unsigned logged;
    // The model keeps one stalled packet per input, so an earlier one that
    // still waits is appended now, inside or past its own window
    stall_apply(i, cycle, "the next stall of its input");
    logged = log.size();
    $display("model: input %0d's packet %0d ends as stalled in cycle %0d, its last enq_rsp in cycle %0d",
             i, current[i].id, cycle, last_rsp[i]);
    stall_cuts++;
    stall_bound[i] = last_rsp[i] + cfg.stall_cycles + 8 + cfg.num_input;
    count_malformed(i, MAL_STALL, current[i].prio, 1);
    // The block logs it when it serves the stall end, up to the bound
    if (log.size() > logged) log[$].latest = stall_bound[i] + 3;
    stall_packet[i] = current[i];
    stall_from[i] = cycle;
    current[i] = null;
    state[i] = IN_SKIP;
  endfunction

  function bit stall_pending(int unsigned i);
    return stall_packet[i] != null;
  endfunction

  function bit stall_any_pending();
    for (int j = 0; j < cfg.num_input; j++) if (stall_pending(j)) return 1;
    return 0;
  endfunction

  // The stored cells of a stalled packet join their queue as a bad packet,
  // and the rest of its reservation goes back
  function void stall_apply(int unsigned i, longint unsigned cycle, string how);
    cs_bm_packet open = current[i];
    cs_bm_packet packet = stall_packet[i];
    if (packet == null) return;
    if (debug_stall)
      $display("model: input %0d's stalled packet %0d appended, shown by %s in cycle %0d (decided in %0d, bound %0d)",
               i, packet.id, how, cycle, stall_from[i], stall_bound[i]);
    current[i] = packet;
    append(i, 1, cycle);
    current[i] = open;
    if (packet.appended > stall_bound[i]) packet.appended = stall_bound[i];
    packet.appended_from = stall_from[i];
    stall_packet[i] = null;
  endfunction

  // The counters as they would stand after the append of input i's stalled packet
  function cs_bm_acct stall_trial(int unsigned i, cs_bm_acct from = null);
    cs_bm_acct trial = from == null ? acct.copy() : from.copy();
    for (int c = stall_packet[i].addrs.size(); c < stall_packet[i].cells; c++)
      trial.release_cell(active, i, stall_packet[i].prio);
    trial.eval_dirty(active);
    return trial;
  endfunction

  function cs_bm_acct stall_trial_all();
    cs_bm_acct trial = acct.copy();
    for (int j = 0; j < cfg.num_input; j++) if (stall_pending(j)) trial = stall_trial(j, trial);
    return trial;
  endfunction

  // Could the block have given a sop of (i,p) and n cells this drop flag,
  // with the counters a, under any choice of the admission window?
  function bit admit_fits(cs_bm_acct a, int unsigned i, int unsigned p, int unsigned n,
                          bit seen_drop);
    for (int m = 0; m <= pending.size(); m++) begin
      cs_bm_acct b = a.copy();
      for (int r = 0; r < m; r++) b.release_cell(active, pending[r].input_idx, pending[r].prio);
      if (b.admitted(b.decide(active, i, p, n)) == !seen_drop) return 1;
    end
    return 0;
  endfunction

  function bit sop_in_range(cs_bm_cell_rec_t c);
    return enable[c.input_idx] && c.length >= MIN_LEN && c.length <= cfg.max_len
        && c.port < cfg.num_port && c.prio < cfg.num_prio;
  endfunction

  // A sop decided while a stalled packet waits may count its release or
  // not. The drop flag picks the release when only it explains the flag.
  function void stall_before_take(cs_bm_cell_rec_t c, bit seen_drop, longint unsigned cycle);
    int unsigned i = c.input_idx;
    int unsigned n = (c.length + CELL_BYTES - 1) / CELL_BYTES;
    cs_bm_admission_t without;
    // Objects made here would draw on the thread's random numbers, so the
    // trials wait for a stalled packet to keep each seed's stimulus
    if (!stall_any_pending()) return;
    if (!c.sop || state[i] == IN_STORED || state[i] == IN_DROPPED || !sop_in_range(c)) return;
    if (admit_fits(acct, i, c.prio, n, seen_drop)) begin
      without = acct.decide(active, i, c.prio, n);
      for (int j = 0; j < cfg.num_input; j++)
        if (stall_pending(j)) begin
          cs_bm_acct released = stall_trial(j);
          if (released.decide(active, i, c.prio, n).kind != without.kind) stall_guessed++;
          stall_order_slack(released, i, c.prio, n, c.eop && n > 1);
        end
      return;
    end
    for (int j = 0; j < cfg.num_input; j++)
      if (stall_pending(j) && admit_fits(stall_trial(j), i, c.prio, n, seen_drop)) begin
        stall_apply(j, cycle, $sformatf("the decision of a sop of input %0d", i));
        return;
      end
    if (admit_fits(stall_trial_all(), i, c.prio, n, seen_drop))
      for (int j = 0; j < cfg.num_input; j++)
        stall_apply(j, cycle, $sformatf("the decision of a sop of input %0d", i));
  endfunction

  // The block may count a stall end's release, and the frees pending in the
  // window, before this sop's update or after it. Each order is allowed, and
  // each can give the XOFF state a different number of rises, so XOFF_COUNT
  // may differ from the model's by the spread of the orders.
  function void stall_order_slack(cs_bm_acct released, int unsigned i, int unsigned p,
                                  int unsigned n, bit cut_at_sop);
    cs_bm_acct from[2];
    longint unsigned low[NUM_QUEUE_MAX];
    longint unsigned high[NUM_QUEUE_MAX];
    from[0] = acct;
    from[1] = released;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) begin
      low[k] = '1;
      high[k] = 0;
    end
    foreach (from[f])
      for (int m = 0; m <= pending.size(); m++) begin
        cs_bm_acct::state_t was = from[f].save();
        for (int r = 0; r < m; r++)
          from[f].release_cell(active, pending[r].input_idx, pending[r].prio);
        from[f].eval_dirty(active);
        from[f].apply(active, i, p, n, from[f].decide(active, i, p, n), cut_at_sop);
        from[f].eval_dirty(active);
        for (int k = 0; k < NUM_QUEUE_MAX; k++) begin
          longint unsigned rises = from[f].xoff_count[k] - was.xoff_count[k];
          if (rises < low[k]) low[k] = rises;
          if (rises > high[k]) high[k] = rises;
        end
        from[f].restore(was);
      end
    for (int k = 0; k < NUM_QUEUE_MAX; k++) acct.xoff_slack[k] += int'(high[k] - low[k]);
  endfunction

  // A packet start on deq that the head of its queue does not explain can be
  // a stalled packet that the block appended ahead of the model, also ahead
  // of packets that the model appended since
  function void stall_deq(int unsigned q, logic [ADDR_W-1:0] addr, longint unsigned cycle);
    cs_bm_packet packet;
    if (queue[q].size() > 0 && queue[q][0].addrs[0] == addr) return;
    for (int j = 0; j < cfg.num_input; j++)
      if (stall_pending(j) && 8 * stall_packet[j].port + stall_packet[j].prio == q
          && stall_packet[j].addrs[0] == addr)
        stall_apply(j, cycle, "its deq");
    for (int m = 1; m < queue[q].size(); m++) begin
      if (queue[q][m].addrs[0] != addr) continue;
      if (queue[q][m].appended_from == 0) return;
      for (int k = 0; k < m; k++) if (queue[q][k].appended < queue[q][m].appended_from) return;
      packet = queue[q][m];
      queue[q].delete(m);
      queue[q].push_front(packet);
      return;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Egress
  // -------------------------------------------------------------------------

  function void note_time(longint unsigned cycle, logic [63:0] t_ns);
    t_ns_at[cycle%8] = t_ns;
    now = cycle;
  endfunction

  function longint unsigned time_at(longint unsigned cycle);
    return t_ns_at[cycle%8];
  endfunction

  function void pfc_rx(int unsigned port, cs_bm_pfc_t frame, longint unsigned cycle,
                       logic [63:0] t_ns);
    for (int q = 0; q < cfg.num_prio; q++) begin
      cs_bm_pause_t setting;
      int unsigned index = 8 * port + q;
      if (!frame.class_enable[q]) continue;
      setting.cycle = cycle;
      setting.end_ns = t_ns + longint'(frame.pause_time[q]) * active.port_quantum[port];
      pauses[index].push_back(setting);
      if (pauses[index].size() > 4) void'(pauses[index].pop_front());
    end
  endfunction

  // Paused for certain at cycle d: set two or more cycles before and still running
  function bit surely_paused(int unsigned q, longint unsigned d);
    bit found = 0;
    longint unsigned end_ns = 0;
    for (int s = 0; s < pauses[q].size(); s++) begin
      if (pauses[q][s].cycle + 2 <= d) begin
        found = 1;
        end_ns = pauses[q][s].end_ns;
      end else if (pauses[q][s].cycle <= d) return 0;
    end
    return found && time_at(d) < end_ns;
  endfunction

  // Free for certain at cycle d: untouched for four cycles and run out by then
  function bit surely_unpaused(int unsigned q, longint unsigned d);
    if (d < 4) return 0;
    for (int s = 0; s < pauses[q].size(); s++) if (pauses[q][s].cycle + 4 > d) return 0;
    if (pauses[q].size() == 0) return 1;
    return pauses[q][$].end_ns <= time_at(d - 4);
  endfunction

  // A cell on deq; returns 0 with an error when the model cannot place it
  function bit deq(cs_bm_deq_t d, longint unsigned cycle, output cs_bm_packet packet,
                   output int unsigned index);
    int unsigned port = d.port;
    int unsigned q = 8 * d.port + d.prio;
    bit cut;
    bit expect_eop;

    packet = null;
    index = 0;
    if (port >= cfg.num_port || d.prio >= cfg.num_prio) begin
      bm_error($sformatf("deq to port %0d priority %0d, out of range", port, d.prio));
      return 0;
    end
    if (!in_packet[port]) begin
      if (!d.sop) begin
        bm_error($sformatf("deq on port %0d without sop outside a packet (addr %0d)", port, d.addr));
        return 0;
      end
      stall_deq(q, d.addr, cycle);
      if (queue[q].size() == 0) begin
        bm_error($sformatf("deq of a packet from empty queue %0d (port %0d priority %0d, addr %0d)", q,
                           port, d.prio, d.addr));
        return 0;
      end
      if (frozen[q]) bm_error($sformatf("packet started on frozen queue %0d", q));
      if (surely_paused(q, cycle))
        bm_error($sformatf("packet started on queue %0d (port %0d priority %0d) while it is paused",
                           q, port, d.prio));
      check_strict(port, d.prio, cycle);
      in_packet[port] = 1;
      sending[port] = queue[q][0];
      sent_index[port] = 0;
    end
    packet = sending[port];
    index = sent_index[port];
    if (d.sop != (index == 0))
      bm_error($sformatf("deq on port %0d: sop %0d at cell %0d of the packet", port, d.sop, index));
    if (d.prio != packet.prio)
      bm_error($sformatf("deq on port %0d: priority %0d inside a packet of priority %0d", port,
                         d.prio, packet.prio));
    if (d.addr != packet.addrs[index])
      bm_error($sformatf("deq on port %0d priority %0d: address %0d, expected %0d (cell %0d of packet %0d from input %0d)",
                         port, d.prio, d.addr, packet.addrs[index], index, packet.id, packet.input_idx));
    if (d.sop && d.length != packet.length)
      bm_error($sformatf("deq on port %0d: length %0d, expected %0d", port, d.length, packet.length));

    // A failed cell link ends the packet here and freezes the queue
    cut = 0;
    foreach (link_faults[f]) if (link_faults[f] == packet.addrs[index]) begin
      cut = 1;
      link_faults.delete(f);
      break;
    end
    expect_eop = cut || index + 1 == packet.addrs.size();
    if (d.eop != expect_eop)
      bm_error($sformatf("deq on port %0d: eop %0d at cell %0d of %0d%s", port, d.eop, index,
                         packet.addrs.size(), cut ? " (cell link failed here)" : ""));
    if (d.bad != (packet.bad || cut))
      bm_error($sformatf("deq on port %0d: bad %0d, expected %0d", port, d.bad, packet.bad || cut));

    pending.push_back('{cycle, packet.input_idx, packet.prio});
    if (active.credit_mode[packet.input_idx]) owed[8*packet.input_idx+packet.prio]++;
    queue_cells[8*packet.port+packet.prio]--;
    sent_index[port]++;
    if (cut) begin
      freeze(8 * packet.port + packet.prio, 1, packet.addrs.size() - sent_index[port], BERR_LINK_DBE);
      void'(queue[8*packet.port+packet.prio].pop_front());
      in_packet[port] = 0;
      last_eop[port] = cycle;
    end else if (sent_index[port] == packet.addrs.size()) begin
      void'(queue[8*packet.port+packet.prio].pop_front());
      in_packet[port] = 0;
      last_eop[port] = cycle;
      // A failed packet link behind this packet freezes the queue before the next one
      foreach (packet_faults[f]) if (packet_faults[f] == packet.addrs[0]) begin
        packet_faults.delete(f);
        freeze(8 * packet.port + packet.prio, 0, 0, BERR_PKT_DBE);
        break;
      end
    end
    return 1;
  endfunction

  // Freeze queue q: the cells of its packets from index first on, and rest
  // cells of a cut one, are lost and stay in the occupancy
  function void freeze(int unsigned q, int unsigned first, int unsigned rest, cs_bm_err_e code);
    int unsigned lost = rest;
    for (int k = first; k < queue[q].size(); k++) lost += queue[q][k].addrs.size();
    lost_cells += lost;
    frozen_cells += lost;
    frozen[q] = 1;
    irq_status[2] = 1;
    if (code == BERR_LINK_DBE) dbe_link++;
    else dbe_pkt++;
    log_error(code, MAL_NONE, q / 8, q % 8, 1, lost, 1);
  endfunction

  // No higher queue of the port may have been eligible for certain
  function void check_strict(int unsigned port, int unsigned prio, longint unsigned cycle);
    longint unsigned boundary = cycle;
    if (last_eop[port] + 8 > cycle && last_eop[port] != 0) boundary = last_eop[port];
    for (int h = prio + 1; h < cfg.num_prio; h++) begin
      int unsigned q = 8 * port + h;
      if (queue[q].size() == 0 || frozen[q]) continue;
      if (queue[q][0].appended + 6 > boundary) continue;
      if (link_faults.size() > 0 || packet_faults.size() > 0) continue;
      if (!surely_unpaused(q, cycle)) continue;
      bm_error($sformatf("port %0d started priority %0d while priority %0d held packet %0d, appended in cycle %0d (cycle %0d)",
                         port, prio, h, queue[q][0].id, queue[q][0].appended, cycle));
    end
  endfunction

  // -------------------------------------------------------------------------
  // Memory errors
  // -------------------------------------------------------------------------

  function void free_fault();
    dbe_free++;
    lost_cells++;
    log_error(BERR_FREE_DBE, MAL_NONE, 0, 0, 1);
  endfunction

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------

  function bit any_frozen();
    foreach (frozen[q]) if (frozen[q]) return 1;
    return 0;
  endfunction

  static function logic [31:0] saturate(longint unsigned value);
    return value > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : value[31:0];
  endfunction

  // The value a read of addr must return with the block at rest; known is
  // clear for registers that the model does not predict
  function logic [31:0] expect_read(logic [12:0] addr, output bit known);
    int unsigned k;
    bit valid;
    logic [31:0] value;
    known = 1;
    k = (addr & 13'hFF) >> 2;
    if (addr >= 13'h100 && addr < 13'h700) return staged.read(addr, valid);
    if (addr >= 13'h900 && addr < 13'hF00) return active.read(addr - 13'h800, valid);
    if (addr >= REG_ADMITTED && addr < REG_QUEUE_CELLS) begin
      if (!active.in_range(k)) return 0;
      case (addr & 13'h1F00)
        REG_ADMITTED: return saturate(admitted[k]);
        REG_DROPPED: return saturate(dropped[k]);
        REG_XOFF_COUNT: return saturate(acct.xoff_count[k]);
        REG_HEADROOM_PEAK: return acct.hdr_peak[k];
        REG_OCCUPANCY: return acct.occ[k];
        REG_SHARED_USE: return acct.shr[k];
        REG_HEADROOM_USE: return acct.hdr[k];
        default: ;
      endcase
    end
    if (addr >= REG_QUEUE_CELLS && addr < REG_INPUT_SHARED) begin
      if (k / 8 >= cfg.num_port || k % 8 >= cfg.num_prio) return 0;
      // What a frozen queue still counts is not specified
      known = !frozen[k];
      return (addr & 13'h1F00) == REG_QUEUE_CELLS ? queue_cells[k] : queue[k].size();
    end
    if (addr >= REG_INPUT_SHARED && addr < REG_DISABLED_DROPS + 13'h20) begin
      int unsigned i = (addr & 13'h3F) >> 2;
      if (i >= cfg.num_input) return 0;
      case (addr & 13'h1FC0)
        REG_INPUT_SHARED: return acct.in_shared[i];
        REG_HEADROOM_OVF: return saturate(headroom_ovf[i]);
        REG_CREDIT_VIOL: return saturate(credit_viol[i]);
        REG_MALFORMED: return saturate(malformed[i]);
        REG_DISABLED_DROPS: return saturate(disabled_drops[i]);
        default: ;
      endcase
      return 0;
    end
    case (addr)
      REG_ID: return BM_ID;
      REG_SIZES: return {8'd0, 8'(cfg.num_prio), 8'(cfg.num_port), 8'(cfg.num_input)};
      REG_CELLS: return {8'd0, 8'(cfg.free_delay), 16'(cfg.num_cell)};
      REG_STATUS: return {28'd0, any_frozen(), log.size() > 0, 1'b0, 1'b1};
      REG_IRQ_STATUS: return 32'(irq_status);
      REG_IRQ_ENABLE: return 32'(irq_enable);
      REG_INPUT_ENABLE: return 32'(enable);
      REG_SHARED_SIZE: return active.shared_size();
      REG_POOL_USE: return acct.pool;
      REG_FROZEN_LO: begin
        for (int q = 0; q < 32; q++) value[q] = frozen[q];
        return value;
      end
      REG_FROZEN_HI: begin
        for (int q = 0; q < 32; q++) value[q] = frozen[32+q];
        return value;
      end
      REG_LOG_LEVEL: return log.size();
      REG_LOG_DROPPED: return saturate(log_dropped);
      REG_SBE_LINK: return saturate(sbe_link);
      REG_SBE_PKT: return saturate(sbe_pkt);
      REG_SBE_FREE: return saturate(sbe_free);
      REG_DBE_LINK: return saturate(dbe_link);
      REG_DBE_PKT: return saturate(dbe_pkt);
      REG_DBE_FREE: return saturate(dbe_free);
      REG_LOST_CELLS: return saturate(lost_cells);
      default: ;
    endcase
    known = 0;
    return 0;
  endfunction

  // A stall's entry that the block shows after the entry behind it in the
  // model moves down one place, if that entry was logged within the stall's
  // window
  function void log_follow(logic [31:0] seen);
    cs_bm_log_entry_t stall;
    logic [31:0] mask;
    logic [31:0] data;
    logic [31:0] data_mask;
    if (log.size() == 0 || log[0].latest <= log[0].cycle) return;
    if ((log_info(mask, data, data_mask) & mask) == (seen & mask)) return;
    stall = log[0];
    // In the last place the block may have logged the entry that the model dropped
    if (log.size() == 1) begin
      if (!log_spare_valid || log_spare.cycle > stall.latest) return;
      log[0] = log_spare;
      if ((log_info(mask, data, data_mask) & mask) != (seen & mask)) log[0] = stall;
      return;
    end
    if (log[1].cycle > stall.latest) return;
    log[0] = log[1];
    log[1] = stall;
    if ((log_info(mask, data, data_mask) & mask) == (seen & mask)) return;
    log[1] = log[0];
    log[0] = stall;
  endfunction

  // XOFF_COUNT may stand this far from the model's count
  function int unsigned read_slack(logic [12:0] addr);
    int unsigned k = (addr & 13'hFF) >> 2;
    if ((addr & 13'h1F00) != REG_XOFF_COUNT || !active.in_range(k)) return 0;
    return acct.xoff_slack[k];
  endfunction

  // The oldest log entry as LOG_INFO shows it, with the mask of the fields
  // that the model knows
  function logic [31:0] log_info(output logic [31:0] mask, output logic [31:0] data,
                                 output logic [31:0] data_mask);
    cs_bm_log_entry_t e;
    data = '0;
    data_mask = '0;
    if (log.size() == 0) begin
      mask = 32'h8000_0000;
      return '0;
    end
    e = log[0];
    mask = 32'h8F07_0000;
    if (e.code == BERR_MALFORMED) mask |= 32'h0070_0000;
    if (e.prio_known) mask |= 32'h0000_7000;
    // Input errors carry no data, a free-list error its slot, a frozen
    // queue the cells lost
    case (e.code)
      BERR_HEADROOM, BERR_CREDIT, BERR_MALFORMED: data_mask = 32'hFFFF_FFFF;
      BERR_FREE_DBE: data_mask = 32'hFFFF_E000;
      default: begin
        data = {2'b00, 14'(e.count), 16'd0};
        data_mask = 32'h3FFF_0000;
      end
    endcase
    return {1'b1, 3'b000, 4'(e.code), 1'b0, 3'(e.kind), 1'b0, 3'(e.where), 1'b0, 3'(e.prio), 12'd0};
  endfunction

endclass
