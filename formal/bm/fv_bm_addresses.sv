// Formal harness of the buffer manager: no cell address is lost or handed
// out twice. A shadow owner per address follows every address through the
// free list, the input's address ahead, the cells of a packet being stored
// and the queues, and the design's structures must agree with it.
module fv_bm_addresses
  import cs_bm_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      reset_i,
    input logic        [BM_CFG_FORMAL.num_input-1:0] cell_valid_i,
    input cs_bm_cell_t [BM_CFG_FORMAL.num_input-1:0] cell_i,
    input logic        [ BM_CFG_FORMAL.num_port-1:0] port_credit_i,
    input logic        [ BM_CFG_FORMAL.num_port-1:0] pfc_rx_valid_i,
    input cs_bm_pfc_t  [ BM_CFG_FORMAL.num_port-1:0] pfc_rx_i,
    input logic        [                    T_W-1:0] t_ns_i
);

  localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL;
  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_port;
  localparam int unsigned NQ = CFG.num_prio;
  localparam int unsigned NC = CFG.num_cell;
  localparam int unsigned CELL_AW = $clog2(NC);
  localparam int unsigned FRESH_W = $clog2(NC + 1);
  localparam int unsigned DELAY_STAGES = (CFG.free_delay > 4) ? CFG.free_delay - 4 : 1;
  localparam int unsigned MAX_CELLS = (CFG.max_len + CELL_BYTES - 1) / CELL_BYTES;
  localparam int unsigned AGE_W = $clog2(CFG.free_delay + 1);
  localparam int unsigned COUNT_W6 = $clog2(NC + 1) + 1;

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_AHEAD,
    OWN_STORED,
    OWN_QUEUED
  } owner_e;

  // ---------------------------------------------------------------------------
  // Design and environment
  // ---------------------------------------------------------------------------

  logic                                    rst_ni;
  logic                                    running;
  logic                [           NI-1:0] cell_credit;
  logic                                    enq_rsp_valid;
  cs_bm_enq_rsp_t                          enq_rsp;
  logic                                    deq_valid;
  cs_bm_deq_t                              deq;
  logic                                    soft_reset;
  logic                                    init_done;
  cs_bm_conf_t                             conf;
  logic                [NUM_INPUT_MAX-1:0] input_enable;
  logic                                    free_ready;
  logic                [       ADDR_W-1:0] free_addr;
  logic                                    free_take;
  logic                                    link_wr_valid;
  cs_bm_link_wr_t                          link_wr;
  logic                                    append_valid;
  cs_bm_pkt_t                              append;
  logic                                    free_valid;
  cs_bm_free_t                             free;
  cs_bm_occ_t                              occ;
  cs_bm_queue_status_t                     queue_status;
  logic                [      FRESH_W-1:0] fresh;
  logic                [ DELAY_STAGES-1:0] delay_valid;
  logic                [      FRESH_W-1:0] fill;
  logic                [              1:0] pending;
  logic                [              3:0] prefetch_count;

  /* verilator lint_off PINCONNECTEMPTY */
  fv_bm_env #(
      .CFG(CFG)
  ) u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reset_i       (reset_i),
      .soft_reset_i  (soft_reset),
      .init_done_i   (init_done),
      .conf_i        (conf),
      .input_enable_i(input_enable),
      .cell_valid_i  (cell_valid_i),
      .cell_credit_i (cell_credit),
      .sender_held_o (),
      .port_credit_i (port_credit_i),
      .deq_valid_i   (deq_valid),
      .deq_i         (deq),
      .port_held_o   (),
      .running_o     (running)
  );

  fv_bm_top_dut u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cell_valid_i    (cell_valid_i),
      .cell_i          (cell_i),
      .cell_credit_o   (cell_credit),
      .enq_rsp_valid_o (enq_rsp_valid),
      .enq_rsp_o       (enq_rsp),
      .deq_valid_o     (deq_valid),
      .deq_o           (deq),
      .port_credit_i   (port_credit_i),
      .pfc_rx_valid_i  (pfc_rx_valid_i),
      .pfc_rx_i        (pfc_rx_i),
      .t_ns_i          (t_ns_i),
      .soft_reset_o    (soft_reset),
      .init_done_o     (init_done),
      .conf_o          (conf),
      .input_enable_o  (input_enable),
      .free_ready_o    (free_ready),
      .free_addr_o     (free_addr),
      .free_take_o     (free_take),
      .link_wr_valid_o (link_wr_valid),
      .link_wr_o       (link_wr),
      .append_valid_o  (append_valid),
      .append_o        (append),
      .free_valid_o    (free_valid),
      .free_o          (free),
      .occ_o           (occ),
      .queue_status_o  (queue_status),
      .fresh_o         (fresh),
      .delay_valid_o   (delay_valid),
      .fill_o          (fill),
      .pending_o       (pending),
      .prefetch_count_o(prefetch_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Shadow owner of every address
  // ---------------------------------------------------------------------------

  owner_e [     NC-1:0]              owner_q;
  logic   [     NC-1:0][INPUT_W-1:0] input_q;
  logic   [     NC-1:0][ PORT_W-1:0] port_q;
  logic   [     NC-1:0][ PRIO_W-1:0] prio_q;
  logic   [     NC-1:0][  AGE_W-1:0] age_q;

  owner_e [     NC-1:0]              owner_d;
  logic   [     NC-1:0][INPUT_W-1:0] input_d;
  logic   [     NC-1:0][ PORT_W-1:0] port_d;
  logic   [     NC-1:0][ PRIO_W-1:0] prio_d;

  logic   [CELL_AW-1:0]              free_cell;
  logic   [CELL_AW-1:0]              stored_cell;
  logic   [CELL_AW-1:0]              take_cell;
  logic                              stored;

  assign free_cell   = CELL_AW'(free.addr);
  assign stored_cell = CELL_AW'(enq_rsp.addr);
  assign take_cell   = CELL_AW'(free_addr);
  assign stored      = enq_rsp_valid && !enq_rsp.drop;

  // Moves of this cycle: the cell sent on deq goes back to the free list,
  // a stored cell leaves its input's address ahead, an append moves every
  // stored cell of its input into its queue, and a take hands an address out
  always_comb begin
    owner_d = owner_q;
    input_d = input_q;
    port_d  = port_q;
    prio_d  = prio_q;
    if (free_valid) owner_d[free_cell] = OWN_FREE;
    if (stored) begin
      owner_d[stored_cell] = OWN_STORED;
      input_d[stored_cell] = enq_rsp.input_idx;
    end
    if (append_valid) begin
      for (int a = 0; a < NC; a++) begin
        if (owner_d[a] == OWN_STORED && input_d[a] == append.input_idx) begin
          owner_d[a] = OWN_QUEUED;
          port_d[a]  = append.port;
          prio_d[a]  = append.prio;
        end
      end
    end
    if (free_take) begin
      owner_d[take_cell] = OWN_AHEAD;
      input_d[take_cell] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < NC; a++) begin
        owner_q[a] <= OWN_FREE;
        age_q[a]   <= AGE_W'(CFG.free_delay);
      end
    end else begin
      owner_q <= owner_d;
      for (int a = 0; a < NC; a++) begin
        if (free_valid && free_cell == CELL_AW'(a)) age_q[a] <= AGE_W'(1);
        else if (age_q[a] != AGE_W'(CFG.free_delay)) age_q[a] <= age_q[a] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    input_q <= input_d;
    port_q  <= port_d;
    prio_q  <= prio_d;
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  logic [COUNT_W6-1:0]                             free_count;
  logic [COUNT_W6-1:0]                             ahead_count;
  logic [      NI-1:0][COUNT_W6-1:0]               stored_count;
  logic [      NI-1:0][COUNT_W6-1:0]               stored_after;
  logic [      NP-1:0][      NQ-1:0][COUNT_W6-1:0] queued_count;
  logic [COUNT_W6-1:0]                             list_count;

  always_comb begin
    free_count   = '0;
    ahead_count  = '0;
    stored_count = '0;
    stored_after = '0;
    queued_count = '0;
    for (int a = 0; a < NC; a++) begin
      if (owner_q[a] == OWN_FREE) free_count = free_count + 1'b1;
      if (owner_q[a] == OWN_AHEAD) ahead_count = ahead_count + 1'b1;
      for (int i = 0; i < NI; i++) begin
        if (owner_q[a] == OWN_STORED && input_q[a] == INPUT_W'(i)) begin
          stored_count[i] = stored_count[i] + 1'b1;
        end
      end
      for (int p = 0; p < NP; p++) begin
        for (int r = 0; r < NQ; r++) begin
          if (owner_q[a] == OWN_QUEUED && port_q[a] == PORT_W'(p) && prio_q[a] == PRIO_W'(r)) begin
            queued_count[p][r] = queued_count[p][r] + 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < NI; i++) begin
      stored_after[i] = stored_count[i] + (COUNT_W6)'(stored && enq_rsp.input_idx == INPUT_W'(i));
    end
    list_count = (COUNT_W6)'(NC) - (COUNT_W6)'(fresh) + (COUNT_W6)'(fill)
        + (COUNT_W6)'(pending[0]) + (COUNT_W6)'(pending[1]) + (COUNT_W6)'(prefetch_count);
    for (int s = 0; s < DELAY_STAGES; s++) list_count = list_count + (COUNT_W6)'(delay_valid[s]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Handed out only from the free list, and only free_delay cycles or
      // more after the address was freed
      if (free_take) begin
        assert (free_ready);
        assert (int'(free_addr) < NC);
        assert (owner_q[take_cell] == OWN_FREE);
        assert (age_q[take_cell] == AGE_W'(CFG.free_delay));
      end

      // A stored cell takes its input's address ahead, and its link word is
      // written with it
      assert (link_wr_valid == stored);
      if (stored) begin
        assert (int'(enq_rsp.addr) < NC);
        assert (owner_q[stored_cell] == OWN_AHEAD);
        assert (link_wr.addr == enq_rsp.addr);
        assert (int'(link_wr.next) < NC);
        assert (owner_q[CELL_AW'(link_wr.next)] == OWN_AHEAD);
        assert (link_wr.next != enq_rsp.addr);
      end

      // A packet joins its queue with exactly the cells its input stored
      if (append_valid) begin
        assert (int'(append.input_idx) < NI);
        assert (int'(append.port) < NP && int'(append.prio) < NQ);
        assert ((COUNT_W6)'(append.cells) == stored_after[append.input_idx]);
        assert (append.cells >= CELLS_W'(1) && append.cells <= CELLS_W'(MAX_CELLS));
      end

      // Only a queued cell leaves, from its own queue, with its input
      if (free_valid) begin
        assert (deq_valid);
        assert (free.addr == deq.addr);
        assert (int'(free.addr) < NC);
        assert (owner_q[free_cell] == OWN_QUEUED);
        assert (port_q[free_cell] == deq.port && prio_q[free_cell] == deq.prio);
        assert (free.input_idx == input_q[free_cell] && free.prio == deq.prio);
      end
      if (deq_valid) assert (free_valid);

      // Nothing lost: every address the shadow calls free is in the free
      // list, each address ahead is one input's, and each queue holds the
      // cells the shadow put there. A queue counts its cell on deq until the
      // cycle after the deq.
      assert (free_count == list_count);
      if (running) assert (ahead_count == (COUNT_W6)'(NI) + (COUNT_W6)'(stored));
      for (int i = 0; i < NI; i++) assert (stored_count[i] <= (COUNT_W6)'(MAX_CELLS));
      for (int p = 0; p < NP; p++) begin
        for (int r = 0; r < NQ; r++) begin
          assert (queued_count[p][r] ==
                  (COUNT_W6)'(queue_status.cells[queue_of(PORT_W'(p), PRIO_W'(r))]));
        end
      end
    end
  end

`ifdef FV_COVER
  // A cell sent and its address back in the free list, and an append from
  // each input
  always_comb begin
    if (rst_ni) begin
      cover (free_valid && free.input_idx == INPUT_W'(1));
      cover (append_valid && append.bad && append.cells > CELLS_W'(1));
    end
  end
`endif

endmodule
