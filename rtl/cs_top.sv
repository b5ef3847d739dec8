// Constance-CC top level: the event queues, three lanes and the control block
module cs_top
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT,
    parameter type send_req_t = cs_send_req_t,
    parameter type send_rsp_t = cs_send_rsp_t,
    parameter type fb_in_t = cs_fb_in_t,
    parameter type rx_pkt_t = cs_rx_pkt_t,
    parameter type fb_out_t = cs_fb_out_t,
    parameter type egress_obs_t = cs_egress_obs_t,
    parameter type egress_rsp_t = cs_egress_rsp_t,
    parameter int unsigned AXI_AW = 12
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,

    input  logic      send_valid_i,
    input  send_req_t send_req_i,
    output logic      send_credit_o,

    input  logic   fb_valid_i,
    input  fb_in_t fb_in_i,
    output logic   fb_credit_o,

    input  logic    rx_valid_i,
    input  rx_pkt_t rx_pkt_i,
    output logic    rx_credit_o,

    input  logic        egr_valid_i,
    input  egress_obs_t egr_obs_i,
    output logic        egr_credit_o,

    output logic      send_rsp_valid_o,
    output send_rsp_t send_rsp_o,

    output logic    fb_out_valid_o,
    output fb_out_t fb_out_o,

    output logic        egr_rsp_valid_o,
    output egress_rsp_t egr_rsp_o,

    input  logic              s_axi_awvalid_i,
    output logic              s_axi_awready_o,
    input  logic [AXI_AW-1:0] s_axi_awaddr_i,
    input  logic              s_axi_wvalid_i,
    output logic              s_axi_wready_o,
    input  logic [      31:0] s_axi_wdata_i,
    input  logic [       3:0] s_axi_wstrb_i,
    output logic              s_axi_bvalid_o,
    input  logic              s_axi_bready_i,
    output logic [       1:0] s_axi_bresp_o,
    input  logic              s_axi_arvalid_i,
    output logic              s_axi_arready_o,
    input  logic [AXI_AW-1:0] s_axi_araddr_i,
    output logic              s_axi_rvalid_o,
    input  logic              s_axi_rready_i,
    output logic [      31:0] s_axi_rdata_o,
    output logic [       1:0] s_axi_rresp_o,

    output logic irq_o
);

  // Control block outputs
  cs_param_t                                  params;
  cs_derived_t                                derived;
  logic              [NUM_PORT_MAX-1:0]       mark_en;
  logic              [NUM_PORT_MAX-1:0]       stamp_en;
  logic                                       cmd_valid;
  logic                                       cmd_s_en;
  cs_s_issue_t                                cmd_s;
  logic                                       cmd_r_en;
  cs_r_issue_t                                cmd_r;
  logic                                       cmd_accept;
  logic                                       quiesce_req;
  logic                                       quiesce_ack;

  // Event queue outputs
  logic                                       s_issue_valid;
  cs_s_issue_t                                s_issue;
  logic                                       r_issue_valid;
  cs_r_issue_t                                r_issue;
  logic                                       e_issue_valid;
  cs_egress_obs_t                             e_issue;
  logic              [                   3:0] evq_err_valid;
  cs_err_t           [                   3:0] evq_err;
  logic                                       hold_s;
  logic                                       hold_r;
  logic                                       hold_e;
  logic                                       scrub_starved_s;
  logic                                       scrub_starved_r;

  // Port marks from the egress lane
  logic              [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark;
  logic              [NUM_PORT_MAX-1:0][  T_W-1:0] port_mark_t;

  // Context memory
  logic                                       init_done;
  logic              [             CTX_W-1:0] scrub_send_idx;
  logic              [            FLOW_W-1:0] scrub_flow_idx;
  logic              [             CTX_W-1:0] scrub_recv_idx;
  logic              [                   2:0] ecc_sbe;
  logic              [                   2:0] ecc_dbe;

  // S lane
  logic                                       s_merge_valid;
  cs_s_issue_t                                s_merge_issue;
  cs_srow_t                                   s_merge_srow;
  cs_frow_t                                   s_merge_frow;
  cs_s_mem_t                                  s_merge_mem;
  logic              [        S_FWD_SEND:1]   s_match_send;
  logic              [        S_FWD_FLOW:1]   s_match_flow;
  cs_srow_t          [        S_FWD_SEND:1]   s_send_hist;
  cs_frow_t          [        S_FWD_FLOW:1]   s_flow_hist;
  cs_srow_t          [S_VIEW_HI:S_VIEW_LO]    send_view;
  cs_frow_t          [F_VIEW_HI:F_VIEW_LO]    flow_view;
  cs_srow_t          [S_LOOP_LAST:S_VIEW_LO]  rate_view;
  cs_srow_t          [ S_WB_SEND:S_VINC]      pacer_send_view;
  cs_frow_t          [ S_WB_FLOW:F_VIEW_LO]   pacer_flow_view;
  logic                                       rate_valid;
  cs_s_op_t                                   rate_op;
  logic                                       wb_send_valid;
  logic              [             CTX_W-1:0] wb_send_ctx;
  cs_srow_t                                   wb_send_row;
  logic                                       wb_flow_valid;
  logic              [            FLOW_W-1:0] wb_flow_idx;
  cs_frow_t                                   wb_flow_row;
  logic                                       s_rsp_valid;
  cs_send_rsp_t                               s_rsp;
  logic                                       s_done_valid;
  cs_s_done_t                                 s_done;
  logic                                       s_err_valid;
  cs_err_t                                    s_err;

  // R lane
  logic                                       r_merge_valid;
  cs_r_issue_t                                r_merge_issue;
  cs_rrow_t                                   r_merge_rrow;
  cs_r_mem_t                                  r_merge_mem;
  logic              [             R_FWD:1]   r_match;
  logic              [             R_FWD:1]   r_near;
  logic              [             R_FWD:1]   r_near_start;
  cs_rrow_t          [             R_FWD:1]   r_hist;
  cs_rrow_t          [R_VIEW_HI:R_VIEW_LO]    r_view;
  cs_rrow_t          [      R_WB:R_VIEW_LO]   rx_view;
  logic                                       r_wb_valid;
  logic              [             CTX_W-1:0] r_wb_ctx;
  cs_rrow_t                                   r_wb_row;
  logic                                       fb_out_valid;
  cs_fb_out_t                                 fb_out;
  logic                                       r_done_valid;
  cs_r_done_t                                 r_done;
  logic                                       r_err_valid;
  cs_err_t                                    r_err;

  // E lane
  logic                                       e_rsp_valid;
  cs_egress_rsp_t                             e_rsp;

  assign init_done_o = init_done;

  // Forwarding views
  for (genvar p = S_VIEW_LO; p <= S_LOOP_LAST; p++) begin : g_send_view_rate
    assign send_view[p] = rate_view[p];
  end
  for (genvar p = S_VINC; p <= S_WB_SEND; p++) begin : g_send_view_pacer
    assign send_view[p] = pacer_send_view[p];
  end
  for (genvar j = 1; j <= S_FWD_SEND; j++) begin : g_send_view_hist
    assign send_view[S_WB_SEND+j] = s_send_hist[j];
  end

  for (genvar p = F_VIEW_LO; p <= S_WB_FLOW; p++) begin : g_flow_view_pacer
    assign flow_view[p] = pacer_flow_view[p];
  end
  for (genvar j = 1; j <= S_FWD_FLOW; j++) begin : g_flow_view_hist
    assign flow_view[S_WB_FLOW+j] = s_flow_hist[j];
  end

  for (genvar p = R_VIEW_LO; p <= R_WB; p++) begin : g_recv_view_est
    assign r_view[p] = rx_view[p];
  end
  for (genvar j = 1; j <= R_FWD; j++) begin : g_recv_view_hist
    assign r_view[R_WB+j] = r_hist[j];
  end

  // Event queues
  cs_evq #(
      .CFG         (CFG),
      .send_req_t  (send_req_t),
      .fb_in_t     (fb_in_t),
      .rx_pkt_t    (rx_pkt_t),
      .egress_obs_t(egress_obs_t)
  ) u_evq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .params_i        (params),
      .init_done_i     (init_done),
      .send_valid_i    (send_valid_i),
      .send_req_i      (send_req_i),
      .send_credit_o   (send_credit_o),
      .fb_valid_i      (fb_valid_i),
      .fb_in_i         (fb_in_i),
      .fb_credit_o     (fb_credit_o),
      .rx_valid_i      (rx_valid_i),
      .rx_pkt_i        (rx_pkt_i),
      .rx_credit_o     (rx_credit_o),
      .egr_valid_i     (egr_valid_i),
      .egr_obs_i       (egr_obs_i),
      .egr_credit_o    (egr_credit_o),
      .port_mark_i     (port_mark),
      .port_mark_t_i   (port_mark_t),
      .s_valid_o       (s_issue_valid),
      .s_issue_o       (s_issue),
      .r_valid_o       (r_issue_valid),
      .r_issue_o       (r_issue),
      .e_valid_o       (e_issue_valid),
      .e_obs_o         (e_issue),
      .scrub_send_idx_i(scrub_send_idx),
      .scrub_flow_idx_i(scrub_flow_idx),
      .scrub_recv_idx_i(scrub_recv_idx),
      .cmd_valid_i     (cmd_valid),
      .cmd_s_en_i      (cmd_s_en),
      .cmd_s_i         (cmd_s),
      .cmd_r_en_i      (cmd_r_en),
      .cmd_r_i         (cmd_r),
      .cmd_accept_o    (cmd_accept),
      .quiesce_req_i   (quiesce_req),
      .quiesce_ack_o   (quiesce_ack),
      .err_valid_o     (evq_err_valid),
      .err_o           (evq_err),
      .hold_s_o        (hold_s),
      .hold_r_o        (hold_r),
      .hold_e_o        (hold_e),
      .scrub_starved_s_o(scrub_starved_s),
      .scrub_starved_r_o(scrub_starved_r)
  );

  // Context memory
  cs_ctxmem #(
      .CFG(CFG)
  ) u_ctxmem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params),
      .init_done_o      (init_done),
      .s_valid_i        (s_issue_valid),
      .s_issue_i        (s_issue),
      .s_valid_o        (s_merge_valid),
      .s_issue_o        (s_merge_issue),
      .s_srow_o         (s_merge_srow),
      .s_frow_o         (s_merge_frow),
      .s_mem_o          (s_merge_mem),
      .s_match_send_o   (s_match_send),
      .s_match_flow_o   (s_match_flow),
      .s_wb_send_valid_i(wb_send_valid),
      .s_wb_send_ctx_i  (wb_send_ctx),
      .s_wb_send_row_i  (wb_send_row),
      .s_wb_flow_valid_i(wb_flow_valid),
      .s_wb_flow_idx_i  (wb_flow_idx),
      .s_wb_flow_row_i  (wb_flow_row),
      .s_send_hist_o    (s_send_hist),
      .s_flow_hist_o    (s_flow_hist),
      .r_valid_i        (r_issue_valid),
      .r_issue_i        (r_issue),
      .r_valid_o        (r_merge_valid),
      .r_issue_o        (r_merge_issue),
      .r_rrow_o         (r_merge_rrow),
      .r_mem_o          (r_merge_mem),
      .r_match_o        (r_match),
      .r_near_o         (r_near),
      .r_near_start_o   (r_near_start),
      .r_wb_valid_i     (r_wb_valid),
      .r_wb_ctx_i       (r_wb_ctx),
      .r_wb_row_i       (r_wb_row),
      .r_hist_o         (r_hist),
      .scrub_send_idx_o (scrub_send_idx),
      .scrub_flow_idx_o (scrub_flow_idx),
      .scrub_recv_idx_o (scrub_recv_idx),
      .ecc_sbe_o        (ecc_sbe),
      .ecc_dbe_o        (ecc_dbe)
  );

  // Send lane
  cs_rate #(
      .CFG(CFG)
  ) u_rate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .params_i       (params),
      .derived_i      (derived),
      .in_valid_i     (s_merge_valid),
      .in_issue_i     (s_merge_issue),
      .in_srow_i      (s_merge_srow),
      .in_frow_i      (s_merge_frow),
      .in_mem_i       (s_merge_mem),
      .in_match_send_i(s_match_send),
      .in_match_flow_i(s_match_flow),
      .send_view_i    (send_view),
      .rate_view_o    (rate_view),
      .out_valid_o    (rate_valid),
      .out_op_o       (rate_op)
  );

  cs_pacer #(
      .CFG(CFG)
  ) u_pacer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params),
      .in_valid_i       (rate_valid),
      .in_op_i          (rate_op),
      .send_view_i      (send_view),
      .flow_view_i      (flow_view),
      .pacer_send_view_o(pacer_send_view),
      .pacer_flow_view_o(pacer_flow_view),
      .wb_send_valid_o  (wb_send_valid),
      .wb_send_ctx_o    (wb_send_ctx),
      .wb_send_row_o    (wb_send_row),
      .wb_flow_valid_o  (wb_flow_valid),
      .wb_flow_idx_o    (wb_flow_idx),
      .wb_flow_row_o    (wb_flow_row),
      .send_rsp_valid_o (s_rsp_valid),
      .send_rsp_o       (s_rsp),
      .done_valid_o     (s_done_valid),
      .done_o           (s_done),
      .err_valid_o      (s_err_valid),
      .err_o            (s_err)
  );

  // Receive lane
  cs_rxest #(
      .CFG(CFG)
  ) u_rxest (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .params_i      (params),
      .in_valid_i    (r_merge_valid),
      .in_issue_i    (r_merge_issue),
      .in_rrow_i     (r_merge_rrow),
      .in_mem_i      (r_merge_mem),
      .in_match_i    (r_match),
      .in_near_i     (r_near),
      .in_near_start_i(r_near_start),
      .r_view_i      (r_view),
      .rx_view_o     (rx_view),
      .wb_valid_o    (r_wb_valid),
      .wb_ctx_o      (r_wb_ctx),
      .wb_row_o      (r_wb_row),
      .fb_out_valid_o(fb_out_valid),
      .fb_out_o      (fb_out),
      .done_valid_o  (r_done_valid),
      .done_o        (r_done),
      .err_valid_o   (r_err_valid),
      .err_o         (r_err)
  );

  // Egress lane
  cs_egress #(
      .CFG(CFG)
  ) u_egress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .params_i     (params),
      .mark_en_i    (mark_en),
      .stamp_en_i   (stamp_en),
      .in_valid_i   (e_issue_valid),
      .in_obs_i     (e_issue),
      .rsp_valid_o  (e_rsp_valid),
      .rsp_o        (e_rsp),
      .port_mark_o  (port_mark),
      .port_mark_t_o(port_mark_t)
  );

  // Control and status
  cs_csr #(
      .CFG   (CFG),
      .AXI_AW(AXI_AW)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .irq_o          (irq_o),
      .init_done_i    (init_done),
      .params_o       (params),
      .derived_o      (derived),
      .mark_en_o      (mark_en),
      .stamp_en_o     (stamp_en),
      .cmd_valid_o    (cmd_valid),
      .cmd_s_en_o     (cmd_s_en),
      .cmd_s_o        (cmd_s),
      .cmd_r_en_o     (cmd_r_en),
      .cmd_r_o        (cmd_r),
      .cmd_accept_i   (cmd_accept),
      .quiesce_req_o  (quiesce_req),
      .quiesce_ack_i  (quiesce_ack),
      .s_done_valid_i (s_done_valid),
      .s_done_i       (s_done),
      .r_done_valid_i (r_done_valid),
      .r_done_i       (r_done),
      .evq_err_valid_i(evq_err_valid),
      .evq_err_i      (evq_err),
      .s_err_valid_i  (s_err_valid),
      .s_err_i        (s_err),
      .r_err_valid_i  (r_err_valid),
      .r_err_i        (r_err),
      .ecc_sbe_i      (ecc_sbe),
      .ecc_dbe_i      (ecc_dbe),
      .hold_s_i       (hold_s),
      .hold_r_i       (hold_r),
      .hold_e_i       (hold_e),
      .scrub_starved_s_i(scrub_starved_s),
      .scrub_starved_r_i(scrub_starved_r)
  );

  // Outputs in the caller's types
  assign send_rsp_valid_o = s_rsp_valid;
  assign send_rsp_o       = send_rsp_t'(s_rsp);
  assign fb_out_valid_o   = fb_out_valid;
  assign fb_out_o         = fb_out_t'(fb_out);
  assign egr_rsp_valid_o  = e_rsp_valid;
  assign egr_rsp_o        = egress_rsp_t'(e_rsp);

  // Assertions
  initial begin
    assert ($bits(send_req_t) == $bits(cs_send_req_t));
    assert ($bits(send_rsp_t) == $bits(cs_send_rsp_t));
    assert ($bits(fb_in_t) == $bits(cs_fb_in_t));
    assert ($bits(rx_pkt_t) == $bits(cs_rx_pkt_t));
    assert ($bits(fb_out_t) == $bits(cs_fb_out_t));
    assert ($bits(egress_obs_t) == $bits(cs_egress_obs_t));
    assert ($bits(egress_rsp_t) == $bits(cs_egress_rsp_t));
    assert (CFG.num_ctx <= (1 << CTX_W) && CFG.num_flow <= (1 << FLOW_W));
    assert (CFG.num_port <= NUM_PORT_MAX);
  end

  no_response_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !send_rsp_valid_o && !fb_out_valid_o && !egr_rsp_valid_o);

  no_credit_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !send_credit_o && !fb_credit_o && !rx_credit_o && !egr_credit_o);

endmodule
