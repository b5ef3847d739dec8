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
  localparam logic [LEFT_W-1:0] LEFT_MAX = '1;

  logic [   T_W-1:0] t_last_q;
  logic [   T_W-1:0] t_prev_q;
  logic [   T_W-1:0] t_step;
  logic [LEFT_W-1:0] elapsed_q;

  // Time step. elapsed_q is t(x-2) - t(x-3) in cycle x, and the pause left
  // stands for end - t(x-3). A step above 2^24 - 1 ends every pause, so it
  // is clipped.
  assign t_step = t_last_q - t_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_last_q  <= '0;
      t_prev_q  <= '0;
      elapsed_q <= '0;
    end else begin
      t_last_q  <= t_ns_i;
      t_prev_q  <= t_last_q;
      elapsed_q <= (|t_step[T_W-1:LEFT_W]) ? LEFT_MAX : t_step[LEFT_W-1:0];
    end
  end

  if (NP < NUM_PORT_MAX) begin : g_no_port
    assign paused_o[NUM_PORT_MAX-1:NP] = '0;
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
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
      logic [  LEFT_W-1:0] span2_q;
      logic [    LEFT_W:0] difference;
      logic [  LEFT_W-1:0] left_d;
      logic [  LEFT_W-1:0] left_q;
      logic                paused_q;

      assign load = pfc_rx_valid_i[p] && pfc_rx_i[p].class_enable[r];

      // A time of 0 or a quantum of 0 ends the pause at once
      assign difference = {1'b0, left_q} - {1'b0, elapsed_q};
      assign left_d = load2_q ? span2_q : (difference[LEFT_W] ? '0 : difference[LEFT_W-1:0]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          load1_q   <= 1'b0;
          hold1_q   <= 1'b0;
          quanta1_q <= '0;
          load2_q   <= 1'b0;
          hold2_q   <= 1'b0;
          span2_q   <= '0;
          left_q    <= '0;
          paused_q  <= 1'b0;
        end else begin
          load1_q   <= load;
          hold1_q   <= load && (|pfc_rx_i[p].pause_time[r]) && (|quantum_i[p]);
          quanta1_q <= pfc_rx_i[p].pause_time[r];
          load2_q   <= load1_q;
          hold2_q   <= hold1_q;
          span2_q   <= LEFT_W'(quanta1_q) * LEFT_W'(quantum_i[p]);
          left_q    <= left_d;
          paused_q  <= left_d != '0;
        end
      end

      assign paused_o[p][r] = paused_q || hold1_q || hold2_q;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  time_monotonic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_ns_i >= t_last_q)
  else $error("t_ns went back from %0d to %0d", $sampled(t_last_q), $sampled(t_ns_i));
`endif

endmodule
