// cs_bm_top at the formal size (BM_CFG_FORMAL)
module cs_bm_top_formal
  import cs_bm_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic        [BM_CFG_FORMAL.num_input-1:0] cell_valid_i,
    input  cs_bm_cell_t [BM_CFG_FORMAL.num_input-1:0] cell_i,
    output logic        [BM_CFG_FORMAL.num_input-1:0] cell_credit_o,

    output logic           enq_rsp_valid_o,
    output cs_bm_enq_rsp_t enq_rsp_o,

    output logic                                    deq_valid_o,
    output cs_bm_deq_t                              deq_o,
    input  logic       [BM_CFG_FORMAL.num_port-1:0] port_credit_i,

    input logic       [BM_CFG_FORMAL.num_port-1:0] pfc_rx_valid_i,
    input cs_bm_pfc_t [BM_CFG_FORMAL.num_port-1:0] pfc_rx_i,

    output logic       [BM_CFG_FORMAL.num_input-1:0] pfc_tx_valid_o,
    output cs_bm_pfc_t [BM_CFG_FORMAL.num_input-1:0] pfc_tx_o,
    input  logic       [BM_CFG_FORMAL.num_input-1:0] pfc_tx_ready_i,

    output logic          [BM_CFG_FORMAL.num_input-1:0] credit_tx_valid_o,
    output cs_bm_credit_t [BM_CFG_FORMAL.num_input-1:0] credit_tx_o,
    input  logic          [BM_CFG_FORMAL.num_input-1:0] credit_tx_ready_i,

    input logic [T_W-1:0] t_ns_i,

    input  logic        s_axi_awvalid_i,
    output logic        s_axi_awready_o,
    input  logic [12:0] s_axi_awaddr_i,
    input  logic        s_axi_wvalid_i,
    output logic        s_axi_wready_o,
    input  logic [31:0] s_axi_wdata_i,
    input  logic [ 3:0] s_axi_wstrb_i,
    output logic        s_axi_bvalid_o,
    input  logic        s_axi_bready_i,
    output logic [ 1:0] s_axi_bresp_o,
    input  logic        s_axi_arvalid_i,
    output logic        s_axi_arready_o,
    input  logic [12:0] s_axi_araddr_i,
    output logic        s_axi_rvalid_o,
    input  logic        s_axi_rready_i,
    output logic [31:0] s_axi_rdata_o,
    output logic [ 1:0] s_axi_rresp_o,

    output logic irq_o
);

  cs_bm_top #(
      .CFG(BM_CFG_FORMAL)
  ) u_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (init_done_o),
      .cell_valid_i     (cell_valid_i),
      .cell_i           (cell_i),
      .cell_credit_o    (cell_credit_o),
      .enq_rsp_valid_o  (enq_rsp_valid_o),
      .enq_rsp_o        (enq_rsp_o),
      .deq_valid_o      (deq_valid_o),
      .deq_o            (deq_o),
      .port_credit_i    (port_credit_i),
      .pfc_rx_valid_i   (pfc_rx_valid_i),
      .pfc_rx_i         (pfc_rx_i),
      .pfc_tx_valid_o   (pfc_tx_valid_o),
      .pfc_tx_o         (pfc_tx_o),
      .pfc_tx_ready_i   (pfc_tx_ready_i),
      .credit_tx_valid_o(credit_tx_valid_o),
      .credit_tx_o      (credit_tx_o),
      .credit_tx_ready_i(credit_tx_ready_i),
      .t_ns_i           (t_ns_i),
      .s_axi_awvalid_i  (s_axi_awvalid_i),
      .s_axi_awready_o  (s_axi_awready_o),
      .s_axi_awaddr_i   (s_axi_awaddr_i),
      .s_axi_wvalid_i   (s_axi_wvalid_i),
      .s_axi_wready_o   (s_axi_wready_o),
      .s_axi_wdata_i    (s_axi_wdata_i),
      .s_axi_wstrb_i    (s_axi_wstrb_i),
      .s_axi_bvalid_o   (s_axi_bvalid_o),
      .s_axi_bready_i   (s_axi_bready_i),
      .s_axi_bresp_o    (s_axi_bresp_o),
      .s_axi_arvalid_i  (s_axi_arvalid_i),
      .s_axi_arready_o  (s_axi_arready_o),
      .s_axi_araddr_i   (s_axi_araddr_i),
      .s_axi_rvalid_o   (s_axi_rvalid_o),
      .s_axi_rready_i   (s_axi_rready_i),
      .s_axi_rdata_o    (s_axi_rdata_o),
      .s_axi_rresp_o    (s_axi_rresp_o),
      .irq_o            (irq_o)
  );

endmodule
