// Occupancy counters, admission at sop, release at each free and the XOFF
// state. Every change to the counters goes through one record a cycle for the
// ingress operation (an admission or a release) and one for a free, formed in
// the decision stage and written a cycle later. The snapshot stage reads the
// counters of the next operation's target one cycle ahead, and both stages
// add in the records that have not reached the counters yet, so back-to-back
// operations on one input and priority see each other with no hold.
module cs_bm_account
  import cs_bm_pkg::*;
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
    // Cells the operation releases if it is a release, with the target
    input logic         [CELLS_W-1:0] release_cells_i,

    // Decision stage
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
  localparam int unsigned INPUT_IDX_W = (NUM_INPUT > 1) ? $clog2(NUM_INPUT) : 1;
  localparam int unsigned PRIO_IDX_W = (NUM_PRIO > 1) ? $clog2(NUM_PRIO) : 1;

  // Signed sums of a few counters, deltas and levels
  localparam int unsigned SUM_W = COUNT_W + 3;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t widen(input logic [COUNT_W-1:0] value);
    return sum_t'({3'b000, value});
  endfunction

  function automatic sum_t widen_cells(input logic [CELLS_W-1:0] value);
    return sum_t'(value);
  endfunction

  // a + b == k, tested bit by bit: the sum equals k exactly when the carries
  // that a, b and k imply agree with the bits of a ^ b ^ k.
  function automatic logic sum_is(input sum_t a, input sum_t b, input sum_t k);
    sum_t carries;
    carries = ((a & b) | ((a | b) & ~k)) << 1;
    return (a ^ b ^ k) == carries;
  endfunction

  // Sums of up to twelve terms. Written with + they become ripple chains of
  // about a nanosecond at the slow corner, which do not fit behind the
  // counter reads, so we reduce the terms with carry-save adders and finish
  // with a Sklansky prefix carry network. A term is subtracted as its
  // complement plus one, and a bit as a word of that bit.
  localparam int unsigned TERMS = 12;

  function automatic sum_t add_two(input sum_t a, input sum_t b);
    sum_t propagate_bits;
    sum_t group_generate;
    sum_t group_propagate;
    propagate_bits  = a ^ b;
    group_generate  = a & b;
    group_propagate = propagate_bits;
    for (int level = 0; (1 << level) < SUM_W; level++) begin
      for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
        if (((bit_index >> level) & 1) == 1) begin
          logic [$clog2(SUM_W)-1:0] low;
          low = $clog2(SUM_W)'(((bit_index >> level) << level) - 1);
          group_generate[bit_index] = group_generate[bit_index]
              | (group_propagate[bit_index] & group_generate[low]);
          group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[low];
        end
      end
    end
    return propagate_bits ^ {group_generate[SUM_W-2:0], 1'b0};
  endfunction

  function automatic void carry_save(input sum_t a, input sum_t b, input sum_t c,
                                     output sum_t sum_bits, output sum_t carry_bits);
    sum_bits   = a ^ b ^ c;
    carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic sum_t add_terms(input sum_t terms[TERMS]);
    sum_t first [8];
    sum_t second[6];
    sum_t third [4];
    sum_t fourth[3];
    sum_t fifth [2];
    for (int k = 0; k < 4; k++) begin
      carry_save(terms[3*k], terms[3*k+1], terms[3*k+2], first[2*k], first[2*k+1]);
    end
    carry_save(first[0], first[1], first[2], second[0], second[1]);
    carry_save(first[3], first[4], first[5], second[2], second[3]);
    second[4] = first[6];
    second[5] = first[7];
    carry_save(second[0], second[1], second[2], third[0], third[1]);
    carry_save(second[3], second[4], second[5], third[2], third[3]);
    carry_save(third[0], third[1], third[2], fourth[0], fourth[1]);
    fourth[2] = third[3];
    carry_save(fourth[0], fourth[1], fourth[2], fifth[0], fifth[1]);
    return add_two(fifth[0], fifth[1]);
  endfunction

  function automatic sum_t minus_bit(input logic value);
    return {SUM_W{value}};
  endfunction

  function automatic sum_t plus_bit(input logic value);
    return sum_t'(value);
  endfunction

  // Change to one input and priority, written in the cycle after it is formed
  typedef struct packed {
    logic               valid;
    logic [INPUT_W-1:0] input_idx;
    logic [PRIO_W-1:0]  prio;
    sum_t               occ_delta;
    sum_t               shared_delta;
    sum_t               hdr_delta;
    logic [COUNT_W-1:0] occ;
    logic [COUNT_W-1:0] shared;
    logic [COUNT_W-1:0] hdr;
    logic [COUNT_W-1:0] in_shared;
  } op_record_t;

  // One cell freed; same marks a free on the target of the operation, which
  // is written with it
  typedef struct packed {
    logic               valid;
    logic               same;
    logic [INPUT_W-1:0] input_idx;
    logic [PRIO_W-1:0]  prio;
    logic               from_shared;
    logic               from_hdr;
    logic [COUNT_W-1:0] occ;
    logic [COUNT_W-1:0] shared;
    logic [COUNT_W-1:0] hdr;
    logic [COUNT_W-1:0] in_shared;
  } free_record_t;

  // What the records in flight add to one target, the free's part apart so
  // that it enters the sums as a single bit
  typedef struct packed {
    sum_t occ;
    sum_t shared;
    sum_t hdr;
    sum_t in_shared;
    sum_t pool;
    logic free_occ;
    logic free_shared;
    logic free_hdr;
    logic free_in_shared;
    logic free_pool;
  } forward_t;

  // The records also carry the base values that only the write stage reads.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic forward_t forward_matched(input op_record_t op, input free_record_t freed,
                                               input logic op_input, input logic op_target,
                                               input logic free_input, input logic free_target);
    forward_t result;
    result = '0;
    if (op.valid) begin
      result.pool = op.shared_delta;
      if (op_input) begin
        result.in_shared = op.shared_delta;
        if (op_target) begin
          result.occ    = op.occ_delta;
          result.shared = op.shared_delta;
          result.hdr    = op.hdr_delta;
        end
      end
    end
    if (freed.valid) begin
      result.free_pool = freed.from_shared;
      if (free_input) begin
        result.free_in_shared = freed.from_shared;
        if (free_target) begin
          result.free_occ    = 1'b1;
          result.free_shared = freed.from_shared;
          result.free_hdr    = freed.from_hdr;
        end
      end
    end
    return result;
  endfunction

  function automatic forward_t forward(input op_record_t op, input free_record_t freed,
                                       input logic [INPUT_W-1:0] input_idx,
                                       input logic [PRIO_W-1:0] prio);
    return forward_matched(
        op,
        freed,
        op.input_idx == input_idx,
        (op.input_idx == input_idx) && (op.prio == prio),
        freed.input_idx == input_idx,
        (freed.input_idx == input_idx) && (freed.prio == prio)
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // An index keeps the bits that the configured size needs, and the range
  // assertions check the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INPUT_IDX_W-1:0] input_index(input logic [INPUT_W-1:0] value);
    return INPUT_IDX_W'(value);
  endfunction

  function automatic logic [PRIO_IDX_W-1:0] prio_index(input logic [PRIO_W-1:0] value);
    return PRIO_IDX_W'(value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] occ_q[NUM_INPUT][NUM_PRIO];
  logic [COUNT_W-1:0] shared_q[NUM_INPUT][NUM_PRIO];
  logic [COUNT_W-1:0] hdr_q[NUM_INPUT][NUM_PRIO];
  logic [COUNT_W-1:0] in_shared_q[NUM_INPUT];
  logic [COUNT_W-1:0] pool_q;

  op_record_t op_record_q;
  free_record_t free_record_q;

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
  logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] min_table;
  sum_t check_min;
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
  assign target_forward_next = forward(op_record_q, free_record_q, target_input_i, target_prio_i);
  assign target_occ_now = widen(occ_q[target_row][target_column]);
  assign target_shared_now = widen(shared_q[target_row][target_column]);
  assign target_hdr_now = widen(hdr_q[target_row][target_column]);
  assign target_in_shared_now = widen(in_shared_q[target_row]);

  // The records formed in this cycle are compared with the next target now,
  // so that the decision stage reads the hits from flops.
  logic op_match_input_q;
  logic op_match_q;
  logic free_match_input_q;
  logic free_match_q;

  always_ff @(posedge clk_i) begin
    op_match_input_q <= (target_input_q == target_input_i);
    op_match_q <= (target_input_q == target_input_i) && (target_prio_q == target_prio_i);
    free_match_input_q <= (free_input_i == target_input_i);
    free_match_q <= (free_input_i == target_input_i) && (free_prio_i == target_prio_i);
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
  logic [NUM_INPUT-1:0][NUM_PRIO-1:0] take_select_q;
  logic [NUM_INPUT-1:0]               take_input_select_q;
  logic [  CELLS_W-1:0]               take_cells_q;
  logic                               take_op_match_input_q;
  logic                               take_op_match_q;
  logic                               take_free_match_input_q;
  logic                               take_free_match_q;

  assign min_table = conf_i.min;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_INPUT; i++) begin
      take_input_select_q[i] <= (take_i.input_idx == INPUT_W'(i));
      for (int p = 0; p < NUM_PRIO; p++) begin
        take_select_q[i][p] <= (take_i.input_idx == INPUT_W'(i)) && (take_i.prio == PRIO_W'(p));
      end
    end
    take_cells_q <= take_i.cells;
    take_op_match_input_q <= (target_input_q == take_i.input_idx);
    take_op_match_q <= (target_input_q == take_i.input_idx) && (target_prio_q == take_i.prio);
    take_free_match_input_q <= (free_input_i == take_i.input_idx);
    take_free_match_q <= (free_input_i == take_i.input_idx) && (free_prio_i == take_i.prio);
  end

  assign check_forward = forward_matched(
      op_record_q,
      free_record_q,
      take_op_match_input_q,
      take_op_match_q,
      take_free_match_input_q,
      take_free_match_q
  );

  // Pool sizes of the sop, through the one-hot selects
  logic [COUNT_W-1:0] take_min;
  logic [COUNT_W-1:0] take_headroom;
  logic [COUNT_W-1:0] take_credits;
  logic               take_credit;
  logic               take_lossless;

  always_comb begin
    take_min = '0;
    take_headroom = '0;
    take_credits = '0;
    take_credit = 1'b0;
    take_lossless = 1'b0;
    for (int i = 0; i < NUM_INPUT; i++) begin
      if (take_input_select_q[i]) take_credit |= conf_i.credit_mode[i];
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (take_select_q[i][p]) begin
          take_min |= min_table[i][p];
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
      if (take_input_select_q[i]) check_in_shared |= widen(in_shared_q[i]);
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (take_select_q[i][p]) begin
          check_occ |= widen(occ_q[i][p]);
          check_shared |= widen(shared_q[i][p]);
          check_hdr |= widen(hdr_q[i][p]);
        end
      end
    end
  end

  assign check_pool = widen(pool_q);
  assign check_min = widen(take_min);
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
            minus_bit(check_forward.free_occ),
            check_cells,
            ~check_credits,
            sum_t'(1),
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
            ~check_min,
            check_cells,
            minus_bit(check_free_reserved),
            sum_t'(5),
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
            ~check_min,
            minus_bit(check_free_reserved),
            sum_t'(5),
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
            ~check_min,
            ~widen(conf_i.t_h),
            check_cells + sum_t'(6),
            minus_bit(check_forward.free_pool | check_free_reserved)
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
            ~check_min,
            ~widen(conf_i.t_h_n),
            check_cells + sum_t'(6),
            minus_bit(check_forward.free_in_shared | check_free_reserved)
        }
    );
    check_hdr_q <= add_terms(
        '{
            check_occ,
            check_forward.occ,
            ~check_shared,
            ~check_forward.shared,
            ~check_min,
            ~check_headroom,
            check_cells,
            minus_bit(check_forward.free_occ && !check_forward.free_shared),
            sum_t'(4),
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

  assign target_forward = forward_matched(
      op_record_q, free_record_q, op_match_input_q, op_match_q, free_match_input_q, free_match_q
  );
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
          sum_t'(2),
          minus_bit(target_free_reserved),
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
          sum_t'(2),
          minus_bit(target_free_reserved),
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
          minus_bit(target_forward.free_occ),
          '0,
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
          sum_t'(2),
          minus_bit(target_forward.free_pool | target_free_reserved),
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
          sum_t'(2),
          minus_bit(target_forward.free_in_shared | target_free_reserved),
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
          sum_t'(1),
          minus_bit(target_forward.free_occ && !target_forward.free_shared),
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

  // Release of a cut packet's cells, headroom first, then shared, then
  // reserved. A free on the same target in this cycle goes after it.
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
          minus_bit(target_forward.free_hdr),
          ~release_count_q,
          sum_t'(1),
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
          minus_bit(target_forward.free_hdr | target_forward.free_shared),
          ~release_count_q,
          sum_t'(1),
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
  assign free_forward = forward(op_record_q, free_record_q, free_input_i, free_prio_i);
  assign free_occ_now = occ_q[free_row][free_column];
  assign free_shared_now = shared_q[free_row][free_column];
  assign free_hdr_now = hdr_q[free_row][free_column];
  assign free_in_shared_now = in_shared_q[free_row];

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
    op_record.valid = (op_admit_i && admit) || op_release_i;
    op_record.input_idx = target_input_q;
    op_record.prio = target_prio_q;
    op_record.occ = COUNT_W'(target_occ);
    op_record.shared = target_shared;
    op_record.hdr = target_hdr;
    op_record.in_shared = COUNT_W'(base_in_shared_q + target_forward.in_shared
                                   - sum_t'(target_forward.free_in_shared));
    if (op_release_i) begin
      op_record.occ_delta = -release_count;
      op_record.shared_delta = shared_delta;
      op_record.hdr_delta = hdr_delta;
    end else begin
      op_record.occ_delta = widen_cells(target_cells_q);
      op_record.shared_delta = to_shared ? remainder : sum_t'(0);
      op_record.hdr_delta = to_hdr ? remainder : sum_t'(0);
    end

    free_record = '0;
    free_record.valid = free_valid_i;
    free_record.same = op_record.valid && (free_input_i == target_input_q)
        && (free_prio_i == target_prio_q);
    free_record.input_idx = free_input_i;
    free_record.prio = free_prio_i;
    // A free on the target of this cycle's operation is released after it,
    // as the decision did not count the free.
    if (free_record.same && op_release_i) begin
      free_record.from_hdr = (hdr_left > 0);
      free_record.from_shared = (hdr_left <= 0) && (both_left > 0);
    end else begin
      free_record.from_hdr = !free_hdr_zero || (free_record.same && to_hdr);
      free_record.from_shared = !free_record.from_hdr
          && (!free_shared_zero || (free_record.same && to_shared));
    end
    free_record.occ = COUNT_W'(free_occ_base);
    free_record.shared = free_shared_base;
    free_record.hdr = free_hdr_base;
    free_record.in_shared = free_in_shared_base;
  end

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
  assign op_pool_delta = op_record_q.valid ? op_record_q.shared_delta : sum_t'(0);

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

  sum_t                                       xon_input_level_q;
  sum_t                                       xon_pool_level_q;
  logic                                       pool_on;
  logic                                       pool_off;
  logic [    NUM_INPUT-1:0]                   input_off;
  logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_q;

  // Level changes reach the XON compare a cycle late, which no rule can see.
  always_ff @(posedge clk_i) begin
    xon_input_level_q <= widen(conf_i.t_h_n) - widen(conf_i.hyst_input);
    xon_pool_level_q  <= widen(conf_i.t_h) - widen(conf_i.hyst_pool);
  end

  assign pool_on  = (pool_q >= conf_i.t_h);
  assign pool_off = (widen(pool_q) <= xon_pool_level_q);

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_input_off
    assign input_off[i] = (widen(in_shared_q[i]) <= xon_input_level_q);
  end

  // XOFF wins where both conditions hold (at hysteresis 0), so the state never
  // toggles from one cycle to the next on a level that stands still.
  for (genvar i = 0; i < NUM_INPUT_MAX; i++) begin : g_xoff_input
    for (genvar p = 0; p < NUM_PRIO_MAX; p++) begin : g_xoff_prio
      if (i < NUM_INPUT && p < NUM_PRIO) begin : g_used
        logic active;
        logic on;
        logic off;

        assign active = !conf_i.credit_mode[i] && conf_i.lossless[i][p];
        assign on = (shared_q[i][p] >= conf_i.xoff[i][p]) || (in_shared_q[i] >= conf_i.t_h_n)
            || pool_on;
        assign off = (hdr_q[i][p] == '0) && (shared_q[i][p] <= conf_i.xon[i][p])
            && input_off[i] && pool_off;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            xoff_q[i][p] <= 1'b0;
          end else if (soft_reset_i) begin
            xoff_q[i][p] <= 1'b0;
          end else begin
            xoff_q[i][p] <= active && (on || (xoff_q[i][p] && !off));
          end
        end
      end else begin : g_unused
        assign xoff_q[i][p] = 1'b0;
      end
    end
  end

  assign xoff_o = xoff_q;

  // ---------------------------------------------------------------------------
  // Occupancy out
  // ---------------------------------------------------------------------------

  always_comb begin
    occ_o = '0;
    occ_o.pool_use = pool_q;
    for (int i = 0; i < NUM_INPUT; i++) begin
      occ_o.input_shared[i] = in_shared_q[i];
      for (int p = 0; p < NUM_PRIO; p++) begin
        occ_o.occupancy[i][p]    = occ_q[i][p];
        occ_o.shared_use[i][p]   = shared_q[i][p];
        occ_o.headroom_use[i][p] = hdr_q[i][p];
      end
    end
  end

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

  one_operation_a :
  assert property (!(op_admit_i && op_release_i))
  else $error("admission and release in one cycle");

  target_in_range_a :
  assert property ((op_admit_i || op_release_i) |->
      int'(target_input_q) < int'(NUM_INPUT) && int'(target_prio_q) < int'(NUM_PRIO))
  else $error("operation on input %0d, priority %0d", target_input_q, target_prio_q);

  free_in_range_a :
  assert property (free_valid_i |->
      int'(free_input_i) < int'(NUM_INPUT) && int'(free_prio_i) < int'(NUM_PRIO))
  else $error("free of input %0d, priority %0d", free_input_i, free_prio_i);

  release_within_use_a :
  assert property (op_release_i |-> release_count <= target_occ)
  else $error("release of %0d cells beyond the occupancy", release_count);

  free_counted_a :
  assert property (free_valid_i |-> free_occ_base > ((free_record.same && op_release_i) ?
      release_count : sum_t'(0)))
  else $error("free of input %0d, priority %0d with no cell counted", free_input_i, free_prio_i);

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
