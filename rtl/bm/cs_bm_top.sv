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
  logic                                       free_ready;
  logic                [ADDR_W-1:0]           free_addr;
  logic                                       free_take;
  logic                [INPUT_W-1:0]          account_target_input;
  logic                [PRIO_W-1:0]           account_target_prio;
  cs_bm_admit_t                               account_take;
  logic                                       account_admit;
  logic                                       account_release;
  logic                [CELLS_W-1:0]          account_release_cells;
  cs_bm_decision_t                            account_decision;

  cs_bm_ingress #(
      .CFG      (CFG),
      .cell_t   (cell_t),
      .enq_rsp_t(enq_rsp_t)
  ) u_ingress (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset),
      .init_done_i       (init_done),
      .input_enable_i    (input_enable),
      .credit_mode_i     (conf.credit_mode),
      .cell_valid_i      (cell_valid_i),
      .cell_i            (cell_i),
      .cell_credit_o     (cell_credit_o),
      .enq_rsp_valid_o   (enq_rsp_valid_o),
      .enq_rsp_o         (enq_rsp_o),
      .free_ready_i      (free_ready),
      .free_addr_i       (free_addr),
      .free_take_o       (free_take),
      .target_input_o    (account_target_input),
      .target_prio_o     (account_target_prio),
      .take_o            (account_take),
      .op_admit_o        (account_admit),
      .op_release_o      (account_release),
      .release_cells_o   (account_release_cells),
      .decision_i        (account_decision),
      .link_wr_valid_o   (link_wr_valid),
      .link_wr_o         (link_wr),
      .append_valid_o    (append_valid),
      .append_o          (append),
      .in_event_valid_o  (in_event_valid),
      .in_event_o        (in_event),
      .credit_ret_valid_o(credit_ret_valid),
      .credit_ret_o      (credit_ret),
      .err_valid_o       (ingress_err_valid),
      .err_o             (ingress_err)
  );

  cs_bm_account #(
      .CFG(CFG)
  ) u_account (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_reset_i   (soft_reset),
      .conf_i         (conf),
      .target_input_i (account_target_input),
      .target_prio_i  (account_target_prio),
      .take_i         (account_take),
      .op_admit_i     (account_admit),
      .op_release_i   (account_release),
      .release_cells_i(account_release_cells),
      .decision_o     (account_decision),
      .free_valid_i   (free_valid),
      .free_input_i   (free.input_idx),
      .free_prio_i    (free.prio),
      .occ_o          (occ),
      .xoff_o         (xoff)
  );

  cs_bm_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_reset_i(soft_reset),
      .ready_o     (free_ready),
      .addr_o      (free_addr),
      .take_i      (free_take),
      .free_valid_i(free_valid),
      .free_addr_i (free.addr),
      .err_valid_o (free_err_valid),
      .err_o       (free_err),
      .sbe_o       (free_sbe)
  );


  // Queues and egress
  logic        [ NUM_PORT_MAX-1:0] walk_step;
  cs_bm_pick_t [ NUM_PORT_MAX-1:0] walk_pick;
  cs_bm_walk_t [ NUM_PORT_MAX-1:0] walk;
  logic        [NUM_QUEUE_MAX-1:0] queue_ready;
  cs_bm_deq_t                      step_cell;
  logic        [      INPUT_W-1:0] step_cell_input;
  cs_bm_deq_t                      deq;

  cs_bm_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_reset_i     (soft_reset),
      .link_wr_valid_i  (link_wr_valid),
      .link_wr_i        (link_wr),
      .append_valid_i   (append_valid),
      .append_i         (append),
      .step_i           (walk_step),
      .pick_i           (walk_pick),
      .walk_o           (walk),
      .queue_ready_o    (queue_ready),
      .cell_o           (step_cell),
      .cell_input_o     (step_cell_input),
      .queue_status_o   (queue_status),
      .queue_err_valid_o(queue_err_valid),
      .queue_err_o      (queue_err),
      .queue_sbe_o      (queue_sbe)
  );

  cs_bm_egress #(
      .CFG(CFG)
  ) u_egress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_reset_i  (soft_reset),
      .init_done_i   (init_done),
      .quantum_i     (conf.port_quantum_ns),
      .port_credit_i (port_credit_i),
      .pfc_rx_valid_i(pfc_rx_valid_i),
      .pfc_rx_i      (pfc_rx_i),
      .t_ns_i        (t_ns_i),
      .queue_ready_i (queue_ready),
      .walk_i        (walk),
      .step_o        (walk_step),
      .pick_o        (walk_pick),
      .cell_i        (step_cell),
      .cell_input_i  (step_cell_input),
      .deq_valid_o   (deq_valid_o),
      .deq_o         (deq),
      .free_valid_o  (free_valid),
      .free_o        (free)
  );

  assign deq_o = deq_t'(deq);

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
