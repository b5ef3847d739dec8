// (72,64) Hsiao SECDED decoder, one stage of logic.
//
// The syndrome is compared with every data column to find the bit to flip.
// An odd syndrome that matches no column (three or more flips) is reported
// on dbe_o with the double-bit errors, so dbe_o means uncorrectable.
module cs_secded_dec (
    input  logic [71:0] code_i,
    output logic [63:0] data_o,
    output logic        sbe_o,
    output logic        dbe_o
);

  localparam int DATA_WIDTH = 64;
  localparam int CHECK_WIDTH = 8;

  // Same H as cs_secded_enc
  localparam logic [DATA_WIDTH-1:0] ROW_MASK[CHECK_WIDTH] = '{
      64'hf100_0000_001f_ffff,
      64'he300_000f_ffe0_003f,
      64'hc700_3ff0_03e0_07c1,
      64'h8f0f_c0f0_3c20_7842,
      64'h1f71_c711_c443_8884,
      64'h3eb6_5926_488c_9108,
      64'h7cda_aa4a_9115_2210,
      64'hf8ed_348d_221a_4420
  };

  logic [ DATA_WIDTH-1:0] data_bits;
  logic [CHECK_WIDTH-1:0] check_bits;
  logic [CHECK_WIDTH-1:0] syndrome;
  logic [ DATA_WIDTH-1:0] flip;
  logic                   data_error;
  logic                   check_error;

  assign data_bits  = code_i[DATA_WIDTH-1:0];
  assign check_bits = code_i[DATA_WIDTH+:CHECK_WIDTH];

  // Syndrome
  always_comb begin
    for (int row = 0; row < CHECK_WIDTH; row++) begin
      syndrome[row] = ^(data_bits & ROW_MASK[row]) ^ check_bits[row];
    end
  end

  // Column match
  always_comb begin
    for (int bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin
      logic [CHECK_WIDTH-1:0] column;
      for (int row = 0; row < CHECK_WIDTH; row++) begin
        column[row] = ROW_MASK[row][bit_index];
      end
      flip[bit_index] = (syndrome == column);
    end
  end

  assign data_error  = |flip;
  assign check_error = $onehot(syndrome);

  assign data_o      = data_bits ^ flip;
  assign sbe_o       = data_error | check_error;
  assign dbe_o       = (syndrome != '0) & ~sbe_o;

  // Assertions
`ifndef SYNTHESIS
  flags_exclusive_a :
  assert final ($isunknown(code_i) || !(sbe_o && dbe_o))
  else $error("sbe_o and dbe_o both asserted");

  single_correction_a :
  assert final ($isunknown(code_i) || $countones(flip) <= 1)
  else $error("more than one data bit corrected");
`endif

endmodule
