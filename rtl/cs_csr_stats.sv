// Error and event counters of the control registers.
//
// Every error record bumps the counter of the source and cause it names, so
// all six reporters can land in one cycle and two of them can hit the same
// counter (a channel check and a lane both report for send_req and fb_in).
// Causes 0 (none) and ERR_SBE have no counter here and read as zero, because
// single-bit errors are counted per RAM from the ECC pulses.
module cs_csr_stats
  import cs_pkg::*;
#(
    parameter int unsigned NUM_REPORTER = 6
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic       [NUM_REPORTER-1:0]       err_valid_i,
    input  cs_source_e [NUM_REPORTER-1:0]       err_source_i,
    input  cs_cause_e  [NUM_REPORTER-1:0]       err_cause_i,
    input  logic       [             2:0]       ecc_sbe_i,
    input  logic       [             2:0]       ecc_dbe_i,
    input  logic                                hold_s_i,
    input  logic                                hold_r_i,
    input  logic                                hold_e_i,
    // Error counter read port, indexed by source and cause
    input  logic       [             2:0]       read_source_i,
    input  logic       [             3:0]       read_cause_i,
    output logic       [            31:0]       read_count_o,
    output logic       [             2:0][31:0] sbe_count_o,
    output logic       [             2:0][31:0] dbe_count_o,
    output logic       [            31:0]       hold_s_count_o,
    output logic       [            31:0]       hold_r_count_o,
    output logic       [            31:0]       hold_e_count_o
);

  localparam int unsigned CAUSE_SLOTS = 16;
  localparam int unsigned INCREMENT_W = $clog2(NUM_REPORTER + 1);

  logic [31:0] error_count[NUM_SOURCE][CAUSE_SLOTS];

  // Error counters
  for (genvar source = 0; source < NUM_SOURCE; source++) begin : g_source
    for (genvar cause = 0; cause < CAUSE_SLOTS; cause++) begin : g_cause
      if (cause != int'(ERR_NONE) && cause != int'(ERR_SBE) && cause < NUM_CAUSE) begin : g_counted
        logic [INCREMENT_W-1:0] increment;

        always_comb begin
          increment = '0;
          for (int reporter = 0; reporter < NUM_REPORTER; reporter++) begin
            if (err_valid_i[reporter] && err_source_i[reporter] == cs_source_e'(source)
                && err_cause_i[reporter] == cs_cause_e'(cause)) begin
              increment = increment + 1'b1;
            end
          end
        end

        cs_csr_counter #(
            .INCREMENT_W(INCREMENT_W)
        ) u_counter (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .increment_i(increment),
            .count_o    (error_count[source][cause])
        );
      end else begin : g_empty
        assign error_count[source][cause] = '0;
      end
    end
  end

  assign read_count_o = (int'(read_source_i) < NUM_SOURCE) ?
      error_count[read_source_i][read_cause_i] : '0;

  // ECC counters per RAM
  for (genvar ram = 0; ram < 3; ram++) begin : g_ram
    cs_csr_counter u_sbe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .increment_i(ecc_sbe_i[ram]),
        .count_o    (sbe_count_o[ram])
    );

    cs_csr_counter u_dbe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .increment_i(ecc_dbe_i[ram]),
        .count_o    (dbe_count_o[ram])
    );
  end

  // Issue holds
  cs_csr_counter u_hold_s (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(hold_s_i),
      .count_o    (hold_s_count_o)
  );

  cs_csr_counter u_hold_r (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(hold_r_i),
      .count_o    (hold_r_count_o)
  );

  cs_csr_counter u_hold_e (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(hold_e_i),
      .count_o    (hold_e_count_o)
  );

endmodule
