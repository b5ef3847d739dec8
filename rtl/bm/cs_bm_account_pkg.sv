// Sums, records and forwarding shared by the stages of the accounting
package cs_bm_account_pkg;
  import cs_bm_pkg::*;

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
  // complement plus one. A bit b is subtracted as !b less one, with the one
  // taken from the constant term, because a word of b would load the late
  // free bits with the whole width of every sum.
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

  function automatic sum_t plus_bit(input logic value);
    return sum_t'(value);
  endfunction

  // Change to one input and priority, written in the cycle after it is formed.
  // A record that is not valid carries no shared or headroom delta, so that
  // only its occupancy delta needs the valid bit when it is forwarded.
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

  // Hits of the records in flight on one input and priority. op_counted is
  // op_target of a valid record. The valid bit is decided late, so only the
  // occupancy term waits for it, and each hit loads a third of the terms.
  typedef struct packed {
    logic op_input;
    logic op_target;
    logic op_counted;
    logic free_input;
    logic free_target;
  } hits_t;

  function automatic hits_t hits_of(
      input logic op_valid, input logic [INPUT_W-1:0] op_input_idx,
      input logic [PRIO_W-1:0] op_prio, input logic [INPUT_W-1:0] free_input_idx,
      input logic [PRIO_W-1:0] free_prio, input logic [INPUT_W-1:0] input_idx,
      input logic [PRIO_W-1:0] prio);
    hits_t hits;
    hits.op_input    = op_input_idx == input_idx;
    hits.op_target   = hits.op_input && (op_prio == prio);
    hits.op_counted  = op_valid && hits.op_target;
    hits.free_input  = free_input_idx == input_idx;
    hits.free_target = hits.free_input && (free_prio == prio);
    return hits;
  endfunction

  // The records also carry the base values that only the write stage reads.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic forward_t forward_matched(input op_record_t op, input free_record_t freed,
                                               input hits_t hits);
    forward_t result;
    result = '0;
    result.pool = op.shared_delta;
    if (hits.op_input) begin
      result.in_shared = op.shared_delta;
    end
    if (hits.op_target) begin
      result.shared = op.shared_delta;
      result.hdr    = op.hdr_delta;
    end
    if (hits.op_counted) begin
      result.occ = op.occ_delta;
    end
    if (freed.valid) begin
      result.free_pool = freed.from_shared;
      if (hits.free_input) begin
        result.free_in_shared = freed.from_shared;
        if (hits.free_target) begin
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
        hits_of(
            op.valid, op.input_idx, op.prio, freed.input_idx, freed.prio, input_idx, prio)
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
