// Window state of the egress capacity estimator, one window per port. Stage 0
// reads the issued port's window and forms every test of the fold decision,
// the window length and the drained bytes from it, and stage 1 decides from
// the registered results and writes the window back. Two observations of one
// port issue at least two cycles apart, so the write of one has landed before
// the next one reads.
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
  localparam int unsigned HIGH_W = T_W - ELAPSED_W;
  localparam int unsigned TEST_W = ELAPSED_W + 2;
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned SUM_W = 48;
  localparam int unsigned BLOCKS = SUM_W / BLOCK_W;

  // a + b + carry_in with its carry out, in a carry-select adder of BLOCK_W-bit
  // blocks. Stage 0 starts at the observation, and a ripple carry over 40 bits
  // and more, which synthesis builds when left alone, misses the clock.
  function automatic logic [SUM_W:0] select_sum(input logic [SUM_W-1:0] a,
                                                input logic [SUM_W-1:0] b, input logic carry_in);
    logic [BLOCK_W:0] low;
    logic [BLOCK_W:0] high;
    logic [SUM_W-1:0] result;
    logic             carry;
    carry = carry_in;
    for (int block = 0; block < BLOCKS; block++) begin
      low = {1'b0, a[block*BLOCK_W+:BLOCK_W]} + {1'b0, b[block*BLOCK_W+:BLOCK_W]};
      high = {1'b0, a[block*BLOCK_W+:BLOCK_W]} + {1'b0, b[block*BLOCK_W+:BLOCK_W]} + 1'b1;
      result[block*BLOCK_W+:BLOCK_W] = carry ? high[BLOCK_W-1:0] : low[BLOCK_W-1:0];
      carry = carry ? high[BLOCK_W] : low[BLOCK_W];
    end
    return {carry, result};
  endfunction

  // The upper part of t_now - t_then is nonzero, given the upper parts of both
  // times, the borrow of the lower part and t_now >= t_then.
  function automatic logic beyond(input logic [HIGH_W-1:0] now_high,
                                  input logic [HIGH_W-1:0] then_high, input logic borrow);
    return now_high != then_high + HIGH_W'(borrow);
  endfunction

  // The lower part of t_now - t_then, and the borrow above it
  function automatic logic [ELAPSED_W:0] since(input logic [ELAPSED_W-1:0] now_low,
                                               input logic [ELAPSED_W-1:0] then_low);
    logic [ELAPSED_W-1:0] then_inverted;
    logic [      SUM_W:0] sum;
    then_inverted = ~then_low;
    sum = select_sum(SUM_W'(now_low), SUM_W'(then_inverted), 1'b1);
    return {!sum[ELAPSED_W], sum[ELAPSED_W-1:0]};
  endfunction

  // a + b + c + 1 + carry_in. One level of full adders leaves a sum and a
  // carry word, and the +1 takes the free low bit of the carry word, so the
  // three terms cost one carry chain.
  function automatic logic [TEST_W-1:0] sum_of_three(
      input logic [TEST_W-1:0] a, input logic [TEST_W-1:0] b, input logic [TEST_W-1:0] c,
      input logic carry_in);
    logic [TEST_W-1:0] sum;
    logic [TEST_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = {(TEST_W - 1)'((a & b) | (a & c) | (b & c)), 1'b1};
    return TEST_W'(select_sum(SUM_W'(sum), SUM_W'(carry), carry_in));
  endfunction

  // The lower part of an elapsed time minus a limit is not negative. The sum
  // holds the lower ELAPSED_W bits of both times and the limit. With a borrow
  // the true lower part is 2^ELAPSED_W higher, so the sum need only reach
  // -2^ELAPSED_W.
  function automatic logic reaches(input logic [TEST_W-1:0] sum, input logic borrow);
    return borrow ? (sum[TEST_W-1:TEST_W-2] != 2'b10) : !sum[TEST_W-1];
  endfunction

  // A balance after one counted observation. Only the low nibble adds, and
  // the upper part is taken as it is, one more or one less, by the nibble's
  // carry and the sign of the step. The upper part steps through the select
  // adder because a ripple over its 32 bits, behind the read, misses the clock.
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
    high_up   = (BALANCE_W - 4)'(select_sum(SUM_W'(high), '0, 1'b1));
    high_down = (BALANCE_W - 4)'(select_sum(SUM_W'(high), SUM_W'({(BALANCE_W - 4) {1'b1}}), 1'b0));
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
  // Stage 0: window read, tests and the counted window
  // ---------------------------------------------------------------------------

  logic                       s1_valid_q;
  logic    [      PORT_W-1:0] s1_port_q;
  window_t                    read_window;

  assign read_window = window_q[obs_i.port];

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
  logic        [   NEED_W-1:0] need;
  logic                        counting;
  logic        [   FILL_W-1:0] fill_next;
  logic signed [BALANCE_W-1:0] balance_next;
  logic                        stale;
  logic                        late;
  logic                        empty_window;
  logic                        enough;
  logic        [ELAPSED_W-1:0] length;
  logic        [  DRAIN_W-1:0] delta;

  // Counting stops once q0 plus the observations reaches the top of the fill
  // counter, and the balance (observations minus eight per empty one) with
  // it. Both are counted here, and stage 1 only picks them.
  assign need = NEED_W'(obs_i.queued) + NEED_W'(params_i.est_pkts);
  assign counting = (read_window.fill != '1);
  assign fill_next = read_window.fill + FILL_W'(counting);
  assign enough = ({1'b0, read_window.fill} + (FILL_W + 1)'(counting)) >= (FILL_W + 1)'(need);
  assign balance_next = counted(read_window.balance, counting, obs_i.queued == '0);

  // Observations arrive in timestamp order, so t_ns is never below the start
  // or the last fold of its window. Each elapsed time is split at ELAPSED_W
  // bits, and each test is formed from the lower parts as one three-term sum
  // beside the subtract, not behind it. The limits are far below
  // 2^ELAPSED_W, so an elapsed time with a nonzero upper part passes both.
  // Only a closing window needs its length, and it is never longer than
  // est_stale, so the length is the lower part alone.
  logic [ELAPSED_W:0] since_start;
  logic [ELAPSED_W:0] since_fold;
  logic               start_long;
  logic               fold_long;
  logic [ TEST_W-1:0] stale_sum;
  logic [ TEST_W-1:0] late_sum;

  assign since_start = since(obs_i.t_ns[ELAPSED_W-1:0], read_window.start[ELAPSED_W-1:0]);
  assign since_fold = since(obs_i.t_ns[ELAPSED_W-1:0], read_window.fold[ELAPSED_W-1:0]);
  assign start_long = beyond(
      obs_i.t_ns[T_W-1:ELAPSED_W], read_window.start[T_W-1:ELAPSED_W], since_start[ELAPSED_W]
  );
  assign fold_long = beyond(
      obs_i.t_ns[T_W-1:ELAPSED_W], read_window.fold[T_W-1:ELAPSED_W], since_fold[ELAPSED_W]
  );

  // length - est_stale - 1 and gap - fold_spacing
  assign stale_sum = sum_of_three(
      TEST_W'(obs_i.t_ns[ELAPSED_W-1:0]),
      ~TEST_W'(read_window.start[ELAPSED_W-1:0]),
      ~TEST_W'(params_i.est_stale),
      1'b0
  );
  assign late_sum = sum_of_three(
      TEST_W'(obs_i.t_ns[ELAPSED_W-1:0]),
      ~TEST_W'(read_window.fold[ELAPSED_W-1:0]),
      ~TEST_W'(params_i.fold_spacing),
      1'b1
  );

  assign stale = start_long || reaches(stale_sum, since_start[ELAPSED_W]);
  assign late = fold_long || reaches(late_sum, since_fold[ELAPSED_W]);
  assign empty_window = (obs_i.t_ns == read_window.start);
  assign length = since_start[ELAPSED_W-1:0];
  assign delta = DRAIN_W'(select_sum(
      SUM_W'(obs_i.drained_bytes), SUM_W'(~read_window.bytes), 1'b1
  ));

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
      s1_window_q       <= read_window;
      s1_fill_next_q    <= fill_next;
      s1_balance_next_q <= balance_next;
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
  if (SUM_W % BLOCK_W != 0 || SUM_W < TEST_W || SUM_W < DRAIN_W || SUM_W < BALANCE_W) begin : g_sum_check
    $error("cs_egress_window: the select adder is narrower than its operands");
  end

  // The window is read without a bypass, so the port read in stage 0 must not
  // be the one that stage 1 writes at the end of this cycle.
  window_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && s1_valid_q |-> obs_i.port != s1_port_q)
  else $error("port %0d window read while its write is pending", $sampled(obs_i.port));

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

  // The tests formed in stage 0 are those of the saturated elapsed times, and
  // the counted window is that of the window read.
  function automatic logic [ELAPSED_W-1:0] gap(input logic [T_W-1:0] t_now,
                                               input logic [T_W-1:0] t_then);
    logic [T_W-1:0] difference;
    difference = cs_elapsed(t_now, t_then);
    return (difference[T_W-1:ELAPSED_W] != '0) ? '1 : difference[ELAPSED_W-1:0];
  endfunction

  logic                 counting_read;
  logic [     FILL_W:0] fill_read_next;
  logic [ELAPSED_W-1:0] length_read;
  logic [ELAPSED_W-1:0] gap_read;

  assign counting_read  = (s1_window_q.fill != '1);
  assign fill_read_next = {1'b0, s1_window_q.fill} + (FILL_W + 1)'(counting_read);
  assign length_read    = gap(s1_t_q, s1_window_q.start);
  assign gap_read       = gap(s1_t_q, s1_window_q.fold);

  window_times_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |->
      s1_t_q >= s1_window_q.start && s1_t_q >= s1_window_q.fold)
  else $error("observation older than its window");

  tests_match_lengths_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |->
      s1_length_q == ELAPSED_W'(cs_elapsed(
      s1_t_q, s1_window_q.start
  )) && s1_stale_q == (length_read > ELAPSED_W'(params_i.est_stale)) &&
      s1_late_q == (gap_read >= ELAPSED_W'(params_i.fold_spacing)) &&
      s1_empty_window_q == (length_read == '0) && s1_enough_q ==
      (fill_read_next >= (FILL_W + 1)'(s1_queued_q) + (FILL_W + 1)'(params_i.est_pkts)))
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
