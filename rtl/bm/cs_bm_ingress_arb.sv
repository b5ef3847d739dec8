// Cell queues of the inputs, their credits and the round-robin arbiter. A
// cell is taken from the winner's queue in every cycle once every input holds
// its first address.
module cs_bm_ingress_arb
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    parameter type cell_t = cs_bm_cell_t
) (
    input logic clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic soft_reset_i,
    input logic init_done_i,
    input logic loaded_i,
    // A stall operation takes this cycle's slot
    input logic hold_i,

    input  logic  [CFG.num_input-1:0] cell_valid_i,
    input  cell_t [CFG.num_input-1:0] cell_i,
    output logic  [CFG.num_input-1:0] cell_credit_o,

    // Cell taken in this cycle, from the head of the winner's queue
    output logic                take_o,
    output logic  [INPUT_W-1:0] winner_o,
    output cell_t               head_o,

    // Queues that held no cell at the start of this cycle
    output logic [CFG.num_input-1:0] empty_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned DEPTH = CFG.in_depth;
  localparam int unsigned INPUT_IDX_W = (NUM_INPUT > 1) ? $clog2(NUM_INPUT) : 1;
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);

  cell_t [  NUM_INPUT-1:0]               head;
  logic  [  NUM_INPUT-1:0]               empty;
  logic  [  NUM_INPUT-1:0]               full;
  logic  [  NUM_INPUT-1:0][CREDIT_W-1:0] stored;
  logic  [  NUM_INPUT-1:0]               pop;
  logic                                  take;
  logic  [INPUT_IDX_W-1:0]               winner;
  logic  [INPUT_IDX_W-1:0]               round_robin_q;

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_queue
    logic                granted_q;
    logic [CREDIT_W-1:0] owed_q;
    logic                credit_q;
    logic [  CREDIT_W:0] available;
    logic                grant_now;

    cs_credit_fifo #(
        .T    (cell_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (cell_valid_i[i]),
        .data_i (cell_i[i]),
        .full_o (full[i]),
        .pop_i  (pop[i]),
        .data_o (head[i]),
        .empty_o(empty[i]),
        .count_o(stored[i])
    );

    // The first cycle with init_done high grants the whole queue, once after
    // reset. A soft reset keeps the queue and every credit.
    assign grant_now = !granted_q && init_done_i;
    assign available = (CREDIT_W + 1)'(owed_q) + (CREDIT_W + 1)'(pop[i])
        + (grant_now ? (CREDIT_W + 1)'(DEPTH) : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q <= 1'b0;
        owed_q    <= '0;
        credit_q  <= 1'b0;
      end else begin
        granted_q <= granted_q || init_done_i;
        owed_q    <= CREDIT_W'(available - (CREDIT_W + 1)'(available != '0));
        credit_q  <= (available != '0);
      end
    end

    assign cell_credit_o[i] = credit_q;
  end

  // Round robin from the input after the last one taken
  always_comb begin
    winner = round_robin_q;
    for (int offset = NUM_INPUT - 1; offset >= 0; offset--) begin
      logic [INPUT_IDX_W-1:0] candidate;
      candidate = INPUT_IDX_W'((int'(round_robin_q) + offset) % NUM_INPUT);
      if (!empty[candidate]) begin
        winner = candidate;
      end
    end
  end


  assign take = init_done_i && !soft_reset_i && loaded_i && !hold_i && (empty != '1);

  always_comb begin
    pop = '0;
    pop[winner] = take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_robin_q <= '0;
    end else begin
      if (take) begin
        round_robin_q <= (int'(winner) == NUM_INPUT - 1) ? '0 : winner + 1'b1;
      end
    end
  end

  assign take_o   = take;
  assign winner_o = INPUT_W'(winner);
  assign head_o   = head[winner];
  assign empty_o  = empty;

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); one_take_a :
  assert property ($onehot0(pop))
  else $error("more than one cell taken");

  no_take_on_hold_a :
  assert property (hold_i |-> !take)
  else $error("cell taken in a slot held for a stall operation");

  no_take_before_init_a :
  assert property (take |-> init_done_i && loaded_i)
  else $error("cell taken before init_done");

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_credit_check
    // Credits held by the sender: a credit pulsed in cycle k can be spent
    // from cycle k+1 on.
    logic [CREDIT_W:0] outstanding_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + (CREDIT_W + 1)'(cell_credit_o[i])
            - (CREDIT_W + 1)'(cell_valid_i[i]);
      end
    end

    transfer_without_credit_a :
    assert property (cell_valid_i[i] |-> outstanding_q != '0)
    else $error("input %0d sent a cell without a credit", i);

    queue_overflow_a :
    assert property (cell_valid_i[i] && full[i] |-> pop[i])
    else $error("input %0d cell queue overflow", i);

    credits_conserved_a :
    assert property (g_queue[i].granted_q |-> (CREDIT_W + 1)'(g_queue[i].owed_q)
        + (CREDIT_W + 1)'(cell_credit_o[i]) + outstanding_q + (CREDIT_W + 1)'(stored[i])
        == (CREDIT_W + 1)'(DEPTH))
    else $error("input %0d credits not conserved", i);
  end
`endif

endmodule
