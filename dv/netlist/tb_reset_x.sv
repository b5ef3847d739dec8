// The layout netlist from X: every control output known from reset on
module tb_reset_x;

  import cs_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned INIT_LIMIT = 20_000;
  localparam int unsigned AFTER_INIT = 200;

  logic clk;
  logic rst_n;

  logic init_done;
  logic send_credit;
  logic fb_credit;
  logic rx_credit;
  logic egr_credit;
  logic send_rsp_valid;
  cs_send_rsp_t send_rsp;
  logic fb_out_valid;
  cs_fb_out_t fb_out;
  logic egr_rsp_valid;
  cs_egress_rsp_t egr_rsp;
  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // Every input but the reset is idle and known
  cs_top_layout u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_o     (init_done),
      .send_valid_i    (1'b0),
      .send_req_i      ('0),
      .send_credit_o   (send_credit),
      .fb_valid_i      (1'b0),
      .fb_in_i         ('0),
      .fb_credit_o     (fb_credit),
      .rx_valid_i      (1'b0),
      .rx_pkt_i        ('0),
      .rx_credit_o     (rx_credit),
      .egr_valid_i     (1'b0),
      .egr_obs_i       ('0),
      .egr_credit_o    (egr_credit),
      .send_rsp_valid_o(send_rsp_valid),
      .send_rsp_o      (send_rsp),
      .fb_out_valid_o  (fb_out_valid),
      .fb_out_o        (fb_out),
      .egr_rsp_valid_o (egr_rsp_valid),
      .egr_rsp_o       (egr_rsp),
      .s_axi_awvalid_i (1'b0),
      .s_axi_awready_o (awready),
      .s_axi_awaddr_i  ('0),
      .s_axi_wvalid_i  (1'b0),
      .s_axi_wready_o  (wready),
      .s_axi_wdata_i   ('0),
      .s_axi_wstrb_i   ('0),
      .s_axi_bvalid_o  (bvalid),
      .s_axi_bready_i  (1'b0),
      .s_axi_bresp_o   (bresp),
      .s_axi_arvalid_i (1'b0),
      .s_axi_arready_o (arready),
      .s_axi_araddr_i  ('0),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (1'b0),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .irq_o           (irq)
  );

  initial begin
    clk = 0;
    forever #1.25 clk = ~clk;
  end

  int unsigned errors;
  int unsigned checked;

  task automatic known(string name, logic value, int unsigned cycle);
    checked++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s is %b in cycle %0d after reset", name, value, cycle);
    end
  endtask

  // Control outputs by name, sampled just before each rising edge
  task automatic check_outputs(int unsigned cycle);
    known("init_done_o", init_done, cycle);
    known("send_credit_o", send_credit, cycle);
    known("fb_credit_o", fb_credit, cycle);
    known("rx_credit_o", rx_credit, cycle);
    known("egr_credit_o", egr_credit, cycle);
    known("send_rsp_valid_o", send_rsp_valid, cycle);
    known("fb_out_valid_o", fb_out_valid, cycle);
    known("egr_rsp_valid_o", egr_rsp_valid, cycle);
    known("s_axi_awready_o", awready, cycle);
    known("s_axi_wready_o", wready, cycle);
    known("s_axi_bvalid_o", bvalid, cycle);
    known("s_axi_arready_o", arready, cycle);
    known("s_axi_rvalid_o", rvalid, cycle);
    known("irq_o", irq, cycle);
  endtask

  initial begin
    int unsigned cycle;
    int unsigned init_cycle;
    errors = 0;
    checked = 0;

    // Reset from the first edge; the flops start at X
    rst_n = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check_outputs(0);
    rst_n = 1;

    // Through the init sweep and some cycles after it
    cycle = 0;
    init_cycle = 0;
    while (cycle < INIT_LIMIT && (init_cycle == 0 || cycle < init_cycle + AFTER_INIT)) begin
      @(negedge clk);
      cycle++;
      check_outputs(cycle);
      if (init_cycle == 0 && init_done === 1'b1) init_cycle = cycle;
    end

    if (init_cycle == 0) begin
      errors++;
      $display("ERROR: init_done_o still low %0d cycles after reset", INIT_LIMIT);
    end
    $display("%0d output samples over %0d cycles, init_done_o in cycle %0d, %0d unknown", checked,
             cycle, init_cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("control outputs unknown after reset");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
