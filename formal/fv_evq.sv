// Formal harness of cs_evq: issue order per lane, and the wait from
// acceptance to issue. FV_ORDER and FV_BOUND pick the properties.
module fv_evq
  import cs_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input cs_param_t                                    params_i,
    input logic                                         init_done_i,
    input logic                                         send_valid_i,
    input cs_send_req_t                                 send_req_i,
    input logic                                         fb_valid_i,
    input cs_fb_in_t                                    fb_in_i,
    input logic                                         rx_valid_i,
    input cs_rx_pkt_t                                   rx_pkt_i,
    input logic                                         egr_valid_i,
    input cs_egress_obs_t                               egr_obs_i,
    input logic           [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark_i,
    input logic           [NUM_PORT_MAX-1:0][  T_W-1:0] port_mark_t_i,
    input logic           [       CTX_W-1:0]            scrub_send_idx_i,
    input logic           [      FLOW_W-1:0]            scrub_flow_idx_i,
    input logic           [       CTX_W-1:0]            scrub_recv_idx_i,
    input logic                                         cmd_valid_i,
    input logic                                         cmd_s_en_i,
    input cs_s_issue_t                                  cmd_s_i,
    input logic                                         cmd_r_en_i,
    input cs_r_issue_t                                  cmd_r_i,
    input logic                                         quiesce_req_i,
    // Choice of the tracked operation
    input logic                                         pick_s_i,
    input logic           [             1:0]            pick_s_slot_i,
    input logic                                         pick_r_i,
    input logic                                         pick_r_slot_i,
    input logic                                         pick_e_i
);

  localparam cs_cfg_t CFG = CS_CFG_FORMAL;
  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned HELD_W = COUNT_W + 1;
  localparam int unsigned S_ORDER_DEPTH = 2 ** $clog2(2 * DEPTH + 1);
  localparam int unsigned R_ORDER_DEPTH = 2 ** $clog2(DEPTH + 1);
  localparam int unsigned S_ORDER_W = $clog2(S_ORDER_DEPTH);
  localparam int unsigned R_ORDER_W = $clog2(R_ORDER_DEPTH);
  localparam int unsigned SEND_ENTRY_W = $bits(
      cs_send_req_t
  ) + $bits(
      cs_mark_vec_t
  ) + $bits(
      cs_status_e
  );
  localparam int unsigned GUARD_W = $clog2(CFG.scrub_guard + 1);
  localparam int unsigned OUT_W = 4;
  localparam int unsigned WAIT_W = 7;

  // Channels
  localparam int unsigned CH_SEND = 0;
  localparam int unsigned CH_FB = 1;
  localparam int unsigned CH_RX = 2;
  localparam int unsigned CH_EGR = 3;

  // Order FIFO tags, in the encoding of cs_evq
  localparam logic [1:0] TAG_FB = 2'd0;
  localparam logic [1:0] TAG_SEND = 2'd1;
  localparam logic [1:0] TAG_S_CMD = 2'd2;
  localparam logic TAG_RX = 1'b0;
  localparam logic TAG_R_CMD = 1'b1;

  // Worst wait from acceptance to issue. At most 8 operations are ahead in
  // the S lane (3 sends, 4 fb_in and a command) and 4 in the R lane (3 rx_pkt
  // and a command). Each issues after at most I_S (I_R) held cycles, the
  // event itself can be held as long, and the first issue comes a cycle
  // after acceptance. Scrubs only take cycles in which nothing may issue.
  // In the E lane each observation ahead, and the observation itself, is
  // held at most one cycle. At acceptance at most 3 are queued or in the
  // arrival register, and only 2 if one issued in the cycle before, because
  // its credit has not reached the source yet. Without that issue nothing is
  // held in the acceptance cycle, so the head issues then, leaving 2 ahead,
  // or nothing is ahead. Either way the wait is at most 1 + 1 + 2 * 2 = 6.
  localparam int unsigned S_AHEAD_MAX = 2 * DEPTH;
  localparam int unsigned R_AHEAD_MAX = DEPTH;
  localparam int unsigned S_WAIT_MAX = 1 + S_AHEAD_MAX * (1 + I_S) + I_S;
  localparam int unsigned R_WAIT_MAX = 1 + R_AHEAD_MAX * (1 + I_R) + I_R;
  localparam int unsigned E_WAIT_MAX = 2 * DEPTH - 2;
  localparam int unsigned ANSWER_MAX = 64;
  localparam int unsigned GAP_W = 3;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                                            send_credit;
  logic                                                            fb_credit;
  logic                                                            rx_credit;
  logic                                                            egr_credit;
  logic                                                            s_valid;
  cs_s_issue_t                                                     s_issue;
  logic                                                            r_valid;
  cs_r_issue_t                                                     r_issue;
  logic                                                            e_valid;
  cs_egress_obs_t                                                  e_obs;
  logic                                                            cmd_accept;
  logic                                                            quiesce_ack;
  logic           [              3:0]                              err_valid;
  cs_err_t        [              3:0]                              err;
  logic                                                            hold_s;
  logic                                                            hold_r;
  logic                                                            hold_e;
  logic           [              3:0]                              arrived;
  logic           [              3:0]                              checked;
  cs_send_req_t                                                    send_arrival;
  logic           [ SEND_ENTRY_W-1:0]                              send_entry;
  cs_fb_in_t                                                       fb_arrival;
  cs_rx_pkt_t                                                      rx_arrival;
  cs_egress_obs_t                                                  egr_arrival;
  logic           [              3:0][     COUNT_W-1:0]            queue_count;
  logic           [              3:0][   POINTER_W-1:0]            queue_read;
  logic           [              3:0][   POINTER_W-1:0]            queue_write;
  logic           [        DEPTH-1:0][SEND_ENTRY_W-1:0]            send_storage;
  cs_fb_in_t      [        DEPTH-1:0]                              fb_storage;
  cs_rx_pkt_t     [        DEPTH-1:0]                              rx_storage;
  cs_egress_obs_t [        DEPTH-1:0]                              egr_storage;
  logic           [              3:0]                              granted;
  logic           [              3:0][     COUNT_W-1:0]            owed;
  logic           [              3:0][         T_W-1:0]            design_last_t;
  logic           [S_ORDER_DEPTH-1:0][             1:0]            s_order_storage;
  logic           [    S_ORDER_W-1:0]                              s_order_read;
  logic           [    S_ORDER_W-1:0]                              s_order_write;
  logic           [      S_ORDER_W:0]                              s_order_count;
  logic           [R_ORDER_DEPTH-1:0]                              r_order_storage;
  logic           [    R_ORDER_W-1:0]                              r_order_read;
  logic           [    R_ORDER_W-1:0]                              r_order_write;
  logic           [      R_ORDER_W:0]                              r_order_count;
  logic                                                            cmd_busy;
  logic                                                            cmd_s_pending;
  logic                                                            cmd_r_pending;
  logic                                                            cmd_s_join;
  logic                                                            cmd_r_join;
  logic           [      GUARD_W-1:0]                              s_guard;
  logic           [      GUARD_W-1:0]                              r_guard;
  logic           [          I_S-1:0]                              s_hold_recent;
  logic           [          I_R-1:0]                              r_hold_recent;
  logic           [              1:0][     COUNT_W-1:0]            s_hold_count;
  logic           [              1:0][       DEPTH-1:0][CTX_W-1:0] s_hold_ctx;
  logic           [              1:0][       DEPTH-1:0][  T_W-1:0] s_hold_t;
  logic           [              1:0][       DEPTH-1:0]            s_hold_timed;
  logic           [              1:0][       DEPTH-1:0][  I_S-1:0] s_hold_mask;
  logic           [      COUNT_W-1:0]                              r_hold_count;
  logic           [        DEPTH-1:0][       CTX_W-1:0]            r_hold_ctx;
  logic           [        DEPTH-1:0][         T_W-1:0]            r_hold_t;
  logic           [        DEPTH-1:0][         I_R-1:0]            r_hold_mask;
  logic                                                            e_issued;
  logic           [       PORT_W-1:0]                              e_port;

  fv_evq_dut u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params_i),
      .init_done_i      (init_done_i),
      .send_valid_i     (send_valid_i),
      .send_req_i       (send_req_i),
      .send_credit_o    (send_credit),
      .fb_valid_i       (fb_valid_i),
      .fb_in_i          (fb_in_i),
      .fb_credit_o      (fb_credit),
      .rx_valid_i       (rx_valid_i),
      .rx_pkt_i         (rx_pkt_i),
      .rx_credit_o      (rx_credit),
      .egr_valid_i      (egr_valid_i),
      .egr_obs_i        (egr_obs_i),
      .egr_credit_o     (egr_credit),
      .port_mark_i      (port_mark_i),
      .port_mark_t_i    (port_mark_t_i),
      .s_valid_o        (s_valid),
      .s_issue_o        (s_issue),
      .r_valid_o        (r_valid),
      .r_issue_o        (r_issue),
      .e_valid_o        (e_valid),
      .e_obs_o          (e_obs),
      .scrub_send_idx_i (scrub_send_idx_i),
      .scrub_flow_idx_i (scrub_flow_idx_i),
      .scrub_recv_idx_i (scrub_recv_idx_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_s_en_i       (cmd_s_en_i),
      .cmd_s_i          (cmd_s_i),
      .cmd_r_en_i       (cmd_r_en_i),
      .cmd_r_i          (cmd_r_i),
      .cmd_accept_o     (cmd_accept),
      .quiesce_req_i    (quiesce_req_i),
      .quiesce_ack_o    (quiesce_ack),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .hold_s_o         (hold_s),
      .hold_r_o         (hold_r),
      .hold_e_o         (hold_e),
      .arrived_o        (arrived),
      .checked_o        (checked),
      .send_arrival_o   (send_arrival),
      .send_entry_o     (send_entry),
      .fb_arrival_o     (fb_arrival),
      .rx_arrival_o     (rx_arrival),
      .egr_arrival_o    (egr_arrival),
      .queue_count_o    (queue_count),
      .queue_read_o     (queue_read),
      .queue_write_o    (queue_write),
      .send_storage_o   (send_storage),
      .fb_storage_o     (fb_storage),
      .rx_storage_o     (rx_storage),
      .egr_storage_o    (egr_storage),
      .granted_o        (granted),
      .owed_o           (owed),
      .last_t_o         (design_last_t),
      .s_order_storage_o(s_order_storage),
      .s_order_read_o   (s_order_read),
      .s_order_write_o  (s_order_write),
      .s_order_count_o  (s_order_count),
      .r_order_storage_o(r_order_storage),
      .r_order_read_o   (r_order_read),
      .r_order_write_o  (r_order_write),
      .r_order_count_o  (r_order_count),
      .cmd_busy_o       (cmd_busy),
      .cmd_s_pending_o  (cmd_s_pending),
      .cmd_r_pending_o  (cmd_r_pending),
      .cmd_s_join_o     (cmd_s_join),
      .cmd_r_join_o     (cmd_r_join),
      .s_guard_o        (s_guard),
      .r_guard_o        (r_guard),
      .s_hold_recent_o  (s_hold_recent),
      .r_hold_recent_o  (r_hold_recent),
      .s_hold_count_o   (s_hold_count),
      .s_hold_ctx_o     (s_hold_ctx),
      .s_hold_t_o       (s_hold_t),
      .s_hold_timed_o   (s_hold_timed),
      .s_hold_mask_o    (s_hold_mask),
      .r_hold_count_o   (r_hold_count),
      .r_hold_ctx_o     (r_hold_ctx),
      .r_hold_t_o       (r_hold_t),
      .r_hold_mask_o    (r_hold_mask),
      .e_issued_o       (e_issued),
      .e_port_o         (e_port)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // init_done rises once, as after the init sweep
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_done_q <= 1'b0;
    else init_done_q <= init_done_i;
  end

  always_comb begin
    if (rst_ni && init_done_q) assume (init_done_i);
  end

  // Each source spends only the credits it holds, from the cycle after the pulse
  logic [3:0]             valid;
  logic [3:0]             credit;
  logic [3:0][HELD_W-1:0] held_q;

  assign valid  = {egr_valid_i, rx_valid_i, fb_valid_i, send_valid_i};
  assign credit = {egr_credit, rx_credit, fb_credit, send_credit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int ch = 0; ch < 4; ch++) begin
        held_q[ch] <= held_q[ch] + HELD_W'(credit[ch]) - HELD_W'(valid[ch]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int ch = 0; ch < 4; ch++) begin
        if (valid[ch]) assume (held_q[ch] != '0);
      end
    end
  end

  // The active parameter set changes only in a cycle after quiesce_ack
  cs_param_t params_q;
  logic      params_known_q;
  logic      quiesce_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_known_q <= 1'b0;
      quiesce_ack_q  <= 1'b0;
    end else begin
      params_known_q <= 1'b1;
      quiesce_ack_q  <= quiesce_ack;
    end
  end

  always_ff @(posedge clk_i) params_q <= params_i;

  always_comb begin
    if (rst_ni && params_known_q && !quiesce_ack_q) assume (params_i == params_q);
  end

  // A command stays presented and unchanged up to its accept, and carries
  // only command operations
  logic        cmd_wait_q;
  logic        cmd_s_en_q;
  cs_s_issue_t cmd_s_q;
  logic        cmd_r_en_q;
  cs_r_issue_t cmd_r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_wait_q <= 1'b0;
    else cmd_wait_q <= cmd_valid_i && !cmd_accept;
  end

  always_ff @(posedge clk_i) begin
    cmd_s_en_q <= cmd_s_en_i;
    cmd_s_q    <= cmd_s_i;
    cmd_r_en_q <= cmd_r_en_i;
    cmd_r_q    <= cmd_r_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (cmd_wait_q) begin
        assume (cmd_valid_i);
        assume (cmd_s_en_i == cmd_s_en_q && cmd_s_i == cmd_s_q);
        assume (cmd_r_en_i == cmd_r_en_q && cmd_r_i == cmd_r_q);
      end
      if (cmd_valid_i && cmd_s_en_i) begin
        assume (cmd_s_i.op inside {SOP_OPEN, SOP_CLOSE, SOP_JOIN, SOP_READ});
      end
      if (cmd_valid_i && cmd_r_en_i) begin
        assume (cmd_r_i.op inside {ROP_OPEN, ROP_CLOSE, ROP_READ});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance, as the specification states it
  // ---------------------------------------------------------------------------

  logic         [3:0][T_W-1:0] last_t_q;
  logic         [3:0][T_W-1:0] t_in;
  logic         [3:0]          regress;
  logic                        send_bad_index;
  cs_status_e                  send_status;
  cs_mark_vec_t                send_marks;
  logic                        fb_accept;
  logic                        rx_accept;
  logic                        egr_accept;
  logic                        cmd_busy_q;
  logic                        cmd_enter;

  assign t_in = {egr_obs_i.t_ns, rx_pkt_i.t_ns, fb_in_i.t_ns, send_req_i.t_ns};

  always_comb begin
    for (int ch = 0; ch < 4; ch++) regress[ch] = t_in[ch] < last_t_q[ch];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_t_q <= '0;
    end else begin
      for (int ch = 0; ch < 4; ch++) begin
        if (valid[ch] && !regress[ch]) last_t_q[ch] <= t_in[ch];
      end
    end
  end

  assign send_bad_index = 32'(send_req_i.ctx) >= CFG.num_ctx
      || 32'(send_req_i.flow) >= CFG.num_flow;
  assign send_status = send_bad_index ? ST_RANGE : regress[CH_SEND] ? ST_REGRESS : ST_OK;

  always_comb begin
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      send_marks[p] = '0;
      if (p < int'(CFG.num_port)
          && {1'b0, send_req_i.t_ns} <= {1'b0, port_mark_t_i[p]} + (T_W + 1)'(params_i.fb_floor))
      begin
        send_marks[p] = port_mark_i[p];
      end
    end
  end

  assign fb_accept = fb_valid_i && 32'(fb_in_i.ctx) < CFG.num_ctx
      && 32'(fb_in_i.ece) <= ECE_MAX && !regress[CH_FB];
  assign rx_accept = rx_valid_i && 32'(rx_pkt_i.ctx) < CFG.num_ctx && !regress[CH_RX];
  assign egr_accept = egr_valid_i && 32'(egr_obs_i.port) < CFG.num_port && !regress[CH_EGR];

  // A command joins the order in its first cycle, once init_done is high
  assign cmd_enter = cmd_valid_i && !cmd_busy_q && init_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_busy_q <= 1'b0;
    else if (cmd_enter) cmd_busy_q <= cmd_s_en_i || cmd_r_en_i;
    else if (cmd_accept) cmd_busy_q <= 1'b0;
  end

  // Issue records expected for each push, in order fb_in, send_req, command
  function automatic cs_s_issue_t fb_record(cs_fb_in_t entry);
    cs_s_issue_t record;
    record      = '0;
    record.op   = SOP_FB;
    record.ctx  = entry.ctx;
    record.ece  = entry.ece;
    record.cap8 = entry.cap8;
    record.t_ns = entry.t_ns;
    return record;
  endfunction

  function automatic cs_s_issue_t send_record(logic [SEND_ENTRY_W-1:0] entry);
    cs_send_req_t request;
    cs_mark_vec_t marks;
    cs_status_e   status;
    cs_s_issue_t  record;
    {request, marks, status} = entry;
    record                   = '0;
    record.op                = (status == ST_OK) ? SOP_SEND : SOP_SKIP;
    record.skip_status       = status;
    record.ctx               = request.ctx;
    record.flow              = request.flow;
    record.bytes             = request.bytes;
    record.t_ns              = request.t_ns;
    record.marks             = marks;
    return record;
  endfunction

  function automatic cs_r_issue_t rx_record(cs_rx_pkt_t entry);
    cs_r_issue_t record;
    record       = '0;
    record.op    = ROP_PKT;
    record.ctx   = entry.ctx;
    record.ecn   = entry.ecn;
    record.cap8  = entry.cap8;
    record.bytes = entry.bytes;
    record.t_ns  = entry.t_ns;
    return record;
  endfunction

  cs_s_issue_t [2:0]      s_record;
  logic        [2:0]      s_push;
  logic        [2:0][1:0] s_push_tag;

  assign s_record = {
    cmd_s_i, send_record({send_req_i, send_marks, send_status}), fb_record(fb_in_i)
  };
  assign s_push = {cmd_enter && cmd_s_en_i, send_valid_i, fb_accept};
  assign s_push_tag = {TAG_S_CMD, TAG_SEND, TAG_FB};

  cs_r_issue_t [1:0] r_record;
  logic        [1:0] r_push;

  assign r_record = {cmd_r_i, rx_record(rx_pkt_i)};

  assign r_push   = {cmd_enter && cmd_r_en_i, rx_accept};

  // What the design checks in this cycle: the transfers of the last cycle,
  // the times the checks compare with, and the commands that join the order
  logic         [             3:0]          valid_q;
  logic         [             3:0]          accept_q;
  logic                                     s_join_q;
  logic                                     r_join_q;
  logic         [             3:0][T_W-1:0] last_prev_q;
  cs_send_req_t                             send_req_q;
  logic         [SEND_ENTRY_W-1:0]          send_entry_q;
  cs_fb_in_t                                fb_in_q;
  cs_rx_pkt_t                               rx_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      accept_q    <= '0;
      s_join_q    <= 1'b0;
      r_join_q    <= 1'b0;
      last_prev_q <= '0;
    end else begin
      valid_q     <= valid;
      accept_q    <= {egr_accept, rx_accept, fb_accept, send_valid_i};
      s_join_q    <= s_push[2];
      r_join_q    <= r_push[1];
      last_prev_q <= last_t_q;
    end
  end

  always_ff @(posedge clk_i) begin
    send_req_q   <= send_req_i;
    send_entry_q <= {send_req_i, send_marks, send_status};
    fb_in_q      <= fb_in_i;
    rx_pkt_q     <= rx_pkt_i;
  end

  // ---------------------------------------------------------------------------
  // Issued operations, counted by kind
  // ---------------------------------------------------------------------------

  logic s_issue_any;
  logic s_issue_fb;
  logic s_issue_send;
  logic s_issue_cmd;
  logic r_issue_any;
  logic r_issue_rx;
  logic r_issue_cmd;

  assign s_issue_fb   = s_valid && s_issue.op == SOP_FB;
  assign s_issue_send = s_valid && s_issue.op inside {SOP_SEND, SOP_SKIP};
  assign s_issue_cmd  = s_valid && !(s_issue.op inside {SOP_FB, SOP_SEND, SOP_SKIP, SOP_SCRUB});
  assign s_issue_any  = s_issue_fb || s_issue_send || s_issue_cmd;
  assign r_issue_rx   = r_valid && r_issue.op == ROP_PKT;
  assign r_issue_cmd  = r_valid && !(r_issue.op inside {ROP_PKT, ROP_SCRUB});
  assign r_issue_any  = r_issue_rx || r_issue_cmd;

  // Accepted and not yet issued
  logic [COUNT_W-1:0] fb_out_q;
  logic [COUNT_W-1:0] send_out_q;
  logic               s_cmd_out_q;
  logic [COUNT_W-1:0] rx_out_q;
  logic               r_cmd_out_q;
  logic [  OUT_W-1:0] s_out;
  logic [  OUT_W-1:0] r_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_out_q    <= '0;
      send_out_q  <= '0;
      s_cmd_out_q <= 1'b0;
      rx_out_q    <= '0;
      r_cmd_out_q <= 1'b0;
    end else begin
      fb_out_q    <= fb_out_q + COUNT_W'(s_push[0]) - COUNT_W'(s_issue_fb);
      send_out_q  <= send_out_q + COUNT_W'(s_push[1]) - COUNT_W'(s_issue_send);
      s_cmd_out_q <= s_push[2] || (s_cmd_out_q && !s_issue_cmd);
      rx_out_q    <= rx_out_q + COUNT_W'(r_push[0]) - COUNT_W'(r_issue_rx);
      r_cmd_out_q <= r_push[1] || (r_cmd_out_q && !r_issue_cmd);
    end
  end

  assign s_out = OUT_W'(fb_out_q) + OUT_W'(send_out_q) + OUT_W'(s_cmd_out_q);
  assign r_out = OUT_W'(rx_out_q) + OUT_W'(r_cmd_out_q);

  // ---------------------------------------------------------------------------
  // Tracked operation of each lane
  // ---------------------------------------------------------------------------

  // S lane
  logic                           s_take;
  logic        [       OUT_W-1:0] s_before;
  logic                           s_tracking_q;
  logic                           s_done_q;
  logic        [             1:0] s_tag_q;
  cs_s_issue_t                    s_record_q;
  cs_fb_in_t                      s_fb_entry_q;
  logic        [SEND_ENTRY_W-1:0] s_send_entry_q;
  logic        [       OUT_W-1:0] s_ahead_q;
  logic        [     COUNT_W-1:0] s_place_q;
  logic        [      WAIT_W-1:0] s_wait_q;
  logic                           s_kind_issue;
  logic                           s_own_issue;

  assign s_take = pick_s_i && pick_s_slot_i != 2'd3 && s_push[pick_s_slot_i] && !s_tracking_q
      && !s_done_q;

  always_comb begin
    s_before = '0;
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < int'(pick_s_slot_i)) s_before += OUT_W'(s_push[slot]);
    end
  end

  always_comb begin
    case (s_tag_q)
      TAG_FB:   s_kind_issue = s_issue_fb;
      TAG_SEND: s_kind_issue = s_issue_send;
      default:  s_kind_issue = s_issue_cmd;
    endcase
  end

  assign s_own_issue = s_tracking_q && s_issue_any && s_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_tracking_q   <= 1'b0;
      s_done_q       <= 1'b0;
      s_tag_q        <= '0;
      s_record_q     <= '0;
      s_fb_entry_q   <= '0;
      s_send_entry_q <= '0;
      s_ahead_q      <= '0;
      s_place_q      <= '0;
      s_wait_q       <= '0;
    end else if (s_take) begin
      s_tracking_q   <= 1'b1;
      s_tag_q        <= s_push_tag[pick_s_slot_i];
      s_record_q     <= s_record[pick_s_slot_i];
      s_fb_entry_q   <= fb_in_i;
      s_send_entry_q <= {send_req_i, send_marks, send_status};
      s_ahead_q      <= s_out - OUT_W'(s_issue_any) + s_before;
      case (pick_s_slot_i)
        2'd0: s_place_q <= fb_out_q - COUNT_W'(s_issue_fb);
        2'd1: s_place_q <= send_out_q - COUNT_W'(s_issue_send);
        default: s_place_q <= '0;
      endcase
      s_wait_q <= WAIT_W'(1);
    end else if (s_tracking_q) begin
      if (s_own_issue) begin
        s_tracking_q <= 1'b0;
        s_done_q     <= 1'b1;
      end else if (s_issue_any) begin
        s_ahead_q <= s_ahead_q - 1'b1;
        if (s_kind_issue) s_place_q <= s_place_q - 1'b1;
      end
      if (s_wait_q != '1) s_wait_q <= s_wait_q + 1'b1;
    end
  end

  // R lane
  logic                      r_take;
  logic                      r_tracking_q;
  logic                      r_done_q;
  logic                      r_tag_q;
  cs_r_issue_t               r_record_q;
  cs_rx_pkt_t                r_rx_entry_q;
  logic        [  OUT_W-1:0] r_ahead_q;
  logic        [COUNT_W-1:0] r_place_q;
  logic        [ WAIT_W-1:0] r_wait_q;
  logic                      r_kind_issue;
  logic                      r_own_issue;

  assign r_take = pick_r_i && r_push[pick_r_slot_i] && !r_tracking_q && !r_done_q;
  assign r_kind_issue = (r_tag_q == TAG_RX) ? r_issue_rx : r_issue_cmd;
  assign r_own_issue = r_tracking_q && r_issue_any && r_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_tracking_q <= 1'b0;
      r_done_q     <= 1'b0;
      r_tag_q      <= TAG_RX;
      r_record_q   <= '0;
      r_rx_entry_q <= '0;
      r_ahead_q    <= '0;
      r_place_q    <= '0;
      r_wait_q     <= '0;
    end else if (r_take) begin
      r_tracking_q <= 1'b1;
      r_tag_q      <= pick_r_slot_i ? TAG_R_CMD : TAG_RX;
      r_record_q   <= r_record[pick_r_slot_i];
      r_rx_entry_q <= rx_pkt_i;
      r_ahead_q    <= r_out - OUT_W'(r_issue_any) + OUT_W'(pick_r_slot_i && r_push[0]);
      r_place_q    <= pick_r_slot_i ? '0 : rx_out_q - COUNT_W'(r_issue_rx);
      r_wait_q     <= WAIT_W'(1);
    end else if (r_tracking_q) begin
      if (r_own_issue) begin
        r_tracking_q <= 1'b0;
        r_done_q     <= 1'b1;
      end else if (r_issue_any) begin
        r_ahead_q <= r_ahead_q - 1'b1;
        if (r_kind_issue) r_place_q <= r_place_q - 1'b1;
      end
      if (r_wait_q != '1) r_wait_q <= r_wait_q + 1'b1;
    end
  end

  // Cycles since the last issue from the order
  logic [GAP_W-1:0] s_gap_q;
  logic [GAP_W-1:0] r_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_gap_q <= '1;
      r_gap_q <= '1;
    end else begin
      if (s_issue_any) s_gap_q <= '0;
      else if (s_gap_q != '1) s_gap_q <= s_gap_q + 1'b1;
      if (r_issue_any) r_gap_q <= '0;
      else if (r_gap_q != '1) r_gap_q <= r_gap_q + 1'b1;
    end
  end

  // E lane
  logic           [COUNT_W-1:0] egr_out_q;
  logic                         e_issued_q;
  logic           [ PORT_W-1:0] e_port_q;
  logic                         e_take;
  logic                         e_tracking_q;
  logic                         e_done_q;
  cs_egress_obs_t               e_entry_q;
  logic           [COUNT_W-1:0] e_ahead_q;
  logic           [ WAIT_W-1:0] e_wait_q;
  logic                         e_own_issue;
  logic                         e_free;

  assign e_take = pick_e_i && egr_accept && !e_tracking_q && !e_done_q;
  assign e_own_issue = e_tracking_q && e_valid && e_ahead_q == '0;

  // The tracked observation at the head, not held by the issue before it
  assign e_free = e_tracking_q && e_ahead_q == '0 && !(e_issued_q && e_port_q == e_entry_q.port);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      egr_out_q  <= '0;
      e_issued_q <= 1'b0;
      e_port_q   <= '0;
    end else begin
      egr_out_q  <= egr_out_q + COUNT_W'(egr_accept) - COUNT_W'(e_valid);
      e_issued_q <= e_valid;
      if (e_valid) e_port_q <= e_obs.port;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_tracking_q <= 1'b0;
      e_done_q     <= 1'b0;
      e_entry_q    <= '0;
      e_ahead_q    <= '0;
      e_wait_q     <= '0;
    end else if (e_take) begin
      e_tracking_q <= 1'b1;
      e_entry_q    <= egr_obs_i;
      e_ahead_q    <= egr_out_q - COUNT_W'(e_valid);
      e_wait_q     <= WAIT_W'(1);
    end else if (e_tracking_q) begin
      if (e_own_issue) begin
        e_tracking_q <= 1'b0;
        e_done_q     <= 1'b1;
      end else if (e_valid) begin
        e_ahead_q <= e_ahead_q - 1'b1;
      end
      if (e_wait_q != '1) e_wait_q <= e_wait_q + 1'b1;
    end
  end

  // Upper bound on the cycle in which the tracked operation issues, counted
  // from its acceptance. It never grows, and the wait never exceeds it.
  logic [31:0] s_reach;
  logic [31:0] r_reach;
  logic [31:0] e_reach;

  assign s_reach = 32'(s_wait_q) + 32'(s_ahead_q) * (1 + I_S)
      + ((32'(s_gap_q) >= I_S) ? 0 : I_S - 32'(s_gap_q));
  assign r_reach = 32'(r_wait_q) + 32'(r_ahead_q) * (1 + I_R)
      + ((32'(r_gap_q) >= I_R) ? 0 : I_R - 32'(r_gap_q));
  assign e_reach = 32'(e_wait_q) + 32'(e_ahead_q) * 2 + 32'(e_issued_q);

  // Error records, in the check cycle
  cs_egress_obs_t       egr_obs_q;
  logic           [3:0] discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else begin
      discard_q <= {
        egr_valid_i && !egr_accept,
        rx_valid_i && !rx_accept,
        fb_valid_i && !fb_accept,
        send_valid_i && send_status != ST_OK
      };
    end
  end

  always_ff @(posedge clk_i) egr_obs_q <= egr_obs_i;

  // ---------------------------------------------------------------------------
  // Functions for the state lemmas
  // ---------------------------------------------------------------------------

  function automatic logic [POINTER_W-1:0] queue_slot(logic [POINTER_W-1:0] base,
                                                      logic [COUNT_W-1:0] offset);
    int unsigned sum;
    sum = int'(base) + int'(offset);
    return POINTER_W'((sum >= DEPTH) ? sum - DEPTH : sum);
  endfunction

  // Tags of one kind among the first `limit` entries of the S order
  function automatic logic [OUT_W-1:0] s_tags(logic [S_ORDER_DEPTH-1:0][1:0] storage,
                                              logic [S_ORDER_W-1:0] read, logic [OUT_W-1:0] limit,
                                              logic [1:0] tag);
    logic [OUT_W-1:0] total;
    total = '0;
    for (int i = 0; i < S_ORDER_DEPTH; i++) begin
      if (OUT_W'(i) < limit && storage[S_ORDER_W'(read+S_ORDER_W'(i))] == tag) total += 1'b1;
    end
    return total;
  endfunction

  function automatic logic [OUT_W-1:0] r_tags(logic [R_ORDER_DEPTH-1:0] storage,
                                              logic [R_ORDER_W-1:0] read, logic [OUT_W-1:0] limit,
                                              logic tag);
    logic [OUT_W-1:0] total;
    total = '0;
    for (int i = 0; i < R_ORDER_DEPTH; i++) begin
      if (OUT_W'(i) < limit && storage[R_ORDER_W'(read+R_ORDER_W'(i))] == tag) total += 1'b1;
    end
    return total;
  endfunction

  // Accepted and not issued, less the arrivals of the last cycle, which are
  // in the arrival registers
  logic [      3:0][COUNT_W-1:0] expected_count;
  logic [OUT_W-1:0]              s_arrivals;
  logic [OUT_W-1:0]              r_arrivals;
  logic [OUT_W-1:0]              s_queued;
  logic [OUT_W-1:0]              r_queued;
  logic [OUT_W-1:0]              s_arrivals_before;

  assign expected_count = {
    egr_out_q - COUNT_W'(accept_q[CH_EGR]),
    rx_out_q - COUNT_W'(accept_q[CH_RX]),
    fb_out_q - COUNT_W'(accept_q[CH_FB]),
    send_out_q - COUNT_W'(accept_q[CH_SEND])
  };
  assign s_arrivals = OUT_W'(accept_q[CH_FB]) + OUT_W'(accept_q[CH_SEND]) + OUT_W'(s_join_q);
  assign r_arrivals = OUT_W'(accept_q[CH_RX]) + OUT_W'(r_join_q);
  assign s_queued = s_out - s_arrivals;
  assign r_queued = r_out - r_arrivals;

  // Arrivals of this cycle ahead of the tracked one, in the order fb_in,
  // send_req, command
  always_comb begin
    case (s_tag_q)
      TAG_FB:   s_arrivals_before = '0;
      TAG_SEND: s_arrivals_before = OUT_W'(accept_q[CH_FB]);
      default:  s_arrivals_before = OUT_W'(accept_q[CH_FB]) + OUT_W'(accept_q[CH_SEND]);
    endcase
  end

  // ---------------------------------------------------------------------------
  // State lemmas. They hold in every reachable state and make the
  // properties below inductive.
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Arrival registers hold the transfers of the last cycle, and their
      // checks agree with acceptance
      assert (arrived == valid_q && checked == accept_q);
      if (valid_q[CH_SEND]) begin
        assert (send_arrival == send_req_q);
        assert (send_entry == send_entry_q);
      end
      if (valid_q[CH_FB]) assert (fb_arrival == fb_in_q);
      if (valid_q[CH_RX]) assert (rx_arrival == rx_pkt_q);
      if (valid_q[CH_EGR]) assert (egr_arrival == egr_obs_q);
      assert (s_arrivals <= s_out && r_arrivals <= r_out);
      for (int ch = 0; ch < 4; ch++) begin
        if (accept_q[ch]) assert (valid_q[ch]);
      end
      assert (accept_q[CH_SEND] == valid_q[CH_SEND]);
      if (accept_q[CH_FB]) assert (fb_out_q != '0);
      if (accept_q[CH_SEND]) assert (send_out_q != '0);
      if (accept_q[CH_RX]) assert (rx_out_q != '0);
      if (accept_q[CH_EGR]) assert (egr_out_q != '0);

      // Queues hold what was accepted and not issued
      for (int ch = 0; ch < 4; ch++) begin
        assert (queue_count[ch] == expected_count[ch]);
        assert (queue_write[ch] == queue_slot(queue_read[ch], queue_count[ch]));
        if (granted[ch]) begin
          assert (32'(held_q[ch]) + 32'(owed[ch]) + 32'(credit[ch]) + 32'(queue_count[ch])
              + 32'(arrived[ch]) == DEPTH);
        end else begin
          assert (held_q[ch] == '0 && owed[ch] == '0 && !credit[ch]);
          assert (queue_count[ch] == '0 && !arrived[ch]);
        end
        assert (design_last_t[ch] == last_prev_q[ch]);
      end
      if (!init_done_q) assert (granted == '0);

      // Commands
      assert (cmd_busy == cmd_busy_q);
      assert (cmd_s_pending == s_cmd_out_q);
      assert (cmd_r_pending == r_cmd_out_q);
      assert (cmd_s_join == s_join_q && cmd_r_join == r_join_q);
      if (s_join_q) assert (s_cmd_out_q);
      if (r_join_q) assert (r_cmd_out_q);
      if (cmd_busy_q) assert (cmd_wait_q && (s_cmd_out_q || r_cmd_out_q));
      if (s_cmd_out_q) begin
        assert (cmd_busy_q && cmd_s_en_q);
        assert (cmd_s_q.op inside {SOP_OPEN, SOP_CLOSE, SOP_JOIN, SOP_READ});
      end
      if (r_cmd_out_q) begin
        assert (cmd_busy_q && cmd_r_en_q);
        assert (cmd_r_q.op inside {ROP_OPEN, ROP_CLOSE, ROP_READ});
      end

      // Order FIFOs hold the queued operations
      assert (32'(s_order_count) == 32'(s_queued));
      assert (s_order_write == s_order_read + S_ORDER_W'(s_order_count));
      assert (s_tags(
          s_order_storage, s_order_read, s_queued, TAG_FB
      ) == OUT_W'(expected_count[CH_FB]));
      assert (s_tags(
          s_order_storage, s_order_read, s_queued, TAG_SEND
      ) == OUT_W'(expected_count[CH_SEND]));
      assert (s_tags(
          s_order_storage, s_order_read, s_queued, TAG_S_CMD
      ) == OUT_W'(s_cmd_out_q && !s_join_q));
      assert (32'(r_order_count) == 32'(r_queued));
      assert (r_order_write == r_order_read + R_ORDER_W'(r_order_count));
      assert (r_tags(
          r_order_storage, r_order_read, r_queued, TAG_RX
      ) == OUT_W'(expected_count[CH_RX]));

      // Scrub guards
      assert (32'(s_guard) <= CFG.scrub_guard && 32'(r_guard) <= CFG.scrub_guard);

      // Where the tracked S operation sits: in the arrival registers in the
      // cycle after its acceptance, in the order behind the queued ones
      // after that
      if (s_tracking_q) begin
        assert (s_ahead_q < s_out);
        if (s_wait_q == WAIT_W'(1)) begin
          assert (s_ahead_q == s_queued + s_arrivals_before);
          case (s_tag_q)
            TAG_FB: begin
              assert (accept_q[CH_FB] && s_place_q == expected_count[CH_FB]);
              assert (fb_arrival == s_fb_entry_q);
            end
            TAG_SEND: begin
              assert (accept_q[CH_SEND] && s_place_q == expected_count[CH_SEND]);
              assert (send_entry == s_send_entry_q);
            end
            default: begin
              assert (s_tag_q == TAG_S_CMD && s_place_q == '0 && s_join_q);
            end
          endcase
        end else begin
          assert (s_ahead_q < s_queued);
          assert (s_order_storage[S_ORDER_W'(s_order_read+S_ORDER_W'(s_ahead_q))] == s_tag_q);
          assert (s_tags(s_order_storage, s_order_read, s_ahead_q, s_tag_q) == OUT_W'(s_place_q));
          case (s_tag_q)
            TAG_FB: begin
              assert (s_place_q < expected_count[CH_FB]);
              assert (fb_storage[queue_slot(queue_read[CH_FB], s_place_q)] == s_fb_entry_q);
            end
            TAG_SEND: begin
              assert (s_place_q < expected_count[CH_SEND]);
              assert (send_storage[queue_slot(queue_read[CH_SEND], s_place_q)] == s_send_entry_q);
            end
            default: begin
              assert (s_tag_q == TAG_S_CMD && s_place_q == '0 && !s_join_q);
            end
          endcase
        end
        case (s_tag_q)
          TAG_FB:   assert (s_record_q == fb_record(s_fb_entry_q));
          TAG_SEND: assert (s_record_q == send_record(s_send_entry_q));
          default:  assert (s_cmd_out_q && cmd_s_q == s_record_q);
        endcase
      end

      // A hold needs a timed issue in its window
      for (int k = 0; k < I_S; k++) begin
        if (32'(s_gap_q) > k) begin
          assert (!s_hold_recent[k]);
          for (int q = 0; q < 2; q++) begin
            for (int i = 0; i < DEPTH; i++) begin
              if (COUNT_W'(i) < s_hold_count[q]) assert (!s_hold_mask[q][i][k]);
            end
          end
        end
      end
      for (int k = 0; k < I_R; k++) begin
        if (32'(r_gap_q) > k) begin
          assert (!r_hold_recent[k]);
          for (int i = 0; i < DEPTH; i++) begin
            if (COUNT_W'(i) < r_hold_count) assert (!r_hold_mask[i][k]);
          end
        end
      end

      // The holds' copies of the queued events match the queues
      assert (s_hold_count[0] == queue_count[CH_FB]);
      assert (s_hold_count[1] == queue_count[CH_SEND]);
      assert (r_hold_count == queue_count[CH_RX]);
      for (int i = 0; i < DEPTH; i++) begin
        if (COUNT_W'(i) < queue_count[CH_FB]) begin
          assert (s_hold_ctx[0][i] == fb_storage[queue_slot(queue_read[CH_FB], COUNT_W'(i))].ctx);
          assert (s_hold_t[0][i] == fb_storage[queue_slot(queue_read[CH_FB], COUNT_W'(i))].t_ns);
          assert (s_hold_timed[0][i]);
        end
        if (COUNT_W'(i) < queue_count[CH_SEND]) begin
          assert (s_hold_ctx[1][i] == send_record(
              send_storage[queue_slot(queue_read[CH_SEND], COUNT_W'(i))]
          ).ctx);
          assert (s_hold_t[1][i] == send_record(
              send_storage[queue_slot(queue_read[CH_SEND], COUNT_W'(i))]
          ).t_ns);
          assert (s_hold_timed[1][i] == (send_record(
              send_storage[queue_slot(queue_read[CH_SEND], COUNT_W'(i))]
          ).op == SOP_SEND));
        end
        if (COUNT_W'(i) < queue_count[CH_RX]) begin
          assert (r_hold_ctx[i] == rx_storage[queue_slot(queue_read[CH_RX], COUNT_W'(i))].ctx);
          assert (r_hold_t[i] == rx_storage[queue_slot(queue_read[CH_RX], COUNT_W'(i))].t_ns);
        end
      end

      // Where the tracked R operation sits
      if (r_tracking_q) begin
        assert (r_ahead_q < r_out);
        if (r_wait_q == WAIT_W'(1)) begin
          assert (r_ahead_q == r_queued + OUT_W'(r_tag_q == TAG_R_CMD && accept_q[CH_RX]));
          if (r_tag_q == TAG_RX) begin
            assert (accept_q[CH_RX] && r_place_q == expected_count[CH_RX]);
            assert (rx_arrival == r_rx_entry_q);
          end else begin
            assert (r_place_q == '0 && r_join_q);
          end
        end else begin
          assert (r_ahead_q < r_queued);
          assert (r_order_storage[R_ORDER_W'(r_order_read+R_ORDER_W'(r_ahead_q))] == r_tag_q);
          assert (r_tags(r_order_storage, r_order_read, r_ahead_q, r_tag_q) == OUT_W'(r_place_q));
          if (r_tag_q == TAG_RX) begin
            assert (r_place_q < expected_count[CH_RX]);
            assert (rx_storage[queue_slot(queue_read[CH_RX], r_place_q)] == r_rx_entry_q);
          end else begin
            assert (r_place_q == '0 && !r_join_q);
          end
        end
        if (r_tag_q == TAG_RX)
          assert (r_record_q == rx_record(r_rx_entry_q));
          else assert (r_cmd_out_q && cmd_r_q == r_record_q);
      end

      // E lane: the issue of the last cycle and the tracked observation
      assert (e_issued == e_issued_q);
      if (e_issued_q) assert (e_port == e_port_q);
      if (e_tracking_q) begin
        assert (e_ahead_q < egr_out_q);
        if (e_wait_q == WAIT_W'(1)) begin
          assert (accept_q[CH_EGR] && e_ahead_q == queue_count[CH_EGR]);
          assert (egr_arrival == e_entry_q);
        end else begin
          assert (e_ahead_q < queue_count[CH_EGR]);
          assert (egr_storage[queue_slot(queue_read[CH_EGR], e_ahead_q)] == e_entry_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef FV_ORDER
  cs_s_issue_t s_seen;
  cs_s_issue_t s_wanted;

  // A read carries the newest lane time instead of its own
  always_comb begin
    s_seen   = s_issue;
    s_wanted = s_record_q;
    if (s_record_q.op == SOP_READ) begin
      s_seen.t_ns   = '0;
      s_wanted.t_ns = '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Nothing issues that was not accepted
      if (s_issue_fb) assert (fb_out_q != '0);
      if (s_issue_send) assert (send_out_q != '0);
      if (s_issue_cmd) assert (s_cmd_out_q);
      if (r_issue_rx) assert (rx_out_q != '0);
      if (r_issue_cmd) assert (r_cmd_out_q);

      // The tracked operation issues in its turn, unchanged
      if (s_own_issue) assert (s_seen == s_wanted);
      if (r_own_issue) assert (r_issue == r_record_q);

      // egress_obs issue in acceptance order, unchanged, one cycle apart at
      // least for one port, and an observation at the head that its port
      // does not hold issues
      if (e_valid) assert (egr_out_q != '0);
      if (e_valid && e_issued_q) assert (e_obs.port != e_port_q);
      if (e_own_issue) assert (e_obs == e_entry_q);
      if (e_free) assert (e_valid);
      if (e_tracking_q && e_ahead_q == '0) assert (hold_e == !e_free);

      // A command is accepted when its last record issues
      assert (cmd_accept == ((cmd_busy_q && !(s_cmd_out_q && !s_issue_cmd)
          && !(r_cmd_out_q && !r_issue_cmd)) || (cmd_enter && !cmd_s_en_i && !cmd_r_en_i)));
    end
  end
`endif

`ifdef FV_BOUND
  always_comb begin
    if (rst_ni) begin
      if (s_tracking_q && s_tag_q != TAG_S_CMD) assert (s_reach <= S_WAIT_MAX);
      if (r_tracking_q && r_tag_q == TAG_RX) assert (r_reach <= R_WAIT_MAX);
      if (e_tracking_q) assert (e_reach <= E_WAIT_MAX);

      // A credit freed by the E issue of the last cycle is owed or on its way
      if (e_issued_q) assert (owed[CH_EGR] != '0 || credit[CH_EGR]);

      // Accepted events issue in time for their answer
      if (s_tracking_q && s_tag_q != TAG_S_CMD) begin
        assert (32'(s_wait_q) <= S_WAIT_MAX);
        assert (32'(s_wait_q) + S_RSP <= ANSWER_MAX);
      end
      if (r_tracking_q && r_tag_q == TAG_RX) begin
        assert (32'(r_wait_q) <= R_WAIT_MAX);
        assert (32'(r_wait_q) + R_WB <= ANSWER_MAX);
      end
      if (e_tracking_q) begin
        assert (32'(e_wait_q) <= E_WAIT_MAX);
        assert (32'(e_wait_q) + E_LATENCY - 1 <= ANSWER_MAX);
      end

      // Rejected events are logged in the next cycle
      assert (err_valid == discard_q);
    end
  end
`endif

`ifdef FV_COVER
  // The E bound is reached
  always_comb begin
    if (rst_ni) cover (e_own_issue && 32'(e_wait_q) == E_WAIT_MAX);
  end
`endif

endmodule
