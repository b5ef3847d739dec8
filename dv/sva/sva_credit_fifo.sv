// queues proof on cs_credit_fifo, simulation form: pops return the pushes in order
module sva_credit_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic [  WIDTH-1:0] data_i,
    input logic               pop_i,
    input logic [  WIDTH-1:0] data_o,
    input logic [COUNT_W-1:0] count_o
);

  logic        [WIDTH-1:0] model      [$];
  logic        [WIDTH-1:0] head;
  logic                    head_valid;
  int unsigned             stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (pop_i && model.size() != 0) void'(model.pop_front());
      if (push_i) model.push_back(data_i);
    end
  end

  always_comb begin
    head_valid = model.size() != 0;
    head = head_valid ? model[0] : '0;
    stored = model.size();
  end

  fifo_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) == stored)
  else $error("credit FIFO holds %0d entries, %0d were pushed and not popped", count_o, stored);

  fifo_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid && data_o == head)
  else $error("credit FIFO popped an entry out of order");

endmodule

bind cs_credit_fifo sva_credit_fifo #(
    .WIDTH($bits(data_i)),
    .DEPTH(DEPTH)
) u_sva_credit_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .pop_i  (pop_i),
    .data_o (data_o),
    .count_o(count_o)
);
