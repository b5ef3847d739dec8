// Credit protocol of one input channel, seen from the source
interface cs_tb_credit_check #(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic valid,
    input logic credit
);

  int unsigned held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 0;
    else held <= held + 32'(credit) - 32'(valid);
  end

  no_credit_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !credit);

  no_transfer_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !valid);

  transfer_holds_credit :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> held > 0);

  credits_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held + 32'(credit) <= DEPTH);

endinterface
