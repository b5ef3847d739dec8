// 1R1W RAM wrapper with a read latency of two cycles.
//
// Arrays of up to 4,096 bits are flops, read into a register and then into
// the output register. Larger arrays are tiled from fakeregfile_128x64 in
// depth and width, and the macro's read data goes through the same output
// register. Either way a read and a write to one address in the same cycle
// return the old data, and the array itself is never reset.
module cs_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  re_i,
    input  logic [ADDR_WIDTH-1:0] raddr_i,
    output logic [     WIDTH-1:0] rdata_o,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] waddr_i,
    input  logic [     WIDTH-1:0] wdata_i
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > FLOP_LIMIT_BITS;

  logic             read_q;
  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] rdata_q;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_WORDS = 128;
    localparam int unsigned TILE_BITS = 64;
    localparam int unsigned TILE_ADDR_WIDTH = 7;
    localparam int unsigned BANKS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
    localparam int unsigned SLICES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
    localparam int unsigned PADDED_WIDTH = SLICES * TILE_BITS;
    localparam int unsigned BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned BANK_SLOTS = 2 ** BANK_WIDTH;

    logic [TILE_ADDR_WIDTH-1:0] read_word;
    logic [TILE_ADDR_WIDTH-1:0] write_word;
    logic [     BANK_WIDTH-1:0] read_bank;
    logic [     BANK_WIDTH-1:0] write_bank;
    logic [     BANK_WIDTH-1:0] read_bank_q;
    logic [   PADDED_WIDTH-1:0] padded_wdata;
    logic [   PADDED_WIDTH-1:0] padded_wmask;
    // Bits above WIDTH in the last slice are never written or read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PADDED_WIDTH-1:0] bank_rdata   [BANK_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_split
      assign read_word  = raddr_i[TILE_ADDR_WIDTH-1:0];
      assign write_word = waddr_i[TILE_ADDR_WIDTH-1:0];
      assign read_bank  = raddr_i[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign write_bank = waddr_i[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_single_bank
      assign read_word  = TILE_ADDR_WIDTH'(raddr_i);
      assign write_word = TILE_ADDR_WIDTH'(waddr_i);
      assign read_bank  = '0;
      assign write_bank = '0;
    end

    // Unused width tied off
    assign padded_wdata = PADDED_WIDTH'(wdata_i);
    assign padded_wmask = PADDED_WIDTH'({WIDTH{1'b1}});

    // Missing banks read as zero, so the read mux is defined for every index.
    for (genvar bank = BANKS; bank < BANK_SLOTS; bank++) begin : g_no_bank
      assign bank_rdata[bank] = '0;
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_read;
      logic bank_write;

      assign bank_read  = re_i && (read_bank == BANK_WIDTH'(bank));
      assign bank_write = we_i && (write_bank == BANK_WIDTH'(bank));

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        fakeregfile_128x64 u_regfile (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .rdata_out(bank_rdata[bank][slice*TILE_BITS+:TILE_BITS]),
            .wen_in   (bank_write),
            .ren_in   (bank_read),
            .raddr_in (read_word),
            .waddr_in (write_word),
            .wdata_in (padded_wdata[slice*TILE_BITS+:TILE_BITS]),
            .wmask_in (padded_wmask[slice*TILE_BITS+:TILE_BITS])
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign array_rdata = bank_rdata[read_bank_q][WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] memory_rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        memory_rdata_q <= memory[raddr_i];
      end
    end

    assign array_rdata = memory_rdata_q;
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= array_rdata;
    end
  end

  assign rdata_o = rdata_q;

  // Assertions
`ifndef SYNTHESIS
  if (WIDTH < 1 || DEPTH < 2) begin : g_size_check
    $error("cs_ram_1r1w needs WIDTH >= 1 and DEPTH >= 2");
  end

  enables_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({re_i, we_i}))
  else $error("read or write enable unknown");

  read_address_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i))
  else $error("read address unknown");

  write_address_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i))
  else $error("write address unknown");

  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range_check
    read_address_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> raddr_i < ADDR_WIDTH'(DEPTH))
    else $error("read address %0d out of range", raddr_i);

    write_address_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> waddr_i < ADDR_WIDTH'(DEPTH))
    else $error("write address %0d out of range", waddr_i);
  end
`endif

endmodule
