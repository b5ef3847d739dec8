// Credit return of one input channel.
module cs_evq_credit #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               init_done_i,
    input  logic               hold_i,
    input  logic [        1:0] freed_i,
    // Only the protocol checks read these two.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               valid_i,
    input  logic [COUNT_W-1:0] stored_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               credit_o
);

  localparam int unsigned SUM_W = COUNT_W + 1;

  logic               granted_q;
  logic [COUNT_W-1:0] owed_q;
  logic               credit_q;
  logic [  SUM_W-1:0] available;
  logic               release_credit;

  // The first cycle with init_done_i high grants the whole queue.
  assign available = SUM_W'(owed_q) + SUM_W'(freed_i) + (granted_q ? '0 : SUM_W'(DEPTH));
  assign release_credit = init_done_i && !hold_i && (available != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
      owed_q    <= '0;
      credit_q  <= 1'b0;
    end else if (!init_done_i) begin
      granted_q <= 1'b0;
      owed_q    <= '0;
      credit_q  <= 1'b0;
    end else begin
      granted_q <= 1'b1;
      owed_q    <= COUNT_W'(available - SUM_W'(release_credit));
      credit_q  <= release_credit;
    end
  end

  assign credit_o = credit_q;

  // Assertions
`ifndef SYNTHESIS
  // Credits held by the source: a credit pulsed in cycle k can be spent from
  // cycle k+1 on.
  logic [SUM_W-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + SUM_W'(credit_o) - SUM_W'(valid_i);
    end
  end

  push_without_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> outstanding_q != '0)
  else $error("transfer without a credit");

  outstanding_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= SUM_W'(DEPTH))
  else $error("%0d credits outstanding", $sampled(outstanding_q));

  available_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) available <= SUM_W'(DEPTH))
  else $error("%0d credits owed", $sampled(available));

  // Every entry is in the queue, owed, in flight or held by the source.
  credits_conserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_q |->
      SUM_W'(owed_q) + SUM_W'(credit_o) + outstanding_q + SUM_W'(stored_i) == SUM_W'(DEPTH))
  else $error("credits not conserved");

  no_credit_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !granted_q |-> !credit_o)
  else $error("credit before init_done");
`endif

endmodule
