// Flop FIFO for the credit-based input queues.
//
// The sender holds a credit for every free entry, so the FIFO never refuses
// a push. A push into a full FIFO is legal only together with a pop, and
// then takes the entry the pop frees. A pop needs an entry already stored,
// because nothing falls through an empty FIFO.
module cs_credit_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   push_i,
    input  T                       data_i,
    output logic                   full_o,
    input  logic                   pop_i,
    output T                       data_o,
    output logic                   empty_o,
    output logic [COUNT_WIDTH-1:0] count_o
);

  localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);

  T                         storage       [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [  COUNT_WIDTH-1:0] count;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage[write_pointer] <= data_i;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push_i) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + 1'b1;
      end
      if (pop_i) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + 1'b1;
      end
      if (push_i && !pop_i) begin
        count <= count + 1'b1;
      end else if (pop_i && !push_i) begin
        count <= count - 1'b1;
      end
    end
  end

  assign data_o  = storage[read_pointer];
  assign count_o = count;
  assign full_o  = (count == COUNT_WIDTH'(DEPTH));
  assign empty_o = (count == '0);

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < 1) begin : g_size_check
    $error("cs_credit_fifo needs DEPTH >= 1");
  end

  controls_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("push or pop unknown");

  push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_o |-> pop_i)
  else $error("push into a full FIFO without a pop");

  pop_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("pop from an empty FIFO");

  if (2 ** COUNT_WIDTH - 1 > DEPTH) begin : g_count_check
    count_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count <= COUNT_WIDTH'(DEPTH))
    else $error("count %0d above depth", $sampled(count));
  end

  pointers_match_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int'(write_pointer) - int'(read_pointer) + int'(DEPTH)) % int'(DEPTH)
      == int'(count) % int'(DEPTH))
  else $error("pointers disagree with count %0d", $sampled(count));
`endif

endmodule
