// Random pushes and pops on one cs_credit_fifo against a queue model.
module tb_cs_credit_fifo_checker #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    parameter string NAME = "fifo"
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   pops_checked_o,
    output int   full_pushes_o,
    output int   drains_o
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 40;

  typedef enum int {
    PHASE_FILL,
    PHASE_DRAIN,
    PHASE_BALANCED,
    PHASE_STREAM
  } phase_e;

  logic                          push;
  T                              push_data;
  logic                          full;
  logic                          pop;
  T                              head;
  logic                          empty;
  logic        [COUNT_WIDTH-1:0] count;

  T                              model      [$];
  phase_e                        phase;
  int unsigned                   phase_left;

  cs_credit_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_data),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(empty),
      .count_o(count)
  );

  function automatic T random_entry();
    logic [$bits(T)-1:0] value;
    for (int i = 0; i < $bits(T); i++) value[i] = 1'($urandom());
    return T'(value);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors_o++;
    $error("%s: %s", NAME, message);
  endtask

  // Outputs against the model, then new stimulus
  task automatic step();
    bit want_push;
    bit want_pop;

    if (count !== COUNT_WIDTH'(model.size())) begin
      fail($sformatf("count %0d, model holds %0d", count, model.size()));
    end
    if (empty !== (model.size() == 0)) fail($sformatf("empty_o %b at %0d", empty, model.size()));
    if (full !== (model.size() == DEPTH)) fail($sformatf("full_o %b at %0d", full, model.size()));

    if (phase_left == 0) begin
      phase = phase_e'($urandom_range(PHASE_STREAM));
      phase_left = PHASE_CYCLES;
    end
    phase_left--;

    case (phase)
      PHASE_FILL: begin
        want_push = chance(90);
        want_pop  = chance(20);
      end
      PHASE_DRAIN: begin
        want_push = chance(20);
        want_pop  = chance(90);
      end
      PHASE_BALANCED: begin
        want_push = chance(60);
        want_pop  = chance(60);
      end
      default: begin
        want_push = 1'b1;
        want_pop  = 1'b1;
      end
    endcase

    // The source keeps the credit rule
    pop = run_i && want_pop && model.size() != 0;
    push = run_i && want_push && (model.size() < DEPTH || pop);
    push_data = random_entry();

    if (push && model.size() == DEPTH) full_pushes_o++;

    if (pop) begin
      pops_checked_o++;
      if (head !== model[0]) fail($sformatf("head %h, expected %h", head, model[0]));
      void'(model.pop_front());
      if (model.size() == 0 && !push) drains_o++;
    end
    if (push) model.push_back(push_data);
  endtask

  initial begin
    errors_o = 0;
    pops_checked_o = 0;
    full_pushes_o = 0;
    drains_o = 0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    phase = PHASE_FILL;
    phase_left = 0;

    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        model.delete();
        push = 1'b0;
        pop  = 1'b0;
      end else begin
        step();
      end
    end
  end

endmodule
