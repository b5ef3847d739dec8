// Same-context issue hold of one lane. We keep the ctx, t_ns, threshold and
// timed flag of every queued event of the lane in queue order, together with
// a mask of the recent issues that block it. A mask bit is formed in the
// cycle of the issue (or, for an older issue, when the event is queued), so
// the hold of a queued candidate is an OR of flops. An arrival that issues
// in its check cycle is compared with the window of recent issues directly.
module cs_evq_hold
  import cs_pkg::*;
#(
    parameter  int unsigned WINDOW  = I_S,
    parameter  int unsigned QUEUES  = 1,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned QUEUE_W = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Checked arrivals of this cycle, one per queue, in lane order
    input  logic [ QUEUES-1:0]            arrive_i,
    input  logic [ QUEUES-1:0][CTX_W-1:0] arrive_ctx_i,
    input  logic [ QUEUES-1:0][  T_W-1:0] arrive_t_i,
    input  logic [ QUEUES-1:0]            arrive_timed_i,
    // The arrival issues at once, or the queue's head issues
    input  logic [ QUEUES-1:0]            direct_i,
    input  logic [ QUEUES-1:0]            pop_i,
    input  logic [    T_W-1:0]            spacing_i,
    input  logic                          candidate_i,
    input  logic [QUEUE_W-1:0]            candidate_queue_i,
    input  logic                          candidate_arrival_i,
    output logic [ QUEUES-1:0][CTX_W-1:0] head_ctx_o,
    output logic [ QUEUES-1:0][  T_W-1:0] head_t_o,
    output logic [ QUEUES-1:0]            head_timed_o,
    output logic [  CTX_W-1:0]            candidate_ctx_o,
    output logic [    T_W-1:0]            candidate_t_o,
    output logic                          candidate_timed_o,
    output logic                          hold_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // An older operation blocks an event of the same ctx at or above its
  // threshold, which is kept as the unsaturated sum (see cs_t_add).
  function automatic logic blocks(input logic [CTX_W-1:0] older_ctx, input logic [T_W:0] threshold,
                                  input logic [CTX_W-1:0] ctx, input logic [T_W-1:0] t);
    return (older_ctx == ctx) && cs_t_reached(t, threshold);
  endfunction

  // ---------------------------------------------------------------------------
  // Arrivals
  // ---------------------------------------------------------------------------

  logic [QUEUES-1:0][T_W:0] arrive_threshold;
  logic [QUEUES-1:0]        push;

  for (genvar q = 0; q < QUEUES; q++) begin : g_arrival
    assign arrive_threshold[q] = cs_t_add(arrive_t_i[q], spacing_i);
    assign push[q] = arrive_i[q] && !direct_i[q];
  end

  // ---------------------------------------------------------------------------
  // Queued events, position 0 at the head
  // ---------------------------------------------------------------------------

  logic [QUEUES-1:0][COUNT_W-1:0]             queued_q;
  logic [QUEUES-1:0][  DEPTH-1:0][ CTX_W-1:0] queued_ctx_q;
  logic [QUEUES-1:0][  DEPTH-1:0][   T_W-1:0] queued_t_q;
  logic [QUEUES-1:0][  DEPTH-1:0][     T_W:0] queued_threshold_q;
  logic [QUEUES-1:0][  DEPTH-1:0]             queued_timed_q;
  // Bit k of an event's mask is set when the issue k + 1 cycles ago blocks it.
  logic [QUEUES-1:0][  DEPTH-1:0][WINDOW-1:0] mask_q;

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------

  logic                                       candidate_timed;
  logic [ CTX_W-1:0]                          candidate_ctx;
  logic [   T_W-1:0]                          candidate_t;
  logic [     T_W:0]                          candidate_threshold;
  logic                                       candidate_blocked;
  logic [QUEUES-1:0][ WINDOW-1:0]             window_blocks;

  // ---------------------------------------------------------------------------
  // Window of recent timed issues, position 0 issued one cycle ago
  // ---------------------------------------------------------------------------

  logic                                       issue;
  logic [WINDOW-1:0]                          valid_q;
  logic [WINDOW-1:0][  CTX_W-1:0]             ctx_q;
  logic [WINDOW-1:0][      T_W:0]             threshold_q;

  // Only the candidate can issue, and only a timed one enters the window.
  assign issue = ((pop_i != '0) || (direct_i != '0)) && candidate_timed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[WINDOW-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q[0] <= candidate_ctx;
    threshold_q[0] <= candidate_threshold;
    for (int k = 1; k < WINDOW; k++) begin
      ctx_q[k] <= ctx_q[k-1];
      threshold_q[k] <= threshold_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Masks
  // ---------------------------------------------------------------------------

  logic [QUEUES-1:0][  DEPTH-1:0] issue_blocks;
  logic [QUEUES-1:0]              arrival_issue_blocks;
  logic [QUEUES-1:0][COUNT_W-1:0] remaining;

  // Each event is compared with the head of every queue and with every
  // earlier arrival, and the issue of this cycle only picks the result,
  // because it comes late.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      remaining[q] = queued_q[q] - COUNT_W'(pop_i[q]);
      for (int k = 0; k < DEPTH; k++) begin
        issue_blocks[q][k] = 1'b0;
        for (int head = 0; head < QUEUES; head++) begin
          if ((head != q || k > 0) && pop_i[head] && queued_timed_q[head][0] && blocks(
                  queued_ctx_q[head][0],
                  queued_threshold_q[head][0],
                  queued_ctx_q[q][k],
                  queued_t_q[q][k]
              )) begin
            issue_blocks[q][k] = 1'b1;
          end
        end
      end

      arrival_issue_blocks[q] = 1'b0;
      for (int head = 0; head < QUEUES; head++) begin
        if (pop_i[head] && queued_timed_q[head][0] && blocks(
                queued_ctx_q[head][0], queued_threshold_q[head][0], arrive_ctx_i[q], arrive_t_i[q]
            )) begin
          arrival_issue_blocks[q] = 1'b1;
        end
      end
      for (int older = 0; older < q; older++) begin
        if (direct_i[older] && arrive_timed_i[older] && blocks(
                arrive_ctx_i[older], arrive_threshold[older], arrive_ctx_i[q], arrive_t_i[q]
            )) begin
          arrival_issue_blocks[q] = 1'b1;
        end
      end
    end
  end

  // The window compares of the arrivals read registers only, and the hold of
  // an arriving candidate comes from them.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = 0; k < WINDOW; k++) begin
        window_blocks[q][k] = valid_q[k] &&
            blocks(ctx_q[k], threshold_q[k], arrive_ctx_i[q], arrive_t_i[q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        queued_q[q] <= remaining[q] + COUNT_W'(push[q]);
      end
    end
  end

  // A pop moves every event one place up, and an arrival is written behind
  // the events that stay.
  always_ff @(posedge clk_i) begin
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (push[q] && remaining[q] == COUNT_W'(k)) begin
          queued_ctx_q[q][k]       <= arrive_ctx_i[q];
          queued_t_q[q][k]         <= arrive_t_i[q];
          queued_threshold_q[q][k] <= arrive_threshold[q];
          queued_timed_q[q][k]     <= arrive_timed_i[q];
          mask_q[q][k]             <= {window_blocks[q][WINDOW-2:0], arrival_issue_blocks[q]};
        end else if (pop_i[q] && k + 1 < DEPTH) begin
          queued_ctx_q[q][k]       <= queued_ctx_q[q][k+1];
          queued_t_q[q][k]         <= queued_t_q[q][k+1];
          queued_threshold_q[q][k] <= queued_threshold_q[q][k+1];
          queued_timed_q[q][k]     <= queued_timed_q[q][k+1];
          mask_q[q][k]             <= {mask_q[q][k+1][WINDOW-2:0], issue_blocks[q][k+1]};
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
    candidate_timed     = 1'b0;
    candidate_ctx       = '0;
    candidate_t         = '0;
    candidate_threshold = '0;
    candidate_blocked   = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      if (32'(candidate_queue_i) == q) begin
        if (candidate_arrival_i) begin
          candidate_timed     = arrive_timed_i[q];
          candidate_ctx       = arrive_ctx_i[q];
          candidate_t         = arrive_t_i[q];
          candidate_threshold = arrive_threshold[q];
          candidate_blocked   = window_blocks[q] != '0;
        end else begin
          candidate_timed     = queued_timed_q[q][0];
          candidate_ctx       = queued_ctx_q[q][0];
          candidate_t         = queued_t_q[q][0];
          candidate_threshold = queued_threshold_q[q][0];
          candidate_blocked   = mask_q[q][0] != '0;
        end
      end
    end
  end

  assign candidate_ctx_o   = candidate_ctx;
  assign candidate_t_o     = candidate_t;
  assign candidate_timed_o = candidate_timed;
  assign hold_o            = candidate_i && candidate_timed && candidate_blocked;

  // Assertions
`ifndef SYNTHESIS
  if (WINDOW < 2) begin : g_window_check
    $error("cs_evq_hold needs WINDOW >= 2");
  end
  if (QUEUES < 1 || DEPTH < 1) begin : g_size_check
    $error("cs_evq_hold needs QUEUES >= 1 and DEPTH >= 1");
  end

  localparam int unsigned HELD_W = $clog2(WINDOW + 2);

  localparam logic [T_W:0] SATURATED = {1'b0, {T_W{1'b1}}};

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

  // The hold as the window gives it for the candidate of this cycle, with
  // the saturated threshold in its plain form
  always_comb begin
    for (int k = 0; k < WINDOW; k++) begin
      window_blocking[k] = valid_q[k] && (ctx_q[k] == candidate_ctx)
          && ((T_W + 1)'(candidate_t) >= ((threshold_q[k] > SATURATED) ? SATURATED : threshold_q[k]));
    end
  end

  hold_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_o == (candidate_i && candidate_timed && window_blocking != '0))
  else $error("hold decided ahead differs from the window");

  threshold_plain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate_i |-> candidate_threshold == (T_W + 1)'(candidate_t) + (T_W + 1)'(spacing_i))
  else $error("threshold differs from the sum");

  hold_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_cycles_q <= HELD_W'(WINDOW))
  else $error("candidate held longer than %0d cycles", WINDOW);

  hold_not_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> !issue)
  else $error("held candidate issued");

  issue_is_candidate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pop_i | direct_i) != '0 |-> candidate_i
      && (pop_i | direct_i) == QUEUES'(1) << candidate_queue_i
      && (direct_i != '0) == candidate_arrival_i)
  else $error("a queue other than the candidate's issued");

  candidate_backed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate_i |-> 32'(candidate_queue_i) < QUEUES && (candidate_arrival_i ?
      arrive_i[candidate_queue_i] && queued_q[candidate_queue_i] == '0
      : queued_q[candidate_queue_i] != '0))
  else $error("candidate without its event");

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_checks
    queued_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(queued_q[q]) + 32'(push[q]) - 32'(pop_i[q]) <= DEPTH
        && !(pop_i[q] && queued_q[q] == '0) && (!direct_i[q] || arrive_i[q]))
    else $error("queue %0d copy overflow or underflow", q);
  end
`endif

endmodule
