// Unit test of the rate-law unit against a serial model of the rate law.
module tb_cs_rate;
  import cs_pkg::*;
  import tb_cs_rate_pkg::*;

  localparam int NUM_ROWS = 32;
  localparam int RANDOM_ROW_FIRST = 21;
  localparam int RANDOM_OPS = 2500;
  localparam int LATENCY = S_VINC - S_COEF;
  localparam int HISTORY = 64;
  localparam int MERGE_AGE = S_FWD_SEND + 1;
  localparam int DRAIN_CYCLES = 20;
  localparam logic [63:0] MS = 64'd1000000;
  localparam int unsigned MS32 = 1000000;
  localparam wide_t TIME_MAX = (wide_t'(1) << 64) - 1;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  cs_param_t params;
  cs_derived_t derived;
  logic in_valid;
  cs_s_issue_t in_issue;
  cs_srow_t in_srow;
  cs_frow_t in_frow;
  cs_s_mem_t in_mem;
  logic [S_FWD_SEND:1] in_match_send;
  logic [S_FWD_FLOW:1] in_match_flow;
  cs_srow_t [S_VIEW_HI:S_VIEW_LO] send_view;
  cs_srow_t [S_LOOP_LAST:S_VIEW_LO] rate_view;
  logic out_valid;
  cs_s_op_t out_op;

  initial clk = 1'b0;
  always #2 clk = ~clk;

  cs_rate u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .params_i       (params),
      .derived_i      (derived),
      .in_valid_i     (in_valid),
      .in_issue_i     (in_issue),
      .in_srow_i      (in_srow),
      .in_frow_i      (in_frow),
      .in_mem_i       (in_mem),
      .in_match_send_i(in_match_send),
      .in_match_flow_i(in_match_flow),
      .send_view_i    (send_view),
      .rate_view_o    (rate_view),
      .out_valid_o    (out_valid),
      .out_op_o       (out_op)
  );

  // The rest of the lane as the top level wires it. The pacer passes the
  // row on from position 10 and the context memory keeps the rows written
  // back. Slots without an operation hold X, so a wrong pick shows.
  cs_srow_t [S_VIEW_HI:S_VINC+1] tail_q;

  always_ff @(posedge clk) begin
    tail_q[S_VINC+1] <= out_valid ? out_op.srow : 'x;
    for (int position = S_VINC + 2; position <= S_VIEW_HI; position++) begin
      tail_q[position] <= tail_q[position-1];
    end
  end

  always_comb begin
    for (int position = S_VIEW_LO; position <= S_LOOP_LAST; position++) begin
      send_view[position] = rate_view[position];
    end
    send_view[S_VINC] = out_valid ? out_op.srow : 'x;
    for (int position = S_VINC + 1; position <= S_VIEW_HI; position++) begin
      send_view[position] = tail_q[position];
    end
  end

  // ---------------------------------------------------------------------------
  // Issue side: slots, match vectors, merged rows and the issue hold
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    logic        row_op;
    row_t        ctx;
    logic [63:0] t;
    logic        stepped;
    logic [12:0] merged_m_prev;
  } slot_t;

  typedef struct packed {
    int       slot;
    cs_srow_t row;
  } written_t;

  typedef struct packed {
    cs_s_op_t op;
    logic     skip;
  } expect_t;


  rate_model model = new();
  stimulus stim = new();
  slot_t slots[HISTORY];
  int now_slot;
  cs_srow_t initial_row[NUM_ROWS];
  cs_srow_t model_row[NUM_ROWS];
  written_t written[NUM_ROWS][$];
  expect_t expected_q[$];
  int served;
  int errors;
  int checks;
  int issued;
  int holds;

  function automatic logic [5:0] slot_index(int slot);
    return 6'(slot % HISTORY);
  endfunction

  function automatic slot_t slot_at(int slot);
    if (slot < 0 || slot <= now_slot - HISTORY) return '0;
    return slots[slot_index(slot)];
  endfunction

  // The row as the context memory merges it: every write-back done before
  // the merge, that is every operation at least S_FWD_SEND + 1 slots older
  function automatic cs_srow_t merged_row(row_t ctx);
    cs_srow_t row;
    row = initial_row[ctx];
    for (int i = 0; i < written[ctx].size(); i++) begin
      if (written[ctx][i].slot <= now_slot - MERGE_AGE) row = written[ctx][i].row;
    end
    return row;
  endfunction

  function automatic logic [S_FWD_SEND:1] match_for(row_t ctx);
    logic [S_FWD_SEND:1] match;
    // A slot's time and step flag do not matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t older;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      older = slot_at(now_slot - k);
      match[k] = older.valid && older.row_op && older.ctx == ctx;
    end
    return match;
  endfunction

  // cs_evq holds a candidate while a same-context operation issued in the
  // last I_S cycles is at least one control interval older
  function automatic bit must_hold(row_t ctx, logic [63:0] t);
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t older;
    /* verilator lint_on UNUSEDSIGNAL */
    wide_t reach;
    for (int k = 1; k <= I_S; k++) begin
      older = slot_at(now_slot - k);
      reach = min_w(wide_t'(older.t) + wide_t'(params.ctrl_interval), TIME_MAX);
      if (older.valid && older.row_op && older.ctx == ctx && wide_t'(t) >= reach) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic idle_cycle();
    @(negedge clk);
    in_valid = 1'b0;
    in_issue = 'x;
    in_srow = 'x;
    in_frow = 'x;
    in_mem = 'x;
    in_match_send = 'x;
    in_match_flow = 'x;
    slots[slot_index(now_slot)] = '0;
    now_slot++;
  endtask

  function automatic cs_s_issue_t make_issue(cs_sop_e op, row_t ctx, logic [63:0] t);
    cs_s_issue_t issue;
    issue = '0;
    issue.op = op;
    issue.ctx = CTX_W'(ctx);
    issue.flow = FLOW_W'($urandom());
    issue.bytes = BYTES_W'($urandom_range(9000, 64));
    issue.t_ns = t;
    for (int port = 0; port < NUM_PORT_MAX; port++) begin
      issue.marks[port] = ($urandom_range(3) == 0) ? ECN_W'($urandom()) : '0;
    end
    return issue;
  endfunction

  // Forwarding cases that an operation reaches
  function automatic void cover_forwarding(logic [S_FWD_SEND:1] match, logic stepped,
                                           logic [12:0] merged_m_prev);
    int nearest;
    // Only the step flag and the merged m_prev of a slot matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t older;
    slot_t behind;
    /* verilator lint_on UNUSEDSIGNAL */
    nearest = 0;
    for (int k = S_FWD_SEND; k >= 1; k--) if (match[k]) nearest = k;
    if (nearest != 0 && nearest < I_S + 1) model.covered[COV_RECORD_FORWARD] = 1'b1;
    if (nearest != 0 && !stepped) model.covered[COV_EXIT_FORWARD] = 1'b1;
    older = slot_at(now_slot - nearest);
    if (stepped && nearest != 0 && nearest < I_S + 1 && older.merged_m_prev != merged_m_prev) begin
      model.covered[COV_MERGED_M_PREV] = 1'b1;
    end
    if (stepped) begin
      nearest = 0;
      for (int k = S_FWD_SEND; k >= I_S + 1; k--) if (match[k]) nearest = k;
      older  = slot_at(now_slot - nearest);
      behind = slot_at(now_slot - nearest - 1);
      if (nearest == I_S + 1 && older.stepped) model.covered[COV_ENTRY_DISTANCE_4] = 1'b1;
      if (nearest != 0 && nearest < S_FWD_SEND && !older.stepped && match[nearest+1]
          && behind.stepped) begin
        model.covered[COV_ENTRY_BEHIND_PLAIN] = 1'b1;
      end
    end
  endfunction

  // Drive one operation in the next free slot that the hold allows
  task automatic drive(request_t request);
    cs_s_issue_t issue;
    row_t ctx;
    bit row_op;
    bit held;
    cs_srow_t merged;
    cs_s_mem_t mem;
    logic [S_FWD_SEND:1] match;
    model_out_t result;
    expect_t entry;
    slot_t this_slot;

    ctx = request.ctx;
    issue = make_issue(request.op, ctx, request.t);
    issue.ece = request.ece;
    issue.cap8 = request.cap8;
    issue.mode = request.mode;
    issue.port = request.port;
    issue.rate = request.rate;
    issue.skip_status = request.skip_status;
    row_op = (request.op != SOP_SKIP);
    repeat (request.gap) idle_cycle();
    forever begin
      held = row_op && must_hold(ctx, request.t);
      if (!held) break;
      holds++;
      idle_cycle();
    end

    @(negedge clk);
    if (request.op == SOP_SEND) issue.marks[model_row[ctx].cfg.port] = request.mark;
    match = row_op ? match_for(ctx) : '0;
    merged = row_op ? merged_row(ctx) : cs_srow_t'({$urandom(), $urandom(), $urandom()});
    mem = '0;
    if (request.poison || request.config_lost) begin
      if (match != '0) $fatal(1, "poison injected with an older operation in flight");
      mem.send_dbe = 1'b1;
      mem.send_poison = request.poison;
      mem.cfg_lost = request.config_lost;
      merged = request.config_lost ? '0 : model.poison_row(model_row[ctx].cfg);
      model_row[ctx] = merged;
    end
    if (request.flow_error && issue.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB}) begin
      mem.flow_dbe  = 1'b1;
      mem.flow_lost = 1'b1;
    end
    // Errors in rows that newer data replaces are only counted
    if (row_op && $urandom_range(31) == 0) mem.send_dbe = 1'b1;
    if (row_op && $urandom_range(31) == 0) mem.flow_dbe = 1'b1;
    mem.send_sbe = row_op && $urandom_range(15) == 0;
    mem.flow_sbe = row_op && $urandom_range(15) == 0;

    in_valid = 1'b1;
    in_issue = issue;
    in_srow = merged;
    in_frow = cs_frow_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    in_mem = mem;
    in_match_send = match;
    in_match_flow = S_FWD_FLOW'($urandom());

    entry = '0;
    entry.skip = !row_op;
    entry.op.issue = issue;
    entry.op.frow = in_frow;
    entry.op.mem = mem;
    entry.op.match_send = match;
    entry.op.match_flow = in_match_flow;
    if (row_op) begin
      result = model.apply(model_row[ctx], issue, mem.send_poison);
      entry.op.srow = result.srow;
      if (issue.op != SOP_OPEN) entry.op.srow.vt = merged.vt;
      entry.op.r_in = result.r_in;
      entry.op.rate_ns = RATE_NS_W'((128'(result.r_in) * 128'(INV_NS)) >> RATE_NS_SHIFT);
      entry.op.dt_clipped = (result.dt_send >> SEND_DT_W != 0) ? '1
          : SEND_DT_W'(result.dt_send);
      entry.op.rate_ns_copy = {RATE_NS_COPIES{entry.op.rate_ns}};
      entry.op.dt_clipped_copy = entry.op.dt_clipped;
      entry.op.dt_send = result.dt_send;
      entry.op.advance = result.advance;
      entry.op.stepped = result.stepped;
      entry.op.seeded_now = result.seeded_now;
      entry.op.first_hop_mark = result.mark;
      entry.op.status = result.status;
      entry.op.cause = (mem.send_poison || mem.cfg_lost || mem.flow_lost) ? ERR_DBE : result.cause;
      written[ctx].push_back('{slot: now_slot, row: result.srow});
      if (written[ctx].size() > 2 * S_FWD_SEND) void'(written[ctx].pop_front());
      if (request.poison && result.seeded_now) model.covered[COV_POISON_SEED] = 1'b1;
      cover_forwarding(match, result.stepped, merged.sig.m_prev);
    end else begin
      entry.op.srow   = merged;
      entry.op.status = issue.skip_status;
      entry.op.cause  = ERR_NONE;
    end
    expected_q.push_back(entry);

    this_slot = '0;
    this_slot.valid = 1'b1;
    this_slot.row_op = row_op;
    this_slot.ctx = ctx;
    this_slot.t = issue.t_ns;
    this_slot.stepped = row_op && entry.op.stepped;
    this_slot.merged_m_prev = merged.sig.m_prev;
    slots[slot_index(now_slot)] = this_slot;
    now_slot++;
    issued++;
  endtask

  // One process drives every operation, so the driving code exists once.
  // The stimulus only queues requests and waits where it reads the model.
  initial begin
    request_t request;
    served = 0;
    forever begin
      wait (stim.requests.size() != 0);
      request = stim.requests.pop_front();
      drive(request);
      served++;
    end
  end

  // Wait until every queued operation has been driven
  task automatic flush();
    wait (served == stim.posted);
  endtask

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------

  function automatic void report_row(cs_srow_t got, cs_srow_t want);
    if (got.cfg !== want.cfg) $display("  cfg %h want %h", got.cfg, want.cfg);
    if (got.cfg_copy !== want.cfg_copy)
      $display("  cfg_copy %h want %h", got.cfg_copy, want.cfg_copy);
    if (got.sig !== want.sig) $display("  sig %h want %h", got.sig, want.sig);
    if (got.r !== want.r) $display("  r %0d want %0d", got.r, want.r);
    if (got.r_min !== want.r_min) $display("  r_min %0d want %0d", got.r_min, want.r_min);
    if (got.r_bkt !== want.r_bkt) $display("  r_bkt %0d want %0d", got.r_bkt, want.r_bkt);
    if ({got.pad_r, got.pad_min, got.pad_bkt} !== {want.pad_r, want.pad_min, want.pad_bkt}) begin
      $display("  pad bits differ");
    end
    if (got.vt !== want.vt) $display("  vt %h want %h", got.vt, want.vt);
    if (got.t_send !== want.t_send) $display("  t_send %0d want %0d", got.t_send, want.t_send);
    if (got.t_ctrl !== want.t_ctrl) $display("  t_ctrl %0d want %0d", got.t_ctrl, want.t_ctrl);
    if (got.t_fb !== want.t_fb) $display("  t_fb %0d want %0d", got.t_fb, want.t_fb);
    if (got.t_loc !== want.t_loc) $display("  t_loc %0d want %0d", got.t_loc, want.t_loc);
    if (got.t_cap !== want.t_cap) $display("  t_cap %0d want %0d", got.t_cap, want.t_cap);
    if (got.t_bkt !== want.t_bkt) $display("  t_bkt %0d want %0d", got.t_bkt, want.t_bkt);
  endfunction

  function automatic void check_output(cs_s_op_t seen);
    expect_t  want;
    cs_s_op_t got;
    if (expected_q.size() == 0) begin
      errors++;
      $error("output without an operation");
      return;
    end
    want = expected_q.pop_front();
    got  = seen;
    if (want.skip) begin
      got.r_in = want.op.r_in;
      got.rate_ns = want.op.rate_ns;
      got.rate_ns_copy = want.op.rate_ns_copy;
    end
    checks++;
    if (got !== want.op) begin
      errors++;
      $error("op %s ctx %0d t %0d: output differs", want.op.issue.op.name(), want.op.issue.ctx,
             want.op.issue.t_ns);
      report_row(got.srow, want.op.srow);
      if (got.issue !== want.op.issue) $display("  issue differs");
      if (got.frow !== want.op.frow) $display("  frow differs");
      if (got.mem !== want.op.mem) $display("  mem %b want %b", got.mem, want.op.mem);
      if (got.r_in !== want.op.r_in) $display("  r_in %0d want %0d", got.r_in, want.op.r_in);
      if (got.rate_ns !== want.op.rate_ns || got.rate_ns_copy !== want.op.rate_ns_copy) begin
        $display("  rate_ns %0d/%0d/%0d want %0d", got.rate_ns, got.rate_ns_copy[0],
                 got.rate_ns_copy[1], want.op.rate_ns);
      end
      if (got.dt_clipped !== want.op.dt_clipped || got.dt_clipped_copy !== want.op.dt_clipped) begin
        $display("  dt_clipped %0d/%0d want %0d", got.dt_clipped, got.dt_clipped_copy,
                 want.op.dt_clipped);
      end
      if (got.dt_send !== want.op.dt_send) begin
        $display("  dt_send %0d want %0d", got.dt_send, want.op.dt_send);
      end
      $display(
          "  advance %b/%b stepped %b/%b seeded_now %b/%b mark %0d/%0d status %s/%s cause %s/%s",
          got.advance, want.op.advance, got.stepped, want.op.stepped, got.seeded_now,
          want.op.seeded_now, got.first_hop_mark, want.op.first_hop_mark, got.status.name(),
          want.op.status.name(), got.cause.name(), want.op.cause.name());
      if (got.match_send !== want.op.match_send || got.match_flow !== want.op.match_flow) begin
        $display("  match vectors differ");
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid === 1'b1) check_output(out_op);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic drain();
    flush();
    repeat (LATENCY + S_FWD_SEND + 2) idle_cycle();
  endtask

  function automatic real rate_of(row_t ctx);
    return real'(model_row[ctx].r) / 65536.0;
  endfunction

  function automatic void expect_near(string what, real value, real low, real high);
    checks++;
    if (value < low || value > high) begin
      errors++;
      $error("%s: %f outside [%f, %f]", what, value, low, high);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Slow start: the seed rate grows by about e over one time constant
  task automatic case_slow_start();
    logic [63:0] t0;
    t0 = 64'd5000000;
    stim.open_ctx(0, MODE_MBECN, 1, 0);
    stim.send(0, t0);
    for (int step = 1; step <= 20; step++) stim.send(0, t0 + 64'(step) * MS);
    // (1 + 1/20)^20 with the Q24 truncations
    flush();
    expect_near("slow start over 20 ms", rate_of(0) / 65536.0, 2.60, 2.72);
    for (int step = 21; step <= 40; step++) stim.send(0, t0 + 64'(step) * MS, 0, $urandom_range(2));
  endtask

  // Feedback ends slow start, then plain increase once the estimate is zero
  task automatic case_end_by_ece();
    logic [63:0] t0;
    t0 = 64'd7000000;
    stim.open_ctx(1, MODE_MBECN, 2, 0);
    stim.send(1, t0);
    stim.send(1, t0 + MS);
    stim.send(1, t0 + 2 * MS);
    stim.feedback(1, t0 + 3 * MS, 96);
    stim.feedback(1, t0 + 4 * MS, 0);
    for (int step = 5; step <= 50; step++) stim.send(1, t0 + 64'(step) * MS);
  endtask

  // A first-hop mark ends slow start and drives the cut
  task automatic case_end_by_mark();
    logic [63:0] t0;
    t0 = 64'd9000000;
    stim.open_ctx(2, MODE_MBECN, 5, 64'd1 << 24);
    stim.send(2, t0);
    stim.send(2, t0 + MS);
    stim.send(2, t0 + 2 * MS + 17, 3);
    for (int step = 3; step <= 12; step++) begin
      stim.send(2, t0 + 64'(step) * MS, (step % 3 == 0) ? 8'd4 : 8'd0);
    end
  endtask

  // One step at r = 2^20 B/s with ece = 256 over 1 ms, also checked in real
  // arithmetic against section 5 of the algorithm document
  task automatic case_worked_example();
    logic [63:0] t0;
    real r0, cut, expect_rate;
    t0 = 64'd11000000;
    stim.open_ctx(3, MODE_MBECN, 0, 64'd1 << 20);
    stim.feedback(3, t0, 0);
    stim.feedback(3, t0 + MS, 256);
    flush();
    r0 = 1048576.0;
    cut = r0 * 256.0 / (4.0 * 512.0) + r0 * 256.0 * 1.0 / (1000.0 * 512.0);
    expect_rate = r0 - cut + r0 * 0.001 / 8.0 + 65536.0 * 0.001;
    expect_near("worked example", rate_of(3), expect_rate - 1.0, expect_rate + 1.0);
  endtask

  // The cut is clamped to a halving. The gap is also past the idle cap.
  task automatic case_half();
    logic [63:0] t0;
    t0 = 64'd13000000;
    stim.open_ctx(4, MODE_MBECN, 3, 64'd1 << 26);
    stim.feedback(4, t0, 0);
    stim.feedback(4, t0 + MS, 32);
    stim.feedback(4, t0 + 301 * MS, 8160);
    stim.feedback(4, t0 + 302 * MS, 8160);
  endtask

  // Staleness at 2^30 B/s: the local mark ages out at the floor of the horizon
  task automatic case_stale_high();
    logic [63:0] t0;
    logic [63:0] floor;
    t0 = 64'd15000000;
    floor = 64'(params.fb_floor);
    for (int ctx = 5; ctx <= 6; ctx++) begin
      stim.open_ctx(row_t'(ctx), MODE_MBECN, 4, 64'd1 << 30);
      stim.feedback(row_t'(ctx), t0, 0);
      stim.send(row_t'(ctx), t0 + MS, 6);
    end
    stim.send(5, t0 + MS + floor);
    stim.send(6, t0 + MS + floor + 1);
    // Feedback ages out the same way
    stim.feedback(5, t0 + 2 * MS + floor, 40);
    stim.send(5, t0 + 2 * MS + 2 * floor + 1);
  endtask

  // At the rate floor the horizon is 4 * B_target / r, just inside and past
  task automatic case_stale_floor();
    logic [63:0] t0;
    logic [63:0] horizon;
    t0 = 64'd17000000;
    horizon = 64'(derived.k_stale) / 64'(params.r_min_def);
    for (int ctx = 7; ctx <= 8; ctx++) begin
      stim.open_ctx(row_t'(ctx), MODE_MBECN, 6, 64'(params.r_min_def));
      stim.feedback(row_t'(ctx), t0, 0);
      stim.feedback(row_t'(ctx), t0 + MS, 100);
    end
    stim.send(7, t0 + MS + horizon);
    stim.send(8, t0 + MS + horizon + 1);
  endtask

  // Capacity moves the floor half way per code and ages out after 16 horizons
  task automatic case_capacity();
    logic [63:0] t0;
    logic [63:0] cap_horizon;
    t0 = 64'd19000000;
    cap_horizon = 64'(params.fb_floor) * 16;
    stim.open_ctx(9, MODE_MBECN, 7, 64'd1 << 30);
    stim.feedback(9, t0, 0);
    stim.feedback(9, t0 + MS, 64, 8'd137);
    stim.feedback(9, t0 + 2 * MS, 64, 8'd137);
    stim.feedback(9, t0 + 3 * MS, 0, 8'd120);
    for (int step = 4; step <= 8; step++) stim.send(9, t0 + 64'(step) * MS);
    // A fresh capacity floor binds after a deep cut
    stim.open_ctx(10, MODE_MBECN, 1, 64'd1 << 22);
    stim.feedback(10, t0, 0);
    stim.feedback(10, t0 + MS, 8000, 8'd160);
    stim.feedback(10, t0 + 2 * MS, 8000, 8'd160);
    stim.feedback(10, t0 + 3 * MS, 8000);
    // Stale capacity: the step uses the defaults and the kept floor survives
    stim.send(9, t0 + 3 * MS + cap_horizon + 1);
    stim.feedback(9, t0 + 4 * MS + cap_horizon + 1, 0, 8'd137);
    // Below 2^18 B/s the capacity horizon is 16 * 4 * B_target / r. The
    // floor set by code 88 holds the rate there until the code ages out.
    for (int ctx = 19; ctx <= 20; ctx++) begin
      stim.open_ctx(row_t'(ctx), MODE_MBECN, 2, 64'd1 << 16);
      stim.feedback(row_t'(ctx), t0, 0);
      stim.feedback(row_t'(ctx), t0 + MS, 1, 8'd88);
      flush();
      cap_horizon = (64'(derived.k_stale) << 4) / (64'(model_row[ctx].r) >> 16);
      stim.feedback(row_t'(ctx), t0 + MS + cap_horizon + 64'(ctx - 19), 8160);
    end
    // A slow path: the derived slope r_min sits below the default slope
    stim.open_ctx(18, MODE_MBECN, 3, 64'd1 << 18);
    stim.feedback(18, t0, 0);
    stim.feedback(18, t0 + MS, 64, 8'd80);
    for (int step = 2; step <= 4; step++) stim.send(18, t0 + 64'(step) * MS);
  endtask

  // Washout pulls every damping bucket, and a gap past the idle cap restarts it
  task automatic case_washout();
    logic [63:0] t0;
    t0 = 64'd21000000;
    stim.open_ctx(11, MODE_MBECN, 2, 64'd1 << 28);
    stim.feedback(11, t0, 0);
    stim.feedback(11, t0 + MS, 200);
    for (int step = 2; step <= 70; step++) begin
      if (step % 10 == 0) stim.feedback(11, t0 + 64'(step) * MS, 16'(300 + step));
      else if (step % 10 == 5) stim.feedback(11, t0 + 64'(step) * MS, 0);
      else stim.send(11, t0 + 64'(step) * MS);
    end
    stim.send(11, t0 + 130 * MS);
    stim.send(11, t0 + 131 * MS);
    // Exactly the idle cap still pulls, one ns more restarts the bucket
    stim.send(11, t0 + 131 * MS + 64'(params.idle_cap));
    stim.send(11, t0 + 131 * MS + 2 * 64'(params.idle_cap) + 1);
  endtask

  // Rate clamped at r_max, and FIXED and NOP rows
  task automatic case_ceiling_and_modes();
    logic [63:0] t0;
    t0 = 64'd23000000;
    stim.open_ctx(12, MODE_MBECN, 0, 64'(params.r_max));
    stim.send(12, t0);
    stim.send(12, t0 + MS);
    stim.send(12, t0 + 2 * MS);
    stim.open_ctx(13, MODE_FIXED, 3, 64'(params.r_max) + 5);
    stim.send(13, t0, 9);
    stim.send(13, t0 + MS);
    stim.feedback(13, t0 + 2 * MS, 500, 8'd100);
    stim.send(13, t0 + 3 * MS);
    stim.open_ctx(14, MODE_NOP, 4, 12345);
    stim.send(14, t0, 2);
    stim.send(14, t0 + MS);
    stim.feedback(14, t0 + 2 * MS, 64);
    stim.command(SOP_READ, 14, t0 + 2 * MS);
  endtask

  // Forwarding in compressed time
  task automatic case_forwarding();
    logic [63:0] t0;
    t0 = 64'd25000000;
    stim.open_ctx(15, MODE_MBECN, 1, 64'd1 << 25);
    stim.feedback(15, t0, 0);
    stim.feedback(15, t0 + MS, 120);
    // Steps a control interval apart: the hold places each one 4 slots
    // behind the last, where it takes r from position 10.
    stim.feedback(15, t0 + 2 * MS, 160);
    stim.feedback(15, t0 + 3 * MS, 90);
    stim.send(15, t0 + 4 * MS, 7);
    // A plain send right behind a step, then a step 5 slots behind the
    // first, whose nearest finished source is the plain send
    stim.feedback(15, t0 + 5 * MS, 30);
    stim.send(15, t0 + 5 * MS + 10, 2);
    stim.send(15, t0 + 6 * MS, 0, 3);
    // Back-to-back records of the stage-4 fields
    stim.send(15, t0 + 6 * MS + 1, 5);
    stim.feedback(15, t0 + 6 * MS + 2, 77, 8'd150);
    stim.send(15, t0 + 6 * MS + 3);
    stim.command(SOP_READ, 15, t0 + 6 * MS + 3);
    stim.feedback(15, t0 + 6 * MS + 4, 70, 8'd151);
    stim.feedback(15, t0 + 7 * MS + 4, 10);
    stim.command(SOP_JOIN, 15, t0 + 7 * MS + 4);
    stim.send(15, t0 + 7 * MS + 5, 1);
    // A step that retired just before this merge but after the merge of a
    // nearer plain operation: m_prev must come from the merged row.
    drain();
    stim.feedback(15, t0 + 20 * MS, 900);
    stim.send(15, t0 + 20 * MS + MS / 2, 0, S_FWD_SEND - 1);
    stim.feedback(15, t0 + 21 * MS + MS / 5, 950, 8'd0, 1);
  endtask

  // Closed rows, commands, skipped sends, poison and memory errors
  task automatic case_errors();
    logic [63:0] t0;
    t0 = 64'd27000000;
    stim.send(16, t0, 3);
    stim.feedback(16, t0 + 1, 100);
    stim.open_ctx(16, MODE_MBECN, 2, 0);
    stim.command(SOP_CLOSE, 16);
    stim.send(16, t0 + 2, 3);
    stim.feedback(16, t0 + 3, 50, 8'd100);
    stim.open_ctx(16, MODE_MBECN, 2, 64'd1 << 21);
    stim.send(16, t0 + 4, 0);
    stim.send(16, t0 + 5 + MS, 4);
    stim.command(SOP_SKIP, 16, t0 + 6 + MS, 0, ST_REGRESS);
    stim.command(SOP_SCRUB, 16);
    // Poison found by a send: the row restarts at the floor and the send seeds it
    drain();
    stim.faulty(SOP_SEND, 16, t0 + 20 * MS, 1'b1, 1'b0, 1'b0);
    stim.send(16, t0 + 21 * MS);
    stim.send(16, t0 + 22 * MS);
    // Both configuration copies lost: the row is closed
    drain();
    stim.faulty(SOP_FB, 16, t0 + 23 * MS, 1'b0, 1'b1, 1'b0);
    // Flow-row error on a send
    stim.open_ctx(17, MODE_FIXED, 1, 64'd1 << 20);
    stim.faulty(SOP_SEND, 17, t0, 1'b0, 1'b0, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic over a few rows, with same-row bursts in compressed time
  // ---------------------------------------------------------------------------

  function automatic int short_gap();
    return ($urandom_range(2) == 0) ? int'($urandom_range(6)) : 0;
  endfunction

  task automatic random_traffic(int operations);
    logic [63:0] row_time[NUM_ROWS];
    row_t ctx;
    int choice;
    int spacing;
    logic [63:0] t;
    logic [63:0] rate;
    logic [7:0] mark;
    logic [ECE_IN_W-1:0] ece;
    logic [7:0] cap8;
    cs_mode_e mode;
    cs_sop_e op;
    cs_sop_e commands[5];

    commands = '{SOP_JOIN, SOP_READ, SOP_SCRUB, SOP_CLOSE, SOP_SKIP};
    for (int i = 0; i < NUM_ROWS; i++) row_time[i] = 64'd100000000000;
    for (int index = RANDOM_ROW_FIRST; index < NUM_ROWS; index++) begin
      mode = ($urandom_range(9) == 0) ? MODE_FIXED : MODE_MBECN;
      rate = ($urandom_range(1) == 0) ? 64'd0 : 64'($urandom_range(32'h4000_0000));
      stim.open_ctx(row_t'(index), mode, PORT_W'($urandom_range(7)), rate);
    end

    for (int n = 0; n < operations; n++) begin
      ctx = row_t'($urandom_range(NUM_ROWS - 1, RANDOM_ROW_FIRST));
      choice = int'($urandom_range(99));
      spacing = int'($urandom_range(9));
      case (spacing)
        0, 1, 2: row_time[ctx] += MS;
        3: row_time[ctx] += 64'($urandom_range(5 * MS32));
        4: row_time[ctx] += 64'($urandom_range(70 * MS32, 40 * MS32));
        5: row_time[ctx] += 64'($urandom_range(3)) * 64'(params.fb_floor);
        6: row_time[ctx] += 64'(params.idle_cap) + 64'($urandom_range(1));
        default: row_time[ctx] += 64'($urandom_range(1000));
      endcase
      t = row_time[ctx];
      if (choice < 45) begin
        mark = ($urandom_range(3) == 0) ? ECN_W'($urandom_range(255, 1)) : '0;
        stim.send(ctx, t, mark, short_gap());
      end else if (choice < 85) begin
        ece  = ($urandom_range(3) == 0) ? '0 : ECE_IN_W'($urandom_range(ECE_MAX));
        cap8 = ($urandom_range(2) == 0) ? CAP_W'($urandom_range(255, 1)) : '0;
        stim.feedback(ctx, t, ece, cap8, short_gap());
      end else if (choice < 97) begin
        op = commands[$urandom_range(4)];
        if (op == SOP_CLOSE && $urandom_range(1) == 0) op = SOP_READ;
        stim.command(op, ctx, t, short_gap());
      end else begin
        mode = ($urandom_range(4) == 0) ? MODE_FIXED : MODE_MBECN;
        stim.open_ctx(ctx, mode, PORT_W'($urandom_range(7)), 64'($urandom_range(32'h8000_0000)), t);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Parameter sets and reset
  // ---------------------------------------------------------------------------

  function automatic void load_params(cs_param_t set);
    model.load(set);
    params  = model.params;
    derived = model.derived;
  endfunction

  // Another legal set: a small M, a short slow start against a long idle
  // cap (so the growth factor saturates), and a floor above the slope.
  function automatic cs_param_t other_params();
    cs_param_t set;
    set = CS_PARAM_DEFAULT;
    set.m_shift = 4'd6;
    set.b_target = 20'd8000;
    set.a_def = 38'd4096;
    set.r_min_def = 38'd262144;
    set.r_seed = 38'd1048576;
    set.r_max = 38'd17179869184;
    set.r_min_ceil = 38'd1073741824;
    set.t_ss = 36'd300000;
    set.t_probe = 36'd1000000000;
    set.ctrl_interval = 32'd2000000;
    set.idle_cap = 32'd200000000;
    set.fb_floor = 36'd67108864;
    set.bucket = 32'd10000000;
    return set;
  endfunction

  // A set whose floor lies above the ceiling, which the loading checks
  // refuse. The clamp still follows min(max(r2, lo), hi).
  function automatic cs_param_t crossed_params();
    cs_param_t set;
    set = CS_PARAM_DEFAULT;
    set.r_max = 38'd4096;
    return set;
  endfunction

  task automatic case_crossed_bounds();
    logic [63:0] t0;
    t0 = 64'd200000000000;
    stim.open_ctx(2, MODE_MBECN, 5, 64'd1 << 20, t0);
    stim.feedback(2, t0, 0);
    stim.feedback(2, t0 + MS, 400);
    stim.feedback(2, t0 + 2 * MS, 8000);
    stim.send(2, t0 + 3 * MS);
  endtask

  // Reset in mid-traffic drops everything in flight
  task automatic reset_in_traffic(cs_param_t next);
    repeat (3) stim.send(row_t'(RANDOM_ROW_FIRST), 64'd90000000000 + 64'($urandom_range(1000)));
    flush();
    @(negedge clk);
    in_valid = 1'b0;
    rst_n = 1'b0;
    expected_q.delete();
    model.stamp_now = '0;
    load_params(next);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    foreach (slots[i]) slots[i] = '0;
    for (int i = 0; i < NUM_ROWS; i++) begin
      written[i].delete();
      initial_row[i] = model_row[i];
    end
    idle_cycle();
    if (out_valid !== 1'b0) begin
      errors++;
      $error("output valid after reset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    cover_e event_id;

    errors = 0;
    checks = 0;
    issued = 0;
    holds = 0;
    now_slot = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    load_params(CS_PARAM_DEFAULT);
    for (int i = 0; i < NUM_ROWS; i++) begin
      initial_row[i] = '0;
      initial_row[i].vt = {$urandom(), $urandom()};
      model_row[i] = initial_row[i];
    end
    foreach (slots[i]) slots[i] = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) idle_cycle();

    case_slow_start();
    case_end_by_ece();
    case_end_by_mark();
    case_worked_example();
    case_half();
    case_stale_high();
    case_stale_floor();
    case_capacity();
    case_washout();
    case_ceiling_and_modes();
    case_forwarding();
    case_errors();
    drain();

    reset_in_traffic(CS_PARAM_DEFAULT);
    random_traffic(RANDOM_OPS);
    drain();
    reset_in_traffic(other_params());
    random_traffic(RANDOM_OPS);
    drain();
    reset_in_traffic(crossed_params());
    case_crossed_bounds();
    drain();
    repeat (DRAIN_CYCLES) @(negedge clk);

    for (int i = 0; i < NUM_COV; i++) begin
      event_id = cover_e'(i);
      if (!model.covered[i]) begin
        errors++;
        $error("case not reached: %s", event_id.name());
      end
    end
    if (expected_q.size() != 0) begin
      errors++;
      $error("%0d operations without output", expected_q.size());
    end

    $display("%0d operations, %0d checks, %0d holds, %0d errors", issued, checks, holds, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
