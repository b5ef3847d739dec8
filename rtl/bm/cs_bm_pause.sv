// Pause timers of the egress queues. A PFC frame loads, for each priority it
// enables, the pause left in ns, pause time times the port's quantum, which
// then counts down by the steps of t_ns. Until the product is loaded, the
// frame holds its queues paused from a register of its own.
module cs_bm_pause
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input  logic                                            clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Entries past the configured ports are unused below the full size.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [NUM_PORT_MAX-1:0][   QUANTUM_W-1:0] quantum_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [CFG.num_port-1:0]                   pfc_rx_valid_i,
    input  cs_bm_pfc_t [CFG.num_port-1:0]                   pfc_rx_i,
    input  logic       [         T_W-1:0]                   t_ns_i,
    output logic       [NUM_PORT_MAX-1:0][NUM_PRIO_MAX-1:0] paused_o
);

  localparam int unsigned NP = CFG.num_port;
  localparam int unsigned NQ = CFG.num_prio;
  // 65,535 quanta of 255 ns fit in 24 bits
  localparam int unsigned LEFT_W = QUANTA_W + QUANTUM_W;
  localparam int unsigned HALF_W = QUANTUM_W / 2;
  localparam int unsigned PART_W = QUANTA_W + HALF_W;
  localparam int unsigned LOW_W = T_W / 2;
  localparam logic [LEFT_W-1:0] LEFT_MAX = '1;

  logic [   T_W-1:0] t_last_q;
  logic [   T_W-1:0] t_prev_q;
  logic [ LOW_W-1:0] prev_high_next_q;
  logic [   LOW_W:0] low_step;
  logic [   LOW_W:0] low_step_q;
  logic              high_same_q;
  logic              high_next_q;
  logic              step_small;
  logic [LEFT_W-1:0] elapsed;
  logic [LEFT_W-1:0] elapsed_q        [NP];

  // Time step, in two stages. The low halves are subtracted first, and the
  // step is below 2^32 when the high halves are equal without a borrow, or
  // one apart with one. elapsed_q is t(x-3) - t(x-4) in cycle x, so the pause
  // left stands for end - t(x-4). A step above 2^24 - 1 ends every pause, so
  // it is clipped. Each port keeps its own copy, for the fan-out to its
  // eight counters.
  assign low_step = {1'b0, t_last_q[LOW_W-1:0]} - {1'b0, t_prev_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_last_q         <= '0;
      t_prev_q         <= '0;
      prev_high_next_q <= '0;
      low_step_q       <= '0;
      high_same_q      <= 1'b1;
      high_next_q      <= 1'b0;
    end else begin
      t_last_q         <= t_ns_i;
      t_prev_q         <= t_last_q;
      prev_high_next_q <= t_last_q[T_W-1:LOW_W] + LOW_W'(1);
      low_step_q       <= low_step;
      high_same_q      <= t_last_q[T_W-1:LOW_W] == t_prev_q[T_W-1:LOW_W];
      high_next_q      <= t_last_q[T_W-1:LOW_W] == prev_high_next_q;
    end
  end

  assign step_small = (high_same_q && !low_step_q[LOW_W]) || (high_next_q && low_step_q[LOW_W]);
  assign elapsed = (step_small && low_step_q[LOW_W-1:LEFT_W] == '0) ? low_step_q[LEFT_W-1:0]
                                                                   : LEFT_MAX;

  if (NP < NUM_PORT_MAX) begin : g_no_port
    assign paused_o[NUM_PORT_MAX-1:NP] = '0;
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    logic [QUANTUM_W-1:0] quantum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quantum_q    <= '0;
        elapsed_q[p] <= '0;
      end else begin
        quantum_q    <= quantum_i[p];
        elapsed_q[p] <= elapsed;
      end
    end

    if (NQ < NUM_PRIO_MAX) begin : g_no_prio
      assign paused_o[p][NUM_PRIO_MAX-1:NQ] = '0;
    end

    for (genvar r = 0; r < NQ; r++) begin : g_prio
      logic                load;
      logic                load1_q;
      logic                hold1_q;
      logic [QUANTA_W-1:0] quanta1_q;
      logic                load2_q;
      logic                hold2_q;
      logic [  PART_W-1:0] part_low2_q;
      logic [  PART_W-1:0] part_high2_q;
      logic                load3_q;
      logic                hold3_q;
      logic [  LEFT_W-1:0] span3_q;
      logic                some3_q;
      logic [    LEFT_W:0] difference;
      logic [  LEFT_W-1:0] left_d;
      logic [  LEFT_W-1:0] left_q;
      logic                paused_q;

      assign load = pfc_rx_valid_i[p] && pfc_rx_i[p].class_enable[r];

      // The frame pauses its queue from the next cycle, unless its time or
      // the port's quantum is 0, while the product takes two more. The pause
      // goes on while more is left than the step takes, which a compare
      // tells sooner than the difference.
      assign difference = {1'b0, left_q} - {1'b0, elapsed_q[p]};
      assign left_d = load3_q ? span3_q : (difference[LEFT_W] ? '0 : difference[LEFT_W-1:0]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          load1_q      <= 1'b0;
          hold1_q      <= 1'b0;
          quanta1_q    <= '0;
          load2_q      <= 1'b0;
          hold2_q      <= 1'b0;
          part_low2_q  <= '0;
          part_high2_q <= '0;
          load3_q      <= 1'b0;
          hold3_q      <= 1'b0;
          span3_q      <= '0;
          some3_q      <= 1'b0;
          left_q       <= '0;
          paused_q     <= 1'b0;
        end else begin
          load1_q      <= load;
          hold1_q      <= load && (|pfc_rx_i[p].pause_time[r]) && (|quantum_q);
          quanta1_q    <= pfc_rx_i[p].pause_time[r];
          load2_q      <= load1_q;
          hold2_q      <= hold1_q;
          part_low2_q  <= PART_W'(quanta1_q) * PART_W'(quantum_q[HALF_W-1:0]);
          part_high2_q <= PART_W'(quanta1_q) * PART_W'(quantum_q[QUANTUM_W-1:HALF_W]);
          load3_q      <= load2_q;
          hold3_q      <= hold2_q;
          span3_q      <= LEFT_W'(part_low2_q) + (LEFT_W'(part_high2_q) << HALF_W);
          some3_q      <= part_low2_q != '0 || part_high2_q != '0;
          left_q       <= left_d;
          paused_q     <= load3_q ? some3_q : left_q > elapsed_q[p];
        end
      end

      assign paused_o[p][r] = paused_q || hold1_q || hold2_q || hold3_q;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  time_monotonic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_ns_i >= t_last_q)
  else $error("t_ns went back from %0d to %0d", $sampled(t_last_q), $sampled(t_ns_i));
`endif

endmodule
