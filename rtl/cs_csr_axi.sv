// AXI4-Lite slave port of the control registers.
//
// One write and one read are in flight at most. The write address and data
// are taken in either order, the register file sees the write for one cycle
// once both are held, and the B response follows from a register. A read
// address is held for one cycle while the register file forms the data, which
// is returned from a register. No ready is given until the first clock edge
// after reset.
module cs_csr_axi #(
    parameter int unsigned AXI_AW = 12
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
    output logic              write_o,
    output logic [AXI_AW-1:0] write_addr_o,
    output logic [      31:0] write_data_o,
    output logic [       3:0] write_strb_o,
    input  logic              write_error_i,
    output logic [AXI_AW-1:0] read_addr_o,
    input  logic [      31:0] read_data_i,
    input  logic              read_error_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic              active_q;
  logic              aw_held_q;
  logic [AXI_AW-1:0] aw_addr_q;
  logic              w_held_q;
  logic [      31:0] w_data_q;
  logic [       3:0] w_strb_q;
  logic              b_valid_q;
  logic [       1:0] b_resp_q;
  logic              ar_held_q;
  logic [AXI_AW-1:0] ar_addr_q;
  logic              r_valid_q;
  logic [      31:0] r_data_q;
  logic [       1:0] r_resp_q;
  logic              aw_take;
  logic              w_take;
  logic              ar_take;
  logic              read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Write channels
  assign s_axi_awready_o = active_q && !aw_held_q && !b_valid_q;
  assign s_axi_wready_o  = active_q && !w_held_q && !b_valid_q;
  assign aw_take         = s_axi_awvalid_i && s_axi_awready_o;
  assign w_take          = s_axi_wvalid_i && s_axi_wready_o;
  assign write_o         = aw_held_q && w_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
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
      if (write_o) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axi_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign write_addr_o    = aw_addr_q;
  assign write_data_o    = w_data_q;
  assign write_strb_o    = w_strb_q;
  assign s_axi_bvalid_o  = b_valid_q;
  assign s_axi_bresp_o   = b_resp_q;

  // Read channels
  assign s_axi_arready_o = active_q && !ar_held_q && !r_valid_q;
  assign ar_take         = s_axi_arvalid_i && s_axi_arready_o;
  assign read            = ar_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axi_araddr_i;
      end
      if (read) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= read_data_i;
        r_resp_q  <= read_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axi_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign read_addr_o    = ar_addr_q;
  assign s_axi_rvalid_o = r_valid_q;
  assign s_axi_rdata_o  = r_data_q;
  assign s_axi_rresp_o  = r_resp_q;

  // Assertions
`ifndef SYNTHESIS
  // Master side
  aw_held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(
      s_axi_awaddr_i
  ))
  else $error("AW dropped or changed before awready");

  w_held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_wvalid_i && !s_axi_wready_o
      |=> s_axi_wvalid_i && $stable(
      s_axi_wdata_i
  ) && $stable(
      s_axi_wstrb_i
  ))
  else $error("W dropped or changed before wready");

  ar_held_until_ready_a :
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
  b_held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      s_axi_bresp_o
  ))
  else $error("B dropped or changed before bready");

  r_held_until_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !s_axi_rready_i
      |=> s_axi_rvalid_o && $stable(
      s_axi_rdata_o
  ) && $stable(
      s_axi_rresp_o
  ))
  else $error("R dropped or changed before rready");

  one_write_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_o |-> !b_valid_q)
  else $error("second write while a B response is pending");

  one_read_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> !r_valid_q)
  else $error("second read while an R response is pending");
`endif

endmodule
