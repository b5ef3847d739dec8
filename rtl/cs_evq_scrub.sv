// Scrub slot and starvation guard of one lane.
module cs_evq_scrub #(
    parameter  int unsigned GUARD   = 64,
    localparam int unsigned GUARD_W = $clog2(GUARD + 1)
) (
    input  logic clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic init_done_i,
    input  logic quiesce_i,
    input  logic head_valid_i,
    input  logic hold_i,
    output logic scrub_o,
    output logic starved_o
);

  localparam logic [GUARD_W-1:0] GUARD_LIMIT = GUARD_W'(GUARD);

  logic               enable;
  logic [GUARD_W-1:0] guard_q;

  // Scrub only in cycles the lane cannot use otherwise (nothing queued or a
  // held head), because a forced slot would cost a source with no credit
  // slack one transfer. The guard only reports a starved lane.
  assign enable    = init_done_i && !quiesce_i;
  assign starved_o = guard_q >= GUARD_LIMIT;
  assign scrub_o   = enable && (!head_valid_i || hold_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else if (scrub_o) begin
      guard_q <= '0;
    end else if (enable && !starved_o) begin
      guard_q <= guard_q + 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  no_scrub_in_quiesce_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i |-> !scrub_o)
  else $error("scrub slot during quiesce");

  scrub_guard_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(guard_q) <= GUARD)
  else $error("scrub guard overran");
`endif

endmodule
