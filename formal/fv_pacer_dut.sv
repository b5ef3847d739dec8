// cs_pacer at the formal size, with the operation kind and flow of each stage
// and the values its home stages read and write
module fv_pacer_dut
  import cs_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cs_param_t                          params_i,
    input  logic                               in_valid_i,
    input  cs_s_op_t                           in_op_i,
    input  cs_srow_t     [S_VIEW_HI:S_VIEW_LO] send_view_i,
    input  cs_frow_t     [F_VIEW_HI:F_VIEW_LO] flow_view_i,
    output cs_srow_t     [   S_WB_SEND:S_VINC] pacer_send_view_o,
    output cs_frow_t     [S_WB_FLOW:F_VIEW_LO] pacer_flow_view_o,
    output logic                               wb_send_valid_o,
    output logic         [          CTX_W-1:0] wb_send_ctx_o,
    output cs_srow_t                           wb_send_row_o,
    output logic                               wb_flow_valid_o,
    output logic         [         FLOW_W-1:0] wb_flow_idx_o,
    output cs_frow_t                           wb_flow_row_o,
    output logic                               send_rsp_valid_o,
    output cs_send_rsp_t                       send_rsp_o,

    // Stage 11 to the send_rsp register
    output logic    [S_RSP:S_VINC+1]             stage_valid_o,
    output cs_sop_e [S_RSP:S_VINC+1]             stage_op_o,
    output logic    [S_RSP:S_VINC+1][FLOW_W-1:0] stage_flow_o,

    // Records of stages 11 to 13 and the match flags of the late stages
    output cs_s_op_t [S_FHOME:S_VINC+1]                 record_o,
    output logic     [  S_RSP:S_FHOME+1][S_FWD_FLOW:1] late_match_flow_o,

    // Home of V: the old V, the operands of the step and the new V
    output logic [VT_W-1:0] vt_old_o,
    output logic [VT_HIGH_W-1:0] vt_high_old_o,
    output logic [VT_W-1:0] vt_new_o,
    output logic            idle_o,
    output logic [VT_W-1:0] increment_o,
    output logic [VT_W-1:0] burst_o,

    // Home of F and the binding, and of the last deadline
    output cs_frow_t            flow_old_o,
    output cs_frow_t            flow_new_o,
    output logic     [T_W-1:0] deadline_old_o
);

  cs_pacer #(
      .CFG(CS_CFG_FORMAL)
  ) u_pacer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params_i),
      .in_valid_i       (in_valid_i),
      .in_op_i          (in_op_i),
      .send_view_i      (send_view_i),
      .flow_view_i      (flow_view_i),
      .pacer_send_view_o(pacer_send_view_o),
      .pacer_flow_view_o(pacer_flow_view_o),
      .wb_send_valid_o  (wb_send_valid_o),
      .wb_send_ctx_o    (wb_send_ctx_o),
      .wb_send_row_o    (wb_send_row_o),
      .wb_flow_valid_o  (wb_flow_valid_o),
      .wb_flow_idx_o    (wb_flow_idx_o),
      .wb_flow_row_o    (wb_flow_row_o),
      .send_rsp_valid_o (send_rsp_valid_o),
      .send_rsp_o       (send_rsp_o),
      .done_valid_o     (),
      .done_o           (),
      .err_valid_o      (),
      .err_o            ()
  );

  assign stage_valid_o = u_pacer.valid_q;

  assign stage_op_o[S_VINC+1]   = u_pacer.op11_q.issue.op;
  assign stage_flow_o[S_VINC+1] = u_pacer.op11_q.issue.flow;
  assign stage_op_o[S_VHOME]    = u_pacer.op12_q.issue.op;
  assign stage_flow_o[S_VHOME]  = u_pacer.op12_q.issue.flow;
  assign stage_op_o[S_FHOME]    = u_pacer.op13_q.issue.op;
  assign stage_flow_o[S_FHOME]  = u_pacer.op13_q.issue.flow;

  for (genvar stage = S_FHOME + 1; stage <= S_RSP; stage++) begin : g_late
    assign stage_op_o[stage]   = u_pacer.late_q[stage].op;
    assign stage_flow_o[stage] = u_pacer.late_q[stage].flow;
  end

  assign record_o[S_VINC+1] = u_pacer.op11_q;
  assign record_o[S_VHOME]  = u_pacer.op12_q;
  assign record_o[S_FHOME]  = u_pacer.op13_q;

  for (genvar stage = S_FHOME + 1; stage <= S_RSP; stage++) begin : g_late_match
    assign late_match_flow_o[stage] = u_pacer.late_q[stage].match_flow;
  end

  assign vt_old_o = u_pacer.vt_old;
  assign vt_high_old_o = u_pacer.vt_high_old;
  assign vt_new_o = u_pacer.vt_new;
  assign idle_o = u_pacer.idle_q;
  assign increment_o = u_pacer.increment_q;
  assign burst_o = u_pacer.burst_q;

  assign flow_old_o = u_pacer.flow_old;
  assign flow_new_o = u_pacer.late13.frow;
  assign deadline_old_o = u_pacer.deadline_old;

endmodule
