// Error log: one staging register per reporter, a FIFO and ERR_POP.
//
// A staging register merges repeats of its cause, so all six reporters can
// log in one cycle, and one staged entry a cycle moves on to the FIFO, taken
// round robin. While the FIFO is full the staged entries wait and go on
// merging, and an error that finds its staging register holding another cause
// is dropped. The FIFO lives in a RAM with a read latency of two cycles, so
// ERR_POP reads the head and frees it when the data comes back.
module cs_csr_log
  import cs_pkg::*;
#(
    parameter int unsigned NUM_REPORTER = 6,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned REPEAT_W = 16
) (
    input  logic                       clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic    [NUM_REPORTER-1:0] err_valid_i,
    input  cs_err_t [NUM_REPORTER-1:0] err_i,
    // ERR_POP and the popped entry
    input  logic                       pop_i,
    output logic                       pop_done_o,
    output logic                       pop_empty_o,
    output logic                       entry_valid_o,
    output cs_err_t                    entry_o,
    output logic    [    REPEAT_W-1:0] entry_repeat_o,
    // Level, drops and interrupt events
    output logic    [     LEVEL_W-1:0] level_o,
    output logic    [            31:0] dropped_count_o,
    output logic                       filled_o,
    output logic                       dropped_o
);

  localparam int unsigned REPORTER_W = $clog2(NUM_REPORTER);
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned DROP_W = $clog2(NUM_REPORTER + 1);
  localparam logic [POINTER_W-1:0] LAST_SLOT = POINTER_W'(DEPTH - 1);
  localparam logic [REPORTER_W-1:0] LAST_REPORTER = REPORTER_W'(NUM_REPORTER - 1);

  typedef struct packed {
    logic [REPEAT_W-1:0] count;
    cs_err_t             err;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  logic   [NUM_REPORTER-1:0] loggable;
  logic   [NUM_REPORTER-1:0] stage_valid;
  entry_t                    stage           [NUM_REPORTER];
  logic   [NUM_REPORTER-1:0] stage_drop;
  logic   [  REPORTER_W-1:0] next_q;
  logic   [NUM_REPORTER-1:0] drain_select;
  logic                      drain;
  entry_t                    drain_entry;
  logic   [  REPORTER_W-1:0] drain_index;
  logic                      full;
  logic                      push;
  logic   [   POINTER_W-1:0] write_pointer_q;
  logic   [   POINTER_W-1:0] read_pointer_q;
  logic   [     LEVEL_W-1:0] level_q;
  logic                      read;
  logic   [             1:0] pop_pipe_q;
  logic                      take;
  entry_t                    head;
  logic                      pop_done_q;
  logic                      pop_empty_q;
  logic                      entry_valid_q;
  entry_t                    entry_q;
  logic   [      DROP_W-1:0] drop_increment;

  // Single-bit errors are counted per RAM and never logged
  for (genvar reporter = 0; reporter < NUM_REPORTER; reporter++) begin : g_loggable
    assign loggable[reporter] = err_valid_i[reporter] && err_i[reporter].cause != ERR_NONE
        && err_i[reporter].cause != ERR_SBE;
  end

  assign full = level_q == LEVEL_W'(DEPTH);

  // Round-robin drain: the lowest waiting reporter at or above next_q, else
  // the lowest waiting one. Nothing drains into a full FIFO.
  always_comb begin
    logic [NUM_REPORTER-1:0] waiting;
    logic [NUM_REPORTER-1:0] upper;
    waiting = full ? '0 : stage_valid;
    for (int reporter = 0; reporter < NUM_REPORTER; reporter++) begin
      upper[reporter] = waiting[reporter] && (REPORTER_W'(reporter) >= next_q);
    end
    if (upper != '0) begin
      waiting = upper;
    end
    drain_select = '0;
    for (int reporter = NUM_REPORTER - 1; reporter >= 0; reporter--) begin
      if (waiting[reporter]) begin
        drain_select = NUM_REPORTER'(1) << reporter;
      end
    end
  end

  always_comb begin
    drain_index = '0;
    drain_entry = '0;
    for (int reporter = 0; reporter < NUM_REPORTER; reporter++) begin
      if (drain_select[reporter]) begin
        drain_index = drain_index | REPORTER_W'(reporter);
        drain_entry = drain_entry | stage[reporter];
      end
    end
  end

  assign drain = drain_select != '0;
  assign push  = drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (drain) begin
      next_q <= (drain_index == LAST_REPORTER) ? '0 : drain_index + 1'b1;
    end
  end

  // Staging
  for (genvar reporter = 0; reporter < NUM_REPORTER; reporter++) begin : g_stage
    logic   draining;
    logic   same;
    logic   valid_q;
    entry_t staged_q;

    assign draining = drain_select[reporter];
    assign same = staged_q.err.cause == err_i[reporter].cause
        && staged_q.err.source == err_i[reporter].source;
    assign stage_drop[reporter] = loggable[reporter] && valid_q && !draining && !same;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q  <= 1'b0;
        staged_q <= '0;
      end else if (loggable[reporter]) begin
        if (valid_q && !draining) begin
          if (same && !(&staged_q.count)) begin
            staged_q.count <= staged_q.count + 1'b1;
          end
        end else begin
          valid_q  <= 1'b1;
          staged_q <= '{count: REPEAT_W'(1), err: err_i[reporter]};
        end
      end else if (draining) begin
        valid_q <= 1'b0;
      end
    end

    assign stage_valid[reporter] = valid_q;
    assign stage[reporter] = staged_q;
  end

  // FIFO storage
  assign read = pop_i && (level_q != '0);

  cs_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read),
      .raddr_i(read_pointer_q),
      .rdata_o(head),
      .we_i   (push),
      .waddr_i(write_pointer_q),
      .wdata_i(drain_entry)
  );

  // Pointers and level
  assign take = pop_pipe_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      level_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LAST_SLOT) ? '0 : write_pointer_q + 1'b1;
      end
      if (take) begin
        read_pointer_q <= (read_pointer_q == LAST_SLOT) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !take) begin
        level_q <= level_q + 1'b1;
      end else if (take && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // ERR_POP: read, wait, take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_pipe_q    <= '0;
      pop_done_q    <= 1'b0;
      pop_empty_q   <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_q       <= '0;
    end else begin
      pop_pipe_q  <= {pop_pipe_q[0], read};
      pop_done_q  <= take || (pop_i && !read);
      pop_empty_q <= pop_i && !read;
      if (take) begin
        entry_valid_q <= 1'b1;
        entry_q       <= head;
      end else if (pop_i && !read) begin
        entry_valid_q <= 1'b0;
        entry_q       <= '0;
      end
    end
  end

  assign pop_done_o     = pop_done_q;
  assign pop_empty_o    = pop_empty_q;
  assign entry_valid_o  = entry_valid_q;
  assign entry_o        = entry_q.err;
  assign entry_repeat_o = entry_q.count;
  assign level_o        = level_q;

  // Drops
  always_comb begin
    drop_increment = '0;
    for (int reporter = 0; reporter < NUM_REPORTER; reporter++) begin
      drop_increment = drop_increment + DROP_W'(stage_drop[reporter]);
    end
  end

  cs_csr_counter #(
      .INCREMENT_W(DROP_W)
  ) u_dropped (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(drop_increment),
      .count_o    (dropped_count_o)
  );

  assign filled_o  = push && (level_q == '0);
  assign dropped_o = stage_drop != '0;

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < 2 || NUM_REPORTER < 2) begin : g_size_check
    $error("cs_csr_log needs DEPTH >= 2 and NUM_REPORTER >= 2");
  end

  level_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LEVEL_W'(DEPTH))
  else $error("log level %0d above depth", $sampled(level_q));

  pointers_match_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int'(write_pointer_q) - int'(read_pointer_q) + int'(DEPTH)) % int'(DEPTH)
      == int'(level_q) % int'(DEPTH))
  else $error("log pointers disagree with level %0d", $sampled(level_q));

  one_pop_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_pipe_q == '0 && !pop_done_q)
  else $error("ERR_POP while another is in flight");

  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full)
  else $error("log entry pushed into a full FIFO");

  take_from_filled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> level_q != '0)
  else $error("log entry taken from an empty FIFO");

  one_drain_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drain_select))
  else $error("two staging registers drained in one cycle");

  staged_count_nonzero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> stage[drain_index].count != '0)
  else $error("staged entry with a zero count");

  reporters_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({err_valid_i, pop_i}))
  else $error("log inputs unknown");
`endif

endmodule
