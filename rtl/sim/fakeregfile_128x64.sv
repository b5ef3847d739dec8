// Simulation model of the ASAP7 fakeregfile_128x64 register file (1R1W,
// write mask). Simulation only: synthesis takes the macro from its Liberty.
//
// Enables are active high and a mask bit of 1 writes its data bit. rdata_out
// is X after any edge of rclk without a read, so a caller that samples it
// outside a read shows up in four-state simulation. Reads take the array
// before any write on the same edge.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 128;
  localparam int BITS = 64;

  logic [BITS-1:0] memory[WORDS];

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Write port. A plain always block, so that testbenches may flip stored
  // bits to model RAM errors.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      // An unknown enable or address spoils the rows it may reach. Only an
      // unknown input gets here, so coverage leaves it out.
      /* verilator coverage_off */
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < WORDS; word++) begin
          memory[word] <= 'x;
        end
      end else begin
        memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | ({BITS{1'bx}} & wmask_in);
      end
      /* verilator coverage_on */
    end
  end

endmodule
