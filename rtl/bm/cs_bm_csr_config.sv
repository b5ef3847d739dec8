// Staged and active configuration sets and the CONFIG_APPLY checks.
//
// Software writes the staged set at 0x100 to 0x6FF, and both sets read back
// through one registered read port. CONFIG_APPLY walks the configured entries
// one a cycle, summing the pools and checking each entry, then checks the
// scalars and which inputs change. The BUSY check is taken in the switch
// cycle against the live occupancy and enables, and a set that passes every
// check is copied to the active set in that cycle with its shared pool size.
module cs_bm_csr_config
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    localparam int unsigned REG_AW = 13,
    localparam int unsigned NUM_CHECK = 6
) (
    input  logic                            clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Staged set writes, already decoded to the set's range. Only the
    // offset within a set's range is read.
    input  logic                            write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [       REG_AW-1:0] write_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [             31:0] write_data_i,
    input  logic        [              3:0] write_strb_i,
    // Reads of either set: 0x100 to 0x6FF staged, 0x900 to 0xEFF active
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [       REG_AW-1:0] read_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [             31:0] read_data_o,
    // CONFIG_APPLY
    input  logic                            apply_start_i,
    output logic                            apply_busy_o,
    output logic                            apply_done_o,
    output logic        [    NUM_CHECK-1:0] apply_checks_o,
    // The BUSY check reads the occupancy and the pool use alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_occ_t                      occ_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_INPUT_MAX-1:0] input_enable_i,
    // Active set
    output cs_bm_conf_t                     conf_o
);

  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_prio;
  localparam int unsigned NPORT = CFG.num_port;
  localparam int unsigned POOL_CELLS = CFG.num_cell - CFG.num_input - CFG.free_delay;
  localparam int unsigned LEVEL_RESET = POOL_CELLS / CFG.num_input;
  localparam int unsigned REFRESH_RESET = 100_000;
  localparam int unsigned QUANTUM_RESET = 6;
  localparam int unsigned MAX_PACKET_CELLS = (CFG.max_len + CELL_BYTES - 1) / CELL_BYTES;

  // Sums of 64 entries of up to two 14-bit counts
  localparam int unsigned SUM_W = COUNT_W + 1 + 6;
  localparam int unsigned TERM_W = COUNT_W + 1;
  localparam logic [SUM_W-1:0] POOL_TOTAL = SUM_W'(POOL_CELLS);

  // Check bits, CMD_STATUS bit 16 + index
  localparam int unsigned CHECK_POOLS = 0;
  localparam int unsigned CHECK_CREDITS = 1;
  localparam int unsigned CHECK_XON = 2;
  localparam int unsigned CHECK_HEADROOM = 3;
  localparam int unsigned CHECK_THRESHOLD = 4;

  // Word offsets of the staged set
  localparam logic [10:0] OFFSET_T_H = 11'h100;
  localparam logic [10:0] OFFSET_T_H_N = 11'h104;
  localparam logic [10:0] OFFSET_HYST_POOL = 11'h108;
  localparam logic [10:0] OFFSET_HYST_INPUT = 11'h10C;
  localparam logic [10:0] OFFSET_HEADROOM_MIN = 11'h110;
  localparam logic [10:0] OFFSET_PAUSE_QUANTA = 11'h114;
  localparam logic [10:0] OFFSET_REFRESH_NS = 11'h118;
  localparam logic [5:0] BLOCK_INPUT_MODE = 6'h09;
  localparam logic [5:0] BLOCK_PORT_QUANTUM = 6'h0A;
  localparam logic [2:0] TABLE_MIN = 3'd2;
  localparam logic [2:0] TABLE_HEADROOM = 3'd3;
  localparam logic [2:0] TABLE_CREDITS = 3'd4;
  localparam logic [2:0] TABLE_XOFF = 3'd5;
  localparam logic [2:0] TABLE_XON = 3'd6;

  typedef enum logic [1:0] {
    APPLY_IDLE,
    APPLY_WALK,
    APPLY_FINISH,
    APPLY_SWITCH
  } apply_state_e;

  // Reset set: every input a PFC input with lossy priorities, every pool
  // but the shared one empty
  function automatic cs_bm_conf_t reset_set();
    cs_bm_conf_t set;
    set = '0;
    for (int i = 0; i < int'(NI); i++) begin
      for (int p = 0; p < int'(NP); p++) begin
        set.xoff[i][p] = COUNT_W'(LEVEL_RESET);
        set.xon[i][p]  = COUNT_W'(LEVEL_RESET / 2);
      end
    end
    for (int port = 0; port < int'(NPORT); port++) begin
      set.port_quantum_ns[port] = QUANTUM_W'(QUANTUM_RESET);
    end
    set.shared_size  = COUNT_W'(POOL_CELLS);
    set.t_h          = COUNT_W'(POOL_CELLS);
    set.t_h_n        = COUNT_W'(LEVEL_RESET);
    set.pause_quanta = '1;
    set.refresh_ns   = REFRESH_W'(REFRESH_RESET);
    return set;
  endfunction

  localparam cs_bm_conf_t SET_RESET = reset_set();

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Register layout of one set, at offsets 0x100 to 0x6FF. shared_size is
  // not a register of the set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] set_word(cs_bm_conf_t set, logic [10:0] offset);
    logic [       31:0] word;
    logic [INPUT_W-1:0] input_idx;
    logic [ PRIO_W-1:0] prio;
    input_idx = offset[7:5];
    prio      = offset[4:2];
    word      = '0;
    if (offset[10:8] == 3'd1) begin
      case (offset)
        OFFSET_T_H:          word = 32'(set.t_h);
        OFFSET_T_H_N:        word = 32'(set.t_h_n);
        OFFSET_HYST_POOL:    word = 32'(set.hyst_pool);
        OFFSET_HYST_INPUT:   word = 32'(set.hyst_input);
        OFFSET_HEADROOM_MIN: word = 32'(set.headroom_min);
        OFFSET_PAUSE_QUANTA: word = 32'(set.pause_quanta);
        OFFSET_REFRESH_NS:   word = 32'(set.refresh_ns);
        default: begin
          if (offset[10:5] == BLOCK_INPUT_MODE) begin
            word[0]    = set.credit_mode[offset[4:2]];
            word[15:8] = set.lossless[offset[4:2]];
          end else if (offset[10:5] == BLOCK_PORT_QUANTUM) begin
            word[QUANTUM_W-1:0] = set.port_quantum_ns[offset[4:2]];
          end
        end
      endcase
    end else begin
      case (offset[10:8])
        TABLE_MIN:      word = 32'(set.reserved[input_idx][prio]);
        TABLE_HEADROOM: word = 32'(set.headroom[input_idx][prio]);
        TABLE_CREDITS:  word = 32'(set.credits[input_idx][prio]);
        TABLE_XOFF:     word = 32'(set.xoff[input_idx][prio]);
        TABLE_XON:      word = 32'(set.xon[input_idx][prio]);
        default:        word = '0;
      endcase
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  cs_bm_conf_t                      staged_q;
  cs_bm_conf_t                      active_q;
  logic         [             10:0] write_offset;
  logic         [              2:0] write_table;
  logic         [      INPUT_W-1:0] write_input;
  logic         [       PRIO_W-1:0] write_prio;
  logic         [              2:0] write_slot;
  logic                             write_entry_live;
  logic         [             31:0] read_data_q;

  apply_state_e                     state_q;
  logic         [      INPUT_W-1:0] walk_input_q;
  logic         [       PRIO_W-1:0] walk_prio_q;
  logic                             walk_last;
  logic                             term_valid_q;
  logic         [       TERM_W-1:0] term_q;
  logic                             term_credits_low_q;
  logic                             term_xon_bad_q;
  logic                             term_headroom_low_q;
  logic         [        SUM_W-1:0] sum_q;
  logic                             credits_low_q;
  logic                             xon_bad_q;
  logic                             headroom_low_q;
  logic         [    NUM_CHECK-2:0] checks_q;
  logic signed  [          SUM_W:0] shared_size_q;
  logic         [NUM_INPUT_MAX-1:0] changed_q;
  logic         [NUM_INPUT_MAX-1:0] changed;
  logic         [NUM_INPUT_MAX-1:0] holding;
  logic                             busy_fail;
  logic         [    NUM_CHECK-1:0] final_checks;
  logic                             apply_done_q;
  logic         [    NUM_CHECK-1:0] apply_checks_q;

  // Entry under the walk
  logic                             entry_credit;
  logic                             entry_lossless;
  logic         [      COUNT_W-1:0] entry_reserved;
  logic         [      COUNT_W-1:0] entry_headroom;
  logic         [      COUNT_W-1:0] entry_credits;
  logic         [      COUNT_W-1:0] entry_xoff;
  logic         [      COUNT_W-1:0] entry_xon;

  // Staged writes
  assign write_offset = write_addr_i[10:0];
  assign write_table = write_offset[10:8];
  assign write_input = write_offset[7:5];
  assign write_prio = write_offset[4:2];
  assign write_slot = write_offset[4:2];
  assign write_entry_live = (32'(write_input) < NI) && (32'(write_prio) < NP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= SET_RESET;
    end else if (write_i) begin
      if (write_table == 3'd1) begin
        case (write_offset)
          OFFSET_T_H: begin
            staged_q.t_h <= COUNT_W'(merge_bytes(32'(staged_q.t_h), write_data_i, write_strb_i));
          end
          OFFSET_T_H_N: begin
            staged_q.t_h_n <=
                COUNT_W'(merge_bytes(32'(staged_q.t_h_n), write_data_i, write_strb_i));
          end
          OFFSET_HYST_POOL: begin
            staged_q.hyst_pool <=
                COUNT_W'(merge_bytes(32'(staged_q.hyst_pool), write_data_i, write_strb_i));
          end
          OFFSET_HYST_INPUT: begin
            staged_q.hyst_input <=
                COUNT_W'(merge_bytes(32'(staged_q.hyst_input), write_data_i, write_strb_i));
          end
          OFFSET_HEADROOM_MIN: begin
            staged_q.headroom_min <=
                COUNT_W'(merge_bytes(32'(staged_q.headroom_min), write_data_i, write_strb_i));
          end
          OFFSET_PAUSE_QUANTA: begin
            staged_q.pause_quanta <=
                QUANTA_W'(merge_bytes(32'(staged_q.pause_quanta), write_data_i, write_strb_i));
          end
          OFFSET_REFRESH_NS: begin
            staged_q.refresh_ns <= merge_bytes(staged_q.refresh_ns, write_data_i, write_strb_i);
          end
          default: begin
            if (write_offset[10:5] == BLOCK_INPUT_MODE && 32'(write_slot) < NI) begin
              if (write_strb_i[0]) begin
                staged_q.credit_mode[write_slot] <= write_data_i[0];
              end
              if (write_strb_i[1]) begin
                for (int p = 0; p < int'(NP); p++) begin
                  staged_q.lossless[write_slot][p] <= write_data_i[8+p];
                end
              end
            end
            if (write_offset[10:5] == BLOCK_PORT_QUANTUM && 32'(write_slot) < NPORT) begin
              if (write_strb_i[0]) begin
                staged_q.port_quantum_ns[write_slot] <= write_data_i[QUANTUM_W-1:0];
              end
            end
          end
        endcase
      end else if (write_entry_live) begin
        case (write_table)
          TABLE_MIN: begin
            staged_q.reserved[write_input][write_prio] <=
                COUNT_W'(merge_bytes(32'(staged_q.reserved[write_input][write_prio]), write_data_i,
                                     write_strb_i));
          end
          TABLE_HEADROOM: begin
            staged_q.headroom[write_input][write_prio] <=
                COUNT_W'(merge_bytes(32'(staged_q.headroom[write_input][write_prio]), write_data_i,
                                     write_strb_i));
          end
          TABLE_CREDITS: begin
            staged_q.credits[write_input][write_prio] <=
                COUNT_W'(merge_bytes(32'(staged_q.credits[write_input][write_prio]), write_data_i,
                                     write_strb_i));
          end
          TABLE_XOFF: begin
            staged_q.xoff[write_input][write_prio] <=
                COUNT_W'(merge_bytes(32'(staged_q.xoff[write_input][write_prio]), write_data_i,
                                     write_strb_i));
          end
          TABLE_XON: begin
            staged_q.xon[write_input][write_prio] <=
                COUNT_W'(merge_bytes(32'(staged_q.xon[write_input][write_prio]), write_data_i,
                                     write_strb_i));
          end
          default: ;
        endcase
      end
    end
  end

  // Read port, one register after the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= set_word(read_addr_i[11] ? active_q : staged_q, read_addr_i[10:0]);
    end
  end

  assign read_data_o    = read_data_q;

  // Walk over the configured entries
  assign entry_credit   = staged_q.credit_mode[walk_input_q];
  assign entry_lossless = staged_q.lossless[walk_input_q][walk_prio_q];
  assign entry_reserved = staged_q.reserved[walk_input_q][walk_prio_q];
  assign entry_headroom = staged_q.headroom[walk_input_q][walk_prio_q];
  assign entry_credits  = staged_q.credits[walk_input_q][walk_prio_q];
  assign entry_xoff     = staged_q.xoff[walk_input_q][walk_prio_q];
  assign entry_xon      = staged_q.xon[walk_input_q][walk_prio_q];
  assign walk_last      = (32'(walk_input_q) == NI - 1) && (32'(walk_prio_q) == NP - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= APPLY_IDLE;
      walk_input_q        <= '0;
      walk_prio_q         <= '0;
      term_valid_q        <= 1'b0;
      term_q              <= '0;
      term_credits_low_q  <= 1'b0;
      term_xon_bad_q      <= 1'b0;
      term_headroom_low_q <= 1'b0;
    end else begin
      term_valid_q <= state_q == APPLY_WALK;
      case (state_q)
        APPLY_IDLE: begin
          if (apply_start_i) begin
            state_q      <= APPLY_WALK;
            walk_input_q <= '0;
            walk_prio_q  <= '0;
          end
        end
        APPLY_WALK: begin
          if (walk_last) begin
            state_q <= APPLY_FINISH;
          end else if (32'(walk_prio_q) == NP - 1) begin
            walk_prio_q  <= '0;
            walk_input_q <= walk_input_q + 1'b1;
          end else begin
            walk_prio_q <= walk_prio_q + 1'b1;
          end
        end
        APPLY_FINISH: begin
          if (!term_valid_q) begin
            state_q <= APPLY_SWITCH;
          end
        end
        default: begin
          state_q <= APPLY_IDLE;
        end
      endcase

      // Contribution and checks of one entry
      if (entry_credit) begin
        term_q <= TERM_W'(entry_credits);
      end else begin
        term_q <= TERM_W'(entry_reserved) + (entry_lossless ? TERM_W'(entry_headroom) : '0);
      end
      term_credits_low_q <= entry_credit && entry_credits < COUNT_W'(MAX_PACKET_CELLS);
      term_xon_bad_q <= entry_xoff == '0 || entry_xon > entry_xoff;
      term_headroom_low_q <= !entry_credit && entry_lossless
          && entry_headroom < staged_q.headroom_min;
    end
  end

  // Sums and entry checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q          <= '0;
      credits_low_q  <= 1'b0;
      xon_bad_q      <= 1'b0;
      headroom_low_q <= 1'b0;
    end else if (state_q == APPLY_IDLE) begin
      sum_q          <= '0;
      credits_low_q  <= 1'b0;
      xon_bad_q      <= 1'b0;
      headroom_low_q <= 1'b0;
    end else if (term_valid_q) begin
      sum_q          <= sum_q + SUM_W'(term_q);
      credits_low_q  <= credits_low_q || term_credits_low_q;
      xon_bad_q      <= xon_bad_q || term_xon_bad_q;
      headroom_low_q <= headroom_low_q || term_headroom_low_q;
    end
  end

  // Inputs whose pools or mode would change
  always_comb begin
    changed = '0;
    for (int i = 0; i < int'(NI); i++) begin
      changed[i] = staged_q.credit_mode[i] != active_q.credit_mode[i]
          || staged_q.lossless[i] != active_q.lossless[i]
          || staged_q.reserved[i] != active_q.reserved[i]
          || staged_q.headroom[i] != active_q.headroom[i]
          || staged_q.credits[i] != active_q.credits[i];
    end
  end

  // Scalar checks once the sum is complete. The shared pool size S is kept
  // signed: a sum past the pool total makes it negative, so the threshold
  // check and the pool use part of BUSY fail along with the pool check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q      <= '0;
      shared_size_q <= '0;
      changed_q     <= '0;
    end else if (state_q == APPLY_FINISH && !term_valid_q) begin
      checks_q[CHECK_POOLS] <= sum_q > POOL_TOTAL;
      checks_q[CHECK_CREDITS] <= credits_low_q;
      checks_q[CHECK_XON] <= xon_bad_q || staged_q.t_h_n == '0
          || staged_q.hyst_input > staged_q.t_h_n || staged_q.hyst_pool > staged_q.t_h;
      checks_q[CHECK_HEADROOM] <= headroom_low_q;
      checks_q[CHECK_THRESHOLD] <= (SUM_W + 1)'(staged_q.t_h) + (SUM_W + 1)'(sum_q)
          > (SUM_W + 1)'(POOL_TOTAL) || staged_q.t_h_n > staged_q.t_h;
      shared_size_q <= $signed({1'b0, POOL_TOTAL}) - $signed({1'b0, sum_q});
      changed_q <= changed;
    end
  end

  // BUSY, in the switch cycle
  always_comb begin
    holding = '0;
    for (int i = 0; i < int'(NI); i++) begin
      holding[i] = input_enable_i[i];
      for (int p = 0; p < int'(NP); p++) begin
        holding[i] = holding[i] || occ_i.occupancy[i][p] != '0;
      end
    end
  end

  assign busy_fail = |(changed_q & holding) || $signed(
      (SUM_W + 1)'(occ_i.pool_use)
  ) > shared_size_q;
  assign final_checks = {busy_fail, checks_q};

  if (NUM_CHECK != 6) begin : g_check_count
    $error("cs_bm_csr_config: the BUSY check must be the last of six");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= SET_RESET;
      apply_done_q   <= 1'b0;
      apply_checks_q <= '0;
    end else begin
      apply_done_q <= state_q == APPLY_SWITCH;
      if (state_q == APPLY_SWITCH) begin
        apply_checks_q <= final_checks;
        if (final_checks == '0) begin
          active_q             <= staged_q;
          active_q.shared_size <= COUNT_W'(shared_size_q);
        end
      end
    end
  end

  assign apply_busy_o   = state_q != APPLY_IDLE || apply_done_q;
  assign apply_done_o   = apply_done_q;
  assign apply_checks_o = apply_checks_q;
  assign conf_o         = active_q;

  // Assertions
`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_start_i |-> state_q == APPLY_IDLE && !apply_done_q)
  else $error("CONFIG_APPLY started while one is running");

  no_write_while_applying_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> state_q == APPLY_IDLE)
  else $error("staged set written during CONFIG_APPLY");

  apply_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_start_i |-> ##[1:256] apply_done_o)
  else $error("CONFIG_APPLY took more than 256 cycles");

  walk_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == APPLY_WALK |-> 32'(walk_input_q) < NI && 32'(walk_prio_q) < NP)
  else $error("walk outside the configured entries");

  active_passed_checks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      active_q
  ) |-> $past(
      state_q == APPLY_SWITCH && final_checks == '0
  ))
  else $error("active set changed without a passing CONFIG_APPLY");

  active_shared_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(active_q.t_h) <= 32'(active_q.shared_size)
      && active_q.t_h_n <= active_q.t_h)
  else $error("active thresholds outside the shared pool");

  unconfigured_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unconfigured_zero(
      staged_q
  ) && unconfigured_zero(
      active_q
  ))
  else $error("a set holds a value at an entry above the configured counts");

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic unconfigured_zero(cs_bm_conf_t set);
    logic zero;
    zero = 1'b1;
    for (int i = 0; i < int'(NUM_INPUT_MAX); i++) begin
      for (int p = 0; p < int'(NUM_PRIO_MAX); p++) begin
        if (i >= int'(NI) || p >= int'(NP)) begin
          zero = zero && set.lossless[i][p] == 1'b0 && set.reserved[i][p] == '0
              && set.headroom[i][p] == '0 && set.credits[i][p] == '0
              && set.xoff[i][p] == '0 && set.xon[i][p] == '0;
        end
      end
      if (i >= int'(NI)) begin
        zero = zero && set.credit_mode[i] == 1'b0;
      end
    end
    for (int port = int'(NPORT); port < int'(NUM_PORT_MAX); port++) begin
      zero = zero && set.port_quantum_ns[port] == '0;
    end
    return zero;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
