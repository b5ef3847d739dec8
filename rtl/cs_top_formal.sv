// cs_top at the formal size (CS_CFG_FORMAL)
module cs_top_formal
  import cs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,

    input  logic         send_valid_i,
    input  cs_send_req_t send_req_i,
    output logic         send_credit_o,

    input  logic      fb_valid_i,
    input  cs_fb_in_t fb_in_i,
    output logic      fb_credit_o,

    input  logic       rx_valid_i,
    input  cs_rx_pkt_t rx_pkt_i,
    output logic       rx_credit_o,

    input  logic           egr_valid_i,
    input  cs_egress_obs_t egr_obs_i,
    output logic           egr_credit_o,

    output logic         send_rsp_valid_o,
    output cs_send_rsp_t send_rsp_o,

    output logic       fb_out_valid_o,
    output cs_fb_out_t fb_out_o,

    output logic           egr_rsp_valid_o,
    output cs_egress_rsp_t egr_rsp_o,

    input  logic        s_axi_awvalid_i,
    output logic        s_axi_awready_o,
    input  logic [11:0] s_axi_awaddr_i,
    input  logic        s_axi_wvalid_i,
    output logic        s_axi_wready_o,
    input  logic [31:0] s_axi_wdata_i,
    input  logic [ 3:0] s_axi_wstrb_i,
    output logic        s_axi_bvalid_o,
    input  logic        s_axi_bready_i,
    output logic [ 1:0] s_axi_bresp_o,
    input  logic        s_axi_arvalid_i,
    output logic        s_axi_arready_o,
    input  logic [11:0] s_axi_araddr_i,
    output logic        s_axi_rvalid_o,
    input  logic        s_axi_rready_i,
    output logic [31:0] s_axi_rdata_o,
    output logic [ 1:0] s_axi_rresp_o,

    output logic irq_o
);

  cs_top #(
      .CFG(CS_CFG_FORMAL)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done_o),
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
      .send_rsp_valid_o(send_rsp_valid_o),
      .send_rsp_o      (send_rsp_o),
      .fb_out_valid_o  (fb_out_valid_o),
      .fb_out_o        (fb_out_o),
      .egr_rsp_valid_o (egr_rsp_valid_o),
      .egr_rsp_o       (egr_rsp_o),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (s_axi_awready_o),
      .s_axi_awaddr_i  (s_axi_awaddr_i),
      .s_axi_wvalid_i  (s_axi_wvalid_i),
      .s_axi_wready_o  (s_axi_wready_o),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_bvalid_o  (s_axi_bvalid_o),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_bresp_o   (s_axi_bresp_o),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .irq_o           (irq_o)
  );

endmodule
