// Unit test of the reciprocal: narrow and wide variants, each at two operand widths.
module tb_cs_recip;

  localparam int unsigned RANDOM_OPERANDS = 100000;
  localparam int unsigned BUBBLE_OPERANDS = 20000;
  localparam int unsigned DRAIN_CYCLES = 10;
  localparam int unsigned IN_FLIGHT = 3;

  // Documented bounds on the relative error
  localparam real NARROW_BOUND_X = 2.0 ** -14.6;
  localparam real NARROW_BOUND_MANT = 2.0 ** -15.4;
  localparam real WIDE_BOUND_X = 2.0 ** -22.6;
  localparam real WIDE_BOUND_MANT = 2.0 ** -23.8;

  logic               clk;
  logic               rst_n;
  logic               valid;
  logic        [63:0] x;
  int unsigned        issued;

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  cs_recip_lane #(
      .IN_W(64),
      .OUT_W(16),
      .BOUND_X(NARROW_BOUND_X),
      .BOUND_MANT(NARROW_BOUND_MANT)
  ) u_narrow (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .x_i    (x[63:0])
  );

  cs_recip_lane #(
      .IN_W(54),
      .OUT_W(16),
      .BOUND_X(NARROW_BOUND_X),
      .BOUND_MANT(NARROW_BOUND_MANT)
  ) u_narrow_rate (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .x_i    (x[53:0])
  );

  cs_recip_lane #(
      .IN_W(64),
      .OUT_W(24),
      .BOUND_X(WIDE_BOUND_X),
      .BOUND_MANT(WIDE_BOUND_MANT)
  ) u_wide (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .x_i    (x[63:0])
  );

  cs_recip_lane #(
      .IN_W(20),
      .OUT_W(24),
      .BOUND_X(WIDE_BOUND_X),
      .BOUND_MANT(WIDE_BOUND_MANT)
  ) u_wide_short (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .x_i    (x[19:0])
  );

  task automatic drive(logic [63:0] operand);
    @(negedge clk);
    valid = 1'b1;
    x = operand;
    issued++;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      valid = 1'b0;
      x = {$urandom, $urandom};
    end
  endtask

  // Random operand of random bit length
  function automatic logic [63:0] random_operand();
    return {$urandom, $urandom} >> $urandom_range(63, 0);
  endfunction

  initial begin
    logic [63:0] operand;
    int unsigned errors;

    rst_n  = 1'b0;
    valid  = 1'b0;
    issued = 0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;

    // Every 16-bit mantissa, back to back, at a random exponent
    for (int unsigned m = 1 << 15; m < 1 << 16; m++) begin
      drive(64'(m) << $urandom_range(48, 0));
    end

    // Small operands, edges and powers of two
    for (int unsigned value = 0; value < 4096; value++) drive(64'(value));
    drive('1);
    for (int k = 0; k < 64; k++) begin
      drive(64'(1) << k);
      drive((64'(1) << k) - 1);
      drive((64'(1) << k) + 1);
      drive('1 >> k);
    end

    // 24-bit mantissas at both ends and around every seed interval
    for (int unsigned i = 0; i < 256; i++) begin
      operand = 64'(1 << 23) + (64'(i) << 15);
      drive(operand);
      drive(operand - 1);
      drive(operand + 1);
      drive((operand + 255) << $urandom_range(40, 0));
    end
    drive(64'((1 << 24) - 1));
    drive(64'((1 << 24) - 1) << 40);

    // Random full-width operands
    for (int unsigned n = 0; n < RANDOM_OPERANDS; n++) drive(random_operand());

    // Every 24-bit mantissa, back to back, at a random exponent
    for (int unsigned n = 0; n < 1 << 23; n++) begin
      drive((64'(1 << 23) + 64'(n)) << $urandom_range(40, 0));
    end

    // Random bubbles
    for (int unsigned n = 0; n < BUBBLE_OPERANDS; n++) begin
      if ($urandom_range(1, 0) == 1) drive(random_operand());
      else idle(1);
    end
    idle(DRAIN_CYCLES);

    // Reset with results in flight in both variants, then an operand in
    // the first cycle after it
    for (int unsigned n = 0; n < IN_FLIGHT; n++) drive(random_operand());
    @(posedge clk);
    #1 rst_n = 1'b0;
    valid = 1'b0;
    idle(2);
    rst_n = 1'b1;
    valid = 1'b1;
    x = 64'd12345;
    issued++;
    drive(64'd1);
    idle(DRAIN_CYCLES);

    u_narrow.report();
    u_narrow_rate.report();
    u_wide.report();
    u_wide_short.report();

    errors = u_narrow.errors + u_narrow_rate.errors + u_wide.errors + u_wide_short.errors;
    if (u_narrow.results != issued - IN_FLIGHT || u_wide.results != issued - IN_FLIGHT) begin
      errors++;
      $error("%0d operands issued, %0d and %0d results", issued, u_narrow.results, u_wide.results);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
