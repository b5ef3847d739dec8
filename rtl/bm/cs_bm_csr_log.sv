// Error log: a staging register per reporter and a flop FIFO.
//
// Up to three error records arrive in one cycle. They are registered, then
// written in one cycle in a fixed order (ingress, free list, queues) into as
// many free entries as there are, and the ones that find no entry are counted
// as dropped. LOG_POP removes the head. An entry that meets a full log is
// dropped even when a pop frees an entry in the same cycle.
module cs_bm_csr_log
  import cs_bm_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    localparam int unsigned NUM_REPORTER = 3,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          soft_reset_i,
    // Reporters in write order
    input  logic       [NUM_REPORTER-1:0] err_valid_i,
    input  cs_bm_err_t [NUM_REPORTER-1:0] err_i,
    // LOG_POP and the head
    input  logic                          pop_i,
    output logic                          head_valid_o,
    output cs_bm_err_t                    head_o,
    // LOG_LEVEL, LOG_DROPPED and interrupt events
    output logic       [     LEVEL_W-1:0] level_o,
    output logic       [            31:0] dropped_count_o,
    output logic                          logged_o,
    output logic                          dropped_o
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned RANK_W = $clog2(NUM_REPORTER + 1);

  cs_bm_err_t                                   storage_q     [DEPTH];
  logic       [   POINTER_W-1:0]                write_ptr_q;
  logic       [   POINTER_W-1:0]                read_ptr_q;
  logic       [     LEVEL_W-1:0]                level_q;
  logic       [NUM_REPORTER-1:0]                stage_valid_q;
  cs_bm_err_t [NUM_REPORTER-1:0]                stage_q;
  logic       [NUM_REPORTER-1:0][   RANK_W-1:0] rank;
  logic       [NUM_REPORTER-1:0]                store;
  logic       [NUM_REPORTER-1:0][POINTER_W-1:0] slot;
  logic       [      RANK_W-1:0]                stored;
  logic       [      RANK_W-1:0]                lost;
  logic       [     LEVEL_W-1:0]                space;
  logic                                         pop;
  logic                                         logged_q;
  logic                                         dropped_q;
  logic       [      RANK_W-1:0]                lost_q;

  function automatic logic [POINTER_W-1:0] advance(logic [POINTER_W-1:0] pointer,
                                                   logic [RANK_W-1:0] steps);
    logic [POINTER_W:0] sum;
    sum = (POINTER_W + 1)'(pointer) + (POINTER_W + 1)'(steps);
    if (sum >= (POINTER_W + 1)'(DEPTH)) begin
      sum = sum - (POINTER_W + 1)'(DEPTH);
    end
    return POINTER_W'(sum);
  endfunction

  // Staging
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= soft_reset_i ? '0 : err_valid_i;
      stage_q       <= err_i;
    end
  end

  // Write order and free entries
  assign space = LEVEL_W'(DEPTH) - level_q;

  always_comb begin
    stored = '0;
    lost   = '0;
    for (int r = 0; r < NUM_REPORTER; r++) begin
      rank[r]  = stored;
      store[r] = stage_valid_q[r] && LEVEL_W'(rank[r]) < space;
      slot[r]  = advance(write_ptr_q, rank[r]);
      if (store[r]) begin
        stored = stored + 1'b1;
      end else if (stage_valid_q[r]) begin
        lost = lost + 1'b1;
      end
    end
  end

  assign pop = pop_i && level_q != '0;

  // Storage
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NUM_REPORTER; r++) begin
      if (store[r]) begin
        storage_q[slot[r]] <= stage_q[r];
      end
    end
  end

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
      logged_q    <= 1'b0;
      dropped_q   <= 1'b0;
      lost_q      <= '0;
    end else if (soft_reset_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
      logged_q    <= 1'b0;
      dropped_q   <= 1'b0;
      lost_q      <= '0;
    end else begin
      write_ptr_q <= advance(write_ptr_q, stored);
      if (pop) begin
        read_ptr_q <= advance(read_ptr_q, RANK_W'(1));
      end
      level_q   <= level_q + LEVEL_W'(stored) - LEVEL_W'(pop);
      logged_q  <= stored != '0;
      dropped_q <= lost != '0;
      lost_q    <= lost;
    end
  end

  cs_bm_csr_counter #(
      .ADD_W(RANK_W)
  ) u_dropped (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(soft_reset_i),
      .add_i  (lost_q),
      .count_o(dropped_count_o)
  );

  assign head_valid_o = level_q != '0;
  assign head_o       = head_valid_o ? storage_q[read_ptr_q] : '0;
  assign level_o      = level_q;
  assign logged_o     = logged_q;
  assign dropped_o    = dropped_q;

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < NUM_REPORTER) begin : g_size_check
    $error("cs_bm_csr_log needs DEPTH >= %0d", NUM_REPORTER);
  end

  level_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LEVEL_W'(DEPTH))
  else $error("log level %0d above depth", $sampled(level_q));

  pointers_match_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int'(write_ptr_q) - int'(read_ptr_q) + int'(DEPTH)) % int'(DEPTH)
      == int'(level_q) % int'(DEPTH))
  else $error("log pointers disagree with the level");

  every_record_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(stored) + int'(lost) == int'(stage_valid_q[0]) + int'(stage_valid_q[1])
      + int'(stage_valid_q[2]))
  else $error("an error record was neither stored nor counted as dropped");

  drop_only_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost != '0 |-> int'(level_q) + int'(stored) == int'(DEPTH))
  else $error("an error record was dropped with a free entry");

  in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store[2] |-> (store[1] || !stage_valid_q[1]) && (store[0] || !stage_valid_q[0]))
  else $error("a later reporter was logged ahead of an earlier one");
`endif

endmodule
