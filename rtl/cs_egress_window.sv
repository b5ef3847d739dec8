// Window state of the egress capacity estimator, one window per port. The
// state is read and written in stage 1, so back-to-back observations of one
// port see each other's updates. The window length and the drained bytes
// are formed in stage 0, with the stage-1 observation forwarded, because
// the reciprocal needs them registered at the start of stage 1.
module cs_egress_window
  import cs_pkg::*;
#(
    parameter int unsigned ELAPSED_W = 40
) (
    input  logic                           clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the estimator's three parameters are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_param_t                      params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           valid_i,
    // The mark fields are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_egress_obs_t                 obs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           close_o,
    output logic                           both_busy_o,
    output logic           [ELAPSED_W-1:0] elapsed_o,
    output logic           [  DRAIN_W-1:0] delta_o
);

  localparam int unsigned FILL_W = 32;
  localparam int unsigned BALANCE_W = FILL_W + 4;
  localparam int unsigned NEED_W = QUEUED_W + 1;
  localparam logic signed [BALANCE_W-1:0] EMPTY_STEP = -BALANCE_W'(7);
  localparam logic signed [BALANCE_W-1:0] BUSY_STEP = BALANCE_W'(1);
  localparam logic signed [BALANCE_W-1:0] EMPTY_LIMIT = BALANCE_W'(7);
  localparam logic signed [BALANCE_W-1:0] BUSY_LIMIT = -BALANCE_W'(1);

  // Saturating elapsed time, limited to ELAPSED_W bits
  function automatic logic [ELAPSED_W-1:0] gap(input logic [T_W-1:0] t_now,
                                               input logic [T_W-1:0] t_then);
    logic [T_W-1:0] difference;
    difference = cs_elapsed(t_now, t_then);
    return (difference[T_W-1:ELAPSED_W] != '0) ? '1 : difference[ELAPSED_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------

  logic [NUM_PORT_MAX-1:0]                open_q;
  logic [NUM_PORT_MAX-1:0]                busy_q;
  logic [NUM_PORT_MAX-1:0][   FILL_W-1:0] fill_q;
  logic [NUM_PORT_MAX-1:0][BALANCE_W-1:0] balance_q;
  logic [NUM_PORT_MAX-1:0][      T_W-1:0] start_q;
  logic [NUM_PORT_MAX-1:0][      T_W-1:0] fold_q;
  logic [NUM_PORT_MAX-1:0][  DRAIN_W-1:0] bytes_q;

  // ---------------------------------------------------------------------------
  // Stage 0: window length, time since the last fold and drained bytes
  // ---------------------------------------------------------------------------

  logic                                   s1_valid_q;
  logic [      PORT_W-1:0]                s1_port_q;
  logic [         T_W-1:0]                s1_t_q;
  logic [     DRAIN_W-1:0]                s1_bytes_q;
  logic [    QUEUED_W-1:0]                s1_queued_q;
  logic [      NEED_W-1:0]                s1_need_q;
  logic [   ELAPSED_W-1:0]                s1_start_gap_q;
  logic [   ELAPSED_W-1:0]                s1_fold_gap_q;
  logic [     DRAIN_W-1:0]                s1_delta_q;

  logic                                   s1_fold;
  logic                                   s1_reopen;
  logic                                   forward_start;
  logic                                   forward_fold;
  logic [   ELAPSED_W-1:0]                start_gap;
  logic [   ELAPSED_W-1:0]                fold_gap;
  logic [     DRAIN_W-1:0]                delta;

  // The stage-1 observation of the same port moves the window start or the
  // fold time in this very cycle, so both candidates are formed and the
  // late select picks one.
  assign forward_start = s1_valid_q && s1_reopen && (s1_port_q == obs_i.port);
  assign forward_fold  = s1_valid_q && s1_fold && (s1_port_q == obs_i.port);

  always_comb begin
    logic [ELAPSED_W-1:0] start_gap_held;
    logic [ELAPSED_W-1:0] fold_gap_held;
    logic [ELAPSED_W-1:0] forward_gap;
    logic [  DRAIN_W-1:0] delta_held;
    logic [  DRAIN_W-1:0] delta_forward;

    start_gap_held = gap(obs_i.t_ns, start_q[obs_i.port]);
    fold_gap_held = gap(obs_i.t_ns, fold_q[obs_i.port]);
    forward_gap = gap(obs_i.t_ns, s1_t_q);
    delta_held = obs_i.drained_bytes - bytes_q[obs_i.port];
    delta_forward = obs_i.drained_bytes - s1_bytes_q;

    start_gap = forward_start ? forward_gap : start_gap_held;
    fold_gap = forward_fold ? forward_gap : fold_gap_held;
    delta = forward_start ? delta_forward : delta_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_port_q      <= obs_i.port;
      s1_t_q         <= obs_i.t_ns;
      s1_bytes_q     <= obs_i.drained_bytes;
      s1_queued_q    <= obs_i.queued;
      s1_need_q      <= NEED_W'(obs_i.queued) + NEED_W'(params_i.est_pkts);
      s1_start_gap_q <= start_gap;
      s1_fold_gap_q  <= fold_gap;
      s1_delta_q     <= delta;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: fold decision and window update
  // ---------------------------------------------------------------------------

  logic                        open;
  logic                        empty;
  logic                        stale;
  logic                        counting;
  logic                        enough;
  logic                        rejected;
  logic                        count;
  logic                        close;
  logic        [     FILL_W:0] fill_next;
  logic signed [BALANCE_W-1:0] balance;
  logic signed [BALANCE_W-1:0] balance_next;

  assign open = open_q[s1_port_q];
  assign empty = (s1_queued_q == '0);
  assign balance = balance_q[s1_port_q];
  assign stale = s1_start_gap_q > ELAPSED_W'(params_i.est_stale);
  assign s1_fold = !open || (s1_fold_gap_q >= ELAPSED_W'(params_i.fold_spacing));

  // Counting stops once q0 plus the observations reaches the top of the fill
  // counter, and the balance (observations minus eight per empty one) with it.
  assign counting = (fill_q[s1_port_q] != '1);
  assign fill_next = {1'b0, fill_q[s1_port_q]} + (FILL_W + 1)'(counting);
  assign balance_next = counting ? balance + (empty ? EMPTY_STEP : BUSY_STEP) : balance;
  assign enough = fill_next >= (FILL_W + 1)'(s1_need_q);
  assign rejected = counting ? (empty ? balance < EMPTY_LIMIT : balance < BUSY_LIMIT) : balance < 0;

  always_comb begin
    count = 1'b0;
    s1_reopen = 1'b0;
    close = 1'b0;
    if (s1_valid_q) begin
      if (!s1_fold) begin
        count = 1'b1;
      end else if (!open || stale) begin
        s1_reopen = 1'b1;
      end else if (!enough) begin
        count = 1'b1;
      end else if (rejected || (s1_start_gap_q == '0)) begin
        s1_reopen = 1'b1;
      end else begin
        close = 1'b1;
        s1_reopen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      busy_q    <= '0;
      fill_q    <= '0;
      balance_q <= '0;
      start_q   <= '0;
      fold_q    <= '0;
      bytes_q   <= '0;
    end else if (s1_valid_q) begin
      if (s1_fold) begin
        fold_q[s1_port_q] <= s1_t_q;
      end
      if (s1_reopen) begin
        open_q[s1_port_q]    <= 1'b1;
        busy_q[s1_port_q]    <= !empty;
        fill_q[s1_port_q]    <= FILL_W'(s1_queued_q);
        balance_q[s1_port_q] <= '0;
        start_q[s1_port_q]   <= s1_t_q;
        bytes_q[s1_port_q]   <= s1_bytes_q;
      end else if (count) begin
        fill_q[s1_port_q]    <= fill_next[FILL_W-1:0];
        balance_q[s1_port_q] <= balance_next;
      end
    end
  end

  assign close_o     = close;
  assign both_busy_o = busy_q[s1_port_q] && !empty;
  assign elapsed_o   = s1_start_gap_q;
  assign delta_o     = s1_delta_q;

  // Assertions
`ifndef SYNTHESIS
  if (ELAPSED_W <= $bits(
          params_i.est_stale
      ) || ELAPSED_W <= $bits(
          params_i.fold_spacing
      )) begin : g_width_check
    $error("cs_egress_window: ELAPSED_W must exceed the spacing fields");
  end

  // The balance never exceeds the count of observations in the window.
  for (genvar p = 0; p < NUM_PORT_MAX; p++) begin : g_port_checks
    balance_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
        balance_q[p]
    ) <= $signed(
        {4'b0, fill_q[p]}
    ))
    else $error("port %0d window balance out of range", p);

    window_stays_open_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(open_q[p]) |-> open_q[p])
    else $error("port %0d window closed", p);
  end

  close_has_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_o |-> elapsed_o != '0 && elapsed_o <= ELAPSED_W'(params_i.est_stale))
  else $error("window closed with a length outside its range");
`endif

endmodule
