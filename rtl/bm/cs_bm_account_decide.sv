// Snapshot and decision stages of the accounting. The snapshot stage reads
// the counters of the next operation's target and sums the admission checks of
// the cell taken now, and the decision stage adds in the records still in
// flight, decides a sop and forms the records that the write stage applies a
// cycle later. A sop cut at once is decided for all its cells and counts
// only the stored one.
module cs_bm_account_decide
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

    // Only the pools and thresholds are read here, and only the counters of
    // the configured inputs and priorities.
    /* verilator lint_off UNUSEDSIGNAL */
    input cs_bm_conf_t conf_i,
    input cs_bm_occ_t  occ_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         [INPUT_W-1:0] target_input_i,
    input logic         [ PRIO_W-1:0] target_prio_i,
    input cs_bm_admit_t               take_i,
    input logic         [CELLS_W-1:0] release_cells_i,

    input  logic            op_admit_i,
    input  logic            op_release_i,
    output cs_bm_decision_t decision_o,

    input logic               free_valid_i,
    input logic [INPUT_W-1:0] free_input_i,
    input logic [ PRIO_W-1:0] free_prio_i,

    // Records in flight, and the records of this cycle
    input  op_record_t   op_record_i,
    input  free_record_t free_record_i,
    output op_record_t   op_record_o,
    output free_record_t free_record_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned NUM_PRIO = CFG.num_prio;
  localparam int unsigned INPUT_IDX_W = (NUM_INPUT > 1) ? $clog2(NUM_INPUT) : 1;
  localparam int unsigned PRIO_IDX_W = (NUM_PRIO > 1) ? $clog2(NUM_PRIO) : 1;

  // An index keeps the bits that the configured size needs, and the range
  // assertions check the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INPUT_IDX_W-1:0] input_index(input logic [INPUT_W-1:0] value);
    return INPUT_IDX_W'(value);
  endfunction

  function automatic logic [PRIO_IDX_W-1:0] prio_index(input logic [PRIO_W-1:0] value);
    return PRIO_IDX_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Snapshot stage
  // ---------------------------------------------------------------------------

  // The operation's target gets its counters as they will stand in the
  // decision stage. The admission checks are summed for the cell's own
  // priority, which is known early, and only an admission uses them, whose
  // target is that same priority.
  // A target needs no pool term here.
  /* verilator lint_off UNUSEDSIGNAL */
  forward_t target_forward_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INPUT_IDX_W-1:0] target_row;
  logic [PRIO_IDX_W-1:0] target_column;
  sum_t target_occ_now;
  sum_t target_shared_now;
  sum_t target_hdr_now;
  sum_t target_in_shared_now;

  forward_t check_forward;
  sum_t check_occ;
  sum_t check_shared;
  sum_t check_hdr;
  sum_t check_in_shared;
  sum_t check_pool;
  logic check_free_reserved;
  sum_t check_cells;
  sum_t check_reserved;
  sum_t check_headroom;
  sum_t check_credits;

  logic [INPUT_W-1:0] target_input_q;
  logic [PRIO_W-1:0] target_prio_q;
  logic [CELLS_W-1:0] target_cells_q;
  logic target_credit_q;
  logic target_lossless_q;
  sum_t base_occ_q;
  sum_t base_shared_q;
  sum_t base_hdr_q;
  sum_t base_in_shared_q;
  sum_t release_count_q;

  // Each check passes at or below zero
  sum_t check_credit_q;
  sum_t check_fit_q;
  sum_t check_over_q;
  sum_t check_pool_q;
  sum_t check_input_q;
  sum_t check_hdr_q;

  // Operation target
  assign target_row = input_index(target_input_i);
  assign target_column = prio_index(target_prio_i);
  assign target_forward_next = forward(op_record_i, free_record_i, target_input_i, target_prio_i);
  assign target_occ_now = widen(occ_i.occupancy[target_row][target_column]);
  assign target_shared_now = widen(occ_i.shared_use[target_row][target_column]);
  assign target_hdr_now = widen(occ_i.headroom_use[target_row][target_column]);
  assign target_in_shared_now = widen(occ_i.input_shared[target_row]);

  // The records formed in this cycle are compared with the next target now,
  // so that the decision stage reads the hits from flops.
  logic  op_valid;
  hits_t target_hits_q;

  always_ff @(posedge clk_i) begin
    target_hits_q <= hits_of(
        op_valid,
        target_input_q,
        target_prio_q,
        free_input_i,
        free_prio_i,
        target_input_i,
        target_prio_i
    );
  end

  always_ff @(posedge clk_i) begin
    target_input_q <= target_input_i;
    target_prio_q <= target_prio_i;
    release_count_q <= widen_cells(release_cells_i);
    base_occ_q <= target_occ_now + target_forward_next.occ - sum_t'(target_forward_next.free_occ);
    base_shared_q <= target_shared_now + target_forward_next.shared
        - sum_t'(target_forward_next.free_shared);
    base_hdr_q <= target_hdr_now + target_forward_next.hdr - sum_t'(target_forward_next.free_hdr);
    base_in_shared_q <= target_in_shared_now + target_forward_next.in_shared
        - sum_t'(target_forward_next.free_in_shared);
  end

  // Admission checks. The cell taken in this cycle is decoded now, so that
  // its counters are read through one-hot selects from flops in the next.
  logic  [NUM_INPUT-1:0][NUM_PRIO-1:0] take_select_q;
  logic  [NUM_INPUT-1:0]               take_input_select_q;
  logic  [  CELLS_W-1:0]               take_cells_q;
  hits_t                               take_hits_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_INPUT; i++) begin
      take_input_select_q[i] <= (take_i.input_idx == INPUT_W'(i));
      for (int p = 0; p < NUM_PRIO; p++) begin
        take_select_q[i][p] <= (take_i.input_idx == INPUT_W'(i)) && (take_i.prio == PRIO_W'(p));
      end
    end
    take_cells_q <= take_i.cells;
    take_hits_q <= hits_of(
        op_valid,
        target_input_q,
        target_prio_q,
        free_input_i,
        free_prio_i,
        take_i.input_idx,
        take_i.prio
    );
  end

  assign check_forward = forward_matched(op_record_i, free_record_i, take_hits_q);

  // Pool sizes of the sop, through the one-hot selects
  logic [COUNT_W-1:0] take_reserved;
  logic [COUNT_W-1:0] take_headroom;
  logic [COUNT_W-1:0] take_credits;
  logic               take_credit;
  logic               take_lossless;

  always_comb begin
    take_reserved = '0;
    take_headroom = '0;
    take_credits  = '0;
    take_credit   = 1'b0;
    take_lossless = 1'b0;
    for (int i = 0; i < NUM_INPUT; i++) begin
      if (take_input_select_q[i]) take_credit |= conf_i.credit_mode[i];
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (take_select_q[i][p]) begin
          take_reserved |= conf_i.reserved[i][p];
          take_headroom |= conf_i.headroom[i][p];
          take_credits |= conf_i.credits[i][p];
          take_lossless |= conf_i.lossless[i][p];
        end
      end
    end
  end

  always_comb begin
    check_occ = '0;
    check_shared = '0;
    check_hdr = '0;
    check_in_shared = '0;
    for (int i = 0; i < NUM_INPUT; i++) begin
      if (take_input_select_q[i]) check_in_shared |= widen(occ_i.input_shared[i]);
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (take_select_q[i][p]) begin
          check_occ |= widen(occ_i.occupancy[i][p]);
          check_shared |= widen(occ_i.shared_use[i][p]);
          check_hdr |= widen(occ_i.headroom_use[i][p]);
        end
      end
    end
  end

  assign check_pool = widen(occ_i.pool_use);
  assign check_reserved = widen(take_reserved);
  assign check_headroom = widen(take_headroom);
  assign check_credits = widen(take_credits);
  // The free of the record in flight leaves the reserved pool when it takes
  // neither headroom nor shared cells.
  assign check_free_reserved = check_forward.free_occ && !check_forward.free_shared
      && !check_forward.free_hdr;
  assign check_cells = widen_cells(take_cells_q);

  always_ff @(posedge clk_i) begin
    target_cells_q <= take_cells_q;
    target_credit_q <= take_credit;
    target_lossless_q <= take_lossless;

    // Each check is the reserved use occ - shared - hdr with the records in
    // flight, plus n - MIN, plus the counter it tests less its limit. In the
    // headroom check hdr drops out.
    check_credit_q <= add_terms(
        '{
            check_occ,
            check_forward.occ,
            plus_bit(!check_forward.free_occ),
            check_cells,
            ~check_credits,
            '0,
            '0,
            '0,
            '0,
            '0,
            '0,
            '0
        }
    );
    check_fit_q <= add_terms(
        '{
            check_occ,
            check_forward.occ,
            ~check_shared,
            ~check_forward.shared,
            ~check_hdr,
            ~check_forward.hdr,
            ~check_reserved,
            check_cells,
            plus_bit(!check_free_reserved),
            sum_t'(4),
            '0,
            '0
        }
    );
    check_over_q <= add_terms(
        '{
            check_occ,
            check_forward.occ,
            ~check_shared,
            ~check_forward.shared,
            ~check_hdr,
            ~check_forward.hdr,
            ~check_reserved,
            plus_bit(!check_free_reserved),
            sum_t'(4),
            '0,
            '0,
            '0
        }
    );
    check_pool_q <= add_terms(
        '{
            check_pool,
            check_forward.pool,
            check_occ,
            check_forward.occ,
            ~check_shared,
            ~check_forward.shared,
            ~check_hdr,
            ~check_forward.hdr,
            ~check_reserved,
            ~widen(conf_i.t_h),
            check_cells + sum_t'(5),
            plus_bit(!(check_forward.free_pool | check_free_reserved))
        }
    );
    check_input_q <= add_terms(
        '{
            check_in_shared,
            check_forward.in_shared,
            check_occ,
            check_forward.occ,
            ~check_shared,
            ~check_forward.shared,
            ~check_hdr,
            ~check_forward.hdr,
            ~check_reserved,
            ~widen(conf_i.t_h_n),
            check_cells + sum_t'(5),
            plus_bit(!(check_forward.free_in_shared | check_free_reserved))
        }
    );
    check_hdr_q <= add_terms(
        '{
            check_occ,
            check_forward.occ,
            ~check_shared,
            ~check_forward.shared,
            ~check_reserved,
            ~check_headroom,
            check_cells,
            plus_bit(!(check_forward.free_occ && !check_forward.free_shared)),
            sum_t'(3),
            '0,
            '0,
            '0
        }
    );
  end

  // ---------------------------------------------------------------------------
  // Decision stage
  // ---------------------------------------------------------------------------

  forward_t   target_forward;
  logic       target_free_reserved;
  sum_t       fit;
  sum_t       over;
  sum_t       credit_room;
  sum_t       pool_room;
  sum_t       input_room;
  sum_t       hdr_room;
  logic       fits_reserved;
  logic       shared_ok;
  logic       hdr_ok;
  logic       admit;
  cs_bm_iev_e admit_kind;
  sum_t       remainder;
  logic       to_shared;
  logic       to_hdr;

  assign target_forward = forward_matched(op_record_i, free_record_i, target_hits_q);
  // The record in flight changes the reserved use by occ - shared - hdr,
  // and its free takes a reserved cell when it takes neither of the others.
  assign target_free_reserved = target_forward.free_occ && !target_forward.free_shared
      && !target_forward.free_hdr;

  assign fit = add_terms(
      '{
          check_fit_q,
          target_forward.occ,
          ~target_forward.shared,
          ~target_forward.hdr,
          sum_t'(1),
          plus_bit(!target_free_reserved),
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign over = add_terms(
      '{
          check_over_q,
          target_forward.occ,
          ~target_forward.shared,
          ~target_forward.hdr,
          sum_t'(1),
          plus_bit(!target_free_reserved),
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign credit_room = add_terms(
      '{
          check_credit_q,
          target_forward.occ,
          plus_bit(!target_forward.free_occ),
          sum_t'(-1),
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign pool_room = add_terms(
      '{
          check_pool_q,
          target_forward.pool,
          target_forward.occ,
          ~target_forward.shared,
          ~target_forward.hdr,
          sum_t'(1),
          plus_bit(!(target_forward.free_pool | target_free_reserved)),
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign input_room = add_terms(
      '{
          check_input_q,
          target_forward.in_shared,
          target_forward.occ,
          ~target_forward.shared,
          ~target_forward.hdr,
          sum_t'(1),
          plus_bit(!(target_forward.free_in_shared | target_free_reserved)),
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign hdr_room = add_terms(
      '{
          check_hdr_q,
          target_forward.occ,
          ~target_forward.shared,
          '0,
          plus_bit(!(target_forward.free_occ && !target_forward.free_shared)),
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );

  // Reserved first, then the shared pool, then headroom, never split
  assign fits_reserved = (fit <= 0);
  assign shared_ok = (pool_room <= 0) && (input_room <= 0);
  assign hdr_ok = target_lossless_q && (hdr_room <= 0);

  always_comb begin
    if (target_credit_q) begin
      admit = (credit_room <= 0);
      admit_kind = admit ? IEV_ADMIT : IEV_CREDIT;
    end else begin
      admit = fits_reserved || shared_ok || hdr_ok;
      if (admit) begin
        admit_kind = IEV_ADMIT;
      end else if (target_lossless_q) begin
        admit_kind = IEV_HEADROOM;
      end else begin
        admit_kind = IEV_LOSSY;
      end
    end
  end

  // Reserved use above MIN can only follow a pool change under traffic. The
  // whole packet then goes to the remainder, so no counter runs negative.
  assign remainder = (over > 0) ? widen_cells(target_cells_q) : fit;
  assign to_shared = !target_credit_q && !fits_reserved && shared_ok;
  assign to_hdr = !target_credit_q && !fits_reserved && !shared_ok && hdr_ok;

  assign decision_o.admit = admit;
  assign decision_o.kind = admit_kind;

  // Release of the cells a cut packet did not store, headroom first, then
  // shared, then reserved. A free on the same target in this cycle goes after
  // it.
  sum_t release_count;
  sum_t hdr_left;
  sum_t both_left;
  sum_t neg_target_hdr;
  sum_t neg_target_shared;
  sum_t target_occ;
  logic [COUNT_W-1:0] target_hdr;
  logic [COUNT_W-1:0] target_shared;
  sum_t hdr_delta;
  sum_t shared_delta;

  assign release_count = release_count_q;

  assign target_occ = base_occ_q + target_forward.occ - sum_t'(target_forward.free_occ);
  assign target_hdr = COUNT_W'(base_hdr_q + target_forward.hdr - sum_t'(target_forward.free_hdr));
  assign target_shared = COUNT_W'(base_shared_q + target_forward.shared
                                  - sum_t'(target_forward.free_shared));
  assign hdr_left = add_terms(
      '{
          base_hdr_q,
          target_forward.hdr,
          plus_bit(!target_forward.free_hdr),
          ~release_count_q,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign both_left = add_terms(
      '{
          base_hdr_q,
          target_forward.hdr,
          base_shared_q,
          target_forward.shared,
          plus_bit(!(target_forward.free_hdr | target_forward.free_shared)),
          ~release_count_q,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );

  // The deltas are selected from values negated beforehand, so that no
  // adder follows the select. The shared part is release_count - target_hdr,
  // which is -hdr_left.
  assign neg_target_hdr = add_terms(
      '{
          ~base_hdr_q,
          ~target_forward.hdr,
          plus_bit(target_forward.free_hdr),
          sum_t'(2),
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign neg_target_shared = add_terms(
      '{
          ~base_shared_q,
          ~target_forward.shared,
          plus_bit(target_forward.free_shared),
          sum_t'(2),
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0,
          '0
      }
  );
  assign hdr_delta = (hdr_left >= 0) ? -release_count : neg_target_hdr;
  assign shared_delta = (hdr_left >= 0) ? sum_t'(0) : ((both_left >= 0) ? hdr_left :
                                                       neg_target_shared);

  // Admission deltas. A sop cut at once counts its stored cell alone, in the
  // reserved pool when the decision took a reserved cell (over < 0) and
  // otherwise where its remainder went.
  logic cut_at_sop;
  logic reserved_taken;
  sum_t placed;
  sum_t admit_shared_delta;
  sum_t admit_hdr_delta;
  logic placed_shared;
  logic placed_hdr;

  assign cut_at_sop = op_admit_i && op_release_i;
  assign reserved_taken = over[SUM_W-1];
  assign placed = cut_at_sop ? plus_bit(!reserved_taken) : remainder;
  assign admit_shared_delta = {SUM_W{to_shared}} & placed;
  assign admit_hdr_delta = {SUM_W{to_hdr}} & placed;
  assign placed_shared = to_shared && !(cut_at_sop && reserved_taken);
  assign placed_hdr = to_hdr && !(cut_at_sop && reserved_taken);

  // Free split. A free needs no pool term and no shared use of its input.
  /* verilator lint_off UNUSEDSIGNAL */
  forward_t                   free_forward;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [INPUT_IDX_W-1:0] free_row;
  logic     [ PRIO_IDX_W-1:0] free_column;
  logic     [    COUNT_W-1:0] free_occ_now;
  logic     [    COUNT_W-1:0] free_shared_now;
  logic     [    COUNT_W-1:0] free_hdr_now;
  logic     [    COUNT_W-1:0] free_in_shared_now;
  sum_t                       free_occ_base;
  // A count never reaches the top bits of its sum.
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t                       free_shared_sum;
  sum_t                       free_hdr_sum;
  sum_t                       free_in_shared_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    COUNT_W-1:0] free_shared_base;
  logic     [    COUNT_W-1:0] free_hdr_base;
  logic     [    COUNT_W-1:0] free_in_shared_base;

  assign free_row = input_index(free_input_i);
  assign free_column = prio_index(free_prio_i);
  assign free_forward = forward(op_record_i, free_record_i, free_input_i, free_prio_i);
  assign free_occ_now = occ_i.occupancy[free_row][free_column];
  assign free_shared_now = occ_i.shared_use[free_row][free_column];
  assign free_hdr_now = occ_i.headroom_use[free_row][free_column];
  assign free_in_shared_now = occ_i.input_shared[free_row];

  assign free_occ_base = widen(free_occ_now) + free_forward.occ - sum_t'(free_forward.free_occ);
  assign free_shared_sum = widen(
      free_shared_now
  ) + free_forward.shared - sum_t'(free_forward.free_shared);
  assign free_hdr_sum = widen(free_hdr_now) + free_forward.hdr - sum_t'(free_forward.free_hdr);
  assign free_in_shared_sum = widen(
      free_in_shared_now
  ) + free_forward.in_shared - sum_t'(free_forward.free_in_shared);
  assign free_shared_base = free_shared_sum[COUNT_W-1:0];
  assign free_hdr_base = free_hdr_sum[COUNT_W-1:0];
  assign free_in_shared_base = free_in_shared_sum[COUNT_W-1:0];

  // The free needs only whether headroom and shared use are zero, which we
  // test without a carry chain.
  logic free_hdr_zero;
  logic free_shared_zero;

  assign free_hdr_zero = sum_is(
      widen(free_hdr_now), free_forward.hdr, sum_t'(free_forward.free_hdr)
  );
  assign free_shared_zero = sum_is(
      widen(free_shared_now), free_forward.shared, sum_t'(free_forward.free_shared)
  );

  // Records
  op_record_t   op_record;
  free_record_t free_record;

  always_comb begin
    op_record = '0;
    op_record.valid = op_admit_i ? admit : op_release_i;
    op_record.input_idx = target_input_q;
    op_record.prio = target_prio_q;
    op_record.occ = COUNT_W'(target_occ);
    op_record.shared = target_shared;
    op_record.hdr = target_hdr;
    op_record.in_shared = COUNT_W'(base_in_shared_q + target_forward.in_shared
                                   - sum_t'(target_forward.free_in_shared));
    // A refused sop goes to no pool, so it has no shared or headroom delta,
    // and a cycle with neither operation leaves every delta at zero.
    if (op_admit_i) begin
      op_record.occ_delta = cut_at_sop ? sum_t'(1) : widen_cells(target_cells_q);
      op_record.shared_delta = admit_shared_delta;
      op_record.hdr_delta = admit_hdr_delta;
    end else if (op_release_i) begin
      op_record.occ_delta = -release_count;
      op_record.shared_delta = shared_delta;
      op_record.hdr_delta = hdr_delta;
    end

    free_record = '0;
    free_record.valid = free_valid_i;
    free_record.same = op_record.valid && (free_input_i == target_input_q)
        && (free_prio_i == target_prio_q);
    free_record.input_idx = free_input_i;
    free_record.prio = free_prio_i;
    // A free on the target of this cycle's operation is released after it,
    // as the decision did not count the free.
    if (free_record.same && op_release_i && !op_admit_i) begin
      free_record.from_hdr = (hdr_left > 0);
      free_record.from_shared = (hdr_left <= 0) && (both_left > 0);
    end else begin
      free_record.from_hdr = !free_hdr_zero || (free_record.same && placed_hdr);
      free_record.from_shared = !free_record.from_hdr
          && (!free_shared_zero || (free_record.same && placed_shared));
    end
    free_record.occ = COUNT_W'(free_occ_base);
    free_record.shared = free_shared_base;
    free_record.hdr = free_hdr_base;
    free_record.in_shared = free_in_shared_base;
  end

  assign op_valid      = op_record.valid;
  assign op_record_o   = op_record;
  assign free_record_o = free_record;

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); target_in_range_a :
  assert property ((op_admit_i || op_release_i) |->
      int'(target_input_q) < int'(NUM_INPUT) && int'(target_prio_q) < int'(NUM_PRIO))
  else $error("operation on input %0d, priority %0d", target_input_q, target_prio_q);

  release_within_use_a :
  assert property (op_release_i && !op_admit_i |-> release_count <= target_occ)
  else $error("release of %0d cells beyond the occupancy", release_count);

  cut_cells_a :
  assert property (cut_at_sop |-> target_cells_q > CELLS_W'(1))
  else $error("sop of %0d cells cut at once", target_cells_q);

  free_counted_a :
  assert property (free_valid_i |-> free_occ_base > ((free_record.same && op_release_i
      && !op_admit_i) ? release_count : sum_t'(0)))
  else $error("free of input %0d, priority %0d with no cell counted", free_input_i, free_prio_i);
`endif

endmodule
