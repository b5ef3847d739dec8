// Unit test of the SECDED encoder and decoder.
module tb_cs_secded;

  localparam int unsigned DATA_WIDTH = 64;
  localparam int unsigned CHECK_WIDTH = 8;
  localparam int unsigned CODE_WIDTH = DATA_WIDTH + CHECK_WIDTH;
  localparam int unsigned RANDOM_WORDS = 3000;
  localparam int unsigned DOUBLE_FLIPS_PER_WORD = 40;
  localparam int unsigned EXHAUSTIVE_WORDS = 4;

  logic        [ DATA_WIDTH-1:0] data;
  logic        [ CODE_WIDTH-1:0] code;
  logic        [ CODE_WIDTH-1:0] received;
  logic        [ DATA_WIDTH-1:0] corrected;
  logic                          sbe;
  logic                          dbe;

  int unsigned                   errors = 0;
  int unsigned                   checks = 0;

  logic        [CHECK_WIDTH-1:0] column     [DATA_WIDTH];

  cs_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  cs_secded_dec u_dec (
      .code_i(received),
      .data_o(corrected),
      .sbe_o (sbe),
      .dbe_o (dbe)
  );

  // Reference H, built column by column
  function automatic void build_columns();
    int index = 0;
    for (int a = 0; a < CHECK_WIDTH; a++) begin
      for (int b = a + 1; b < CHECK_WIDTH; b++) begin
        for (int c = b + 1; c < CHECK_WIDTH; c++) begin
          column[index] = '0;
          column[index][a] = 1'b1;
          column[index][b] = 1'b1;
          column[index][c] = 1'b1;
          index++;
        end
      end
    end
    for (int shift = 0; shift < CHECK_WIDTH; shift++) begin
      column[index] = 8'h1f << shift | 8'h1f >> (CHECK_WIDTH - shift);
      index++;
    end
    if (index != DATA_WIDTH) $fatal(1, "reference H has %0d columns", index);
  endfunction

  function automatic logic [CODE_WIDTH-1:0] reference_encode(logic [DATA_WIDTH-1:0] value);
    logic [CHECK_WIDTH-1:0] check = '0;
    for (int i = 0; i < DATA_WIDTH; i++) begin
      if (value[i]) check ^= column[i];
    end
    return {check, value};
  endfunction

  function automatic logic [DATA_WIDTH-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  task automatic expect_result(string what, logic [DATA_WIDTH-1:0] expected_data,
                               logic expected_sbe, logic expected_dbe, logic check_data);
    checks++;
    if ((check_data && corrected !== expected_data) || sbe !== expected_sbe
        || dbe !== expected_dbe) begin
      errors++;
      $error("%s: data %h code %h received %h -> data %h sbe %b dbe %b, expected %h sbe %b dbe %b",
             what, data, code, received, corrected, sbe, dbe, expected_data, expected_sbe,
             expected_dbe);
    end
  endtask

  task automatic check_word(logic [DATA_WIDTH-1:0] value, bit all_pairs);
    logic [CODE_WIDTH-1:0] expected_code;
    int first;
    int second;

    data = value;
    received = reference_encode(value);
    #1;
    expected_code = reference_encode(value);
    checks++;
    if (code !== expected_code) begin
      errors++;
      $error("encode %h: got %h, expected %h", value, code, expected_code);
    end

    // Clean word
    received = expected_code;
    #1;
    expect_result("clean", value, 1'b0, 1'b0, 1'b1);

    // Every single flip, data and check bits
    for (int position = 0; position < CODE_WIDTH; position++) begin
      received = expected_code;
      received[position] = ~received[position];
      #1;
      expect_result($sformatf("single flip %0d", position), value, 1'b1, 1'b0, 1'b1);
    end

    // Double flips
    if (all_pairs) begin
      for (first = 0; first < CODE_WIDTH; first++) begin
        for (second = first + 1; second < CODE_WIDTH; second++) begin
          received = expected_code;
          received[first] = ~received[first];
          received[second] = ~received[second];
          #1;
          expect_result($sformatf("double flip %0d %0d", first, second), value, 1'b0, 1'b1, 1'b0);
        end
      end
    end else begin
      for (int trial = 0; trial < DOUBLE_FLIPS_PER_WORD; trial++) begin
        first  = $urandom_range(CODE_WIDTH - 1);
        second = $urandom_range(CODE_WIDTH - 2);
        if (second >= first) second++;
        received = expected_code;
        received[first] = ~received[first];
        received[second] = ~received[second];
        #1;
        expect_result($sformatf("double flip %0d %0d", first, second), value, 1'b0, 1'b1, 1'b0);
      end
    end
  endtask

  initial begin
    build_columns();

    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int i = 0; i < EXHAUSTIVE_WORDS; i++) check_word(random_word(), 1'b1);
    for (int i = 0; i < DATA_WIDTH; i++) check_word(64'd1 << i, 1'b0);
    for (int i = 0; i < RANDOM_WORDS; i++) check_word(random_word(), 1'b0);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
