// Pins of cs_top as the testbench drives and samples them, with the checks
// that hold at the pins of the RTL and of the netlist alike
interface cs_dut_if
  import cs_pkg::*;
(
    input logic clk
);

  logic                  rst_n;
  logic                  init_done;

  logic                  send_valid;
  cs_send_req_t          send_req;
  logic                  send_credit;
  logic                  fb_valid;
  cs_fb_in_t             fb_in;
  logic                  fb_credit;
  logic                  rx_valid;
  cs_rx_pkt_t            rx_pkt;
  logic                  rx_credit;
  logic                  egr_valid;
  cs_egress_obs_t        egr_obs;
  logic                  egr_credit;

  logic                  send_rsp_valid;
  cs_send_rsp_t          send_rsp;
  logic                  fb_out_valid;
  cs_fb_out_t            fb_out;
  logic                  egr_rsp_valid;
  cs_egress_rsp_t        egr_rsp;

  logic                  awvalid;
  logic                  awready;
  logic           [11:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic           [31:0] wdata;
  logic           [ 3:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic           [ 1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic           [11:0] araddr;
  logic                  rvalid;
  logic                  rready;
  logic           [31:0] rdata;
  logic           [ 1:0] rresp;

  logic                  irq;

  // Every configuration has the default queue depth. A parameter here would
  // make each size a virtual interface type of its own.
  localparam int unsigned QUEUE_DEPTH = CS_CFG_DEFAULT.queue_depth;

  // Credit protocol on every channel
  cs_tb_credit_check #(
      .DEPTH(QUEUE_DEPTH)
  ) u_send_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .valid    (send_valid),
      .credit   (send_credit)
  );

  cs_tb_credit_check #(
      .DEPTH(QUEUE_DEPTH)
  ) u_fb_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .valid    (fb_valid),
      .credit   (fb_credit)
  );

  cs_tb_credit_check #(
      .DEPTH(QUEUE_DEPTH)
  ) u_rx_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .valid    (rx_valid),
      .credit   (rx_credit)
  );

  cs_tb_credit_check #(
      .DEPTH(QUEUE_DEPTH)
  ) u_egr_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .valid    (egr_valid),
      .credit   (egr_credit)
  );

  cs_tb_axi_check u_axi_check (
      .clk   (clk),
      .rst_n (rst_n),
      .bvalid(bvalid),
      .bready(bready),
      .bresp (bresp),
      .rvalid(rvalid),
      .rready(rready),
      .rdata (rdata),
      .rresp (rresp)
  );

  // Outputs are known once out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        init_done,
        send_credit,
        fb_credit,
        rx_credit,
        egr_credit,
        send_rsp_valid,
        fb_out_valid,
        egr_rsp_valid,
        irq
      }
  ));

  send_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) send_rsp_valid |-> !$isunknown(send_rsp));

  fb_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) fb_out_valid |-> !$isunknown(fb_out));

  egr_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) egr_rsp_valid |-> !$isunknown(egr_rsp));

endinterface
