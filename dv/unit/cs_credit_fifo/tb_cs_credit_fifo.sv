// Unit test of cs_credit_fifo at several depths and entry types.
module tb_cs_credit_fifo;

  localparam int CONFIGS = 3;
  localparam int CYCLES_PER_PHASE = 5000;
  localparam int RESET_CYCLES = 3;

  typedef struct packed {
    logic [3:0]  stream;
    logic [19:0] value;
  } entry_t;

  logic clk;
  logic rst_n;
  logic run;

  int errors[CONFIGS];
  int pops_checked[CONFIGS];
  int full_pushes[CONFIGS];
  int drains[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Credit queue size, struct entries
  tb_cs_credit_fifo_checker #(
      .T    (entry_t),
      .DEPTH(4),
      .NAME ("depth 4")
  ) u_depth_four (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .run_i         (run),
      .errors_o      (errors[0]),
      .pops_checked_o(pops_checked[0]),
      .full_pushes_o (full_pushes[0]),
      .drains_o      (drains[0])
  );

  // Depth not a power of two
  tb_cs_credit_fifo_checker #(
      .DEPTH(3),
      .NAME ("depth 3")
  ) u_depth_three (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .run_i         (run),
      .errors_o      (errors[1]),
      .pops_checked_o(pops_checked[1]),
      .full_pushes_o (full_pushes[1]),
      .drains_o      (drains[1])
  );

  // Single entry
  tb_cs_credit_fifo_checker #(
      .T    (logic [70:0]),
      .DEPTH(1),
      .NAME ("depth 1")
  ) u_depth_one (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .run_i         (run),
      .errors_o      (errors[2]),
      .pops_checked_o(pops_checked[2]),
      .full_pushes_o (full_pushes[2]),
      .drains_o      (drains[2])
  );

  // A reset in mid-traffic empties every FIFO, and pushes resume in the
  // first cycle after it.
  initial begin
    automatic int total_errors = 0;

    rst_n = 1'b0;
    run   = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    run = 1'b1;
    repeat (CYCLES_PER_PHASE) @(posedge clk);

    #2 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (CYCLES_PER_PHASE) @(posedge clk);

    run = 1'b0;
    repeat (4) @(posedge clk);

    for (int i = 0; i < CONFIGS; i++) begin
      $display("config %0d: %0d pops checked, %0d pushes into a full FIFO, %0d drains, %0d errors",
               i, pops_checked[i], full_pushes[i], drains[i], errors[i]);
      total_errors += errors[i];
      if (pops_checked[i] < CYCLES_PER_PHASE / 2 || full_pushes[i] < 100 || drains[i] < 100) begin
        total_errors++;
        $error("config %0d: too little traffic checked", i);
      end
    end

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
