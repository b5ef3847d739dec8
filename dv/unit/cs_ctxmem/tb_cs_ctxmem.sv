// Unit test of cs_ctxmem: merge, bypass, match flags, history, init sweep,
// scrub pointers and the ECC rules, with RAM errors injected by hierarchical
// writes into the stored codewords.
module tb_cs_ctxmem;
  import cs_pkg::*;

  // Records are copied whole and read in part.
  /* verilator lint_off UNUSEDSIGNAL */

  // Row counts that are not powers of two, so the pointers wrap early
  localparam cs_cfg_t CFG = '{
      num_ctx: 6,
      num_flow: 12,
      num_port: 8,
      queue_depth: 4,
      scrub_guard: 64,
      log_depth: 4,
      stamp_w: 7
  };
  localparam int NUM_CTX = CFG.num_ctx;
  localparam int NUM_FLOW = CFG.num_flow;
  localparam int SWEEP_ROWS = (NUM_FLOW > NUM_CTX) ? NUM_FLOW : NUM_CTX;
  localparam int CYCLES_PER_PHASE = 15000;
  localparam int RING = 64;

  localparam int SEND_CODE_W = SROW_WORDS * CODE_W;
  localparam int FLOW_CODE_W = FROW_WORDS * CODE_W;
  localparam int RECV_CODE_W = RROW_WORDS * CODE_W;
  localparam int SEND_SLICES = (SEND_CODE_W + 63) / 64;

  // A write-back reaches the RAM one cycle after it is presented, so a read
  // issued in cycle c sees write-backs up to cycle c-2 and the bypass covers
  // cycles c-1 to c+2.
  localparam int RAM_WRITE_DELAY = 2;
  localparam int BYPASS_FIRST = -1;
  localparam int BYPASS_LAST = S_MERGE - 1;

  typedef struct packed {
    bit                     valid;
    cs_s_issue_t            issue;
    bit                     send;
    bit flow;
    logic [SROW_W-1:0]      send_stored;
    logic [SEND_CODE_W-1:0] send_mask;
    logic [FROW_W-1:0]      flow_stored;
    logic [FLOW_CODE_W-1:0] flow_mask;
  } s_record_t;

  typedef struct packed {
    bit                     valid;
    cs_r_issue_t            issue;
    bit                     recv;
    logic [RROW_W-1:0]      recv_stored;
    logic [RECV_CODE_W-1:0] recv_mask;
  } r_record_t;

  typedef struct packed {
    bit            valid;
    int            index;
    logic [1023:0] row;
  } write_back_t;

  typedef struct packed {
    bit                  valid;
    cs_s_issue_t         issue;
    cs_srow_t            srow;
    cs_frow_t            frow;
    cs_s_mem_t           mem;
    logic [S_FWD_SEND:1] match_send;
    logic [S_FWD_FLOW:1] match_flow;
  } s_expect_t;

  typedef struct packed {
    bit             valid;
    cs_r_issue_t    issue;
    cs_rrow_t       rrow;
    cs_r_mem_t      mem;
    logic [R_FWD:1] match;
  } r_expect_t;

  // DUT ports
  logic                          clk;
  logic                          rst_n;
  cs_param_t                     params;
  logic                          init_done;
  logic                          s_valid_in;
  cs_s_issue_t                   s_issue_in;
  logic                          s_valid_out;
  cs_s_issue_t                   s_issue_out;
  cs_srow_t                      s_srow;
  cs_frow_t                      s_frow;
  cs_s_mem_t                     s_mem;
  logic        [   S_FWD_SEND:1] s_match_send;
  logic        [   S_FWD_FLOW:1] s_match_flow;
  logic                          wb_send_valid;
  logic        [      CTX_W-1:0] wb_send_ctx;
  cs_srow_t                      wb_send_row;
  logic                          wb_flow_valid;
  logic        [     FLOW_W-1:0] wb_flow_idx;
  cs_frow_t                      wb_flow_row;
  cs_srow_t    [   S_FWD_SEND:1] send_hist;
  cs_frow_t    [   S_FWD_FLOW:1] flow_hist;
  logic                          r_valid_in;
  cs_r_issue_t                   r_issue_in;
  logic                          r_valid_out;
  cs_r_issue_t                   r_issue_out;
  cs_rrow_t                      r_rrow;
  cs_r_mem_t                     r_mem;
  logic        [        R_FWD:1] r_match;
  logic        [        R_FWD:1] r_near;
  logic        [        R_FWD:1] r_near_start;
  logic                          wb_recv_valid;
  logic        [      CTX_W-1:0] wb_recv_ctx;
  cs_rrow_t                      wb_recv_row;
  cs_rrow_t    [        R_FWD:1] recv_hist;
  logic        [      CTX_W-1:0] scrub_send_idx;
  logic        [     FLOW_W-1:0] scrub_flow_idx;
  logic        [      CTX_W-1:0] scrub_recv_idx;
  logic        [            2:0] ecc_sbe;
  logic        [            2:0] ecc_dbe;

  // Testbench state
  int                            cycle;
  int                            errors;
  bit                            running;
  int                            sweep_cycles;
  bit                            sweep_checked;

  s_record_t                     s_ops               [    RING];
  r_record_t                     r_ops               [    RING];
  write_back_t                   send_log            [    RING];
  write_back_t                   flow_log            [    RING];
  write_back_t                   recv_log            [    RING];
  s_expect_t                     s_expected;
  r_expect_t                     r_expected;

  logic        [     SROW_W-1:0] arch_send           [ NUM_CTX];
  logic        [     FROW_W-1:0] arch_flow           [NUM_FLOW];
  logic        [     RROW_W-1:0] arch_recv           [ NUM_CTX];
  logic        [     SROW_W-1:0] ram_send            [ NUM_CTX];
  logic        [     FROW_W-1:0] ram_flow            [NUM_FLOW];
  logic        [     RROW_W-1:0] ram_recv            [ NUM_CTX];
  logic        [SEND_CODE_W-1:0] mask_send           [ NUM_CTX];
  logic        [FLOW_CODE_W-1:0] mask_flow           [NUM_FLOW];
  logic        [RECV_CODE_W-1:0] mask_recv           [ NUM_CTX];
  int                            scrub_send_model;
  int                            scrub_flow_model;
  int                            visit_flow_model;
  int                            scrub_recv_model;

  // Outcome counts, each must be seen
  int                            seen_send_sbe;
  int                            seen_flow_sbe;
  int                            seen_recv_sbe;
  int                            seen_poison;
  int                            seen_cfg_lost;
  int                            seen_cfg_repair;
  int                            seen_flow_lost;
  int                            seen_recv_reset;
  int                            seen_recv_closed;
  int                            seen_superseded_dbe;
  int                            seen_send_hits;
  int                            seen_flow_hits;
  int                            seen_recv_hits;
  int                            seen_match_send;
  int                            seen_match_flow;
  int                            seen_match_recv;

  // Sender RAM injection into macro tiles
  event                          send_inject;
  logic        [            6:0] send_inject_row;
  logic        [SEND_CODE_W-1:0] send_inject_mask;

  cs_ctxmem #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .params_i         (params),
      .init_done_o      (init_done),
      .s_valid_i        (s_valid_in),
      .s_issue_i        (s_issue_in),
      .s_valid_o        (s_valid_out),
      .s_issue_o        (s_issue_out),
      .s_srow_o         (s_srow),
      .s_frow_o         (s_frow),
      .s_mem_o          (s_mem),
      .s_match_send_o   (s_match_send),
      .s_match_flow_o   (s_match_flow),
      .s_wb_send_valid_i(wb_send_valid),
      .s_wb_send_ctx_i  (wb_send_ctx),
      .s_wb_send_row_i  (wb_send_row),
      .s_wb_flow_valid_i(wb_flow_valid),
      .s_wb_flow_idx_i  (wb_flow_idx),
      .s_wb_flow_row_i  (wb_flow_row),
      .s_send_hist_o    (send_hist),
      .s_flow_hist_o    (flow_hist),
      .r_valid_i        (r_valid_in),
      .r_issue_i        (r_issue_in),
      .r_valid_o        (r_valid_out),
      .r_issue_o        (r_issue_out),
      .r_rrow_o         (r_rrow),
      .r_mem_o          (r_mem),
      .r_match_o        (r_match),
      .r_near_o         (r_near),
      .r_near_start_o   (r_near_start),
      .r_wb_valid_i     (wb_recv_valid),
      .r_wb_ctx_i       (wb_recv_ctx),
      .r_wb_row_i       (wb_recv_row),
      .r_hist_o         (recv_hist),
      .scrub_send_idx_o (scrub_send_idx),
      .scrub_flow_idx_o (scrub_flow_idx),
      .scrub_recv_idx_o (scrub_recv_idx),
      .ecc_sbe_o        (ecc_sbe),
      .ecc_dbe_o        (ecc_dbe)
  );

  for (genvar slice = 0; slice < SEND_SLICES; slice++) begin : g_send_inject
    always @(send_inject) begin
      u_dut.u_send_store.u_ram.g_macro.g_bank[0].g_slice[slice].u_regfile.memory[send_inject_row]
          ^= 64'(send_inject_mask >> (slice * 64));
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [1023:0] random_wide();
    logic [1023:0] value;
    for (int i = 0; i < 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  // One-hot of the lowest set bit, the nearest older operation
  function automatic logic [R_FWD:1] nearest_match(logic [R_FWD:1] match);
    for (int k = 1; k <= R_FWD; k++) begin
      if (match[k]) return R_FWD'(1) << (k - 1);
    end
    return '0;
  endfunction

  function automatic int slot(int at);
    return ((at % RING) + RING) % RING;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Rows as a lane writes them: both configuration copies equal
  function automatic cs_srow_t random_send_row();
    cs_srow_t row = cs_srow_t'(random_wide());
    row.cfg_copy = row.cfg;
    return row;
  endfunction

  function automatic cs_rrow_t random_recv_row();
    cs_rrow_t row = cs_rrow_t'(random_wide());
    row.open_copy = row.state.open;
    return row;
  endfunction

  // Flips of one word: 0 clean, 1 corrected, 2 uncorrectable
  function automatic int word_flips(logic [CODE_W-1:0] mask);
    return $countones(mask);
  endfunction

  function automatic bit write_in_window(ref write_back_t log[RING], input int index,
                                         input int issue_cycle);
    for (int at = issue_cycle + BYPASS_FIRST; at <= issue_cycle + BYPASS_LAST; at++) begin
      if (log[slot(at)].valid && log[slot(at)].index == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected merge results
  // ---------------------------------------------------------------------------

  task automatic expect_s(int issue_cycle);
    s_record_t op = s_ops[slot(issue_cycle)];
    s_expect_t expected;
    logic [SROW_W-1:0] send_data;
    logic [FROW_W-1:0] flow_data;
    logic [SROW_WORDS-1:0] send_dbe = '0;
    logic [FROW_WORDS-1:0] flow_dbe = '0;
    bit send_hit;
    bit flow_hit;
    bit send_superseded;
    bit flow_superseded;
    cs_srow_t decoded;
    cs_scfg_t cfg_good;
    cs_frow_t flow_row;

    expected = '0;
    expected.valid = op.valid;
    expected.issue = op.issue;
    if (!op.valid) begin
      s_expected = expected;
      return;
    end

    for (int k = 1; k <= S_FWD_SEND; k++) begin
      s_record_t older = s_ops[slot(issue_cycle-k)];
      expected.match_send[k] = op.send && older.valid && older.send
          && older.issue.ctx == op.issue.ctx;
    end
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      s_record_t older = s_ops[slot(issue_cycle-k)];
      expected.match_flow[k] = op.flow && older.valid && older.flow
          && older.issue.flow == op.issue.flow;
    end

    // Sender row
    if (op.send) begin
      send_data = op.send_stored;
      for (int word = 0; word < SROW_WORDS; word++) begin
        case (word_flips(
            op.send_mask[word*CODE_W+:CODE_W]
        ))
          0: ;
          1: expected.mem.send_sbe = 1'b1;
          2: begin
            send_dbe[word] = 1'b1;
            send_data[word*WORD_W+:WORD_W] ^= op.send_mask[word*CODE_W+:WORD_W];
          end
          default: fail("testbench injected three flips into one word");
        endcase
      end
      expected.mem.send_dbe = |send_dbe;
      send_hit = write_in_window(send_log, int'(op.issue.ctx), issue_cycle);
      send_superseded = send_hit || (|expected.match_send);
      decoded = cs_srow_t'(send_data);
      cfg_good = send_dbe[0] ? decoded.cfg_copy : decoded.cfg;
      if (!send_hit && op.send_stored != arch_send[int'(op.issue.ctx)]) begin
        fail("testbench model: RAM and architectural sender rows differ without a write-back");
      end

      if (send_hit) begin
        expected.srow = cs_srow_t'(arch_send[int'(op.issue.ctx)]);
        seen_send_hits++;
      end else if (!send_superseded && send_dbe[0] && send_dbe[1]) begin
        expected.srow = '0;
        expected.mem.cfg_lost = 1'b1;
      end else if (!send_superseded && (|send_dbe[SROW_WORDS-1:2])) begin
        expected.srow = '0;
        expected.srow.cfg = cfg_good;
        expected.srow.cfg.epoch.poisons = cfg_good.epoch.poisons + 1'b1;
        expected.srow.cfg.seeded = 1'b0;
        expected.srow.cfg_copy = expected.srow.cfg;
        expected.srow.sig.ss_done = 1'b1;
        expected.srow.r = {params.r_min_def, 16'd0};
        expected.srow.r_min = {params.r_min_def, 16'd0};
        expected.srow.r_bkt = {params.r_min_def, 16'd0};
        expected.mem.send_poison = 1'b1;
      end else if (!send_superseded && (send_dbe[0] || send_dbe[1])) begin
        expected.srow = decoded;
        expected.srow.cfg = cfg_good;
        expected.srow.cfg_copy = cfg_good;
        seen_cfg_repair++;
      end else begin
        expected.srow = decoded;
      end
      if (send_superseded && (|send_dbe)) seen_superseded_dbe++;
    end

    // Flow row
    if (op.flow) begin
      flow_data = op.flow_stored;
      for (int word = 0; word < FROW_WORDS; word++) begin
        case (word_flips(
            op.flow_mask[word*CODE_W+:CODE_W]
        ))
          0: ;
          1: expected.mem.flow_sbe = 1'b1;
          2: begin
            flow_dbe[word] = 1'b1;
            flow_data[word*WORD_W+:WORD_W] ^= op.flow_mask[word*CODE_W+:WORD_W];
          end
          default: fail("testbench injected three flips into one word");
        endcase
      end
      expected.mem.flow_dbe = |flow_dbe;
      flow_hit = write_in_window(flow_log, int'(op.issue.flow), issue_cycle);
      flow_superseded = flow_hit || (|expected.match_flow);
      if (!flow_hit && op.flow_stored != arch_flow[int'(op.issue.flow)]) begin
        fail("testbench model: RAM and architectural flow rows differ without a write-back");
      end

      flow_row = cs_frow_t'(flow_data);
      if (flow_hit) begin
        flow_row = cs_frow_t'(arch_flow[int'(op.issue.flow)]);
        seen_flow_hits++;
      end else if (!flow_superseded && (|flow_dbe)) begin
        if (flow_dbe[0]) flow_row.binding = '0;
        if (flow_dbe[0] || flow_dbe[1]) flow_row.binding.lost = 1'b1;
        if (flow_dbe[1]) flow_row.finish = '0;
        if (flow_dbe[2]) flow_row.last_deadline = '0;
        expected.mem.flow_lost = 1'b1;
      end
      if (flow_superseded && (|flow_dbe)) seen_superseded_dbe++;
      expected.frow = flow_row;
    end

    s_expected = expected;
  endtask

  task automatic expect_r(int issue_cycle);
    r_record_t op = r_ops[slot(issue_cycle)];
    r_expect_t expected;
    logic [RROW_W-1:0] recv_data;
    logic [RROW_WORDS-1:0] recv_dbe = '0;
    bit recv_hit;
    bit recv_superseded;
    cs_rrow_t decoded;
    logic open_good;

    expected = '0;
    expected.valid = op.valid;
    expected.issue = op.issue;
    if (!op.valid) begin
      r_expected = expected;
      return;
    end

    for (int k = 1; k <= R_FWD; k++) begin
      r_record_t older = r_ops[slot(issue_cycle-k)];
      expected.match[k] = op.recv && older.valid && older.recv && older.issue.ctx == op.issue.ctx;
    end

    if (op.recv) begin
      recv_data = op.recv_stored;
      for (int word = 0; word < RROW_WORDS; word++) begin
        case (word_flips(
            op.recv_mask[word*CODE_W+:CODE_W]
        ))
          0: ;
          1: expected.mem.recv_sbe = 1'b1;
          2: begin
            recv_dbe[word] = 1'b1;
            recv_data[word*WORD_W+:WORD_W] ^= op.recv_mask[word*CODE_W+:WORD_W];
          end
          default: fail("testbench injected three flips into one word");
        endcase
      end
      expected.mem.recv_dbe = |recv_dbe;
      recv_hit = write_in_window(recv_log, int'(op.issue.ctx), issue_cycle);
      recv_superseded = recv_hit || (|expected.match);
      if (!recv_hit && op.recv_stored != arch_recv[int'(op.issue.ctx)]) begin
        fail("testbench model: RAM and architectural receiver rows differ without a write-back");
      end

      decoded = cs_rrow_t'(recv_data);
      if (recv_hit) begin
        expected.rrow = cs_rrow_t'(arch_recv[int'(op.issue.ctx)]);
        seen_recv_hits++;
      end else if (!recv_superseded && (|recv_dbe)) begin
        open_good = !recv_dbe[0] ? decoded.state.open : !recv_dbe[2] ? decoded.open_copy : 1'b0;
        expected.rrow = '0;
        expected.rrow.state.open = open_good;
        expected.rrow.open_copy = open_good;
        expected.rrow.win = params.w_init;
        expected.mem.recv_reset = 1'b1;
        if (recv_dbe[0] && recv_dbe[2]) seen_recv_closed++;
      end else begin
        expected.rrow = decoded;
      end
      if (recv_superseded && (|recv_dbe)) seen_superseded_dbe++;
    end

    r_expected = expected;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the outputs of one cycle
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    if (s_valid_out !== s_expected.valid) begin
      fail($sformatf("s_valid_o %b, expected %b", s_valid_out, s_expected.valid));
    end else if (s_expected.valid) begin
      if (s_issue_out !== s_expected.issue) fail("s_issue_o differs from the issued operation");
      if (s_srow !== s_expected.srow) begin
        fail($sformatf(
             "op %0d ctx %0d: sender row\n  got      %h\n  expected %h",
             s_expected.issue.op,
             s_expected.issue.ctx,
             s_srow,
             s_expected.srow
             ));
      end
      if (s_frow !== s_expected.frow) begin
        fail($sformatf(
             "op %0d flow %0d: flow row\n  got      %h\n  expected %h",
             s_expected.issue.op,
             s_expected.issue.flow,
             s_frow,
             s_expected.frow
             ));
      end
      if (s_mem !== s_expected.mem) begin
        fail($sformatf("s_mem_o %b, expected %b", s_mem, s_expected.mem));
      end
      if (s_match_send !== s_expected.match_send || s_match_flow !== s_expected.match_flow) begin
        fail($sformatf(
             "match send %b flow %b, expected %b %b",
             s_match_send,
             s_match_flow,
             s_expected.match_send,
             s_expected.match_flow
             ));
      end
      if (|s_expected.match_send) seen_match_send++;
      if (|s_expected.match_flow) seen_match_flow++;
      if (s_expected.mem.send_sbe) seen_send_sbe++;
      if (s_expected.mem.flow_sbe) seen_flow_sbe++;
      if (s_expected.mem.send_poison) seen_poison++;
      if (s_expected.mem.cfg_lost) seen_cfg_lost++;
      if (s_expected.mem.flow_lost) seen_flow_lost++;
    end

    if (r_valid_out !== r_expected.valid) begin
      fail($sformatf("r_valid_o %b, expected %b", r_valid_out, r_expected.valid));
    end else if (r_expected.valid) begin
      if (r_issue_out !== r_expected.issue) fail("r_issue_o differs from the issued operation");
      if (r_rrow !== r_expected.rrow) begin
        fail($sformatf(
             "op %0d ctx %0d: receiver row\n  got      %h\n  expected %h",
             r_expected.issue.op,
             r_expected.issue.ctx,
             r_rrow,
             r_expected.rrow
             ));
      end
      if (r_mem !== r_expected.mem)
        fail($sformatf("r_mem_o %b, expected %b", r_mem, r_expected.mem));
      if (r_match !== r_expected.match) begin
        fail($sformatf("r_match_o %b, expected %b", r_match, r_expected.match));
      end
      if (r_near !== nearest_match(r_expected.match)
          || r_near_start !== nearest_match(r_expected.match & ~R_FWD'(3))) begin
        fail($sformatf("r_near_o %b and r_near_start_o %b for matches %b", r_near, r_near_start,
                       r_expected.match));
      end
      if (|r_expected.match) seen_match_recv++;
      if (r_expected.mem.recv_sbe) seen_recv_sbe++;
      if (r_expected.mem.recv_reset) seen_recv_reset++;
    end

    if (ecc_sbe !== {r_expected.valid && r_expected.mem.recv_sbe,
                     s_expected.valid && s_expected.mem.flow_sbe,
                     s_expected.valid && s_expected.mem.send_sbe}) begin
      fail($sformatf("ecc_sbe_o %b", ecc_sbe));
    end
    if (ecc_dbe !== {r_expected.valid && r_expected.mem.recv_dbe,
                     s_expected.valid && s_expected.mem.flow_dbe,
                     s_expected.valid && s_expected.mem.send_dbe}) begin
      fail($sformatf("ecc_dbe_o %b", ecc_dbe));
    end

    // History: entry j is the write-back of j cycles ago, zero where none
    for (int j = 1; j <= S_FWD_SEND; j++) begin
      write_back_t entry = send_log[slot(cycle-j)];
      if (send_hist[j] !== (entry.valid ? cs_srow_t'(entry.row[SROW_W-1:0]) : '0)) begin
        fail($sformatf("sender history entry %0d", j));
      end
    end
    for (int j = 1; j <= S_FWD_FLOW; j++) begin
      write_back_t entry = flow_log[slot(cycle-j)];
      if (flow_hist[j] !== (entry.valid ? cs_frow_t'(entry.row[FROW_W-1:0]) : '0)) begin
        fail($sformatf("flow history entry %0d", j));
      end
    end
    for (int j = 1; j <= R_FWD; j++) begin
      write_back_t entry = recv_log[slot(cycle-j)];
      if (recv_hist[j] !== (entry.valid ? cs_rrow_t'(entry.row[RROW_W-1:0]) : '0)) begin
        fail($sformatf("receiver history entry %0d", j));
      end
    end

    if (scrub_send_idx !== CTX_W'(scrub_send_model) || scrub_flow_idx !== FLOW_W'(scrub_flow_model)
        || scrub_recv_idx !== CTX_W'(scrub_recv_model)) begin
      fail($sformatf(
           "scrub pointers %0d %0d %0d, expected %0d %0d %0d",
           scrub_send_idx,
           scrub_flow_idx,
           scrub_recv_idx,
           scrub_send_model,
           scrub_flow_model,
           scrub_recv_model
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic clear_state();
    foreach (s_ops[i]) s_ops[i] = '0;
    foreach (r_ops[i]) r_ops[i] = '0;
    foreach (send_log[i]) send_log[i] = '0;
    foreach (flow_log[i]) flow_log[i] = '0;
    foreach (recv_log[i]) recv_log[i] = '0;
    foreach (arch_send[i]) arch_send[i] = '0;
    foreach (ram_send[i]) ram_send[i] = '0;
    foreach (mask_send[i]) mask_send[i] = '0;
    foreach (arch_flow[i]) arch_flow[i] = '0;
    foreach (ram_flow[i]) ram_flow[i] = '0;
    foreach (mask_flow[i]) mask_flow[i] = '0;
    foreach (arch_recv[i]) arch_recv[i] = '0;
    foreach (ram_recv[i]) ram_recv[i] = '0;
    foreach (mask_recv[i]) mask_recv[i] = '0;
    s_expected = '0;
    r_expected = '0;
    scrub_send_model = 0;
    scrub_flow_model = 0;
    scrub_recv_model = 0;
    visit_flow_model = 0;
    s_valid_in = 1'b0;
    s_issue_in = '0;
    r_valid_in = 1'b0;
    r_issue_in = '0;
    wb_send_valid = 1'b0;
    wb_send_ctx = '0;
    wb_send_row = '0;
    wb_flow_valid = 1'b0;
    wb_flow_idx = '0;
    wb_flow_row = '0;
    wb_recv_valid = 1'b0;
    wb_recv_ctx = '0;
    wb_recv_row = '0;
  endtask

  // RAM contents follow the write-backs RAM_WRITE_DELAY cycles late
  task automatic update_ram_model();
    write_back_t entry;
    entry = send_log[slot(cycle-RAM_WRITE_DELAY)];
    if (entry.valid) begin
      ram_send[entry.index]  = entry.row[SROW_W-1:0];
      mask_send[entry.index] = '0;
    end
    entry = flow_log[slot(cycle-RAM_WRITE_DELAY)];
    if (entry.valid) begin
      ram_flow[entry.index]  = entry.row[FROW_W-1:0];
      mask_flow[entry.index] = '0;
    end
    entry = recv_log[slot(cycle-RAM_WRITE_DELAY)];
    if (entry.valid) begin
      ram_recv[entry.index]  = entry.row[RROW_W-1:0];
      mask_recv[entry.index] = '0;
    end
  endtask

  // Write-backs of the operations issued S_WB_SEND, S_WB_FLOW and R_WB ago
  task automatic drive_write_backs();
    s_record_t   send_op = s_ops[slot(cycle-S_WB_SEND)];
    s_record_t   flow_op = s_ops[slot(cycle-S_WB_FLOW)];
    r_record_t   recv_op = r_ops[slot(cycle-R_WB)];
    write_back_t entry;

    entry = '0;
    if (send_op.valid && send_op.send) begin
      entry.valid = 1'b1;
      entry.index = int'(send_op.issue.ctx);
      entry.row = 1024'(random_send_row());
      arch_send[entry.index] = entry.row[SROW_W-1:0];
    end
    send_log[slot(cycle)] = entry;
    wb_send_valid = entry.valid;
    wb_send_ctx = entry.valid ? CTX_W'(entry.index) : CTX_W'($urandom());
    wb_send_row = entry.valid ? cs_srow_t'(entry.row[SROW_W-1:0]) : random_send_row();

    entry = '0;
    if (flow_op.valid && flow_op.flow) begin
      entry.valid = 1'b1;
      entry.index = int'(flow_op.issue.flow);
      entry.row = 1024'(cs_frow_t'(random_wide()));
      arch_flow[entry.index] = entry.row[FROW_W-1:0];
    end
    flow_log[slot(cycle)] = entry;
    wb_flow_valid = entry.valid;
    wb_flow_idx = entry.valid ? FLOW_W'(entry.index) : FLOW_W'($urandom());
    wb_flow_row = entry.valid ? cs_frow_t'(entry.row[FROW_W-1:0]) : cs_frow_t'(random_wide());

    entry = '0;
    if (recv_op.valid && recv_op.recv) begin
      entry.valid = 1'b1;
      entry.index = int'(recv_op.issue.ctx);
      entry.row = 1024'(random_recv_row());
      arch_recv[entry.index] = entry.row[RROW_W-1:0];
    end
    recv_log[slot(cycle)] = entry;
    wb_recv_valid = entry.valid;
    wb_recv_ctx = entry.valid ? CTX_W'(entry.index) : CTX_W'($urandom());
    wb_recv_row = entry.valid ? cs_rrow_t'(entry.row[RROW_W-1:0]) : random_recv_row();
  endtask

  // Flips in one word of a row mask: 1 or 2 distinct bits of the codeword
  function automatic logic [CODE_W-1:0] word_mask(int flips);
    logic [CODE_W-1:0] mask = '0;
    int first = $urandom_range(CODE_W - 1);
    int second = $urandom_range(CODE_W - 2);
    mask[first] = 1'b1;
    if (flips == 2) begin
      if (second >= first) second++;
      mask[second] = 1'b1;
    end
    return mask;
  endfunction

  // Words hit by one injection: a scenario chosen so that every repair rule
  // comes up, or a random mix
  function automatic void pick_words(int words, ref int flips[]);
    int scenario = $urandom_range(5);
    flips = new[words];
    foreach (flips[i]) flips[i] = 0;
    case (scenario)
      0: flips[$urandom_range(words-1)] = 1;
      1: flips[0] = 2;
      2: flips[words>2?2 : 1] = 2;
      3: begin
        flips[0] = 2;
        flips[words>2?2 : 1] = 2;
      end
      4: begin
        flips[1] = 2;
        flips[0] = $urandom_range(2);
      end
      default: foreach (flips[i]) flips[i] = ($urandom_range(3) == 0) ? $urandom_range(1, 2) : 0;
    endcase
  endfunction

  function automatic bit row_busy(int index, int lane_depth, bit flow_row, bit recv_row);
    for (int at = cycle - lane_depth - 1; at < cycle; at++) begin
      if (recv_row) begin
        r_record_t op = r_ops[slot(at)];
        if (op.valid && op.recv && int'(op.issue.ctx) == index) return 1'b1;
      end else begin
        s_record_t op = s_ops[slot(at)];
        if (!flow_row && op.valid && op.send && int'(op.issue.ctx) == index) return 1'b1;
        if (flow_row && op.valid && op.flow && int'(op.issue.flow) == index) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Errors go only into rows with no write-back pending and no earlier
  // injection, so the next read of the row sees exactly these flips.
  task automatic maybe_inject();
    int flips [];
    int index;

    if ($urandom_range(7) != 0) return;
    case ($urandom_range(
        2
    ))
      0: begin
        index = $urandom_range(NUM_CTX - 1);
        if (row_busy(index, S_WB_SEND, 1'b0, 1'b0) || mask_send[index] != '0) return;
        pick_words(SROW_WORDS, flips);
        if ($urandom_range(1) == 0) begin
          // Body word instead of the signal word, so poison comes from all words
          for (int word = 2; word < SROW_WORDS; word++) begin
            if (flips[word] != 0 && word == 2) begin
              flips[$urandom_range(SROW_WORDS-1, 3)] = flips[word];
              flips[word] = 0;
            end
          end
        end
        for (int word = 0; word < SROW_WORDS; word++) begin
          if (flips[word] != 0) mask_send[index][word*CODE_W+:CODE_W] = word_mask(flips[word]);
        end
        send_inject_row  = 7'(index);
        send_inject_mask = mask_send[index];
        ->send_inject;
      end
      1: begin
        index = $urandom_range(NUM_FLOW - 1);
        if (row_busy(index, S_WB_FLOW, 1'b1, 1'b0) || mask_flow[index] != '0) return;
        pick_words(FROW_WORDS, flips);
        for (int word = 0; word < FROW_WORDS; word++) begin
          if (flips[word] != 0) mask_flow[index][word*CODE_W+:CODE_W] = word_mask(flips[word]);
        end
        u_dut.u_flow_store.u_ram.g_flops.memory[index] ^= mask_flow[index];
      end
      default: begin
        index = $urandom_range(NUM_CTX - 1);
        if (row_busy(index, R_WB, 1'b0, 1'b1) || mask_recv[index] != '0) return;
        pick_words(RROW_WORDS, flips);
        for (int word = 0; word < RROW_WORDS; word++) begin
          if (flips[word] != 0) mask_recv[index][word*CODE_W+:CODE_W] = word_mask(flips[word]);
        end
        u_dut.u_recv_store.u_ram.g_flops.memory[index] ^= mask_recv[index];
      end
    endcase
  endtask

  function automatic cs_sop_e random_s_op();
    int pick = $urandom_range(99);
    if (pick < 35) return SOP_SEND;
    if (pick < 50) return SOP_FB;
    if (pick < 60) return SOP_SKIP;
    if (pick < 63) return SOP_NONE;
    if (pick < 67) return SOP_OPEN;
    if (pick < 71) return SOP_CLOSE;
    if (pick < 77) return SOP_JOIN;
    if (pick < 81) return SOP_READ;
    return SOP_SCRUB;
  endfunction

  function automatic cs_rop_e random_r_op();
    int pick = $urandom_range(99);
    if (pick < 55) return ROP_PKT;
    if (pick < 60) return ROP_NONE;
    if (pick < 67) return ROP_OPEN;
    if (pick < 74) return ROP_CLOSE;
    if (pick < 81) return ROP_READ;
    return ROP_SCRUB;
  endfunction

  task automatic issue_operations();
    s_record_t s_record = '0;
    r_record_t r_record = '0;
    logic [1023:0] bits;
    logic [FLOW_W-1:0] drive_flow;

    if ($urandom_range(99) < 85) begin
      bits = random_wide();
      s_record.valid = 1'b1;
      s_record.issue = cs_s_issue_t'(bits[$bits(cs_s_issue_t)-1:0]);
      s_record.issue.op = random_s_op();
      s_record.send = !(s_record.issue.op inside {SOP_NONE, SOP_SKIP});
      s_record.flow = s_record.issue.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN};
      drive_flow = s_record.issue.flow;
      if (s_record.issue.op == SOP_OPEN) begin
        // An open visits the next flow row, whatever flow index it carries
        s_record.issue.ctx = CTX_W'($urandom_range(NUM_CTX - 1));
        s_record.issue.flow = FLOW_W'(visit_flow_model);
        visit_flow_model = (visit_flow_model + 1) % NUM_FLOW;
      end else if (s_record.issue.op == SOP_SCRUB) begin
        s_record.issue.ctx = CTX_W'(scrub_send_model);
        s_record.issue.flow = FLOW_W'(scrub_flow_model);
        scrub_send_model = (scrub_send_model + 1) % NUM_CTX;
        scrub_flow_model = (scrub_flow_model + 1) % NUM_FLOW;
      end else begin
        // Indices of rows not read are often out of range, and must not matter
        if (s_record.send || $urandom_range(1) == 0) begin
          s_record.issue.ctx = CTX_W'($urandom_range(NUM_CTX - 1));
        end
        if (s_record.flow || $urandom_range(1) == 0) begin
          s_record.issue.flow = FLOW_W'($urandom_range(NUM_FLOW - 1));
        end
      end
      if (s_record.send) begin
        s_record.send_stored = ram_send[int'(s_record.issue.ctx)];
        s_record.send_mask   = mask_send[int'(s_record.issue.ctx)];
      end
      if (s_record.flow) begin
        s_record.flow_stored = ram_flow[int'(s_record.issue.flow)];
        s_record.flow_mask   = mask_flow[int'(s_record.issue.flow)];
      end
    end
    s_ops[slot(cycle)] = s_record;
    s_valid_in = s_record.valid;
    s_issue_in = s_record.issue;
    if (s_record.issue.op == SOP_OPEN) s_issue_in.flow = drive_flow;

    if ($urandom_range(99) < 85) begin
      bits = random_wide();
      r_record.valid = 1'b1;
      r_record.issue = cs_r_issue_t'(bits[$bits(cs_r_issue_t)-1:0]);
      r_record.issue.op = random_r_op();
      r_record.recv = r_record.issue.op != ROP_NONE;
      if (r_record.issue.op == ROP_SCRUB) begin
        r_record.issue.ctx = CTX_W'(scrub_recv_model);
        scrub_recv_model   = (scrub_recv_model + 1) % NUM_CTX;
      end else if (r_record.recv || $urandom_range(1) == 0) begin
        r_record.issue.ctx = CTX_W'($urandom_range(NUM_CTX - 1));
      end
      if (r_record.recv) begin
        r_record.recv_stored = ram_recv[int'(r_record.issue.ctx)];
        r_record.recv_mask   = mask_recv[int'(r_record.issue.ctx)];
      end
    end
    r_ops[slot(cycle)] = r_record;
    r_valid_in = r_record.valid;
    r_issue_in = r_record.issue;
  endtask

  // One cycle, on the falling edge
  task automatic step();
    if (!rst_n) begin
      clear_state();
      sweep_cycles  = 0;
      sweep_checked = 1'b0;
      return;
    end
    if (!init_done) begin
      sweep_cycles++;
      return;
    end
    if (!sweep_checked) begin
      sweep_checked = 1'b1;
      if (sweep_cycles != SWEEP_ROWS) begin
        fail($sformatf("init sweep took %0d cycles, expected %0d", sweep_cycles, SWEEP_ROWS));
      end
    end

    check_outputs();
    expect_s(cycle - S_MERGE);
    expect_r(cycle - R_MERGE);
    update_ram_model();
    drive_write_backs();
    maybe_inject();
    if (running) begin
      issue_operations();
    end else begin
      s_ops[slot(cycle)] = '0;
      r_ops[slot(cycle)] = '0;
      s_valid_in = 1'b0;
      r_valid_in = 1'b0;
    end
    cycle++;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    running = 1'b0;
    sweep_cycles = 0;
    sweep_checked = 1'b0;
    clear_state();
    forever begin
      @(negedge clk);
      step();
    end
  end

  // A reset in mid-traffic restarts the sweep, and operations issue in the
  // first cycle with init_done_o high.
  task automatic require_seen(string what, int count);
    if (count == 0) fail($sformatf("%s never came up", what));
  endtask

  initial begin
    rst_n = 1'b0;
    params = CS_PARAM_DEFAULT;
    params.r_min_def = 38'h2_1234_5678;
    params.w_init = 33'h1_2345_6789;

    for (int phase = 0; phase < 2; phase++) begin
      repeat (3) @(posedge clk);
      #2 rst_n = 1'b1;
      running = 1'b1;
      wait (init_done);
      repeat (CYCLES_PER_PHASE) @(posedge clk);
      #3 rst_n = 1'b0;
    end

    // Drain after a last reset
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    wait (init_done);
    repeat (50) @(posedge clk);
    running = 1'b0;
    repeat (S_WB_FLOW + 4) @(posedge clk);

    $display("corrected: send %0d flow %0d recv %0d", seen_send_sbe, seen_flow_sbe, seen_recv_sbe);
    $display("repaired: poison %0d, config lost %0d, config copy %0d, flow %0d, recv %0d",
             seen_poison, seen_cfg_lost, seen_cfg_repair, seen_flow_lost, seen_recv_reset);
    $display("receiver closed %0d, superseded errors %0d", seen_recv_closed, seen_superseded_dbe);
    $display("bypass hits: send %0d flow %0d recv %0d", seen_send_hits, seen_flow_hits,
             seen_recv_hits);
    $display("matches: send %0d flow %0d recv %0d", seen_match_send, seen_match_flow,
             seen_match_recv);

    require_seen("sender correction", seen_send_sbe);
    require_seen("flow correction", seen_flow_sbe);
    require_seen("receiver correction", seen_recv_sbe);
    require_seen("poison", seen_poison);
    require_seen("configuration lost", seen_cfg_lost);
    require_seen("configuration copy repair", seen_cfg_repair);
    require_seen("flow repair", seen_flow_lost);
    require_seen("receiver restart", seen_recv_reset);
    require_seen("receiver closed", seen_recv_closed);
    require_seen("superseded error", seen_superseded_dbe);
    require_seen("sender bypass", seen_send_hits);
    require_seen("flow bypass", seen_flow_hits);
    require_seen("receiver bypass", seen_recv_hits);
    require_seen("sender match", seen_match_send);
    require_seen("flow match", seen_match_flow);
    require_seen("receiver match", seen_match_recv);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
