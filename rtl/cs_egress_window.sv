// Window state of the egress capacity estimator, one window per port. The
// port's window is read in the acceptance cycle, a cycle ahead of issue, with
// the write of stage 1 forwarded. Stage 0 takes the write of the next stage-1
// observation instead when it is of the same port, and forms every test of the
// fold decision, the window length and the drained bytes. Stage 1 decides
// from those registered results and writes the window back, so back-to-back
// observations of one port see each other's updates.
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
    input  logic                           next_valid_i,
    input  logic           [   PORT_W-1:0] next_port_i,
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
  localparam int unsigned STALE_W = $bits(params_i.est_stale);
  localparam int unsigned SPACING_W = $bits(params_i.fold_spacing);
  localparam logic signed [BALANCE_W-1:0] EMPTY_STEP = -BALANCE_W'(7);
  localparam logic signed [BALANCE_W-1:0] BUSY_STEP = BALANCE_W'(1);

  // Saturating elapsed time, limited to ELAPSED_W bits
  function automatic logic [ELAPSED_W-1:0] gap(input logic [T_W-1:0] t_now,
                                               input logic [T_W-1:0] t_then);
    logic [T_W-1:0] difference;
    difference = cs_elapsed(t_now, t_then);
    return (difference[T_W-1:ELAPSED_W] != '0) ? '1 : difference[ELAPSED_W-1:0];
  endfunction

  // A balance after one counted observation. Only the low nibble adds, and
  // the upper part is taken as it is, one more or one less, by the nibble's
  // carry and the sign of the step. A ripple over all BALANCE_W bits, behind
  // the read, misses the clock.
  function automatic logic signed [BALANCE_W-1:0] counted(
      input logic signed [BALANCE_W-1:0] balance, input logic counting, input logic empty);
    logic [3:0] step;
    logic [4:0] low;
    logic [BALANCE_W-5:0] high;
    logic [BALANCE_W-5:0] high_up;
    logic [BALANCE_W-5:0] high_down;

    step      = !counting ? 4'd0 : empty ? EMPTY_STEP[3:0] : BUSY_STEP[3:0];
    low       = {1'b0, balance[3:0]} + {1'b0, step};
    high      = balance[BALANCE_W-1:4];
    high_up   = high + 1'b1;
    high_down = high - 1'b1;
    if (counting && !empty && low[4]) begin
      high = high_up;
    end else if (counting && empty && !low[4]) begin
      high = high_down;
    end
    return {high, low[3:0]};
  endfunction

  typedef struct packed {
    logic                        open;
    logic                        busy;
    logic [FILL_W-1:0]           fill;
    logic signed [BALANCE_W-1:0] balance;
    logic [T_W-1:0]              start;
    logic [T_W-1:0]              fold;
    logic [DRAIN_W-1:0]          bytes;
  } window_t;

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------

  window_t [NUM_PORT_MAX-1:0] window_q;
  window_t                    written;

  // ---------------------------------------------------------------------------
  // Acceptance cycle: window read ahead
  // ---------------------------------------------------------------------------

  logic                       s1_valid_q;
  logic    [      PORT_W-1:0] s1_port_q;
  window_t                    read_q;
  logic                       forward_q;

  // The read takes the write of the current stage-1 observation, which lands
  // at the end of this cycle. The observation now in stage 0 writes at the
  // end of the next one, so stage 0 forwards that write itself.
  always_ff @(posedge clk_i) begin
    if (next_valid_i) begin
      read_q    <= (s1_valid_q && s1_port_q == next_port_i) ? written : window_q[next_port_i];
      forward_q <= valid_i && (obs_i.port == next_port_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: forwarding, then the tests and the counted window
  // ---------------------------------------------------------------------------

  logic        [      T_W-1:0] s1_t_q;
  logic        [  DRAIN_W-1:0] s1_bytes_q;
  logic        [ QUEUED_W-1:0] s1_queued_q;
  window_t                     s1_window_q;
  logic        [   FILL_W-1:0] s1_fill_next_q;
  logic signed [BALANCE_W-1:0] s1_balance_next_q;
  logic                        s1_stale_q;
  logic                        s1_late_q;
  logic                        s1_empty_window_q;
  logic                        s1_enough_q;
  logic        [ELAPSED_W-1:0] s1_length_q;
  logic        [  DRAIN_W-1:0] s1_delta_q;

  logic                        fold;
  logic                        rejected;
  logic                        count;
  logic                        reopen;
  logic                        close;
  logic                        forward;
  window_t                     stored;
  window_t                     current;
  logic        [   NEED_W-1:0] need;
  logic signed [BALANCE_W-1:0] step;
  logic                        counting;
  logic        [   FILL_W-1:0] fill_next;
  logic signed [BALANCE_W-1:0] balance_stored;
  logic signed [BALANCE_W-1:0] balance_forward;
  logic                        stale;
  logic                        late;
  logic                        empty_window;
  logic                        enough;

  // A closing window is never longer than est_stale, and est_stale and
  // fold_spacing are far below 2^ELAPSED_W - 1, so the tests compare the raw
  // differences and the saturation of the length never changes them.
  function automatic logic stale_after(input logic [T_W-1:0] t_now, input logic [T_W-1:0] start,
                                       input logic [STALE_W-1:0] limit);
    return {1'b0, t_now} > {1'b0, start} + (T_W + 1)'(limit);
  endfunction

  function automatic logic late_after(input logic [T_W-1:0] t_now, input logic [T_W-1:0] fold_t,
                                      input logic [SPACING_W-1:0] spacing);
    return (spacing == '0) || ({1'b0, t_now} >= {1'b0, fold_t} + (T_W + 1)'(spacing));
  endfunction

  // The stage-1 observation writes its port's window at the end of this
  // cycle, so an observation of the same port takes that write instead.
  assign forward = forward_q;
  assign stored = read_q;
  assign current = forward ? written : stored;

  // Counting stops once q0 plus the observations reaches the top of the fill
  // counter, and the balance (observations minus eight per empty one) with
  // it. Both are counted here, and stage 1 only picks them.
  assign need = NEED_W'(obs_i.queued) + NEED_W'(params_i.est_pkts);
  assign step = (obs_i.queued == '0) ? EMPTY_STEP : BUSY_STEP;
  assign counting = (current.fill != '1);
  assign fill_next = current.fill + FILL_W'(counting);
  assign enough = ({1'b0, current.fill} + (FILL_W + 1)'(counting)) >= (FILL_W + 1)'(need);

  // The balance and the time tests are formed for each window the
  // observation can find, the one read and the two that stage 1 can leave,
  // and stage 1's decisions pick among the results. A window that stage 1
  // reopens has a fill of q0, which is never 2^32 - 1, so it always counts.
  assign balance_stored = counted(stored.balance, stored.fill != '1, obs_i.queued == '0);
  assign balance_forward = reopen ? step : counted(
      s1_balance_next_q, s1_fill_next_q != '1, obs_i.queued == '0
  );

  always_comb begin
    if (!forward) begin
      stale = stale_after(obs_i.t_ns, stored.start, params_i.est_stale);
      late  = late_after(obs_i.t_ns, stored.fold, params_i.fold_spacing);
    end else begin
      stale = reopen ? stale_after(obs_i.t_ns, s1_t_q, params_i.est_stale) :
          stale_after(obs_i.t_ns, s1_window_q.start, params_i.est_stale);
      late = fold ? late_after(obs_i.t_ns, s1_t_q, params_i.fold_spacing) :
          late_after(obs_i.t_ns, s1_window_q.fold, params_i.fold_spacing);
    end
  end

  // The window length, the drained bytes and the empty-window test likewise
  // are formed from each start the observation can find.
  logic [ELAPSED_W-1:0] length_stored;
  logic [ELAPSED_W-1:0] length_reopened;
  logic [ELAPSED_W-1:0] length_kept;
  logic [  DRAIN_W-1:0] delta_stored;
  logic [  DRAIN_W-1:0] delta_reopened;
  logic [  DRAIN_W-1:0] delta_kept;
  logic [ELAPSED_W-1:0] length;
  logic [  DRAIN_W-1:0] delta;

  assign length_stored = gap(obs_i.t_ns, stored.start);
  assign length_reopened = gap(obs_i.t_ns, s1_t_q);
  assign length_kept = gap(obs_i.t_ns, s1_window_q.start);
  assign delta_stored = obs_i.drained_bytes - stored.bytes;
  assign delta_reopened = obs_i.drained_bytes - s1_bytes_q;
  assign delta_kept = obs_i.drained_bytes - s1_window_q.bytes;

  always_comb begin
    if (!forward) begin
      length       = length_stored;
      delta        = delta_stored;
      empty_window = obs_i.t_ns <= stored.start;
    end else if (reopen) begin
      length       = length_reopened;
      delta        = delta_reopened;
      empty_window = obs_i.t_ns <= s1_t_q;
    end else begin
      length       = length_kept;
      delta        = delta_kept;
      empty_window = obs_i.t_ns <= s1_window_q.start;
    end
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
      s1_port_q         <= obs_i.port;
      s1_t_q            <= obs_i.t_ns;
      s1_bytes_q        <= obs_i.drained_bytes;
      s1_queued_q       <= obs_i.queued;
      s1_window_q       <= current;
      s1_fill_next_q    <= fill_next;
      s1_balance_next_q <= forward ? balance_forward : balance_stored;
      s1_stale_q        <= stale;
      s1_late_q         <= late;
      s1_empty_window_q <= empty_window;
      s1_enough_q       <= enough;
      s1_length_q       <= length;
      s1_delta_q        <= delta;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: fold decision and window update
  // ---------------------------------------------------------------------------

  // More than 1/8 of the counted observations found the queue empty.
  assign rejected = s1_balance_next_q < 0;
  assign fold = !s1_window_q.open || s1_late_q;

  always_comb begin
    count  = 1'b0;
    reopen = 1'b0;
    close  = 1'b0;
    if (s1_valid_q) begin
      if (!fold) begin
        count = 1'b1;
      end else if (!s1_window_q.open || s1_stale_q) begin
        reopen = 1'b1;
      end else if (!s1_enough_q) begin
        count = 1'b1;
      end else if (rejected || s1_empty_window_q) begin
        reopen = 1'b1;
      end else begin
        close  = 1'b1;
        reopen = 1'b1;
      end
    end
  end

  // The window as this observation leaves it
  always_comb begin
    written = s1_window_q;
    if (fold) begin
      written.fold = s1_t_q;
    end
    if (reopen) begin
      written.open    = 1'b1;
      written.busy    = (s1_queued_q != '0);
      written.fill    = FILL_W'(s1_queued_q);
      written.balance = '0;
      written.start   = s1_t_q;
      written.bytes   = s1_bytes_q;
    end else if (count) begin
      written.fill    = s1_fill_next_q;
      written.balance = s1_balance_next_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (s1_valid_q) begin
      window_q[s1_port_q] <= written;
    end
  end

  assign close_o     = close;
  assign both_busy_o = s1_window_q.busy && (s1_queued_q != '0);
  assign elapsed_o   = s1_length_q;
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

  // The port comes a cycle ahead, and the window read then is the port's
  // window now unless the stage-1 observation is of the same port.
  port_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $past(
      next_valid_i
  ) && $past(
      next_port_i
  ) == obs_i.port)
  else $error("observation without its port given ahead");

  read_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      forward_q == (s1_valid_q && s1_port_q == obs_i.port)
      && (forward_q || read_q == window_q[obs_i.port]))
  else $error("window read ahead differs from the port's window");

  // The balance never exceeds the count of observations in the window.
  for (genvar p = 0; p < NUM_PORT_MAX; p++) begin : g_port_checks
    balance_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
        window_q[p].balance
    ) <= $signed(
        {4'b0, window_q[p].fill}
    ))
    else $error("port %0d window balance out of range", p);

    window_stays_open_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        window_q[p].open
    ) |-> window_q[p].open)
    else $error("port %0d window closed", p);
  end

  // The tests formed in stage 0 are those of the saturated lengths, and the
  // counted window is that of the window read.
  logic counting_read;
  logic [FILL_W:0] fill_read_next;

  assign counting_read  = (s1_window_q.fill != '1);
  assign fill_read_next = {1'b0, s1_window_q.fill} + (FILL_W + 1)'(counting_read);

  tests_match_lengths_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |->
      s1_stale_q == (s1_length_q > ELAPSED_W'(params_i.est_stale))
      && s1_late_q == (gap(
      s1_t_q, s1_window_q.fold
  ) >= ELAPSED_W'(params_i.fold_spacing)) && s1_empty_window_q == (s1_length_q == '0) && s1_enough_q
      == (fill_read_next >= (FILL_W + 1)'(s1_queued_q) + (FILL_W + 1)'(params_i.est_pkts)))
  else $error("window tests differ from the lengths");

  counted_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |->
      s1_fill_next_q == fill_read_next[FILL_W-1:0]
      && s1_balance_next_q == s1_window_q.balance
      + (counting_read ? ((s1_queued_q == '0) ? EMPTY_STEP : BUSY_STEP) : '0))
  else $error("counted window differs from the window read");

  close_has_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_o |-> elapsed_o != '0 && elapsed_o <= ELAPSED_W'(params_i.est_stale))
  else $error("window closed with a length outside its range");
`endif

endmodule
