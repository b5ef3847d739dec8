// One cs_top on the testbench interfaces, with its observation points
module cs_tb_dut
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    cs_dut_if pins,
    cs_obs_if obs
);

  cs_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (pins.clk),
      .rst_ni          (pins.rst_n),
      .init_done_o     (pins.init_done),
      .send_valid_i    (pins.send_valid),
      .send_req_i      (pins.send_req),
      .send_credit_o   (pins.send_credit),
      .fb_valid_i      (pins.fb_valid),
      .fb_in_i         (pins.fb_in),
      .fb_credit_o     (pins.fb_credit),
      .rx_valid_i      (pins.rx_valid),
      .rx_pkt_i        (pins.rx_pkt),
      .rx_credit_o     (pins.rx_credit),
      .egr_valid_i     (pins.egr_valid),
      .egr_obs_i       (pins.egr_obs),
      .egr_credit_o    (pins.egr_credit),
      .send_rsp_valid_o(pins.send_rsp_valid),
      .send_rsp_o      (pins.send_rsp),
      .fb_out_valid_o  (pins.fb_out_valid),
      .fb_out_o        (pins.fb_out),
      .egr_rsp_valid_o (pins.egr_rsp_valid),
      .egr_rsp_o       (pins.egr_rsp),
      .s_axi_awvalid_i (pins.awvalid),
      .s_axi_awready_o (pins.awready),
      .s_axi_awaddr_i  (pins.awaddr),
      .s_axi_wvalid_i  (pins.wvalid),
      .s_axi_wready_o  (pins.wready),
      .s_axi_wdata_i   (pins.wdata),
      .s_axi_wstrb_i   (pins.wstrb),
      .s_axi_bvalid_o  (pins.bvalid),
      .s_axi_bready_i  (pins.bready),
      .s_axi_bresp_o   (pins.bresp),
      .s_axi_arvalid_i (pins.arvalid),
      .s_axi_arready_o (pins.arready),
      .s_axi_araddr_i  (pins.araddr),
      .s_axi_rvalid_o  (pins.rvalid),
      .s_axi_rready_i  (pins.rready),
      .s_axi_rdata_o   (pins.rdata),
      .s_axi_rresp_o   (pins.rresp),
      .irq_o           (pins.irq)
  );

  // Observation points
  assign obs.s_valid = u_dut.u_evq.s_valid_o;
  assign obs.s_issue = u_dut.u_evq.s_issue_o;
  assign obs.wb_send_valid = u_dut.u_pacer.wb_send_valid_o;
  assign obs.wb_send_ctx = u_dut.u_pacer.wb_send_ctx_o;
  assign obs.wb_send_row = u_dut.u_pacer.wb_send_row_o;
  assign obs.r_valid = u_dut.u_evq.r_valid_o;
  assign obs.r_issue = u_dut.u_evq.r_issue_o;
  assign obs.r_wb_valid = u_dut.u_rxest.wb_valid_o;
  assign obs.r_wb_ctx = u_dut.u_rxest.wb_ctx_o;
  assign obs.r_wb_row = u_dut.u_rxest.wb_row_o;
  assign obs.quiesce_req = u_dut.u_evq.quiesce_req_i;
  assign obs.quiesce_ack = u_dut.u_evq.quiesce_ack_o;

endmodule
