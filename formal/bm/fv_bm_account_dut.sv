// cs_bm_account at the formal size, with its counters brought out
module fv_bm_account_dut
  import cs_bm_pkg::*;
#(
    localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  soft_reset_i,
    input  cs_bm_conf_t                                           conf_i,
    input  logic            [      INPUT_W-1:0]                   target_input_i,
    input  logic            [       PRIO_W-1:0]                   target_prio_i,
    input  cs_bm_admit_t                                          take_i,
    input  logic                                                  op_admit_i,
    input  logic                                                  op_release_i,
    input  logic            [      CELLS_W-1:0]                   release_cells_i,
    output cs_bm_decision_t                                       decision_o,
    input  logic                                                  free_valid_i,
    input  logic            [      INPUT_W-1:0]                   free_input_i,
    input  logic            [       PRIO_W-1:0]                   free_prio_i,
    output cs_bm_occ_t                                            occ_o,
    output logic            [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_o,

    // Records on their way to the counters
    output logic               op_valid_o,
    output logic [INPUT_W-1:0] op_input_o,
    output logic [ PRIO_W-1:0] op_prio_o,
    output logic [COUNT_W-1:0] op_occ_o,
    output logic [COUNT_W-1:0] op_shared_o,
    output logic [COUNT_W-1:0] op_hdr_o,
    output logic [COUNT_W-1:0] op_in_shared_o,
    output logic               free_valid_o,
    output logic               free_same_o,
    output logic               free_from_shared_o,
    output logic               free_from_hdr_o,
    output logic [INPUT_W-1:0] free_input_o,
    output logic [ PRIO_W-1:0] free_prio_o,
    output logic [COUNT_W-1:0] free_occ_o,
    output logic [COUNT_W-1:0] free_shared_o,
    output logic [COUNT_W-1:0] free_hdr_o,
    output logic [COUNT_W-1:0] free_in_shared_o,

    // Counts the write stage makes of the records
    output logic [COUNT_W+2:0] op_occ_new_o,
    output logic [COUNT_W+2:0] op_shared_new_o,
    output logic [COUNT_W+2:0] op_hdr_new_o,
    output logic [COUNT_W+2:0] op_in_shared_new_o,
    output logic [COUNT_W+2:0] free_occ_new_o,
    output logic [COUNT_W+2:0] free_shared_new_o,
    output logic [COUNT_W+2:0] free_hdr_new_o,
    output logic [COUNT_W+2:0] free_in_shared_new_o,
    output logic [COUNT_W+2:0] pool_new_o,

    // Stage registers: the taken cell's selects, the operation's target and
    // release, and the hits of the records on both
    output logic [CFG.num_input-1:0][CFG.num_prio-1:0] take_select_o,
    output logic [CFG.num_input-1:0]                   take_input_select_o,
    output logic [      CELLS_W-1:0]                   take_cells_o,
    output logic                                       take_op_match_input_o,
    output logic                                       take_op_match_o,
    output logic                                       take_op_counted_o,
    output logic                                       take_free_match_input_o,
    output logic                                       take_free_match_o,
    output logic [      INPUT_W-1:0]                   target_input_o,
    output logic [       PRIO_W-1:0]                   target_prio_o,
    output logic [      COUNT_W+2:0]                   release_count_o,
    output logic                                       op_match_input_o,
    output logic                                       op_match_o,
    output logic                                       op_counted_o,
    output logic                                       free_match_input_o,
    output logic                                       free_match_o
);

  cs_bm_account #(
      .CFG(CFG)
  ) u_account (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_reset_i   (soft_reset_i),
      .conf_i         (conf_i),
      .target_input_i (target_input_i),
      .target_prio_i  (target_prio_i),
      .take_i         (take_i),
      .op_admit_i     (op_admit_i),
      .op_release_i   (op_release_i),
      .release_cells_i(release_cells_i),
      .decision_o     (decision_o),
      .free_valid_i   (free_valid_i),
      .free_input_i   (free_input_i),
      .free_prio_i    (free_prio_i),
      .occ_o          (occ_o),
      .xoff_o         (xoff_o)
  );

  assign op_valid_o           = u_account.op_record_q.valid;
  assign op_input_o           = u_account.op_record_q.input_idx;
  assign op_prio_o            = u_account.op_record_q.prio;
  assign op_occ_o             = u_account.op_record_q.occ;
  assign op_shared_o          = u_account.op_record_q.shared;
  assign op_hdr_o             = u_account.op_record_q.hdr;
  assign op_in_shared_o       = u_account.op_record_q.in_shared;
  assign free_valid_o         = u_account.free_record_q.valid;
  assign free_same_o          = u_account.free_record_q.same;
  assign free_from_shared_o   = u_account.free_record_q.from_shared;
  assign free_from_hdr_o      = u_account.free_record_q.from_hdr;
  assign free_input_o         = u_account.free_record_q.input_idx;
  assign free_prio_o          = u_account.free_record_q.prio;
  assign free_occ_o           = u_account.free_record_q.occ;
  assign free_shared_o        = u_account.free_record_q.shared;
  assign free_hdr_o           = u_account.free_record_q.hdr;
  assign free_in_shared_o     = u_account.free_record_q.in_shared;

  assign op_occ_new_o         = u_account.op_occ_new;
  assign op_shared_new_o      = u_account.op_shared_new;
  assign op_hdr_new_o         = u_account.op_hdr_new;
  assign op_in_shared_new_o   = u_account.op_in_shared_new;
  assign free_occ_new_o       = u_account.free_occ_new;
  assign free_shared_new_o    = u_account.free_shared_new;
  assign free_hdr_new_o       = u_account.free_hdr_new;
  assign free_in_shared_new_o = u_account.free_in_shared_new;
  assign pool_new_o           = u_account.pool_new;

  for (genvar i = 0; i < CFG.num_input; i++) begin : g_take
    assign take_select_o[i] = u_account.u_decide.take_select_q[i];
  end
  assign take_input_select_o     = u_account.u_decide.take_input_select_q;
  assign take_cells_o            = u_account.u_decide.take_cells_q;
  assign take_op_match_input_o   = u_account.u_decide.take_hits_q.op_input;
  assign take_op_match_o         = u_account.u_decide.take_hits_q.op_target;
  assign take_op_counted_o       = u_account.u_decide.take_hits_q.op_counted;
  assign take_free_match_input_o = u_account.u_decide.take_hits_q.free_input;
  assign take_free_match_o       = u_account.u_decide.take_hits_q.free_target;
  assign target_input_o          = u_account.u_decide.target_input_q;
  assign target_prio_o           = u_account.u_decide.target_prio_q;
  assign release_count_o         = u_account.u_decide.release_count_q;
  assign op_match_input_o        = u_account.u_decide.target_hits_q.op_input;
  assign op_match_o              = u_account.u_decide.target_hits_q.op_target;
  assign op_counted_o            = u_account.u_decide.target_hits_q.op_counted;
  assign free_match_input_o      = u_account.u_decide.target_hits_q.free_input;
  assign free_match_o            = u_account.u_decide.target_hits_q.free_target;

endmodule
