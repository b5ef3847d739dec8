// Formal harness: one cs_credit_fifo loses, duplicates and reorders nothing
module fv_credit_fifo
  import cs_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [7:0] data_i,
    input logic       pop_i,
    input logic       pick_i
);

  localparam int unsigned DEPTH = CS_CFG_FORMAL.queue_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               full;
  logic               empty;
  logic [        7:0] head;
  logic [COUNT_W-1:0] count;

  localparam int unsigned POINTER_W = $clog2(DEPTH);

  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] write_pointer;
  logic [DEPTH-1:0][7:0] storage;

  fv_credit_fifo_dut u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(push_i),
      .data_i(data_i),
      .full_o(full),
      .pop_i(pop_i),
      .data_o(head),
      .empty_o(empty),
      .count_o(count),
      .read_pointer_o(read_pointer),
      .write_pointer_o(write_pointer),
      .storage_o(storage)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Legal use, as the credit loop guarantees
  always_comb begin
    if (rst_ni) begin
      assume (!pop_i || !empty);
      assume (!push_i || !full || pop_i);
    end
  end

  // Entries stored, counted independently
  logic [COUNT_W-1:0] stored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stored_q <= '0;
    else stored_q <= stored_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
  end

  // One tracked entry, picked at any push
  logic               tracking_q;
  logic               done_q;
  logic [        7:0] tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               take;

  assign take = push_i && pick_i && !tracking_q && !done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q     <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (take) begin
      tracking_q <= 1'b1;
      tracked_q  <= data_i;
      ahead_q    <= stored_q - COUNT_W'(pop_i);
    end else if (tracking_q && pop_i) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
        done_q     <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Slot of the tracked entry and of the next push
  function automatic logic [POINTER_W-1:0] slot(logic [POINTER_W-1:0] base,
                                                logic [COUNT_W-1:0] offset);
    int unsigned sum;
    sum = int'(base) + int'(offset);
    return POINTER_W'((sum >= DEPTH) ? sum - DEPTH : sum);
  endfunction

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (count == stored_q);
      assert (empty == (stored_q == '0));
      assert (full == (stored_q == COUNT_W'(DEPTH)));
      assert (stored_q <= COUNT_W'(DEPTH));
      assert (write_pointer == slot(read_pointer, stored_q));
      if (tracking_q) begin
        assert (ahead_q < stored_q);
        assert (storage[slot(read_pointer, ahead_q)] == tracked_q);
        if (ahead_q == '0) assert (head == tracked_q);
      end
    end
  end

endmodule
