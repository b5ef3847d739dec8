// Stall counters of the inputs. Each counter restarts at a take of its input
// and counts the cycles in which the input's cell queue is empty. An input
// inside a stored packet whose counter reaches stall_cycles asks for a stall
// operation, which ends the packet, and the arbiter takes nothing while any
// input asks. One input is served per cycle, the lowest first.
module cs_bm_ingress_stall
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic soft_reset_i,

    input logic                     take_i,
    input logic [      INPUT_W-1:0] winner_i,
    input logic [CFG.num_input-1:0] empty_i,
    input logic [CFG.num_input-1:0] open_i,

    output logic               hold_o,
    output logic               fire_o,
    output logic [INPUT_W-1:0] fire_input_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned INPUT_IDX_W = (NUM_INPUT > 1) ? $clog2(NUM_INPUT) : 1;
  localparam int unsigned LIMIT = CFG.stall_cycles;
  localparam int unsigned STALL_W = $clog2(LIMIT + 1);

  logic [NUM_INPUT-1:0]              taken;
  logic [NUM_INPUT-1:0]              ask_q;
  logic [NUM_INPUT-1:0][STALL_W-1:0] count_q;
  logic [NUM_INPUT-1:0]              served;
  logic                              fire;
  logic [  INPUT_W-1:0]              fire_input;

  // The counter saturates outside a stored packet. Only a take enters a
  // packet, and the take restarts the counter, so the count of an input that
  // asks covers only cycles inside its packet.
  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_count
    assign taken[i] = take_i && (winner_i == INPUT_W'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
        ask_q[i]   <= 1'b0;
      end else if (soft_reset_i || served[i] || taken[i]) begin
        count_q[i] <= '0;
        ask_q[i]   <= 1'b0;
      end else if (!ask_q[i] && empty_i[i] && (count_q[i] != STALL_W'(LIMIT))) begin
        count_q[i] <= count_q[i] + 1'b1;
        ask_q[i]   <= (count_q[i] == STALL_W'(LIMIT - 1)) && open_i[i];
      end
    end
  end

  // Lowest asking input first
  always_comb begin
    fire_input = '0;
    for (int i = NUM_INPUT - 1; i >= 0; i--) begin
      if (ask_q[i]) begin
        fire_input = INPUT_W'(i);
      end
    end
  end

  assign fire = (ask_q != '0) && !soft_reset_i;

  always_comb begin
    served = '0;
    served[INPUT_IDX_W'(fire_input)] = fire;
  end

  assign hold_o       = (ask_q != '0);
  assign fire_o       = fire;
  assign fire_input_o = fire_input;

  // Assertions
`ifndef SYNTHESIS
  // A cell of the input can sit in stages 1 and 2 for three cycles after its
  // take, and the ask must come after it has settled the packet state.
  if (LIMIT < 4) begin : g_limit_check
    $error("cs_bm_ingress_stall: stall_cycles below 4");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); one_served_a :
  assert property ($onehot0(served))
  else $error("more than one stall operation in a cycle");

  fire_asked_a :
  assert property (fire |-> ask_q[INPUT_IDX_W'(fire_input)])
  else $error("stall operation for an input that did not ask");

  fire_lowest_a :
  assert property (fire |-> (ask_q & ((NUM_INPUT'(1) << fire_input) - 1'b1)) == '0)
  else $error("stall operation ahead of a lower input that asks");

  no_take_while_asked_a :
  assert property (hold_o |-> !take_i)
  else $error("cell taken while a stall operation waits");

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_count_check
    count_in_range_a :
    assert property (count_q[i] <= STALL_W'(LIMIT))
    else $error("input %0d stall count past its limit", i);

    count_restart_a :
    assert property (taken[i] || soft_reset_i |=> count_q[i] == '0 && !ask_q[i])
    else $error("input %0d stall count kept over a take or soft reset", i);

    count_advance_a :
    assert property (empty_i[i] && !ask_q[i] && (count_q[i] != STALL_W'(LIMIT)) && !soft_reset_i
        |=> count_q[i] == $past(
        count_q[i]
    ) + 1'b1)
    else $error("input %0d stall count missed a cycle with its queue empty", i);

    count_still_a :
    assert property (!empty_i[i] && !taken[i] && !served[i] && !soft_reset_i |=> $stable(
        count_q[i]
    ))
    else $error("input %0d stall count moved with a cell queued", i);

    ask_at_limit_a :
    assert property (ask_q[i] |-> count_q[i] == STALL_W'(LIMIT))
    else $error("input %0d asks off its limit", i);

    ask_open_a :
    assert property (ask_q[i] |-> open_i[i])
    else $error("input %0d asks for a stall outside a stored packet", i);

    ask_kept_a :
    assert property (ask_q[i] && !served[i] && !soft_reset_i |=> ask_q[i])
    else $error("input %0d dropped its stall before it was served", i);

    ask_served_a :
    assert property (ask_q[i] |-> ##[0:NUM_INPUT] served[i] || soft_reset_i)
    else $error("input %0d not served within %0d cycles", i, NUM_INPUT);
  end
`endif

endmodule
