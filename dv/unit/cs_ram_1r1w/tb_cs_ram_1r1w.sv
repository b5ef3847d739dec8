// Unit test of cs_ram_1r1w at flop and macro sizes.
module tb_cs_ram_1r1w;

  localparam int CONFIGS = 5;
  localparam int CYCLES_PER_PHASE = 4000;
  localparam int RESET_CYCLES = 3;

  logic clk;
  logic rst_n;
  logic run;

  int errors[CONFIGS];
  int reads_checked[CONFIGS];
  int collisions[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flops, depth not a power of two
  tb_cs_ram_1r1w_checker #(
      .WIDTH(12),
      .DEPTH(20),
      .NAME ("flops 20x12")
  ) u_flops_small (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .errors_o       (errors[0]),
      .reads_checked_o(reads_checked[0]),
      .collisions_o   (collisions[0])
  );

  // Flops at the 4,096-bit limit
  tb_cs_ram_1r1w_checker #(
      .WIDTH(64),
      .DEPTH(64),
      .NAME ("flops 64x64")
  ) u_flops_limit (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .errors_o       (errors[1]),
      .reads_checked_o(reads_checked[1]),
      .collisions_o   (collisions[1])
  );

  // Macros, three banks of two slices
  tb_cs_ram_1r1w_checker #(
      .WIDTH(100),
      .DEPTH(300),
      .NAME ("macro 300x100")
  ) u_macro_banks (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .errors_o       (errors[2]),
      .reads_checked_o(reads_checked[2]),
      .collisions_o   (collisions[2])
  );

  // Macros, one bank, exactly one tile deep
  tb_cs_ram_1r1w_checker #(
      .WIDTH(72),
      .DEPTH(128),
      .NAME ("macro 128x72")
  ) u_macro_one_bank (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .errors_o       (errors[3]),
      .reads_checked_o(reads_checked[3]),
      .collisions_o   (collisions[3])
  );

  // Macros, shallower than one tile
  tb_cs_ram_1r1w_checker #(
      .WIDTH(130),
      .DEPTH(40),
      .NAME ("macro 40x130")
  ) u_macro_shallow (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .errors_o       (errors[4]),
      .reads_checked_o(reads_checked[4]),
      .collisions_o   (collisions[4])
  );

  // Contents survive a reset in mid-traffic, and traffic restarts in the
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
      $display("config %0d: %0d reads checked, %0d same-word read and write, %0d errors", i,
               reads_checked[i], collisions[i], errors[i]);
      total_errors += errors[i];
      if (reads_checked[i] < CYCLES_PER_PHASE || collisions[i] < CYCLES_PER_PHASE / 20) begin
        total_errors++;
        $error("config %0d: too little traffic checked", i);
      end
    end

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
