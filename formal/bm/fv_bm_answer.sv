// Formal harness of cs_bm_ingress: every taken cell is answered exactly three
// cycles after its take, and every cell presented is taken within the bound
module fv_bm_answer
  import cs_bm_pkg::*;
(
    input logic                                                            clk_i,
    input logic                                                            reset_i,
    input logic                                                            soft_reset_i,
    input logic                                                            init_done_i,
    input cs_bm_conf_t                                                     conf_i,
    input logic            [          NUM_INPUT_MAX-1:0]                   input_enable_i,
    input logic            [BM_CFG_FORMAL.num_input-1:0]                   cell_valid_i,
    input cs_bm_cell_t     [BM_CFG_FORMAL.num_input-1:0]                   cell_i,
    input logic                                                            free_ready_i,
    input logic            [                 ADDR_W-1:0]                   free_addr_i,
    input cs_bm_decision_t                                                 decision_i,
    // Choice of the followed cell
    input logic                                                            pick_i,
    input logic            [                INPUT_W-1:0]                   pick_input_i
);

  localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL;
  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_port;
  localparam int unsigned DEPTH = CFG.in_depth;
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned INPUT_IDX_W = (NI > 1) ? $clog2(NI) : 1;
  localparam int unsigned ANSWER_DELAY = 3;

  // A cell has at most DEPTH - 1 cells of its own input ahead of it. Round
  // robin lets every other input take at most one cell before each of those
  // and one before the cell itself, so at most DEPTH * NI - 1 takes come
  // first. One cell is taken in every cycle but the slots of stall
  // operations. Each input has at most one of those while the cell waits,
  // because its next one needs a take and then stall_cycles cycles with the
  // input's queue empty, so the take comes at most DEPTH * NI + NI cycles
  // after the cell is presented.
  localparam int unsigned TAKE_MAX = DEPTH * NI + NI;
  localparam int unsigned STALL = CFG.stall_cycles;
  localparam int unsigned STALL_W = $clog2(STALL + 1);
  localparam int unsigned AGE_W = $clog2(TAKE_MAX + 2);
  // The cycles since a take reach past the stall count
  localparam int unsigned SINCE_W = $clog2(((TAKE_MAX > STALL) ? TAKE_MAX : STALL) + 2);
  localparam int unsigned BUDGET_W = AGE_W + 2;

  // ---------------------------------------------------------------------------
  // Design and environment
  // ---------------------------------------------------------------------------

  logic                                              rst_ni;
  logic                                              running;
  logic           [            NI-1:0][         3:0] held;
  logic           [            NI-1:0]               cell_credit;
  logic                                              enq_rsp_valid;
  cs_bm_enq_rsp_t                                    enq_rsp;
  logic                                              free_take;
  logic           [            NI-1:0][CREDIT_W-1:0] stored;
  logic           [            NI-1:0]               granted;
  logic           [            NI-1:0][CREDIT_W-1:0] owed;
  logic                                              take;
  logic           [            NI-1:0]               pop;
  logic           [   INPUT_IDX_W-1:0]               winner;
  logic           [   INPUT_IDX_W-1:0]               round_robin;
  logic                                              loaded;
  logic           [$clog2(NI + 1)-1:0]               load_count;
  logic                                              stage1_valid;
  logic           [       INPUT_W-1:0]               stage1_input;
  logic                                              stage2_valid;
  logic           [       INPUT_W-1:0]               stage2_input;
  logic           [            NI-1:0]               ask;
  logic           [            NI-1:0][ STALL_W-1:0] stall_count;
  logic           [            NI-1:0]               in_packet;
  logic                                              stall_fire;
  logic           [       INPUT_W-1:0]               stall_input;
  logic                                              stage1_stall;
  logic                                              stage2_stall;

  /* verilator lint_off PINCONNECTEMPTY */
  fv_bm_env #(
      .CFG(CFG)
  ) u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reset_i       (reset_i),
      .soft_reset_i  (soft_reset_i),
      .init_done_i   (init_done_i),
      .conf_i        (conf_i),
      .input_enable_i(input_enable_i),
      .cell_valid_i  (cell_valid_i),
      .cell_credit_i (cell_credit),
      .sender_held_o (held),
      .port_credit_i ('0),
      .deq_valid_i   (1'b0),
      .deq_i         ('0),
      .port_held_o   (),
      .running_o     (running)
  );

  fv_bm_ingress_dut u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_reset_i   (soft_reset_i),
      .init_done_i    (init_done_i),
      .input_enable_i (input_enable_i),
      .credit_mode_i  (conf_i.credit_mode),
      .cell_valid_i   (cell_valid_i),
      .cell_i         (cell_i),
      .cell_credit_o  (cell_credit),
      .enq_rsp_valid_o(enq_rsp_valid),
      .enq_rsp_o      (enq_rsp),
      .free_ready_i   (free_ready_i),
      .free_addr_i    (free_addr_i),
      .free_take_o    (free_take),
      .decision_i     (decision_i),
      .link_wr_valid_o(),
      .append_valid_o (),
      .stored_o       (stored),
      .granted_o      (granted),
      .owed_o         (owed),
      .take_o         (take),
      .pop_o          (pop),
      .winner_o       (winner),
      .round_robin_o  (round_robin),
      .loaded_o       (loaded),
      .load_count_o   (load_count),
      .stage1_valid_o (stage1_valid),
      .stage1_input_o (stage1_input),
      .stage2_valid_o (stage2_valid),
      .stage2_input_o (stage2_input),
      .ask_o          (ask),
      .stall_count_o  (stall_count),
      .in_packet_o    (in_packet),
      .stall_fire_o   (stall_fire),
      .stall_input_o  (stall_input),
      .stage1_stall_o (stage1_stall),
      .stage2_stall_o (stage2_stall)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The free list has an address whenever one is taken, as the addresses
  // proof shows on the top level, and never-used ones right after reset.
  always_comb begin
    if (rst_ni && (free_take || !loaded)) assume (free_ready_i);
  end

  // ---------------------------------------------------------------------------
  // Takes and answers
  // ---------------------------------------------------------------------------

  logic [ANSWER_DELAY:1]                  take_q;
  logic [ANSWER_DELAY:1][INPUT_IDX_W-1:0] winner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
    end else begin
      take_q <= {take_q[ANSWER_DELAY-1:1], take};
    end
  end

  always_ff @(posedge clk_i) begin
    winner_q <= {winner_q[ANSWER_DELAY-1:1], winner};
  end

  // Cells queued per input, counted here
  logic [NI-1:0][CREDIT_W-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int i = 0; i < NI; i++) begin
        queued_q[i] <= queued_q[i] + CREDIT_W'(cell_valid_i[i]) - CREDIT_W'(pop[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The followed cell
  // ---------------------------------------------------------------------------

  logic [INPUT_IDX_W-1:0] pick_input;
  logic                   start;
  logic                   following_q;
  logic                   done_q;
  logic [INPUT_IDX_W-1:0] input_q;
  logic [   CREDIT_W-1:0] ahead_q;
  logic [      AGE_W-1:0] age_q;
  logic                   taken;

  assign pick_input = INPUT_IDX_W'(pick_input_i);
  assign start = rst_ni && pick_i && int'(pick_input_i) < NI && cell_valid_i[pick_input]
      && !following_q && !done_q;
  assign taken = following_q && pop[input_q] && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q <= 1'b0;
      done_q      <= 1'b0;
      input_q     <= '0;
      ahead_q     <= '0;
      age_q       <= '0;
    end else if (start) begin
      following_q <= 1'b1;
      input_q     <= pick_input;
      ahead_q     <= queued_q[pick_input] - CREDIT_W'(pop[pick_input]);
      age_q       <= AGE_W'(1);
    end else if (following_q) begin
      if (taken) begin
        following_q <= 1'b0;
        done_q      <= 1'b1;
      end else begin
        if (pop[input_q]) ahead_q <= ahead_q - 1'b1;
        if (age_q != '1) age_q <= age_q + 1'b1;
      end
    end
  end

  // Cycles since each input's last take, and the inputs that had a stall
  // operation while the cell waits and took a cell after it
  logic [      NI-1:0][SINCE_W-1:0] since_take_q;
  logic [      NI-1:0]            spent_q;
  logic [      NI-1:0]            took_since_q;
  logic [BUDGET_W-1:0]            holds_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_take_q <= '1;
      spent_q      <= '0;
      took_since_q <= '0;
    end else begin
      for (int j = 0; j < NI; j++) begin
        if (pop[j]) since_take_q[j] <= SINCE_W'(1);
        else if (since_take_q[j] != '1) since_take_q[j] <= since_take_q[j] + 1'b1;
        if (!following_q || taken) begin
          spent_q[j]      <= 1'b0;
          took_since_q[j] <= 1'b0;
        end else begin
          if (stall_fire && stall_input == INPUT_W'(j)) spent_q[j] <= 1'b1;
          if (spent_q[j] && pop[j]) took_since_q[j] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    holds_left = BUDGET_W'(NI);
    for (int j = 0; j < NI; j++) holds_left = holds_left - BUDGET_W'(spent_q[j]);
  end

  // Takes that may still come before the followed cell: every cell ahead of
  // it, and for every other input one take for each of those and one more if
  // round robin reaches that input before the followed one
  function automatic int unsigned distance(logic [INPUT_IDX_W-1:0] from,
                                           logic [INPUT_IDX_W-1:0] to);
    return (to >= from) ? int'(to) - int'(from) : int'(to) + NI - int'(from);
  endfunction

  logic [BUDGET_W-1:0] takes_left;
  logic [BUDGET_W-1:0] budget;

  always_comb begin
    takes_left = BUDGET_W'(ahead_q) * BUDGET_W'(NI);
    for (int j = 0; j < NI; j++) begin
      if (INPUT_IDX_W'(j) != input_q && distance(
              round_robin, INPUT_IDX_W'(j)
          ) < distance(
              round_robin, input_q
          )) begin
        takes_left = takes_left + 1'b1;
      end
    end
    budget = BUDGET_W'(age_q) + takes_left + holds_left;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Answer exactly three cycles after each take, for that take's input
      assert (enq_rsp_valid == take_q[ANSWER_DELAY]);
      if (enq_rsp_valid) assert (enq_rsp.input_idx == INPUT_W'(winner_q[ANSWER_DELAY]));

      // Take within the bound
      if (taken) assert (age_q <= AGE_W'(TAKE_MAX));
      if (following_q) assert (budget <= BUDGET_W'(TAKE_MAX));
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Stages hold the takes of the last two cycles
      assert (stage1_valid == take_q[1]);
      assert (stage2_valid == take_q[2]);
      if (stage1_valid) assert (stage1_input == INPUT_W'(winner_q[1]));
      if (stage2_valid) assert (stage2_input == INPUT_W'(winner_q[2]));

      // Start-up: the addresses ahead are loaded one a cycle, then the
      // queues are granted in the first cycle of init_done
      assert (loaded == (u_env.init_count_q >= NI));
      if (!loaded) assert (load_count == ($clog2(NI + 1))'(u_env.init_count_q));
      if (running) assert (loaded);
      for (int i = 0; i < NI; i++) begin
        if (granted[i]) assert (running);
        assert (stored[i] == queued_q[i]);
        if (granted[i]) begin
          assert ((CREDIT_W + 4)'(owed[i]) + (CREDIT_W + 4)'(cell_credit[i])
              + (CREDIT_W + 4)'(held[i]) + (CREDIT_W + 4)'(stored[i])
              == (CREDIT_W + 4)'(DEPTH));
        end else begin
          assert (owed[i] == '0);
          assert (!cell_credit[i]);
          assert (held[i] == '0);
          assert (stored[i] == '0);
        end
      end

      // Stall operations run in slots that took nothing
      if (stage1_stall) assert (!take_q[1]);
      if (stage2_stall) assert (!take_q[2]);
      if (stage1_stall) assert (int'(stage1_input) < NI);
      for (int j = 0; j < NI; j++) begin
        assert (stall_count[j] <= STALL_W'(STALL));
        if (ask[j]) assert (stall_count[j] == STALL_W'(STALL));
        assert (since_take_q[j] != '0);
        if (since_take_q[j] == SINCE_W'(1)) assert (take_q[1] && winner_q[1] == INPUT_IDX_W'(j));
        if (since_take_q[j] == SINCE_W'(2)) assert (take_q[2] && winner_q[2] == INPUT_IDX_W'(j));
        // An input counts from the cycle after its last take
        if (stall_count[j] != '0) begin
          assert ((SINCE_W + 1)'(stall_count[j]) + 1 <= (SINCE_W + 1)'(since_take_q[j]));
        end
        // A stall operation restarts its input's count
        if (stage1_stall && stage1_input == INPUT_W'(j)) assert (stall_count[j] == '0);
        if (stage2_stall && stage2_input == INPUT_W'(j)) assert (stall_count[j] <= STALL_W'(1));
        if (took_since_q[j]) assert (spent_q[j]);
        if (spent_q[j]) begin
          assert (following_q);
          assert (!ask[j]);
          if (!took_since_q[j]) begin
            assert (!(take_q[1] && winner_q[1] == INPUT_IDX_W'(j)));
            assert (!(take_q[2] && winner_q[2] == INPUT_IDX_W'(j)));
            assert (!in_packet[j] || (stage1_stall && stage1_input == INPUT_W'(j))
                || (stage2_stall && stage2_input == INPUT_W'(j)));
          end else begin
            assert (since_take_q[j] < age_q);
          end
        end
      end

      // The followed cell is still queued behind the cells ahead of it
      if (following_q) begin
        assert (age_q != '0);
        assert (int'(input_q) < NI);
        assert (ahead_q < stored[input_q]);
        assert (granted[input_q]);
      end
    end
  end

`ifdef FV_COVER
  // Every wait up to the bound, each reached from reset or not at all
  always_comb begin
    if (rst_ni) for (int k = 1; k <= TAKE_MAX; k++) cover (taken && age_q == AGE_W'(k));
  end
`endif

endmodule
