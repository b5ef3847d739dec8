// Queues of the buffer manager, one per egress port and priority, and the
// dequeue walk of every port. A packet joins its queue at its last cell. The
// cell link RAM holds each cell's successor and the packet link RAM the record
// of the packet queued behind each packet. A port loads the head packet that
// the scheduler picks, reads the link of each cell before it sends that cell,
// and fetches the record behind the loaded packet while its sop waits, so one
// port sends a cell every two cycles with the RAMs' read latency of two.
module cs_bm_queue
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input  logic                                    clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    soft_reset_i,
    // Ingress
    input  logic                                    link_wr_valid_i,
    input  cs_bm_link_wr_t                          link_wr_i,
    input  logic                                    append_valid_i,
    input  cs_bm_pkt_t                              append_i,
    // Scheduler
    input  logic                [ NUM_PORT_MAX-1:0] step_i,
    // Entries past the configured ports are unused below the full size.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_pick_t         [ NUM_PORT_MAX-1:0] pick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cs_bm_walk_t         [ NUM_PORT_MAX-1:0] walk_o,
    output logic                [NUM_QUEUE_MAX-1:0] queue_ready_o,
    output cs_bm_deq_t                              cell_o,
    output logic                [      INPUT_W-1:0] cell_input_o,
    // Status and errors
    output cs_bm_queue_status_t                     queue_status_o,
    output logic                                    queue_err_valid_o,
    output cs_bm_err_t                              queue_err_o,
    output logic                [              1:0] queue_sbe_o
);

  localparam int unsigned NP = CFG.num_port;
  localparam int unsigned NQ = CFG.num_prio;
  localparam int unsigned CELL_AW = $clog2(CFG.num_cell);
  localparam int unsigned PRIO_AW = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned CODE_W = 72;
  localparam int unsigned DATA_W = 64;
  localparam logic [CELLS_W-1:0] ONE_CELL = CELLS_W'(1);
  localparam logic [CELLS_W-1:0] TWO_CELLS = CELLS_W'(2);

  // Walk of one port. packet is the loaded packet as it left its queue, addr
  // and left the cell to send next and the cells left with it. link_next and
  // link_cut are the link word of that cell, next and next_dbe the record of
  // the packet queued behind a loaded packet whose sop has not gone.
  typedef struct packed {
    logic               loaded;
    logic               sop;
    logic [PRIO_W-1:0]  prio;
    logic [NQ-1:0]      prio_hot;
    logic [NQ-1:0]      prio_above;
    cs_bm_pkt_link_t    packet;
    logic [ADDR_W-1:0]  addr;
    logic [CELLS_W-1:0] left;
    logic               link_known;
    logic [ADDR_W-1:0]  link_next;
    logic               link_cut;
    logic               fetch_wait;
    logic               next_valid;
    cs_bm_pkt_link_t    next;
    logic               next_dbe;
    logic               freeze_pending;
    logic               cooldown;
  } walk_state_t;

  // What a port does if it steps this cycle
  typedef struct packed {
    logic               link_re;
    logic [ADDR_W-1:0]  link_addr;
    logic               pkt_re;
    logic [ADDR_W-1:0]  pkt_addr;
    logic               send;
    logic               freeze;
    cs_bm_deq_t         deq;
    logic [INPUT_W-1:0] input_idx;
    cs_bm_err_t         err;
  } step_result_t;

  // The queue of an append is not part of its record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cs_bm_pkt_link_t link_of(input cs_bm_pkt_t packet);
    cs_bm_pkt_link_t record;
    record.input_idx = packet.input_idx;
    record.first     = packet.first;
    record.cells     = packet.cells;
    record.length    = packet.length;
    record.bad       = packet.bad;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decoded priority: its own bit, and the bits above it
  function automatic logic [NQ-1:0] hot_of(input logic [PRIO_W-1:0] prio);
    logic [NQ-1:0] hot;
    for (int r = 0; r < NQ; r++) hot[r] = prio == PRIO_W'(r);
    return hot;
  endfunction

  function automatic logic [NQ-1:0] above_of(input logic [PRIO_W-1:0] prio);
    logic [NQ-1:0] above;
    for (int r = 0; r < NQ; r++) above[r] = PRIO_W'(r) > prio;
    return above;
  endfunction

  // Cell link RAM
  logic                              link_re;
  logic            [     ADDR_W-1:0] link_raddr;
  logic            [LINK_WORD_W-1:0] link_rdata;
  // Data bits above the link are zero and not stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     CODE_W-1:0] link_wcode;
  logic            [     DATA_W-1:0] link_rdata_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              link_sbe;
  logic                              link_dbe;

  // Packet link RAM
  logic                              pkt_re;
  logic            [     ADDR_W-1:0] pkt_raddr;
  logic            [ PKT_WORD_W-1:0] pkt_rdata;
  logic                              pkt_we;
  logic            [     ADDR_W-1:0] pkt_waddr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     CODE_W-1:0] pkt_wcode;
  logic            [     DATA_W-1:0] pkt_rdata_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              pkt_sbe;
  logic                              pkt_dbe;

  // Reads in flight
  logic                              link_wr1_valid;
  cs_bm_link_wr_t                    link_wr1;
  logic                              link_rd1_valid;
  logic            [     PORT_W-1:0] link_rd1_port;
  logic            [     ADDR_W-1:0] link_rd1_addr;
  logic                              link_rd2_valid;
  logic            [     PORT_W-1:0] link_rd2_port;
  logic                              link_rd2_forward;
  logic            [     ADDR_W-1:0] link_rd2_forward_next;
  logic                              link_hit_issue;
  logic                              link_hit_next;
  logic                              pkt_rd1_valid;
  logic            [     PORT_W-1:0] pkt_rd1_port;
  logic                              pkt_rd2_valid;
  logic            [     PORT_W-1:0] pkt_rd2_port;

  // Landed read data
  logic            [     ADDR_W-1:0] land_link_next;
  logic                              land_link_cut;
  cs_bm_pkt_link_t                   land_pkt;

  // Ports
  logic            [     PORT_W-1:0] step_port;
  step_result_t                      port_result           [NP];
  step_result_t                      result;
  logic            [         NP-1:0] port_pkt_write;
  logic            [         NP-1:0] port_append;
  logic            [     ADDR_W-1:0] port_pkt_waddr        [NP];
  logic            [    COUNT_W-1:0] queue_cells           [NP] [NQ];
  logic            [    COUNT_W-1:0] queue_packets         [NP] [NQ];
  logic                              queue_frozen          [NP] [NQ];
  logic                              queue_ready           [NP] [NQ];

  // Cell link RAM: the link word of a cell is its successor's address
  cs_secded_enc u_link_enc (
      .data_i(DATA_W'(link_wr_i.next)),
      .code_o(link_wcode)
  );

  cs_ram_1r1w #(
      .WIDTH(LINK_WORD_W),
      .DEPTH(CFG.num_cell)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (link_re),
      .raddr_i(link_raddr[CELL_AW-1:0]),
      .rdata_o(link_rdata),
      .we_i   (link_wr_valid_i),
      .waddr_i(link_wr_i.addr[CELL_AW-1:0]),
      .wdata_i({link_wcode[DATA_W+:ECC_W], link_wcode[ADDR_W-1:0]})
  );

  cs_secded_dec u_link_dec (
      .code_i({link_rdata[ADDR_W+:ECC_W], (DATA_W - ADDR_W)'(0), link_rdata[ADDR_W-1:0]}),
      .data_o(link_rdata_fixed),
      .sbe_o (link_sbe),
      .dbe_o (link_dbe)
  );

  // Packet link RAM: the word at a packet's first cell is the record of the
  // packet queued behind it
  cs_secded_enc u_pkt_enc (
      .data_i(DATA_W'(link_of(append_i))),
      .code_o(pkt_wcode)
  );

  cs_ram_1r1w #(
      .WIDTH(PKT_WORD_W),
      .DEPTH(CFG.num_cell)
  ) u_pkt_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pkt_re),
      .raddr_i(pkt_raddr[CELL_AW-1:0]),
      .rdata_o(pkt_rdata),
      .we_i   (pkt_we),
      .waddr_i(pkt_waddr[CELL_AW-1:0]),
      .wdata_i({pkt_wcode[DATA_W+:ECC_W], pkt_wcode[PKT_LINK_W-1:0]})
  );

  cs_secded_dec u_pkt_dec (
      .code_i({pkt_rdata[PKT_LINK_W+:ECC_W], (DATA_W - PKT_LINK_W)'(0), pkt_rdata[PKT_LINK_W-1:0]}),
      .data_o(pkt_rdata_fixed),
      .sbe_o(pkt_sbe),
      .dbe_o(pkt_dbe)
  );

  // Read pipelines. A cell link written in the cycle of its read or in the
  // cycle after it is taken from the write, because the RAM returns the old
  // word for a write in the read cycle.
  assign link_hit_issue = link_wr1_valid && link_wr1.addr == link_rd1_addr;
  assign link_hit_next  = link_wr_valid_i && link_wr_i.addr == link_rd1_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_wr1_valid <= 1'b0;
      link_rd1_valid <= 1'b0;
      link_rd2_valid <= 1'b0;
      pkt_rd1_valid  <= 1'b0;
      pkt_rd2_valid  <= 1'b0;
    end else if (soft_reset_i) begin
      link_wr1_valid <= 1'b0;
      link_rd1_valid <= 1'b0;
      link_rd2_valid <= 1'b0;
      pkt_rd1_valid  <= 1'b0;
      pkt_rd2_valid  <= 1'b0;
    end else begin
      link_wr1_valid <= link_wr_valid_i;
      link_rd1_valid <= link_re;
      link_rd2_valid <= link_rd1_valid;
      pkt_rd1_valid  <= pkt_re;
      pkt_rd2_valid  <= pkt_rd1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    link_wr1              <= link_wr_i;
    link_rd1_port         <= step_port;
    link_rd1_addr         <= link_raddr;
    link_rd2_port         <= link_rd1_port;
    link_rd2_forward      <= link_hit_issue || link_hit_next;
    link_rd2_forward_next <= link_hit_next ? link_wr_i.next : link_wr1.next;
    pkt_rd1_port          <= step_port;
    pkt_rd2_port          <= pkt_rd1_port;
  end

  assign land_link_next = link_rd2_forward ? link_rd2_forward_next : link_rdata_fixed[ADDR_W-1:0];
  assign land_link_cut  = !link_rd2_forward && link_dbe;
  assign land_pkt       = cs_bm_pkt_link_t'(pkt_rdata_fixed[PKT_LINK_W-1:0]);

  if (NP < NUM_PORT_MAX) begin : g_no_port
    assign walk_o[NUM_PORT_MAX-1:NP] = '0;
  end

  // Stepping port
  always_comb begin
    step_port = '0;
    for (int port = 0; port < NP; port++) begin
      if (step_i[port]) step_port = PORT_W'(port);
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    walk_state_t                   state_q;
    walk_state_t                   state_d;

    cs_bm_pkt_link_t               head_q         [NQ];
    logic            [ ADDR_W-1:0] tail_q         [NQ];
    logic            [COUNT_W-1:0] packets_q      [NQ];
    logic            [COUNT_W-1:0] cells_q        [NQ];
    logic            [     NQ-1:0] frozen_q;

    logic            [     NQ-1:0] in_progress;
    logic            [     NQ-1:0] has_one;
    logic            [     NQ-1:0] has_two;
    logic            [     NQ-1:0] has_three;
    logic            [     NQ-1:0] has_four;
    logic            [     NQ-1:0] has_one_q;
    logic            [     NQ-1:0] has_two_q;
    logic            [     NQ-1:0] has_three_q;
    logic            [     NQ-1:0] ended_q;
    logic            [     NQ-1:0] take_q;
    cs_bm_pkt_link_t               taken_q;
    logic            [     NQ-1:0] waiting;
    logic            [     NQ-1:0] append_here;
    logic            [     NQ-1:0] step_here;
    logic            [     NQ-1:0] keep_head;
    logic            [COUNT_W-1:0] packets_more   [NQ];
    logic            [COUNT_W-1:0] packets_less   [NQ];
    logic            [COUNT_W-1:0] cells_next     [NQ];
    logic            [     NQ-1:0] sent_q;

    logic                          link_land;
    logic                          pkt_land;
    logic            [ ADDR_W-1:0] link_next;
    logic                          link_cut;
    cs_bm_pkt_link_t               next;
    logic                          next_dbe;
    logic                          next_valid;

    logic            [PRIO_AW-1:0] current;
    logic            [     NQ-1:0] current_hot;
    logic                          send;
    logic                          commit;
    logic                          last_cell;
    logic                          eop;
    logic                          cut;
    logic                          freeze;
    logic                          offset;
    logic                          after_one;
    logic                          after_two;
    logic                          current_ok;
    logic                          use_current;
    logic                          boundary;
    logic                          drop;
    logic                          select_nominal;
    logic                          select_valid;
    logic            [ PRIO_W-1:0] select_prio;
    logic            [PRIO_AW-1:0] selected;
    logic            [     NQ-1:0] select_hot;
    logic            [     NQ-1:0] select_above;
    cs_bm_pkt_link_t               select_head;
    logic                          select_many;
    logic                          select_one;
    logic                          append_port;
    logic                          append_behind;
    logic                          load_capture;
    logic                          hold_capture;
    logic                          link_read;
    logic                          ready;
    logic                          pkt_read;

    assign current = state_q.prio[PRIO_AW-1:0];
    assign current_hot = state_q.prio_hot;

    // Landed reads of this port
    assign link_land = link_rd2_valid && link_rd2_port == PORT_W'(p);
    assign pkt_land = pkt_rd2_valid && pkt_rd2_port == PORT_W'(p);
    assign link_next = link_land ? land_link_next : state_q.link_next;
    assign link_cut = link_land ? land_link_cut : state_q.link_cut;
    assign next = pkt_land ? land_pkt : state_q.next;
    assign next_dbe = pkt_land ? pkt_dbe : state_q.next_dbe;
    assign next_valid = pkt_land || state_q.next_valid;

    // Queue counts. A packet that ends leaves its count a cycle after the
    // step, from ended_q, and until then the flags of one to three packets
    // are read one place up. The flags are kept in registers beside the
    // count, because they lead the scheduler's choice. waiting counts the
    // packets whose sop has not gone.
    always_comb begin
      for (int r = 0; r < NQ; r++) begin
        has_four[r]    = packets_q[r] >= COUNT_W'(4);
        has_one[r]     = ended_q[r] ? has_two_q[r] : has_one_q[r];
        has_two[r]     = ended_q[r] ? has_three_q[r] : has_two_q[r];
        has_three[r]   = ended_q[r] ? has_four[r] : has_three_q[r];
        in_progress[r] = state_q.loaded && !state_q.sop && current_hot[r];
        waiting[r]     = in_progress[r] ? has_two[r] : has_one[r];
      end
    end

    // Step
    assign send = state_q.loaded && pick_i[p].send;
    assign commit = send && state_q.sop;
    assign last_cell = state_q.left == ONE_CELL;
    assign eop = send && (last_cell || link_cut);
    assign cut = send && !last_cell && link_cut;
    assign freeze = eop && (link_cut || state_q.freeze_pending || (commit && next_dbe));

    // Packets of the loaded queue still waiting after this step, counted
    // from packets_q less the loaded packet once its sop has gone
    assign offset = !state_q.sop || send;
    assign after_one = |((offset ? has_two : has_one) & current_hot);
    assign after_two = |((offset ? has_three : has_two) & current_hot);

    // Next packet at a boundary. The scheduler leaves the loaded queue out of
    // its choice, because only the walk knows whether that queue still has a
    // packet once this one ends. The choice is made as if the words landing
    // in this cycle were clean, and a double-bit error in one of them drops
    // it, because the decoder's flags come too late to steer the RAM reads.
    // The port then loads its next packet in its next step.
    assign current_ok = send && last_cell && !state_q.freeze_pending && !(|(frozen_q & current_hot))
        && !pick_i[p].loaded_paused && after_one;
    assign use_current = current_ok
        && (!pick_i[p].best_valid || state_q.prio > pick_i[p].best_prio);
    assign boundary = !send || eop;
    assign drop = cut || (commit && next_dbe);
    assign select_nominal = (!send || last_cell) && (use_current || pick_i[p].best_valid);
    assign select_valid = select_nominal && !drop;
    assign select_prio = use_current ? state_q.prio : pick_i[p].best_prio;
    assign selected = select_prio[PRIO_AW-1:0];
    assign select_hot = use_current ? current_hot : hot_of(pick_i[p].best_prio);
    assign select_above = use_current ? state_q.prio_above : above_of(pick_i[p].best_prio);
    assign select_head = (use_current && commit) ? next : head_q[selected];
    assign select_many = use_current ? after_two : has_two[selected];
    assign select_one = use_current ? (after_one && !after_two)
                                    : (has_one[selected] && !has_two[selected]);

    // A packet appended behind the only waiting one is taken straight into
    // the walk, because its packet link word is written as the walk would
    // read it.
    assign append_port = append_valid_i && append_i.port == PORT_W'(p);
    assign load_capture = select_valid && append_port && append_i.prio == select_prio && select_one;
    assign hold_capture = !step_i[p] && state_q.loaded && state_q.sop && append_port
        && append_i.prio == state_q.prio && has_one[current] && !has_two[current];

    // Reads
    assign link_read = select_nominal ? (select_head.cells != ONE_CELL && !drop)
        : (send && !last_cell && !link_cut && state_q.left != TWO_CELLS);
    assign pkt_read = select_nominal && select_many && !drop;

    assign port_result[p].link_re = link_read;
    assign port_result[p].link_addr = select_nominal ? select_head.first : link_next;
    assign port_result[p].pkt_re = pkt_read;
    assign port_result[p].pkt_addr = select_head.first;
    assign port_result[p].send = send;
    assign port_result[p].freeze = freeze;
    assign port_result[p].deq = '{
            port: PORT_W'(p),
            prio: state_q.prio,
            addr: state_q.addr,
            sop: state_q.sop,
            eop: last_cell || link_cut,
            length: state_q.sop ? state_q.packet.length : '0,
            bad: state_q.packet.bad || cut
        };
    assign port_result[p].input_idx = state_q.packet.input_idx;
    assign port_result[p].err = '{
            code: cut ? BERR_LINK_DBE : BERR_PKT_DBE,
            malformed: MAL_NONE,
            where: INPUT_W'(p),
            prio: state_q.prio,
            addr: cut ? state_q.addr : state_q.packet.first,
            count: cells_q[current] - COUNT_W'(1)
        };

    // Walk state
    always_comb begin
      state_d = state_q;
      state_d.cooldown = step_i[p];
      if (link_land) begin
        state_d.link_known = 1'b1;
        state_d.link_next  = land_link_next;
        state_d.link_cut   = land_link_cut;
      end
      if (pkt_land) begin
        state_d.fetch_wait = 1'b0;
        state_d.next_valid = 1'b1;
        state_d.next       = land_pkt;
        state_d.next_dbe   = pkt_dbe;
      end
      if (hold_capture) begin
        state_d.next_valid = 1'b1;
        state_d.next       = link_of(append_i);
        state_d.next_dbe   = 1'b0;
      end
      if (step_i[p]) begin
        if (boundary) begin
          state_d.loaded         = select_valid;
          state_d.sop            = 1'b1;
          state_d.prio           = select_prio;
          state_d.prio_hot       = select_hot;
          state_d.prio_above     = select_above;
          state_d.packet         = select_head;
          state_d.addr           = select_head.first;
          state_d.left           = select_head.cells;
          state_d.link_known     = !link_read;
          state_d.link_cut       = 1'b0;
          state_d.fetch_wait     = pkt_read;
          state_d.next_valid     = load_capture;
          state_d.next           = link_of(append_i);
          state_d.next_dbe       = 1'b0;
          state_d.freeze_pending = 1'b0;
        end else begin
          state_d.sop        = 1'b0;
          state_d.addr       = link_next;
          state_d.left       = state_q.left - ONE_CELL;
          state_d.link_known = !link_read;
          state_d.link_cut   = 1'b0;
          if (commit) state_d.freeze_pending = next_dbe;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= '0;
      end else if (soft_reset_i) begin
        state_q <= '0;
      end else begin
        state_q <= state_d;
      end
    end

    // A port may step once every two cycles, when the reads it issued have landed
    assign ready = !state_q.cooldown && (!state_q.loaded || ((state_q.link_known || link_land)
        && (!state_q.fetch_wait || pkt_land)));

    assign walk_o[p] = '{
            loaded: state_q.loaded,
            sop: state_q.sop,
            prio: state_q.prio,
            prio_hot: NUM_PRIO_MAX'(state_q.prio_hot),
            prio_above: NUM_PRIO_MAX'(state_q.prio_above),
            ready: ready
        };

    // Queue state. A take moves the fetched record into the head, and an
    // append to a queue left without a waiting packet becomes the head. The
    // heads and the packet counts follow a step a cycle late, from take_q and
    // ended_q, so that the late grant loads a few flops and not the wide
    // registers. Only the port's own step reads its heads, and a port never
    // steps in two cycles in a row. The counts are read through ended_q in
    // the meantime. The packet link write of an append still sees the take
    // of this cycle, through keep_head.
    always_comb begin
      for (int r = 0; r < NQ; r++) begin
        append_here[r] = append_port && append_i.prio == PRIO_W'(r);
        step_here[r] = step_i[p] && current_hot[r];
        keep_head[r] = (in_progress[r] || (step_here[r] && commit)) ? has_two[r] : has_one[r];

        // A sent cell also leaves the cell count a cycle later.
        packets_more[r] = packets_q[r] + COUNT_W'(1);
        packets_less[r] = packets_q[r] - COUNT_W'(1);
        cells_next[r]    = cells_q[r] + (append_here[r] ? COUNT_W'(append_i.cells) : '0)
            - COUNT_W'(sent_q[r]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int r = 0; r < NQ; r++) begin
          packets_q[r] <= '0;
          cells_q[r]   <= '0;
        end
        has_one_q   <= '0;
        has_two_q   <= '0;
        has_three_q <= '0;
        ended_q     <= '0;
        take_q      <= '0;
        frozen_q    <= '0;
        sent_q      <= '0;
      end else if (soft_reset_i) begin
        for (int r = 0; r < NQ; r++) begin
          packets_q[r] <= '0;
          cells_q[r]   <= '0;
        end
        has_one_q   <= '0;
        has_two_q   <= '0;
        has_three_q <= '0;
        ended_q     <= '0;
        take_q      <= '0;
        frozen_q    <= '0;
        sent_q      <= '0;
      end else begin
        for (int r = 0; r < NQ; r++) begin
          if (ended_q[r] && !append_here[r]) begin
            packets_q[r]   <= packets_less[r];
            has_one_q[r]   <= has_two_q[r];
            has_two_q[r]   <= has_three_q[r];
            has_three_q[r] <= has_four[r];
          end else if (append_here[r] && !ended_q[r]) begin
            packets_q[r]   <= packets_more[r];
            has_one_q[r]   <= 1'b1;
            has_two_q[r]   <= has_one_q[r];
            has_three_q[r] <= has_two_q[r];
          end
          ended_q[r] <= step_here[r] && eop;
          take_q[r]  <= step_here[r] && commit;
          cells_q[r] <= cells_next[r];
          sent_q[r]  <= step_here[r] && send;
          if (step_here[r] && freeze) frozen_q[r] <= 1'b1;
        end
      end
    end

    // A packet appended to the loaded queue as its sop goes, with no other
    // packet waiting, is the head that the take brings.
    assign append_behind = append_port && append_i.prio == state_q.prio && !has_two[current];

    always_ff @(posedge clk_i) begin
      taken_q <= append_behind ? link_of(append_i) : next;
      for (int r = 0; r < NQ; r++) begin
        if (append_here[r] && !waiting[r]) begin
          head_q[r] <= link_of(append_i);
        end else if (take_q[r]) begin
          head_q[r] <= taken_q;
        end
        if (append_here[r]) tail_q[r] <= append_i.first;
      end
    end

    assign port_append[p] = append_port;
    assign port_pkt_write[p] = append_port && keep_head[append_i.prio[PRIO_AW-1:0]];
    assign port_pkt_waddr[p] = tail_q[append_i.prio[PRIO_AW-1:0]];

    for (genvar r = 0; r < NQ; r++) begin : g_status
      assign queue_cells[p][r]   = cells_q[r];
      assign queue_packets[p][r] = ended_q[r] ? packets_less[r] : packets_q[r];
      assign queue_frozen[p][r]  = frozen_q[r];
      assign queue_ready[p][r]   = waiting[r] && !frozen_q[r];
    end

    // Assertions
