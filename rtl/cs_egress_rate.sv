// Drain rate of a closed estimator window, delta bytes times 10^9 over the
// window length, from the reciprocal of the length and two 16x16 products.
// The operands enter in stage 1 and the rate leaves registered for stage 7.
module cs_egress_rate
  import cs_pkg::*;
#(
    parameter int unsigned ELAPSED_W = 36,
    parameter int unsigned EST_W = 40
) (
    input  logic                 clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 valid_i,
    input  logic [ELAPSED_W-1:0] elapsed_i,
    input  logic [  DRAIN_W-1:0] delta_i,
    output logic                 valid_o,
    output logic [    EST_W-1:0] rate_o
);

  localparam int unsigned MANT_W = 16;
  localparam int unsigned PRODUCT_W = 2 * MANT_W;
  localparam int unsigned LEAD_W = $clog2(DRAIN_W);
  localparam int unsigned EXP_W = $clog2(ELAPSED_W);
  localparam int unsigned SHIFT_W = 8;
  // 10^9 / 2^14 = 61035.16, truncated
  localparam logic [MANT_W-1:0] NS_SCALE = 16'd61035;

  // ---------------------------------------------------------------------------
  // Stage 1: normalize the byte count, start the reciprocal
  // ---------------------------------------------------------------------------

  logic [LEAD_W-1:0] lead;
  logic [MANT_W-1:0] delta_mant;
  logic              recip_valid;
  logic [MANT_W-1:0] recip_mant;
  logic [ EXP_W-1:0] recip_exp;
  logic              recip_zero;

  always_comb begin
    lead = '0;
    for (int i = 0; i < DRAIN_W; i++) begin
      if (delta_i[i]) lead = LEAD_W'(i);
    end
    if (lead >= LEAD_W'(MANT_W - 1)) begin
      delta_mant = MANT_W'(delta_i >> (lead - LEAD_W'(MANT_W - 1)));
    end else begin
      delta_mant = MANT_W'(delta_i << (LEAD_W'(MANT_W - 1) - lead));
    end
  end

  cs_recip #(
      .IN_W (ELAPSED_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .x_i    (elapsed_i),
      .valid_o(recip_valid),
      .mant_o (recip_mant),
      .exp_o  (recip_exp),
      .zero_o (recip_zero)
  );

  // Index k of the carried values holds them in stage k + 1, so the last
  // one meets the reciprocal in stage 5.
  localparam int unsigned CARRY = 4;

  logic [      CARRY:1]             carry_valid_q;
  logic [      CARRY:1][LEAD_W-1:0] carry_lead_q;
  logic [      CARRY:1]             carry_zero_q;
  logic [   MANT_W-1:0]             s2_mant_q;
  // Only the top half of the scaled bytes is kept, 16 bits as the operands.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0]             scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      CARRY:2][MANT_W-1:0] scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= '0;
    end else begin
      carry_valid_q <= {carry_valid_q[CARRY-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      carry_lead_q[1] <= lead;
      carry_zero_q[1] <= (delta_i == '0);
      s2_mant_q       <= delta_mant;
    end
    for (int s = 2; s <= CARRY; s++) begin
      if (carry_valid_q[s-1]) begin
        carry_lead_q[s] <= carry_lead_q[s-1];
        carry_zero_q[s] <= carry_zero_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: scale the bytes by 10^9 / 2^14
  // ---------------------------------------------------------------------------

  assign scaled = PRODUCT_W'(s2_mant_q) * PRODUCT_W'(NS_SCALE);

  always_ff @(posedge clk_i) begin
    if (carry_valid_q[1]) begin
      scaled_q[2] <= scaled[PRODUCT_W-1:MANT_W];
    end
    for (int s = 3; s <= CARRY; s++) begin
      if (carry_valid_q[s-1]) begin
        scaled_q[s] <= scaled_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: times the reciprocal mantissa, as two rows of 16x8
  // ---------------------------------------------------------------------------

  localparam int unsigned HALF_W = MANT_W / 2;
  localparam int unsigned ROW_W = MANT_W + HALF_W;

  logic        [  ROW_W-1:0] s6_high_q;
  logic        [  ROW_W-1:0] s6_low_q;
  logic signed [SHIFT_W-1:0] s6_shift_q;
  logic                      s6_zero_q;
  logic                      s6_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= carry_valid_q[CARRY];
    end
  end

  // rate = product * 2^(lead - exp - 1)
  always_ff @(posedge clk_i) begin
    if (carry_valid_q[CARRY]) begin
      s6_high_q  <= ROW_W'(scaled_q[CARRY]) * ROW_W'(recip_mant[MANT_W-1:HALF_W]);
      s6_low_q   <= ROW_W'(scaled_q[CARRY]) * ROW_W'(recip_mant[HALF_W-1:0]);
      s6_shift_q <= SHIFT_W'(carry_lead_q[CARRY]) - SHIFT_W'(recip_exp) - SHIFT_W'(1);
      s6_zero_q  <= carry_zero_q[CARRY] || recip_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: sum the rows, align and saturate
  // ---------------------------------------------------------------------------

  logic        [      PRODUCT_W-1:0] product;
  logic signed [        SHIFT_W-1:0] right;
  logic        [PRODUCT_W+EST_W-1:0] aligned;
  logic        [          EST_W-1:0] rate;
  logic                              rate_valid_q;
  logic        [          EST_W-1:0] rate_q;

  assign product = {s6_high_q, HALF_W'(0)} + PRODUCT_W'(s6_low_q);
  assign right   = SHIFT_W'(EST_W) - s6_shift_q;
  assign aligned = {product, EST_W'(0)} >> right;

  always_comb begin
    if (s6_zero_q) begin
      rate = '0;
    end else if (right < 0 || aligned[PRODUCT_W+EST_W-1:EST_W] != '0) begin
      rate = '1;
    end else begin
      rate = aligned[EST_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q <= 1'b0;
    end else begin
      rate_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      rate_q <= rate;
    end
  end

  assign valid_o = rate_valid_q;
  assign rate_o  = rate_q;

  // Assertions
`ifndef SYNTHESIS
  recip_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_valid == carry_valid_q[CARRY])
  else $error("reciprocal latency differs from the carry stages");

  mant_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_valid_q[1] && !carry_zero_q[1] |-> s2_mant_q[MANT_W-1])
  else $error("byte count not normalized");
`endif

endmodule
