// Lossless egress buffer manager: inputs, accounting, free list, queues, egress, link flow control and control
module cs_bm_top
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    parameter type cell_t = cs_bm_cell_t,
    parameter type enq_rsp_t = cs_bm_enq_rsp_t,
    parameter type deq_t = cs_bm_deq_t,
    parameter type pfc_t = cs_bm_pfc_t,
    parameter type credit_t = cs_bm_credit_t,
    parameter int unsigned AXI_AW = 13
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic  [CFG.num_input-1:0] cell_valid_i,
    input  cell_t [CFG.num_input-1:0] cell_i,
    output logic  [CFG.num_input-1:0] cell_credit_o,

    output logic     enq_rsp_valid_o,
    output enq_rsp_t enq_rsp_o,

    output logic deq_valid_o,
    output deq_t deq_o,
    input  logic [CFG.num_port-1:0] port_credit_i,

    input logic [CFG.num_port-1:0] pfc_rx_valid_i,
    input pfc_t [CFG.num_port-1:0] pfc_rx_i,

    output logic [CFG.num_input-1:0] pfc_tx_valid_o,
    output pfc_t [CFG.num_input-1:0] pfc_tx_o,
    input  logic [CFG.num_input-1:0] pfc_tx_ready_i,

    output logic    [CFG.num_input-1:0] credit_tx_valid_o,
    output credit_t [CFG.num_input-1:0] credit_tx_o,
    input  logic    [CFG.num_input-1:0] credit_tx_ready_i,

    input logic [T_W-1:0] t_ns_i,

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

  // Control
  logic                                       init_done;
  logic                                       soft_reset;
  cs_bm_conf_t                                conf;
  logic                [NUM_INPUT_MAX-1:0]    input_enable;

  // Inputs to the queues
  logic                                       link_wr_valid;
  cs_bm_link_wr_t                             link_wr;
  logic                                       append_valid;
  cs_bm_pkt_t                                 append;

  // Cells leaving on deq
  logic                                       free_valid;
  cs_bm_free_t                                free;

  // Status and events for the control unit and the link flow control
  logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff;
  cs_bm_occ_t                                 occ;
  cs_bm_queue_status_t                        queue_status;
  logic                                       in_event_valid;
  cs_bm_in_event_t                            in_event;
  logic                                       credit_ret_valid;
  cs_bm_credit_ret_t                          credit_ret;
  logic                                       ingress_err_valid;
  cs_bm_err_t                                 ingress_err;
  logic                                       free_err_valid;
  cs_bm_err_t                                 free_err;
  logic                                       free_sbe;
  logic                                       queue_err_valid;
  cs_bm_err_t                                 queue_err;
  logic                [1:0]                  queue_sbe;

  assign init_done_o = init_done;

  // Ingress, accounting and free list

  // Queues and egress

  // Link flow control
  cs_bm_linkfc #(
      .CFG(CFG)
  ) u_linkfc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset),
      .conf_i            (conf),
      .input_enable_i    (input_enable),
      .t_ns_i            (t_ns_i),
      .xoff_i            (xoff),
      .free_valid_i      (free_valid),
      .free_i            (free),
      .credit_ret_valid_i(credit_ret_valid),
      .credit_ret_i      (credit_ret),
      .pfc_tx_valid_o    (pfc_tx_valid_o),
      .pfc_tx_o          (pfc_tx_o),
      .pfc_tx_ready_i    (pfc_tx_ready_i),
      .credit_tx_valid_o (credit_tx_valid_o),
      .credit_tx_o       (credit_tx_o),
      .credit_tx_ready_i (credit_tx_ready_i)
  );

  // Control and status
  cs_bm_csr #(
      .CFG   (CFG),
      .AXI_AW(AXI_AW)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .irq_o              (irq_o),
      .soft_reset_o       (soft_reset),
      .init_done_o        (init_done),
      .conf_o             (conf),
      .input_enable_o     (input_enable),
      .xoff_i             (xoff),
      .occ_i              (occ),
      .queue_status_i     (queue_status),
      .in_event_valid_i   (in_event_valid),
      .in_event_i         (in_event),
      .ingress_err_valid_i(ingress_err_valid),
      .ingress_err_i      (ingress_err),
      .free_err_valid_i   (free_err_valid),
      .free_err_i         (free_err),
      .free_sbe_i         (free_sbe),
      .queue_err_valid_i  (queue_err_valid),
      .queue_err_i        (queue_err),
      .queue_sbe_i        (queue_sbe)
  );

endmodule
