// Unit test of cs_evq against a cycle model of its queues, order and issue.
module tb_cs_evq;
  import cs_pkg::*;

  localparam cs_cfg_t CFG = '{
      num_ctx: 16,
      num_flow: 64,
      num_port: 6,
      queue_depth: 4,
      scrub_guard: 24,
      log_depth: 4,
      stamp_w: 24
  };
  localparam int DEPTH = 4;
  localparam int S_WINDOW = 3;
  localparam int R_WINDOW = 6;
  localparam int S_DRAIN = 19;
  localparam int R_DRAIN = 18;
  localparam int E_DRAIN = 10;
  // A send sees the mark of an egress_obs that issued at least a cycle
  // before the send's acceptance.
  localparam int MARK_DELAY = 1;

  localparam int CH_SEND = 0;
  localparam int CH_FB = 1;
  localparam int CH_RX = 2;
  localparam int CH_EGR = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                         clk;
  logic                                         rst_n;
  logic                                         init_done;
  cs_param_t                                    params;
  logic                                         send_valid;
  cs_send_req_t                                 send_req;
  logic                                         send_credit;
  logic                                         fb_valid;
  cs_fb_in_t                                    fb_in;
  logic                                         fb_credit;
  logic                                         rx_valid;
  cs_rx_pkt_t                                   rx_pkt;
  logic                                         rx_credit;
  logic                                         egr_valid;
  cs_egress_obs_t                               egr_obs;
  logic                                         egr_credit;
  logic           [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark;
  logic           [NUM_PORT_MAX-1:0][  T_W-1:0] port_mark_t;
  logic                                         s_valid;
  cs_s_issue_t                                  s_issue;
  logic                                         r_valid;
  cs_r_issue_t                                  r_issue;
  logic                                         e_valid;
  cs_egress_obs_t                               e_obs;
  logic           [       CTX_W-1:0]            scrub_send_idx;
  logic           [      FLOW_W-1:0]            scrub_flow_idx;
  logic           [       CTX_W-1:0]            scrub_recv_idx;
  logic                                         cmd_valid;
  logic                                         cmd_s_en;
  cs_s_issue_t                                  cmd_s;
  logic                                         cmd_r_en;
  cs_r_issue_t                                  cmd_r;
  logic                                         cmd_accept;
  logic                                         quiesce_req;
  logic                                         quiesce_ack;
  logic           [             3:0]            err_valid;
  cs_err_t        [             3:0]            err;
  logic                                         hold_s;
  logic                                         hold_r;
  logic                                         hold_e;
  logic                                         starved_s;
  logic                                         starved_r;

  cs_evq #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .params_i         (params),
      .init_done_i      (init_done),
      .send_valid_i     (send_valid),
      .send_req_i       (send_req),
      .send_credit_o    (send_credit),
      .fb_valid_i       (fb_valid),
      .fb_in_i          (fb_in),
      .fb_credit_o      (fb_credit),
      .rx_valid_i       (rx_valid),
      .rx_pkt_i         (rx_pkt),
      .rx_credit_o      (rx_credit),
      .egr_valid_i      (egr_valid),
      .egr_obs_i        (egr_obs),
      .egr_credit_o     (egr_credit),
      .port_mark_i      (port_mark),
      .port_mark_t_i    (port_mark_t),
      .s_valid_o        (s_valid),
      .s_issue_o        (s_issue),
      .r_valid_o        (r_valid),
      .r_issue_o        (r_issue),
      .e_valid_o        (e_valid),
      .e_obs_o          (e_obs),
      .scrub_send_idx_i (scrub_send_idx),
      .scrub_flow_idx_i (scrub_flow_idx),
      .scrub_recv_idx_i (scrub_recv_idx),
      .cmd_valid_i      (cmd_valid),
      .cmd_s_en_i       (cmd_s_en),
      .cmd_s_i          (cmd_s),
      .cmd_r_en_i       (cmd_r_en),
      .cmd_r_i          (cmd_r),
      .cmd_accept_o     (cmd_accept),
      .quiesce_req_i    (quiesce_req),
      .quiesce_ack_o    (quiesce_ack),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .hold_s_o         (hold_s),
      .hold_r_o         (hold_r),
      .hold_e_o         (hold_e),
      .scrub_starved_s_o(starved_s),
      .scrub_starved_r_o(starved_r)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef enum int {
    ITEM_EVENT,
    ITEM_CMD
  } item_e;

  typedef struct {
    item_e       kind;
    longint      accepted;
    bit          timed;
    cs_s_issue_t record;
  } s_item_t;

  typedef struct {
    item_e       kind;
    longint      accepted;
    bit          timed;
    cs_r_issue_t record;
  } r_item_t;

  typedef struct {
    longint         accepted;
    cs_egress_obs_t obs;
  } e_item_t;

  typedef struct {
    bit               valid;
    logic [CTX_W-1:0] ctx;
    logic [T_W-1:0]   threshold;
  } history_t;

  typedef struct {
    longint           issued;
    logic [ECN_W-1:0] mark;
    logic [T_W-1:0]   t_ns;
  } mark_event_t;

  longint                   cycle;
  int                       errors;
  s_item_t                  s_queue               [           $];
  r_item_t                  r_queue               [           $];
  e_item_t                  e_queue               [           $];
  history_t                 s_history             [    S_WINDOW];
  history_t                 r_history             [    R_WINDOW];
  int                       s_guard;
  int                       r_guard;
  logic        [   T_W-1:0] s_newest;
  logic        [   T_W-1:0] last_t                [           4];
  bit                       granted               [           4];
  int                       owed                  [           4];
  bit                       credit_next           [           4];
  bit                       cmd_busy;
  bit                       cmd_s_pending;
  bit                       cmd_r_pending;
  longint                   s_last_issue;
  longint                   r_last_issue;
  longint                   e_last_issue;
  bit                       e_last_valid;
  logic        [PORT_W-1:0] e_last_port;
  bit                       discard_late          [           4];
  bit                       err_expected          [           4];
  cs_err_t                  err_record            [           4];
  mark_event_t              mark_log              [NUM_PORT_MAX] [$];

  // Statistics that the phases check
  int                       accepted_count        [           4];
  int                       credit_count          [           4];
  int                       s_hold_cycles;
  int                       r_hold_cycles;
  int                       e_hold_cycles;
  int                       held_scrubs;
  int                       starved_cycles        [           2];
  int                       skips_range;
  int                       skips_regress;
  int                       discards              [           4];
  int                       ece_discards;
  int                       cmds_accepted;
  int                       cmds_both;
  int                       reads_issued;
  int                       marks_seen;
  int                       marks_stale;
  int                       fb_with_send;
  int                       cmd_behind_event;
  int                       quiesce_acks;
  int                       acks_held_by_transfer;
  longint                   send_issue_cycles     [           $];
  longint                   rx_issue_cycles       [           $];
  longint                   e_issue_cycles        [           $];

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [T_W-1:0] saturating_sum(logic [T_W-1:0] t, longint unsigned spacing);
    logic [T_W:0] sum;
    sum = {1'b0, t} + (T_W + 1)'(spacing);
    return sum[T_W] ? '1 : sum[T_W-1:0];
  endfunction

  function automatic bit held(history_t history[], logic [CTX_W-1:0] ctx, logic [T_W-1:0] t);
    foreach (history[k]) begin
      if (history[k].valid && history[k].ctx == ctx && t >= history[k].threshold) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Marks a send accepted in cycle `now` must carry: the newest egress_obs of
  // each port issued at least MARK_DELAY cycles earlier, zero once stale.
  function automatic cs_mark_vec_t expected_marks(longint now, logic [T_W-1:0] t);
    cs_mark_vec_t marks = '0;
    for (int p = 0; p < int'(CFG.num_port); p++) begin
      for (int i = mark_log[p].size() - 1; i >= 0; i--) begin
        if (mark_log[p][i].issued <= now - MARK_DELAY) begin
          if (t > mark_log[p][i].t_ns && t - mark_log[p][i].t_ns > 64'(params.fb_floor)) begin
            marks_stale++;
          end else begin
            marks[p] = mark_log[p][i].mark;
            if (marks[p] != 0) marks_seen++;
          end
          break;
        end
      end
    end
    return marks;
  endfunction

  task automatic model_reset();
    s_queue.delete();
    r_queue.delete();
    e_queue.delete();
    foreach (s_history[k]) s_history[k] = '{default: '0};
    foreach (r_history[k]) r_history[k] = '{default: '0};
    s_guard  = 0;
    r_guard  = 0;
    s_newest = '0;
    for (int c = 0; c < 4; c++) begin
      last_t[c] = '0;
      granted[c] = 1'b0;
      owed[c] = 0;
      credit_next[c] = 1'b0;
      err_expected[c] = 1'b0;
      discard_late[c] = 1'b0;
    end
    cmd_busy = 1'b0;
    cmd_s_pending = 1'b0;
    cmd_r_pending = 1'b0;
    s_last_issue = -1000;
    r_last_issue = -1000;
    e_last_issue = -1000;
    e_last_valid = 1'b0;
    e_last_port = '0;
    foreach (mark_log[p]) mark_log[p].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------

  int                          rate          [4];
  bit                          slow_source;
  bit                          compressed;
  int                          error_rate;
  int                          ctx_span;
  int                          cmd_rate;
  int                          source_count  [4];
  bit                          credit_seen   [4];
  logic           [   T_W-1:0] generated_t   [4];
  cs_send_req_t                script_send   [$];
  cs_fb_in_t                   script_fb     [$];
  cs_rx_pkt_t                  script_rx     [$];
  cs_egress_obs_t              script_egr    [$];
  bit                          script_only;
  bit                          egr_rotate;
  logic           [PORT_W-1:0] egr_last_port;
  logic           [   T_W-1:0] time_offset;
  longint                      first_credit;
  longint                      first_send;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // Next timestamp of a stream: with the clock, in compressed steps near
  // the hold spacings, or now and then below the stream's last time.
  function automatic logic [T_W-1:0] next_time(int channel, bit regress);
    logic [T_W-1:0] now_ns;
    logic [T_W-1:0] t;
    if (regress && generated_t[channel] > 200) begin
      return generated_t[channel] - 64'($urandom_range(150, 1));
    end
    now_ns = 64'(cycle) * 5 / 2 + time_offset;
    if (compressed) begin
      t = generated_t[channel] +
          (chance(50) ? 64'($urandom_range(2600, 900)) : 64'($urandom_range(40)));
    end else begin
      t = (generated_t[channel] > now_ns ? generated_t[channel] : now_ns) + 64'($urandom_range(2));
    end
    generated_t[channel] = t;
    return t;
  endfunction

  function automatic logic [CTX_W-1:0] random_ctx(bit bad);
    if (bad) return CTX_W'($urandom_range(4095, CFG.num_ctx));
    return CTX_W'($urandom_range(ctx_span - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: check the DUT's outputs against the model, advance the
  // model, then drive the next cycle's inputs.
  // ---------------------------------------------------------------------------

  task automatic check_lanes(output bit s_cmd_issued, output bit r_cmd_issued,
                             output bit [3:0] popped);
    bit          scrub_enable;
    bit          s_head;
    bit          s_hold;
    bit          s_take;
    bit          s_scrub;
    bit          r_head;
    bit          r_hold;
    bit          r_take;
    bit          r_scrub;
    bit          e_head;
    bit          e_hold;
    cs_s_issue_t s_expected;
    cs_r_issue_t r_expected;
    history_t    s_new;
    history_t    r_new;

    s_cmd_issued = 1'b0;
    r_cmd_issued = 1'b0;
    popped = '0;
    scrub_enable = init_done && !quiesce_req;

    // S lane
    s_head = s_queue.size() > 0 && s_queue[0].accepted < cycle;
    s_hold = s_head && s_queue[0].timed &&
        held(s_history, s_queue[0].record.ctx, s_queue[0].record.t_ns);
    s_take = s_head && !s_hold;
    s_scrub = scrub_enable && (s_queue.size() == 0 || s_hold);
    if (hold_s !== s_hold) fail($sformatf("hold_s_o %b, model %b", hold_s, s_hold));
    if (s_hold) s_hold_cycles++;
    if (s_hold && s_scrub) held_scrubs++;
    if (starved_s !== (s_guard >= int'(CFG.scrub_guard))) begin
      fail($sformatf("scrub_starved_s_o %b after %0d cycles without a scrub", starved_s, s_guard));
    end
    if (starved_s) starved_cycles[0]++;
    s_new = '{default: '0};
    if (s_take) begin
      s_expected = s_queue[0].record;
      if (s_queue[0].kind == ITEM_CMD) begin
        s_expected = cmd_s;
        if (cmd_s.op == SOP_READ) begin
          s_expected.t_ns = s_newest;
          reads_issued++;
        end
        s_cmd_issued = 1'b1;
      end else if (s_expected.op == SOP_FB) begin
        popped[CH_FB] = 1'b1;
      end else begin
        popped[CH_SEND] = 1'b1;
        send_issue_cycles.push_back(cycle);
      end
      if (s_valid !== 1'b1 || s_issue !== s_expected) begin
        fail($sformatf("S issue %b %p, expected %p", s_valid, s_issue, s_expected));
      end
      if (s_queue[0].timed) begin
        s_new = '{1'b1, s_expected.ctx, saturating_sum(s_expected.t_ns, params.ctrl_interval)};
      end
      if (s_queue[0].kind == ITEM_EVENT && s_expected.t_ns > s_newest) s_newest = s_expected.t_ns;
      void'(s_queue.pop_front());
    end else if (s_scrub) begin
      s_expected = '0;
      s_expected.op = SOP_SCRUB;
      s_expected.ctx = scrub_send_idx;
      s_expected.flow = scrub_flow_idx;
      if (s_valid !== 1'b1 || s_issue !== s_expected) begin
        fail($sformatf("S scrub %b %p, expected %p", s_valid, s_issue, s_expected));
      end
    end else if (s_valid !== 1'b0) begin
      fail("S lane issued with nothing to issue");
    end
    for (int k = S_WINDOW - 1; k > 0; k--) s_history[k] = s_history[k-1];
    s_history[0] = s_new;
    if (s_take || s_scrub) s_last_issue = cycle;
    if (s_scrub) s_guard = 0;
    else if (scrub_enable && s_guard < int'(CFG.scrub_guard)) s_guard++;

    // R lane
    r_head = r_queue.size() > 0 && r_queue[0].accepted < cycle;
    r_hold = r_head && r_queue[0].timed &&
        held(r_history, r_queue[0].record.ctx, r_queue[0].record.t_ns);
    r_take = r_head && !r_hold;
    r_scrub = scrub_enable && (r_queue.size() == 0 || r_hold);
    if (hold_r !== r_hold) fail($sformatf("hold_r_o %b, model %b", hold_r, r_hold));
    if (r_hold) r_hold_cycles++;
    if (r_hold && r_scrub) held_scrubs++;
    if (starved_r !== (r_guard >= int'(CFG.scrub_guard))) begin
      fail($sformatf("scrub_starved_r_o %b after %0d cycles without a scrub", starved_r, r_guard));
    end
    if (starved_r) starved_cycles[1]++;
    r_new = '{default: '0};
    if (r_take) begin
      r_expected = r_queue[0].record;
      if (r_queue[0].kind == ITEM_CMD) begin
        r_expected   = cmd_r;
        r_cmd_issued = 1'b1;
      end else begin
        popped[CH_RX] = 1'b1;
        rx_issue_cycles.push_back(cycle);
        r_new = '{1'b1, r_expected.ctx, saturating_sum(r_expected.t_ns, params.w_min)};
      end
      if (r_valid !== 1'b1 || r_issue !== r_expected) begin
        fail($sformatf("R issue %b %p, expected %p", r_valid, r_issue, r_expected));
      end
      void'(r_queue.pop_front());
    end else if (r_scrub) begin
      r_expected = '0;
      r_expected.op = ROP_SCRUB;
      r_expected.ctx = scrub_recv_idx;
      if (r_valid !== 1'b1 || r_issue !== r_expected) begin
        fail($sformatf("R scrub %b %p, expected %p", r_valid, r_issue, r_expected));
      end
    end else if (r_valid !== 1'b0) begin
      fail("R lane issued with nothing to issue");
    end
    for (int k = R_WINDOW - 1; k > 0; k--) r_history[k] = r_history[k-1];
    r_history[0] = r_new;
    if (r_take || r_scrub) r_last_issue = cycle;
    if (r_scrub) r_guard = 0;
    else if (scrub_enable && r_guard < int'(CFG.scrub_guard)) r_guard++;

    // E lane: in acceptance order, one a cycle, and an observation of the
    // port that issued in the previous cycle waits a cycle
    e_head = e_queue.size() > 0 && e_queue[0].accepted < cycle;
    e_hold = e_head && e_last_valid && e_queue[0].obs.port == e_last_port;
    if (hold_e !== e_hold) fail($sformatf("hold_e_o %b, model %b", hold_e, e_hold));
    if (e_hold) e_hold_cycles++;
    e_last_valid = 1'b0;
    if (e_head && !e_hold) begin
      if (e_valid !== 1'b1 || e_obs !== e_queue[0].obs) begin
        fail($sformatf("E issue %b %p, expected %p", e_valid, e_obs, e_queue[0].obs));
      end
      mark_log[e_queue[0].obs.port].push_back('{cycle, fake_mark(e_queue[0].obs),
                                              e_queue[0].obs.t_ns});
      if (mark_log[e_queue[0].obs.port].size() > 4) begin
        void'(mark_log[e_queue[0].obs.port].pop_front());
      end
      e_last_valid = 1'b1;
      e_last_port  = e_queue[0].obs.port;
      e_issue_cycles.push_back(cycle);
      void'(e_queue.pop_front());
      popped[CH_EGR] = 1'b1;
      e_last_issue   = cycle;
    end else if (e_valid !== 1'b0) begin
      fail("E lane issued with nothing to issue");
    end
  endtask

  // Acceptance of this cycle's inputs, in the order fb_in, send_req, command
  task automatic accept_inputs(output bit [3:0] discarded, output bit cmd_entered);
    cs_err_t record;
    bit      bad;
    bit      accepted_fb;

    discarded   = '0;
    accepted_fb = 1'b0;
    for (int c = 0; c < 4; c++) err_expected[c] = 1'b0;

    if (fb_valid) begin
      accepted_count[CH_FB]++;
      record = '{cause: ERR_NONE, source: SRC_FB, index: FLOW_W'(fb_in.ctx), t_ns: fb_in.t_ns};
      if (32'(fb_in.ctx) >= CFG.num_ctx) record.cause = ERR_RANGE;
      else if (fb_in.ece > 16'(ECE_MAX)) begin
        record.cause = ERR_ECE_RANGE;
        ece_discards++;
      end else if (fb_in.t_ns < last_t[CH_FB]) record.cause = ERR_REGRESS;
      if (fb_in.t_ns > last_t[CH_FB]) last_t[CH_FB] = fb_in.t_ns;
      if (record.cause != ERR_NONE) begin
        discarded[CH_FB] = 1'b1;
        discards[CH_FB]++;
        err_expected[CH_FB] = 1'b1;
        err_record[CH_FB]   = record;
      end else begin
        s_item_t item;
        item.kind = ITEM_EVENT;
        item.accepted = cycle;
        item.timed = 1'b1;
        item.record = '0;
        item.record.op = SOP_FB;
        item.record.ctx = fb_in.ctx;
        item.record.ece = fb_in.ece;
        item.record.cap8 = fb_in.cap8;
        item.record.t_ns = fb_in.t_ns;
        s_queue.push_back(item);
        accepted_fb = 1'b1;
      end
    end

    if (send_valid) begin
      s_item_t item;
      accepted_count[CH_SEND]++;
      if (first_send < 0) first_send = cycle;
      if (accepted_fb) fb_with_send++;
      item.kind = ITEM_EVENT;
      item.accepted = cycle;
      item.record = '0;
      item.record.ctx = send_req.ctx;
      item.record.flow = send_req.flow;
      item.record.bytes = send_req.bytes;
      item.record.t_ns = send_req.t_ns;
      item.record.marks = expected_marks(cycle, send_req.t_ns);
      record = '{
          cause: ERR_NONE,
          source: SRC_SEND,
          index: FLOW_W'(send_req.ctx),
          t_ns: send_req.t_ns
      };
      item.record.skip_status = ST_OK;
      if (32'(send_req.ctx) >= CFG.num_ctx) begin
        record.cause = ERR_RANGE;
        item.record.skip_status = ST_RANGE;
      end else if (32'(send_req.flow) >= CFG.num_flow) begin
        record.cause = ERR_RANGE;
        record.index = send_req.flow;
        item.record.skip_status = ST_RANGE;
      end else if (send_req.t_ns < last_t[CH_SEND]) begin
        record.cause = ERR_REGRESS;
        item.record.skip_status = ST_REGRESS;
      end
      if (send_req.t_ns > last_t[CH_SEND]) last_t[CH_SEND] = send_req.t_ns;
      item.timed = (record.cause == ERR_NONE);
      item.record.op = item.timed ? SOP_SEND : SOP_SKIP;
      if (!item.timed) begin
        err_expected[CH_SEND] = 1'b1;
        err_record[CH_SEND]   = record;
        if (record.cause == ERR_RANGE) skips_range++;
        else skips_regress++;
      end
      s_queue.push_back(item);
    end

    if (rx_valid) begin
      accepted_count[CH_RX]++;
      record = '{
          cause: ERR_NONE,
          source: SRC_RX,
          index: FLOW_W'(rx_pkt.ctx),
          t_ns: rx_pkt.t_ns
      };
      if (32'(rx_pkt.ctx) >= CFG.num_ctx) record.cause = ERR_RANGE;
      else if (rx_pkt.t_ns < last_t[CH_RX]) record.cause = ERR_REGRESS;
      if (rx_pkt.t_ns > last_t[CH_RX]) last_t[CH_RX] = rx_pkt.t_ns;
      if (record.cause != ERR_NONE) begin
        discarded[CH_RX] = 1'b1;
        discards[CH_RX]++;
        err_expected[CH_RX] = 1'b1;
        err_record[CH_RX]   = record;
      end else begin
        r_item_t item;
        item.kind = ITEM_EVENT;
        item.accepted = cycle;
        item.timed = 1'b1;
        item.record = '0;
        item.record.op = ROP_PKT;
        item.record.ctx = rx_pkt.ctx;
        item.record.ecn = rx_pkt.ecn;
        item.record.cap8 = rx_pkt.cap8;
        item.record.bytes = rx_pkt.bytes;
        item.record.t_ns = rx_pkt.t_ns;
        r_queue.push_back(item);
      end
    end

    if (egr_valid) begin
      accepted_count[CH_EGR]++;
      record = '{
          cause: ERR_NONE,
          source: SRC_EGRESS,
          index: FLOW_W'(egr_obs.port),
          t_ns: egr_obs.t_ns
      };
      if (32'(egr_obs.port) >= CFG.num_port) record.cause = ERR_RANGE;
      else if (egr_obs.t_ns < last_t[CH_EGR]) record.cause = ERR_REGRESS;
      if (egr_obs.t_ns > last_t[CH_EGR]) last_t[CH_EGR] = egr_obs.t_ns;
      if (record.cause != ERR_NONE) begin
        discarded[CH_EGR] = 1'b1;
        discards[CH_EGR]++;
        err_expected[CH_EGR] = 1'b1;
        err_record[CH_EGR]   = record;
      end else begin
        e_queue.push_back('{cycle, egr_obs});
      end
    end

    cmd_entered = cmd_valid && !cmd_busy && init_done;
    if (cmd_entered) begin
      if ((fb_valid && !discarded[CH_FB]) || send_valid) cmd_behind_event++;
      if (cmd_s_en) s_queue.push_back('{ITEM_CMD, cycle, 1'b0, cmd_s});
      if (cmd_r_en) r_queue.push_back('{ITEM_CMD, cycle, 1'b0, cmd_r});
    end
  endtask

  // The mark that the stand-in for cs_egress publishes for an observation
  function automatic logic [ECN_W-1:0] fake_mark(cs_egress_obs_t obs);
    return ECN_W'(obs.queued) | ECN_W'(1);
  endfunction

  task automatic model_cycle();
    bit         s_cmd_issued;
    bit         r_cmd_issued;
    bit   [3:0] popped;
    bit   [3:0] discarded;
    bit         cmd_entered;
    bit         accept_expected;
    bit         ack_expected;
    logic       credits         [4];

    credits = '{send_credit, fb_credit, rx_credit, egr_credit};

    if (!rst_n) begin
      model_reset();
      if (s_valid !== 1'b0 || r_valid !== 1'b0 || e_valid !== 1'b0 || err_valid !== '0
          || cmd_accept !== 1'b0) begin
        fail("outputs active in reset");
      end
      for (int c = 0; c < 4; c++) begin
        if (credits[c] !== 1'b0) fail($sformatf("credit %0d in reset", c));
      end
      return;
    end

    // Quiesce acknowledge, from the state at the start of the cycle
    ack_expected = quiesce_req && s_queue.size() == 0 && r_queue.size() == 0
        && e_queue.size() == 0 && !cmd_busy && cycle - s_last_issue >= S_DRAIN
        && cycle - r_last_issue >= R_DRAIN && cycle - e_last_issue >= E_DRAIN;
    foreach (s_queue[i]) if (s_queue[i].accepted >= cycle) ack_expected = 1'b0;
    foreach (discard_late[c]) if (discard_late[c]) ack_expected = 1'b0;
    if (ack_expected && (send_valid || fb_valid || rx_valid || egr_valid)) begin
      ack_expected = 1'b0;
      acks_held_by_transfer++;
    end
    if (quiesce_ack !== ack_expected) begin
      fail($sformatf("quiesce_ack_o %b, expected %b", quiesce_ack, ack_expected));
    end
    if (ack_expected) quiesce_acks++;

    // Errors found at acceptance in the previous cycle
    for (int c = 0; c < 4; c++) begin
      if (err_valid[c] !== err_expected[c]) begin
        fail($sformatf("err_valid_o[%0d] %b, expected %b", c, err_valid[c], err_expected[c]));
      end else if (err_expected[c] && err[c] !== err_record[c]) begin
        fail($sformatf("err_o[%0d] %p, expected %p", c, err[c], err_record[c]));
      end
    end

    check_lanes(s_cmd_issued, r_cmd_issued, popped);

    // Command completion
    accept_expected = cmd_busy && !(cmd_s_pending && !s_cmd_issued)
        && !(cmd_r_pending && !r_cmd_issued);
    if (s_cmd_issued && !cmd_s_pending) fail("S command issued that was not pending");
    if (r_cmd_issued && !cmd_r_pending) fail("R command issued that was not pending");

    accept_inputs(discarded, cmd_entered);
    if (cmd_entered && !cmd_s_en && !cmd_r_en) accept_expected = 1'b1;
    if (cmd_accept !== accept_expected) begin
      fail($sformatf("cmd_accept_o %b, expected %b", cmd_accept, accept_expected));
    end
    if (accept_expected) begin
      cmds_accepted++;
      if (cmd_s_en && cmd_r_en) cmds_both++;
    end
    if (cmd_entered) begin
      cmd_busy = (cmd_s_en || cmd_r_en) && !accept_expected;
      cmd_s_pending = cmd_s_en;
      cmd_r_pending = cmd_r_en;
    end else begin
      cmd_busy = cmd_busy && !accept_expected;
      cmd_s_pending = cmd_s_pending && !s_cmd_issued;
      cmd_r_pending = cmd_r_pending && !r_cmd_issued;
    end

    // Credits: one pulse per cycle and channel, a cycle after the entry is
    // freed, held while quiesced
    for (int c = 0; c < 4; c++) begin
      int available;
      bit release_now;
      if (credits[c] !== credit_next[c]) begin
        fail($sformatf("credit %0d is %b, expected %b", c, credits[c], credit_next[c]));
      end
      if (credits[c] === 1'b1) credit_count[c]++;
      if (c == CH_SEND && credits[c] === 1'b1 && first_credit < 0) first_credit = cycle;
      if (!init_done) begin
        granted[c] = 1'b0;
        owed[c] = 0;
        credit_next[c] = 1'b0;
      end else begin
        available = owed[c] + int'(popped[c]) + int'(discard_late[c]) + (granted[c] ? 0 : DEPTH);
        release_now = !quiesce_req && available > 0;
        credit_next[c] = release_now;
        owed[c] = available - int'(release_now);
        granted[c] = 1'b1;
      end
    end
    foreach (discard_late[c]) discard_late[c] = discarded[c];
  endtask

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  task automatic drive_sources();
    logic credits [4];
    bit   send_now[4];

    credits = '{send_credit, fb_credit, rx_credit, egr_credit};
    for (int c = 0; c < 4; c++) begin
      // The slow source registers the credit earlier counting it.
      if (!rst_n || !init_done) begin
        source_count[c] = 0;
        credit_seen[c]  = 1'b0;
      end else if (slow_source) begin
        source_count[c] += int'(credit_seen[c]);
        credit_seen[c] = (credits[c] === 1'b1);
      end else begin
        source_count[c] += int'(credit_seen[c]) + int'(credits[c] === 1'b1);
        credit_seen[c] = 1'b0;
      end
      send_now[c] = 1'b0;
    end

    if (source_count[CH_SEND] > 0 && (script_send.size() > 0 || (!script_only && chance(
            rate[CH_SEND]
        )))) begin
      cs_send_req_t request;
      if (script_send.size() > 0) begin
        request = script_send.pop_front();
      end else begin
        bit bad = chance(error_rate);
        int kind = $urandom_range(2);
        request.ctx = random_ctx(bad && kind == 0);
        request.flow = (bad && kind == 1) ? FLOW_W'($urandom_range(16383, CFG.num_flow)) :
            FLOW_W'($urandom_range(CFG.num_flow - 1));
        request.bytes = BYTES_W'($urandom_range(9000, 64));
        request.t_ns = next_time(CH_SEND, bad && kind == 2);
      end
      send_req <= request;
      send_now[CH_SEND] = 1'b1;
    end

    if (source_count[CH_FB] > 0 && (script_fb.size() > 0 || (!script_only && chance(
            rate[CH_FB]
        )))) begin
      cs_fb_in_t feedback;
      if (script_fb.size() > 0) begin
        feedback = script_fb.pop_front();
      end else begin
        bit bad = chance(error_rate);
        int kind = $urandom_range(2);
        feedback.ctx = random_ctx(bad && kind == 0);
        feedback.ece = (bad && kind == 1) ? ECE_IN_W'($urandom_range(65535, ECE_MAX + 1)) :
            ECE_IN_W'($urandom_range(ECE_MAX));
        feedback.cap8 = CAP_W'($urandom());
        feedback.t_ns = next_time(CH_FB, bad && kind == 2);
      end
      fb_in <= feedback;
      send_now[CH_FB] = 1'b1;
    end

    if (source_count[CH_RX] > 0 && (script_rx.size() > 0 || (!script_only && chance(
            rate[CH_RX]
        )))) begin
      cs_rx_pkt_t packet;
      if (script_rx.size() > 0) begin
        packet = script_rx.pop_front();
      end else begin
        bit bad = chance(error_rate);
        packet.ctx   = random_ctx(bad && chance(50));
        packet.ecn   = ECN_W'($urandom());
        packet.cap8  = CAP_W'($urandom());
        packet.bytes = BYTES_W'($urandom_range(9000, 64));
        packet.t_ns  = next_time(CH_RX, bad && packet.ctx < CTX_W'(CFG.num_ctx));
      end
      rx_pkt <= packet;
      send_now[CH_RX] = 1'b1;
    end

    if (source_count[CH_EGR] > 0 && (script_egr.size() > 0 || (!script_only && chance(
            rate[CH_EGR]
        )))) begin
      cs_egress_obs_t obs;
      if (script_egr.size() > 0) begin
        obs = script_egr.pop_front();
      end else begin
        bit bad = chance(error_rate);
        bit bad_port = bad && chance(50);
        obs.port = bad_port ? PORT_W'($urandom_range(NUM_PORT_MAX - 1, CFG.num_port)) :
            PORT_W'($urandom_range(CFG.num_port - 1));
        if (egr_rotate) begin
          obs.port = (32'(egr_last_port) + 1 < CFG.num_port) ? egr_last_port + 1'b1 : '0;
          egr_last_port = obs.port;
        end
        obs.queued = QUEUED_W'($urandom_range(700));
        obs.drained_bytes = DRAIN_W'(random64());
        obs.pkt_ecn = ECN_W'($urandom());
        obs.pkt_cap8 = CAP_W'($urandom());
        obs.t_ns = next_time(CH_EGR, bad && !bad_port);
      end
      egr_obs <= obs;
      send_now[CH_EGR] = 1'b1;
    end

    for (int c = 0; c < 4; c++) if (send_now[c]) source_count[c]--;
    send_valid <= send_now[CH_SEND];
    fb_valid   <= send_now[CH_FB];
    rx_valid   <= send_now[CH_RX];
    egr_valid  <= send_now[CH_EGR];
  endtask

  // Commands from a stand-in for cs_csr, held until accepted
  task automatic drive_commands();
    cs_s_issue_t next_s;
    cs_r_issue_t next_r;
    bit          keep;

    keep = cmd_valid && !cmd_accept;
    if (keep || !rst_n) begin
      if (!rst_n) cmd_valid <= 1'b0;
      return;
    end
    if (init_done && chance(cmd_rate)) begin
      cs_sop_e s_ops[4] = '{SOP_OPEN, SOP_CLOSE, SOP_JOIN, SOP_READ};
      cs_rop_e r_ops[3] = '{ROP_OPEN, ROP_CLOSE, ROP_READ};
      logic [$bits(cs_s_issue_t)-1:0] s_bits;
      logic [$bits(cs_r_issue_t)-1:0] r_bits;
      int lanes = $urandom_range(20);
      for (int i = 0; i < $bits(s_bits); i += 32) s_bits[i+:32] = $urandom();
      for (int i = 0; i < $bits(r_bits); i += 32) r_bits[i+:32] = $urandom();
      next_s = cs_s_issue_t'(s_bits);
      next_r = cs_r_issue_t'(r_bits);
      next_s.op = s_ops[$urandom_range(3)];
      next_r.op = r_ops[$urandom_range(2)];
      cmd_valid <= 1'b1;
      cmd_s <= next_s;
      cmd_r <= next_r;
      // Mostly both lanes, sometimes one, rarely none
      cmd_s_en <= (lanes != 0) && (lanes <= 14 || lanes > 17);
      cmd_r_en <= (lanes != 0) && (lanes >= 14);
    end else begin
      cmd_valid <= 1'b0;
    end
  endtask

  // Stand-in for cs_egress: the mark of a port changes at the end of the
  // cycle in which its egress_obs issues.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_mark   <= '0;
      port_mark_t <= '0;
    end else if (e_valid) begin
      port_mark[e_obs.port]   <= fake_mark(e_obs);
      port_mark_t[e_obs.port] <= e_obs.t_ns;
    end
  end

  always @(posedge clk) begin
    model_cycle();
    drive_sources();
    drive_commands();
    scrub_send_idx <= CTX_W'($urandom());
    scrub_flow_idx <= FLOW_W'($urandom());
    scrub_recv_idx <= CTX_W'($urandom());
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic traffic_off();
    rate = '{0, 0, 0, 0};
    cmd_rate = 0;
  endtask

  task automatic wait_idle();
    int limit = 2000;
    while ((s_queue.size() > 0 || r_queue.size() > 0 || e_queue.size() > 0 || cmd_valid
            || script_send.size() > 0 || script_fb.size() > 0 || script_rx.size() > 0
            || script_egr.size() > 0) && limit > 0) begin
      wait_cycles(1);
      limit--;
    end
    if (limit == 0) fail("lanes did not drain");
    wait_cycles(4);
  endtask

  task automatic apply_reset(int init_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(init_cycles);
    init_done = 1'b1;
  endtask

  // Bring every stream to one time base, so that marks and holds compare
  // times of one clock
  task automatic align_times();
    logic [T_W-1:0] newest = '0;
    foreach (generated_t[c]) if (generated_t[c] > newest) newest = generated_t[c];
    foreach (generated_t[c]) generated_t[c] = newest + 64'd1000;
    time_offset = newest + 64'd1000 - 64'(cycle) * 5 / 2;
  endtask

  task automatic check_at_least(string what, int value, int floor);
    if (value < floor) fail($sformatf("%s: %0d, expected at least %0d", what, value, floor));
    else $display("  %s: %0d", what, value);
  endtask

  // Initial credits only after init_done, one a cycle, DEPTH of them
  task automatic phase_init();
    int earlier[4];
    $display("phase: reset and initial credits");
    traffic_off();
    rst_n = 1'b0;
    init_done = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    earlier = credit_count;
    rate = '{100, 100, 100, 100};
    wait_cycles(20);
    for (int c = 0; c < 4; c++) begin
      if (credit_count[c] != earlier[c]) fail("credit earlier init_done");
      if (accepted_count[c] != 0) fail("event accepted earlier init_done");
    end
    traffic_off();
    init_done = 1'b1;
    wait_cycles(1);
    for (int step = 1; step <= DEPTH; step++) begin
      wait_cycles(1);
      for (int c = 0; c < 4; c++) begin
        if (credit_count[c] != earlier[c] + step) fail("initial credits not one per cycle");
      end
    end
    wait_cycles(4);
    for (int c = 0; c < 4; c++) begin
      if (credit_count[c] != earlier[c] + DEPTH) fail("more than DEPTH initial credits");
    end
  endtask

  // Every channel at full rate with the four-cycle source loop. No scrub
  // takes a slot from the S or R lane.
  task automatic phase_full_rate();
    int start[4];
    int window = 600;
    $display("phase: credit loop at full rate, queue depth %0d", DEPTH);
    slow_source = 1'b1;
    egr_rotate = 1'b1;
    compressed = 1'b0;
    error_rate = 0;
    ctx_span = 4;
    rate = '{100, 0, 100, 100};
    wait_cycles(40);
    start = accepted_count;
    wait_cycles(window);
    check_at_least("sends accepted", accepted_count[CH_SEND] - start[CH_SEND], window);
    check_at_least("rx_pkt accepted", accepted_count[CH_RX] - start[CH_RX], window);
    check_at_least("egress_obs accepted", accepted_count[CH_EGR] - start[CH_EGR], window - 2);
    if (s_hold_cycles != 0 || r_hold_cycles != 0) fail("hold with clock-advancing timestamps");
    if (e_hold_cycles != 0) fail("E hold with ports that change every cycle");
    traffic_off();
    wait_idle();
    slow_source = 1'b0;
    egr_rotate  = 1'b0;
  endtask

  // One observation of the E lane, scripted
  function automatic cs_egress_obs_t scripted_obs(logic [PORT_W-1:0] port);
    cs_egress_obs_t obs;
    obs.port = port;
    obs.queued = QUEUED_W'($urandom_range(700));
    obs.drained_bytes = DRAIN_W'(random64());
    obs.pkt_ecn = ECN_W'($urandom());
    obs.pkt_cap8 = CAP_W'($urandom());
    obs.t_ns = next_time(CH_EGR, 1'b0);
    return obs;
  endfunction

  // E-lane hold: a burst of one port issues every second cycle and holds
  // each observation after the first once; alternating ports and one port
  // with a free cycle between its observations never hold. A send in the
  // check cycle of an observation also issues in the next cycle.
  task automatic phase_egress_hold();
    int holds;
    $display("phase: E-lane hold");
    traffic_off();
    compressed = 1'b0;
    wait_idle();

    holds = e_hold_cycles;
    e_issue_cycles.delete();
    script_only = 1'b1;
    for (int i = 0; i < DEPTH; i++) script_egr.push_back(scripted_obs(PORT_W'(1)));
    wait_idle();
    if (e_issue_cycles.size() != DEPTH) fail("burst of one port not issued whole");
    for (int i = 1; i < e_issue_cycles.size(); i++) begin
      if (e_issue_cycles[i] - e_issue_cycles[i-1] != 2) fail("one-port burst not two cycles apart");
    end
    if (e_hold_cycles - holds != DEPTH - 1) begin
      fail($sformatf(
           "one-port burst held %0d cycles, expected %0d", e_hold_cycles - holds, DEPTH - 1));
    end

    // A longer burst runs on the credits it gets back, one per two cycles
    holds = e_hold_cycles;
    e_issue_cycles.delete();
    for (int i = 0; i < 4 * DEPTH; i++) script_egr.push_back(scripted_obs(PORT_W'(2)));
    wait_idle();
    if (e_issue_cycles.size() != 4 * DEPTH) fail("long one-port burst not issued whole");
    if (e_issue_cycles[$] - e_issue_cycles[0] != 2 * (4 * DEPTH - 1)) begin
      fail("long one-port burst not at one per two cycles");
    end
    check_at_least("E hold cycles, long burst", e_hold_cycles - holds, 4 * DEPTH - 1);

    holds = e_hold_cycles;
    e_issue_cycles.delete();
    for (int i = 0; i < DEPTH; i++) script_egr.push_back(scripted_obs(PORT_W'(i % 2)));
    wait_idle();
    if (e_issue_cycles.size() != DEPTH || e_issue_cycles[$] - e_issue_cycles[0] != DEPTH - 1) begin
      fail("alternating ports did not issue in consecutive cycles");
    end
    if (e_hold_cycles != holds) fail("E hold with alternating ports");

    e_issue_cycles.delete();
    script_egr.push_back(scripted_obs(PORT_W'(3)));
    wait_cycles(2);
    script_egr.push_back(scripted_obs(PORT_W'(3)));
    wait_idle();
    if (e_issue_cycles.size() != 2 || e_issue_cycles[1] - e_issue_cycles[0] != 2) begin
      fail("one port two cycles apart not issued two cycles apart");
    end
    if (e_hold_cycles != holds) fail("E hold with one port two cycles apart");

    // The check cycle: an event issues from its arrival register in the
    // cycle after its acceptance.
    send_issue_cycles.delete();
    first_send = -1;
    script_send.push_back('{ctx: 2, flow : 3, bytes: 64, t_ns: next_time(CH_SEND, 1'b0)});
    wait_idle();
    if (send_issue_cycles.size() != 1 || send_issue_cycles[0] != first_send + 1) begin
      fail("send not issued in the cycle after its acceptance");
    end
    script_only = 1'b0;
  endtask

  // Random traffic of every kind with errors, commands and marks
  task automatic phase_random(int cycles, bit time_compressed);
    int s_holds = s_hold_cycles;
    int r_holds = r_hold_cycles;
    $display("phase: random traffic, %s time", time_compressed ? "compressed" : "clock");
    compressed = time_compressed;
    align_times();
    error_rate = 8;
    ctx_span = time_compressed ? 2 : 4;
    cmd_rate = 10;
    rate = '{60, 45, 80, 35};
    wait_cycles(cycles);
    traffic_off();
    wait_idle();
    if (time_compressed) begin
      check_at_least("S hold cycles", s_hold_cycles - s_holds, 20);
      check_at_least("R hold cycles", r_hold_cycles - r_holds, 20);
    end else if (s_hold_cycles != s_holds || r_hold_cycles != r_holds) begin
      fail("hold with clock-advancing timestamps");
    end
  endtask

  // Exact hold of a compressed-time pair on one context, and none for the
  // pairs that must not hold
  task automatic phase_hold_pairs();
    logic [T_W-1:0] base;
    int             holds;
    $display("phase: hold on same-context pairs");
    traffic_off();
    compressed = 1'b0;
    wait_idle();
    base = generated_t[CH_SEND] + 64'd10_000_000;
    generated_t[CH_SEND] = base + 64'd10_000_000;
    script_send.push_back('{ctx: 3, flow : 1, bytes: 100, t_ns: base});
    script_send.push_back('{ctx: 3, flow : 2, bytes: 100, t_ns: base + 64'(params.ctrl_interval)
                          });
    send_issue_cycles.delete();
    holds = s_hold_cycles;
    wait_idle();
    if (send_issue_cycles.size() != 2 || send_issue_cycles[1] - send_issue_cycles[0] != S_WINDOW + 1)
      fail("S pair a control interval apart not held for I_S cycles");
    if (s_hold_cycles - holds != S_WINDOW) fail("hold_s_o not asserted for I_S cycles");

    base = generated_t[CH_SEND] + 64'd10_000_000;
    generated_t[CH_SEND] = base + 64'd10_000_000;
    script_send.push_back('{ctx: 3, flow : 1, bytes: 100, t_ns: base});
    script_send.push_back('{ctx: 3, flow : 2, bytes: 100,
                          t_ns: base + 64'(params.ctrl_interval) - 1});
    script_send.push_back('{ctx: 4, flow : 2, bytes: 100,
                          t_ns: base + 64'(params.ctrl_interval) * 4});
    send_issue_cycles.delete();
    holds = s_hold_cycles;
    wait_idle();
    if (send_issue_cycles.size() != 3 || send_issue_cycles[2] - send_issue_cycles[0] != 2)
      fail("S pairs held that must not be");
    if (s_hold_cycles != holds) fail("hold_s_o asserted without a hold");

    base = generated_t[CH_RX] + 64'd10_000_000;
    generated_t[CH_RX] = base + 64'd10_000_000;
    script_rx.push_back('{ctx: 5, ecn: 1, cap8: 0, bytes: 100, t_ns: base});
    script_rx.push_back('{ctx: 5, ecn: 1, cap8: 0, bytes: 100, t_ns: base + 64'(params.w_min)
                        });
    rx_issue_cycles.delete();
    holds = r_hold_cycles;
    wait_idle();
    if (rx_issue_cycles.size() != 2 || rx_issue_cycles[1] - rx_issue_cycles[0] != R_WINDOW + 1)
      fail("R pair w_min apart not held for I_R cycles");
    if (r_hold_cycles - holds != R_WINDOW) fail("hold_r_o not asserted for I_R cycles");
  endtask

  // fb_in and send_req in one cycle, and a command behind both
  task automatic phase_same_cycle();
    logic [T_W-1:0] base;
    int             fb_before;
    int             cmd_before;
    $display("phase: fb_in and send_req in one cycle, command behind them");
    traffic_off();
    wait_idle();
    base = generated_t[CH_SEND] > generated_t[CH_FB] ? generated_t[CH_SEND] : generated_t[CH_FB];
    base += 64'd1000;
    generated_t[CH_SEND] = base + 64'd100;
    generated_t[CH_FB] = base + 64'd100;
    fb_before = fb_with_send;
    cmd_before = cmd_behind_event;
    script_only = 1'b1;
    rate[CH_SEND] = 100;
    rate[CH_FB] = 100;
    @(negedge clk);
    script_fb.push_back('{ctx: 1, ece: 64, cap8: 100, t_ns: base});
    script_send.push_back('{ctx: 1, flow : 7, bytes: 1500, t_ns: base + 1});
    cmd_rate = 100;
    wait_cycles(1);
    cmd_rate = 0;
    script_only = 1'b0;
    traffic_off();
    wait_idle();
    if (fb_with_send == fb_before) fail("fb_in and send_req were not accepted together");
    if (cmd_behind_event == cmd_before) fail("command did not enter behind an event");
  endtask

  // Marks with staleness: a short floor so that old marks expire
  task automatic phase_marks();
    int seen;
    int stale;
    $display("phase: first-hop mark sampling");
    traffic_off();
    wait_idle();
    params.fb_floor = 36'd40;
    align_times();
    seen = marks_seen;
    stale = marks_stale;
    compressed = 1'b0;
    error_rate = 0;
    ctx_span = 4;
    rate = '{70, 0, 0, 40};
    wait_cycles(1500);
    traffic_off();
    wait_idle();
    check_at_least("marks sampled", marks_seen - seen, 100);
    check_at_least("stale marks read as zero", marks_stale - stale, 50);
    params = CS_PARAM_DEFAULT;
    params.ctrl_interval = 32'd1000;
    params.w_min = 33'd2000;
  endtask

  // Quiesce under traffic: credits held back, the acknowledge once the lanes
  // have drained, and the owed credits returned afterwards
  task automatic phase_quiesce();
    int earlier[4];
    int acks;
    $display("phase: quiesce under traffic");
    compressed = 1'b0;
    error_rate = 4;
    ctx_span = 4;
    cmd_rate = 0;
    rate = '{80, 40, 80, 40};
    wait_cycles(100);
    acks = quiesce_acks;
    quiesce_req = 1'b1;
    wait_cycles(1);
    earlier = credit_count;
    wait_cycles(60);
    for (int c = 0; c < 4; c++) if (credit_count[c] != earlier[c]) fail("credit during quiesce");
    if (quiesce_acks == acks) fail("no quiesce acknowledge");
    quiesce_req = 1'b0;
    wait_cycles(DEPTH + 2);
    for (int c = 0; c < 4; c++) begin
      if (credit_count[c] == earlier[c]) fail("owed credits not returned");
    end
    wait_cycles(200);

    // Sparse sources that still hold credits, so that a transfer meets the
    // cycle in which the acknowledge would otherwise rise
    rate = '{3, 3, 3, 3};
    error_rate = 0;
    for (int load = 0; load < 60; load++) begin
      acks = quiesce_acks;
      quiesce_req = 1'b1;
      for (int wait_count = 0; wait_count < 400 && quiesce_acks == acks; wait_count++) begin
        wait_cycles(1);
      end
      if (quiesce_acks == acks) fail("no quiesce acknowledge with sparse sources");
      quiesce_req = 1'b0;
      wait_cycles($urandom_range(60, 20));
    end
    check_at_least("acknowledges held by a transfer", acks_held_by_transfer, 1);
    traffic_off();
    wait_idle();
  endtask

  // Reset in mid-traffic, then an event in the first cycle credits allow
  task automatic phase_reset();
    $display("phase: reset in mid-traffic");
    compressed = 1'b0;
    error_rate = 4;
    cmd_rate = 10;
    rate = '{90, 50, 90, 50};
    wait_cycles(150);
    rate[CH_SEND] = 100;
    apply_reset(25);
    for (int c = 0; c < 4; c++) generated_t[c] = '0;
    time_offset  = '0;
    first_credit = -1;
    first_send   = -1;
    wait_cycles(4);
    if (first_credit < 0 || first_send != first_credit + 1) begin
      fail($sformatf("first credit in cycle %0d, first send in cycle %0d", first_credit, first_send
           ));
    end
    wait_cycles(300);
    traffic_off();
    wait_idle();
  endtask

  // Guard under full S and R lanes: fb_in, send_req and rx_pkt at full rate.
  // Neither lane gets a scrub slot, and both read as starved once the guard
  // has run out.
  task automatic phase_guard();
    int starved[2];
    $display("phase: scrub guard under load");
    starved = starved_cycles;
    align_times();
    compressed = 1'b0;
    error_rate = 0;
    rate = '{100, 100, 100, 0};
    wait_cycles(400);
    traffic_off();
    wait_idle();
    check_at_least("S cycles starved", starved_cycles[0] - starved[0],
                   400 - int'(CFG.scrub_guard) - 2 * DEPTH);
    check_at_least("R cycles starved", starved_cycles[1] - starved[1],
                   400 - int'(CFG.scrub_guard) - 2 * DEPTH);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    params = CS_PARAM_DEFAULT;
    params.ctrl_interval = 32'd1000;
    params.w_min = 33'd2000;
    rst_n = 1'b1;
    init_done = 1'b0;
    quiesce_req = 1'b0;
    send_valid = 1'b0;
    fb_valid = 1'b0;
    rx_valid = 1'b0;
    egr_valid = 1'b0;
    cmd_valid = 1'b0;
    cmd_s_en = 1'b0;
    cmd_r_en = 1'b0;
    cmd_s = '0;
    cmd_r = '0;
    send_req = '0;
    fb_in = '0;
    rx_pkt = '0;
    egr_obs = '0;
    scrub_send_idx = '0;
    scrub_flow_idx = '0;
    scrub_recv_idx = '0;
    slow_source = 1'b0;
    compressed = 1'b0;
    script_only = 1'b0;
    egr_rotate = 1'b0;
    egr_last_port = '0;
    error_rate = 0;
    ctx_span = 4;
    foreach (generated_t[c]) generated_t[c] = '0;
    time_offset  = '0;
    first_credit = -1;
    first_send   = -1;
    foreach (source_count[c]) source_count[c] = 0;
    foreach (credit_seen[c]) credit_seen[c] = 1'b0;
    traffic_off();
    model_reset();

    // A falling edge at time 1, so the asynchronous reset acts at once
    #1 rst_n = 1'b0;
    phase_init();
    phase_full_rate();
    phase_same_cycle();
    phase_hold_pairs();
    phase_egress_hold();
    phase_random(3000, 1'b0);
    phase_random(3000, 1'b1);
    phase_marks();
    phase_guard();
    phase_quiesce();
    phase_reset();
    phase_random(2000, 1'b0);

    $display("accepted: send %0d, fb %0d, rx %0d, egress %0d", accepted_count[CH_SEND],
             accepted_count[CH_FB], accepted_count[CH_RX], accepted_count[CH_EGR]);
    $display("skips: range %0d, regress %0d; discards: fb %0d (ece %0d), rx %0d, egress %0d",
             skips_range, skips_regress, discards[CH_FB], ece_discards, discards[CH_RX],
             discards[CH_EGR]);
    $display(
        "hold cycles: S %0d, R %0d, E %0d; scrubs in held cycles %0d; starved cycles S %0d, R %0d",
        s_hold_cycles, r_hold_cycles, e_hold_cycles, held_scrubs, starved_cycles[0],
        starved_cycles[1]);
    $display("commands %0d (both lanes %0d, reads %0d); quiesce acks %0d, held by a transfer %0d",
             cmds_accepted, cmds_both, reads_issued, quiesce_acks, acks_held_by_transfer);
    check_at_least("send skips for range", skips_range, 10);
    check_at_least("send skips for regression", skips_regress, 10);
    check_at_least("fb_in ece discards", ece_discards, 10);
    check_at_least("rx_pkt discards", discards[CH_RX], 10);
    check_at_least("egress_obs discards", discards[CH_EGR], 10);
    check_at_least("commands on both lanes", cmds_both, 20);
    check_at_least("CTX_READ issued", reads_issued, 10);
    check_at_least("E hold cycles in random traffic", e_hold_cycles, 40);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
