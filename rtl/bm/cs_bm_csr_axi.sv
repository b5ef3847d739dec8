// AXI4-Lite slave of the buffer manager's registers.
//
// One write and one read are in flight at most. The write address and data
// are taken in either order and held, and the write is offered to the register
// file until it is accepted, which lets the register file hold back a write
// that must wait. A read address is offered for one cycle and the data comes
// back some cycles later on read_done_i. Every response is OKAY.
module cs_bm_csr_axi #(
    parameter int unsigned AXI_AW = 13
) (
    input  logic              clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4-Lite slave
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
    // Register file
    output logic              write_valid_o,
    input  logic              write_ready_i,
    output logic [AXI_AW-1:0] write_addr_o,
    output logic [      31:0] write_data_o,
    output logic [       3:0] write_strb_o,
    output logic              read_valid_o,
    output logic [AXI_AW-1:0] read_addr_o,
    input  logic              read_done_i,
    input  logic [      31:0] read_data_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic              aw_held_q;
  logic [AXI_AW-1:0] aw_addr_q;
  logic              w_held_q;
  logic [      31:0] w_data_q;
  logic [       3:0] w_strb_q;
  logic              b_valid_q;
  logic              ar_issue_q;
  logic              r_wait_q;
  logic [AXI_AW-1:0] ar_addr_q;
  logic              r_valid_q;
  logic [      31:0] r_data_q;
  logic              aw_take;
  logic              w_take;
  logic              ar_take;
  logic              write_take;

  // The readies follow the reset pin, so nothing is taken in reset and an
  // access is taken in the first cycle after it.
  assign s_axi_awready_o = rst_ni && !aw_held_q && !b_valid_q;
  assign s_axi_wready_o  = rst_ni && !w_held_q && !b_valid_q;
  assign aw_take         = s_axi_awvalid_i && s_axi_awready_o;
  assign w_take          = s_axi_wvalid_i && s_axi_wready_o;
  assign write_valid_o   = aw_held_q && w_held_q;
  assign write_take      = write_valid_o && write_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axi_awaddr_i;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axi_wdata_i;
        w_strb_q <= s_axi_wstrb_i;
      end
      if (write_take) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
      end else if (s_axi_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign write_addr_o    = aw_addr_q;
  assign write_data_o    = w_data_q;
  assign write_strb_o    = w_strb_q;
  assign s_axi_bvalid_o  = b_valid_q;
  assign s_axi_bresp_o   = RESP_OKAY;

  // Read address and data
  assign s_axi_arready_o = rst_ni && !ar_issue_q && !r_wait_q && !r_valid_q;
  assign ar_take         = s_axi_arvalid_i && s_axi_arready_o;
  assign read_valid_o    = ar_issue_q;
  assign read_addr_o     = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_issue_q <= 1'b0;
      r_wait_q   <= 1'b0;
      ar_addr_q  <= '0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
    end else begin
      ar_issue_q <= ar_take;
      if (ar_take) begin
        ar_addr_q <= s_axi_araddr_i;
      end
      if (ar_issue_q) begin
        r_wait_q <= 1'b1;
      end
      if (read_done_i) begin
        r_wait_q  <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= read_data_i;
      end else if (s_axi_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axi_rvalid_o = r_valid_q;
  assign s_axi_rdata_o  = r_data_q;
  assign s_axi_rresp_o  = RESP_OKAY;

  // Assertions
`ifndef SYNTHESIS
  // Master side
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(
      s_axi_awaddr_i
  ))
  else $error("AW dropped or changed before awready");

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_wvalid_i && !s_axi_wready_o
      |=> s_axi_wvalid_i && $stable(
      s_axi_wdata_i
  ) && $stable(
      s_axi_wstrb_i
  ))
  else $error("W dropped or changed before wready");

  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable(
      s_axi_araddr_i
  ))
  else $error("AR dropped or changed before arready");

  master_controls_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_axi_awvalid_i, s_axi_wvalid_i, s_axi_bready_i, s_axi_arvalid_i, s_axi_rready_i}
  ))
  else $error("AXI master control unknown");

  // Slave side
  b_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o)
  else $error("B dropped before bready");

  r_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable(
      s_axi_rdata_o
  ))
  else $error("R dropped or changed before rready");

  // Register file side
  write_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_o && !write_ready_i |=> write_valid_o && $stable(
      {write_addr_o, write_data_o, write_strb_o}
  ))
  else $error("write withdrawn before the register file took it");

  read_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_done_i |-> r_wait_q)
  else $error("read data without a read in flight");

  one_read_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_o |-> !r_wait_q && !r_valid_q)
  else $error("second read issued while one is in flight");
`endif

endmodule
