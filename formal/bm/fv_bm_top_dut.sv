// cs_bm_top_formal with the nets between its units and the free list state
// brought out. The control unit's nets (conf, input_enable, soft_reset,
// init_done) and the pause state are cut in the .sby files, and the register
// port is held idle.
module fv_bm_top_dut
  import cs_bm_pkg::*;
#(
    localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL,
    localparam int unsigned NI = CFG.num_input,
    localparam int unsigned NP = CFG.num_port,
    localparam int unsigned SLOT_W = $clog2(CFG.num_cell),
    localparam int unsigned FRESH_W = $clog2(CFG.num_cell + 1),
    localparam int unsigned DELAY_STAGES = (CFG.free_delay > 4) ? CFG.free_delay - 4 : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic           [ NI-1:0] cell_valid_i,
    input  cs_bm_cell_t    [ NI-1:0] cell_i,
    output logic           [ NI-1:0] cell_credit_o,
    output logic                     enq_rsp_valid_o,
    output cs_bm_enq_rsp_t           enq_rsp_o,
    output logic                     deq_valid_o,
    output cs_bm_deq_t               deq_o,
    input  logic           [ NP-1:0] port_credit_i,
    input  logic           [ NP-1:0] pfc_rx_valid_i,
    input  cs_bm_pfc_t     [ NP-1:0] pfc_rx_i,
    input  logic           [T_W-1:0] t_ns_i,

    // Control unit nets
    output logic                            soft_reset_o,
    output logic                            init_done_o,
    output cs_bm_conf_t                     conf_o,
    output logic        [NUM_INPUT_MAX-1:0] input_enable_o,

    // Between the units
    output logic                             free_ready_o,
    output logic                [ADDR_W-1:0] free_addr_o,
    output logic                             free_take_o,
    output logic                             link_wr_valid_o,
    output cs_bm_link_wr_t                   link_wr_o,
    output logic                             append_valid_o,
    output cs_bm_pkt_t                       append_o,
    output logic                             free_valid_o,
    output cs_bm_free_t                      free_o,
    output cs_bm_occ_t                       occ_o,
    output cs_bm_queue_status_t              queue_status_o,

    // Free list: never-used counter, delay line, FIFO fill, reads in flight
    // and the prefetch buffer
    output logic [     FRESH_W-1:0] fresh_o,
    output logic [DELAY_STAGES-1:0] delay_valid_o,
    output logic [     FRESH_W-1:0] fill_o,
    output logic [             1:0] pending_o,
    output logic [             3:0] prefetch_count_o
);

  /* verilator lint_off PINCONNECTEMPTY */
  cs_bm_top_formal u_bm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (),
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
      .pfc_tx_valid_o   (),
      .pfc_tx_o         (),
      .pfc_tx_ready_i   ('1),
      .credit_tx_valid_o(),
      .credit_tx_o      (),
      .credit_tx_ready_i('1),
      .t_ns_i           (t_ns_i),
      .s_axi_awvalid_i  (1'b0),
      .s_axi_awready_o  (),
      .s_axi_awaddr_i   ('0),
      .s_axi_wvalid_i   (1'b0),
      .s_axi_wready_o   (),
      .s_axi_wdata_i    ('0),
      .s_axi_wstrb_i    ('0),
      .s_axi_bvalid_o   (),
      .s_axi_bready_i   (1'b1),
      .s_axi_bresp_o    (),
      .s_axi_arvalid_i  (1'b0),
      .s_axi_arready_o  (),
      .s_axi_araddr_i   ('0),
      .s_axi_rvalid_o   (),
      .s_axi_rready_i   (1'b1),
      .s_axi_rdata_o    (),
      .s_axi_rresp_o    (),
      .irq_o            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign soft_reset_o    = u_bm.u_top.soft_reset;
  assign init_done_o     = u_bm.u_top.init_done;
  assign conf_o          = u_bm.u_top.conf;
  assign input_enable_o  = u_bm.u_top.input_enable;

  assign free_ready_o    = u_bm.u_top.free_ready;
  assign free_addr_o     = u_bm.u_top.free_addr;
  assign free_take_o     = u_bm.u_top.free_take;
  assign link_wr_valid_o = u_bm.u_top.link_wr_valid;
  assign link_wr_o       = u_bm.u_top.link_wr;
  assign append_valid_o  = u_bm.u_top.append_valid;
  assign append_o        = u_bm.u_top.append;
  assign free_valid_o    = u_bm.u_top.free_valid;
  assign free_o          = u_bm.u_top.free;
  assign occ_o           = u_bm.u_top.occ;
  assign queue_status_o  = u_bm.u_top.queue_status;

  assign fresh_o         = u_bm.u_top.u_freelist.fresh;
  // The FIFO's own four cycles count towards free_delay, so the formal
  // size has no delay stage.
  if (CFG.free_delay > 4) begin : g_delay
    assign delay_valid_o = u_bm.u_top.u_freelist.g_delay.stage_valid_q;
  end else begin : g_no_delay
    assign delay_valid_o = '0;
  end
  assign fill_o           = u_bm.u_top.u_freelist.fill_q;
  assign pending_o        = u_bm.u_top.u_freelist.pending_q;
  assign prefetch_count_o = u_bm.u_top.u_freelist.prefetch_count;

endmodule
