// cs_credit_fifo at the formal queue depth, with its read pointer and storage
module fv_credit_fifo_dut
  import cs_pkg::*;
#(
    localparam int unsigned DEPTH   = CS_CFG_FORMAL.queue_depth,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          push_i,
    input  logic [              7:0]      data_i,
    output logic                          full_o,
    input  logic                          pop_i,
    output logic [              7:0]      data_o,
    output logic                          empty_o,
    output logic [      COUNT_W-1:0]      count_o,
    output logic [$clog2(DEPTH)-1:0]      read_pointer_o,
    output logic [$clog2(DEPTH)-1:0]      write_pointer_o,
    output logic [        DEPTH-1:0][7:0] storage_o
);

  cs_credit_fifo #(
      .T    (logic [7:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full_o),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .count_o(count_o)
  );

  assign read_pointer_o  = u_fifo.read_pointer;
  assign write_pointer_o = u_fifo.write_pointer;

  for (genvar i = 0; i < DEPTH; i++) begin : g_storage
    assign storage_o[i] = u_fifo.storage[i];
  end

endmodule
