// Formal harness of the buffer manager: each queue sends its packets in the
// order they were appended and each packet's cells in the order they were
// taken. The solver picks one appended packet, and the harness counts the
// packets of its queue ahead of it and then checks every cell it sends.
module fv_bm_order
  import cs_bm_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      reset_i,
    input logic        [BM_CFG_FORMAL.num_input-1:0] cell_valid_i,
    input cs_bm_cell_t [BM_CFG_FORMAL.num_input-1:0] cell_i,
    input logic        [ BM_CFG_FORMAL.num_port-1:0] port_credit_i,
    input logic        [ BM_CFG_FORMAL.num_port-1:0] pfc_rx_valid_i,
    input cs_bm_pfc_t  [ BM_CFG_FORMAL.num_port-1:0] pfc_rx_i,
    input logic        [                    T_W-1:0] t_ns_i,
    input logic                                      pick_i
);

  localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL;
  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_port;
  localparam int unsigned NQ = CFG.num_prio;
  localparam int unsigned NC = CFG.num_cell;
  localparam int unsigned FRESH_W = $clog2(NC + 1);
  localparam int unsigned DELAY_STAGES = (CFG.free_delay > 4) ? CFG.free_delay - 4 : 1;
  localparam int unsigned MAX_CELLS = (CFG.max_len + CELL_BYTES - 1) / CELL_BYTES;
  localparam int unsigned INDEX_W = $clog2(MAX_CELLS + 1);
  localparam int unsigned PACKETS_W = $clog2(NC + 1);

  // ---------------------------------------------------------------------------
  // Design and environment
  // ---------------------------------------------------------------------------

  logic                               rst_ni;
  logic                               running;
  logic           [           NI-1:0] cell_credit;
  logic                               enq_rsp_valid;
  cs_bm_enq_rsp_t                     enq_rsp;
  logic                               deq_valid;
  cs_bm_deq_t                         deq;
  logic                               soft_reset;
  logic                               init_done;
  cs_bm_conf_t                        conf;
  logic           [NUM_INPUT_MAX-1:0] input_enable;
  logic                               append_valid;
  cs_bm_pkt_t                         append;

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
      .free_ready_o    (),
      .free_addr_o     (),
      .free_take_o     (),
      .link_wr_valid_o (),
      .link_wr_o       (),
      .append_valid_o  (append_valid),
      .append_o        (append),
      .free_valid_o    (),
      .free_o          (),
      .occ_o           (),
      .queue_status_o  (),
      .fresh_o         (),
      .delay_valid_o   (),
      .fill_o          (),
      .pending_o       (),
      .prefetch_count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Cells stored per input since its last append, in the order answered
  // ---------------------------------------------------------------------------

  logic [       NI-1:0][MAX_CELLS-1:0][ADDR_W-1:0] list_q;
  logic [       NI-1:0][  INDEX_W-1:0]             listed_q;
  logic [MAX_CELLS-1:0][   ADDR_W-1:0]             list_now;
  logic [  INDEX_W-1:0]                            listed_now;
  logic                                            stored;

  assign stored = enq_rsp_valid && !enq_rsp.drop;

  // The packet an append closes, with the answer of this cycle
  always_comb begin
    list_now   = list_q[append.input_idx];
    listed_now = listed_q[append.input_idx];
    if (stored && enq_rsp.input_idx == append.input_idx && listed_now < INDEX_W'(MAX_CELLS)) begin
      list_now[listed_now] = enq_rsp.addr;
      listed_now = listed_now + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      for (int i = 0; i < NI; i++) begin
        if (append_valid && append.input_idx == INPUT_W'(i)) begin
          listed_q[i] <= '0;
        end else if (stored && enq_rsp.input_idx == INPUT_W'(i)
                     && listed_q[i] < INDEX_W'(MAX_CELLS)) begin
          list_q[i][listed_q[i]] <= enq_rsp.addr;
          listed_q[i] <= listed_q[i] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packets per queue appended and not yet sent to their eop
  // ---------------------------------------------------------------------------

  logic [NP-1:0][NQ-1:0][PACKETS_W-1:0] packets_q;
  logic                                 deq_eop;

  assign deq_eop = deq_valid && deq.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packets_q <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        for (int r = 0; r < NQ; r++) begin
          packets_q[p][r] <= packets_q[p][r]
              + PACKETS_W'(append_valid && append.port == PORT_W'(p) && append.prio == PRIO_W'(r))
              - PACKETS_W'(deq_eop && deq.port == PORT_W'(p) && deq.prio == PRIO_W'(r));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The followed packet
  // ---------------------------------------------------------------------------

  logic                             start;
  logic                             following_q;
  logic                             done_q;
  logic [   PORT_W-1:0]             port_q;
  logic [   PRIO_W-1:0]             prio_q;
  logic [MAX_CELLS-1:0][ADDR_W-1:0] cells_q;
  logic [  INDEX_W-1:0]             count_q;
  logic [    LEN_W-1:0]             length_q;
  logic                             bad_q;
  logic [PACKETS_W-1:0]             ahead_q;
  logic [  INDEX_W-1:0]             sent_q;
  logic                             ours;
  logic                             turn;

  assign start = rst_ni && pick_i && append_valid && !following_q && !done_q;
  assign ours  = following_q && deq_valid && deq.port == port_q && deq.prio == prio_q;
  assign turn  = ours && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q <= 1'b0;
      done_q      <= 1'b0;
      ahead_q     <= '0;
      sent_q      <= '0;
    end else if (start) begin
      following_q <= 1'b1;
      port_q <= append.port;
      prio_q <= append.prio;
      cells_q <= list_now;
      count_q <= listed_now;
      length_q <= append.length;
      bad_q <= append.bad;
      ahead_q     <= packets_q[append.port][append.prio]
          - PACKETS_W'(deq_eop && deq.port == append.port && deq.prio == append.prio);
      sent_q <= '0;
    end else if (following_q && ours) begin
      if (ahead_q != '0) begin
        if (deq.eop) ahead_q <= ahead_q - 1'b1;
      end else if (deq.eop) begin
        following_q <= 1'b0;
        done_q      <= 1'b1;
      end else begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // The appended packet is exactly the cells its input stored, first
      // cell first
      if (append_valid) begin
        assert (int'(append.input_idx) < NI);
        assert (INDEX_W'(append.cells) == listed_now);
        assert (listed_now != '0 && append.first == list_now[0]);
      end

      // In its turn, the followed packet leaves whole, in order, with its
      // length on the sop and its bad mark on every cell
      if (turn) begin
        assert (sent_q < count_q);
        assert (deq.addr == cells_q[sent_q]);
        assert (deq.sop == (sent_q == '0));
        assert (deq.eop == (sent_q == count_q - 1'b1));
        assert (deq.bad == bad_q);
        if (deq.sop) assert (deq.length == length_q);
      end
    end
  end

`ifdef FV_COVER
  // A followed packet of several cells sent behind another of its queue,
  // and a cut packet sent
  logic behind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) behind_q <= 1'b0;
    else if (start) behind_q <= packets_q[append.port][append.prio] != '0;
  end

  always_comb begin
    if (rst_ni) begin
      cover (turn && deq.eop && count_q > INDEX_W'(1) && behind_q);
      cover (turn && deq.eop && bad_q);
    end
  end
`endif

endmodule
