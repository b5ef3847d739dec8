// Context memory: the sender, flow and receiver RAMs of the S and R lanes.
//
// Each lane reads its rows at issue, and at merge (stage 3) gets them
// corrected, with the newest retired write-back substituted and with match
// flags against the older operations still in flight. Rows with an
// uncorrectable word are repaired or poisoned here, unless newer data replaces
// them anyway. After reset an init sweep writes every row closed and zero,
// and a scrub pointer per RAM names the next row for the scrub operations.
module cs_ctxmem
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    input  logic                       clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the poison and fresh-estimator values are taken from the set.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_param_t                  params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       init_done_o,
    // S lane
    input  logic                       s_valid_i,
    input  cs_s_issue_t                s_issue_i,
    output logic                       s_valid_o,
    output cs_s_issue_t                s_issue_o,
    output cs_srow_t                   s_srow_o,
    output cs_frow_t                   s_frow_o,
    output cs_s_mem_t                  s_mem_o,
    output logic        [S_FWD_SEND:1] s_match_send_o,
    output logic        [S_FWD_FLOW:1] s_match_flow_o,
    input  logic                       s_wb_send_valid_i,
    input  logic        [   CTX_W-1:0] s_wb_send_ctx_i,
    input  cs_srow_t                   s_wb_send_row_i,
    input  logic                       s_wb_flow_valid_i,
    input  logic        [  FLOW_W-1:0] s_wb_flow_idx_i,
    input  cs_frow_t                   s_wb_flow_row_i,
    output cs_srow_t    [S_FWD_SEND:1] s_send_hist_o,
    output cs_frow_t    [S_FWD_FLOW:1] s_flow_hist_o,
    // R lane
    input  logic                       r_valid_i,
    input  cs_r_issue_t                r_issue_i,
    output logic                       r_valid_o,
    output cs_r_issue_t                r_issue_o,
    output cs_rrow_t                   r_rrow_o,
    output cs_r_mem_t                  r_mem_o,
    output logic        [     R_FWD:1] r_match_o,
    output logic        [     R_FWD:1] r_near_o,
    output logic        [     R_FWD:1] r_near_start_o,
    input  logic                       r_wb_valid_i,
    input  logic        [   CTX_W-1:0] r_wb_ctx_i,
    input  cs_rrow_t                   r_wb_row_i,
    output cs_rrow_t    [     R_FWD:1] r_hist_o,
    // Scrub and ECC
    output logic        [   CTX_W-1:0] scrub_send_idx_o,
    output logic        [  FLOW_W-1:0] scrub_flow_idx_o,
    output logic        [   CTX_W-1:0] scrub_recv_idx_o,
    output logic        [         2:0] ecc_sbe_o,
    output logic        [         2:0] ecc_dbe_o
);

  localparam int unsigned NUM_CTX = CFG.num_ctx;
  localparam int unsigned NUM_FLOW = CFG.num_flow;
  localparam int unsigned CTX_ADDR_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned FLOW_ADDR_W = (NUM_FLOW > 1) ? $clog2(NUM_FLOW) : 1;
  localparam int unsigned SWEEP_ROWS = (NUM_FLOW > NUM_CTX) ? NUM_FLOW : NUM_CTX;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_ROWS + 1);

  // Sender row words
  localparam int unsigned WORD_CFG = 0;
  localparam int unsigned WORD_CFG_COPY = 1;
  // Flow row words
  localparam int unsigned WORD_BINDING = 0;
  localparam int unsigned WORD_FINISH = 1;
  localparam int unsigned WORD_DEADLINE = 2;
  // Receiver row words
  localparam int unsigned WORD_STATE = 0;
  localparam int unsigned WORD_WINDOW = 2;

  // Rows of one operation on its way from issue to write-back
  typedef struct packed {
    logic              send;
    logic [CTX_W-1:0]  ctx;
    logic flow;
    logic [FLOW_W-1:0] flow_idx;
  } s_track_t;

  typedef struct packed {
    logic             recv;
    logic [CTX_W-1:0] ctx;
  } r_track_t;

  // ---------------------------------------------------------------------------
  // Init sweep and scrub pointers
  // ---------------------------------------------------------------------------

  logic                   init_done_q;
  logic [    SWEEP_W-1:0] sweep_row_q;
  logic [ CTX_ADDR_W-1:0] scrub_send_q;
  logic [FLOW_ADDR_W-1:0] scrub_flow_q;
  logic [ CTX_ADDR_W-1:0] scrub_recv_q;
  logic [FLOW_ADDR_W-1:0] visit_flow_q;
  logic                   s_scrub_issue;
  logic                   s_open_issue;
  logic                   r_scrub_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_row_q <= '0;
    end else if (!init_done_q) begin
      if (sweep_row_q == SWEEP_W'(SWEEP_ROWS - 1)) begin
        init_done_q <= 1'b1;
      end else begin
        sweep_row_q <= sweep_row_q + 1'b1;
      end
    end
  end

  assign init_done_o   = init_done_q;

  assign s_scrub_issue = s_valid_i && s_issue_i.op == SOP_SCRUB;
  assign r_scrub_issue = r_valid_i && r_issue_i.op == ROP_SCRUB;
  assign s_open_issue  = s_valid_i && s_issue_i.op == SOP_OPEN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_send_q <= '0;
      scrub_flow_q <= '0;
      scrub_recv_q <= '0;
    end else begin
      if (s_scrub_issue) begin
        scrub_send_q <= (scrub_send_q == CTX_ADDR_W'(NUM_CTX - 1)) ? '0 : scrub_send_q + 1'b1;
        scrub_flow_q <= (scrub_flow_q == FLOW_ADDR_W'(NUM_FLOW - 1)) ? '0 : scrub_flow_q + 1'b1;
      end
      if (r_scrub_issue) begin
        scrub_recv_q <= (scrub_recv_q == CTX_ADDR_W'(NUM_CTX - 1)) ? '0 : scrub_recv_q + 1'b1;
      end
    end
  end

  assign scrub_send_idx_o = CTX_W'(scrub_send_q);
  assign scrub_flow_idx_o = FLOW_W'(scrub_flow_q);
  assign scrub_recv_idx_o = CTX_W'(scrub_recv_q);

  // Every CTX_OPEN also visits one flow row, in turn, so that the pacer can
  // retire a finish tag whose epoch stamp has grown old.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_flow_q <= '0;
    end else if (s_open_issue) begin
      visit_flow_q <= (visit_flow_q == FLOW_ADDR_W'(NUM_FLOW - 1)) ? '0 : visit_flow_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // S lane
  // ---------------------------------------------------------------------------

  cs_s_issue_t                              s_issue_in;
  s_track_t                                 s_track_in;
  s_track_t    [   S_WB_FLOW:1]             s_track_q;
  logic        [     S_MERGE:1]             s_valid_q;
  cs_s_issue_t [     S_MERGE:1]             s_issue_q;

  logic        [    SROW_W-1:0]             send_ram_row;
  logic        [SROW_WORDS-1:0]             send_sbe;
  logic        [SROW_WORDS-1:0]             send_dbe;
  logic                                     send_hit;
  logic        [    SROW_W-1:0]             send_bypass_row;
  logic        [    FROW_W-1:0]             flow_ram_row;
  logic        [FROW_WORDS-1:0]             flow_sbe;
  logic        [FROW_WORDS-1:0]             flow_dbe;
  logic                                     flow_hit;
  logic        [    FROW_W-1:0]             flow_bypass_row;
  logic        [  S_FWD_SEND:1][SROW_W-1:0] send_hist;
  logic        [  S_FWD_FLOW:1][FROW_W-1:0] flow_hist;

  s_track_t                                 s_merge;
  logic        [  S_FWD_SEND:1]             match_send;
  logic        [  S_FWD_FLOW:1]             match_flow;
  logic                                     send_superseded;
  logic                                     flow_superseded;
  cs_srow_t                                 send_decoded;
  cs_scfg_t                                 cfg_good;
  logic                                     cfg_lost;
  logic                                     send_poison;
  cs_srow_t                                 send_merged;
  cs_frow_t                                 flow_decoded;
  logic                                     flow_lost;
  cs_frow_t                                 flow_merged;
  cs_s_mem_t                                s_mem;

  // An open carries the flow row it visits from here on
  always_comb begin
    s_issue_in = s_issue_i;
    if (s_issue_i.op == SOP_OPEN) s_issue_in.flow = FLOW_W'(visit_flow_q);
  end

  // Which rows an operation takes part in
  assign s_track_in.send = s_valid_i && !(s_issue_i.op inside {SOP_NONE, SOP_SKIP});
  assign s_track_in.ctx = s_issue_i.ctx;
  assign s_track_in.flow = s_valid_i
      && (s_issue_i.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN});
  assign s_track_in.flow_idx = s_issue_in.flow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_track_q <= '0;
      s_valid_q <= '0;
    end else begin
      s_track_q <= {s_track_q[S_WB_FLOW-1:1], s_track_in};
      s_valid_q <= {s_valid_q[S_MERGE-1:1], s_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    s_issue_q <= {s_issue_q[S_MERGE-1:1], s_issue_in};
  end

  cs_ctxmem_store #(
      .WORDS  (SROW_WORDS),
      .DEPTH  (NUM_CTX),
      .HISTORY(S_FWD_SEND)
  ) u_send_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_we_i   (!init_done_q && sweep_row_q < SWEEP_W'(NUM_CTX)),
      .init_addr_i (CTX_ADDR_W'(sweep_row_q)),
      .re_i        (s_track_in.send),
      .raddr_i     (CTX_ADDR_W'(s_issue_i.ctx)),
      .ram_row_o   (send_ram_row),
      .sbe_o       (send_sbe),
      .dbe_o       (send_dbe),
      .bypass_hit_o(send_hit),
      .bypass_row_o(send_bypass_row),
      .wb_valid_i  (s_wb_send_valid_i),
      .wb_addr_i   (CTX_ADDR_W'(s_wb_send_ctx_i)),
      .wb_row_i    (s_wb_send_row_i),
      .hist_o      (send_hist)
  );

  cs_ctxmem_store #(
      .WORDS  (FROW_WORDS),
      .DEPTH  (NUM_FLOW),
      .HISTORY(S_FWD_FLOW)
  ) u_flow_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_we_i   (!init_done_q && sweep_row_q < SWEEP_W'(NUM_FLOW)),
      .init_addr_i (FLOW_ADDR_W'(sweep_row_q)),
      .re_i        (s_track_in.flow),
      .raddr_i     (FLOW_ADDR_W'(s_issue_in.flow)),
      .ram_row_o   (flow_ram_row),
      .sbe_o       (flow_sbe),
      .dbe_o       (flow_dbe),
      .bypass_hit_o(flow_hit),
      .bypass_row_o(flow_bypass_row),
      .wb_valid_i  (s_wb_flow_valid_i),
      .wb_addr_i   (FLOW_ADDR_W'(s_wb_flow_idx_i)),
      .wb_row_i    (s_wb_flow_row_i),
      .hist_o      (flow_hist)
  );

  assign s_send_hist_o = send_hist;
  assign s_flow_hist_o = flow_hist;

  // Match flags: the operation k positions ahead sits at stage S_MERGE + k
  assign s_merge = s_track_q[S_MERGE];

  always_comb begin
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      match_send[k] = s_merge.send && s_track_q[S_MERGE+k].send
          && s_track_q[S_MERGE+k].ctx == s_merge.ctx;
    end
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      match_flow[k] = s_merge.flow && s_track_q[S_MERGE+k].flow
          && s_track_q[S_MERGE+k].flow_idx == s_merge.flow_idx;
    end
  end

  // A row that a bypass or an older operation in flight replaces whole is
  // never repaired, only counted.
  assign send_superseded = send_hit || (|match_send);
  assign flow_superseded = flow_hit || (|match_flow);

  // Sender row: configuration copies, then poison
  assign send_decoded = cs_srow_t'(send_ram_row);
  assign cfg_good = send_dbe[WORD_CFG] ? send_decoded.cfg_copy : send_decoded.cfg;
  assign cfg_lost = !send_superseded && send_dbe[WORD_CFG] && send_dbe[WORD_CFG_COPY];
  assign send_poison = !send_superseded && !cfg_lost && (|send_dbe[SROW_WORDS-1:WORD_CFG_COPY+1]);

  always_comb begin
    send_merged = send_decoded;
    if (!s_merge.send) begin
      send_merged = '0;
    end else if (send_hit) begin
      send_merged = cs_srow_t'(send_bypass_row);
    end else if (cfg_lost) begin
      send_merged = '0;
    end else if (send_poison) begin
      send_merged                   = '0;
      send_merged.cfg               = cfg_good;
      send_merged.cfg.epoch.poisons = cfg_good.epoch.poisons + 1'b1;
      send_merged.cfg.seeded        = 1'b0;
      send_merged.cfg_copy          = send_merged.cfg;
      send_merged.sig.ss_done       = 1'b1;
      send_merged.r                 = {params_i.r_min_def, RATE_FRAC_W'(0)};
      send_merged.r_min             = {params_i.r_min_def, RATE_FRAC_W'(0)};
      send_merged.r_bkt             = {params_i.r_min_def, RATE_FRAC_W'(0)};
    end else if (!send_superseded && (send_dbe[WORD_CFG] || send_dbe[WORD_CFG_COPY])) begin
      send_merged.cfg      = cfg_good;
      send_merged.cfg_copy = cfg_good;
    end
  end

  // Flow row: each lost word falls back on its own
  assign flow_decoded = cs_frow_t'(flow_ram_row);
  assign flow_lost = !flow_superseded && (|flow_dbe);

  always_comb begin
    flow_merged = flow_decoded;
    if (!s_merge.flow) begin
      flow_merged = '0;
    end else if (flow_hit) begin
      flow_merged = cs_frow_t'(flow_bypass_row);
    end else if (flow_lost) begin
      if (flow_dbe[WORD_BINDING]) begin
        flow_merged.binding = '0;
      end
      if (flow_dbe[WORD_BINDING] || flow_dbe[WORD_FINISH]) begin
        flow_merged.binding.lost = 1'b1;
      end
      if (flow_dbe[WORD_FINISH]) begin
        flow_merged.finish = '0;
      end
      if (flow_dbe[WORD_DEADLINE]) begin
        flow_merged.last_deadline = '0;
      end
    end
  end

  always_comb begin
    s_mem             = '0;
    s_mem.send_sbe    = |send_sbe;
    s_mem.send_dbe    = |send_dbe;
    s_mem.send_poison = send_poison;
    s_mem.cfg_lost    = cfg_lost;
    s_mem.flow_sbe    = |flow_sbe;
    s_mem.flow_dbe    = |flow_dbe;
    s_mem.flow_lost   = flow_lost;
  end

  // Stage 4 input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_o      <= 1'b0;
      s_mem_o        <= '0;
      s_match_send_o <= '0;
      s_match_flow_o <= '0;
    end else begin
      s_valid_o      <= s_valid_q[S_MERGE];
      s_mem_o        <= s_mem;
      s_match_send_o <= match_send;
      s_match_flow_o <= match_flow;
    end
  end

  always_ff @(posedge clk_i) begin
    s_issue_o <= s_issue_q[S_MERGE];
    s_srow_o  <= send_merged;
    s_frow_o  <= flow_merged;
  end

  // ---------------------------------------------------------------------------
  // R lane
  // ---------------------------------------------------------------------------

  r_track_t                                 r_track_in;
  r_track_t    [        R_WB:1]             r_track_q;
  logic        [     R_MERGE:1]             r_valid_q;
  cs_r_issue_t [     R_MERGE:1]             r_issue_q;

  logic        [    RROW_W-1:0]             recv_ram_row;
  logic        [RROW_WORDS-1:0]             recv_sbe;
  logic        [RROW_WORDS-1:0]             recv_dbe;
  logic                                     recv_hit;
  logic        [    RROW_W-1:0]             recv_bypass_row;
  logic        [       R_FWD:1][RROW_W-1:0] recv_hist;

  r_track_t                                 r_merge;
  logic        [       R_FWD:1]             match_recv;
  logic                                     recv_superseded;
  cs_rrow_t                                 recv_decoded;
  logic                                     open_good;
  logic                                     recv_reset;
  cs_rrow_t                                 recv_merged;
  cs_r_mem_t                                r_mem;

  assign r_track_in.recv = r_valid_i && r_issue_i.op != ROP_NONE;
  assign r_track_in.ctx  = r_issue_i.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_track_q <= '0;
      r_valid_q <= '0;
    end else begin
      r_track_q <= {r_track_q[R_WB-1:1], r_track_in};
      r_valid_q <= {r_valid_q[R_MERGE-1:1], r_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    r_issue_q <= {r_issue_q[R_MERGE-1:1], r_issue_i};
  end

  cs_ctxmem_store #(
      .WORDS  (RROW_WORDS),
      .DEPTH  (NUM_CTX),
      .HISTORY(R_FWD)
  ) u_recv_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_we_i   (!init_done_q && sweep_row_q < SWEEP_W'(NUM_CTX)),
      .init_addr_i (CTX_ADDR_W'(sweep_row_q)),
      .re_i        (r_track_in.recv),
      .raddr_i     (CTX_ADDR_W'(r_issue_i.ctx)),
      .ram_row_o   (recv_ram_row),
      .sbe_o       (recv_sbe),
      .dbe_o       (recv_dbe),
      .bypass_hit_o(recv_hit),
      .bypass_row_o(recv_bypass_row),
      .wb_valid_i  (r_wb_valid_i),
      .wb_addr_i   (CTX_ADDR_W'(r_wb_ctx_i)),
      .wb_row_i    (r_wb_row_i),
      .hist_o      (recv_hist)
  );

  assign r_hist_o = recv_hist;

  assign r_merge  = r_track_q[R_MERGE];

  always_comb begin
    for (int k = 1; k <= R_FWD; k++) begin
      match_recv[k] = r_merge.recv && r_track_q[R_MERGE+k].recv
          && r_track_q[R_MERGE+k].ctx == r_merge.ctx;
    end
  end

  assign recv_superseded = recv_hit || (|match_recv);

  // The nearest older operation of the row, and the nearest whose t_start is
  // final at R_EST (distance 3 and more, past the window home of cs_rxest),
  // are picked here and registered. Picked behind the register, they put a
  // priority and its fan-out in front of the 64-bit elapsed times of R_EST.
  localparam logic [R_FWD:1] START_FINAL = ~R_FWD'(3);

  logic [R_FWD:1] near_recv;
  logic [R_FWD:1] near_start_recv;

  assign near_recv = match_recv & (~match_recv + 1'b1);
  assign near_start_recv = (match_recv & START_FINAL) & (~(match_recv & START_FINAL) + 1'b1);

  // Receiver row: the open bit survives in either copy, the estimator restarts
  assign recv_decoded = cs_rrow_t'(recv_ram_row);
  assign recv_reset = !recv_superseded && (|recv_dbe);

  always_comb begin
    if (!recv_dbe[WORD_STATE]) begin
      open_good = recv_decoded.state.open;
    end else if (!recv_dbe[WORD_WINDOW]) begin
      open_good = recv_decoded.open_copy;
    end else begin
      open_good = 1'b0;
    end
  end

  always_comb begin
    recv_merged = recv_decoded;
    if (!r_merge.recv) begin
      recv_merged = '0;
    end else if (recv_hit) begin
      recv_merged = cs_rrow_t'(recv_bypass_row);
    end else if (recv_reset) begin
      recv_merged            = '0;
      recv_merged.state.open = open_good;
      recv_merged.open_copy  = open_good;
      recv_merged.win        = params_i.w_init;
    end
  end

  always_comb begin
    r_mem            = '0;
    r_mem.recv_sbe   = |recv_sbe;
    r_mem.recv_dbe   = |recv_dbe;
    r_mem.recv_reset = recv_reset;
  end

  // Stage R_EST input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_o <= 1'b0;
      r_mem_o   <= '0;
      r_match_o <= '0;
    end else begin
      r_valid_o <= r_valid_q[R_MERGE];
      r_mem_o   <= r_mem;
      r_match_o <= match_recv;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_near_o       <= '0;
      r_near_start_o <= '0;
    end else begin
      r_near_o       <= near_recv;
      r_near_start_o <= near_start_recv;
    end
  end

  always_ff @(posedge clk_i) begin
    r_issue_o <= r_issue_q[R_MERGE];
    r_rrow_o  <= recv_merged;
  end

  // ECC pulses, one per RAM and operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_sbe_o <= '0;
      ecc_dbe_o <= '0;
    end else begin
      ecc_sbe_o[RAM_SEND] <= s_mem.send_sbe;
      ecc_sbe_o[RAM_FLOW] <= s_mem.flow_sbe;
      ecc_sbe_o[RAM_RECV] <= r_mem.recv_sbe;
      ecc_dbe_o[RAM_SEND] <= s_mem.send_dbe;
      ecc_dbe_o[RAM_FLOW] <= s_mem.flow_dbe;
      ecc_dbe_o[RAM_RECV] <= r_mem.recv_dbe;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (!ROWS_OK) begin : g_layout_check
    $error("row layouts of cs_pkg do not fill whole words");
  end

  issue_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_valid_i || r_valid_i |-> init_done_q)
  else $error("operation issued during the init sweep");

  if (NUM_CTX < 2 ** CTX_W) begin : g_ctx_range
    send_index_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s_track_in.send |-> s_issue_i.ctx < CTX_W'(NUM_CTX))
    else $error("sender row %0d out of range", $sampled(s_issue_i.ctx));

    recv_index_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        r_track_in.recv |-> r_issue_i.ctx < CTX_W'(NUM_CTX))
    else $error("receiver row %0d out of range", $sampled(r_issue_i.ctx));
  end

  if (NUM_FLOW < 2 ** FLOW_W) begin : g_flow_range
    flow_index_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s_track_in.flow |-> s_issue_in.flow < FLOW_W'(NUM_FLOW))
    else $error("flow row %0d out of range", $sampled(s_issue_in.flow));
  end

  scrub_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_scrub_issue
      |-> s_issue_i.ctx == scrub_send_idx_o && s_issue_i.flow == scrub_flow_idx_o)
  else $error("scrub operation on rows other than the scrub pointers");

  recv_scrub_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_scrub_issue |-> r_issue_i.ctx == scrub_recv_idx_o)
  else $error("receiver scrub on a row other than the scrub pointer");

  // Every row read is written back at its fixed stage, and nothing else is.
  send_write_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_wb_send_valid_i == s_track_q[S_WB_SEND].send
      && (!s_wb_send_valid_i || s_wb_send_ctx_i == s_track_q[S_WB_SEND].ctx))
  else $error("sender write-back out of step with the issued operations");

  flow_write_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_wb_flow_valid_i == s_track_q[S_WB_FLOW].flow
      && (!s_wb_flow_valid_i || s_wb_flow_idx_i == s_track_q[S_WB_FLOW].flow_idx))
  else $error("flow write-back out of step with the issued operations");

  recv_write_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_wb_valid_i == r_track_q[R_WB].recv
      && (!r_wb_valid_i || r_wb_ctx_i == r_track_q[R_WB].ctx))
  else $error("receiver write-back out of step with the issued operations");

  skip_matches_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_valid_o && s_issue_o.op inside {SOP_NONE, SOP_SKIP} |-> s_match_send_o == '0)
  else $error("match flags on an operation without a sender row");

  flow_match_needs_flow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_valid_o && !(s_issue_o.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN})
      |-> s_match_flow_o == '0)
  else $error("flow match flags on an operation without a flow row");

  repair_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s_mem_o.send_poison && s_mem_o.cfg_lost))
  else $error("row both poisoned and closed");

  merged_row_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_valid_o |-> !$isunknown(
      {s_srow_o, s_frow_o, s_match_send_o, s_match_flow_o}
  ))
  else $error("merged S-lane row holds unknown bits");

  merged_recv_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_o |-> !$isunknown(
      {r_rrow_o, r_match_o}
  ))
  else $error("merged receiver row holds unknown bits");
`endif

endmodule
