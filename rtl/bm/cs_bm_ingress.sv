// Input cell queues, the input arbiter and the packet state of every input.
// A cell is taken from its queue in stage 0, classified against its input's
// packet state in stage 1 and settled in stage 2, where the accounting decides
// a sop, a stored cell gets its address and writes its link, and the answer,
// the append and the events are registered. Stage 1 does not wait for the
// decision on a packet's sop: it prepares the outcome of a cell for a stored
// and for a dropped packet, and stage 2 picks one. The queues and the arbiter
// of stage 0 are in cs_bm_ingress_arb. A stored packet whose input sends no
// cell for stall_cycles cycles is ended by a stall operation, which takes a
// slot of stage 0 and runs down stages 1 and 2 without a cell
// (cs_bm_ingress_stall).
module cs_bm_ingress
  import cs_bm_pkg::*;
  import cs_bm_ingress_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    parameter type cell_t = cs_bm_cell_t,
    parameter type enq_rsp_t = cs_bm_enq_rsp_t
) (
    input logic clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic soft_reset_i,
    input logic init_done_i,
    input logic [NUM_INPUT_MAX-1:0] input_enable_i,
    input logic [NUM_INPUT_MAX-1:0] credit_mode_i,

    input  logic  [CFG.num_input-1:0] cell_valid_i,
    input  cell_t [CFG.num_input-1:0] cell_i,
    output logic  [CFG.num_input-1:0] cell_credit_o,

    output logic     enq_rsp_valid_o,
    output enq_rsp_t enq_rsp_o,

    input  logic              free_ready_i,
    input  logic [ADDR_W-1:0] free_addr_i,
    output logic              free_take_o,

    // Accounting: the cell taken, then the target of the next operation and
    // its release, then the operation
    output cs_bm_admit_t                  take_o,
    output logic            [INPUT_W-1:0] target_input_o,
    output logic            [ PRIO_W-1:0] target_prio_o,
    output logic            [CELLS_W-1:0] release_cells_o,
    output logic                          op_admit_o,
    output logic                          op_release_o,
    input  cs_bm_decision_t               decision_i,

    output logic           link_wr_valid_o,
    output cs_bm_link_wr_t link_wr_o,
    output logic           append_valid_o,
    output cs_bm_pkt_t     append_o,

    output logic              in_event_valid_o,
    output cs_bm_in_event_t   in_event_o,
    output logic              credit_ret_valid_o,
    output cs_bm_credit_ret_t credit_ret_o,
    output logic              err_valid_o,
    output cs_bm_err_t        err_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned DEPTH = CFG.in_depth;
  localparam int unsigned INPUT_IDX_W = (NUM_INPUT > 1) ? $clog2(NUM_INPUT) : 1;
  localparam int unsigned LOAD_W = $clog2(NUM_INPUT + 1);

  typedef struct packed {
    logic              sop;
    logic              eop;
    logic [PRIO_W-1:0] prio;
    logic [PORT_W-1:0] port;
    logic [LEN_W-1:0]  length;
  } cell_fields_t;

  typedef struct packed {
    logic               flush;
    logic [INPUT_W-1:0] input_idx;
    cell_fields_t       cell_fields;
    logic               credit_input;
    logic               depends;
    outcome_t           stored_outcome;
    outcome_t           dropped_outcome;
    logic [PORT_W-1:0]  packet_port;
    logic [PRIO_W-1:0]  packet_prio;
    logic [LEN_W-1:0]   packet_length;
  } stage2_t;

  // An index keeps the bits that the configured size needs, and the range
  // assertions check the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INPUT_IDX_W-1:0] input_index(input logic [INPUT_W-1:0] value);
    return INPUT_IDX_W'(value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Stage 0: queues, credits and the arbiter
  // ---------------------------------------------------------------------------

  logic                           take;
  logic         [    INPUT_W-1:0] winner;
  logic         [INPUT_IDX_W-1:0] winner_idx;
  cell_t                          head;
  logic                           loaded_q;
  cell_fields_t                   head_fields;
  logic         [    CELLS_W-1:0] head_cells;
  logic                           stall_hold;
  logic                           stall_fire;
  logic         [    INPUT_W-1:0] stall_input;
  cell_fields_t                   stall_fields;
  logic                           stage1_stall_q;
  logic         [  NUM_INPUT-1:0] open_packet;
  logic         [  NUM_INPUT-1:0] queue_empty;

  cs_bm_ingress_arb #(
      .CFG   (CFG),
      .cell_t(cell_t)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_reset_i (soft_reset_i),
      .init_done_i  (init_done_i),
      .loaded_i     (loaded_q),
      .hold_i       (stall_hold),
      .cell_valid_i (cell_valid_i),
      .cell_i       (cell_i),
      .cell_credit_o(cell_credit_o),
      .take_o       (take),
      .winner_o     (winner),
      .head_o       (head),
      .empty_o      (queue_empty)
  );

  assign winner_idx = input_index(winner);
  assign head_cells = cells_of(head_fields.length);
  assign head_fields.sop = head.sop;
  assign head_fields.eop = head.eop;
  assign head_fields.prio = head.prio;
  assign head_fields.port = head.port;
  assign head_fields.length = head.length;

  // Stage 1 register
  logic                       stage1_valid_q;
  logic         [INPUT_W-1:0] stage1_input_q;
  logic         [CELLS_W-1:0] stage1_cells_q;
  cell_fields_t               stage1_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage1_input_q <= winner;
      stage1_cell_q  <= head_fields;
      stage1_cells_q <= head_cells;
    end else if (stall_fire) begin
      stage1_input_q <= stall_input;
      stage1_cell_q  <= stall_fields;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: classification
  // ---------------------------------------------------------------------------

  phase_e                         phase_q         [NUM_INPUT];
  logic                           skip_credit_q   [NUM_INPUT];
  logic         [     PORT_W-1:0] packet_port_q   [NUM_INPUT];
  logic         [     PRIO_W-1:0] packet_prio_q   [NUM_INPUT];
  logic         [      LEN_W-1:0] packet_length_q [NUM_INPUT];
  logic         [    CELLS_W-1:0] packet_cells_q  [NUM_INPUT];
  logic         [    CELLS_W-1:0] seen_q          [NUM_INPUT];
  logic                           stored_q        [NUM_INPUT];

  logic         [INPUT_IDX_W-1:0] in1;
  cell_fields_t                   cell1;
  logic                           enabled;
  logic                           length_bad;
  logic                           index_bad;
  logic         [    CELLS_W-1:0] cells1;
  phase_e                         phase1;
  logic         [    CELLS_W-1:0] packet_cells1;
  logic         [     PRIO_W-1:0] packet_prio1;
  logic         [    CELLS_W-1:0] seen1;
  logic         [    CELLS_W-1:0] position1;
  logic                           beyond1;
  outcome_t                       stored_outcome;
  outcome_t                       dropped_outcome;
  next_t                          stored_next;
  next_t                          dropped_next;
  // The phase is read from next1, and start and advance from stored_next.
  /* verilator lint_off UNUSEDSIGNAL */
  next_t                          next1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           packet_stored1;

  assign in1 = input_index(stage1_input_q);
  assign cell1 = stage1_cell_q;
  assign enabled = input_enable_i[stage1_input_q];
  assign length_bad = (cell1.length < LEN_W'(MIN_LEN)) || (cell1.length > LEN_W'(CFG.max_len));
  assign index_bad = (int'(cell1.port) >= int'(CFG.num_port))
      || (int'(cell1.prio) >= int'(CFG.num_prio));
  assign cells1 = stage1_cells_q;
  assign phase1 = phase_q[in1];
  assign packet_cells1 = packet_cells_q[in1];
  assign packet_prio1 = packet_prio_q[in1];
  assign seen1 = seen_q[in1];
  assign position1 = seen1 + 1'b1;
  assign beyond1 = (seen1 >= packet_cells1);

  always_comb begin
    case (phase1)
      PH_SKIP: begin
        between_packets(cell1.sop, cell1.eop, enabled, length_bad, index_bad, cells1, 1'b1,
                        skip_credit_q[in1], stored_outcome, stored_next);
        dropped_outcome = stored_outcome;
        dropped_next = stored_next;
      end
      PH_PACKET: begin
        if (beyond1) begin
          between_packets(cell1.sop, cell1.eop, enabled, length_bad, index_bad, cells1, 1'b1, 1'b1,
                          stored_outcome, stored_next);
        end else begin
          inside_stored(cell1.sop, cell1.eop, packet_cells1, seen1, position1, stored_outcome,
                        stored_next);
        end
        inside_dropped(cell1.sop, cell1.eop, dropped_outcome, dropped_next);
      end
      default: begin
        between_packets(cell1.sop, cell1.eop, enabled, length_bad, index_bad, cells1, 1'b0, 1'b0,
                        stored_outcome, stored_next);
        dropped_outcome = stored_outcome;
        dropped_next = stored_next;
      end
    endcase

    if (stage1_stall_q) begin
      stalled_stored(packet_cells1, seen1, stored_outcome, stored_next);
      dropped_outcome = stored_outcome;
      dropped_next = stored_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 register and the operation for the accounting
  // ---------------------------------------------------------------------------

  logic                       stage2_valid_q;
  stage2_t                    stage2_q;
  logic     [INPUT_IDX_W-1:0] in2;
  // The cells of a release leave from stage 1, with the target.
  /* verilator lint_off UNUSEDSIGNAL */
  outcome_t                   outcome2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       live2;
  logic                       admit_op;
  logic                       admitted;
  logic                       stored2;
  logic                       stage2_stall_q;

  assign in2 = input_index(stage2_q.input_idx);
  assign outcome2 = (stage2_q.depends && !stored_q[in2]) ? stage2_q.dropped_outcome :
      stage2_q.stored_outcome;
  assign live2 = (stage2_valid_q || stage2_stall_q) && !stage2_q.flush && !soft_reset_i;
  assign admit_op = live2 && (outcome2.action == ACT_ADMIT);
  assign admitted = admit_op && decision_i.admit;
  assign stored2 = live2 && ((outcome2.action == ACT_STORE) || admitted);

  // The stored status of the packet in stage 1 comes from the decision when
  // its sop is in stage 2 now. Only the state update waits for it.
  assign packet_stored1 = (admit_op && (in2 == in1)) ? decision_i.admit : stored_q[in1];
  assign next1 = ((phase1 == PH_PACKET) && !packet_stored1) ? dropped_next : stored_next;

  // A release targets the packet's priority, an admission the cell's. We
  // form the target of the cell taken in stage 0 from its input's state as
  // stage 1 leaves it, and register it.
  logic               same_as_stage1;
  logic               winner_inside_now;
  logic [ PRIO_W-1:0] target_if_stored;
  logic [ PRIO_W-1:0] target_if_dropped;
  logic [ PRIO_W-1:0] target_prio_now;
  logic [ PRIO_W-1:0] target_prio_next;
  logic [INPUT_W-1:0] target_input_q;
  logic [ PRIO_W-1:0] target_prio_q;

  assign same_as_stage1 = (stage1_valid_q || stage1_stall_q) && (in1 == winner_idx);

  // Input state as it stands, and as stage 1 writes it in this cycle
  assign winner_inside_now = (phase_q[winner_idx] == PH_PACKET)
      && (seen_q[winner_idx] < packet_cells_q[winner_idx]);
  assign target_prio_now = winner_inside_now ? packet_prio_q[winner_idx] : head_fields.prio;

  // The target after the stage-1 cell is formed for a stored and for a
  // dropped packet, and the late decision only picks one.
  assign target_if_stored = target_after(
      stored_next.phase,
      stored_next.start,
      stored_next.advance,
      head_fields.prio,
      cells1,
      cell1.prio,
      position1,
      packet_cells1,
      packet_prio1,
      beyond1
  );
  assign target_if_dropped = target_after(
      dropped_next.phase,
      dropped_next.start,
      dropped_next.advance,
      head_fields.prio,
      cells1,
      cell1.prio,
      position1,
      packet_cells1,
      packet_prio1,
      beyond1
  );
  assign target_prio_next = !same_as_stage1 ? target_prio_now :
      (((phase1 == PH_PACKET) && !packet_stored1) ? target_if_dropped : target_if_stored);

  always_ff @(posedge clk_i) begin
    if (take) begin
      target_input_q <= winner;
      target_prio_q  <= target_prio_next;
    end else if (stall_fire) begin
      target_input_q <= stall_input;
      target_prio_q  <= stall_fields.prio;
    end
  end

  assign target_input_o = target_input_q;
  assign target_prio_o = target_prio_q;

  // The cell taken now, for the accounting's admission checks a cycle later
  assign take_o.input_idx = winner;
  assign take_o.prio = head_fields.prio;
  assign take_o.cells = head_cells;

  // A sop cut at once sends its admission and its release together, and the
  // accounting drops the release with the sop. The cells of a release go out
  // with the target, a cycle ahead of the operation.
  assign op_admit_o = admit_op;
  assign op_release_o = live2 && outcome2.release_rest;
  assign release_cells_o = stored_outcome.release_cells;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_stall_q <= 1'b0;
    end else begin
      stage2_stall_q <= stage1_stall_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_q.flush <= soft_reset_i;
    stage2_q.input_idx <= stage1_input_q;
    stage2_q.cell_fields <= cell1;
    stage2_q.credit_input <= credit_mode_i[stage1_input_q];
    stage2_q.depends <= (phase1 == PH_PACKET);
    stage2_q.stored_outcome <= stored_outcome;
    stage2_q.dropped_outcome <= dropped_outcome;
    stage2_q.packet_port <= packet_port_q[in1];
    stage2_q.packet_prio <= packet_prio1;
    stage2_q.packet_length <= packet_length_q[in1];
  end

  // ---------------------------------------------------------------------------
  // Per-input packet state
  // ---------------------------------------------------------------------------

  // The address ahead and the first address of each input follow a store
  // or an admission a cycle late, from took_q and kept_q, because the
  // decision arrives late in stage 2. They are read through ahead and first,
  // which hold the effect of the cycle before.
  logic [   ADDR_W-1:0] ahead_q      [NUM_INPUT];
  logic [   ADDR_W-1:0] first_q      [NUM_INPUT];
  logic [   ADDR_W-1:0] ahead        [NUM_INPUT];
  logic [   ADDR_W-1:0] first        [NUM_INPUT];
  logic [   ADDR_W-1:0] taken_addr_q;
  logic [NUM_INPUT-1:0] took_q;
  logic [NUM_INPUT-1:0] kept_q;
  logic [   LOAD_W-1:0] load_count_q;
  logic                 load_take;

  // Each input gets its first address from the free list after reset and
  // after a soft reset, one input a cycle, while init_done is still low.
  assign load_take   = !loaded_q && free_ready_i && !soft_reset_i;
  assign free_take_o = stored2 || load_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q <= '0;
      loaded_q <= 1'b0;
    end else if (soft_reset_i) begin
      load_count_q <= '0;
      loaded_q <= 1'b0;
    end else if (load_take) begin
      load_count_q <= load_count_q + 1'b1;
      loaded_q <= (load_count_q == LOAD_W'(NUM_INPUT - 1));
    end
  end

  logic [NUM_INPUT-1:0] settled;

  always_ff @(posedge clk_i) begin
    taken_addr_q <= free_addr_i;
  end

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_state
    logic stage1_here;
    logic stage2_here;

    assign stage1_here = (stage1_valid_q || stage1_stall_q) && (in1 == INPUT_IDX_W'(i));
    assign stage2_here = (in2 == INPUT_IDX_W'(i));

    // The packet state is read as it stands. A stall asks stall_cycles
    // cycles after the input's last take, when no operation of the input is
    // left in stages 1 and 2, and the assertions check that.
    assign open_packet[i] = (phase_q[i] == PH_PACKET) && stored_q[i]
        && (seen_q[i] < packet_cells_q[i]);
    assign settled[i] = !stage1_here && !((stage2_valid_q || stage2_stall_q) && stage2_here);

    assign ahead[i] = took_q[i] ? taken_addr_q : ahead_q[i];
    assign first[i] = kept_q[i] ? ahead_q[i] : first_q[i];

    // A pending update lands even in a soft reset, as the registers it
    // writes have no reset.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        took_q[i] <= 1'b0;
        kept_q[i] <= 1'b0;
      end else begin
        took_q[i] <= stored2 && stage2_here;
        kept_q[i] <= admitted && stage2_here;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[i] <= PH_IDLE;
        skip_credit_q[i] <= 1'b0;
        stored_q[i] <= 1'b0;
      end else if (soft_reset_i) begin
        phase_q[i] <= PH_SKIP;
        skip_credit_q[i] <= 1'b0;
        stored_q[i] <= 1'b0;
      end else begin
        if (stage1_here) begin
          phase_q[i] <= next1.phase;
          skip_credit_q[i] <= next1.skip_credit;
        end
        if (admit_op && stage2_here) begin
          stored_q[i] <= decision_i.admit;
        end
      end
    end

    // The packet fields and the cells seen follow the outcome for a stored
    // packet, so that the decision on a sop in stage 2 does not reach their
    // enables. Nothing reads them inside a dropped packet, and the next sop
    // writes them again.
    always_ff @(posedge clk_i) begin
      if (stage1_here && stored_next.start) begin
        packet_port_q[i] <= cell1.port;
        packet_prio_q[i] <= cell1.prio;
        packet_length_q[i] <= cell1.length;
        packet_cells_q[i] <= cells1;
        seen_q[i] <= CELLS_W'(1);
      end else if (stage1_here && stored_next.advance) begin
        seen_q[i] <= position1;
      end
      if (kept_q[i]) begin
        first_q[i] <= ahead_q[i];
      end
      if (took_q[i]) begin
        ahead_q[i] <= taken_addr_q;
      end else if (load_take && (load_count_q == LOAD_W'(i))) begin
        ahead_q[i] <= free_addr_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stall operations
  // ---------------------------------------------------------------------------

  logic [INPUT_IDX_W-1:0] stall_idx;

  cs_bm_ingress_stall #(
      .CFG(CFG)
  ) u_stall (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_reset_i(soft_reset_i),
      .take_i      (take),
      .winner_i    (winner),
      .empty_i     (queue_empty),
      .open_i      (open_packet),
      .hold_o      (stall_hold),
      .fire_o      (stall_fire),
      .fire_input_o(stall_input)
  );

  // A stall operation carries its packet's fields in place of a cell.
  assign stall_idx = input_index(stall_input);
  assign stall_fields.sop = 1'b0;
  assign stall_fields.eop = 1'b0;
  assign stall_fields.prio = packet_prio_q[stall_idx];
  assign stall_fields.port = packet_port_q[stall_idx];
  assign stall_fields.length = packet_length_q[stall_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_stall_q <= 1'b0;
    end else begin
      stage1_stall_q <= stall_fire;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 outputs
  // ---------------------------------------------------------------------------

  logic            append_valid;
  cs_bm_pkt_t      append;
  logic            event_valid;
  cs_bm_in_event_t in_event;
  logic            err_valid;
  cs_bm_err_t      err;
  logic            credit_back;

  always_comb begin
    append = '0;
    append.input_idx = stage2_q.input_idx;
    append.cells = outcome2.append_cells;
    append.bad = outcome2.bad;
    if (outcome2.action == ACT_ADMIT) begin
      append_valid  = admitted && outcome2.append;
      append.port   = stage2_q.cell_fields.port;
      append.prio   = stage2_q.cell_fields.prio;
      append.first  = ahead[in2];
      append.length = stage2_q.cell_fields.length;
    end else begin
      append_valid  = live2 && outcome2.append;
      append.port   = stage2_q.packet_port;
      append.prio   = stage2_q.packet_prio;
      append.first  = first[in2];
      append.length = stage2_q.packet_length;
    end
  end

  // An admitted sop that is also its packet's last cell can be cut or
  // overlong at once, and then carries its malformed kind with IEV_ADMIT.
  always_comb begin
    in_event = '0;
    in_event.input_idx = stage2_q.input_idx;
    in_event.prio = stage2_q.cell_fields.prio;
    err = '0;
    err.where = stage2_q.input_idx;
    err.prio = stage2_q.cell_fields.prio;
    err.code = BERR_NONE;
    if (outcome2.action == ACT_ADMIT) begin
      event_valid = admit_op;
      in_event.kind = decision_i.kind;
      in_event.malformed = admitted ? outcome2.malformed : MAL_NONE;
      if (admitted && (outcome2.malformed != MAL_NONE)) begin
        err.code = BERR_MALFORMED;
      end else if (admit_op && (decision_i.kind == IEV_HEADROOM)) begin
        err.code = BERR_HEADROOM;
      end else if (admit_op && (decision_i.kind == IEV_CREDIT)) begin
        err.code = BERR_CREDIT;
      end
    end else begin
      event_valid = live2 && (outcome2.event_kind != IEV_NONE);
      in_event.kind = outcome2.event_kind;
      in_event.malformed = outcome2.malformed;
      if (live2 && (outcome2.malformed != MAL_NONE)) begin
        err.code = BERR_MALFORMED;
      end
    end
    err.malformed = in_event.malformed;
    err_valid = (err.code != BERR_NONE);
  end

  assign credit_back = live2 && (outcome2.action == ACT_DISCARD) && outcome2.credit_back
      && stage2_q.credit_input && (int'(stage2_q.cell_fields.prio) < int'(CFG.num_prio));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_rsp_valid_o <= 1'b0;
      link_wr_valid_o <= 1'b0;
      append_valid_o <= 1'b0;
      in_event_valid_o <= 1'b0;
      err_valid_o <= 1'b0;
      credit_ret_valid_o <= 1'b0;
    end else begin
      enq_rsp_valid_o <= stage2_valid_q;
      link_wr_valid_o <= stored2;
      append_valid_o <= append_valid;
      in_event_valid_o <= event_valid;
      err_valid_o <= err_valid;
      credit_ret_valid_o <= credit_back;
    end
  end

  always_ff @(posedge clk_i) begin
    enq_rsp_o.input_idx <= stage2_q.input_idx;
    enq_rsp_o.addr <= stored2 ? ahead[in2] : '0;
    enq_rsp_o.drop <= !stored2;
    link_wr_o.addr <= ahead[in2];
    link_wr_o.next <= free_addr_i;
    append_o <= append;
    in_event_o <= in_event;
    err_o <= err;
    credit_ret_o.input_idx <= stage2_q.input_idx;
    credit_ret_o.prio <= stage2_q.cell_fields.prio;
  end

  // Assertions
`ifndef SYNTHESIS
  if (NUM_INPUT > NUM_INPUT_MAX || DEPTH < 1) begin : g_size_check
    $error("cs_bm_ingress: num_input or in_depth out of range");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); controls_known_a :
  assert property (!$isunknown({cell_valid_i, init_done_i, soft_reset_i}))
  else $error("ingress control unknown");

  answer_follows_take_a :
  assert property (take |-> ##3 enq_rsp_valid_o && enq_rsp_o.input_idx == $past(winner, 3))
  else $error("cell taken without its answer three cycles later");

  answer_has_take_a :
  assert property (enq_rsp_valid_o |-> $past(take, 3))
  else $error("answer without a taken cell");

  address_available_a :
  assert property (free_take_o |-> free_ready_i)
  else $error("address taken from an empty free list");

  stored_after_load_a :
  assert property (stored2 |-> loaded_q)
  else $error("cell stored before every input holds an address");

  // An admission also stores, so its address update is pending with it.
  address_update_a :
  assert property ((kept_q & ~took_q) == '0 && !(load_take && took_q != '0))
  else $error("address update of an input without its take, or during the load");

  stall_slot_free_a :
  assert property (stall_fire |-> !take ##1 !stage1_valid_q ##1 !stage2_valid_q)
  else $error("stall operation met a cell in its slot");

  stall_open_a :
  assert property (stall_fire |-> open_packet[stall_idx] && settled[stall_idx])
  else $error("stall operation for input %0d outside a settled stored packet", stall_idx);

  // A cell of the input taken from the cycle after the stall operation on
  // reaches stage 1 once this phase is in place.
  stall_skips_a :
  assert property (stage1_stall_q && !soft_reset_i |=> phase_q[$past(in1)] == PH_SKIP)
  else $error("stall operation left its input outside PH_SKIP");

  stall_ends_packet_a :
  assert property (stage2_stall_q && live2 |-> op_release_o && append_valid && append.bad
      && (outcome2.malformed == MAL_STALL) && !stored2 && !free_take_o)
  else $error("stall operation without its release and bad append, or with a store");

  stall_no_answer_a :
  assert property (stage2_stall_q |=> !enq_rsp_valid_o && !link_wr_valid_o && !credit_ret_valid_o)
  else $error("stall operation answered, linked or credited");
`endif

endmodule
