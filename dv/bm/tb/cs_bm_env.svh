// Drivers, monitors, model and checks around one cs_bm_top
class cs_bm_env;

  typedef struct {
    longint unsigned cycle;
    logic [NUM_PRIO_MAX-1:0] vector;
  } xoff_change_t;

  typedef struct {
    longint unsigned cycle;
    cs_bm_pfc_t frame;
  } pfc_rx_item_t;

  string name;
  cs_bm_cfg_t cfg;
  virtual cs_bm_dut_if vif;
  cs_bm_model model;
  cs_bm_source source[NUM_INPUT_MAX];
  cs_bm_port port[NUM_PORT_MAX];
  cs_bm_cellmem cellmem;
  cs_bm_axi_driver axi;

  longint unsigned cycle;
  longint unsigned t_ps;
  longint unsigned step_ps;
  logic [63:0] t_ns;
  bit in_reset;
  bit debug;
  event sampled;
  longint unsigned packet_serial;

  // Cells presented and not yet answered, per input
  cs_bm_cell_rec_t presented[NUM_INPUT_MAX][$];
  int unsigned skipped[NUM_INPUT_MAX];
  bit exact_enq_latency;

  // Packets from the presentation of their eop to their sop on deq
  bit measure_sop;
  longint unsigned eop_presented[longint unsigned];
  longint unsigned sop_latency_max;
  int unsigned sop_latency_limit;

  // Egress
  int port_credits[NUM_PORT_MAX];
  longint unsigned last_deq[NUM_PORT_MAX];
  pfc_rx_item_t pfc_rx_queue[NUM_PORT_MAX][$];

  // Link flow control
  int unsigned pfc_ready_pct;
  int unsigned credit_ready_pct;
  xoff_change_t xoff_history[NUM_INPUT_MAX][$];
  longint unsigned xoff_due[NUM_INPUT_MAX][NUM_PRIO_MAX];
  longint unsigned pfc_taken_count[NUM_INPUT_MAX];
  logic [63:0] pfc_taken_t_ns[NUM_INPUT_MAX];
  logic [NUM_PRIO_MAX-1:0] pfc_taken_vector[NUM_INPUT_MAX];
  bit xoff_held[NUM_INPUT_MAX];
  bit refresh_reported[NUM_INPUT_MAX];
  longint unsigned xoff_latency_max;
  longint unsigned refreshes;
  int unsigned expect_set[NUM_INPUT_MAX][$];
  cs_bm_env peer;
  // Inputs whose link partner is a port of the peer, and that port
  bit peer_linked[NUM_INPUT_MAX];
  int unsigned peer_link[NUM_INPUT_MAX];
  int unsigned pfc_link_delay;

  // Control
  bit command_busy;
  cs_bm_status_e command_status;
  logic [5:0] command_bits;
  bit soft_pending;
  longint unsigned soft_fall;
  longint unsigned soft_rise;
  longint unsigned first_enq_after_rise;
  bit init_seen;
  longint unsigned init_low_since;

  // Progress and figures
  longint unsigned last_progress;
  longint unsigned watchdog_limit;
  bit watchdog_fired;
  event watchdog_event;
  longint unsigned enq_count;
  longint unsigned deq_count;
  longint unsigned first_enq;
  longint unsigned last_enq;

  function new(string name, cs_bm_cfg_t cfg, virtual cs_bm_dut_if vif);
    this.name = name;
    this.cfg = cfg;
    this.vif = vif;
    model = new(cfg);
    for (int i = 0; i < NUM_INPUT_MAX; i++) source[i] = new(i, vif, cfg.in_depth, cfg.num_prio);
    for (int p = 0; p < NUM_PORT_MAX; p++) port[p] = new(p, 64);
    cellmem = new(cfg.num_cell, cfg.free_delay);
    axi = new(vif);
    step_ps = 2500;
    t_ps = 64'd1_000_000_000_000;
    pfc_ready_pct = 100;
    credit_ready_pct = 100;
    debug = $test$plusargs("DEBUG");
    watchdog_limit = 20_000;
    peer = null;
    pfc_link_delay = 0;
    for (int i = 0; i < NUM_INPUT_MAX; i++) peer_linked[i] = 0;
    packet_serial = 0;
    exact_enq_latency = 0;
    measure_sop = 0;
    sop_latency_limit = 0;
    clear();
  endfunction

  function void clear();
    cycle = 0;
    in_reset = 1;
    command_busy = 0;
    soft_pending = 0;
    soft_fall = 0;
    soft_rise = 0;
    init_seen = 0;
    init_low_since = 0;
    last_progress = 0;
    watchdog_fired = 0;
    enq_count = 0;
    deq_count = 0;
    first_enq = 0;
    last_enq = 0;
    xoff_latency_max = 0;
    refreshes = 0;
    sop_latency_max = 0;
    eop_presented.delete();
    for (int i = 0; i < NUM_INPUT_MAX; i++) begin
      presented[i].delete();
      skipped[i] = 0;
      xoff_history[i].delete();
      xoff_history[i].push_back('{0, '0});
      for (int p = 0; p < NUM_PRIO_MAX; p++) xoff_due[i][p] = 0;
      pfc_taken_count[i] = 0;
      pfc_taken_t_ns[i] = 0;
      pfc_taken_vector[i] = '0;
      xoff_held[i] = 0;
      refresh_reported[i] = 0;
      expect_set[i].delete();
    end
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      port_credits[p] = 0;
      last_deq[p] = 0;
      pfc_rx_queue[p].delete();
    end
  endfunction

  // -------------------------------------------------------------------------
  // Clock loop: sample at the rising edge, drive at the falling edge
  // -------------------------------------------------------------------------

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
      ->sampled;
      @(negedge vif.clk);
      drive();
    end
  endtask

  function void sample();
    cs_bm_axi_txn write;
    longint unsigned first[NUM_INPUT_MAX];
    if (in_reset) return;
    cycle++;
    t_ns = vif.t_ns;
    model.note_time(cycle, t_ns);
    track_init();

    for (int i = 0; i < cfg.num_input; i++) begin
      // A cell taken just before a soft reset frees its entry after init_done fell
      source[i].sample(vif.init_done || soft_fall != 0 && cycle <= soft_fall + 3, vif.cell_credit[i]);
      if (vif.cell_valid[i]) presented[i].push_back(source[i].driving);
    end
    if (vif.deq_valid) take_deq(vif.deq);
    for (int p = 0; p < cfg.num_port; p++) if (vif.port_credit[p]) port_credits[p]++;
    if (vif.enq_rsp_valid) take_enq_rsp(vif.enq_rsp);
    for (int p = 0; p < cfg.num_port; p++)
      if (vif.pfc_rx_valid[p]) begin
        if (debug)
          $display("%s cycle %0d: pfc_rx port %0d enable 0x%02h time %0d", name, cycle, p,
                   vif.pfc_rx[p].class_enable, vif.pfc_rx[p].pause_time[0]);
        model.pfc_rx(p, vif.pfc_rx[p], cycle, t_ns);
      end
    for (int i = 0; i < cfg.num_input; i++) begin
      check_pfc_tx(i);
      check_credit_tx(i);
    end

    axi.sample(cycle);
    write = axi.taken_write;
    if (write != null) register_written(write.addr, write.data);

    // The oldest cell on its way of each input
    for (int i = 0; i < NUM_INPUT_MAX; i++)
      first[i] = presented[i].size() > 0 ? presented[i][0].cycle : '1;
    model.stall_cycle(cycle, first);
    model.end_cycle(cycle);
    note_xoff();
    check_xoff_due();
    check_watchdog();
  endfunction

  function void drive();
    t_ps += step_ps;
    vif.t_ns = t_ps / 1000;
    for (int i = 0; i < cfg.num_input; i++) begin
      source[i].drive(cycle + 1, vif.t_ns);
      vif.pfc_tx_ready[i] = $urandom_range(99) < pfc_ready_pct;
      vif.credit_tx_ready[i] = $urandom_range(99) < credit_ready_pct;
    end
    for (int p = 0; p < cfg.num_port; p++) begin
      vif.port_credit[p] = port[p].drive(vif.init_done && !in_reset);
      vif.pfc_rx_valid[p] = 0;
      vif.pfc_rx[p] = cs_bm_pfc_t'(junk_bits());
      if (pfc_rx_queue[p].size() > 0 && pfc_rx_queue[p][0].cycle <= cycle + 1) begin
        vif.pfc_rx_valid[p] = 1;
        vif.pfc_rx[p] = pfc_rx_queue[p][0].frame;
        void'(pfc_rx_queue[p].pop_front());
      end
    end
    axi.drive(vif.rst_n);
  endfunction

  // -------------------------------------------------------------------------
  // init_done and the soft reset
  // -------------------------------------------------------------------------

  function void track_init();
    if (vif.init_done === 1'b1) begin
      if (!init_seen) begin
        init_seen = 1;
        if (soft_fall != 0) begin
          soft_rise = cycle;
          first_enq_after_rise = 0;
          if (cycle - soft_fall < cfg.free_delay || cycle - soft_fall > 64)
            bm_error($sformatf("%s: init_done low for %0d cycles after SOFT_RESET, must be %0d to 64",
                               name, cycle - soft_fall, cfg.free_delay));
          if (command_busy) begin
            command_busy = 0;
          end
        end
      end
      return;
    end
    if (init_seen) begin
      init_seen = 0;
      if (soft_pending) begin
        soft_pending = 0;
        soft_fall = cycle;
        model.soft_reset();
        cellmem.drop_all();
        for (int p = 0; p < NUM_PORT_MAX; p++) pfc_rx_queue[p].delete();
        for (int i = 0; i < cfg.num_input; i++) begin
          for (int p = 0; p < NUM_PRIO_MAX; p++) xoff_due[i][p] = 0;
          if (model.enable[i] && model.active.credit_mode[i]) expect_sets(i);
        end
      end else bm_error($sformatf("%s: init_done fell without a SOFT_RESET", name));
    end
  endfunction

  function void expect_sets(int unsigned i);
    source[i].await_sets();
    expect_set[i].delete();
    for (int p = 0; p < cfg.num_prio; p++) expect_set[i].push_back(p);
    for (int p = 0; p < cfg.num_prio; p++) source[i].credit_limit[p] = model.active.credits[8*i+p];
  endfunction

  // Cells taken in the last cycles previous init_done fell are answered after it
  function bit in_soft_window(cs_bm_cell_rec_t rec);
    return soft_fall != 0 && rec.cycle < soft_fall && cycle <= soft_fall + 4;
  endfunction

  // -------------------------------------------------------------------------
  // Cells in and out
  // -------------------------------------------------------------------------

  function void take_enq_rsp(cs_bm_enq_rsp_t rsp);
    int unsigned i = rsp.input_idx;
    cs_bm_cell_rec_t rec;
    bit expected;
    if (i >= cfg.num_input || presented[i].size() == 0) begin
      bm_error($sformatf("%s: enq_rsp for input %0d, which has no cell waiting", name, i));
      return;
    end
    rec = presented[i].pop_front();
    if (cycle < rec.cycle + 4)
      bm_error($sformatf("%s: enq_rsp %0d cycles after its cell was presented", name, cycle - rec.cycle));
    if (exact_enq_latency && cycle != rec.cycle + 4)
      bm_error($sformatf("%s: enq_rsp of input %0d %0d cycles after its cell, expected 4", name, i,
                         cycle - rec.cycle));
    check_round_robin(i);
    enq_count++;
    if (soft_rise != 0 && first_enq_after_rise == 0) first_enq_after_rise = cycle;
    if (first_enq == 0) first_enq = cycle;
    last_enq = cycle;
    last_progress = cycle;
    if (debug)
      $display("%s cycle %0d: enq_rsp input %0d addr %0d drop %0d (sop %0d eop %0d prio %0d port %0d len %0d pkt %0d cell %0d)",
               name, cycle, i, rsp.addr, rsp.drop, rec.sop, rec.eop, rec.prio, rec.port, rec.length,
               rec.packet, rec.index);
    if (in_soft_window(rec)) return;
    if (measure_sop && rec.eop) eop_presented[rec.packet] = rec.cycle;
    expected = model.take(rec, rsp.drop, rsp.addr, cycle);
    if (expected != rsp.drop)
      bm_error($sformatf("%s: enq_rsp of input %0d drop %0d, expected %0d (sop %0d eop %0d prio %0d port %0d length %0d, cell %0d of packet %0d)",
                         name, i, rsp.drop, expected, rec.sop, rec.eop, rec.prio, rec.port, rec.length,
                         rec.index, rec.packet));
    else if (!rsp.drop)
      cellmem.write(rsp.addr, cell_tag(i, model.stored_packet, model.stored_index), cycle);
  endfunction

  // An input with a cell queued waits for at most one cell of every other input
  function void check_round_robin(int unsigned served);
    for (int i = 0; i < cfg.num_input; i++) begin
      if (i == served) skipped[i] = 0;
      else if (presented[i].size() > 0 && cycle >= presented[i][0].cycle + 5) begin
        skipped[i]++;
        if (skipped[i] == cfg.num_input)
          bm_error($sformatf("%s: input %0d waited through %0d cells of other inputs", name, i,
                             skipped[i]));
      end
    end
  endfunction

  function void take_deq(cs_bm_deq_t d);
    cs_bm_packet packet;
    int unsigned index;
    int unsigned p = d.port;
    if (debug) $display("%s cycle %0d: deq %s", name, cycle, deq_text(d));
    deq_count++;
    last_progress = cycle;
    if (p >= cfg.num_port) begin
      bm_error($sformatf("%s: deq to port %0d", name, p));
      return;
    end
    if (last_deq[p] != 0 && cycle < last_deq[p] + 2)
      bm_error($sformatf("%s: port %0d got cells in cycles %0d and %0d", name, p, last_deq[p], cycle));
    last_deq[p] = cycle;
    if (port_credits[p] <= 0)
      bm_error($sformatf("%s: deq to port %0d, which holds no credit", name, p));
    port_credits[p]--;
    port[p].receive(d);
    if (!model.deq(d, cycle, packet, index)) return;
    cellmem.read(d.addr, cell_tag(packet.input_idx, packet.id, index), cycle);
    if (measure_sop && d.sop && eop_presented.exists(packet.id)) begin
      longint unsigned latency = cycle - eop_presented[packet.id];
      if (latency > sop_latency_max) sop_latency_max = latency;
      if (sop_latency_limit != 0 && latency > sop_latency_limit)
        bm_error($sformatf("%s: sop of packet %0d on deq %0d cycles after its eop was presented, the bound is %0d",
                           name, packet.id, latency, sop_latency_limit));
      eop_presented.delete(packet.id);
    end
  endfunction

  // -------------------------------------------------------------------------
  // PFC and credits out
  // -------------------------------------------------------------------------

  function void note_xoff();
    for (int i = 0; i < cfg.num_input; i++) begin
      logic [NUM_PRIO_MAX-1:0] vector;
      logic [NUM_PRIO_MAX-1:0] previous;
      if (!model.acct.changed[i]) continue;
      model.acct.changed[i] = 0;
      vector = model.acct.xoff_vector(i);
      previous = xoff_history[i][$].vector;
      if (vector == previous) continue;
      xoff_history[i].push_back('{cycle, vector});
      while (xoff_history[i].size() > 2 && xoff_history[i][1].cycle + 64 < cycle)
        void'(xoff_history[i].pop_front());
      for (int p = 0; p < NUM_PRIO_MAX; p++) if (vector[p] && !previous[p]) xoff_due[i][p] = cycle + 6;
      if (vector == 0) xoff_held[i] = 0;
    end
  endfunction

  // Was vector the state of input i at some cycle from cycle - window on?
  function bit xoff_seen(int unsigned i, logic [NUM_PRIO_MAX-1:0] vector, int unsigned window);
    for (int h = xoff_history[i].size() - 1; h >= 0; h--) begin
      if (xoff_history[i][h].vector == vector) return 1;
      if (xoff_history[i][h].cycle + window <= cycle) return 0;
    end
    return 0;
  endfunction

  function void check_pfc_tx(int unsigned i);
    cs_bm_pfc_t frame = vif.pfc_tx[i];
    logic [NUM_PRIO_MAX-1:0] vector;
    logic [NUM_PRIO_MAX-1:0] mask = model.active.lossless[i];
    logic [63:0] refresh;
    if (vif.pfc_tx_valid[i]) begin
      if (model.active.credit_mode[i])
        bm_error($sformatf("%s: pfc_tx on credit input %0d", name, i));
      if (frame.class_enable != mask)
        bm_error($sformatf("%s: pfc_tx of input %0d enables classes 0x%02h, the lossless ones are 0x%02h",
                           name, i, frame.class_enable, mask));
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        vector[p] = frame.pause_time[p] != 0;
        if (vector[p] && (!mask[p] || frame.pause_time[p] != model.active.pause_quanta))
          bm_error($sformatf("%s: pfc_tx of input %0d gives priority %0d pause time %0d", name, i, p,
                             frame.pause_time[p]));
        if (vector[p] && xoff_due[i][p] != 0) begin
          if (cycle + 6 - xoff_due[i][p] > xoff_latency_max)
            xoff_latency_max = cycle + 6 - xoff_due[i][p];
          xoff_due[i][p] = 0;
        end
      end
      if (vif.pfc_tx_ready[i]) begin
        if (debug)
          $display("%s cycle %0d: pfc_tx input %0d taken, XOFF 0x%02h, the model has 0x%02h", name,
                   cycle, i, vector, xoff_history[i][$].vector);
        if (!xoff_seen(i, vector, 24) && !stall_explains(i, vector))
          bm_error($sformatf("%s: pfc_tx of input %0d taken with XOFF 0x%02h, the model had 0x%02h",
                             name, i, vector, xoff_history[i][$].vector));
        if (pfc_taken_count[i] > 0 && vector != 0 && vector == pfc_taken_vector[i]) refreshes++;
        pfc_taken_count[i]++;
        pfc_taken_t_ns[i] = t_ns;
        pfc_taken_vector[i] = vector;
        xoff_held[i] = vector != 0;
        refresh_reported[i] = 0;
        source[i].pfc_taken(frame, cycle);
        if (peer != null && peer_linked[i])
          peer.pfc_from_link(peer_link[i], frame, cycle + pfc_link_delay);
      end
    end

    // Refresh while XOFF holds
    refresh = model.active.refresh_ns;
    if (xoff_held[i] && !refresh_reported[i] && !vif.pfc_tx_valid[i]
        && t_ns > pfc_taken_t_ns[i] + refresh + 100) begin
      refresh_reported[i] = 1;
      bm_error($sformatf("%s: input %0d held XOFF 0x%02h since a request at %0d ns, no refresh by %0d ns",
                         name, i, xoff_history[i][$].vector, pfc_taken_t_ns[i], t_ns));
    end
  endfunction

  // A request that the model cannot place can follow the append of a
  // stalled packet that the block made ahead of the model
  function bit stall_explains(int unsigned i, logic [NUM_PRIO_MAX-1:0] vector);
    if (!model.stall_any_pending()) return 0;
    for (int j = 0; j < cfg.num_input; j++) begin
      if (!model.stall_pending(j)) continue;
      if (model.stall_trial(j).xoff_vector(i) != vector) continue;
      model.stall_apply(j, cycle, $sformatf("a pfc_tx of input %0d", i));
      model.acct.eval_dirty(model.active);
      note_xoff();
      return 1;
    end
    if (model.stall_trial_all().xoff_vector(i) != vector) return 0;
    for (int j = 0; j < cfg.num_input; j++)
      model.stall_apply(j, cycle, $sformatf("a pfc_tx of input %0d", i));
    model.acct.eval_dirty(model.active);
    note_xoff();
    return 1;
  endfunction

  function void check_xoff_due();
    for (int i = 0; i < cfg.num_input; i++)
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        if (xoff_due[i][p] == 0) continue;
        if (!model.acct.xoff[8*i+p]) xoff_due[i][p] = 0;
        else if (cycle > xoff_due[i][p]) begin
          bm_error($sformatf("%s: no pfc_tx with XOFF for input %0d priority %0d within 6 cycles of the enq_rsp in cycle %0d",
                             name, i, p, xoff_due[i][p] - 6));
          xoff_due[i][p] = 0;
        end
      end
  endfunction

  // A pfc_tx of the peer arrives at one of this block's ports
  function void pfc_from_link(int unsigned p, cs_bm_pfc_t frame, longint unsigned at);
    pfc_rx_queue[p].push_back('{at, frame});
  endfunction

  function void check_credit_tx(int unsigned i);
    cs_bm_credit_t credit = vif.credit_tx[i];
    int unsigned k = 8 * i + credit.prio;
    if (!vif.credit_tx_valid[i] || !vif.credit_tx_ready[i]) return;
    if (debug)
      $display("%s cycle %0d: credit_tx input %0d prio %0d count %0d set %0d", name, cycle, i,
               credit.prio, credit.count, credit.set);
    if (!model.active.credit_mode[i]) bm_error($sformatf("%s: credit_tx on PFC input %0d", name, i));
    if (credit.prio >= cfg.num_prio) begin
      bm_error($sformatf("%s: credit_tx of input %0d for priority %0d", name, i, credit.prio));
      return;
    end
    if (credit.set) begin
      if (expect_set[i].size() == 0 || expect_set[i][0] != credit.prio)
        bm_error($sformatf("%s: credit_tx set of input %0d priority %0d, expected %s", name, i,
                           credit.prio, expect_set[i].size() ? $sformatf("priority %0d",
                                                                         expect_set[i][0]) : "none"));
      else void'(expect_set[i].pop_front());
      if (credit.count != model.active.credits[k])
        bm_error($sformatf("%s: credit_tx set of input %0d priority %0d count %0d, CREDITS is %0d",
                           name, i, credit.prio, credit.count, model.active.credits[k]));
      model.owed[k] = 0;
    end else begin
      if (!model.enable[i]) bm_error($sformatf("%s: credit increment to disabled input %0d", name, i));
      for (int s = 0; s < expect_set[i].size(); s++)
        if (expect_set[i][s] == credit.prio)
          bm_error($sformatf("%s: credit increment to input %0d priority %0d ahead of its set",
                             name, i, credit.prio));
      if (credit.count == 0 || int'(credit.count) > model.owed[k])
        bm_error($sformatf("%s: credit_tx of input %0d priority %0d returns %0d, %0d are owed", name,
                           i, credit.prio, credit.count, model.owed[k]));
      else model.owed[k] -= credit.count;
    end
    source[i].credit_taken(credit, cycle);
  endfunction

  // -------------------------------------------------------------------------
  // Registers written
  // -------------------------------------------------------------------------

  function void register_written(logic [12:0] addr, logic [31:0] data);
    logic [NUM_INPUT_MAX-1:0] rising;
    if (addr >= 13'h100 && addr < 13'h700) begin
      void'(model.staged.write(addr, data));
      return;
    end
    case (addr)
      REG_INPUT_ENABLE: begin
        for (int i = 0; i < cfg.num_input; i++) if (!data[i]) source[i].await_sets();
        rising = model.set_enable(data[NUM_INPUT_MAX-1:0]);
        for (int i = 0; i < cfg.num_input; i++)
          if (rising[i] && model.active.credit_mode[i]) expect_sets(i);
      end
      REG_IRQ_ENABLE: model.irq_enable = data[2:0];
      REG_IRQ_STATUS: model.irq_status &= ~data[2:0];
      REG_LOG_POP: if (model.log.size() > 0) void'(model.log.pop_front());
      REG_CMD: begin
        if (command_busy || vif.init_done !== 1'b1) return;
        command_busy = 1;
        command_bits = '0;
        case (data[7:0])
          BCMD_CONFIG_APPLY: begin
            command_bits = model.config_apply();
            command_status = cs_bm_model::status_of(command_bits);
            if (command_bits == 0) begin
              for (int i = 0; i < cfg.num_input; i++)
                for (int p = 0; p < cfg.num_prio; p++)
                  source[i].credit_limit[p] = model.active.credits[8*i+p];
              // The switch comes up to 256 cycles later, and an XOFF that
              // new levels raise has no latency bound
              note_xoff();
              for (int i = 0; i < NUM_INPUT_MAX; i++)
                for (int p = 0; p < NUM_PRIO_MAX; p++) xoff_due[i][p] = 0;
            end
          end
          BCMD_SOFT_RESET: begin
            command_status = BST_OK;
            soft_pending = 1;
          end
          default: command_status = BST_BAD_CMD;
        endcase
      end
      default: ;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Watchdog
  // -------------------------------------------------------------------------

  function bit work_pending();
    for (int i = 0; i < cfg.num_input; i++) if (!source[i].idle()) return 1;
    for (int q = 0; q < NUM_QUEUE_MAX; q++)
      if (model.queue[q].size() > 0 && !model.frozen[q] && !port[q/8].hold) return 1;
    return 0;
  endfunction

  function void check_watchdog();
    if (watchdog_fired) return;
    if (watchdog_limit == 0 || !work_pending()) begin
      last_progress = cycle;
      return;
    end
    if (cycle > last_progress + watchdog_limit) begin
      watchdog_fired = 1;
      $display("%s: watchdog: no cell taken or sent for %0d cycles while cells wait (cycle %0d)",
               name, watchdog_limit, cycle);
      ->watchdog_event;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------

  // Reset rises just after a rising edge, so work queued meanwhile goes in
  // the first cycle after it
  task reset(int unsigned cycles = 5);
    @(negedge vif.clk);
    vif.rst_n = 0;
    in_reset = 1;
    for (int i = 0; i < NUM_INPUT_MAX; i++) source[i].reset();
    for (int p = 0; p < NUM_PORT_MAX; p++) port[p].reset();
    axi.reset();
    model.reset();
    cellmem.reset();
    clear();
    repeat (cycles) @(posedge vif.clk);
    #0.5;
    vif.rst_n = 1;
    in_reset = 0;
  endtask

  task wait_init_done(longint unsigned limit = 64);
    longint unsigned start = cycle;
    while (vif.init_done !== 1'b1) begin
      @(sampled);
      if (cycle - start > limit) begin
        bm_error($sformatf("%s: init_done still low %0d cycles after reset", name, limit));
        return;
      end
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(sampled);
  endtask

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  function cs_bm_send packet(int unsigned input_idx, int unsigned prio, int unsigned port,
                             int unsigned length, longint unsigned at = 0);
    cs_bm_send item = new(prio, port, length);
    item.id = ++packet_serial;
    item.at = at;
    source[input_idx].push(item);
    return item;
  endfunction

  function void send(int unsigned input_idx, int unsigned prio, int unsigned port,
                     int unsigned length, longint unsigned at = 0);
    void'(packet(input_idx, prio, port, length, at));
  endfunction

  function void pfc_rx(int unsigned p, logic [NUM_PRIO_MAX-1:0] enable, int unsigned quanta,
                       longint unsigned at = 0);
    cs_bm_pfc_t frame;
    frame.class_enable = enable;
    for (int q = 0; q < NUM_PRIO_MAX; q++) frame.pause_time[q] = QUANTA_W'(quanta);
    pfc_rx_queue[p].push_back('{at, frame});
  endfunction

  function void hold_ports(bit on);
    for (int p = 0; p < NUM_PORT_MAX; p++) port[p].hold = on;
  endfunction

  function bit sources_idle();
    for (int i = 0; i < cfg.num_input; i++) if (!source[i].idle()) return 0;
    return 1;
  endfunction

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------

  task write(logic [12:0] addr, logic [31:0] data, output logic [1:0] resp, input bit at_once = 0);
    cs_bm_axi_txn txn = new(1, addr, data);
    axi.submit(txn, at_once);
    while (!txn.done) @(sampled);
    resp = txn.resp;
  endtask

  task read(logic [12:0] addr, output logic [31:0] data, output logic [1:0] resp,
            input bit at_once = 0);
    cs_bm_axi_txn txn = new(0, addr, '0);
    axi.submit(txn, at_once);
    while (!txn.done) @(sampled);
    data = txn.data;
    resp = txn.resp;
  endtask

  task write_ok(logic [12:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != RESP_OKAY)
      bm_error($sformatf("%s: write of 0x%08h to 0x%03h answered %0d", name, data, addr, resp));
  endtask

  task read_ok(logic [12:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY) bm_error($sformatf("%s: read of 0x%03h answered %0d", name, addr, resp));
  endtask

  task read_check(logic [12:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                  string what = "");
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (expected & mask))
      bm_error($sformatf("%s: register 0x%04h %s read 0x%08h, expected 0x%08h (mask 0x%08h)", name,
                         addr, what, data, expected, mask));
  endtask

  // Read a register the model predicts, with the block at rest
  task check_register(logic [12:0] addr);
    bit known;
    logic [31:0] expected;
    logic [31:0] data;
    int unsigned slack;
    model.settle();
    expected = model.expect_read(addr, known);
    if (!known) return;
    slack = model.read_slack(addr);
    if (slack == 0) begin
      read_check(addr, expected, '1);
      return;
    end
    read_ok(addr, data);
    if (longint'(data) + slack < longint'(expected) || longint'(data) > longint'(expected) + slack)
      bm_error($sformatf("%s: register 0x%04h read 0x%08h, expected 0x%08h within %0d", name, addr,
                         data, expected, slack));
  endtask

  // The staged set as a whole: every field of the model's set
  task write_set(cs_bm_set s);
    write_ok(REG_T_H, s.t_h);
    write_ok(REG_T_H_N, s.t_h_n);
    write_ok(REG_HYST_POOL, s.hyst_pool);
    write_ok(REG_HYST_INPUT, s.hyst_input);
    write_ok(REG_HEADROOM_MIN, s.headroom_min);
    write_ok(REG_PAUSE_QUANTA, s.pause_quanta);
    write_ok(REG_REFRESH_NS, s.refresh_ns);
    for (int i = 0; i < cfg.num_input; i++)
      write_ok(REG_INPUT_MODE + 13'(4 * i), {16'd0, s.lossless[i], 7'd0, s.credit_mode[i]});
    for (int p = 0; p < cfg.num_port; p++) write_ok(REG_PORT_QUANTUM + 13'(4 * p), s.port_quantum[p]);
    for (int i = 0; i < cfg.num_input; i++)
      for (int p = 0; p < cfg.num_prio; p++) begin
        logic [12:0] k4 = 13'(4 * (8 * i + p));
        if (s.reserved[8*i+p] != model.staged.reserved[8*i+p]) write_ok(REG_MIN + k4, s.reserved[8*i+p]);
        if (s.headroom[8*i+p] != model.staged.headroom[8*i+p])
          write_ok(REG_HEADROOM + k4, s.headroom[8*i+p]);
        if (s.credits[8*i+p] != model.staged.credits[8*i+p])
          write_ok(REG_CREDITS + k4, s.credits[8*i+p]);
        if (s.xoff[8*i+p] != model.staged.xoff[8*i+p]) write_ok(REG_XOFF + k4, s.xoff[8*i+p]);
        if (s.xon[8*i+p] != model.staged.xon[8*i+p]) write_ok(REG_XON + k4, s.xon[8*i+p]);
      end
  endtask

  // Write a command, wait for it to complete and check its status
  task command(cs_bm_cmd_e code, output logic [31:0] status);
    longint unsigned start;
    logic [31:0] data;
    bit busy_before = command_busy;
    write_ok(REG_CMD, 32'(code));
    if (busy_before) bm_error($sformatf("%s: command %0d written while one is busy", name, code));
    start = cycle;
    do begin
      read_ok(REG_CMD_STATUS, data);
      if (cycle - start > 400) begin
        bm_error($sformatf("%s: command %0d still busy after 400 cycles", name, code));
        break;
      end
    end while (data[8]);
    if (code == BCMD_CONFIG_APPLY && cycle - start > 256 + 40)
      bm_error($sformatf("%s: CONFIG_APPLY took %0d cycles", name, cycle - start));
    command_busy = 0;
    status = data;
    if (data[7:0] != command_status)
      bm_error($sformatf("%s: command %0d: status %0d, expected %s", name, code, data[7:0],
                         command_status.name()));
    if (code == BCMD_CONFIG_APPLY && data[21:16] != command_bits)
      bm_error($sformatf("%s: CONFIG_APPLY check bits 0x%02h, expected 0x%02h", name, data[21:16],
                         command_bits));
  endtask

  task apply(cs_bm_set s, bit must_pass = 1);
    logic [31:0] status;
    write_set(s);
    command(BCMD_CONFIG_APPLY, status);
    if (must_pass && status[7:0] != BST_OK)
      bm_error($sformatf("%s: CONFIG_APPLY of the test's set gave status %0d", name, status[7:0]));
  endtask

  task set_enable(logic [NUM_INPUT_MAX-1:0] value);
    write_ok(REG_INPUT_ENABLE, 32'(value));
  endtask

  task soft_reset();
    logic [31:0] status;
    command(BCMD_SOFT_RESET, status);
  endtask

  // -------------------------------------------------------------------------
  // Rest and final checks
  // -------------------------------------------------------------------------

  function bit quiet();
    if (!sources_idle() || !axi.idle()) return 0;
    for (int i = 0; i < cfg.num_input; i++) begin
      if (presented[i].size() > 0 || expect_set[i].size() > 0) return 0;
      if (vif.pfc_tx_valid[i] || vif.credit_tx_valid[i]) return 0;
      if (source[i].channel_credits != cfg.in_depth) return 0;
      if (source[i].credit_due.size() != 0 || source[i].pfc_due.size() != 0) return 0;
    end
    for (int q = 0; q < NUM_QUEUE_MAX; q++) if (model.queue[q].size() > 0 && !model.frozen[q]) return 0;
    for (int p = 0; p < cfg.num_port; p++) if (port[p].held > 0 && !port[p].hold) return 0;
    return 1;
  endfunction

  function string why_not_quiet();
    string text = "";
    for (int i = 0; i < cfg.num_input; i++) begin
      if (!source[i].idle())
        text = {text, $sformatf(" input %0d has %0d packets left", i, source[i].backlog())};
      if (presented[i].size() > 0) text = {text, $sformatf(" input %0d waits for enq_rsp", i)};
      if (source[i].channel_credits != cfg.in_depth)
        text = {text, $sformatf(" input %0d holds %0d cell credits", i, source[i].channel_credits)};
      if (expect_set[i].size() > 0) text = {text, $sformatf(" input %0d waits for its sets", i)};
      if (vif.pfc_tx_valid[i]) text = {text, $sformatf(" pfc_tx %0d up", i)};
      if (vif.credit_tx_valid[i]) text = {text, $sformatf(" credit_tx %0d up", i)};
    end
    for (int q = 0; q < NUM_QUEUE_MAX; q++)
      if (model.queue[q].size() > 0 && !model.frozen[q])
        text = {text, $sformatf(" queue %0d holds %0d packets", q, model.queue[q].size())};
    if (!axi.idle()) text = {text, " a register access open"};
    return text;
  endfunction

  // Occupancy, XOFF and queues of the model, for a stall report
  function string state_text();
    string text;
    model.settle();
    text = $sformatf("%s: pool %0d of %0d;", name, model.acct.pool, model.active.t_h);
    for (int i = 0; i < cfg.num_input; i++)
      if (model.acct.in_shared[i] != 0 || model.acct.xoff_vector(i) != 0 || !source[i].idle())
        text = {text, $sformatf(" input %0d shared %0d XOFF 0x%02h backlog %0d credits %0d;", i,
                                model.acct.in_shared[i], model.acct.xoff_vector(i),
                                source[i].backlog(), source[i].channel_credits)};
    for (int q = 0; q < NUM_QUEUE_MAX; q++)
      if (model.queue[q].size() != 0)
        text = {text, $sformatf(" queue %0d: %0d packets, %0d cells;", q, model.queue[q].size(),
                                model.queue_cells[q])};
    for (int p = 0; p < cfg.num_port; p++)
      if (port[p].held != 0 || port_credits[p] == 0)
        text = {text, $sformatf(" port %0d FIFO %0d credits %0d;", p, port[p].held, port_credits[p])};
    return text;
  endfunction

  task drain(longint unsigned limit = 200_000, int unsigned margin = 40);
    longint unsigned start = cycle;
    do begin
      @(sampled);
      if (cycle - start > limit) begin
        bm_error({name, ": drain did not finish:", why_not_quiet()});
        return;
      end
    end while (!quiet());
    wait_cycles(margin);
    model.settle();
  endtask

  // At rest: occupancy, queues, credits owed, the last PFC state, every
  // counter and the error log against the model
  task final_check(bit registers = 1);
    model.settle();
    if (cellmem.stored() != model.frozen_cells)
      bm_error($sformatf("%s: %0d cells still stored at rest, the model has %0d in frozen queues",
                         name, cellmem.stored(), model.frozen_cells));
    for (int k = 0; k < NUM_QUEUE_MAX; k++)
      if (model.owed[k] != 0)
        bm_error($sformatf("%s: %0d credits of input %0d priority %0d never returned", name,
                           model.owed[k], k / 8, k % 8));
    for (int i = 0; i < cfg.num_input; i++) begin
      logic [NUM_PRIO_MAX-1:0] now = model.acct.xoff_vector(i);
      if (pfc_taken_count[i] > 0 && pfc_taken_vector[i] != now)
        bm_error($sformatf("%s: input %0d last sent XOFF 0x%02h, its state is 0x%02h", name, i,
                           pfc_taken_vector[i], now));
      if (model.active.credit_mode[i] && model.enable[i])
        for (int p = 0; p < cfg.num_prio; p++)
          if (source[i].credits[p] != int'(model.active.credits[8*i+p]))
            bm_error($sformatf("%s: the sender of input %0d holds %0d credits of priority %0d at rest, CREDITS is %0d",
                               name, i, source[i].credits[p], p, model.active.credits[8*i+p]));
    end
    if (registers) begin
      check_counters();
      check_log();
    end
  endtask

  task check_counters();
    logic [12:0] bases[$];
    logic [12:0] registers[$];
    bases = '{REG_ADMITTED, REG_DROPPED, REG_XOFF_COUNT, REG_HEADROOM_PEAK, REG_OCCUPANCY,
              REG_SHARED_USE, REG_HEADROOM_USE};
    registers = '{REG_ID, REG_SIZES, REG_CELLS, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                  REG_INPUT_ENABLE, REG_SHARED_SIZE, REG_POOL_USE, REG_FROZEN_LO, REG_FROZEN_HI,
                  REG_LOG_LEVEL, REG_LOG_DROPPED, REG_SBE_LINK, REG_SBE_PKT, REG_SBE_FREE,
                  REG_DBE_LINK, REG_DBE_PKT, REG_DBE_FREE, REG_LOST_CELLS};
    foreach (bases[b])
      for (int i = 0; i < cfg.num_input; i++)
        for (int p = 0; p < cfg.num_prio; p++) check_register(bases[b] + 13'(4 * (8 * i + p)));
    for (int q = 0; q < cfg.num_port; q++)
      for (int p = 0; p < cfg.num_prio; p++) begin
        check_register(REG_QUEUE_CELLS + 13'(4 * (8 * q + p)));
        check_register(REG_QUEUE_PACKETS + 13'(4 * (8 * q + p)));
      end
    for (int i = 0; i < cfg.num_input; i++) begin
      check_register(REG_INPUT_SHARED + 13'(4 * i));
      check_register(REG_HEADROOM_OVF + 13'(4 * i));
      check_register(REG_CREDIT_VIOL + 13'(4 * i));
      check_register(REG_MALFORMED + 13'(4 * i));
      check_register(REG_DISABLED_DROPS + 13'(4 * i));
    end
    foreach (registers[r]) check_register(registers[r]);
    if (vif.irq !== |(model.irq_status & model.irq_enable))
      bm_error($sformatf("%s: irq_o %0d, IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h in the model", name,
                         vif.irq, model.irq_status, model.irq_enable));
  endtask

  // Pop every log entry and compare it with the model's
  task check_log();
    logic [31:0] info;
    logic [31:0] mask;
    logic [31:0] data;
    logic [31:0] data_mask;
    logic [31:0] expected;
    int unsigned entries = model.log.size();
    read_check(REG_LOG_LEVEL, entries, '1, "LOG_LEVEL");
    for (int e = 0; e <= entries; e++) begin
      read_ok(REG_LOG_INFO, info);
      model.log_follow(info);
      expected = model.log_info(mask, data, data_mask);
      if (debug) begin
        logic [31:0] seen;
        read_ok(REG_LOG_INFO, seen);
        $display("%s: log entry %0d: LOG_INFO 0x%08h, the model has 0x%08h", name, e, seen, expected);
      end
      read_check(REG_LOG_INFO, expected, mask, $sformatf("LOG_INFO of entry %0d", e));
      if (data_mask != 0 && e < entries)
        read_check(REG_LOG_DATA, data, data_mask, $sformatf("LOG_DATA of entry %0d", e));
      if (e < entries) write_ok(REG_LOG_POP, 32'h1);
    end
  endtask

  // Every register of the staged and active sets
  task check_sets();
    for (logic [12:0] addr = 13'h100; addr < 13'h700; addr += 4) check_register(addr);
    for (logic [12:0] addr = 13'h900; addr < 13'hF00; addr += 4) check_register(addr);
  endtask

endclass
