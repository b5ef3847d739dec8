// Same-context issue hold of one lane.
module cs_evq_hold
  import cs_pkg::*;
#(
    parameter int unsigned WINDOW = I_S,
    parameter int unsigned SPACING_W = 32
) (
    input  logic                 clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 issue_i,
    input  logic [    CTX_W-1:0] issue_ctx_i,
    input  logic [      T_W-1:0] issue_t_i,
    input  logic [SPACING_W-1:0] spacing_i,
    input  logic                 candidate_i,
    input  logic [    CTX_W-1:0] candidate_ctx_i,
    input  logic [      T_W-1:0] candidate_t_i,
    output logic                 hold_o
);

  // Position 0 holds the operation issued one cycle ago.
  logic [WINDOW-1:0]            valid_q;
  logic [WINDOW-1:0][CTX_W-1:0] ctx_q;
  logic [WINDOW-1:0][  T_W-1:0] threshold_q;
  logic [     T_W:0]            threshold_sum;
  logic [WINDOW-1:0]            blocking;

  // The threshold saturates, so a time near the top of the range holds
  // nothing behind it.
  assign threshold_sum = {1'b0, issue_t_i} + (T_W + 1)'(spacing_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[WINDOW-2:0], issue_i};
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q[0] <= issue_ctx_i;
    threshold_q[0] <= threshold_sum[T_W] ? '1 : threshold_sum[T_W-1:0];
    for (int k = 1; k < WINDOW; k++) begin
      ctx_q[k] <= ctx_q[k-1];
      threshold_q[k] <= threshold_q[k-1];
    end
  end

  always_comb begin
    for (int k = 0; k < WINDOW; k++) begin
      blocking[k] = valid_q[k] && (ctx_q[k] == candidate_ctx_i)
          && (candidate_t_i >= threshold_q[k]);
    end
  end

  assign hold_o = candidate_i && (blocking != '0);

  // Assertions
`ifndef SYNTHESIS
  if (WINDOW < 2) begin : g_window_check
    $error("cs_evq_hold needs WINDOW >= 2");
  end

  localparam int unsigned HELD_W = $clog2(WINDOW + 2);

  logic [HELD_W-1:0] held_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cycles_q <= '0;
    end else if (!hold_o) begin
      held_cycles_q <= '0;
    end else if (held_cycles_q <= HELD_W'(WINDOW)) begin
      held_cycles_q <= held_cycles_q + 1'b1;
    end
  end

  hold_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_cycles_q <= HELD_W'(WINDOW))
  else $error("candidate held longer than %0d cycles", WINDOW);

  hold_not_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> !issue_i)
  else $error("held candidate issued");
`endif

endmodule
