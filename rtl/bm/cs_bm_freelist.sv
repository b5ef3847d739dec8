// Free cell addresses. After reset and after a soft reset we hand out the
// never-used addresses 0, 1, 2, ... from a counter, then the freed ones. A
// freed address runs through a delay line into a RAM FIFO, and a prefetch
// buffer keeps the next ones decoded in flops, so an address is ready in every
// cycle while one has finished its delay. The delay line is shortened by the
// FIFO's own latency, so a free in cycle f can be taken in cycle f + free_delay.
module cs_bm_freelist
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic soft_reset_i,

    output logic              ready_o,
    output logic [ADDR_W-1:0] addr_o,
    input  logic              take_i,

    input logic              free_valid_i,
    input logic [ADDR_W-1:0] free_addr_i,

    output logic       err_valid_o,
    output cs_bm_err_t err_o,
    output logic       sbe_o
);

  localparam int unsigned NUM_CELL = CFG.num_cell;
  localparam int unsigned SLOT_W = $clog2(NUM_CELL);
  localparam int unsigned FRESH_W = $clog2(NUM_CELL + 1);
  localparam int unsigned FILL_W = $clog2(NUM_CELL + 1);

  // Write, read issue, read data and the prefetch register, one cycle each
  localparam int unsigned FIFO_LATENCY = 4;
  localparam int unsigned DELAY_STAGES = CFG.free_delay - FIFO_LATENCY;

  // Four entries cover the loop from a take to the read that refills it, so
  // the list can hand out an address in every cycle. A word lost to a
  // double-bit error is never read into the buffer, and the ingress takes
  // without looking at ready_o, so four more entries stand in for up to four
  // lost words while takes come in every cycle. Each cycle without a take
  // wins one back.
  localparam int unsigned PREFETCH_DEPTH = 8;
  localparam int unsigned PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_CELL - 1);
  localparam logic [FRESH_W-1:0] FRESH_END = FRESH_W'(NUM_CELL);

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  logic              line_valid;
  logic [ADDR_W-1:0] line_addr;

  if (DELAY_STAGES > 0) begin : g_delay
    logic [DELAY_STAGES-1:0]             stage_valid_q;
    logic [DELAY_STAGES-1:0][ADDR_W-1:0] stage_addr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= '0;
      end else if (soft_reset_i) begin
        stage_valid_q <= '0;
      end else begin
        stage_valid_q <= {stage_valid_q[DELAY_STAGES-2:0], free_valid_i};
      end
    end

    always_ff @(posedge clk_i) begin
      stage_addr_q <= {stage_addr_q[DELAY_STAGES-2:0], free_addr_i};
    end

    assign line_valid = stage_valid_q[DELAY_STAGES-1];
    assign line_addr  = stage_addr_q[DELAY_STAGES-1];
  end else begin : g_no_delay
    assign line_valid = free_valid_i && !soft_reset_i;
    assign line_addr  = free_addr_i;
  end

  // ---------------------------------------------------------------------------
  // RAM FIFO
  // ---------------------------------------------------------------------------

  // The data half of the code word is the address itself.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                71:0]             write_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     FREE_WORD_W-1:0]             write_word;
  logic [     FREE_WORD_W-1:0]             read_word;
  logic [          SLOT_W-1:0]             write_slot_q;
  logic [          SLOT_W-1:0]             read_slot_q;
  logic [          FILL_W-1:0]             fill_q;
  logic                                    read_issue;

  // Read pipeline: the slot read, one and two cycles after the issue
  logic [                 1:0]             pending_q;
  logic [                 1:0][SLOT_W-1:0] pending_slot_q;

  logic [PREFETCH_COUNT_W-1:0]             prefetch_count_q;
  logic [PREFETCH_COUNT_W-1:0]             prefetch_count;
  logic [  PREFETCH_COUNT_W:0]             prefetch_claimed;

  cs_secded_enc u_encode (
      .data_i(64'(line_addr)),
      .code_o(write_code)
  );

  assign write_word = {write_code[71:64], line_addr};

  // A slot can be read from the cycle after its write, and a read is issued
  // only while the prefetch buffer has room for it and every read in flight.
  assign prefetch_claimed = (PREFETCH_COUNT_W + 1)'(prefetch_count)
      + (PREFETCH_COUNT_W + 1)'(pending_q[0]) + (PREFETCH_COUNT_W + 1)'(pending_q[1]);
  assign read_issue = (fill_q != '0) && (prefetch_claimed < (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH))
      && !soft_reset_i;

  cs_ram_1r1w #(
      .WIDTH(FREE_WORD_W),
      .DEPTH(NUM_CELL)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_issue),
      .raddr_i(read_slot_q),
      .rdata_o(read_word),
      .we_i   (line_valid),
      .waddr_i(write_slot_q),
      .wdata_i(write_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      fill_q       <= '0;
      pending_q    <= '0;
    end else if (soft_reset_i) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      fill_q       <= '0;
      pending_q    <= '0;
    end else begin
      if (line_valid) begin
        write_slot_q <= (write_slot_q == LAST_SLOT) ? '0 : write_slot_q + 1'b1;
      end
      if (read_issue) begin
        read_slot_q <= (read_slot_q == LAST_SLOT) ? '0 : read_slot_q + 1'b1;
      end
      fill_q    <= fill_q + FILL_W'(line_valid) - FILL_W'(read_issue);
      pending_q <= {pending_q[0], read_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pending_slot_q <= {pending_slot_q[0], read_slot_q};
  end

  // ---------------------------------------------------------------------------
  // Read check
  // ---------------------------------------------------------------------------

  logic [63:0] read_data;
  logic        read_sbe;
  logic        read_dbe;
  logic        read_lost;
  logic        read_good;

  cs_secded_dec u_decode (
      .code_i({read_word[FREE_WORD_W-1-:ECC_W], 64'(read_word[ADDR_W-1:0])}),
      .data_o(read_data),
      .sbe_o (read_sbe),
      .dbe_o (read_dbe)
  );

  // A correction that lands above the address field came from three or more
  // flips, so that word is dropped like a double-bit error.
  assign read_lost = pending_q[1] && (read_dbe || (read_data[63:ADDR_W] != '0));
  assign read_good = pending_q[1] && !read_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      sbe_o       <= 1'b0;
    end else if (soft_reset_i) begin
      err_valid_o <= 1'b0;
      sbe_o       <= 1'b0;
    end else begin
      err_valid_o <= read_lost;
      sbe_o       <= read_good && read_sbe;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_lost) begin
      err_o.code      <= BERR_FREE_DBE;
      err_o.malformed <= MAL_NONE;
      err_o.where     <= '0;
      err_o.prio      <= '0;
      err_o.addr      <= ADDR_W'(pending_slot_q[1]);
      err_o.count     <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch buffer
  // ---------------------------------------------------------------------------

  logic [PREFETCH_DEPTH-1:0][ADDR_W-1:0] prefetch_q;
  logic [PREFETCH_PTR_W-1:0]             prefetch_head_q;
  logic [PREFETCH_PTR_W-1:0]             prefetch_tail_q;
  logic                                  prefetch_pop;
  logic                                  prefetch_pop_q;
  logic [PREFETCH_PTR_W-1:0]             prefetch_head;

  // Like the counter, the buffer takes a pop into its head and count a cycle
  // later, because the pop comes late.
  assign prefetch_head  = prefetch_head_q + PREFETCH_PTR_W'(prefetch_pop_q);
  assign prefetch_count = prefetch_count_q - PREFETCH_COUNT_W'(prefetch_pop_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
      prefetch_pop_q   <= 1'b0;
    end else if (soft_reset_i) begin
      prefetch_head_q  <= '0;
      prefetch_tail_q  <= '0;
      prefetch_count_q <= '0;
      prefetch_pop_q   <= 1'b0;
    end else begin
      if (read_good) begin
        prefetch_tail_q <= prefetch_tail_q + 1'b1;
      end
      prefetch_head_q  <= prefetch_head;
      prefetch_count_q <= prefetch_count + PREFETCH_COUNT_W'(read_good);
      prefetch_pop_q   <= prefetch_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_good) begin
      prefetch_q[prefetch_tail_q] <= read_data[ADDR_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-out
  // ---------------------------------------------------------------------------

  // The take comes late in the cycle, so the counter adds it a cycle later
  // and the next address is the sum of the counter and the last take.
  logic [FRESH_W-1:0] fresh_q;
  logic               fresh_take_q;
  logic [FRESH_W-1:0] fresh;
  logic               fresh_left;

  assign fresh        = fresh_q + FRESH_W'(fresh_take_q);
  assign fresh_left   = (fresh != FRESH_END);
  assign prefetch_pop = take_i && !fresh_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q      <= '0;
      fresh_take_q <= 1'b0;
    end else if (soft_reset_i) begin
      fresh_q      <= '0;
      fresh_take_q <= 1'b0;
    end else begin
      fresh_q      <= fresh;
      fresh_take_q <= take_i && fresh_left;
    end
  end

  assign ready_o = fresh_left || (prefetch_count != '0);
  assign addr_o  = fresh_left ? ADDR_W'(fresh) : prefetch_q[prefetch_head];

  // Assertions
`ifndef SYNTHESIS
  if (CFG.free_delay < FIFO_LATENCY) begin : g_delay_check
    $error("cs_bm_freelist needs free_delay of at least %0d", FIFO_LATENCY);
  end
  if (NUM_CELL < 2 || NUM_CELL > NUM_CELL_MAX) begin : g_size_check
    $error("cs_bm_freelist: num_cell out of range");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); controls_known_a :
  assert property (!$isunknown({take_i, free_valid_i, soft_reset_i}))
  else $error("free list control unknown");

  take_when_empty_a :
  assert property (take_i |-> ready_o)
  else $error("address taken while the free list is empty");

  free_in_range_a :
  assert property (free_valid_i |-> int'(free_addr_i) < int'(NUM_CELL))
  else $error("freed address %0d out of range", free_addr_i);

  fill_range_a :
  assert property (fill_q <= FILL_W'(NUM_CELL))
  else $error("RAM FIFO holds %0d entries", $sampled(fill_q));

  fill_matches_slots_a :
  assert property ((int'(write_slot_q) - int'(read_slot_q) + int'(NUM_CELL)) % int'(NUM_CELL)
      == int'(fill_q) % int'(NUM_CELL))
  else $error("FIFO slots disagree with its fill %0d", $sampled(fill_q));

  prefetch_range_a :
  assert property (prefetch_claimed <= (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH))
  else $error("prefetch buffer overrun");

  prefetch_pointers_a :
  assert property (prefetch_tail_q - prefetch_head == PREFETCH_PTR_W'(prefetch_count))
  else $error("prefetch pointers disagree with its count");

  // Every address that has left the counter is in use, in the delay line, in
  // the FIFO, in a read, in the prefetch buffer or lost to a double-bit error.
  // This count is kept by the assertions alone.
  int in_use_q;
  int lost_q;
  int delay_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= 0;
      lost_q   <= 0;
    end else if (soft_reset_i) begin
      in_use_q <= 0;
      lost_q   <= 0;
    end else begin
      in_use_q <= in_use_q + int'(take_i) - int'(free_valid_i);
      lost_q   <= lost_q + int'(read_lost);
    end
  end

  if (DELAY_STAGES > 0) begin : g_delay_count
    assign delay_count = $countones(g_delay.stage_valid_q);
  end else begin : g_no_delay_count
    assign delay_count = 0;
  end

  addresses_conserved_a :
  assert property (int'(fresh) == in_use_q + delay_count + int'(fill_q)
      + int'(pending_q[0]) + int'(pending_q[1]) + int'(prefetch_count) + lost_q)
  else $error("free list lost or duplicated an address");
`endif

endmodule
