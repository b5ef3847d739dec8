// Same-context issue hold of one lane, decided ahead. We keep the ctx, t_ns
// and timed flag of every queued event of the lane in queue order, together
// with a mask of the recent issues that block it. A mask bit is formed in the
// cycle of the issue (or, for an older issue, when the event arrives), so the
// hold of the lane's candidate is an OR of flops.
module cs_evq_hold
  import cs_pkg::*;
#(
    parameter int unsigned WINDOW = I_S,
    parameter int unsigned SPACING_W = 32,
    parameter int unsigned QUEUES = 1,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input  logic                            clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // An arriving event is written in any case, and counted when pushed.
    input  logic [   QUEUES-1:0]            write_i,
    input  logic [   QUEUES-1:0]            push_i,
    input  logic [   QUEUES-1:0][CTX_W-1:0] push_ctx_i,
    input  logic [   QUEUES-1:0][  T_W-1:0] push_t_i,
    input  logic [   QUEUES-1:0]            push_timed_i,
    input  logic [   QUEUES-1:0]            pop_i,
    input  logic [SPACING_W-1:0]            spacing_i,
    input  logic                            candidate_i,
    input  logic [  QUEUE_W-1:0]            candidate_queue_i,
    output logic [   QUEUES-1:0][CTX_W-1:0] head_ctx_o,
    output logic [   QUEUES-1:0][  T_W-1:0] head_t_o,
    output logic [   QUEUES-1:0]            head_timed_o,
    output logic                            hold_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned DIFF_W = T_W + 2;

  // Head of the candidate's queue
  logic               candidate_timed;
  logic [  CTX_W-1:0] candidate_ctx;
  logic [    T_W-1:0] candidate_t;
  logic [ WINDOW-1:0] candidate_mask;
  logic [COUNT_W-1:0] candidate_queued;

  // Does an older operation with this ctx and t_ns block the event? The
  // threshold min(older_t + spacing, 2^64 - 1) is compared as a difference,
  // which gives the same answer because t_ns never exceeds 2^64 - 1.
  function automatic logic blocks(input logic [CTX_W-1:0] older_ctx, input logic [T_W-1:0] older_t,
                                  input logic [CTX_W-1:0] ctx, input logic [T_W-1:0] t,
                                  input logic [SPACING_W-1:0] spacing);
    logic signed [DIFF_W-1:0] lead;
    lead = $signed({2'b00, t}) - $signed({2'b00, older_t});
    return (older_ctx == ctx) && (lead >= $signed(DIFF_W'(spacing)));
  endfunction

  // ---------------------------------------------------------------------------
  // Window of recent timed issues, position 0 issued one cycle ago
  // ---------------------------------------------------------------------------

  // Position 0 keeps the issue's own t_ns, so that the issue cycle needs no
  // add. The threshold is formed when it moves to position 1.
  logic                                      issue;
  logic [WINDOW-1:0]                         valid_q;
  logic [WINDOW-1:0][  CTX_W-1:0]            ctx_q;
  logic [   T_W-1:0]                         time_q;
  logic [     T_W:0]                         threshold_sum;
  logic [WINDOW-1:1][    T_W-1:0]            threshold_q;

  logic [QUEUES-1:0][COUNT_W-1:0]            queued_q;
  logic [QUEUES-1:0][  DEPTH-1:0][CTX_W-1:0] queued_ctx_q;
  logic [QUEUES-1:0][  DEPTH-1:0][  T_W-1:0] queued_t_q;
  logic [QUEUES-1:0][  DEPTH-1:0]            queued_timed_q;

  // Only the candidate can issue, and only a timed one enters the window.
  assign issue = (pop_i != '0) && candidate_timed;

  // The threshold saturates, so a time near the top of the range holds
  // nothing behind it.
  assign threshold_sum = {1'b0, time_q} + (T_W + 1)'(spacing_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[WINDOW-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q[0] <= candidate_ctx;
    time_q <= candidate_t;
    threshold_q[1] <= threshold_sum[T_W] ? '1 : threshold_sum[T_W-1:0];
    for (int k = 1; k < WINDOW; k++) begin
      ctx_q[k] <= ctx_q[k-1];
    end
    for (int k = 2; k < WINDOW; k++) begin
      threshold_q[k] <= threshold_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Queued events, position 0 at the head
  // ---------------------------------------------------------------------------

  // Bit k of an event's mask is set when the issue k + 1 cycles ago blocks it.
  logic [QUEUES-1:0][  DEPTH-1:0][WINDOW-1:0] mask_q;
  logic [QUEUES-1:0][COUNT_W-1:0]             remaining;
  logic [QUEUES-1:0][  DEPTH-1:0]             issue_blocks;
  logic [QUEUES-1:0]                          arrival_issue_blocks;
  logic [QUEUES-1:0][ WINDOW-1:0]             arrival_window_blocks;

  // Each event is compared with the head of every queue, and the pop of this
  // cycle only picks the result, because it comes late.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      remaining[q] = queued_q[q] - COUNT_W'(pop_i[q]);
      for (int k = 0; k < DEPTH; k++) begin
        issue_blocks[q][k] = 1'b0;
        for (int head = 0; head < QUEUES; head++) begin
          if ((head != q || k > 0) && pop_i[head] && queued_timed_q[head][0] && blocks(
                  queued_ctx_q[head][0],
                  queued_t_q[head][0],
                  queued_ctx_q[q][k],
                  queued_t_q[q][k],
                  spacing_i
              )) begin
            issue_blocks[q][k] = 1'b1;
          end
        end
      end

      arrival_issue_blocks[q] = 1'b0;
      for (int head = 0; head < QUEUES; head++) begin
        if (pop_i[head] && queued_timed_q[head][0] && blocks(
                queued_ctx_q[head][0], queued_t_q[head][0], push_ctx_i[q], push_t_i[q], spacing_i
            )) begin
          arrival_issue_blocks[q] = 1'b1;
        end
      end

      // Window positions 0 to WINDOW - 2 move up one place.
      arrival_window_blocks[q] = '0;
      arrival_window_blocks[q][0] = valid_q[0] &&
          blocks(ctx_q[0], time_q, push_ctx_i[q], push_t_i[q], spacing_i);
      for (int k = 1; k + 1 < WINDOW; k++) begin
        arrival_window_blocks[q][k] = valid_q[k] && (ctx_q[k] == push_ctx_i[q])
            && (push_t_i[q] >= threshold_q[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        queued_q[q] <= remaining[q] + COUNT_W'(push_i[q]);
      end
    end
  end

  // A pop moves every event one place up, and an arrival is written behind
  // the events that stay. An arrival that is not pushed lands in a free place.
  always_ff @(posedge clk_i) begin
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (write_i[q] && remaining[q] == COUNT_W'(k)) begin
          queued_ctx_q[q][k]   <= push_ctx_i[q];
          queued_t_q[q][k]     <= push_t_i[q];
          queued_timed_q[q][k] <= push_timed_i[q];
          mask_q[q][k]         <= {arrival_window_blocks[q][WINDOW-2:0], arrival_issue_blocks[q]};
        end else if (pop_i[q] && k + 1 < DEPTH) begin
          queued_ctx_q[q][k]   <= queued_ctx_q[q][k+1];
          queued_t_q[q][k]     <= queued_t_q[q][k+1];
          queued_timed_q[q][k] <= queued_timed_q[q][k+1];
          mask_q[q][k]         <= {mask_q[q][k+1][WINDOW-2:0], issue_blocks[q][k+1]};
        end else begin
          mask_q[q][k] <= {mask_q[q][k][WINDOW-2:0], issue_blocks[q][k]};
        end
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_heads
    assign head_ctx_o[q]   = queued_ctx_q[q][0];
    assign head_t_o[q]     = queued_t_q[q][0];
    assign head_timed_o[q] = queued_timed_q[q][0];
  end

  always_comb begin
    candidate_timed  = queued_timed_q[0][0];
    candidate_ctx    = queued_ctx_q[0][0];
    candidate_t      = queued_t_q[0][0];
    candidate_mask   = mask_q[0][0];
    candidate_queued = queued_q[0];
    for (int q = 1; q < QUEUES; q++) begin
      if (32'(candidate_queue_i) == q) begin
        candidate_timed  = queued_timed_q[q][0];
        candidate_ctx    = queued_ctx_q[q][0];
        candidate_t      = queued_t_q[q][0];
        candidate_mask   = mask_q[q][0];
        candidate_queued = queued_q[q];
      end
    end
  end

  assign hold_o = candidate_i && candidate_timed && (candidate_mask != '0);

  // Assertions
`ifndef SYNTHESIS
  if (WINDOW < 2) begin : g_window_check
    $error("cs_evq_hold needs WINDOW >= 2");
  end
  if (QUEUES < 1 || DEPTH < 1) begin : g_size_check
    $error("cs_evq_hold needs QUEUES >= 1 and DEPTH >= 1");
  end

  localparam int unsigned HELD_W = $clog2(WINDOW + 2);

  logic [HELD_W-1:0] held_cycles_q;
  logic [WINDOW-1:0] window_blocking;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cycles_q <= '0;
    end else if (!hold_o) begin
      held_cycles_q <= '0;
    end else if (held_cycles_q <= HELD_W'(WINDOW)) begin
      held_cycles_q <= held_cycles_q + 1'b1;
    end
  end

  // The hold as the window gives it for the candidate of this cycle
  always_comb begin
    window_blocking[0] = valid_q[0] &&
        blocks(ctx_q[0], time_q, candidate_ctx, candidate_t, spacing_i);
    for (int k = 1; k < WINDOW; k++) begin
      window_blocking[k] = valid_q[k] && (ctx_q[k] == candidate_ctx)
          && (candidate_t >= threshold_q[k]);
    end
  end

  hold_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_o == (candidate_i && candidate_timed && window_blocking != '0))
  else $error("hold decided ahead differs from the window");

  hold_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_cycles_q <= HELD_W'(WINDOW))
  else $error("candidate held longer than %0d cycles", WINDOW);

  hold_not_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> !issue)
  else $error("held candidate issued");

  pop_is_candidate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i != '0 |-> candidate_i && pop_i == QUEUES'(1) << candidate_queue_i)
  else $error("a queue other than the candidate's popped");

  candidate_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate_i |-> 32'(candidate_queue_i) < QUEUES && candidate_queued != '0)
  else $error("candidate from an empty queue");

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_checks
    queued_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(queued_q[q]) + 32'(push_i[q]) - 32'(pop_i[q]) <= DEPTH
        && !(pop_i[q] && queued_q[q] == '0) && (!push_i[q] || write_i[q]))
    else $error("queue %0d copy overflow or underflow", q);
  end
`endif

endmodule
