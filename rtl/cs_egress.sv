// Egress lane: port mark, busy-period capacity estimator and the quarter-log2
// capacity code, one observation per cycle. The mark is formed and published
// in the issue cycle. The window state is read in the issue cycle and written
// in stage 1, the estimate is read in stage 6 with the write of stage 8
// forwarded and filtered in stage 7, and the code follows in stage 8. cs_evq
// issues two observations of one port at least two cycles apart, so no other
// write is pending. The response leaves E_LATENCY - 1 cycles after issue with
// the code of every older observation.
module cs_egress
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    input  logic                                         clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cs_param_t                                    params_i,
    input  logic           [NUM_PORT_MAX-1:0]            mark_en_i,
    input  logic           [NUM_PORT_MAX-1:0]            stamp_en_i,
    input  logic                                         in_valid_i,
    input  cs_egress_obs_t                               in_obs_i,
    output logic                                         rsp_valid_o,
    output cs_egress_rsp_t                               rsp_o,
    output logic           [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark_o,
    output logic           [NUM_PORT_MAX-1:0][  T_W-1:0] port_mark_t_o
);

  localparam int unsigned EST_W = 40;
  localparam int unsigned ELAPSED_W = 40;
  localparam int unsigned RECIP_W = 36;
  localparam int unsigned LAST = 8;  // last stage before the response register
  localparam int unsigned HOME_EST = 7;
  localparam int unsigned LEAD_W = $clog2(EST_W);
  localparam int unsigned CODE_MANT_W = 15;

  // Quarter-log2 code of an estimate: four times the position of the
  // leading one, plus how many of the quarter-step mantissas the next 14
  // bits reach. An estimate of zero or one still codes as 1.
  function automatic logic [CAP_W-1:0] encode(input logic [EST_W-1:0] value);
    logic [LEAD_W-1:0] lead;
    logic [CODE_MANT_W-1:0] mantissa;
    logic [1:0] step;
    logic [CAP_W-1:0] code;
    lead = '0;
    for (int i = 0; i < EST_W; i++) begin
      if (value[i]) lead = LEAD_W'(i);
    end
    if (lead >= LEAD_W'(CODE_MANT_W - 1)) begin
      mantissa = CODE_MANT_W'(value >> (lead - LEAD_W'(CODE_MANT_W - 1)));
    end else begin
      mantissa = CODE_MANT_W'(value << (LEAD_W'(CODE_MANT_W - 1) - lead));
    end
    step = 2'(mantissa >= CAP_MANT[1]) + 2'(mantissa >= CAP_MANT[2]) + 2'(mantissa >= CAP_MANT[3]);
    code = CAP_W'({lead, 2'b00}) + CAP_W'(step);
    return (code == '0) ? CAP_W'(1) : code;
  endfunction

  // est - est/16 + rate/16, each sixteenth truncated, modulo 2^EST_W. The
  // three terms go through one level of three-input adders, and the sum and
  // carry words meet in a carry-select adder of BLOCK_W-bit blocks, so the
  // step fits behind the rise compare in one cycle.
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS = EST_W / BLOCK_W;

  function automatic logic [EST_W-1:0] decay(input logic [EST_W-1:0] estimate,
                                             input logic [EST_W-1:0] rate);
    logic [EST_W-1:0] kept;
    logic [EST_W-1:0] added;
    logic [EST_W-1:0] sum;
    logic [EST_W-2:0] majority;
    logic [EST_W-1:0] carry;
    logic [BLOCK_W:0] low;
    logic [BLOCK_W:0] high;
    logic [EST_W-1:0] result;
    logic carry_in;

    // The subtraction adds the complement, and its +1 takes the free low
    // bit of the carry word.
    kept     = ~(estimate >> 4);
    added    = rate >> 4;
    sum      = estimate ^ kept ^ added;
    majority = (EST_W - 1)'((estimate & kept) | (estimate & added) | (kept & added));
    carry    = {majority, 1'b1};

    carry_in = 1'b0;
    for (int b = 0; b < BLOCKS; b++) begin
      low = {1'b0, sum[b*BLOCK_W+:BLOCK_W]} + {1'b0, carry[b*BLOCK_W+:BLOCK_W]};
      high = {1'b0, sum[b*BLOCK_W+:BLOCK_W]} + {1'b0, carry[b*BLOCK_W+:BLOCK_W]} + 1'b1;
      result[b*BLOCK_W+:BLOCK_W] = carry_in ? high[BLOCK_W-1:0] : low[BLOCK_W-1:0];
      carry_in = carry_in ? high[BLOCK_W] : low[BLOCK_W];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: mark
  // ---------------------------------------------------------------------------

  logic [QUEUED_W-1:0] quanta;
  logic [   ECN_W-1:0] mark;
  logic [   ECN_W-1:0] ecn_out;

  assign quanta = in_obs_i.queued >> params_i.q_shift;

  always_comb begin
    mark = '0;
    if (mark_en_i[in_obs_i.port]) begin
      mark = (quanta > QUEUED_W'(8'hff)) ? 8'hff : ECN_W'(quanta);
    end
    ecn_out = (in_obs_i.pkt_ecn > mark) ? in_obs_i.pkt_ecn : mark;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_mark_o   <= '0;
      port_mark_t_o <= '0;
    end else if (in_valid_i) begin
      port_mark_o[in_obs_i.port]   <= mark;
      port_mark_t_o[in_obs_i.port] <= in_obs_i.t_ns;
    end
  end

  // Response fields carried down the lane
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [ECN_W-1:0]  mark;
    logic [ECN_W-1:0]  ecn_out;
    logic [CAP_W-1:0]  pkt_cap8;
  } lane_t;

  logic  [    LAST:1] valid_q;
  lane_t [    LAST:1] lane_q;
  logic  [HOME_EST:2] close_q;
  logic  [HOME_EST:2] both_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST-1:1], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: window
  // ---------------------------------------------------------------------------

  logic                 close;
  logic                 both_busy;
  // A closing window is never longer than est_stale, which fits in RECIP_W
  // bits, so the top of the elapsed time is not passed on.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ELAPSED_W-1:0] elapsed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  DRAIN_W-1:0] delta;

  cs_egress_window #(
      .ELAPSED_W(ELAPSED_W)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .params_i   (params_i),
      .valid_i    (in_valid_i),
      .obs_i      (in_obs_i),
      .close_o    (close),
      .both_busy_o(both_busy),
      .elapsed_o  (elapsed),
      .delta_o    (delta)
  );

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      lane_q[1] <= '{
          port: in_obs_i.port,
          mark: mark,
          ecn_out: ecn_out,
          pkt_cap8: in_obs_i.pkt_cap8
      };
    end
    if (valid_q[1]) begin
      close_q[2] <= close;
      both_busy_q[2] <= both_busy;
    end
    for (int s = 2; s <= LAST; s++) begin
      if (valid_q[s-1]) begin
        lane_q[s] <= lane_q[s-1];
      end
    end
    for (int s = 3; s <= HOME_EST; s++) begin
      if (valid_q[s-1]) begin
        close_q[s] <= close_q[s-1];
        both_busy_q[s] <= both_busy_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 6: drain rate
  // ---------------------------------------------------------------------------

  logic             rate_valid;
  logic [EST_W-1:0] rate;

  cs_egress_rate #(
      .ELAPSED_W(RECIP_W),
      .EST_W    (EST_W)
  ) u_rate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (close),
      .elapsed_i(elapsed[RECIP_W-1:0]),
      .delta_i  (delta),
      .valid_o  (rate_valid),
      .rate_o   (rate)
  );

  // ---------------------------------------------------------------------------
  // Stage 6: estimate read, stage 7: estimate filter
  // ---------------------------------------------------------------------------

  // The filter result is stored in stage 8, together with the code, and the
  // read in stage 6 takes it from stage 8 while it is not stored yet. The
  // observation in stage 7 is never of the read port.
  logic  [NUM_PORT_MAX-1:0]            est_valid_q;
  logic  [NUM_PORT_MAX-1:0][EST_W-1:0] est_q;
  logic  [      PORT_W-1:0]            read_port;
  logic                                s7_known_q;
  logic  [       EST_W-1:0]            s7_est_q;
  logic                                home_close;
  logic                                higher;
  logic  [       EST_W-1:0]            decayed;
  logic                                est_valid_next;
  logic  [       EST_W-1:0]            est_next;
  logic                                s8_update_q;
  logic                                s8_valid_q;
  logic  [       EST_W-1:0]            s8_est_q;
  lane_t                               last;

  assign home_close = valid_q[HOME_EST] && close_q[HOME_EST];
  assign read_port = lane_q[HOME_EST-1].port;
  assign last = lane_q[LAST];

  always_ff @(posedge clk_i) begin
    if (valid_q[HOME_EST-1]) begin
      if (s8_update_q && last.port == read_port) begin
        s7_known_q <= s8_valid_q;
        s7_est_q   <= s8_est_q;
      end else begin
        s7_known_q <= est_valid_q[read_port];
        s7_est_q   <= est_q[read_port];
      end
    end
  end

  assign higher  = !s7_known_q || (rate > s7_est_q);

  // Slow decay
  assign decayed = decay(s7_est_q, rate);

  always_comb begin
    est_valid_next = s7_known_q;
    est_next = s7_est_q;
    if (higher) begin
      if (both_busy_q[HOME_EST]) begin
        est_valid_next = 1'b1;
        est_next = rate;
      end
    end else begin
      est_next = decayed;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: estimate and code stored, response
  // ---------------------------------------------------------------------------

  logic           [NUM_PORT_MAX-1:0][CAP_W-1:0] code_q;
  logic           [       CAP_W-1:0]            code;
  logic                                         stamp;
  cs_egress_rsp_t                               response;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_update_q <= 1'b0;
    end else begin
      s8_update_q <= home_close;
    end
  end

  always_ff @(posedge clk_i) begin
    if (home_close) begin
      s8_valid_q <= est_valid_next;
      s8_est_q   <= est_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_valid_q <= '0;
      est_q       <= '0;
    end else if (s8_update_q) begin
      est_valid_q[last.port] <= s8_valid_q;
      est_q[last.port]       <= s8_est_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
    end else if (s8_update_q) begin
      code_q[last.port] <= s8_valid_q ? encode(s8_est_q) : '0;
    end
  end

  // MIN stamp over the nonzero codes
  assign code  = code_q[last.port];
  assign stamp = stamp_en_i[last.port] && (code != '0);

  always_comb begin
    response.port = last.port;
    response.mark = last.mark;
    response.cap8 = stamp_en_i[last.port] ? code : '0;
    response.ecn_out = last.ecn_out;
    response.cap8_out = last.pkt_cap8;
    if (stamp && (last.pkt_cap8 == '0 || code < last.pkt_cap8)) begin
      response.cap8_out = code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= valid_q[LAST];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[LAST]) begin
      rsp_o <= response;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (EST_W % BLOCK_W != 0) begin : g_block_check
    $error("cs_egress: BLOCK_W must divide EST_W");
  end
  if (E_LATENCY != LAST + 2) begin : g_latency_check
    $error("cs_egress is built for E_LATENCY = %0d", LAST + 2);
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); inputs_known_a :
  assert property (!$isunknown(in_valid_i) && (!in_valid_i || !$isunknown(in_obs_i)))
  else $error("observation unknown");

  // cs_evq drops observations of ports at or above num_port.
  configured_port_a :
  assert property (in_valid_i |-> 32'(in_obs_i.port) < CFG.num_port)
  else $error("observation of port %0d", $sampled(in_obs_i.port));

  response_latency_a :
  assert property (in_valid_i |-> ##(E_LATENCY-1) rsp_valid_o)
  else $error("egress_rsp not E_LATENCY - 1 cycles after issue");

  response_only_a :
  assert property (!in_valid_i |-> ##(E_LATENCY-1) !rsp_valid_o)
  else $error("egress_rsp without an observation");

  decay_sum_a :
  assert property (home_close |-> decayed == s7_est_q - (s7_est_q >> 4) + (rate >> 4))
  else $error("carry-select decay differs from the sum");

  rate_aligned_a :
  assert property (rate_valid == home_close)
  else $error("drain rate not at the estimate stage");

  // The estimate read ahead is the port's estimate as stored now
  estimate_read_a :
  assert property (home_close |-> s7_known_q == est_valid_q[lane_q[HOME_EST].port]
      && s7_est_q == est_q[lane_q[HOME_EST].port])
  else $error("estimate read ahead differs from the port's estimate");

  // The window is read with no bypass and the estimate with only the stage-8
  // write forwarded, so cs_evq holds an observation of the port that issued
  // in the cycle before.
  port_spacing_a :
  assert property (in_valid_i && $past(in_valid_i) |-> in_obs_i.port != $past(in_obs_i.port))
  else $error("observations of port %0d in consecutive cycles", $sampled(in_obs_i.port));

  // The window tests take t_ns as never below the window's own times.
  logic [T_W-1:0] last_t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_t_q <= '0;
    end else if (in_valid_i) begin
      last_t_q <= in_obs_i.t_ns;
    end
  end

  time_order_a :
  assert property (in_valid_i |-> in_obs_i.t_ns >= last_t_q)
  else $error("observation at t_ns %0d after one at %0d", $sampled(in_obs_i.t_ns), last_t_q);

  for (genvar p = 0; p < NUM_PORT_MAX; p++) begin : g_code_checks
    code_known_a :
    assert property ((code_q[p] != '0) == est_valid_q[p])
    else $error("port %0d code disagrees with its estimate", p);
  end

  response_known_a :
  assert property (rsp_valid_o |-> !$isunknown(rsp_o))
  else $error("egress_rsp unknown");
`endif

endmodule
