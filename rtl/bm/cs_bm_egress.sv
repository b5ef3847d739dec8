// Egress scheduler: port credits, pause, strict priority within a port and
// round robin among the ports. In each cycle at most one port steps its walk
// in the queue unit, either sending its loaded cell or loading the next
// packet, and a sent cell leaves on deq from a register in the next cycle.
module cs_bm_egress
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input  logic                                           clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                           soft_reset_i,
    input  logic                                           init_done_i,
    input  logic        [ NUM_PORT_MAX-1:0][QUANTUM_W-1:0] quantum_i,
    // Ports
    input  logic        [ CFG.num_port-1:0]                port_credit_i,
    input  logic        [ CFG.num_port-1:0]                pfc_rx_valid_i,
    input  cs_bm_pfc_t  [ CFG.num_port-1:0]                pfc_rx_i,
    input  logic        [          T_W-1:0]                t_ns_i,
    // Queue unit
    input  logic        [NUM_QUEUE_MAX-1:0]                queue_ready_i,
    // Entries past the configured ports are unused below the full size.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_walk_t [ NUM_PORT_MAX-1:0]                walk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ NUM_PORT_MAX-1:0]                step_o,
    output cs_bm_pick_t [ NUM_PORT_MAX-1:0]                pick_o,
    input  cs_bm_deq_t                                     cell_i,
    input  logic        [      INPUT_W-1:0]                cell_input_i,
    // Cells out
    output logic                                           deq_valid_o,
    output cs_bm_deq_t                                     deq_o,
    output logic                                           free_valid_o,
    output cs_bm_free_t                                    free_o
);

  localparam int unsigned NP = CFG.num_port;
  localparam int unsigned NQ = CFG.num_prio;
  localparam int unsigned CREDIT_W = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_PORT_MAX-1:0][NUM_PRIO_MAX-1:0] paused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            run;
  logic       [          NP-1:0]                   eligible;
  logic       [          NP-1:0]                   send;
  logic       [        2*NP-1:0]                   rotated;
  logic       [        2*NP-1:0]                   first;
  logic       [          NP-1:0]                   grant;
  logic       [          NP-1:0]                   later_q;
  logic       [    CREDIT_W-1:0]                   credit_q    [NP];
  logic                                            deq_valid_q;
  cs_bm_deq_t                                      deq_q;
  logic       [     INPUT_W-1:0]                   deq_input_q;
  logic                                            withdrawn;

  cs_bm_pause #(
      .CFG(CFG)
  ) u_pause (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quantum_i     (quantum_i),
      .pfc_rx_valid_i(pfc_rx_valid_i),
      .pfc_rx_i      (pfc_rx_i),
      .t_ns_i        (t_ns_i),
      .paused_o      (paused)
  );

  assign run = init_done_i && !soft_reset_i;

  // Choice within each port. A loaded packet whose sop has not gone starts
  // only while its queue is unpaused and no higher queue may start, and
  // otherwise the port loads the best queue in its place.
  for (genvar p = 0; p < NP; p++) begin : g_port
    logic [    NQ-1:0] startable;
    logic              higher;
    logic              best_valid;
    logic [PRIO_W-1:0] best_prio;
    logic              loaded_paused;
    logic              start_ok;

    always_comb begin
      for (int r = 0; r < NQ; r++) begin
        startable[r] = queue_ready_i[queue_of(PORT_W'(p), PRIO_W'(r))] && !paused[p][r] &&
            !(walk_i[p].loaded && walk_i[p].prio_hot[r]);
      end
    end

    always_comb begin
      best_prio = '0;
      for (int r = 0; r < NQ; r++) begin
        if (startable[r]) best_prio = PRIO_W'(r);
      end
    end

    // The loaded queue's pause and the test for a higher startable queue
    // read the walk's decoded priority, which is valid while it is loaded.
    assign best_valid = |startable;
    assign higher = |(startable & walk_i[p].prio_above[NQ-1:0]);
    assign loaded_paused = |(paused[p][NQ-1:0] & walk_i[p].prio_hot[NQ-1:0]);
    assign start_ok = !loaded_paused && !higher;
    assign send[p] = walk_i[p].loaded && (!walk_i[p].sop || start_ok);
    assign eligible[p] = run && walk_i[p].ready && credit_q[p] != '0 && (send[p] || best_valid);

    assign pick_o[p] = '{
            send: send[p],
            best_valid: best_valid,
            best_prio: best_prio,
            loaded_paused: loaded_paused
        };
  end

  if (NP < NUM_PORT_MAX) begin : g_no_port
    assign pick_o[NUM_PORT_MAX-1:NP] = '0;
    assign step_o[NUM_PORT_MAX-1:NP] = '0;
  end

  // Round robin among eligible ports, starting after the last grant. The
  // ports after it are searched first as the low half of one word, so that
  // the grant is a single lowest-bit search.
  assign rotated = {eligible, eligible & later_q};

  always_comb begin
    for (int bit_index = 0; bit_index < 2 * NP; bit_index++) begin
      first[bit_index] = rotated[bit_index]
          && !(|(rotated & (((2 * NP)'(1) << bit_index) - (2 * NP)'(1))));
    end
  end

  assign grant = first[NP-1:0] | first[2*NP-1:NP];
  assign step_o[NP-1:0] = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_q <= '0;
    end else if (soft_reset_i) begin
      later_q <= '0;
    end else if (grant != '0) begin
      for (int p = 0; p < NP; p++) begin
        later_q[p] <= |(grant & ((NP'(1) << p) - NP'(1)));
      end
    end
  end

  // Cells out. A cell stepped just before init_done falls is withdrawn and
  // its credit given back, because no deq may leave while init_done is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_valid_q <= 1'b0;
    end else begin
      deq_valid_q <= |(grant & send);
    end
  end

  always_ff @(posedge clk_i) begin
    deq_q       <= cell_i;
    deq_input_q <= cell_input_i;
  end

  assign withdrawn = deq_valid_q && !init_done_i;
  assign deq_valid_o = deq_valid_q && init_done_i;
  assign deq_o = deq_q;
  assign free_valid_o = deq_valid_o;
  assign free_o = '{addr: deq_q.addr, input_idx: deq_input_q, prio: deq_q.prio};

  // Port credits, kept through a soft reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NP; p++) begin
        credit_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        credit_q[p] <= credit_q[p] + CREDIT_W'(port_credit_i[p])
            - CREDIT_W'(grant[p] && send[p])
            + CREDIT_W'(withdrawn && deq_q.port == PORT_W'(p));
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NP-1:0] open_q;
  logic [PRIO_W-1:0] open_prio_q[NP];

  // Packet of each port on deq
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (soft_reset_i) begin
      open_q <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        if (deq_valid_o && deq_o.port == PORT_W'(p)) begin
          open_q[p]      <= !deq_o.eop;
          open_prio_q[p] <= deq_o.prio;
        end
      end
    end
  end

  one_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("more than one port granted");

  deq_init_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deq_valid_o |-> init_done_i)
  else $error("deq while init_done is low");

  if (NP < NUM_PORT_MAX) begin : g_deq_port_check
    deq_port_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deq_valid_o |-> deq_o.port < PORT_W'(NP))
    else $error("deq to port %0d", deq_o.port);
  end

  for (genvar p = 0; p < NP; p++) begin : g_port_check
    credit_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant[p] && send[p] |-> credit_q[p] != '0)
    else $error("port %0d sent a cell without a credit", p);

    credit_limit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_credit_i[p] && credit_q[p] == '1 |-> grant[p] && send[p])
    else $error("port %0d returned more than %0d credits", p, 2 ** CREDIT_W - 1);

    start_unpaused_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[p] && send[p] && walk_i[p].sop |-> !paused[p][walk_i[p].prio])
    else $error("port %0d started a packet of paused priority %0d", p, walk_i[p].prio);

    port_spacing_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_o && deq_o.port == PORT_W'(p) |=> !(deq_valid_o && deq_o.port == PORT_W'(p)))
    else $error("port %0d sent in two cycles in a row", p);

    packet_start_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_o && deq_o.port == PORT_W'(p) |-> deq_o.sop == !open_q[p])
    else $error("port %0d: sop %0d inside or outside a packet", p, deq_o.sop);

    packet_prio_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_valid_o && deq_o.port == PORT_W'(p) && open_q[p] |-> deq_o.prio == open_prio_q[p])
    else $error("port %0d mixed the cells of two priorities", p);
  end
`endif

endmodule
