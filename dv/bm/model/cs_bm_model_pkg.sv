// Transaction-level reference model of the buffer manager
package cs_bm_model_pkg;

  import cs_bm_pkg::*;

  `include "cs_bm_regs.svh"
  `include "cs_bm_model_types.svh"
  `include "cs_bm_model_set.svh"
  `include "cs_bm_model_acct.svh"
  `include "cs_bm_model.svh"

endpackage
