// cs_rate at the formal size, with its stages and the stage-9 values of the
// control step brought out
module fv_rate_dut
  import cs_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  cs_param_t                           params_i,
    input  cs_derived_t                         derived_i,
    input  logic                                in_valid_i,
    input  cs_s_issue_t                         in_issue_i,
    input  cs_srow_t                            in_srow_i,
    input  cs_frow_t                            in_frow_i,
    input  cs_s_mem_t                           in_mem_i,
    input  logic        [         S_FWD_SEND:1] in_match_send_i,
    input  logic        [         S_FWD_FLOW:1] in_match_flow_i,
    input  cs_srow_t    [  S_VIEW_HI:S_VIEW_LO] send_view_i,
    output cs_srow_t    [S_LOOP_LAST:S_VIEW_LO] rate_view_o,
    output logic                                out_valid_o,
    output cs_s_op_t                            out_op_o,

    // Stage 9 of a control step
    output logic              step_valid_o,
    output logic [RATE_W-1:0] step_floor_o,
    output logic [RATE_W-1:0] step_r_o,
    output logic [RATE_W-1:0] step_r_min_o,
    output logic [RATE_W-1:0] step_lowest_o,

    // Control step stages 6 to 8: valid and the floor carried along
    output logic [S_LOOP_LAST-1:S_LOOP]             step_stage_valid_o,
    output logic [S_LOOP_LAST-1:S_LOOP][RATE_W-1:0] step_stage_r_min_o,

    // Cut of the chosen level at stage 7
    output logic                    cut_valid_o,
    output logic                    cut_slow_start_o,
    output logic [       1:0]       cut_use_o,
    output logic [       1:0]       cut_half_o,
    output logic [       1:0][37:0] cut_prop_o,
    output logic [       1:0][23:0] cut_deriv_o,
    output logic [RATE_W-1:0]       cut_r_in_o,
    output logic [      89:0]       cut_sum_o,
    output logic [      89:0]       cut_carry_o,

    // Operations in stages 5 to 9
    output cs_s_op_t [S_LOOP_LAST:S_VIEW_LO]            stage_record_o,
    output logic     [S_LOOP_LAST:S_VIEW_LO]            stage_valid_o,
    output cs_sop_e  [S_LOOP_LAST:S_VIEW_LO]            stage_op_o,
    output logic     [S_LOOP_LAST:S_VIEW_LO][CTX_W-1:0] stage_ctx_o,

    // Loop fields that a step takes at stage 6
    output logic [RATE_W-1:0] entry_r_o,
    output logic [ ECE_W-1:0] entry_m_prev_o,
    output logic [RATE_W-1:0] entry_r_bkt_o,
    output logic [   T_W-1:0] entry_t_bkt_o
);

  cs_rate #(
      .CFG(CS_CFG_FORMAL)
  ) u_rate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .params_i       (params_i),
      .derived_i      (derived_i),
      .in_valid_i     (in_valid_i),
      .in_issue_i     (in_issue_i),
      .in_srow_i      (in_srow_i),
      .in_frow_i      (in_frow_i),
      .in_mem_i       (in_mem_i),
      .in_match_send_i(in_match_send_i),
      .in_match_flow_i(in_match_flow_i),
      .send_view_i    (send_view_i),
      .rate_view_o    (rate_view_o),
      .out_valid_o    (out_valid_o),
      .out_op_o       (out_op_o)
  );

  assign step_valid_o = u_rate.u_step.s9_valid;
  assign step_floor_o = u_rate.u_step.s9_floor;
  assign step_r_o = u_rate.u_step.r_o;
  assign step_r_min_o = u_rate.stage_q[S_LOOP_LAST].srow.r_min;
  assign step_lowest_o = u_rate.u_step.s9_lowest;

  assign step_stage_valid_o = {
    u_rate.u_step.s8_valid, u_rate.u_step.s7_valid, u_rate.u_step.s6_valid
  };
  assign step_stage_r_min_o = {
    u_rate.u_step.s8_r_min, u_rate.u_step.s7_r_min, u_rate.u_step.s6_r_min
  };

  assign cut_valid_o = u_rate.u_step.s7_valid;
  assign cut_slow_start_o = u_rate.u_step.s7_slow_start;
  assign cut_use_o = {u_rate.u_step.use_loc, u_rate.u_step.use_ece};
  assign cut_half_o = {u_rate.u_step.loc_half, u_rate.u_step.ece_half};
  assign cut_prop_o = {u_rate.u_step.prop_loc, u_rate.u_step.prop_ece};
  assign cut_deriv_o = {u_rate.u_step.s7_deriv_loc, u_rate.u_step.s7_deriv_ece};
  assign cut_r_in_o = u_rate.u_step.s7_r_in;
  assign cut_sum_o = u_rate.u_step.cut.sum_row;
  assign cut_carry_o = u_rate.u_step.cut.carry_row;

  assign entry_r_o = u_rate.u_step.r_in_i;
  assign entry_m_prev_o = u_rate.u_step.m_prev_i;
  assign entry_r_bkt_o = u_rate.u_step.r_bkt_i;
  assign entry_t_bkt_o = u_rate.u_step.t_bkt_i;

  for (genvar stage = S_VIEW_LO; stage <= S_LOOP_LAST; stage++) begin : g_stage
    assign stage_record_o[stage] = u_rate.stage_q[stage];
    assign stage_valid_o[stage] = u_rate.valid_q[stage];
    assign stage_op_o[stage]    = u_rate.stage_q[stage].issue.op;
    assign stage_ctx_o[stage]   = u_rate.stage_q[stage].issue.ctx;
  end

endmodule
