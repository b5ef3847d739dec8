// Pins of cs_bm_top as the testbench drives and samples them. Arrays have the
// largest sizes, so every size of the block shares one interface type.
interface cs_bm_dut_if
  import cs_bm_pkg::*;
(
    input logic clk
);

  logic                                      rst_n;
  logic                                      init_done;

  logic              [NUM_INPUT_MAX-1:0]     cell_valid;
  cs_bm_cell_t       [NUM_INPUT_MAX-1:0]     cell_in;
  logic              [NUM_INPUT_MAX-1:0]     cell_credit;

  logic                                      enq_rsp_valid;
  cs_bm_enq_rsp_t                            enq_rsp;

  logic                                      deq_valid;
  cs_bm_deq_t                                deq;
  logic              [ NUM_PORT_MAX-1:0]     port_credit;

  logic              [ NUM_PORT_MAX-1:0]     pfc_rx_valid;
  cs_bm_pfc_t        [ NUM_PORT_MAX-1:0]     pfc_rx;

  logic              [NUM_INPUT_MAX-1:0]     pfc_tx_valid;
  cs_bm_pfc_t        [NUM_INPUT_MAX-1:0]     pfc_tx;
  logic              [NUM_INPUT_MAX-1:0]     pfc_tx_ready;

  logic              [NUM_INPUT_MAX-1:0]     credit_tx_valid;
  cs_bm_credit_t     [NUM_INPUT_MAX-1:0]     credit_tx;
  logic              [NUM_INPUT_MAX-1:0]     credit_tx_ready;

  logic              [              63:0]    t_ns;

  logic                                      awvalid;
  logic                                      awready;
  logic              [              12:0]    awaddr;
  logic                                      wvalid;
  logic                                      wready;
  logic              [              31:0]    wdata;
  logic              [               3:0]    wstrb;
  logic                                      bvalid;
  logic                                      bready;
  logic              [               1:0]    bresp;
  logic                                      arvalid;
  logic                                      arready;
  logic              [              12:0]    araddr;
  logic                                      rvalid;
  logic                                      rready;
  logic              [              31:0]    rdata;
  logic              [               1:0]    rresp;

  logic                                      irq;

  // Outputs known once out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        init_done,
        cell_credit,
        enq_rsp_valid,
        deq_valid,
        pfc_tx_valid,
        credit_tx_valid,
        awready,
        wready,
        bvalid,
        arready,
        rvalid,
        irq
      }
  ));

  enq_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) enq_rsp_valid |-> !$isunknown(enq_rsp));

  deq_known :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> !$isunknown(deq));

  // A request stays up until it is taken; its payload may change meanwhile
  for (genvar i = 0; i < NUM_INPUT_MAX; i++) begin : g_channel
    pfc_tx_known :
    assert property (@(posedge clk) disable iff (!rst_n) pfc_tx_valid[i] |-> !$isunknown(pfc_tx[i]));

    pfc_tx_held :
    assert property (@(posedge clk) disable iff (!rst_n || !init_done)
        pfc_tx_valid[i] && !pfc_tx_ready[i] |=> pfc_tx_valid[i]);

    credit_tx_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_tx_valid[i] |-> !$isunknown(credit_tx[i]));

    credit_tx_held :
    assert property (@(posedge clk) disable iff (!rst_n || !init_done)
        credit_tx_valid[i] && !credit_tx_ready[i] |=> credit_tx_valid[i]);
  end

  // AXI4-Lite: a response stays with its data until it is taken
  bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp));

  rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp));

  // No cell leaves while init_done is low
  no_deq_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !deq_valid);

endinterface
