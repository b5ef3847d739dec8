// AXI4-Lite slave-side rules of the block
interface cs_tb_axi_check (
    input logic        clk,
    input logic        rst_n,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp
);

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  b_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bvalid) && !$isunknown(rvalid));

endinterface
