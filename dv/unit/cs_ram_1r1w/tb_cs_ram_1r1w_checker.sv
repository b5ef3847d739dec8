// Random reads and writes on one cs_ram_1r1w against a reference array.
module tb_cs_ram_1r1w_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter string NAME = "ram"
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   reads_checked_o,
    output int   collisions_o
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned LATENCY = 2;
  localparam int unsigned HOT_WORDS = 4;

  typedef struct {
    bit               valid;
    bit               known;
    int unsigned      address;
    logic [WIDTH-1:0] data;
  } expectation_t;

  logic                          re;
  logic         [ADDR_WIDTH-1:0] raddr;
  logic         [     WIDTH-1:0] rdata;
  logic                          we;
  logic         [ADDR_WIDTH-1:0] waddr;
  logic         [     WIDTH-1:0] wdata;

  logic         [     WIDTH-1:0] reference[  DEPTH];
  bit                            written  [  DEPTH];
  expectation_t                  pending  [LATENCY];
  int unsigned                   hot_base;

  cs_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i++) value[i] = 1'($urandom());
    return value;
  endfunction

  // Addresses cluster on a few hot words half the time, so reads often meet
  // a write to the same word in the same or a recent cycle.
  function automatic int unsigned random_address();
    if ($urandom_range(1) == 0) return (hot_base + $urandom_range(HOT_WORDS - 1)) % DEPTH;
    return $urandom_range(DEPTH - 1);
  endfunction

  task automatic step();
    expectation_t current;

    // Read issued two cycles ago
    if (pending[LATENCY-1].valid && pending[LATENCY-1].known) begin
      reads_checked_o++;
      if (rdata !== pending[LATENCY-1].data) begin
        errors_o++;
        $error("%s: read of word %0d returned %h, expected %h", NAME, pending[LATENCY-1].address,
               rdata, pending[LATENCY-1].data);
      end
    end
    for (int i = LATENCY - 1; i > 0; i--) pending[i] = pending[i-1];

    // New stimulus
    if ($urandom_range(63) == 0) hot_base = $urandom_range(DEPTH - 1);
    re = run_i && $urandom_range(9) < 7;
    we = run_i && $urandom_range(9) < 6;
    raddr = ADDR_WIDTH'(random_address());
    waddr = ADDR_WIDTH'(random_address());
    if (re && we && $urandom_range(3) == 0) waddr = raddr;
    wdata = random_data();

    // The read sees the array before this cycle's write
    current.valid = re;
    current.address = 32'(raddr);
    current.known = written[raddr];
    current.data = reference[raddr];
    pending[0] = current;
    if (re && we && raddr == waddr) collisions_o++;

    if (we) begin
      reference[waddr] = wdata;
      written[waddr]   = 1'b1;
    end
  endtask

  // Inputs change and outputs are checked on the falling edge
  initial begin
    errors_o = 0;
    reads_checked_o = 0;
    collisions_o = 0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    hot_base = 0;
    foreach (written[i]) written[i] = 1'b0;
    foreach (pending[i]) pending[i].valid = 1'b0;

    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        foreach (pending[i]) pending[i].valid = 1'b0;
        re = 1'b0;
        we = 1'b0;
      end else begin
        step();
      end
    end
  end

endmodule
