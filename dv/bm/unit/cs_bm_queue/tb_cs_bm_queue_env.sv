// Queue unit and egress scheduler at one size, between a model of the ingress
// (address allocation, cell link writes and appends) and models of the ports,
// their credits and their PFC frames. Every queue is modelled as a list of
// packets, and every cell on deq is checked against it.
module tb_cs_bm_queue_env
  import cs_bm_pkg::*;
  import tb_cs_bm_queue_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    parameter string NAME = "default",
    // RAM errors are planted in the register file models, so only where the
    // link RAMs are macros
    parameter bit INJECT = 1'b0,
    parameter bit MEASURE = 1'b0,
    parameter int PHASE_CYCLES = 5000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int NI = CFG.num_input;
  localparam int NP = CFG.num_port;
  localparam int NQ = CFG.num_prio;
  localparam int NC = CFG.num_cell;
  localparam int TILE_WORDS = 128;
  localparam int LINK_BANKS = (NC + TILE_WORDS - 1) / TILE_WORDS;
  localparam int APPEND_LAG = 2;
  localparam int START_LATENCY = 4;
  // A queue released by t_ns reaching its pause's end, or by a frame, takes
  // part in the choice of every sop on deq from this many cycles later
  localparam int RELEASE_LATENCY = 4;
  localparam int MAX_BAD_LOG = 10;

  // Device under test
  logic                                         rst_n;
  logic                                         soft_reset;
  logic                                         init_done;
  logic                                         link_wr_valid;
  cs_bm_link_wr_t                               link_wr;
  logic                                         append_valid;
  cs_bm_pkt_t                                   append;
  logic                [ NUM_PORT_MAX-1:0][7:0] quantum;
  logic                [           NP-1:0]      port_credit;
  logic                [           NP-1:0]      pfc_rx_valid;
  cs_bm_pfc_t          [           NP-1:0]      pfc_rx;
  logic                [          T_W-1:0]      t_ns;

  logic                [ NUM_PORT_MAX-1:0]      step;
  cs_bm_pick_t         [ NUM_PORT_MAX-1:0]      pick;
  cs_bm_walk_t         [ NUM_PORT_MAX-1:0]      walk;
  logic                [NUM_QUEUE_MAX-1:0]      queue_ready;
  cs_bm_deq_t                                   step_cell;
  logic                [      INPUT_W-1:0]      step_cell_input;

  logic                                         deq_valid;
  cs_bm_deq_t                                   deq;
  logic                                         free_valid;
  cs_bm_free_t                                  free;
  cs_bm_queue_status_t                          status;
  logic                                         err_valid;
  cs_bm_err_t                                   err;
  logic                [              1:0]      sbe;

  cs_bm_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_reset_i     (soft_reset),
      .link_wr_valid_i  (link_wr_valid),
      .link_wr_i        (link_wr),
      .append_valid_i   (append_valid),
      .append_i         (append),
      .step_i           (step),
      .pick_i           (pick),
      .walk_o           (walk),
      .queue_ready_o    (queue_ready),
      .cell_o           (step_cell),
      .cell_input_o     (step_cell_input),
      .queue_status_o   (status),
      .queue_err_valid_o(err_valid),
      .queue_err_o      (err),
      .queue_sbe_o      (sbe)
  );

  cs_bm_egress #(
      .CFG(CFG)
  ) u_egress (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .soft_reset_i  (soft_reset),
      .init_done_i   (init_done),
      .quantum_i     (quantum),
      .port_credit_i (port_credit),
      .pfc_rx_valid_i(pfc_rx_valid),
      .pfc_rx_i      (pfc_rx),
      .t_ns_i        (t_ns),
      .queue_ready_i (queue_ready),
      .walk_i        (walk),
      .step_o        (step),
      .pick_o        (pick),
      .cell_i        (step_cell),
      .cell_input_i  (step_cell_input),
      .deq_valid_o   (deq_valid),
      .deq_o         (deq),
      .free_valid_o  (free_valid),
      .free_o        (free)
  );

  // Bench state
  longint                 cycle;
  int                     errors;

  // Queues as the model sees them: packets appended and not yet started
  packet_c                queue_model     [NP*NQ]   [$];
  bit                     frozen          [NP*NQ];
  // Cells of cut packets that stay counted in their frozen queue
  int                     stranded        [NP*NQ];
  packet_c                open_packet     [   NP];
  int                     open_index      [   NP];
  longint                 last_deq        [   NP];

  // Port credits: held as the scheduler sees them, and returns to come
  int                     credits         [   NP];
  bit                     pulse_one       [   NP];
  bit                     pulse_two       [   NP];
  longint                 credit_due      [   NP]   [$];
  int                     credit_delay;

  // Ingress
  bit                     ingress_on;
  int                     ingress_rate;
  int                     ingress_input;
  int                     size_mode;
  int                     port_mask;
  int                     link_lag;
  int                     ahead           [   NI];
  packet_c                building        [   NI];
  int                     free_pool       [    $];
  int                     recycle_addr    [    $];
  longint                 recycle_cycle   [    $];
  cs_bm_link_wr_t         link_line       [longint];
  packet_c                append_line     [longint];

  // Pause frames: the cycle and end time of each transfer per queue
  bit                     pause_on;
  int                     pause_rate;
  longint                 pause_cycle     [NP*NQ]   [$];
  longint unsigned        pause_end       [NP*NQ]   [$];
  int                     t_jump_rate;
  int                     t_step;
  longint unsigned        t_seen          [    8];
  int                     release_probes;

  // Checks and figures
  bit                     strict_check;
  bit                     latency_check;
  int                     latency_max;
  int                     latency_count;
  bit                     expect_err;
  cs_bm_err_t             expected_err;
  int                     sbe_seen        [    2];
  int                     sbe_expected    [    2];
  int                     injected        [    4];
  int                     freezes;
  int                     cells_sent;
  int                     packets_sent;
  int                     forwarded_reads;
  int                     captured_appends[   NP];
  int                     reselects;
  longint                 window_first;
  longint                 window_last;
  int                     window_cells;
  int                     window_ports;

  // Planted RAM errors, applied between clock edges
  event                   flip_link_event;
  event                   flip_pkt_event;
  int                     flip_addr;
  logic            [63:0] flip_mask;

  if (INJECT) begin : g_inject
    for (genvar bank = 0; bank < LINK_BANKS; bank++) begin : g_bank
      always @(flip_link_event) begin
        if (flip_addr / TILE_WORDS == bank) begin
          u_queue.u_link_ram.g_macro.g_bank[bank].g_slice[0].u_regfile.memory[flip_addr % TILE_WORDS]
              ^= flip_mask;
        end
      end

      always @(flip_pkt_event) begin
        if (flip_addr / TILE_WORDS == bank) begin
          u_queue.u_pkt_ram.g_macro.g_bank[bank].g_slice[0].u_regfile.memory[flip_addr % TILE_WORDS]
              ^= flip_mask;
        end
      end
    end
  end

  // Packets appended behind a loaded packet and taken straight into its walk
  for (genvar p = 0; p < NP; p++) begin : g_capture
    always @(posedge clk_i) begin
      if (rst_n && (u_queue.g_port[p].hold_capture
          || (step[p] && u_queue.g_port[p].load_capture))) begin
        captured_appends[p]++;
      end
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_BAD_LOG) $error("%s cycle %0d: %s", NAME, cycle, message);
  endfunction

  function automatic int queue_index(input int port, input int prio);
    return port * NQ + prio;
  endfunction

  function automatic logic [63:0] bit_mask(input int width, input int count);
    logic [63:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(width-1)] = 1'b1;
    return mask;
  endfunction

  // Ingress model
  function automatic packet_c new_packet(input int input_idx);
    packet_c packet;
    int      full;
    int      choice;
    packet = new();
    packet.input_idx = input_idx;
    do packet.port = $urandom_range(NP - 1); while (!port_mask[packet.port]);
    packet.prio = $urandom_range(NQ - 1);
    case (size_mode)
      1: packet.length = $urandom_range(CFG.max_len, MIN_LEN);
      2: packet.length = $urandom_range(2 * CELL_BYTES, CELL_BYTES + 1);
      3: packet.length = $urandom_range(CELL_BYTES, MIN_LEN);
      default: begin
        choice = $urandom_range(9);
        if (choice < 4) packet.length = $urandom_range(CELL_BYTES, MIN_LEN);
        else if (choice < 7) packet.length = $urandom_range(8 * CELL_BYTES, CELL_BYTES + 1);
        else packet.length = $urandom_range(CFG.max_len, MIN_LEN);
      end
    endcase
    full = (packet.length + CELL_BYTES - 1) / CELL_BYTES;
    packet.cells = full;
    packet.bad = 1'b0;
    if (size_mode == 0 && $urandom_range(19) == 0) begin
      // Cut short or run long: stored cells only, appended as bad
      packet.bad   = 1'b1;
      packet.cells = $urandom_range(full, 1);
    end
    return packet;
  endfunction

  function automatic void take_cell(input int input_idx);
    packet_c packet;
    int      addr;
    if (building[input_idx] == null) building[input_idx] = new_packet(input_idx);
    packet = building[input_idx];
    addr = ahead[input_idx];
    ahead[input_idx] = free_pool.pop_front();
    packet.addrs.push_back(addr);
    link_line[cycle+link_lag] = '{addr: ADDR_W'(addr), next: ADDR_W'(ahead[input_idx])};
    if (packet.addrs.size() == packet.cells) begin
      append_line[cycle+APPEND_LAG] = packet;
      building[input_idx] = null;
    end
  endfunction

  function automatic void restart_ingress();
    free_pool.delete();
    recycle_addr.delete();
    recycle_cycle.delete();
    link_line.delete();
    append_line.delete();
    for (int addr = 0; addr < NC; addr++) free_pool.push_back(addr);
    free_pool.shuffle();
    for (int i = 0; i < NI; i++) begin
      ahead[i]    = free_pool.pop_front();
      building[i] = null;
    end
  endfunction

  // Inputs of one cycle
  task automatic drive();
    int     input_idx;
    longint due;

    while (recycle_cycle.size() != 0 && recycle_cycle[0] <= cycle) begin
      free_pool.push_back(recycle_addr.pop_front());
      void'(recycle_cycle.pop_front());
    end

    // Off, the ingress still completes the packets it has started
    if (init_done && free_pool.size() > 0 && $urandom_range(99) < ingress_rate) begin
      input_idx = (ingress_input >= 0) ? ingress_input : $urandom_range(NI - 1);
      if (ingress_on || building[input_idx] != null) take_cell(input_idx);
    end

    link_wr_valid = link_line.exists(cycle);
    link_wr = link_wr_valid ? link_line[cycle] : '0;
    if (link_wr_valid) link_line.delete(cycle);

    append_valid = append_line.exists(cycle);
    append = '0;
    if (append_valid) begin
      packet_c packet;
      packet = append_line[cycle];
      append_line.delete(cycle);
      packet.append_cycle = cycle;
      append.input_idx = INPUT_W'(packet.input_idx);
      append.port = PORT_W'(packet.port);
      append.prio = PRIO_W'(packet.prio);
      append.first = ADDR_W'(packet.addrs[0]);
      append.cells = CELLS_W'(packet.cells);
      append.length = LEN_W'(packet.length);
      append.bad = packet.bad;
      queue_model[queue_index(packet.port, packet.prio)].push_back(packet);
    end

    for (int p = 0; p < NP; p++) begin
      port_credit[p] = credit_due[p].size() != 0 && credit_due[p][0] <= cycle;
      if (port_credit[p]) due = credit_due[p].pop_front();
    end

    if (t_jump_rate != 0 && $urandom_range(999) < t_jump_rate) t_ns += 64'd100_000;
    else if (t_step >= 0) t_ns += 64'(t_step);
    else t_ns += 64'($urandom_range(3));
    t_seen[cycle%8] = t_ns;

    pfc_rx_valid = '0;
    pfc_rx = '0;
    if (pause_on) begin
      for (int p = 0; p < NP; p++) begin
        if ($urandom_range(999) < pause_rate) begin
          pfc_rx_valid[p] = 1'b1;
          pfc_rx[p].class_enable = NUM_PRIO_MAX'($urandom());
          for (int r = 0; r < NUM_PRIO_MAX; r++) begin
            int choice;
            choice = $urandom_range(9);
            if (choice < 2) pfc_rx[p].pause_time[r] = '0;
            else if (choice < 8) pfc_rx[p].pause_time[r] = QUANTA_W'($urandom_range(40, 1));
            else pfc_rx[p].pause_time[r] = QUANTA_W'($urandom_range(1500, 1));
          end
          for (int r = 0; r < NQ; r++) begin
            if (pfc_rx[p].class_enable[r]) record_pause(p, r, pfc_rx[p].pause_time[r]);
          end
        end
      end
    end
  endtask

  function automatic void record_pause(input int port, input int prio, input int quanta);
    int q;
    q = queue_index(port, prio);
    pause_cycle[q].push_back(cycle);
    pause_end[q].push_back(t_ns + 64'(quanta) * 64'(quantum[port]));
    while (pause_cycle[q].size() > 8) begin
      void'(pause_cycle[q].pop_front());
      void'(pause_end[q].pop_front());
    end
  endfunction

  // A packet may start in cycle d unless the newest transfer up to d - 2
  // that enabled its queue ends after t_ns of cycle d.
  function automatic void check_pause(input int q);
    for (int k = pause_cycle[q].size() - 1; k >= 0; k--) begin
      if (pause_cycle[q][k] <= cycle - 2) begin
        if (t_ns < pause_end[q][k]) begin
          fail($sformatf(
               "queue %0d started at t %0d, paused until %0d by the frame of cycle %0d",
               q,
               t_ns,
               pause_end[q][k],
               pause_cycle[q][k]
               ));
        end
        break;
      end
    end
  endfunction

  // Released for certain by the sop in cycle d: no frame since d - 4, and the
  // newest one ended by t_ns of cycle d - 4
  function automatic bit surely_unpaused(input int q);
    int last;
    last = pause_cycle[q].size() - 1;
    if (last < 0) return 1'b1;
    if (pause_cycle[q][last] > cycle - RELEASE_LATENCY) return 1'b0;
    return pause_end[q][last] <= t_seen[(cycle-RELEASE_LATENCY)%8];
  endfunction

  // A higher queue whose head was appended two or more cycles before the
  // sop was visible when the sop was chosen, unless a pause may still have
  // held it.
  function automatic void check_strict(input int port, input int prio);
    for (int r = prio + 1; r < NQ; r++) begin
      int q;
      q = queue_index(port, r);
      if (frozen[q] || queue_model[q].size() == 0 || !surely_unpaused(q)) continue;
      if (queue_model[q][0].append_cycle <= cycle - 2) begin
        fail($sformatf(
             "port %0d started priority %0d over priority %0d appended in cycle %0d",
             port,
             prio,
             r,
             queue_model[q][0].append_cycle
             ));
      end
    end
  endfunction

  // Ports with a packet open or queued
  function automatic int busy_ports();
    int count;
    count = 0;
    for (int p = 0; p < NP; p++) begin
      bit busy;
      busy = open_packet[p] != null;
      for (int r = 0; r < NQ; r++) busy |= queue_model[queue_index(p, r)].size() != 0;
      count += int'(busy);
    end
    return count;
  endfunction

  function automatic int cells_behind(input int q, input packet_c packet, input int index);
    int count;
    count = packet.cells - 1 - index;
    for (int k = 0; k < queue_model[q].size(); k++) begin
      if (queue_model[q][k].append_cycle <= cycle - 2) count += queue_model[q][k].cells;
    end
    return count;
  endfunction

  function automatic void check_deq();
    int      p;
    int      q;
    int      index;
    packet_c packet;
    bit      want_eop;
    bit      want_bad;
    longint  due;

    p = int'(deq.port);
    if (p >= NP) begin
      fail($sformatf("deq to port %0d", p));
      return;
    end
    if (credits[p] == 0) fail($sformatf("port %0d sent without a credit", p));
    else credits[p]--;
    due = cycle + 1 + $urandom_range(credit_delay);
    if (credit_due[p].size() != 0 && credit_due[p][$] > due) due = credit_due[p][$];
    credit_due[p].push_back(due);
    if (last_deq[p] == cycle - 1) fail($sformatf("port %0d sent in two cycles in a row", p));
    last_deq[p] = cycle;

    if (open_packet[p] == null) begin
      q = queue_index(p, int'(deq.prio));
      if (!deq.sop) fail($sformatf("port %0d sent a cell outside a packet", p));
      if (int'(deq.prio) >= NQ) begin
        fail($sformatf("port %0d sent priority %0d", p, deq.prio));
        return;
      end
      if (frozen[q]) fail($sformatf("frozen queue %0d started a packet", q));
      if (queue_model[q].size() == 0) begin
        fail($sformatf("queue %0d started a packet it does not hold", q));
        return;
      end
      packet = queue_model[q].pop_front();
      index  = 0;
      check_pause(q);
      if (strict_check) check_strict(p, int'(deq.prio));
      if (latency_check) begin
        latency_count++;
        if (cycle - packet.append_cycle > latency_max)
          latency_max = int'(cycle - packet.append_cycle);
        if (cycle - packet.append_cycle != START_LATENCY) begin
          fail($sformatf("port %0d sop %0d cycles after its append", p, cycle - packet.append_cycle
               ));
        end
      end
      if (packet.planted == PLANT_PKT_SBE) sbe_expected[1]++;
      packets_sent++;
    end else begin
      packet = open_packet[p];
      index = open_index[p];
      q = queue_index(p, packet.prio);
      if (deq.sop) fail($sformatf("port %0d sop inside a packet", p));
      if (int'(deq.prio) != packet.prio) fail($sformatf("port %0d mixed priorities", p));
    end

    want_eop = index == packet.cells - 1 || index == packet.cut_at;
    want_bad = packet.bad || index == packet.cut_at;
    if (int'(deq.addr) != packet.addrs[index] || deq.eop != want_eop || deq.bad != want_bad
        || int'(deq.length) != (index == 0 ? packet.length : 0)) begin
      fail($sformatf(
           "port %0d cell %0d of %0d: addr %0d eop %0d bad %0d length %0d, want %0d %0d %0d %0d",
           p,
           index,
           packet.cells,
           deq.addr,
           deq.eop,
           deq.bad,
           deq.length,
           packet.addrs[index],
           want_eop,
           want_bad,
           index == 0 ? packet.length : 0
           ));
    end
    if (!free_valid || int'(free.addr) != packet.addrs[index] || int'(free.input_idx) != packet.input_idx
        || free.prio != deq.prio) begin
      fail($sformatf(
           "port %0d free %0d of addr %0d input %0d", p, free_valid, free.addr, free.input_idx));
    end
    if (packet.planted == PLANT_LINK_SBE && index == packet.planted_cell) sbe_expected[0]++;
    cells_sent++;
    if (window_first < 0) window_first = cycle;
    if (busy_ports() >= window_ports) begin
      window_last = cycle;
      window_cells++;
    end
    recycle_addr.push_back(packet.addrs[index]);
    recycle_cycle.push_back(cycle + CFG.free_delay + $urandom_range(3));

    if (want_eop) begin
      open_packet[p] = null;
      if (index == packet.cut_at || packet.pkt_dbe) begin
        expect_err = 1'b1;
        expected_err = '{
            code: index == packet.cut_at ? BERR_LINK_DBE : BERR_PKT_DBE,
            malformed: MAL_NONE,
            where: INPUT_W'(p),
            prio: PRIO_W'(packet.prio),
            addr: ADDR_W'(index == packet.cut_at ? packet.addrs[index] : packet.addrs[0]),
            count: COUNT_W'(cells_behind(q, packet, index))
        };
        frozen[q] = 1'b1;
        stranded[q] += packet.cells - 1 - index;
        freezes++;
      end
    end else begin
      open_packet[p] = packet;
      open_index[p]  = index + 1;
    end
  endfunction

  // Outputs of one cycle
  function automatic void observe();
    for (int p = 0; p < NP; p++) begin
      credits[p] += int'(pulse_two[p]);
      pulse_two[p] = pulse_one[p];
      pulse_one[p] = port_credit[p];
    end

    for (int k = 0; k < 2; k++) sbe_seen[k] += int'(sbe[k]);

    expect_err = 1'b0;
    if (deq_valid) check_deq();
    if (free_valid != deq_valid) fail("free and deq differ");
    if (err_valid != expect_err) begin
      fail($sformatf("queue error %0d, expected %0d", err_valid, expect_err));
    end else if (err_valid && err != expected_err) begin
      fail($sformatf(
           "queue error code %0d port %0d prio %0d addr %0d count %0d, want %0d %0d %0d %0d %0d",
           err.code,
           err.where,
           err.prio,
           err.addr,
           err.count,
           expected_err.code,
           expected_err.where,
           expected_err.prio,
           expected_err.addr,
           expected_err.count
           ));
    end

    if (u_queue.link_rd2_valid && u_queue.link_rd2_forward) forwarded_reads++;
    for (int p = 0; p < NP; p++) begin
      if (step[p] && walk[p].loaded && walk[p].sop && !pick[p].send) reselects++;
    end
  endfunction

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      cycle++;
      drive();
      #1;
      observe();
    end
  endtask

  function automatic bit idle();
    if (link_line.size() != 0 || append_line.size() != 0) return 1'b0;
    for (int i = 0; i < NI; i++) if (building[i] != null) return 1'b0;
    for (int p = 0; p < NP; p++) if (open_packet[p] != null) return 1'b0;
    for (int q = 0; q < NP * NQ; q++) if (!frozen[q] && queue_model[q].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(input string what, input int limit);
    int waited;
    ingress_on = 1'b0;
    waited = 0;
    while (!idle() && waited < limit) begin
      run(1);
      waited++;
    end
    if (!idle()) begin
      for (int p = 0; p < NP; p++) begin
        $display(
            "%s port %0d: walk loaded %0d sop %0d prio %0d ready %0d, credits %0d (bench %0d), open %0d",
            NAME, p, walk[p].loaded, walk[p].sop, walk[p].prio, walk[p].ready,
            u_egress.credit_q[p], credits[p], open_packet[p] != null);
      end
      for (int q = 0; q < NP * NQ; q++) begin
        if (queue_model[q].size() != 0) begin
          $display("%s queue %0d: %0d packets in the model, frozen %0d, ready %0d", NAME, q,
                   queue_model[q].size(), frozen[q], queue_ready[q/NQ*NUM_PRIO_MAX+q%NQ]);
        end
      end
      fail($sformatf("%s: not drained after %0d cycles", what, limit));
    end
    run(10);
  endtask

  // Status and credits against the model once everything has settled
  task automatic check_rest();
    run(40);
    for (int p = 0; p < NP; p++) begin
      if (u_egress.credit_q[p] != 8'(credits[p] + int'(pulse_two[p]))) begin
        fail($sformatf("port %0d holds %0d credits, model %0d", p, u_egress.credit_q[p], credits[p]
             ));
      end
      for (int r = 0; r < NQ; r++) begin
        int q;
        int cells;
        q = queue_index(p, r);
        cells = stranded[q];
        for (int k = 0; k < queue_model[q].size(); k++) cells += queue_model[q][k].cells;
        if (status.cells[p*NUM_PRIO_MAX+r] != COUNT_W'(cells)
            || status.packets[p*NUM_PRIO_MAX+r] != COUNT_W'(queue_model[q].size())
            || status.frozen[p*NUM_PRIO_MAX+r] != frozen[q]) begin
          fail($sformatf(
               "queue %0d.%0d status %0d cells %0d packets frozen %0d, model %0d %0d %0d",
               p,
               r,
               status.cells[p*NUM_PRIO_MAX+r],
               status.packets[p*NUM_PRIO_MAX+r],
               status.frozen[p*NUM_PRIO_MAX+r],
               cells,
               queue_model[q].size(),
               frozen[q]
               ));
        end
      end
    end
  endtask

  // Packets of one to three cells on an idle port with a credit. The two
  // cell packets have the link of their first cell written in the cycle the
  // walk reads it, and in the cycle after.
  task automatic phase_latency();
    int cells[] = '{1, 3, 2, 2};
    int lags [] = '{0, 0, 2, 3};
    latency_check = 1'b1;
    ingress_rate = 100;
    size_mode = 3;
    foreach (cells[k]) begin
      link_lag = APPEND_LAG + lags[k];
      for (int p = 0; p < NP; p += (NP > 1 ? NP - 1 : 1)) begin
        port_mask = 1 << p;
        ingress_input = p % NI;
        ingress_on = 1'b1;
        building[ingress_input] = new_packet(ingress_input);
        building[ingress_input].length = cells[k] * CELL_BYTES;
        building[ingress_input].cells = cells[k];
        run(1);
        while (building[ingress_input] != null) run(1);
        ingress_on = 1'b0;
        drain("latency", 100);
      end
    end
    latency_check = 1'b0;
    link_lag = APPEND_LAG;
    ingress_input = -1;
    port_mask = (1 << NP) - 1;
  endtask

  // Random traffic with the cell link written at each lag around the append
  task automatic phase_random();
    int offsets[] = '{0, -2, 2, 3, 1};
    foreach (offsets[k]) begin
      link_lag = APPEND_LAG + offsets[k];
      size_mode = 0;
      ingress_rate = (k % 2 == 0) ? 100 : 70;
      credit_delay = (k % 2 == 0) ? 12 : 2;
      ingress_on = 1'b1;
      run(PHASE_CYCLES);
      drain("random", 20000);
    end
    link_lag = APPEND_LAG;
  endtask

  task automatic phase_pause();
    for (int p = 0; p < NP; p++) quantum[p] = (p == 1) ? 8'd0 : 8'($urandom_range(255, 1));
    // t_ns crosses a multiple of 2^32 on the way, where the step of the
    // pause timers borrows from the upper bits
    t_ns = {t_ns[T_W-1:32] + 32'd1, 32'hfff0_0000};
    pause_on = 1'b1;
    pause_rate = 40;
    t_jump_rate = 2;
    ingress_rate = 90;
    credit_delay = 4;
    ingress_on = 1'b1;
    run(2 * PHASE_CYCLES);
    pause_on = 1'b0;
    t_jump_rate = 0;
    run(3);
    // Every pause ends
    t_ns += 64'd20_000_000;
    drain("pause", 20000);
  endtask

  // One cycle that may carry a frame for the top queue of a port (quanta 0
  // or more) and the single cell of a packet to that port (prio 0 or more).
  // The cell is taken in this cycle and its packet appended APPEND_LAG cycles
  // later.
  task automatic release_step(input int port, input int prio, input int quanta);
    if (prio >= 0) begin
      ingress_input = port % NI;
      port_mask = 1 << port;
      ingress_on = 1'b1;
      building[ingress_input] = new_packet(ingress_input);
      building[ingress_input].prio = prio;
      building[ingress_input].length = CELL_BYTES;
      building[ingress_input].cells = 1;
      building[ingress_input].bad = 1'b0;
    end
    @(negedge clk_i);
    cycle++;
    drive();
    if (quanta >= 0) begin
      pfc_rx_valid[port] = 1'b1;
      pfc_rx[port].class_enable = NUM_PRIO_MAX'(1) << (NQ - 1);
      pfc_rx[port].pause_time[NQ-1] = QUANTA_W'(quanta);
      record_pause(port, NQ - 1, quanta);
    end
    #1;
    observe();
    if (prio >= 0) begin
      if (building[ingress_input] != null) fail("release: a cell was not taken at once");
      ingress_on = 1'b0;
    end
  endtask

  // The top queue of a port is paused and a packet waits in it. A packet of
  // the bottom queue is appended so that the idle port would start it
  // offset cycles after the pause ends, by its time running out or by a
  // frame with a time of 0. From RELEASE_LATENCY cycles on, the top packet
  // must go first.
  task automatic phase_release();
    int     ports         [$];
    longint frame_cycle;
    longint release_cycle;
    longint cell_cycle;
    ports.push_back(0);
    if (NP > 1) ports.push_back(NP - 1);
    for (int p = 0; p < NP; p++) quantum[p] = 8'd1;
    t_step = 1;
    ingress_rate = 100;
    run(4);
    foreach (ports[k]) begin
      for (int by_frame = 0; by_frame < 2; by_frame++) begin
        for (int offset = -2; offset <= RELEASE_LATENCY + 2; offset++) begin
          // With 1 ns a cycle and 1 ns a quantum, a time of 40 runs out 40
          // cycles after its frame
          release_step(ports[k], -1, by_frame ? 1000 : 40);
          frame_cycle = cycle;
          release_step(ports[k], NQ - 1, -1);
          release_cycle = frame_cycle + 40;
          cell_cycle = release_cycle + offset - START_LATENCY - APPEND_LAG;
          while (cycle < release_cycle + RELEASE_LATENCY + 2) begin
            release_step(ports[k], (cycle + 1 == cell_cycle) ? 0 : -1,
                         (by_frame && cycle + 1 == release_cycle) ? 0 : -1);
          end
          release_probes++;
          drain("release", 2000);
        end
      end
    end
    t_step = -1;
    ingress_input = -1;
    port_mask = (1 << NP) - 1;
  endtask

  // Plant one error in a word that a waiting packet will be read from. The
  // packet is not at the head, so no walk has read it yet, and the packet
  // behind it has been appended, so its packet link word is written.
  task automatic inject(input bit double_allowed);
    int      q;
    int      j;
    int      kind;
    int      k;
    packet_c packet;
    int      candidates[$];

    foreach (queue_model[index]) begin
      if (!frozen[index] && queue_model[index].size() >= 3) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    q = candidates[$urandom_range(candidates.size()-1)];
    j = $urandom_range(queue_model[q].size() - 2, 1);
    packet = queue_model[q][j];
    if (packet.planted != PLANT_NONE || packet.append_cycle > cycle - 4
        || queue_model[q][j+1].append_cycle > cycle - 1) begin
      return;
    end
    kind = $urandom_range(3);
    if (!double_allowed && (kind == PLANT_LINK_DBE || kind == PLANT_PKT_DBE)) kind--;
    if (kind < 2) begin
      if (packet.cells < 2) return;
      k = $urandom_range(packet.cells - 2);
      flip_addr = packet.addrs[k];
      flip_mask = bit_mask(LINK_WORD_W, kind + 1);
      if (kind == PLANT_LINK_DBE) packet.cut_at = k;
      packet.planted_cell = k;
      ->flip_link_event;
    end else begin
      flip_addr = packet.addrs[0];
      flip_mask = bit_mask(PKT_WORD_W, kind - 1);
      if (kind == PLANT_PKT_DBE) packet.pkt_dbe = 1'b1;
      ->flip_pkt_event;
    end
    packet.planted = kind;
    injected[kind]++;
  endtask

  task automatic phase_errors();
    size_mode = 0;
    ingress_rate = 80;
    // Slow ports, so that queues hold several packets
    credit_delay = 60;
    ingress_on = 1'b1;
    for (int n = 0; n < 2 * PHASE_CYCLES; n++) begin
      @(negedge clk_i);
      cycle++;
      drive();
      // At most a dozen queues are frozen, so traffic goes on in the rest
      if (n % 53 == 0) inject(injected[PLANT_LINK_DBE] + injected[PLANT_PKT_DBE] < 12);
      #1;
      observe();
    end
    drain("errors", 40000);
    if (sbe_seen[0] < sbe_expected[0] || sbe_seen[1] < sbe_expected[1]) begin
      fail($sformatf(
           "single-bit errors seen %0d %0d, planted and read %0d %0d",
           sbe_seen[0],
           sbe_seen[1],
           sbe_expected[0],
           sbe_expected[1]
           ));
    end
    check_rest();
  endtask

  // One cycle of soft reset with init_done falling, and the model cleared
  task automatic soft_reset_pulse();
    @(negedge clk_i);
    cycle++;
    soft_reset = 1'b1;
    init_done  = 1'b0;
    ingress_on = 1'b0;
    drive();
    #1;
    observe();
    @(negedge clk_i);
    cycle++;
    soft_reset = 1'b0;
    for (int q = 0; q < NP * NQ; q++) begin
      queue_model[q].delete();
      frozen[q]   = 1'b0;
      stranded[q] = 0;
    end
    for (int p = 0; p < NP; p++) open_packet[p] = null;
    restart_ingress();
    drive();
    #1;
    observe();
  endtask

  // Soft reset under traffic: queues and walks clear, credits and pauses stay
  task automatic phase_soft_reset();
    size_mode = 0;
    ingress_rate = 100;
    credit_delay = 3;
    ingress_on = 1'b1;
    run(PHASE_CYCLES / 2 + $urandom_range(50));
    soft_reset_pulse();
    run(CFG.free_delay + 4);
    init_done  = 1'b1;
    ingress_on = 1'b1;
    run(PHASE_CYCLES / 2);
    drain("after soft reset", 20000);
  endtask

  // The last packet link word read before a soft reset has a single-bit
  // error. The RAM still holds that word on its output after the reset, which
  // drops the reads in flight, so no error may be reported until the next read.
  task automatic phase_reset_after_sbe();
    int      q;
    int      sbe_before;
    packet_c packet;

    // Three one-cell packets wait in queue 0.0 behind a pause
    q = queue_index(0, 0);
    port_mask = 1;
    ingress_input = 0;
    ingress_rate = 100;
    quantum[0] = 8'd255;
    @(negedge clk_i);
    cycle++;
    drive();
    pfc_rx_valid[0] = 1'b1;
    pfc_rx[0].class_enable = '1;
    pfc_rx[0].pause_time = '1;
    for (int r = 0; r < NQ; r++) record_pause(0, r, 16'hffff);
    #1;
    observe();
    repeat (3) begin
      ingress_on = 1'b1;
      building[0] = new_packet(0);
      building[0].prio = 0;
      building[0].length = CELL_BYTES;
      building[0].cells = 1;
      building[0].bad = 1'b0;
      run(1);
      ingress_on = 1'b0;
    end
    run(APPEND_LAG + 4);
    if (queue_model[q].size() != 3) begin
      fail($sformatf("reset after an error: %0d packets queued, not 3", queue_model[q].size()));
      return;
    end

    // The middle packet's word is the last one the walk reads
    packet = queue_model[q][1];
    flip_addr = packet.addrs[0];
    flip_mask = bit_mask(PKT_WORD_W, 1);
    packet.planted = PLANT_PKT_SBE;
    injected[PLANT_PKT_SBE]++;
    ->flip_pkt_event;

    sbe_before = sbe_seen[1];
    @(negedge clk_i);
    cycle++;
    drive();
    pfc_rx_valid[0] = 1'b1;
    pfc_rx[0].class_enable = '1;
    pfc_rx[0].pause_time = '0;
    for (int r = 0; r < NQ; r++) record_pause(0, r, 0);
    #1;
    observe();
    drain("reset after an error", 2000);
    if (sbe_seen[1] == sbe_before) fail("reset after an error: the planted error was not reported");

    sbe_before = sbe_seen[1];
    soft_reset_pulse();
    run(CFG.free_delay + 4);
    if (sbe_seen[1] != sbe_before) begin
      fail($sformatf("%0d packet link errors reported after a soft reset with no read",
                     sbe_seen[1] - sbe_before));
    end
    init_done = 1'b1;
    ingress_input = -1;
    port_mask = (1 << NP) - 1;
  endtask

  // Queues filled behind a pause, then released: the drain rate of the ports
  // while at least two of them (or the one) still have cells
  task automatic measure(input string what, input int mask, input int mode, input int cells);
    int     sent;
    int     sent_before;
    real    rate;
    longint start;
    port_mask = mask;
    size_mode = mode;
    credit_delay = 0;
    window_ports = ($countones(mask) > 1) ? 2 : 1;
    for (int p = 0; p < NP; p++) quantum[p] = 8'd255;
    @(negedge clk_i);
    cycle++;
    drive();
    for (int p = 0; p < NP; p++) begin
      if (mask[p]) begin
        pfc_rx_valid[p] = 1'b1;
        pfc_rx[p].class_enable = '1;
        for (int r = 0; r < NUM_PRIO_MAX; r++) pfc_rx[p].pause_time[r] = '1;
        for (int r = 0; r < NQ; r++) record_pause(p, r, 16'hffff);
      end
    end
    #1;
    observe();
    ingress_rate = 100;
    ingress_on = 1'b1;
    start = cycle;
    while (int'(cycle - start) < 4 * cells) begin
      int queued;
      queued = 0;
      for (int q = 0; q < NP * NQ; q++) begin
        for (int k = 0; k < queue_model[q].size(); k++) queued += queue_model[q][k].cells;
      end
      if (queued >= cells) break;
      run(1);
    end
    ingress_on = 1'b0;
    run(8);
    window_first = -1;
    window_cells = 0;
    sent_before  = cells_sent;
    @(negedge clk_i);
    cycle++;
    drive();
    for (int p = 0; p < NP; p++) begin
      if (mask[p]) begin
        pfc_rx_valid[p] = 1'b1;
        pfc_rx[p].class_enable = '1;
        pfc_rx[p].pause_time = '0;
        for (int r = 0; r < NQ; r++) record_pause(p, r, 0);
      end
    end
    #1;
    observe();
    drain(what, 40000);
    sent = window_cells;
    rate = real'(sent) / real'(window_last - window_first + 1);
    $display("%s throughput, %s: %0d cells in %0d cycles, %.3f cells per cycle (%0d cells in all)",
             NAME, what, sent, window_last - window_first + 1, rate, cells_sent - sent_before);
    port_mask = (1 << NP) - 1;
  endtask

  task automatic phase_throughput();
    strict_check = 1'b0;
    measure("every port, sizes 64 to 9216 bytes", (1 << NP) - 1, 1, 6000);
    if (real'(window_cells) / real'(window_last - window_first + 1) < 0.99)
      fail("every port below 0.99");
    measure("two ports, 129 to 256 bytes", 3, 2, 3000);
    if (real'(window_cells) / real'(window_last - window_first + 1) < 0.99)
      fail("two ports below 0.99");
    measure("two ports, 64 to 128 bytes", 3, 3, 3000);
    if (real'(window_cells) / real'(window_last - window_first + 1) < 0.99)
      fail("two ports below 0.99");
    measure("one port, sizes 64 to 9216 bytes", 1, 1, 3000);
    if (real'(window_cells) / real'(window_last - window_first + 1) < 0.495)
      fail("one port below 0.495");
    measure("one port, 64 to 128 bytes", 1, 3, 2000);
    if (real'(window_cells) / real'(window_last - window_first + 1) < 0.495)
      fail("one port below 0.495");
    strict_check = 1'b1;
  endtask

  initial begin
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    soft_reset = 1'b0;
    init_done = 1'b0;
    link_wr_valid = 1'b0;
    link_wr = '0;
    append_valid = 1'b0;
    append = '0;
    port_credit = '0;
    pfc_rx_valid = '0;
    pfc_rx = '0;
    t_ns = 64'd1000;
    for (int p = 0; p < NUM_PORT_MAX; p++) quantum[p] = 8'd6;
    ingress_on = 1'b0;
    ingress_rate = 100;
    ingress_input = -1;
    size_mode = 0;
    port_mask = (1 << NP) - 1;
    link_lag = APPEND_LAG;
    pause_on = 1'b0;
    pause_rate = 0;
    t_jump_rate = 0;
    t_step = -1;
    release_probes = 0;
    foreach (t_seen[k]) t_seen[k] = '0;
    strict_check = 1'b1;
    latency_check = 1'b0;
    latency_max = 0;
    latency_count = 0;
    reselects = 0;
    forwarded_reads = 0;
    freezes = 0;
    cells_sent = 0;
    packets_sent = 0;
    for (int k = 0; k < 2; k++) begin
      sbe_seen[k] = 0;
      sbe_expected[k] = 0;
    end
    for (int k = 0; k < 4; k++) injected[k] = 0;
    for (int p = 0; p < NP; p++) captured_appends[p] = 0;
    credit_delay = 2;
    window_first = -1;
    window_ports = 1;
    for (int p = 0; p < NP; p++) begin
      open_packet[p] = null;
      credits[p] = 0;
      pulse_one[p] = 1'b0;
      pulse_two[p] = 1'b0;
      last_deq[p] = -10;
    end
    restart_ingress();
    foreach (stranded[q]) stranded[q] = 0;

    repeat (3) @(posedge clk_i);
    #2 rst_n = 1'b1;
    run(CFG.free_delay);
    init_done = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int k = 1; k <= 4; k++) credit_due[p].push_back(cycle + k);
    end
    run(10);

    phase_latency();
    phase_random();
    phase_pause();
    phase_release();
    if (INJECT) phase_errors();
    phase_soft_reset();
    if (INJECT) phase_reset_after_sbe();
    if (MEASURE) phase_throughput();
    drain("end", 20000);
    check_rest();

    $display("%s: %0d cells and %0d packets checked, %0d errors", NAME, cells_sent, packets_sent,
             errors);
    $display("%s: start latency %0d cycles after the append (%0d probes)", NAME, latency_max,
             latency_count);
    $display("%s: %0d link reads forwarded, %0d appends taken into a walk, %0d reselects", NAME,
             forwarded_reads, captured_appends.sum(), reselects);
    $display("%s: %0d pause releases probed", NAME, release_probes);
    $display("%s: planted link SBE %0d, link DBE %0d, packet SBE %0d, packet DBE %0d", NAME,
             injected[0], injected[1], injected[2], injected[3]);
    $display("%s: %0d queues frozen, SBE seen %0d and %0d, at least %0d and %0d expected", NAME,
             freezes, sbe_seen[0], sbe_seen[1], sbe_expected[0], sbe_expected[1]);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
