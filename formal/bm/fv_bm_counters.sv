// Formal harness of cs_bm_account: the occupancy, shared, headroom,
// input-shared and pool counters equal the cells they count, and each sop is
// decided by the admission rule on those counts
module fv_bm_counters
  import cs_bm_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       reset_i,
    input logic                                       soft_reset_i,
    input cs_bm_conf_t                                conf_i,
    // Operation two cycles ahead, as the ingress takes its cell, and what
    // the take and the target carry when no operation follows
    input logic         [                        1:0] next_kind_i,
    input logic         [                INPUT_W-1:0] next_input_i,
    input logic         [                 PRIO_W-1:0] next_prio_i,
    input logic         [                CELLS_W-1:0] next_cells_i,
    input cs_bm_admit_t                               idle_take_i,
    input logic         [                INPUT_W-1:0] idle_input_i,
    input logic         [                 PRIO_W-1:0] idle_prio_i,
    input logic         [                CELLS_W-1:0] idle_release_i,
    // Cells of the packets in progress stored, and packets ended at their
    // last cell
    input logic         [BM_CFG_FORMAL.num_input-1:0] store_i,
    input logic         [BM_CFG_FORMAL.num_input-1:0] end_i,
    // Cells leaving on deq
    input logic                                       free_valid_i,
    input logic         [                INPUT_W-1:0] free_input_i,
    input logic         [                 PRIO_W-1:0] free_prio_i
);

  localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL;
  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NQ = CFG.num_prio;
  localparam int unsigned MAX_CELLS = (CFG.max_len + CELL_BYTES - 1) / CELL_BYTES;
  localparam int unsigned POOL_CELLS = CFG.num_cell - NI - CFG.free_delay;
  localparam int unsigned INPUT_IDX_W = (NI > 1) ? $clog2(NI) : 1;
  localparam int unsigned PRIO_IDX_W = (NQ > 1) ? $clog2(NQ) : 1;

  // Signed sums of counters and levels
  localparam int unsigned SUM_W = COUNT_W + 3;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t widen(logic [COUNT_W-1:0] value);
    return sum_t'({3'b000, value});
  endfunction

  localparam logic [1:0] OP_NONE = 2'd0;
  localparam logic [1:0] OP_ADMIT = 2'd1;
  localparam logic [1:0] OP_RELEASE = 2'd2;
  localparam logic [1:0] OP_CUT = 2'd3;

  // ---------------------------------------------------------------------------
  // Design and environment
  // ---------------------------------------------------------------------------

  logic                                  rst_ni;
  logic                                  running;
  cs_bm_admit_t                          take;
  logic            [INPUT_W-1:0]         target_input;
  logic            [ PRIO_W-1:0]         target_prio;
  logic            [        1:0]         next_kind_q;
  logic            [INPUT_W-1:0]         next_input_q;
  logic            [ PRIO_W-1:0]         next_prio_q;
  logic            [CELLS_W-1:0]         next_cells_q;
  logic            [        1:0]         op_kind_q;
  logic            [INPUT_W-1:0]         op_input_q;
  logic            [ PRIO_W-1:0]         op_prio_q;
  logic            [CELLS_W-1:0]         op_cells_q;
  logic                                  op_admit;
  logic                                  op_release;
  logic            [CELLS_W-1:0]         release_cells;
  cs_bm_decision_t                       decision;
  cs_bm_occ_t                            occ;
  logic                                  record_op_valid;
  logic            [INPUT_W-1:0]         record_op_input;
  logic            [ PRIO_W-1:0]         record_op_prio;
  logic            [COUNT_W-1:0]         record_op_occ;
  logic            [COUNT_W-1:0]         record_op_shared;
  logic            [COUNT_W-1:0]         record_op_hdr;
  logic            [COUNT_W-1:0]         record_op_in_shared;
  logic                                  record_free_valid;
  logic                                  record_free_same;
  logic                                  record_free_from_shared;
  logic                                  record_free_from_hdr;
  logic            [INPUT_W-1:0]         record_free_input;
  logic            [ PRIO_W-1:0]         record_free_prio;
  logic            [COUNT_W-1:0]         record_free_occ;
  logic            [COUNT_W-1:0]         record_free_shared;
  logic            [COUNT_W-1:0]         record_free_hdr;
  logic            [COUNT_W-1:0]         record_free_in_shared;
  logic            [COUNT_W+2:0]         write_op_occ;
  logic            [COUNT_W+2:0]         write_op_shared;
  logic            [COUNT_W+2:0]         write_op_hdr;
  logic            [COUNT_W+2:0]         write_op_in_shared;
  logic            [COUNT_W+2:0]         write_free_occ;
  logic            [COUNT_W+2:0]         write_free_shared;
  logic            [COUNT_W+2:0]         write_free_hdr;
  logic            [COUNT_W+2:0]         write_free_in_shared;
  logic            [COUNT_W+2:0]         write_pool;
  logic            [     NI-1:0][NQ-1:0] stage_take_select;
  logic            [     NI-1:0]         stage_take_input_select;
  logic            [CELLS_W-1:0]         stage_take_cells;
  logic                                  stage_take_op_match_input;
  logic                                  stage_take_op_match;
  logic                                  stage_take_op_counted;
  logic                                  stage_take_free_match_input;
  logic                                  stage_take_free_match;
  logic            [INPUT_W-1:0]         stage_target_input;
  logic            [ PRIO_W-1:0]         stage_target_prio;
  logic            [COUNT_W+2:0]         stage_release_count;
  logic                                  stage_op_match_input;
  logic                                  stage_op_match;
  logic                                  stage_op_counted;
  logic                                  stage_free_match_input;
  logic                                  stage_free_match;

  /* verilator lint_off PINCONNECTEMPTY */
  fv_bm_env #(
      .CFG(CFG)
  ) u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reset_i       (reset_i),
      .soft_reset_i  (soft_reset_i),
      .init_done_i   (running),
      .conf_i        (conf_i),
      .input_enable_i('0),
      .cell_valid_i  ('0),
      .cell_credit_i ('0),
      .sender_held_o (),
      .port_credit_i ('0),
      .deq_valid_i   (1'b0),
      .deq_i         ('0),
      .port_held_o   (),
      .running_o     (running)
  );

  fv_bm_account_dut u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .soft_reset_i           (soft_reset_i),
      .conf_i                 (conf_i),
      .target_input_i         (target_input),
      .target_prio_i          (target_prio),
      .take_i                 (take),
      .op_admit_i             (op_admit),
      .op_release_i           (op_release),
      .release_cells_i        (release_cells),
      .decision_o             (decision),
      .free_valid_i           (free_valid_i),
      .free_input_i           (free_input_i),
      .free_prio_i            (free_prio_i),
      .occ_o                  (occ),
      .xoff_o                 (),
      .op_valid_o             (record_op_valid),
      .op_input_o             (record_op_input),
      .op_prio_o              (record_op_prio),
      .op_occ_o               (record_op_occ),
      .op_shared_o            (record_op_shared),
      .op_hdr_o               (record_op_hdr),
      .op_in_shared_o         (record_op_in_shared),
      .free_valid_o           (record_free_valid),
      .free_same_o            (record_free_same),
      .free_from_shared_o     (record_free_from_shared),
      .free_from_hdr_o        (record_free_from_hdr),
      .free_input_o           (record_free_input),
      .free_prio_o            (record_free_prio),
      .free_occ_o             (record_free_occ),
      .free_shared_o          (record_free_shared),
      .free_hdr_o             (record_free_hdr),
      .free_in_shared_o       (record_free_in_shared),
      .op_occ_new_o           (write_op_occ),
      .op_shared_new_o        (write_op_shared),
      .op_hdr_new_o           (write_op_hdr),
      .op_in_shared_new_o     (write_op_in_shared),
      .free_occ_new_o         (write_free_occ),
      .free_shared_new_o      (write_free_shared),
      .free_hdr_new_o         (write_free_hdr),
      .free_in_shared_new_o   (write_free_in_shared),
      .pool_new_o             (write_pool),
      .take_select_o          (stage_take_select),
      .take_input_select_o    (stage_take_input_select),
      .take_cells_o           (stage_take_cells),
      .take_op_match_input_o  (stage_take_op_match_input),
      .take_op_match_o        (stage_take_op_match),
      .take_op_counted_o      (stage_take_op_counted),
      .take_free_match_input_o(stage_take_free_match_input),
      .take_free_match_o      (stage_take_free_match),
      .target_input_o         (stage_target_input),
      .target_prio_o          (stage_target_prio),
      .release_count_o        (stage_release_count),
      .op_match_input_o       (stage_op_match_input),
      .op_match_o             (stage_op_match),
      .op_counted_o           (stage_op_counted),
      .free_match_input_o     (stage_free_match_input),
      .free_match_o           (stage_free_match)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Packets and cells, as the ingress and the egress move them
  // ---------------------------------------------------------------------------

  // Packet in progress per input: its priority, the cells reserved at its
  // sop and the cells stored so far. Cells of ended packets wait per input
  // and priority until they leave.
  logic [NI-1:0]                           open_q;
  logic [NI-1:0][ PRIO_W-1:0]              prio_q;
  logic [NI-1:0][CELLS_W-1:0]              cells_q;
  logic [NI-1:0][CELLS_W-1:0]              kept_q;
  logic [NI-1:0][     NQ-1:0][COUNT_W-1:0] queued_q;
  logic [NI-1:0][     NQ-1:0][COUNT_W-1:0] queued_d;

  // The take carries an admission's cell two cycles ahead of its decision,
  // and the target names the operation one cycle ahead
  always_comb begin
    take = idle_take_i;
    if (next_kind_i == OP_ADMIT || next_kind_i == OP_CUT) begin
      take.input_idx = next_input_i;
      take.prio      = next_prio_i;
      take.cells     = next_cells_i;
    end
    target_input = (next_kind_q != OP_NONE) ? next_input_q : idle_input_i;
    target_prio  = (next_kind_q != OP_NONE) ? next_prio_q : idle_prio_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_kind_q <= OP_NONE;
      op_kind_q   <= OP_NONE;
    end else begin
      next_kind_q <= next_kind_i;
      op_kind_q   <= next_kind_q;
    end
  end

  always_ff @(posedge clk_i) begin
    next_input_q <= next_input_i;
    next_prio_q  <= next_prio_i;
    next_cells_q <= next_cells_i;
    op_input_q   <= next_input_q;
    op_prio_q    <= next_prio_q;
    op_cells_q   <= next_cells_q;
  end

  // A sop cut at once is presented as the ingress does, as an admission that
  // names the cells it did not store
  assign op_admit   = op_kind_q == OP_ADMIT || op_kind_q == OP_CUT;
  assign op_release = op_kind_q == OP_RELEASE || op_kind_q == OP_CUT;
  // A release names its cells with its target, one cycle ahead, and the
  // packet stores nothing more in between
  logic [CELLS_W-1:0] release_q;

  always_comb begin
    if (next_kind_q == OP_RELEASE) release_cells = cells_q[next_input_q] - kept_q[next_input_q];
    else if (next_kind_q == OP_CUT) release_cells = next_cells_q - 1'b1;
    else release_cells = idle_release_i;
  end

  always_ff @(posedge clk_i) release_q <= release_cells;

  // Legal operations: an admission between packets, a sop cut at once, a
  // release of the cells a packet in progress has not stored (a cut, an
  // overlong packet or a sop inside it), stores up to the reservation, a
  // packet end at its last cell, and a deq of a cell of an ended packet
  always_comb begin
    if (rst_ni) begin
      if (op_kind_q != OP_NONE) assume (int'(op_input_q) < NI);
      if (op_admit) begin
        assume (!open_q[op_input_q]);
        assume (int'(op_prio_q) < NQ);
        assume (op_cells_q >= CELLS_W'(1) && op_cells_q <= CELLS_W'(MAX_CELLS));
      end
      if (op_kind_q == OP_CUT) assume (op_cells_q > CELLS_W'(1));
      if (op_kind_q == OP_RELEASE) begin
        assume (open_q[op_input_q]);
        assume (op_prio_q == prio_q[op_input_q]);
        assume (kept_q[op_input_q] < cells_q[op_input_q]);
        assume (release_q == cells_q[op_input_q] - kept_q[op_input_q]);
      end
      for (int i = 0; i < NI; i++) begin
        if (store_i[i]) assume (open_q[i] && kept_q[i] < cells_q[i]);
        if (end_i[i]) assume (open_q[i] && kept_q[i] == cells_q[i]);
        if (op_kind_q != OP_NONE && int'(op_input_q) == i) assume (!store_i[i] && !end_i[i]);
        if (next_kind_q == OP_RELEASE && int'(next_input_q) == i) assume (!store_i[i] && !end_i[i]);
        assume (!(store_i[i] && end_i[i]));
      end
      if (free_valid_i) begin
        assume (int'(free_input_i) < NI && int'(free_prio_i) < NQ);
        assume (queued_q[free_input_i][free_prio_i] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counters, updated in the cycle of each operation
  // ---------------------------------------------------------------------------

  logic        [     NI-1:0][     NQ-1:0][COUNT_W-1:0] occ_q;
  logic        [     NI-1:0][     NQ-1:0][COUNT_W-1:0] shared_q;
  logic        [     NI-1:0][     NQ-1:0][COUNT_W-1:0] hdr_q;
  logic        [     NI-1:0][COUNT_W-1:0]              in_shared_q;
  logic        [COUNT_W-1:0]                           pool_q;

  logic        [     NI-1:0][     NQ-1:0][COUNT_W-1:0] occ_d;
  logic        [     NI-1:0][     NQ-1:0][COUNT_W-1:0] shared_d;
  logic        [     NI-1:0][     NQ-1:0][COUNT_W-1:0] hdr_d;
  logic        [     NI-1:0][COUNT_W-1:0]              in_shared_d;
  logic        [COUNT_W-1:0]                           pool_d;

  logic                                                admit;

  // The thresholds may change in any cycle, and a sop is decided on those in
  // force one cycle before its decision. The interface lets a sop see either
  // set while a change is being applied.
  cs_bm_conf_t                                         conf_q;

  always_ff @(posedge clk_i) conf_q <= conf_i;

  always_comb begin
    logic                   credit;
    logic                   lossless;
    sum_t                   reserved;
    sum_t                   over;
    sum_t                   placed;
    logic                   shared_ok;
    logic                   hdr_ok;
    logic [    COUNT_W-1:0] release_left;
    logic [    COUNT_W-1:0] from_hdr;
    logic [    COUNT_W-1:0] from_shared;
    logic [INPUT_IDX_W-1:0] ti;
    logic [ PRIO_IDX_W-1:0] tp;
    logic [INPUT_IDX_W-1:0] fi;
    logic [ PRIO_IDX_W-1:0] fp;

    occ_d       = occ_q;
    shared_d    = shared_q;
    hdr_d       = hdr_q;
    in_shared_d = in_shared_q;
    pool_d      = pool_q;
    admit       = 1'b0;
    ti          = INPUT_IDX_W'(op_input_q);
    tp          = PRIO_IDX_W'(op_prio_q);
    fi          = INPUT_IDX_W'(free_input_i);
    fp          = PRIO_IDX_W'(free_prio_i);
    credit      = conf_i.credit_mode[ti];
    lossless    = conf_i.lossless[ti][tp];
    reserved    = widen(occ_q[ti][tp]) - widen(shared_q[ti][tp]) - widen(hdr_q[ti][tp]);
    over        = reserved + sum_t'(op_cells_q) - widen(conf_i.reserved[ti][tp]);
    shared_ok   = 1'b0;
    hdr_ok      = 1'b0;
    placed      = '0;

    // Admission: reserved cells first, then the shared pool, then headroom,
    // with the remainder never split
    if (op_admit) begin
      if (credit) begin
        admit = widen(occ_q[ti][tp]) + sum_t'(op_cells_q) <= widen(conf_i.credits[ti][tp]);
      end else begin
        shared_ok = widen(pool_q) + over <= widen(conf_q.t_h) &&
            widen(in_shared_q[ti]) + over <= widen(conf_q.t_h_n);
        hdr_ok = lossless && widen(hdr_q[ti][tp]) + over <= widen(conf_i.headroom[ti][tp]);
        admit = over <= 0 || shared_ok || hdr_ok;
      end
      // A sop cut at once counts its stored cell alone, in the reserved pool
      // if any of its n cells fit there (over < n), else where the rest went
      placed = (op_kind_q == OP_CUT) ? sum_t'(over >= sum_t'(op_cells_q)) : over;
      if (admit) begin
        occ_d[ti][tp] = occ_d[ti][tp]
            + ((op_kind_q == OP_CUT) ? COUNT_W'(1) : COUNT_W'(op_cells_q));
        if (!credit && over > 0) begin
          if (shared_ok) begin
            shared_d[ti][tp] = shared_d[ti][tp] + COUNT_W'(placed);
            in_shared_d[ti]  = in_shared_d[ti] + COUNT_W'(placed);
            pool_d           = pool_d + COUNT_W'(placed);
          end else begin
            hdr_d[ti][tp] = hdr_d[ti][tp] + COUNT_W'(placed);
          end
        end
      end
    end

    // Release of the cells a packet did not store: headroom first, then
    // shared, then reserved
    if (op_kind_q == OP_RELEASE) begin
      release_left = COUNT_W'(release_q);
      from_hdr = (hdr_d[ti][tp] < release_left) ? hdr_d[ti][tp] : release_left;
      release_left = release_left - from_hdr;
      from_shared = (shared_d[ti][tp] < release_left) ? shared_d[ti][tp] : release_left;
      occ_d[ti][tp] = occ_d[ti][tp] - COUNT_W'(release_q);
      hdr_d[ti][tp] = hdr_d[ti][tp] - from_hdr;
      shared_d[ti][tp] = shared_d[ti][tp] - from_shared;
      in_shared_d[ti] = in_shared_d[ti] - from_shared;
      pool_d = pool_d - from_shared;
    end

    // A cell leaving, after the operation of the same cycle
    if (free_valid_i) begin
      occ_d[fi][fp] = occ_d[fi][fp] - 1'b1;
      if (hdr_d[fi][fp] != '0) begin
        hdr_d[fi][fp] = hdr_d[fi][fp] - 1'b1;
      end else if (shared_d[fi][fp] != '0) begin
        shared_d[fi][fp] = shared_d[fi][fp] - 1'b1;
        in_shared_d[fi]  = in_shared_d[fi] - 1'b1;
        pool_d           = pool_d - 1'b1;
      end
    end
  end

  // Reference and packet state, and the reference of one cycle before, which
  // is what the design's counters show
  logic [     NI-1:0][     NQ-1:0][COUNT_W-1:0] occ_p;
  logic [     NI-1:0][     NQ-1:0][COUNT_W-1:0] shared_p;
  logic [     NI-1:0][     NQ-1:0][COUNT_W-1:0] hdr_p;
  logic [     NI-1:0][COUNT_W-1:0]              in_shared_p;
  logic [COUNT_W-1:0]                           pool_p;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q       <= '0;
      shared_q    <= '0;
      hdr_q       <= '0;
      in_shared_q <= '0;
      pool_q      <= '0;
      occ_p       <= '0;
      shared_p    <= '0;
      hdr_p       <= '0;
      in_shared_p <= '0;
      pool_p      <= '0;
      open_q      <= '0;
      queued_q    <= '0;
    end else begin
      occ_q       <= occ_d;
      shared_q    <= shared_d;
      hdr_q       <= hdr_d;
      in_shared_q <= in_shared_d;
      pool_q      <= pool_d;
      occ_p       <= occ_q;
      shared_p    <= shared_q;
      hdr_p       <= hdr_q;
      in_shared_p <= in_shared_q;
      pool_p      <= pool_q;

      queued_q    <= queued_d;
      for (int i = 0; i < NI; i++) begin
        if (op_kind_q == OP_ADMIT && admit && int'(op_input_q) == i) begin
          open_q[i]  <= 1'b1;
          prio_q[i]  <= op_prio_q;
          cells_q[i] <= op_cells_q;
          kept_q[i]  <= CELLS_W'(1);
        end else if ((op_kind_q == OP_RELEASE && int'(op_input_q) == i) || end_i[i]) begin
          open_q[i] <= 1'b0;
        end else if (store_i[i]) begin
          kept_q[i] <= kept_q[i] + 1'b1;
        end
      end
    end
  end

  // Cells of ended packets waiting to leave
  always_comb begin
    queued_d = queued_q;
    for (int i = 0; i < NI; i++) begin
      if ((op_kind_q == OP_RELEASE && int'(op_input_q) == i) || end_i[i]) begin
        queued_d[i][prio_q[i]] = queued_d[i][prio_q[i]] + COUNT_W'(kept_q[i]);
      end
    end
    if (op_kind_q == OP_CUT && admit) begin
      queued_d[op_input_q][op_prio_q] = queued_d[op_input_q][op_prio_q] + 1'b1;
    end
    if (free_valid_i) begin
      queued_d[free_input_i][free_prio_i] = queued_d[free_input_i][free_prio_i] - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [COUNT_W+4:0] occupancy_sum;

  always_comb begin
    occupancy_sum = '0;
    for (int i = 0; i < NI; i++) begin
      for (int p = 0; p < NQ; p++) occupancy_sum = occupancy_sum + (COUNT_W + 5)'(occ_q[i][p]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The counters show the reference two cycles after each change. The
      // reference decides each sop by the admission rule on the counts of
      // every earlier operation and free, so a sop the design decides
      // otherwise shows up here two cycles later.
      assert (occ.pool_use == pool_p);
      for (int i = 0; i < NUM_INPUT_MAX; i++) begin
        assert (occ.input_shared[i] == ((i < NI) ? in_shared_p[i%NI] : '0));
        for (int p = 0; p < NUM_PRIO_MAX; p++) begin
          if (i < NI && p < NQ) begin
            assert (occ.occupancy[i][p] == occ_p[i%NI][p%NQ]);
            assert (occ.shared_use[i][p] == shared_p[i%NI][p%NQ]);
            assert (occ.headroom_use[i][p] == hdr_p[i%NI][p%NQ]);
          end else begin
            assert (occ.occupancy[i][p] == '0);
            assert (occ.shared_use[i][p] == '0);
            assert (occ.headroom_use[i][p] == '0);
          end
        end
      end

      // The reference counts the cells of ended packets still in the buffer
      // and the whole reservation of each packet in progress, and the pools
      // never hold more than the buffer can give addresses to
      for (int i = 0; i < NI; i++) begin
        for (int p = 0; p < NQ; p++) begin
          assert ((COUNT_W + 1)'(occ_q[i][p]) == (COUNT_W + 1)'(queued_q[i][p])
              + ((open_q[i] && int'(prio_q[i]) == p) ? (COUNT_W + 1)'(cells_q[i]) : '0));
        end
      end
      assert (occupancy_sum <= (COUNT_W + 5)'(POOL_CELLS));
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [COUNT_W-1:0] pool_total;
    if (rst_ni) begin
      pool_total = '0;
      for (int i = 0; i < NI; i++) begin
        logic [COUNT_W-1:0] input_total;
        input_total = '0;
        for (int p = 0; p < NQ; p++) begin
          input_total = input_total + shared_q[i][p];
          assert (widen(shared_q[i][p]) + widen(hdr_q[i][p]) <= widen(occ_q[i][p]));
          if (conf_i.credit_mode[i]) begin
            assert (shared_q[i][p] == '0 && hdr_q[i][p] == '0);
            assert (occ_q[i][p] <= conf_i.credits[i][p]);
          end else begin
            assert (occ_q[i][p] - shared_q[i][p] - hdr_q[i][p] <= conf_i.reserved[i][p]);
            assert (hdr_q[i][p] <= conf_i.headroom[i][p]);
            if (!conf_i.lossless[i][p]) assert (hdr_q[i][p] == '0);
          end
        end
        assert (in_shared_q[i] == input_total);
        pool_total = pool_total + in_shared_q[i];
        if (open_q[i]) begin
          assert (int'(prio_q[i]) < NQ);
          assert (kept_q[i] >= CELLS_W'(1) && kept_q[i] <= cells_q[i]);
          assert (cells_q[i] <= CELLS_W'(MAX_CELLS));
        end
      end
      assert (pool_q == pool_total);
      assert (pool_q <= conf_i.shared_size);

`ifdef FV_LEMMAS
      // The records in flight carry the counts they were formed on, which
      // are the counts the design shows now
      if (record_op_valid) begin
        assert (int'(record_op_input) < NI && int'(record_op_prio) < NQ);
        assert (record_op_occ == occ.occupancy[record_op_input][record_op_prio]);
        assert (record_op_shared == occ.shared_use[record_op_input][record_op_prio]);
        assert (record_op_hdr == occ.headroom_use[record_op_input][record_op_prio]);
        assert (record_op_in_shared == occ.input_shared[record_op_input]);
      end
      if (record_free_valid) begin
        assert (int'(record_free_input) < NI && int'(record_free_prio) < NQ);
        assert (record_free_occ == occ.occupancy[record_free_input][record_free_prio]);
        assert (record_free_shared == occ.shared_use[record_free_input][record_free_prio]);
        assert (record_free_hdr == occ.headroom_use[record_free_input][record_free_prio]);
        assert (record_free_in_shared == occ.input_shared[record_free_input]);
        assert (record_free_same == (record_op_valid && record_op_input == record_free_input
            && record_op_prio == record_free_prio));
        assert (!(record_free_from_shared && record_free_from_hdr));
        if (!record_free_same) begin
          assert (record_free_from_hdr == (record_free_hdr != '0));
          assert (record_free_from_shared == (!record_free_from_hdr && record_free_shared != '0));
        end
      end

      // The stages hold the operations the harness presented, and the hits
      // of the records on the taken cell and on the target
      if (next_kind_q == OP_ADMIT || next_kind_q == OP_CUT) begin
        for (int i = 0; i < NI; i++) begin
          assert (stage_take_input_select[i] == (int'(next_input_q) == i));
          for (int p = 0; p < NQ; p++) begin
            assert (stage_take_select[i][p] == (int'(next_input_q) == i && int'(next_prio_q) == p));
          end
        end
        assert (stage_take_cells == next_cells_q);
        if (record_op_valid) begin
          assert (stage_take_op_match_input == (record_op_input == next_input_q));
          assert (stage_take_op_match == (record_op_input == next_input_q
              && record_op_prio == next_prio_q));
          assert (stage_take_op_counted == stage_take_op_match);
        end
        if (record_free_valid) begin
          assert (stage_take_free_match_input == (record_free_input == next_input_q));
          assert (stage_take_free_match == (record_free_input == next_input_q
              && record_free_prio == next_prio_q));
        end
      end
      if (op_kind_q != OP_NONE) begin
        assert (stage_target_input == op_input_q && stage_target_prio == op_prio_q);
        if (record_op_valid) begin
          assert (stage_op_match_input == (record_op_input == op_input_q));
          assert (stage_op_match == (record_op_input == op_input_q && record_op_prio == op_prio_q));
          assert (stage_op_counted == stage_op_match);
        end
        if (record_free_valid) begin
          assert (stage_free_match_input == (record_free_input == op_input_q));
          assert (stage_free_match == (record_free_input == op_input_q
              && record_free_prio == op_prio_q));
        end
      end
      if (op_release) assert (stage_release_count == (COUNT_W + 3)'(release_q));

      // The counters the write stage makes of them are the reference
      assert (write_pool == (COUNT_W + 3)'(pool_q));
      for (int i = 0; i < NI; i++) begin
        logic op_input_hit;
        logic free_input_hit;
        op_input_hit   = record_op_valid && int'(record_op_input) == i;
        free_input_hit = record_free_valid && int'(record_free_input) == i;
        if (op_input_hit)
          assert (write_op_in_shared == (COUNT_W + 3)'(in_shared_q[i]));
          else if (free_input_hit)
            assert (write_free_in_shared == (COUNT_W + 3)'(in_shared_q[i]));
            else assert (occ.input_shared[i] == in_shared_q[i]);
        for (int p = 0; p < NQ; p++) begin
          if (op_input_hit && int'(record_op_prio) == p) begin
            assert (write_op_occ == (COUNT_W + 3)'(occ_q[i][p]));
            assert (write_op_shared == (COUNT_W + 3)'(shared_q[i][p]));
            assert (write_op_hdr == (COUNT_W + 3)'(hdr_q[i][p]));
          end else if (free_input_hit && !record_free_same && int'(record_free_prio) == p) begin
            assert (write_free_occ == (COUNT_W + 3)'(occ_q[i][p]));
            assert (write_free_shared == (COUNT_W + 3)'(shared_q[i][p]));
            assert (write_free_hdr == (COUNT_W + 3)'(hdr_q[i][p]));
          end else begin
            assert (occ.occupancy[i][p] == occ_q[i][p]);
            assert (occ.shared_use[i][p] == shared_q[i][p]);
            assert (occ.headroom_use[i][p] == hdr_q[i][p]);
          end
        end
      end
`endif
    end
  end

`ifdef FV_LEMMAS
  // The same bounds hold for the reference the design shows
  always_comb begin
    logic [COUNT_W+4:0] shown_sum;
    logic [COUNT_W-1:0] shown_pool;
    if (rst_ni) begin
      shown_sum  = '0;
      shown_pool = '0;
      for (int i = 0; i < NI; i++) begin
        logic [COUNT_W-1:0] input_total;
        input_total = '0;
        for (int p = 0; p < NQ; p++) begin
          shown_sum   = shown_sum + (COUNT_W + 5)'(occ_p[i][p]);
          input_total = input_total + shared_p[i][p];
          assert (widen(shared_p[i][p]) + widen(hdr_p[i][p]) <= widen(occ_p[i][p]));
          if (conf_i.credit_mode[i]) begin
            assert (shared_p[i][p] == '0 && hdr_p[i][p] == '0);
            assert (occ_p[i][p] <= conf_i.credits[i][p]);
          end else begin
            assert (occ_p[i][p] - shared_p[i][p] - hdr_p[i][p] <= conf_i.reserved[i][p]);
            assert (hdr_p[i][p] <= conf_i.headroom[i][p]);
            if (!conf_i.lossless[i][p]) assert (hdr_p[i][p] == '0);
          end
        end
        assert (in_shared_p[i] == input_total);
        shown_pool = shown_pool + in_shared_p[i];
      end
      assert (pool_p == shown_pool);
      assert (shown_sum <= (COUNT_W + 5)'(POOL_CELLS));
    end
  end

`endif

endmodule
