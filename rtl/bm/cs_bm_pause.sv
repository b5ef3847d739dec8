// Pause timers of the egress queues. A PFC frame loads, for each priority it
// enables, the pause left in ns, pause time times the port's quantum, which
// then counts down by the steps of t_ns. While the product is on its way, the
// newest frame decides from a register of its own.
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
  localparam int unsigned UPPER_W = T_W - LEFT_W;
  localparam int unsigned HALF_W = QUANTUM_W / 2;
  localparam int unsigned PART_W = QUANTA_W + HALF_W;
  localparam logic [LEFT_W-1:0] LEFT_MAX = '1;

  // Time from later to earlier, clipped to LEFT_MAX. Only the low bits are
  // subtracted, and the difference fits them when the upper bits are equal
  // without a borrow, or one apart with one. earlier_upper_next is the upper
  // bits of earlier plus one, from a register.
  function automatic logic [LEFT_W-1:0] time_step(input logic [T_W-1:0] later,
                                                  input logic [T_W-1:0] earlier,
                                                  input logic [UPPER_W-1:0] earlier_upper_next);
    logic [LEFT_W:0] low;
    logic            fits;
    low = {1'b0, later[LEFT_W-1:0]} - {1'b0, earlier[LEFT_W-1:0]};
    fits = low[LEFT_W] ? later[T_W-1:LEFT_W] == earlier_upper_next
                       : later[T_W-1:LEFT_W] == earlier[T_W-1:LEFT_W];
    return fits ? low[LEFT_W-1:0] : LEFT_MAX;
  endfunction

  logic [    T_W-1:0] t_last_q;
  logic [    T_W-1:0] t_prev_q;
  logic [    T_W-1:0] t_prev2_q;
  logic [UPPER_W-1:0] prev_upper_next_q;
  logic [UPPER_W-1:0] prev2_upper_next_q;
  logic [ LEFT_W-1:0] step_next;
  logic [ LEFT_W-1:0] step_two;

  // Time steps. In cycle x, elapsed_q is t(x-3) - t(x-4), by which the
  // timers count down, so each holds end - t(x-4). elapsed_next_q is
  // t(x-2) - t(x-3) and elapsed_two_q is t(x-2) - t(x-4), which let the
  // pause end a cycle sooner than the count. Each port keeps its own copies,
  // for the fan-out to its eight timers.
  assign step_next = time_step(t_last_q, t_prev_q, prev_upper_next_q);
  assign step_two  = time_step(t_last_q, t_prev2_q, prev2_upper_next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_last_q           <= '0;
      t_prev_q           <= '0;
      t_prev2_q          <= '0;
      prev_upper_next_q  <= UPPER_W'(1);
      prev2_upper_next_q <= UPPER_W'(1);
    end else begin
      t_last_q           <= t_ns_i;
      t_prev_q           <= t_last_q;
      t_prev2_q          <= t_prev_q;
      prev_upper_next_q  <= t_last_q[T_W-1:LEFT_W] + UPPER_W'(1);
      prev2_upper_next_q <= prev_upper_next_q;
    end
  end

  if (NP < NUM_PORT_MAX) begin : g_no_port
    assign paused_o[NUM_PORT_MAX-1:NP] = '0;
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    logic [QUANTUM_W-1:0] quantum_q;
    logic [   LEFT_W-1:0] elapsed_q;
    logic [   LEFT_W-1:0] elapsed_next_q;
    logic [   LEFT_W-1:0] elapsed_two_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quantum_q      <= '0;
        elapsed_q      <= '0;
        elapsed_next_q <= '0;
        elapsed_two_q  <= '0;
      end else begin
        quantum_q      <= quantum_i[p];
        elapsed_q      <= elapsed_next_q;
        elapsed_next_q <= step_next;
        elapsed_two_q  <= step_two;
      end
    end

    if (NQ < NUM_PRIO_MAX) begin : g_no_prio
      assign paused_o[p][NUM_PRIO_MAX-1:NQ] = '0;
    end

    for (genvar r = 0; r < NQ; r++) begin : g_prio
      logic                 load;
      logic                 load1_q;
      logic [ QUANTA_W-1:0] quanta1_q;
      logic [QUANTUM_W-1:0] quantum1_q;
      logic                 load2_q;
      logic [   PART_W-1:0] part_low2_q;
      logic [   PART_W-1:0] part_high2_q;
      logic                 load3_q;
      logic [   LEFT_W-1:0] span3_q;
      logic                 flight_q;
      logic                 hold_q;
      logic [     LEFT_W:0] difference;
      logic [   LEFT_W-1:0] left_d;
      logic [   LEFT_W-1:0] left_q;
      logic [   LEFT_W-1:0] remaining;
      logic [   LEFT_W-1:0] ahead;
      logic                 paused_q;

      assign load = pfc_rx_valid_i[p] && pfc_rx_i[p].class_enable[r];

      // Frames in flight. For the three cycles that the product takes, the
      // newest frame holds the queue paused, or releases it at once when its
      // time or the port's quantum is 0.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flight_q <= 1'b0;
          hold_q   <= 1'b0;
        end else begin
          flight_q <= load || load1_q || load2_q;
          if (load) hold_q <= (|pfc_rx_i[p].pause_time[r]) && (|quantum_q);
        end
      end

      // Timer. The frame keeps its own copy of the quantum, which spares the
      // port's register a fan-out to every multiplier of the port. The pause
      // goes on while more is left than t_ns moves by the cycle after next,
      // which a compare tells sooner than the count.
      assign difference = {1'b0, left_q} - {1'b0, elapsed_q};
      assign left_d = load3_q ? span3_q : (difference[LEFT_W] ? '0 : difference[LEFT_W-1:0]);
      assign remaining = load3_q ? span3_q : left_q;
      assign ahead = load3_q ? elapsed_next_q : elapsed_two_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          load1_q      <= 1'b0;
          quanta1_q    <= '0;
          quantum1_q   <= '0;
          load2_q      <= 1'b0;
          part_low2_q  <= '0;
          part_high2_q <= '0;
          load3_q      <= 1'b0;
          span3_q      <= '0;
          left_q       <= '0;
          paused_q     <= 1'b0;
        end else begin
          load1_q      <= load;
          quanta1_q    <= pfc_rx_i[p].pause_time[r];
          quantum1_q   <= quantum_q;
          load2_q      <= load1_q;
          part_low2_q  <= PART_W'(quanta1_q) * PART_W'(quantum1_q[HALF_W-1:0]);
          part_high2_q <= PART_W'(quanta1_q) * PART_W'(quantum1_q[QUANTUM_W-1:HALF_W]);
          load3_q      <= load2_q;
          span3_q      <= LEFT_W'(part_low2_q) + (LEFT_W'(part_high2_q) << HALF_W);
          left_q       <= left_d;
          paused_q     <= remaining > ahead;
        end
      end

      assign paused_o[p][r] = flight_q ? hold_q : paused_q;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  time_monotonic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_ns_i >= t_last_q)
  else $error("t_ns went back from %0d to %0d", $sampled(t_last_q), $sampled(t_ns_i));
`endif

endmodule
