// Classes of the top-level testbench
package cs_tb_pkg;

  import cs_pkg::*;
  import cs_model_pkg::*;

  `include "cs_tb_defs.svh"
  `include "cs_tb_util.svh"
  `include "cs_credit_source.svh"
  `include "cs_send_source.svh"
  `include "cs_fb_source.svh"
  `include "cs_rx_source.svh"
  `include "cs_egress_source.svh"
  `include "cs_axi_txn.svh"
  `include "cs_axi_driver.svh"
  `include "cs_scoreboard.svh"
  `include "cs_env.svh"
  `include "cs_test.svh"
  `include "cs_test_smoke_send.svh"
  `include "cs_test_smoke_fb.svh"
  `include "cs_test_smoke_rx.svh"
  `include "cs_test_smoke_egress.svh"
  `include "cs_test_smoke_cmd.svh"
  `include "cs_test_same_cycle_fb_send.svh"
  `include "cs_test_mark_lag.svh"
  `include "cs_test_cmd_order.svh"
  `include "cs_test_errors_basic.svh"
  `include "cs_test_random_mix.svh"
  `include "cs_test_reset_traffic.svh"
  `include "cs_test_idle_credit.svh"
  `include "cs_test_latency.svh"
  `include "cs_test_param_load_traffic.svh"
  `include "cs_test_error_flood.svh"
  `include "cs_test_throughput.svh"
  `include "cs_test_answer_bound.svh"
  `include "cs_test_list.svh"

endpackage
