// Unit test of cs_bm_account at the formal size and at the default size.
module tb_cs_bm_account;
  import cs_bm_pkg::*;

  localparam int CONFIGS = 2;
  localparam int COVER_POINTS = 20;
  localparam int CYCLES_PER_PHASE = 40000;
  localparam int RESET_CYCLES = 3;
  localparam int COVER_MIN = 20;

  logic clk;
  logic rst_n;
  logic run;
  int   seed;

  int   errors    [CONFIGS];
  int   admissions[CONFIGS];
  int   releases  [CONFIGS];
  int   frees     [CONFIGS];
  int   reached   [CONFIGS] [COVER_POINTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_cs_bm_account_checker #(
      .CFG (BM_CFG_FORMAL),
      .NAME("formal size")
  ) u_formal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .run_i       (run),
      .errors_o    (errors[0]),
      .admissions_o(admissions[0]),
      .releases_o  (releases[0]),
      .frees_o     (frees[0]),
      .cover_o     (reached[0])
  );

  tb_cs_bm_account_checker #(
      .CFG (BM_CFG_DEFAULT),
      .NAME("default size")
  ) u_default (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .run_i       (run),
      .errors_o    (errors[1]),
      .admissions_o(admissions[1]),
      .releases_o  (releases[1]),
      .frees_o     (frees[1]),
      .cover_o     (reached[1])
  );

  // A reset in mid-traffic, and traffic from the first cycle after it
  initial begin
    automatic int total_errors = 0;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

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
      $display("config %0d: %0d admissions, %0d releases, %0d frees, %0d errors", i, admissions[i],
               releases[i], frees[i], errors[i]);
      $display("  boundaries: reserved full %0d, pool full %0d, pool over %0d, ", reached[i][0],
               reached[i][1], reached[i][2],
               "input full %0d, input over %0d, headroom full %0d, headroom over %0d, ",
               reached[i][3], reached[i][4], reached[i][5], reached[i][6],
               "credits full %0d, credits over %0d", reached[i][7], reached[i][8]);
      $display("  same cycle: free with admission %0d, free with release %0d, ", reached[i][9],
               reached[i][10], "back-to-back admissions %0d; XOFF on %0d, off %0d, ",
               reached[i][11], reached[i][12], reached[i][13], "on from headroom alone %0d",
               reached[i][14]);
      $display("  sops cut at once: to reserved %0d, to shared %0d, to headroom %0d, ",
               reached[i][15], reached[i][16], reached[i][17], "with a free on the target %0d, ",
               reached[i][18], "to reserved with the rest placed %0d", reached[i][19]);
      total_errors += errors[i];
      for (int k = 0; k < COVER_POINTS; k++) begin
        if (reached[i][k] < COVER_MIN) begin
          total_errors++;
          $error("config %0d: reached point %0d reached %0d times", i, k, reached[i][k]);
        end
      end
    end

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
