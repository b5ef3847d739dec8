// One row RAM of the context memory with its SECDED codes, write-back
// history and read bypass.
//
// A row is read at stage 0, decoded word by word at stage 2 and handed out at
// stage 3 together with the bypass. Write-backs enter the history register
// and reach the RAM one cycle later from there, so a read at stage 0 misses
// write-backs of the cycle before its issue and of the three cycles after it.
// The bypass looks for exactly these in history entries 1 to 4.
module cs_ctxmem_store
  import cs_pkg::*;
#(
    parameter  int unsigned WORDS   = SROW_WORDS,
    parameter  int unsigned DEPTH   = 4096,
    parameter  int unsigned HISTORY = 10,
    localparam int unsigned ROW_W   = WORDS * WORD_W,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // init sweep
    input  logic                         init_we_i,
    input  logic [ADDR_W-1:0]            init_addr_i,
    // read, stage 0
    input  logic                         re_i,
    input  logic [ADDR_W-1:0]            raddr_i,
    // corrected RAM row and bypass, stage 3
    output logic [ ROW_W-1:0]            ram_row_o,
    output logic [ WORDS-1:0]            sbe_o,
    output logic [ WORDS-1:0]            dbe_o,
    output logic                         bypass_hit_o,
    output logic [ ROW_W-1:0]            bypass_row_o,
    // write-back
    input  logic                         wb_valid_i,
    input  logic [ADDR_W-1:0]            wb_addr_i,
    input  logic [ ROW_W-1:0]            wb_row_i,
    output logic [ HISTORY:1][ROW_W-1:0] hist_o
);

  localparam int unsigned CODE_ROW_W = WORDS * CODE_W;
  localparam int unsigned BYPASS = 4;
  localparam int unsigned READ_STAGES = 3;

  logic [CODE_ROW_W-1:0]             ram_rdata;
  logic                              ram_we;
  logic [    ADDR_W-1:0]             ram_waddr;
  logic [CODE_ROW_W-1:0]             ram_wdata;
  logic [CODE_ROW_W-1:0]             encoded_row;
  logic [     ROW_W-1:0]             decoded_row;
  logic [     WORDS-1:0]             decoded_sbe;
  logic [     WORDS-1:0]             decoded_dbe;

  logic [     ROW_W-1:0]             row_q;
  logic [     WORDS-1:0]             sbe_q;
  logic [     WORDS-1:0]             dbe_q;

  logic [ READ_STAGES:1]             read_valid_q;
  logic [ READ_STAGES:1][ADDR_W-1:0] read_addr_q;

  logic [     HISTORY:1]             hist_valid_q;
  logic [     HISTORY:1][ADDR_W-1:0] hist_addr_q;
  logic [     HISTORY:1][ ROW_W-1:0] hist_row_q;

  // RAM write port: init sweep, else the newest history entry. An all-zero
  // word is a valid codeword, so the sweep needs no encoder.
  for (genvar word = 0; word < WORDS; word++) begin : g_encode
    cs_secded_enc u_enc (
        .data_i(hist_row_q[1][word*WORD_W+:WORD_W]),
        .code_o(encoded_row[word*CODE_W+:CODE_W])
    );
  end

  assign ram_we    = init_we_i || hist_valid_q[1];
  assign ram_waddr = init_we_i ? init_addr_i : hist_addr_q[1];
  assign ram_wdata = init_we_i ? '0 : encoded_row;

  cs_ram_1r1w #(
      .WIDTH(CODE_ROW_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // Decode, stage 2
  for (genvar word = 0; word < WORDS; word++) begin : g_decode
    cs_secded_dec u_dec (
        .code_i(ram_rdata[word*CODE_W+:CODE_W]),
        .data_o(decoded_row[word*WORD_W+:WORD_W]),
        .sbe_o (decoded_sbe[word]),
        .dbe_o (decoded_dbe[word])
    );
  end

  always_ff @(posedge clk_i) begin
    row_q <= decoded_row;
    sbe_q <= decoded_sbe;
    dbe_q <= decoded_dbe;
  end

  assign ram_row_o = row_q;
  assign sbe_o     = read_valid_q[READ_STAGES] ? sbe_q : '0;
  assign dbe_o     = read_valid_q[READ_STAGES] ? dbe_q : '0;

  // Read address of stages 1 to 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_addr_q  <= '0;
    end else begin
      read_valid_q <= {read_valid_q[READ_STAGES-1:1], re_i};
      read_addr_q  <= {read_addr_q[READ_STAGES-1:1], raddr_i};
    end
  end

  // History, entry j written back j cycles ago. An empty slot holds zeros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      hist_addr_q  <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[HISTORY-1:1], wb_valid_i};
      hist_addr_q  <= {hist_addr_q[HISTORY-1:1], wb_valid_i ? wb_addr_i : ADDR_W'(0)};
    end
  end

  always_ff @(posedge clk_i) begin
    hist_row_q <= {hist_row_q[HISTORY-1:1], wb_valid_i ? wb_row_i : ROW_W'(0)};
  end

  assign hist_o = hist_row_q;

  // Bypass, newest match wins. Without a read at stage 3 the hit means nothing.
  always_comb begin
    bypass_hit_o = 1'b0;
    bypass_row_o = hist_row_q[BYPASS];
    for (int entry = BYPASS; entry >= 1; entry--) begin
      if (hist_valid_q[entry] && hist_addr_q[entry] == read_addr_q[READ_STAGES]) begin
        bypass_hit_o = 1'b1;
        bypass_row_o = hist_row_q[entry];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (HISTORY < BYPASS) begin : g_history_check
    $error("cs_ctxmem_store needs HISTORY >= %0d", BYPASS);
  end

  sweep_or_write_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_we_i && hist_valid_q[1]))
  else $error("write-back during the init sweep");

  write_back_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> !$isunknown(
      {wb_addr_i, wb_row_i}
  ))
  else $error("write-back with unknown address or row");

  read_during_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_we_i && re_i))
  else $error("read during the init sweep");
`endif

endmodule
