// (72,64) Hsiao SECDED encoder.
module cs_secded_enc (
    input  logic [63:0] data_i,
    output logic [71:0] code_o
);

  localparam int DATA_WIDTH = 64;
  localparam int CHECK_WIDTH = 8;

  // Row r of H over the data bits. The data columns are the 56 weight-3
  // codes, taken in lexicographic order of their set bits (8'h07, 8'h0b,
  // 8'h13, ...), then 8'h1f rotated left by 0 to 7. Every row then holds 26
  // ones, and check bit r has the unit column.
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

  always_comb begin
    code_o[DATA_WIDTH-1:0] = data_i;
    for (int row = 0; row < CHECK_WIDTH; row++) begin
      code_o[DATA_WIDTH+row] = ^(data_i & ROW_MASK[row]);
    end
  end

endmodule
