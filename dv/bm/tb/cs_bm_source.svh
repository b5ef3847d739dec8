// A packet that an input's link partner is to send. cells is what it puts on
// the on_wire, which differs from the length's cells for a malformed packet.
class cs_bm_send;
  int unsigned prio;
  int unsigned port;
  int unsigned length;
  int unsigned cells;
  bit sop_first;
  bit eop_last;
  bit ignore_credits;
  // Cells that continue an open packet go out while their priority is paused
  bit ignore_pause;
  // Cycles the sender waits after the packet's last cell before the next one
  int unsigned gap_after;
  longint unsigned id;
  longint unsigned at;

  function new(int unsigned prio, int unsigned port, int unsigned length);
    this.prio = prio;
    this.port = port;
    this.length = length;
    cells = cells_for(length);
    if (cells == 0) cells = 1;
    sop_first = 1;
    eop_last = 1;
    ignore_credits = 0;
    ignore_pause = 0;
    gap_after = 0;
    at = 0;
  endfunction
endclass

// The link partner of one input and the cell channel into the block. A PFC
// partner stops starting packets of a priority react_delay cycles after a
// taken pfc_tx pauses it, unless it ignores PFC, and a credit sender starts a
// packet only with credits for all of its cells and keeps its own count.
class cs_bm_source;

  typedef struct {
    longint unsigned cycle;
    cs_bm_pfc_t frame;
  } pfc_due_t;

  typedef struct {
    longint unsigned cycle;
    cs_bm_credit_t credit;
  } credit_due_t;

  int unsigned index;
  virtual cs_bm_dut_if vif;
  int unsigned depth;
  int unsigned channel_credits;
  int unsigned num_prio;

  // Link partner
  bit credit_mode;
  int credits[NUM_PRIO_MAX];
  // A credit sender starts nothing of a priority until its set has come
  bit set_seen[NUM_PRIO_MAX];
  int unsigned credit_limit[NUM_PRIO_MAX];
  int unsigned credit_slack;
  longint unsigned pause_until[NUM_PRIO_MAX];
  int unsigned react_delay;
  // A partner that ignores PFC notes the XOFF it was sent and counts the
  // packets it starts against it
  bit ignore_pfc;
  logic [NUM_PRIO_MAX-1:0] ignored_xoff;
  longint unsigned started_against_pfc;
  int unsigned quantum_ns;
  int unsigned out_delay;
  int unsigned credit_delay;
  int unsigned rate_x4;
  int unsigned budget_x4;
  int unsigned throttle_pct;
  bit hold;
  pfc_due_t pfc_due[$];
  credit_due_t credit_due[$];

  // Packets and cells
  cs_bm_send packets[$];
  cs_bm_send current;
  int unsigned cell_index;
  cs_bm_cell_rec_t on_wire[$];
  longint unsigned on_wire_at[$];
  cs_bm_cell_rec_t driving;
  bit driving_valid;

  longint unsigned packets_started;
  int unsigned last_prio;
  longint unsigned cells_presented;
  longint unsigned last_cycle;
  // The gap after an open packet runs from the presentation of its last cell
  int unsigned gap_due;
  longint unsigned resume_at;

  function new(int unsigned index, virtual cs_bm_dut_if vif, int unsigned depth,
               int unsigned num_prio);
    this.index = index;
    this.vif = vif;
    this.depth = depth;
    this.num_prio = num_prio;
    credit_mode = 0;
    react_delay = 4;
    ignore_pfc = 0;
    quantum_ns = 6;
    out_delay = 0;
    credit_delay = 0;
    rate_x4 = 0;
    throttle_pct = 0;
    hold = 0;
    credit_slack = 0;
    reset();
  endfunction

  function void reset();
    channel_credits = 0;
    for (int p = 0; p < NUM_PRIO_MAX; p++) begin
      credits[p] = 0;
      set_seen[p] = 0;
      credit_limit[p] = 0;
      pause_until[p] = 0;
    end
    pfc_due.delete();
    credit_due.delete();
    ignored_xoff = '0;
    started_against_pfc = 0;
    current = null;
    cell_index = 0;
    on_wire.delete();
    on_wire_at.delete();
    driving_valid = 0;
    budget_x4 = 0;
    packets_started = 0;
    last_prio = 0;
    cells_presented = 0;
    last_cycle = 0;
    gap_due = 0;
    resume_at = 0;
  endfunction

  // The input was disabled or soft reset: wait for new sets
  function void await_sets();
    for (int p = 0; p < NUM_PRIO_MAX; p++) set_seen[p] = 0;
  endfunction

  function void push(cs_bm_send packet);
    packets.push_back(packet);
  endfunction

  function bit idle();
    return packets.size() == 0 && current == null && on_wire.size() == 0;
  endfunction

  function int unsigned backlog();
    return packets.size();
  endfunction

  // Rising edge: the credit pulse of the cycle that just ended
  function void sample(bit init_done, bit credit);
    if (credit) begin
      if (!init_done) bm_error($sformatf("input %0d: cell credit while init_done is low", index));
      channel_credits++;
      if (channel_credits > depth)
        bm_error($sformatf("input %0d: %0d cell credits held, the queue has %0d entries", index,
                           channel_credits, depth));
    end
  endfunction

  function void pfc_taken(cs_bm_pfc_t frame, longint unsigned cycle);
    if (ignore_pfc) begin
      for (int p = 0; p < NUM_PRIO_MAX; p++)
        if (frame.class_enable[p]) ignored_xoff[p] = frame.pause_time[p] != 0;
      return;
    end
    ignored_xoff = '0;
    pfc_due.push_back('{cycle + react_delay, frame});
  endfunction

  function void credit_taken(cs_bm_credit_t credit, longint unsigned cycle);
    credit_due.push_back('{cycle + credit_delay, credit});
  endfunction

  function bit paused(int unsigned prio, logic [63:0] t_ns);
    return t_ns < pause_until[prio];
  endfunction

  // A sop past the maximum length, or a packet sent past its last cell, can
  // ask for more cells than the whole allocation. The sender then starts it
  // once it holds every credit, because it would wait for ever otherwise.
  function bit may_start(cs_bm_send packet, logic [63:0] t_ns, longint unsigned cycle);
    int unsigned prio = packet.prio % NUM_PRIO_MAX;
    int unsigned needed = packet.cells > cells_for(packet.length) ? packet.cells
                                                                  : cells_for(packet.length);
    if (packet.at > cycle) return 0;
    if (credit_mode && !packet.ignore_credits) begin
      if (needed > credit_limit[prio]) needed = credit_limit[prio];
      return set_seen[prio] && credits[prio] >= int'(needed);
    end
    return packet.ignore_pause || !paused(packet.prio, t_ns);
  endfunction

  // Next packet: the first that may start, keeping each priority's order. A
  // cell without sop can join the packet sent before it, and the block then
  // returns its credit on that packet's priority, so a credit sender sends
  // it with that priority.
  function void pick(logic [63:0] t_ns, longint unsigned cycle);
    bit blocked[NUM_PRIO_MAX];
    foreach (blocked[p]) blocked[p] = 0;
    for (int k = 0; k < packets.size() && k < 16; k++) begin
      cs_bm_send packet = packets[k];
      if (blocked[packet.prio % NUM_PRIO_MAX]) continue;
      if (may_start(packet, t_ns, cycle)) begin
        if (credit_mode && !packet.sop_first) packet.prio = last_prio;
        last_prio = packet.prio;
        current = packet;
        cell_index = 0;
        packets.delete(k);
        packets_started++;
        if (ignored_xoff[packet.prio%NUM_PRIO_MAX]) started_against_pfc++;
        return;
      end
      blocked[packet.prio%NUM_PRIO_MAX] = 1;
    end
  endfunction

  function int unsigned cell_bytes(cs_bm_send packet, int unsigned k);
    int unsigned n = cells_for(packet.length);
    if (k + 1 < n || packet.length == 0) return CELL_BYTES;
    if (k + 1 > n) return CELL_BYTES;
    return packet.length - CELL_BYTES * (n - 1);
  endfunction

  // Falling edge: take in pauses and credits, put the next cell on the on_wire,
  // and present the oldest one on the on_wire that has arrived
  function void drive(longint unsigned cycle, logic [63:0] t_ns);
    while (pfc_due.size() > 0 && pfc_due[0].cycle <= cycle) begin
      cs_bm_pfc_t frame = pfc_due[0].frame;
      for (int p = 0; p < NUM_PRIO_MAX; p++)
        if (frame.class_enable[p])
          pause_until[p] = frame.pause_time[p] == 0 ? 0 : t_ns + longint'(frame.pause_time[p]) * quantum_ns;
      void'(pfc_due.pop_front());
    end
    while (credit_due.size() > 0 && credit_due[0].cycle <= cycle) begin
      cs_bm_credit_t credit = credit_due[0].credit;
      if (credit.set) begin
        credits[credit.prio] = credit.count;
        set_seen[credit.prio] = 1;
      end else credits[credit.prio] += credit.count;
      if (credits[credit.prio] > int'(credit_limit[credit.prio] + credit_slack))
        bm_error($sformatf("input %0d: the sender holds %0d credits of priority %0d, its allocation is %0d",
                           index, credits[credit.prio], credit.prio, credit_limit[credit.prio]));
      void'(credit_due.pop_front());
    end

    // Launch
    if (rate_x4 > 0 && budget_x4 < 4 * 2 * (CELL_BYTES + 20)) budget_x4 += rate_x4;
    if (!hold && current == null && on_wire.size() <= out_delay + 1 && gap_due == 0
        && cycle >= resume_at)
      pick(t_ns, cycle);
    if (current != null && on_wire.size() <= out_delay + 1) begin
      int unsigned cost = 4 * (cell_bytes(current, cell_index) + (cell_index == 0 ? 20 : 0));
      if (rate_x4 == 0 || budget_x4 >= cost) begin
        cs_bm_cell_rec_t rec;
        if (rate_x4 > 0) budget_x4 -= cost;
        rec.input_idx = index;
        rec.sop = cell_index == 0 && current.sop_first;
        rec.eop = cell_index + 1 == current.cells && current.eop_last;
        rec.prio = current.prio;
        rec.port = current.port;
        rec.length = current.length;
        rec.packet = current.id;
        rec.index = cell_index;
        rec.cycle = 0;
        on_wire.push_back(rec);
        on_wire_at.push_back(cycle + out_delay);
        if (credit_mode && !current.ignore_credits) credits[current.prio % NUM_PRIO_MAX]--;
        cell_index++;
        if (cell_index == current.cells) begin
          gap_due = current.gap_after;
          current = null;
        end
      end
    end

    // Present
    driving_valid = on_wire.size() > 0 && on_wire_at[0] <= cycle && channel_credits > 0
        && (throttle_pct == 0 || $urandom_range(99) >= throttle_pct);
    if (driving_valid) begin
      driving = on_wire.pop_front();
      void'(on_wire_at.pop_front());
      driving.cycle = cycle;
      if (on_wire.size() == 0 && gap_due != 0) begin
        resume_at = cycle + gap_due;
        gap_due = 0;
      end
      channel_credits--;
      cells_presented++;
      last_cycle = cycle;
      vif.cell_valid[index] = 1;
      vif.cell_in[index].sop = driving.sop;
      vif.cell_in[index].eop = driving.eop;
      vif.cell_in[index].prio = PRIO_W'(driving.prio);
      vif.cell_in[index].port = PORT_W'(driving.port);
      vif.cell_in[index].length = driving.sop ? LEN_W'(driving.length) : LEN_W'($urandom);
    end else begin
      vif.cell_valid[index] = 0;
      vif.cell_in[index] = cs_bm_cell_t'(junk_bits());
    end
  endfunction

endclass
