// Top-level testbench of cs_top
module tb_top;

  import cs_pkg::*;
  import cs_tb_pkg::*;

  logic clk;

`ifdef CS_TB_NETLIST
  // The gate netlist of the layout size alone
  cs_dut_if pins_layout (clk);
  cs_obs_if obs_layout (clk);

  cs_tb_gate_dut u_layout (
      .pins(pins_layout),
      .obs (obs_layout)
  );
`else
  // The full-size block, and a small one for tests that need indices past the counts
  cs_dut_if pins_full (clk);
  cs_obs_if obs_full (clk);
  cs_dut_if pins_small (clk);
  cs_obs_if obs_small (clk);

  cs_tb_dut #(
      .CFG(CS_CFG_DEFAULT)
  ) u_full (
      .pins(pins_full),
      .obs (obs_full)
  );

  cs_tb_dut #(
      .CFG(CS_CFG_FORMAL)
  ) u_small (
      .pins(pins_small),
      .obs (obs_small)
  );
`endif

  initial begin
    clk = 0;
    forever #1.25 clk = ~clk;
  end

  // Watchdog, the only time-out of a run
  longint unsigned cycle_budget;
  longint unsigned cycles_run;

  initial begin
    cycles_run = 0;
    cycle_budget = 0;
  end

  always @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    if (cycle_budget != 0 && cycles_run > cycle_budget) begin
      $display("ERROR: watchdog: test ran past its budget of %0d cycles", cycle_budget);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic quiet(virtual cs_dut_if vif);
    vif.rst_n = 0;
    vif.send_valid = 0;
    vif.send_req = '0;
    vif.fb_valid = 0;
    vif.fb_in = '0;
    vif.rx_valid = 0;
    vif.rx_pkt = '0;
    vif.egr_valid = 0;
    vif.egr_obs = '0;
    vif.awvalid = 0;
    vif.awaddr = '0;
    vif.wvalid = 0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.araddr = '0;
    vif.rready = 0;
  endtask

  initial begin
    string test_name;
    int unsigned seed;
    longint unsigned extra;
    cs_test test;
    cs_env env;
    bit use_small;

`ifdef CS_TB_NETLIST
    quiet(pins_layout);
`else
    quiet(pins_full);
    quiet(pins_small);
`endif

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_send";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("CYCLES=%d", extra)) cycle_budget = extra;
    if ($value$plusargs("MAX_ERRORS=%d", extra)) tb_max_errors = extra;
    void'($urandom(seed));

    test = cs_test_create(test_name);
    if (test == null) begin
      $display("ERROR: no test named %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
`ifdef CS_TB_NETLIST
    if (test.small_cfg()) begin
      $display("ERROR: test %s needs the small size, which the netlist does not have", test_name);
      $display("TEST FAILED");
      $finish;
    end
    if (cycle_budget == 0) cycle_budget = test.budget() + 20_000;
    $display("test %s, seed %0d, layout-size netlist, budget %0d cycles", test_name, seed,
             cycle_budget);
    env = new(CS_CFG_LAYOUT, pins_layout, obs_layout);
    env.sb.pins_only = 1;
`else
    use_small = test.small_cfg() || $test$plusargs("SMALL");
    if (cycle_budget == 0) cycle_budget = test.budget() + (use_small ? 1000 : 20_000);
    if (use_small) $display("test %s, seed %0d, small size, budget %0d cycles", test_name, seed,
                            cycle_budget);
    else $display("test %s, seed %0d, full size, budget %0d cycles", test_name, seed, cycle_budget);

    // The copy not in use stays in reset
    if (use_small) env = new(CS_CFG_FORMAL, pins_small, obs_small);
    else env = new(CS_CFG_DEFAULT, pins_full, obs_full);
`endif
    test.bind_env(env);

    fork
      env.run();
    join_none
    env.reset();
    env.wait_init_done();
    test.body();
    env.drain();
    env.check_counters();
    env.sb.final_check();
    env.sb.report();

    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
