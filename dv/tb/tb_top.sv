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
  // One block per build, at the size the runner chose
`ifdef CS_TB_SIZE_SMALL
  localparam cs_cfg_t TB_CFG = CS_CFG_FORMAL;
  localparam string TB_SIZE = "small";
`elsif CS_TB_SIZE_LAYOUT
  localparam cs_cfg_t TB_CFG = CS_CFG_LAYOUT;
  localparam string TB_SIZE = "layout";
`else
  localparam cs_cfg_t TB_CFG = CS_CFG_DEFAULT;
  localparam string TB_SIZE = "full";
`endif

  cs_dut_if pins (clk);
  cs_obs_if obs (clk);

  cs_tb_dut #(
      .CFG(TB_CFG)
  ) u_dut (
      .pins(pins),
      .obs (obs)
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

`ifdef CS_TB_NETLIST
    quiet(pins_layout);
`else
    quiet(pins);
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
    if (test.small_cfg() && TB_CFG != CS_CFG_FORMAL) begin
      $display("ERROR: test %s needs the small size, and this build is %s", test_name, TB_SIZE);
      $display("TEST FAILED");
      $finish;
    end
    if (cycle_budget == 0) cycle_budget = test.budget() + (TB_CFG == CS_CFG_FORMAL ? 1000 : 20_000);
    $display("test %s, seed %0d, %s size, budget %0d cycles", test_name, seed, TB_SIZE,
             cycle_budget);
    env = new(TB_CFG, pins, obs);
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
