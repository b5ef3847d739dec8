// Order FIFO of stream tags, several pushes and one pop per cycle. While it
// is empty the first tag pushed in a cycle is the head at once, and a pop in
// that cycle takes it.
module cs_evq_order #(
    parameter type T = logic [1:0],
    parameter int unsigned PUSHES = 2,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [ PUSHES-1:0] push_i,
    input  T                   tag_i       [PUSHES],
    input  logic               pop_i,
    output T                   head_o,
    output logic               head_valid_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);

  T                     storage       [ DEPTH];
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [  COUNT_W-1:0] count;
  logic [POINTER_W-1:0] slot          [PUSHES];
  logic [  COUNT_W-1:0] pushed;
  T                     first_tag;

  // Pushes take consecutive slots in port order
  always_comb begin
    pushed = '0;
    first_tag = tag_i[0];
    for (int i = PUSHES - 1; i >= 0; i--) begin
      if (push_i[i]) first_tag = tag_i[i];
    end
    for (int i = 0; i < PUSHES; i++) begin
      slot[i] = write_pointer + POINTER_W'(pushed);
      pushed  = pushed + COUNT_W'(push_i[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PUSHES; i++) begin
      if (push_i[i]) begin
        storage[slot[i]] <= tag_i[i];
      end
    end
  end

  // The depth is a power of two, so the pointers wrap by themselves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      write_pointer <= write_pointer + POINTER_W'(pushed);
      read_pointer  <= read_pointer + POINTER_W'(pop_i);
      count         <= count + pushed - COUNT_W'(pop_i);
    end
  end

  assign head_o       = (count != '0) ? storage[read_pointer] : first_tag;
  assign head_valid_o = (count != '0) || (push_i != '0);
  assign empty_o      = (count == '0);
  assign count_o      = count;

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH != 2 ** POINTER_W || DEPTH < 2) begin : g_depth_check
    $error("cs_evq_order needs a power-of-two DEPTH of at least 2");
  end

  order_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (COUNT_W + 1)'(count) + (COUNT_W + 1)'(pushed) - (COUNT_W + 1)'(pop_i)
      <= (COUNT_W + 1)'(DEPTH))
  else $error("order FIFO overflow");

  order_pop_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("order FIFO popped with no tag");
`endif

endmodule
