// Occupancy counters, admission at sop, release at each free and the XOFF
// state. Every change to the counters goes through one record a cycle for the
// ingress operation (an admission, a release, or both for a sop cut at once)
// and one for a free, formed in the decision stage and written a cycle later.
// The snapshot stage reads the counters of the next operation's target one
// cycle ahead, and both stages add in the records that have not reached the
// counters yet, so back-to-back operations on one input and priority see each
// other with no hold. The snapshot and decision stages are in
// cs_bm_account_decide and the XOFF state in cs_bm_account_xoff, and this
// module keeps the counters and writes them.
module cs_bm_account
  import cs_bm_pkg::*;
  import cs_bm_account_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic soft_reset_i,

    // Only the pools, thresholds and levels are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cs_bm_conf_t conf_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Target of the operation in the decision stage next cycle, and the cell
    // that the ingress takes in this cycle as an admission of its packet
    input logic         [INPUT_W-1:0] target_input_i,
    input logic         [ PRIO_W-1:0] target_prio_i,
    input cs_bm_admit_t               take_i,
    // Cells the operation releases, with the target
    input logic         [CELLS_W-1:0] release_cells_i,

    // Decision stage. Both bits mark a sop cut at once, which counts only its
    // stored cell.
    input  logic            op_admit_i,
    input  logic            op_release_i,
    output cs_bm_decision_t decision_o,

    input logic               free_valid_i,
    input logic [INPUT_W-1:0] free_input_i,
    input logic [ PRIO_W-1:0] free_prio_i,

    output cs_bm_occ_t                                       occ_o,
    output logic       [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned NUM_PRIO = CFG.num_prio;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic         [COUNT_W-1:0] occ_q         [NUM_INPUT] [NUM_PRIO];
  logic         [COUNT_W-1:0] shared_q      [NUM_INPUT] [NUM_PRIO];
  logic         [COUNT_W-1:0] hdr_q         [NUM_INPUT] [NUM_PRIO];
  logic         [COUNT_W-1:0] in_shared_q   [NUM_INPUT];
  logic         [COUNT_W-1:0] pool_q;
  cs_bm_occ_t                 occ;

  op_record_t                 op_record_q;
  free_record_t               free_record_q;

  // ---------------------------------------------------------------------------
  // Snapshot and decision stages
  // ---------------------------------------------------------------------------

  op_record_t                 op_record;
  free_record_t               free_record;

  cs_bm_account_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .conf_i         (conf_i),
      .occ_i          (occ),
      .target_input_i (target_input_i),
      .target_prio_i  (target_prio_i),
      .take_i         (take_i),
      .release_cells_i(release_cells_i),
      .op_admit_i     (op_admit_i),
      .op_release_i   (op_release_i),
      .decision_o     (decision_o),
      .free_valid_i   (free_valid_i),
      .free_input_i   (free_input_i),
      .free_prio_i    (free_prio_i),
      .op_record_i    (op_record_q),
      .free_record_i  (free_record_q),
      .op_record_o    (op_record),
      .free_record_o  (free_record)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_record_q   <= '0;
      free_record_q <= '0;
    end else if (soft_reset_i) begin
      op_record_q   <= '0;
      free_record_q <= '0;
    end else begin
      op_record_q   <= op_record;
      free_record_q <= free_record;
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------

  sum_t op_occ_new;
  sum_t op_shared_new;
  sum_t op_hdr_new;
  sum_t op_in_shared_new;
  sum_t free_occ_new;
  sum_t free_shared_new;
  sum_t free_hdr_new;
  sum_t free_in_shared_new;
  logic free_same_input;
  sum_t pool_new;
  logic free_same;
  logic free_from_shared;
  sum_t op_pool_delta;

  assign free_same_input = free_record_q.valid && op_record_q.valid
      && (free_record_q.input_idx == op_record_q.input_idx);

  assign free_same = free_record_q.valid && free_record_q.same;
  assign free_from_shared = free_record_q.valid && free_record_q.from_shared;
  assign op_pool_delta = op_record_q.shared_delta;

  assign op_occ_new = widen(op_record_q.occ) + op_record_q.occ_delta - sum_t'(free_same);
  assign op_shared_new = widen(
      op_record_q.shared
  ) + op_record_q.shared_delta - sum_t'(free_same && free_record_q.from_shared);
  assign op_hdr_new = widen(
      op_record_q.hdr
  ) + op_record_q.hdr_delta - sum_t'(free_same && free_record_q.from_hdr);
  assign op_in_shared_new = widen(
      op_record_q.in_shared
  ) + op_record_q.shared_delta - sum_t'(free_same_input && free_record_q.from_shared);

  assign free_occ_new = widen(free_record_q.occ) - sum_t'(1);
  assign free_shared_new = widen(free_record_q.shared) - sum_t'(free_record_q.from_shared);
  assign free_hdr_new = widen(free_record_q.hdr) - sum_t'(free_record_q.from_hdr);
  assign free_in_shared_new = widen(free_record_q.in_shared) - sum_t'(free_record_q.from_shared);

  assign pool_new = widen(pool_q) + op_pool_delta - sum_t'(free_from_shared);

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_input
    logic op_input_hit;
    logic free_input_hit;

    assign op_input_hit   = op_record_q.valid && (op_record_q.input_idx == INPUT_W'(i));
    assign free_input_hit = free_record_q.valid && (free_record_q.input_idx == INPUT_W'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_shared_q[i] <= '0;
      end else if (soft_reset_i) begin
        in_shared_q[i] <= '0;
      end else if (op_input_hit) begin
        in_shared_q[i] <= COUNT_W'(op_in_shared_new);
      end else if (free_input_hit) begin
        in_shared_q[i] <= COUNT_W'(free_in_shared_new);
      end
    end

    for (genvar p = 0; p < NUM_PRIO; p++) begin : g_prio
      logic op_hit;
      logic free_hit;

      assign op_hit = op_input_hit && (op_record_q.prio == PRIO_W'(p));
      assign free_hit = free_input_hit && !free_record_q.same && (free_record_q.prio == PRIO_W'(p));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          occ_q[i][p]    <= '0;
          shared_q[i][p] <= '0;
          hdr_q[i][p]    <= '0;
        end else if (soft_reset_i) begin
          occ_q[i][p]    <= '0;
          shared_q[i][p] <= '0;
          hdr_q[i][p]    <= '0;
        end else if (op_hit) begin
          occ_q[i][p]    <= COUNT_W'(op_occ_new);
          shared_q[i][p] <= COUNT_W'(op_shared_new);
          hdr_q[i][p]    <= COUNT_W'(op_hdr_new);
        end else if (free_hit) begin
          occ_q[i][p]    <= COUNT_W'(free_occ_new);
          shared_q[i][p] <= COUNT_W'(free_shared_new);
          hdr_q[i][p]    <= COUNT_W'(free_hdr_new);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q <= '0;
    end else if (soft_reset_i) begin
      pool_q <= '0;
    end else begin
      pool_q <= COUNT_W'(pool_new);
    end
  end

  // ---------------------------------------------------------------------------
  // XOFF
  // ---------------------------------------------------------------------------

  cs_bm_account_xoff #(
      .CFG(CFG)
  ) u_xoff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_reset_i(soft_reset_i),
      .conf_i      (conf_i),
      .occ_i       (occ),
      .xoff_o      (xoff_o)
  );

  // ---------------------------------------------------------------------------
  // Occupancy out
  // ---------------------------------------------------------------------------

  always_comb begin
    occ = '0;
    occ.pool_use = pool_q;
    for (int i = 0; i < NUM_INPUT; i++) begin
      occ.input_shared[i] = in_shared_q[i];
      for (int p = 0; p < NUM_PRIO; p++) begin
        occ.occupancy[i][p]    = occ_q[i][p];
        occ.shared_use[i][p]   = shared_q[i][p];
        occ.headroom_use[i][p] = hdr_q[i][p];
      end
    end
  end

  assign occ_o = occ;

  // Assertions
`ifndef SYNTHESIS
  if (NUM_INPUT > NUM_INPUT_MAX || NUM_PRIO > NUM_PRIO_MAX) begin : g_size_check
    $error("cs_bm_account: configured sizes exceed the index fields");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); controls_known_a :
  assert property (!$isunknown({op_admit_i, op_release_i, free_valid_i, soft_reset_i}))
  else $error("accounting control unknown");

  free_in_range_a :
  assert property (free_valid_i |->
      int'(free_input_i) < int'(NUM_INPUT) && int'(free_prio_i) < int'(NUM_PRIO))
  else $error("free of input %0d, priority %0d", free_input_i, free_prio_i);

  idle_record_a :
  assert property (!op_record_q.valid |-> op_record_q.shared_delta == '0
      && op_record_q.hdr_delta == '0)
  else $error("record that is not valid carries a shared or headroom delta");

  op_counters_range_a :
  assert property (op_record_q.valid |-> op_occ_new >= 0 && op_shared_new >= 0 && op_hdr_new >= 0
      && op_in_shared_new >= 0 && op_occ_new <= sum_t'(CFG.num_cell))
  else
    $error(
        "counter of input %0d, priority %0d out of range", op_record_q.input_idx, op_record_q.prio
    );

  free_counters_range_a :
  assert property (free_record_q.valid && !free_record_q.same |-> free_occ_new >= 0
      && free_shared_new >= 0 && free_hdr_new >= 0 && free_in_shared_new >= 0)
  else
    $error(
        "counter of input %0d, priority %0d below zero", free_record_q.input_idx, free_record_q.prio
    );

  pool_range_a :
  assert property (pool_new >= 0 && pool_q <= conf_i.shared_size)
  else $error("shared pool use %0d out of range", pool_q);

  // The counters add up: shared and headroom are parts of the occupancy, the
  // shared use of an input is the sum over its priorities, and the pool the
  // sum over the inputs.
  logic counters_consistent;

  always_comb begin
    int unsigned input_sum;
    int unsigned pool_sum;
    counters_consistent = 1'b1;
    pool_sum = 0;
    for (int i = 0; i < NUM_INPUT; i++) begin
      input_sum = 0;
      for (int p = 0; p < NUM_PRIO; p++) begin
        input_sum += int'(shared_q[i][p]);
        if (int'(shared_q[i][p]) + int'(hdr_q[i][p]) > int'(occ_q[i][p])) begin
          counters_consistent = 1'b0;
        end
        if (conf_i.credit_mode[i] && (shared_q[i][p] != '0 || hdr_q[i][p] != '0)) begin
          counters_consistent = 1'b0;
        end
      end
      if (input_sum != int'(in_shared_q[i])) begin
        counters_consistent = 1'b0;
      end
      pool_sum += int'(in_shared_q[i]);
    end
    if (pool_sum != int'(pool_q)) begin
      counters_consistent = 1'b0;
    end
  end

  counters_consistent_a :
  assert property (counters_consistent)
  else $error("occupancy counters disagree");
`endif

endmodule
