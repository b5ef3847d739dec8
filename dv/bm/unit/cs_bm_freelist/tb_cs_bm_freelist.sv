// Unit test of cs_bm_freelist at the formal size and at a size with macros.
module tb_cs_bm_freelist;
  import cs_bm_pkg::*;

  localparam int CONFIGS = 2;
  localparam int CYCLES_PER_PHASE = 30000;
  localparam int RESET_CYCLES = 3;

  // 256 cells of 21 bits go to the register-file macros, and a delay of 16
  // leaves twelve stages in the delay line.
  localparam cs_bm_cfg_t CFG_MACRO = '{
      num_input: 2,
      num_port: 2,
      num_prio: 2,
      num_cell: 256,
      free_delay: 16,
      in_depth: 4,
      max_len: 9216,
      log_depth: 4,
      stall_cycles: 8
  };

  logic clk;
  logic rst_n;
  logic run;
  int   seed;

  int   errors     [CONFIGS];
  int   takes      [CONFIGS];
  int   frees      [CONFIGS];
  int   sbes       [CONFIGS];
  int   dbes       [CONFIGS];
  int   drains     [CONFIGS];
  int   soft_resets[CONFIGS];
  int   delay_hits [CONFIGS];
  int   busy_losses[CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_cs_bm_freelist_checker #(
      .CFG (BM_CFG_FORMAL),
      .NAME("formal size")
  ) u_formal (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_i        (run),
      .errors_o     (errors[0]),
      .takes_o      (takes[0]),
      .frees_o      (frees[0]),
      .sbe_o        (sbes[0]),
      .dbe_o        (dbes[0]),
      .drains_o     (drains[0]),
      .soft_resets_o(soft_resets[0]),
      .delay_hits_o (delay_hits[0]),
      .busy_losses_o(busy_losses[0])
  );

  tb_cs_bm_freelist_checker #(
      .CFG (CFG_MACRO),
      .NAME("256 cells")
  ) u_macro (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_i        (run),
      .errors_o     (errors[1]),
      .takes_o      (takes[1]),
      .frees_o      (frees[1]),
      .sbe_o        (sbes[1]),
      .dbe_o        (dbes[1]),
      .drains_o     (drains[1]),
      .soft_resets_o(soft_resets[1]),
      .delay_hits_o (delay_hits[1]),
      .busy_losses_o(busy_losses[1])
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
      $display("config %0d: %0d takes, %0d frees, %0d corrected, %0d lost, %0d drains, ", i,
               takes[i], frees[i], sbes[i], dbes[i], drains[i],
               "%0d soft resets, %0d hand-outs at exactly the delay, ", soft_resets[i],
               delay_hits[i], "%0d lost inside runs of takes, %0d errors", busy_losses[i],
               errors[i]);
      total_errors += errors[i];
      if (takes[i] < CYCLES_PER_PHASE / 2 || sbes[i] < 10 || dbes[i] < 10 || drains[i] < 4
          || soft_resets[i] < 1 || delay_hits[i] < 100 || busy_losses[i] < 10) begin
        total_errors++;
        $error("config %0d: too little traffic checked", i);
      end
    end

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