`ifndef SYNTHESIS
    for (genvar r = 0; r < NQ; r++) begin : g_flag_check
      packet_flags_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          {has_three_q[r], has_two_q[r], has_one_q[r]} == {packets_q[r] >= COUNT_W'(3),
          packets_q[r] >= COUNT_W'(2), packets_q[r] >= COUNT_W'(1)}
          && (!ended_q[r] || packets_q[r] != '0))
      else $error("queue %0d.%0d: packet flags do not match %0d packets", p, r, packets_q[r]);
    end

    logic [NQ-1:0] decoded_hot;
    logic [NQ-1:0] decoded_above;

    assign decoded_hot   = hot_of(state_q.prio);
    assign decoded_above = above_of(state_q.prio);

    prio_decoded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_q.loaded |->
        state_q.prio_hot == decoded_hot && state_q.prio_above == decoded_above)
    else $error("port %0d: decoded priority does not match %0d", p, state_q.prio);

    step_ready_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step_i[p] |-> walk_o[p].ready)
    else $error("port %0d stepped before its reads landed", p);

    send_loaded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_i[p] && pick_i[p].send |-> state_q.loaded)
    else $error("port %0d sent without a loaded packet", p);

    select_waiting_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_i[p] && select_valid && !use_current |-> queue_ready[p][selected])
    else $error("port %0d loaded queue %0d with nothing waiting", p, select_prio);

    next_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_i[p] && commit && after_one |-> next_valid)
    else $error("port %0d took a head without the record behind it", p);

    frozen_silent_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_i[p] && send |-> !frozen_q[current])
    else $error("port %0d sent from frozen queue %0d", p, state_q.prio);

    count_settled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_i[p] |-> sent_q == '0 && ended_q == '0 && take_q == '0)
    else $error("port %0d stepped with a sent cell not yet counted", p);

    for (genvar r = 0; r < NQ; r++) begin : g_count_check
      cells_not_negative_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          step_i[p] && send && current == PRIO_AW'(r) |-> cells_q[r] != '0)
      else $error("queue %0d.%0d sent a cell it did not hold", p, r);

      packets_not_negative_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          step_i[p] && eop && current == PRIO_AW'(r) |-> packets_q[r] != '0)
      else $error("queue %0d.%0d ended a packet it did not hold", p, r);

      cells_cover_packets_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) cells_q[r] >= packets_q[r])
      else $error("queue %0d.%0d holds fewer cells than packets", p, r);

      cells_in_buffer_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) cells_q[r] <= COUNT_W'(CFG.num_cell))
      else $error("queue %0d.%0d holds more cells than the buffer", p, r);
    end
`endif
  end

  // Shared RAM ports and the cell of the stepping port
  always_comb begin
    result = '0;
    for (int port = 0; port < NP; port++) begin
      result |= {$bits(step_result_t) {step_i[port]}} & port_result[port];
    end
  end

  assign link_re = result.link_re;
  assign link_raddr = result.link_addr;
  assign pkt_re = result.pkt_re;
  assign pkt_raddr = result.pkt_addr;

  // The address follows the append alone, and only the enable waits for
  // the walk's step, because the step's outcome arrives late in the cycle.
  always_comb begin
    pkt_waddr = '0;
    for (int port = 0; port < NP; port++) begin
      pkt_waddr |= {ADDR_W{port_append[port]}} & port_pkt_waddr[port];
    end
  end

  assign pkt_we = |port_pkt_write;

  assign cell_o = result.deq;
  assign cell_input_o = result.input_idx;

  // Status
  always_comb begin
    queue_status_o = '0;
    queue_ready_o  = '0;
    for (int port = 0; port < NP; port++) begin
      for (int r = 0; r < NQ; r++) begin
        queue_status_o.cells[QUEUE_W'(queue_of(PORT_W'(port), PRIO_W'(r)))] = queue_cells[port][r];
        queue_status_o.packets[QUEUE_W'(queue_of(PORT_W'(port), PRIO_W'(r)))] =
            queue_packets[port][r];
        queue_status_o.frozen[QUEUE_W'(queue_of(PORT_W'(port), PRIO_W'(r)))] =
            queue_frozen[port][r];
        queue_ready_o[QUEUE_W'(queue_of(PORT_W'(port), PRIO_W'(r)))] = queue_ready[port][r];
      end
    end
  end

  // Errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_err_valid_o <= 1'b0;
      queue_sbe_o       <= '0;
    end else if (soft_reset_i) begin
      queue_err_valid_o <= 1'b0;
      queue_sbe_o       <= '0;
    end else begin
      queue_err_valid_o <= (|step_i) && result.freeze;
      queue_sbe_o[0]    <= link_rd2_valid && !link_rd2_forward && link_sbe;
      queue_sbe_o[1]    <= pkt_rd2_valid && pkt_sbe;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_err_o <= result.err;
  end

  // Assertions
`ifndef SYNTHESIS
  step_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(step_i))
  else $error("more than one port stepped");

  append_cells_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_valid_i |-> append_i.cells != '0)
  else $error("append of a packet without cells");

  if (NP < NUM_PORT_MAX) begin : g_append_port_check
    append_port_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        append_valid_i |-> append_i.port < PORT_W'(NP))
    else $error("append to port %0d", append_i.port);
  end

  if (NQ < NUM_PRIO_MAX) begin : g_append_prio_check
    append_prio_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        append_valid_i |-> append_i.prio < PRIO_W'(NQ))
    else $error("append to priority %0d", append_i.prio);
  end

  // The word behind a packet is written once, by the append that follows it,
  // and read only once that append has been counted.
  pkt_read_after_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_re && pkt_we |-> pkt_raddr != pkt_waddr)
  else $error("packet link word %0d read in the cycle it is written", pkt_raddr);

  if (CFG.num_cell < NUM_CELL_MAX) begin : g_link_address_check
    link_write_address_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_wr_valid_i |-> link_wr_i.addr < ADDR_W'(CFG.num_cell)
        && link_wr_i.next < ADDR_W'(CFG.num_cell))
    else $error("cell link write outside the buffer");
  end
`endif

endmodule
