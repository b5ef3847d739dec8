// Unit test of cs_bm_ingress with its accounting and free list, at the formal
// size and at a size with four inputs, ranges that are not powers of two and a
// longer stall limit.
module tb_cs_bm_ingress;
  import cs_bm_pkg::*;

  localparam int CONFIGS = 2;
  localparam int CYCLES_PER_PHASE = 30000;
  localparam int RESET_CYCLES = 3;

  localparam cs_bm_cfg_t CFG_MID = '{
      num_input: 4,
      num_port: 3,
      num_prio: 3,
      num_cell: 256,
      free_delay: 8,
      in_depth: 4,
      max_len: 1024,
      log_depth: 4,
      stall_cycles: 20
  };

  logic clk;
  logic rst_n;
  logic run;
  int   seed;

  int   errors        [CONFIGS];
  int   cells         [CONFIGS];
  int   stored        [CONFIGS];
  int   packets       [CONFIGS];
  int   malformed     [CONFIGS];
  int   dropped       [CONFIGS];
  int   credit_returns[CONFIGS];
  int   soft_resets   [CONFIGS];
  int   uncontended   [CONFIGS];
  int   stalls        [CONFIGS];
  int   stall_breaks  [CONFIGS];
  int   stalls_waited [CONFIGS];
  int   stalls_credit [CONFIGS];
  int   stalls_lossy  [CONFIGS];
  int   edge_kept     [CONFIGS];
  int   edge_ended    [CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_cs_bm_ingress_checker #(
      .CFG (BM_CFG_FORMAL),
      .NAME("formal size")
  ) u_formal (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .run_i           (run),
      .errors_o        (errors[0]),
      .cells_o         (cells[0]),
      .stored_o        (stored[0]),
      .packets_o       (packets[0]),
      .malformed_o     (malformed[0]),
      .dropped_o       (dropped[0]),
      .credit_returns_o(credit_returns[0]),
      .soft_resets_o   (soft_resets[0]),
      .uncontended_o   (uncontended[0]),
      .stalls_o        (stalls[0]),
      .stall_breaks_o  (stall_breaks[0]),
      .stalls_waited_o (stalls_waited[0]),
      .stalls_credit_o (stalls_credit[0]),
      .stalls_lossy_o  (stalls_lossy[0]),
      .edge_kept_o     (edge_kept[0]),
      .edge_ended_o    (edge_ended[0])
  );

  tb_cs_bm_ingress_checker #(
      .CFG (CFG_MID),
      .NAME("four inputs")
  ) u_mid (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .run_i           (run),
      .errors_o        (errors[1]),
      .cells_o         (cells[1]),
      .stored_o        (stored[1]),
      .packets_o       (packets[1]),
      .malformed_o     (malformed[1]),
      .dropped_o       (dropped[1]),
      .credit_returns_o(credit_returns[1]),
      .soft_resets_o   (soft_resets[1]),
      .uncontended_o   (uncontended[1]),
      .stalls_o        (stalls[1]),
      .stall_breaks_o  (stall_breaks[1]),
      .stalls_waited_o (stalls_waited[1]),
      .stalls_credit_o (stalls_credit[1]),
      .stalls_lossy_o  (stalls_lossy[1]),
      .edge_kept_o     (edge_kept[1]),
      .edge_ended_o    (edge_ended[1])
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
    repeat (8) @(posedge clk);

    for (int i = 0; i < CONFIGS; i++) begin
      $display("config %0d: %0d cells, %0d stored, %0d good packets, %0d malformed, ", i, cells[i],
               stored[i], packets[i], malformed[i],
               "%0d dropped at admission, %0d credit returns, %0d soft resets, ", dropped[i],
               credit_returns[i], soft_resets[i], "%0d uncontended cells, ", uncontended[i],
               "%0d stalls ended (%0d after a wait, %0d on credit inputs, %0d lossy), ", stalls[i],
               stalls_waited[i], stalls_credit[i], stalls_lossy[i],
               "%0d broken off (%0d by a cell at the boundary minus one), ", stall_breaks[i],
               edge_kept[i], "%0d cells at the boundary discarded, ", edge_ended[i], "%0d errors",
               errors[i]);
      total_errors += errors[i];
      if (cells[i] < CYCLES_PER_PHASE / 2 || malformed[i] < 100 || dropped[i] < 100
          || packets[i] < 500 || credit_returns[i] < 50 || soft_resets[i] < 2
          || uncontended[i] < 50 || stalls[i] < 20 || stall_breaks[i] < 20
          || stalls_credit[i] < 5 || stalls_lossy[i] < 5 || edge_kept[i] < 5
          || edge_ended[i] < 5) begin
        total_errors++;
        $error("config %0d: too little traffic checked", i);
      end
    end

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
