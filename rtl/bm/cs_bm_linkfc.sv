// Link flow control: PFC requests of the PFC inputs and credit returns of the
// credit inputs.
//
// Each PFC input holds one request whose payload follows the registered XOFF
// state of its lossless priorities. The request is raised at every change of
// that state and again REFRESH_NS after the last taken request while any
// priority is in XOFF. Each credit input sums its returned credits per
// priority and sends one sum at a time, the waiting transfer's count growing
// until it is taken. Enabling a credit input, or a soft reset with it enabled,
// first sends one set transfer per priority with the configured credits.
module cs_bm_linkfc
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input  logic                                                    clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                    soft_reset_i,
    // Of the active set only the modes, credits, pause and refresh are read,
    // and the enables and XOFF state keep the widths of the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_conf_t                                             conf_i,
    input  logic              [NUM_INPUT_MAX-1:0]                   input_enable_i,
    input  logic              [          T_W-1:0]                   t_ns_i,
    // XOFF state of the accounting
    input  logic              [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Credit returns
    input  logic                                                    free_valid_i,
    // The address of a freed cell is of no use here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_free_t                                             free_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                    credit_ret_valid_i,
    input  cs_bm_credit_ret_t                                       credit_ret_i,
    // PFC requests to the MACs of the inputs
    output logic              [CFG.num_input-1:0]                   pfc_tx_valid_o,
    output cs_bm_pfc_t        [CFG.num_input-1:0]                   pfc_tx_o,
    input  logic              [CFG.num_input-1:0]                   pfc_tx_ready_i,
    // Credits to the senders of the inputs
    output logic              [CFG.num_input-1:0]                   credit_tx_valid_o,
    output cs_bm_credit_t     [CFG.num_input-1:0]                   credit_tx_o,
    input  logic              [CFG.num_input-1:0]                   credit_tx_ready_i
);

  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_prio;
  localparam int unsigned HALF_W = T_W / 2;

  // Credit sums keep one bit above a transfer's count, so a sum past 2^14 - 1
  // goes out in two transfers.
  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam logic [SUM_W-1:0] COUNT_MAX = SUM_W'({COUNT_W{1'b1}});
  localparam logic [NUM_PRIO_MAX-1:0] PRIO_LIVE = NUM_PRIO_MAX'((1 << NP) - 1);

  logic [T_W-1:0] t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_q <= '0;
    end else begin
      t_q <= t_ns_i;
    end
  end

  for (genvar i = 0; i < NI; i++) begin : g_input

    // -------------------------------------------------------------------------
    // PFC
    // -------------------------------------------------------------------------

    logic [NUM_PRIO_MAX-1:0] pause;
    logic [NUM_PRIO_MAX-1:0] pause_q;
    logic                    pfc_input;
    logic                    pfc_pending_q;
    logic                    pfc_changed;
    logic                    pfc_valid;
    logic                    pfc_take;
    logic                    pfc_take_q;
    logic                    refresh_armed_q;
    logic [      HALF_W-1:0] deadline_low_q;
    logic                    deadline_carry_q;
    logic [      HALF_W-1:0] deadline_high_q;
    logic [      HALF_W-1:0] deadline_high_next_q;
    logic                    deadline_high_equal;
    logic                    deadline_high_next_equal;
    logic                    deadline_low_reached;
    logic                    refresh_due;

    assign pfc_input                = !conf_i.credit_mode[i];
    assign pause                    = pfc_input ? xoff_i[i] & conf_i.lossless[i] & PRIO_LIVE : '0;
    assign pfc_changed              = pause != pause_q;
    assign pfc_valid                = pfc_pending_q || pfc_changed;
    assign pfc_take                 = pfc_valid && pfc_tx_ready_i[i];

    // The deadline is the take time plus REFRESH_NS. The low half and its
    // carry are added the cycle after the take and the high half is compared
    // for equality with its two candidates, to avoid a 64-bit add.
    assign deadline_high_equal      = t_ns_i[T_W-1:HALF_W] == deadline_high_q;
    assign deadline_high_next_equal = t_ns_i[T_W-1:HALF_W] == deadline_high_next_q;
    assign deadline_low_reached     = t_ns_i[HALF_W-1:0] >= deadline_low_q;

    always_comb begin
      if (!deadline_carry_q) begin
        refresh_due = !deadline_high_equal || deadline_low_reached;
      end else begin
        refresh_due = !(deadline_high_equal || deadline_high_next_equal)
            || (deadline_high_next_equal && deadline_low_reached);
      end
      refresh_due = refresh_due && refresh_armed_q && !pfc_valid && !pfc_take_q && pause != '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pause_q              <= '0;
        pfc_pending_q        <= 1'b0;
        pfc_take_q           <= 1'b0;
        refresh_armed_q      <= 1'b0;
        deadline_low_q       <= '0;
        deadline_carry_q     <= 1'b0;
        deadline_high_q      <= '0;
        deadline_high_next_q <= '0;
      end else begin
        pause_q       <= pause;
        pfc_pending_q <= (pfc_valid && !pfc_tx_ready_i[i]) || refresh_due;
        pfc_take_q    <= pfc_take;
        if (pfc_take) begin
          refresh_armed_q <= 1'b1;
        end
        if (pfc_take_q) begin
          {deadline_carry_q, deadline_low_q} <= (HALF_W + 1)'(t_q[HALF_W-1:0])
              + (HALF_W + 1)'(conf_i.refresh_ns);
          deadline_high_q <= t_q[T_W-1:HALF_W];
          deadline_high_next_q <= t_q[T_W-1:HALF_W] + 1'b1;
        end
      end
    end

    // A new state is offered in the cycle it appears, so the unit adds no
    // cycle to the XOFF latency
    assign pfc_tx_valid_o[i] = pfc_valid;

    always_comb begin
      pfc_tx_o[i] = '0;
      pfc_tx_o[i].class_enable = pfc_input ? conf_i.lossless[i] & PRIO_LIVE : '0;
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        pfc_tx_o[i].pause_time[p] = pause[p] ? conf_i.pause_quanta : '0;
      end
    end

    // -------------------------------------------------------------------------
    // Credits
    // -------------------------------------------------------------------------

    logic                               credit_live;
    logic                               credit_enable_q;
    logic                               credit_start;
    logic [NUM_PRIO_MAX-1:0]            returned;
    logic [NUM_PRIO_MAX-1:0]            returned_twice;
    logic [NUM_PRIO_MAX-1:0]            set_pending_q;
    logic [NUM_PRIO_MAX-1:0]            set_pending;
    logic [NUM_PRIO_MAX-1:0][SUM_W-1:0] sum_q;
    logic [NUM_PRIO_MAX-1:0][SUM_W-1:0] sum_next;
    logic [NUM_PRIO_MAX-1:0]            waiting;
    logic                               credit_valid_q;
    logic [      PRIO_W-1:0]            credit_prio_q;
    logic                               credit_set_q;
    logic [      PRIO_W-1:0]            last_prio_q;
    logic                               credit_take;
    logic [      PRIO_W-1:0]            next_prio;
    logic                               next_set;
    logic                               next_valid;
    logic [     COUNT_W-1:0]            sum_count;
    logic [      PRIO_W-1:0]            candidate;

    assign credit_live  = conf_i.credit_mode[i] && input_enable_i[i];
    assign credit_start = credit_live && (!credit_enable_q || soft_reset_i);
    assign credit_take  = credit_tx_valid_o[i] && credit_tx_ready_i[i];

    // Returns of this input, by priority
    always_comb begin
      returned       = '0;
      returned_twice = '0;
      for (int p = 0; p < int'(NP); p++) begin
        logic from_free;
        logic from_discard;
        from_free = free_valid_i && 32'(free_i.input_idx) == i && 32'(free_i.prio) == p;
        from_discard = credit_ret_valid_i && 32'(credit_ret_i.input_idx) == i
            && 32'(credit_ret_i.prio) == p;
        returned[p] = from_free || from_discard;
        returned_twice[p] = from_free && from_discard;
      end
    end

    // Set transfers go first. A priority's returns are dropped until its
    // set transfer is taken, since the set replaces the sender's count.
    always_comb begin
      set_pending = set_pending_q;
      if (credit_take && credit_set_q) begin
        set_pending[credit_prio_q] = 1'b0;
      end
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        if (!credit_live || soft_reset_i || credit_start || set_pending_q[p]) begin
          sum_next[p] = '0;
        end else begin
          sum_next[p] = sum_q[p] + SUM_W'(returned[p]) + SUM_W'(returned_twice[p]);
          if (credit_take && !credit_set_q && 32'(credit_prio_q) == p) begin
            sum_next[p] = sum_next[p] - SUM_W'(sum_count);
          end
        end
      end
      if (credit_start) begin
        set_pending = PRIO_LIVE;
      end else if (!credit_live) begin
        set_pending = '0;
      end
    end

    // Next transfer: the lowest pending set, else the next priority after the
    // last one sent that has a sum. Whether a sum is left is decided without
    // the subtraction, which is too slow to sit in front of the choice.
    always_comb begin
      waiting   = '0;
      candidate = '0;
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        waiting[p] = returned[p] || (sum_q[p] != '0 && !(credit_take && !credit_set_q
            && 32'(credit_prio_q) == p && !sum_q[p][SUM_W-1]));
        if (!credit_live || soft_reset_i || credit_start || set_pending_q[p]) begin
          waiting[p] = 1'b0;
        end
      end
      next_prio = '0;
      next_set  = 1'b0;
      if (set_pending != '0) begin
        next_set = 1'b1;
        for (int p = NUM_PRIO_MAX - 1; p >= 0; p--) begin
          if (set_pending[p]) begin
            next_prio = PRIO_W'(p);
          end
        end
      end else begin
        for (int step = NUM_PRIO_MAX; step >= 1; step--) begin
          candidate = (credit_take ? credit_prio_q : last_prio_q) + PRIO_W'(step);
          if (waiting[candidate]) begin
            next_prio = candidate;
          end
        end
      end
      next_valid = credit_live && (set_pending != '0 || waiting != '0);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_enable_q <= 1'b0;
        set_pending_q   <= '0;
        sum_q           <= '0;
        credit_valid_q  <= 1'b0;
        credit_prio_q   <= '0;
        credit_set_q    <= 1'b0;
        last_prio_q     <= PRIO_W'(NUM_PRIO_MAX - 1);
      end else begin
        credit_enable_q <= credit_live;
        set_pending_q   <= set_pending;
        sum_q           <= sum_next;
        if (credit_take) begin
          last_prio_q <= credit_prio_q;
        end
        if (!credit_valid_q || credit_take || credit_start || !credit_live) begin
          credit_valid_q <= next_valid;
          credit_prio_q  <= next_prio;
          credit_set_q   <= next_set;
        end
      end
    end

    assign sum_count = sum_q[credit_prio_q] > COUNT_MAX ? COUNT_W'(COUNT_MAX)
        : COUNT_W'(sum_q[credit_prio_q]);

    // Disabling the input withdraws a waiting transfer at once
    assign credit_tx_valid_o[i] = credit_valid_q && credit_live;
    assign credit_tx_o[i].prio = credit_prio_q;
    assign credit_tx_o[i].set = credit_set_q;
    assign credit_tx_o[i].count = credit_set_q ? conf_i.credits[i][credit_prio_q] : sum_count;

    // Assertions
`ifndef SYNTHESIS
    pfc_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pfc_tx_valid_o[i] && !pfc_tx_ready_i[i] |=> pfc_tx_valid_o[i])
    else $error("PFC request of input %0d withdrawn before it was taken", i);

    pfc_raised_for_a_reason_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pfc_tx_valid_o[i] && !$past(
        pfc_tx_valid_o[i] && !pfc_tx_ready_i[i]
    ) |-> pfc_changed || $past(
        refresh_due
    ))
    else $error("PFC request of input %0d with no change and no refresh due", i);

    credit_only_when_live_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_tx_valid_o[i] |-> credit_live)
    else $error("credit transfer on input %0d, which is not an enabled credit input", i);

    credit_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_tx_valid_o[i] && !credit_tx_ready_i[i] && credit_live && !soft_reset_i
        |=> !credit_live
        || (credit_tx_valid_o[i] && $stable(
        credit_tx_o[i].prio
    ) && $stable(
        credit_tx_o[i].set
    )))
    else $error("credit transfer of input %0d withdrawn or changed before it was taken", i);

    credit_count_grows_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_tx_valid_o[i] && !credit_tx_ready_i[i] && !credit_tx_o[i].set && credit_live
        && !soft_reset_i |=> !credit_live || credit_tx_o[i].count >= $past(
        credit_tx_o[i].count
    ))
    else $error("waiting credit count of input %0d went down", i);

    credit_count_nonzero_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_tx_valid_o[i] && !credit_tx_o[i].set |-> credit_tx_o[i].count != '0)
    else $error("empty credit transfer on input %0d", i);

    // A sum at the top of its range would wrap and lose credits
    for (genvar p = 0; p < NUM_PRIO_MAX; p++) begin : g_sum_check
      credit_sum_kept_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) sum_q[p] < SUM_W'(2 ** SUM_W - 2))
      else $error("credit sum of input %0d priority %0d at the top of its range", i, p);
    end

    logic [NUM_PRIO_MAX-1:0] sum_left;
    always_comb begin
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        sum_left[p] = sum_next[p] != '0;
      end
    end

    waiting_matches_sum_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waiting == sum_left)
    else $error("credit input %0d: waiting priorities disagree with the sums", i);

    set_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_tx_valid_o[i] && credit_tx_o[i].set |-> (set_pending_q & ((NUM_PRIO_MAX'(1)
        << credit_prio_q) - 1'b1)) == '0)
    else $error("set transfer of input %0d out of priority order", i);
`endif
  end

  // Assertions
`ifndef SYNTHESIS
  free_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> 32'(free_i.input_idx) < NI && 32'(free_i.prio) < NP)
  else $error("free record outside the configured counts");

  credit_ret_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_ret_valid_i |-> 32'(credit_ret_i.input_idx) < NI && 32'(credit_ret_i.prio) < NP
      && conf_i.credit_mode[credit_ret_i.input_idx])
  else $error("credit return for an input that is not a credit input");
`endif

endmodule
