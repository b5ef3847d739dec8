// Classes of the buffer manager's top-level testbench
package cs_bm_tb_pkg;

  import cs_bm_pkg::*;
  import cs_bm_model_pkg::*;
  import cs_bm_tb_inject_pkg::*;

  `include "cs_bm_tb_util.svh"
  `include "cs_bm_axi.svh"
  `include "cs_bm_source.svh"
  `include "cs_bm_port.svh"
  `include "cs_bm_cellmem.svh"
  `include "cs_bm_env.svh"
  `include "cs_bm_test.svh"
  `include "cs_bm_test_smoke.svh"
  `include "cs_bm_test_perf.svh"
  `include "cs_bm_test_review.svh"
  `include "cs_bm_test_errors.svh"
  `include "cs_bm_test_stall.svh"
  `include "cs_bm_test_control.svh"
  `include "cs_bm_test_random.svh"
  `include "cs_bm_test_memory.svh"
  `include "cs_bm_test_list.svh"

endpackage
