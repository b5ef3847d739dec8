// cs_bm_ingress at the formal size, with its queues, arbiter and stage
// registers brought out
module fv_bm_ingress_dut
  import cs_bm_pkg::*;
#(
    localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL,
    localparam int unsigned NI = CFG.num_input,
    localparam int unsigned CREDIT_W = $clog2(CFG.in_depth + 1),
    localparam int unsigned INPUT_IDX_W = (NI > 1) ? $clog2(NI) : 1,
    localparam int unsigned STALL_W = $clog2(CFG.stall_cycles + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  soft_reset_i,
    input  logic                                                  init_done_i,
    input  logic            [NUM_INPUT_MAX-1:0]                   input_enable_i,
    input  logic            [NUM_INPUT_MAX-1:0]                   credit_mode_i,
    input  logic            [           NI-1:0]                   cell_valid_i,
    input  cs_bm_cell_t     [           NI-1:0]                   cell_i,
    output logic            [           NI-1:0]                   cell_credit_o,
    output logic                                                  enq_rsp_valid_o,
    output cs_bm_enq_rsp_t                                        enq_rsp_o,
    input  logic                                                  free_ready_i,
    input  logic            [       ADDR_W-1:0]                   free_addr_i,
    output logic                                                  free_take_o,
    input  cs_bm_decision_t                                       decision_i,
    output logic                                                  link_wr_valid_o,
    output logic                                                  append_valid_o,

    // Queues and credits per input
    output logic [NI-1:0][CREDIT_W-1:0] stored_o,
    output logic [NI-1:0]               granted_o,
    output logic [NI-1:0][CREDIT_W-1:0] owed_o,

    // Arbiter and stages
    output logic                      take_o,
    output logic [            NI-1:0] pop_o,
    output logic [   INPUT_IDX_W-1:0] winner_o,
    output logic [   INPUT_IDX_W-1:0] round_robin_o,
    output logic                      loaded_o,
    output logic [$clog2(NI + 1)-1:0] load_count_o,
    output logic                      stage1_valid_o,
    output logic [       INPUT_W-1:0] stage1_input_o,
    output logic                      stage2_valid_o,
    output logic [       INPUT_W-1:0] stage2_input_o,

    // Stall counters and operations
    output logic [     NI-1:0]              ask_o,
    output logic [     NI-1:0][STALL_W-1:0] stall_count_o,
    output logic [     NI-1:0]              in_packet_o,
    output logic                            stall_fire_o,
    output logic [INPUT_W-1:0]              stall_input_o,
    output logic                            stage1_stall_o,
    output logic                            stage2_stall_o
);

  /* verilator lint_off PINCONNECTEMPTY */
  cs_bm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset_i),
      .init_done_i       (init_done_i),
      .input_enable_i    (input_enable_i),
      .credit_mode_i     (credit_mode_i),
      .cell_valid_i      (cell_valid_i),
      .cell_i            (cell_i),
      .cell_credit_o     (cell_credit_o),
      .enq_rsp_valid_o   (enq_rsp_valid_o),
      .enq_rsp_o         (enq_rsp_o),
      .free_ready_i      (free_ready_i),
      .free_addr_i       (free_addr_i),
      .free_take_o       (free_take_o),
      .take_o            (),
      .target_input_o    (),
      .target_prio_o     (),
      .op_admit_o        (),
      .op_release_o      (),
      .release_cells_o   (),
      .decision_i        (decision_i),
      .link_wr_valid_o   (link_wr_valid_o),
      .link_wr_o         (),
      .append_valid_o    (append_valid_o),
      .append_o          (),
      .in_event_valid_o  (),
      .in_event_o        (),
      .credit_ret_valid_o(),
      .credit_ret_o      (),
      .err_valid_o       (),
      .err_o             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar i = 0; i < NI; i++) begin : g_input
    assign stored_o[i]  = u_ingress.u_arb.stored[i];
    assign granted_o[i] = u_ingress.u_arb.g_queue[i].granted_q;
    assign owed_o[i]    = u_ingress.u_arb.g_queue[i].owed_q;
    assign ask_o[i] = u_ingress.u_stall.ask_q[i];
    assign stall_count_o[i] = u_ingress.u_stall.count_q[i];
    assign in_packet_o[i] = u_ingress.phase_q[i] == cs_bm_ingress_pkg::PH_PACKET;
  end

  assign take_o         = u_ingress.take;
  assign pop_o          = u_ingress.u_arb.pop;
  assign winner_o       = INPUT_IDX_W'(u_ingress.winner);
  assign round_robin_o  = u_ingress.u_arb.round_robin_q;
  assign loaded_o       = u_ingress.loaded_q;
  assign load_count_o   = u_ingress.load_count_q;
  assign stage1_valid_o = u_ingress.stage1_valid_q;
  assign stage1_input_o = u_ingress.stage1_input_q;
  assign stage2_valid_o = u_ingress.stage2_valid_q;
  assign stage2_input_o = u_ingress.stage2_q.input_idx;
  assign stall_fire_o   = u_ingress.stall_fire;
  assign stall_input_o  = u_ingress.stall_input;
  assign stage1_stall_o = u_ingress.stage1_stall_q;
  assign stage2_stall_o = u_ingress.stage2_stall_q;

endmodule
