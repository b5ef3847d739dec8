// Pins of cs_top as the testbench drives and samples them
interface cs_dut_if
  import cs_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic init_done;

  logic           send_valid;
  cs_send_req_t   send_req;
  logic           send_credit;
  logic           fb_valid;
  cs_fb_in_t      fb_in;
  logic           fb_credit;
  logic           rx_valid;
  cs_rx_pkt_t     rx_pkt;
  logic           rx_credit;
  logic           egr_valid;
  cs_egress_obs_t egr_obs;
  logic           egr_credit;

  logic           send_rsp_valid;
  cs_send_rsp_t   send_rsp;
  logic           fb_out_valid;
  cs_fb_out_t     fb_out;
  logic           egr_rsp_valid;
  cs_egress_rsp_t egr_rsp;

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  logic irq;

endinterface
