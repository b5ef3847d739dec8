// Saturating statistics counter with a synchronous clear
module cs_bm_csr_counter #(
    parameter int unsigned ADD_W = 1,
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             clear_i,
    input  logic [ADD_W-1:0] add_i,
    output logic [WIDTH-1:0] count_o
);

  logic [WIDTH-1:0] count_q;
  logic [  WIDTH:0] sum;

  assign sum = {1'b0, count_q} + (WIDTH + 1)'(add_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (add_i != '0) begin
      count_q <= sum[WIDTH] ? '1 : sum[WIDTH-1:0];
    end
  end

  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  if (ADD_W >= WIDTH) begin : g_size_check
    $error("cs_bm_csr_counter needs ADD_W < WIDTH");
  end

  never_decreases_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> count_q >= $past(count_q))
  else $error("counter went down without a clear");

  saturation_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &count_q && !clear_i |=> &count_q)
  else $error("counter left saturation without a clear");
`endif

endmodule
