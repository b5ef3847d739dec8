// Input queues and lane issue. Each of the four input channels registers its
// transfers, checks them in the next cycle and keeps a credit queue behind
// that. S and R lane operations issue in acceptance order from an order FIFO
// of stream tags, with command and scrub slots and the same-context hold, and
// the E lane issues egress_obs in order with a one-cycle same-port hold. A
// parameter load quiesces the inputs by holding credits back until the lanes
// have drained.
module cs_evq
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT,
    parameter type send_req_t = cs_send_req_t,
    parameter type fb_in_t = cs_fb_in_t,
    parameter type rx_pkt_t = cs_rx_pkt_t,
    parameter type egress_obs_t = cs_egress_obs_t
) (
    input  logic                                         clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cs_param_t                                    params_i,
    input  logic                                         init_done_i,
    input  logic                                         send_valid_i,
    input  send_req_t                                    send_req_i,
    output logic                                         send_credit_o,
    input  logic                                         fb_valid_i,
    input  fb_in_t                                       fb_in_i,
    output logic                                         fb_credit_o,
    input  logic                                         rx_valid_i,
    input  rx_pkt_t                                      rx_pkt_i,
    output logic                                         rx_credit_o,
    input  logic                                         egr_valid_i,
    input  egress_obs_t                                  egr_obs_i,
    output logic                                         egr_credit_o,
    input  logic           [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark_i,
    input  logic           [NUM_PORT_MAX-1:0][  T_W-1:0] port_mark_t_i,
    output logic                                         s_valid_o,
    output cs_s_issue_t                                  s_issue_o,
    output logic                                         r_valid_o,
    output cs_r_issue_t                                  r_issue_o,
    output logic                                         e_valid_o,
    output cs_egress_obs_t                               e_obs_o,
    input  logic           [       CTX_W-1:0]            scrub_send_idx_i,
    input  logic           [      FLOW_W-1:0]            scrub_flow_idx_i,
    input  logic           [       CTX_W-1:0]            scrub_recv_idx_i,
    input  logic                                         cmd_valid_i,
    input  logic                                         cmd_s_en_i,
    input  cs_s_issue_t                                  cmd_s_i,
    input  logic                                         cmd_r_en_i,
    input  cs_r_issue_t                                  cmd_r_i,
    output logic                                         cmd_accept_o,
    input  logic                                         quiesce_req_i,
    output logic                                         quiesce_ack_o,
    output logic           [             3:0]            err_valid_o,
    output cs_err_t        [             3:0]            err_o,
    output logic                                         hold_s_o,
    output logic                                         hold_r_o,
    output logic                                         hold_e_o,
    output logic                                         scrub_starved_s_o,
    output logic                                         scrub_starved_r_o
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned S_ORDER_DEPTH = 2 ** $clog2(2 * DEPTH + 1);
  localparam int unsigned R_ORDER_DEPTH = 2 ** $clog2(DEPTH + 1);
  localparam int unsigned GUARD_W = $clog2(CFG.scrub_guard + 1);
  localparam logic [GUARD_W-1:0] GUARD_LIMIT = GUARD_W'(CFG.scrub_guard);

  // Cycles from the last issue until a lane holds nothing
  localparam int unsigned S_DRAIN = S_RSP + 1;
  localparam int unsigned R_DRAIN = R_WB + 4;
  localparam int unsigned E_DRAIN = E_LATENCY;
  localparam int unsigned IDLE_W = $clog2(S_DRAIN + 1);

  typedef enum logic [1:0] {
    TAG_FB,
    TAG_SEND,
    TAG_S_CMD
  } s_tag_e;

  typedef enum logic {
    TAG_RX,
    TAG_R_CMD
  } r_tag_e;

  typedef struct packed {
    send_req_t    req;
    cs_mark_vec_t marks;
    cs_status_e   status;
  } send_entry_t;

  // ---------------------------------------------------------------------------
  // Arrivals and their checks
  // ---------------------------------------------------------------------------

  // Every transfer is registered as it arrives and checked in the next cycle.
  // An event that passes can issue in that same cycle straight from its
  // arrival register when nothing is queued ahead of it, so the checks cost
  // no latency. Otherwise it is written into its queue.
  send_req_t    send_arrival;
  fb_in_t       fb_arrival;
  rx_pkt_t      rx_arrival;
  egress_obs_t  egr_arrival;
  logic         send_arrived;
  logic         fb_arrived;
  logic         rx_arrived;
  logic         egr_arrived;
  cs_mark_vec_t send_marks;
  cs_status_e   send_status;
  logic         fb_discard;
  logic         rx_discard;
  logic         egr_discard;
  logic         fb_checked;
  logic         rx_checked;
  logic         egr_checked;
  send_entry_t  send_entry;

  cs_evq_accept #(
      .CFG         (CFG),
      .send_req_t  (send_req_t),
      .fb_in_t     (fb_in_t),
      .rx_pkt_t    (rx_pkt_t),
      .egress_obs_t(egress_obs_t)
  ) u_accept (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .params_i     (params_i),
      .send_valid_i (send_valid_i),
      .fb_valid_i   (fb_valid_i),
      .rx_valid_i   (rx_valid_i),
      .egr_valid_i  (egr_valid_i),
      .send_req_i   (send_req_i),
      .fb_in_i      (fb_in_i),
      .rx_pkt_i     (rx_pkt_i),
      .egr_obs_i    (egr_obs_i),
      .port_mark_i  (port_mark_i),
      .port_mark_t_i(port_mark_t_i),
      .send_valid_o (send_arrived),
      .send_req_o   (send_arrival),
      .send_marks_o (send_marks),
      .send_status_o(send_status),
      .fb_valid_o   (fb_arrived),
      .fb_in_o      (fb_arrival),
      .fb_discard_o (fb_discard),
      .rx_valid_o   (rx_arrived),
      .rx_pkt_o     (rx_arrival),
      .rx_discard_o (rx_discard),
      .egr_valid_o  (egr_arrived),
      .egr_obs_o    (egr_arrival),
      .egr_discard_o(egr_discard),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o)
  );

  assign send_entry.req = send_arrival;
  assign send_entry.marks = send_marks;
  assign send_entry.status = send_status;
  assign fb_checked = fb_arrived && !fb_discard;
  assign rx_checked = rx_arrived && !rx_discard;
  assign egr_checked = egr_arrived && !egr_discard;

  // Hold spacings. The set changes only while the lanes are drained, and the
  // first event after a swap is checked two cycles later, so a copy loaded
  // every cycle is always the set in force.
  logic [T_W-1:0] s_spacing_q;
  logic [T_W-1:0] r_spacing_q;

  always_ff @(posedge clk_i) begin
    s_spacing_q <= T_W'(params_i.ctrl_interval);
    r_spacing_q <= T_W'(params_i.w_min);
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  send_entry_t               send_head;
  fb_in_t                    fb_head;
  rx_pkt_t                   rx_head;
  egress_obs_t               egr_head;
  logic                      send_full;
  logic                      fb_full;
  logic                      rx_full;
  logic                      egr_full;
  logic                      send_empty;
  logic                      fb_empty;
  logic                      rx_empty;
  logic                      egr_empty;
  logic        [COUNT_W-1:0] send_count;
  logic        [COUNT_W-1:0] fb_count;
  logic        [COUNT_W-1:0] rx_count;
  logic        [COUNT_W-1:0] egr_count;
  logic                      send_push;
  logic                      fb_push;
  logic                      rx_push;
  logic                      egr_push;
  logic                      send_pop;
  logic                      fb_pop;
  logic                      rx_pop;
  logic                      egr_pop;
  logic                      send_direct;
  logic                      fb_direct;
  logic                      rx_direct;
  logic                      egr_direct;

  assign send_push = send_arrived && !send_direct;
  assign fb_push   = fb_checked && !fb_direct;
  assign rx_push   = rx_checked && !rx_direct;
  assign egr_push  = egr_checked && !egr_direct;

  cs_credit_fifo #(
      .T    (send_entry_t),
      .DEPTH(DEPTH)
  ) u_send_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (send_push),
      .data_i (send_entry),
      .full_o (send_full),
      .pop_i  (send_pop),
      .data_o (send_head),
      .empty_o(send_empty),
      .count_o(send_count)
  );

  cs_credit_fifo #(
      .T    (fb_in_t),
      .DEPTH(DEPTH)
  ) u_fb_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fb_push),
      .data_i (fb_arrival),
      .full_o (fb_full),
      .pop_i  (fb_pop),
      .data_o (fb_head),
      .empty_o(fb_empty),
      .count_o(fb_count)
  );

  cs_credit_fifo #(
      .T    (rx_pkt_t),
      .DEPTH(DEPTH)
  ) u_rx_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rx_push),
      .data_i (rx_arrival),
      .full_o (rx_full),
      .pop_i  (rx_pop),
      .data_o (rx_head),
      .empty_o(rx_empty),
      .count_o(rx_count)
  );

  cs_credit_fifo #(
      .T    (egress_obs_t),
      .DEPTH(DEPTH)
  ) u_egr_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (egr_push),
      .data_i (egr_arrival),
      .full_o (egr_full),
      .pop_i  (egr_pop),
      .data_o (egr_head),
      .empty_o(egr_empty),
      .count_o(egr_count)
  );

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  // An entry is held from acceptance, first in its arrival register, and
  // freed when it issues or is discarded in its check cycle.
  cs_evq_credit #(
      .DEPTH(DEPTH)
  ) u_send_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .hold_i     (quiesce_req_i),
      .freed_i    ({1'b0, send_pop || send_direct}),
      .valid_i    (send_valid_i),
      .stored_i   (send_count + COUNT_W'(send_arrived)),
      .credit_o   (send_credit_o)
  );

  cs_evq_credit #(
      .DEPTH(DEPTH)
  ) u_fb_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .hold_i     (quiesce_req_i),
      .freed_i    (2'(fb_pop || fb_direct) + 2'(fb_discard)),
      .valid_i    (fb_valid_i),
      .stored_i   (fb_count + COUNT_W'(fb_arrived)),
      .credit_o   (fb_credit_o)
  );

  cs_evq_credit #(
      .DEPTH(DEPTH)
  ) u_rx_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .hold_i     (quiesce_req_i),
      .freed_i    (2'(rx_pop || rx_direct) + 2'(rx_discard)),
      .valid_i    (rx_valid_i),
      .stored_i   (rx_count + COUNT_W'(rx_arrived)),
      .credit_o   (rx_credit_o)
  );

  cs_evq_credit #(
      .DEPTH(DEPTH)
  ) u_egr_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .hold_i     (quiesce_req_i),
      .freed_i    (2'(egr_pop || egr_direct) + 2'(egr_discard)),
      .valid_i    (egr_valid_i),
      .stored_i   (egr_count + COUNT_W'(egr_arrived)),
      .credit_o   (egr_credit_o)
  );

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  logic cmd_busy_q;
  logic cmd_s_pending_q;
  logic cmd_r_pending_q;
  logic cmd_s_join_q;
  logic cmd_r_join_q;
  logic cmd_enter;
  logic s_cmd_issue;
  logic r_cmd_issue;
  logic cmd_s_left;
  logic cmd_r_left;

  // A command is taken in the cycle it is first presented. Its records join
  // the order in the next cycle, behind the events accepted with it, which
  // are checked then.
  assign cmd_enter = cmd_valid_i && !cmd_busy_q && init_done_i;
  assign cmd_s_left = cmd_s_pending_q && !s_cmd_issue;
  assign cmd_r_left = cmd_r_pending_q && !r_cmd_issue;
  assign cmd_accept_o = (cmd_busy_q && !cmd_s_left && !cmd_r_left)
      || (cmd_enter && !cmd_s_en_i && !cmd_r_en_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_busy_q      <= 1'b0;
      cmd_s_pending_q <= 1'b0;
      cmd_r_pending_q <= 1'b0;
      cmd_s_join_q    <= 1'b0;
      cmd_r_join_q    <= 1'b0;
    end else begin
      cmd_s_join_q <= cmd_enter && cmd_s_en_i;
      cmd_r_join_q <= cmd_enter && cmd_r_en_i;
      if (cmd_enter) begin
        cmd_busy_q      <= cmd_s_en_i || cmd_r_en_i;
        cmd_s_pending_q <= cmd_s_en_i;
        cmd_r_pending_q <= cmd_r_en_i;
      end else begin
        cmd_busy_q      <= cmd_busy_q && !cmd_accept_o;
        cmd_s_pending_q <= cmd_s_left;
        cmd_r_pending_q <= cmd_r_left;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S lane
  // ---------------------------------------------------------------------------

  logic                                                 scrub_enable;
  s_tag_e                                               s_push_tag    [3];
  s_tag_e                                               s_tag;
  logic                                                 s_head_valid;
  logic                                                 s_order_empty;
  logic        [$clog2(S_ORDER_DEPTH+1)-1:0]            s_order_count;
  logic                                                 s_arrival;
  logic                                                 s_event;
  logic                                                 s_take;
  logic                                                 s_scrub;
  logic                                                 s_hold;
  logic                                                 s_timed;
  logic                                                 fb_issue;
  logic                                                 send_issue;
  logic        [                  CTX_W-1:0]            s_ctx;
  logic        [                    T_W-1:0]            s_t;
  logic        [                    T_W-1:0]            s_newest_t_q;
  logic        [                GUARD_W-1:0]            s_guard_q;
  logic                                                 s_starved;
  logic        [                        1:0][CTX_W-1:0] s_head_ctx;
  logic        [                        1:0][  T_W-1:0] s_head_t;
  // Every fb_in is timed, and only part of each head goes into a record.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                        1:0]            s_head_timed;
  fb_in_t                                               fb_next;
  send_entry_t                                          send_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scrub_enable  = init_done_i && !quiesce_req_i;

  assign s_push_tag[0] = TAG_FB;
  assign s_push_tag[1] = TAG_SEND;
  assign s_push_tag[2] = TAG_S_CMD;

  cs_evq_order #(
      .T     (s_tag_e),
      .PUSHES(3),
      .DEPTH (S_ORDER_DEPTH)
  ) u_s_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      ({cmd_s_join_q, send_arrived, fb_checked}),
      .tag_i       (s_push_tag),
      .pop_i       (s_take),
      .head_o      (s_tag),
      .head_valid_o(s_head_valid),
      .empty_o     (s_order_empty),
      .count_o     (s_order_count)
  );

  // With an empty order FIFO the candidate is this cycle's first arrival.
  assign s_arrival = s_order_empty;
  assign s_event   = s_head_valid && (s_tag != TAG_S_CMD);

  // The hold keeps its own copy of the queued fb_in (queue 0) and send_req
  // (queue 1) times, and the lane takes the candidate's ctx and t_ns from it.
  cs_evq_hold #(
      .WINDOW(I_S),
      .QUEUES(2),
      .DEPTH (DEPTH)
  ) u_s_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrive_i           ({send_arrived, fb_checked}),
      .arrive_ctx_i       ({send_arrival.ctx, fb_arrival.ctx}),
      .arrive_t_i         ({send_arrival.t_ns, fb_arrival.t_ns}),
      .arrive_timed_i     ({send_status == ST_OK, 1'b1}),
      .direct_i           ({send_direct, fb_direct}),
      .pop_i              ({send_pop, fb_pop}),
      .spacing_i          (s_spacing_q),
      .candidate_i        (s_event),
      .candidate_queue_i  (s_tag == TAG_SEND),
      .candidate_arrival_i(s_arrival),
      .head_ctx_o         (s_head_ctx),
      .head_t_o           (s_head_t),
      .head_timed_o       (s_head_timed),
      .candidate_ctx_o    (s_ctx),
      .candidate_t_o      (s_t),
      .candidate_timed_o  (s_timed),
      .hold_o             (s_hold)
  );

  // Scrub only in cycles the lane cannot use otherwise (nothing queued or a
  // held head), because a forced slot would cost a source with no credit
  // slack one transfer. The guard only reports a starved lane.
  assign s_starved = s_guard_q >= GUARD_LIMIT;
  assign s_take = s_head_valid && !s_hold;
  assign s_scrub = scrub_enable && (!s_head_valid || s_hold);
  assign s_cmd_issue = s_take && (s_tag == TAG_S_CMD);
  assign fb_issue = s_take && (s_tag == TAG_FB);
  assign send_issue = s_take && (s_tag == TAG_SEND);
  assign fb_direct = fb_issue && s_arrival;
  assign fb_pop = fb_issue && !s_arrival;
  assign send_direct = send_issue && s_arrival;
  assign send_pop = send_issue && !s_arrival;

  assign fb_next = s_arrival ? fb_arrival : fb_head;
  assign send_next = s_arrival ? send_entry : send_head;

  always_comb begin
    s_issue_o = '0;
    if (s_scrub) begin
      s_issue_o.op   = SOP_SCRUB;
      s_issue_o.ctx  = scrub_send_idx_i;
      s_issue_o.flow = scrub_flow_idx_i;
    end else begin
      case (s_tag)
        TAG_FB: begin
          s_issue_o.op   = SOP_FB;
          s_issue_o.ctx  = s_ctx;
          s_issue_o.ece  = fb_next.ece;
          s_issue_o.cap8 = fb_next.cap8;
          s_issue_o.t_ns = s_t;
        end
        TAG_SEND: begin
          s_issue_o.op          = s_timed ? SOP_SEND : SOP_SKIP;
          s_issue_o.skip_status = send_next.status;
          s_issue_o.ctx         = s_ctx;
          s_issue_o.flow        = send_next.req.flow;
          s_issue_o.bytes       = send_next.req.bytes;
          s_issue_o.t_ns        = s_t;
          s_issue_o.marks       = send_next.marks;
        end
        default: begin
          s_issue_o = cmd_s_i;
          if (cmd_s_i.op == SOP_READ) begin
            s_issue_o.t_ns = s_newest_t_q;
          end
        end
      endcase
    end
  end

  assign s_valid_o = s_take || s_scrub;
  assign hold_s_o  = s_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_newest_t_q <= '0;
      s_guard_q    <= '0;
    end else begin
      if (s_take && (s_tag != TAG_S_CMD) && cs_t_less(s_newest_t_q, s_t)) begin
        s_newest_t_q <= s_t;
      end
      if (s_scrub) begin
        s_guard_q <= '0;
      end else if (scrub_enable && !s_starved) begin
        s_guard_q <= s_guard_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R lane
  // ---------------------------------------------------------------------------

  r_tag_e                                r_push_tag        [2];
  r_tag_e                                r_tag;
  logic                                  r_head_valid;
  logic                                  r_order_empty;
  logic    [$clog2(R_ORDER_DEPTH+1)-1:0] r_order_count;
  logic                                  r_arrival;
  logic                                  r_take;
  logic                                  r_scrub;
  logic                                  r_hold;
  logic                                  r_timed;
  logic                                  rx_issue;
  logic    [                GUARD_W-1:0] r_guard_q;
  logic                                  r_starved;
  logic    [                  CTX_W-1:0] r_ctx;
  logic    [                    T_W-1:0] r_t;
  logic    [                  CTX_W-1:0] r_head_ctx;
  logic    [                    T_W-1:0] r_head_t;
  // Only part of the head goes into the record.
  /* verilator lint_off UNUSEDSIGNAL */
  rx_pkt_t                               rx_next;
  /* verilator lint_on UNUSEDSIGNAL */
  // Every rx_pkt is timed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  r_head_timed;
  logic                                  r_candidate_timed;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_push_tag[0] = TAG_RX;
  assign r_push_tag[1] = TAG_R_CMD;

  cs_evq_order #(
      .T     (r_tag_e),
      .PUSHES(2),
      .DEPTH (R_ORDER_DEPTH)
  ) u_r_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      ({cmd_r_join_q, rx_checked}),
      .tag_i       (r_push_tag),
      .pop_i       (r_take),
      .head_o      (r_tag),
      .head_valid_o(r_head_valid),
      .empty_o     (r_order_empty),
      .count_o     (r_order_count)
  );

  assign r_arrival = r_order_empty;
  assign r_timed   = (r_tag == TAG_RX);

  cs_evq_hold #(
      .WINDOW(I_R),
      .QUEUES(1),
      .DEPTH (DEPTH)
  ) u_r_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrive_i           (rx_checked),
      .arrive_ctx_i       (rx_arrival.ctx),
      .arrive_t_i         (rx_arrival.t_ns),
      .arrive_timed_i     (1'b1),
      .direct_i           (rx_direct),
      .pop_i              (rx_pop),
      .spacing_i          (r_spacing_q),
      .candidate_i        (r_head_valid && r_timed),
      .candidate_queue_i  (1'b0),
      .candidate_arrival_i(r_arrival),
      .head_ctx_o         (r_head_ctx),
      .head_t_o           (r_head_t),
      .head_timed_o       (r_head_timed),
      .candidate_ctx_o    (r_ctx),
      .candidate_t_o      (r_t),
      .candidate_timed_o  (r_candidate_timed),
      .hold_o             (r_hold)
  );

  assign r_starved = r_guard_q >= GUARD_LIMIT;
  assign r_take = r_head_valid && !r_hold;
  assign r_scrub = scrub_enable && (!r_head_valid || r_hold);
  assign r_cmd_issue = r_take && !r_timed;
  assign rx_issue = r_take && r_timed;
  assign rx_direct = rx_issue && r_arrival;
  assign rx_pop = rx_issue && !r_arrival;
  assign rx_next = r_arrival ? rx_arrival : rx_head;

  always_comb begin
    r_issue_o = '0;
    if (r_scrub) begin
      r_issue_o.op  = ROP_SCRUB;
      r_issue_o.ctx = scrub_recv_idx_i;
    end else if (r_timed) begin
      r_issue_o.op    = ROP_PKT;
      r_issue_o.ctx   = r_ctx;
      r_issue_o.ecn   = rx_next.ecn;
      r_issue_o.cap8  = rx_next.cap8;
      r_issue_o.bytes = rx_next.bytes;
      r_issue_o.t_ns  = r_t;
    end else begin
      r_issue_o = cmd_r_i;
    end
  end

  assign r_valid_o = r_take || r_scrub;
  assign hold_r_o = r_hold;

  assign scrub_starved_s_o = s_starved;
  assign scrub_starved_r_o = r_starved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_guard_q <= '0;
    end else if (r_scrub) begin
      r_guard_q <= '0;
    end else if (scrub_enable && !r_starved) begin
      r_guard_q <= r_guard_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // E lane
  // ---------------------------------------------------------------------------

  // Observations issue in acceptance order, one per cycle, and one whose port
  // issued in the previous cycle waits a cycle. cs_egress then has two cycles
  // for the read, update and write of a port's window.
  logic                     e_candidate;
  logic                     e_arrival;
  egress_obs_t              e_candidate_obs;
  logic                     e_hold;
  logic                     e_take;
  logic                     e_issued_q;
  logic        [PORT_W-1:0] e_port_q;

  assign e_arrival = egr_empty;
  assign e_candidate = !egr_empty || egr_checked;
  assign e_candidate_obs = e_arrival ? egr_arrival : egr_head;
  assign e_hold = e_candidate && e_issued_q && (e_candidate_obs.port == e_port_q);
  assign e_take = e_candidate && !e_hold;
  assign egr_pop = e_take && !e_arrival;
  assign egr_direct = e_take && e_arrival;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_issued_q <= 1'b0;
      e_port_q   <= '0;
    end else begin
      e_issued_q <= e_take;
      e_port_q   <= e_candidate_obs.port;
    end
  end

  assign e_valid_o = e_take;
  assign hold_e_o  = e_hold;

  always_comb begin
    e_obs_o               = '0;
    e_obs_o.port          = e_candidate_obs.port;
    e_obs_o.queued        = e_candidate_obs.queued;
    e_obs_o.drained_bytes = e_candidate_obs.drained_bytes;
    e_obs_o.pkt_ecn       = e_candidate_obs.pkt_ecn;
    e_obs_o.pkt_cap8      = e_candidate_obs.pkt_cap8;
    e_obs_o.t_ns          = e_candidate_obs.t_ns;
  end

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------

  logic [IDLE_W-1:0] s_idle_q;
  logic [IDLE_W-1:0] r_idle_q;
  logic [IDLE_W-1:0] e_idle_q;
  logic              queues_empty;
  logic              lanes_drained;
  logic              transfer_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_idle_q <= IDLE_W'(S_DRAIN);
      r_idle_q <= IDLE_W'(R_DRAIN);
      e_idle_q <= IDLE_W'(E_DRAIN);
    end else begin
      if (s_valid_o) begin
        s_idle_q <= IDLE_W'(1);
      end else if (s_idle_q < IDLE_W'(S_DRAIN)) begin
        s_idle_q <= s_idle_q + 1'b1;
      end
      if (r_valid_o) begin
        r_idle_q <= IDLE_W'(1);
      end else if (r_idle_q < IDLE_W'(R_DRAIN)) begin
        r_idle_q <= r_idle_q + 1'b1;
      end
      if (e_valid_o) begin
        e_idle_q <= IDLE_W'(1);
      end else if (e_idle_q < IDLE_W'(E_DRAIN)) begin
        e_idle_q <= e_idle_q + 1'b1;
      end
    end
  end

  assign queues_empty = !send_arrived && !fb_arrived && !rx_arrived && !egr_arrived
      && send_empty && fb_empty && rx_empty && egr_empty && s_order_empty && r_order_empty
      && !cmd_busy_q;
  assign lanes_drained = (s_idle_q == IDLE_W'(S_DRAIN)) && (r_idle_q == IDLE_W'(R_DRAIN))
      && (e_idle_q == IDLE_W'(E_DRAIN));

  // No acknowledge in a cycle that accepts a transfer. Such an event would be
  // checked against the old set (the send's first-hop marks use fb_floor) and
  // issue under the new one.
  assign transfer_in = send_valid_i || fb_valid_i || rx_valid_i || egr_valid_i;
  assign quiesce_ack_o = quiesce_req_i && queues_empty && lanes_drained && !transfer_in;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (CFG.queue_depth < 1 || CFG.scrub_guard < 1) begin : g_cfg_check
    $error("cs_evq needs queue_depth and scrub_guard of at least 1");
  end
  if (CFG.num_ctx > 2 ** CTX_W || CFG.num_flow > 2 ** FLOW_W || CFG.num_port > NUM_PORT_MAX)
  begin : g_size_check
    $error("cs_evq: configured sizes exceed the index fields");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); inputs_known_a :
  assert property (!$isunknown(
      {send_valid_i, fb_valid_i, rx_valid_i, egr_valid_i, cmd_valid_i, quiesce_req_i, init_done_i}
  ))
  else $error("control input unknown");

  no_push_when_full_a :
  assert property (!(send_push && send_full) && !(fb_push && fb_full) && !(rx_push && rx_full)
      && !(egr_push && egr_full))
  else $error("push into a full queue");

  no_pop_when_empty_a :
  assert property (!(send_pop && send_empty) && !(fb_pop && fb_empty) && !(rx_pop && rx_empty)
      && !(egr_pop && egr_empty))
  else $error("pop from an empty queue");

  s_tag_backed_a :
  assert property (!s_order_empty |-> (s_tag == TAG_FB && !fb_empty)
      || (s_tag == TAG_SEND && !send_empty) || (s_tag == TAG_S_CMD && cmd_s_pending_q))
  else $error("S order tag without its entry");

  r_tag_backed_a :
  assert property (!r_order_empty |-> (r_tag == TAG_RX && !rx_empty)
      || (r_tag == TAG_R_CMD && cmd_r_pending_q))
  else $error("R order tag without its entry");

  order_counts_a :
  assert property (32'(s_order_count) == 32'(send_count) + 32'(fb_count)
      + 32'(cmd_s_pending_q && !cmd_s_join_q)
      && 32'(r_order_count) == 32'(rx_count) + 32'(cmd_r_pending_q && !cmd_r_join_q))
  else $error("order FIFO count disagrees with the queues");

  arrivals_behind_queue_a :
  assert property ((fb_direct || send_direct) |-> fb_empty && send_empty
      && !(send_direct && fb_checked) && (!rx_direct || rx_empty) && (!egr_direct || egr_empty))
  else $error("an arrival issued ahead of an older event");

  nothing_before_init_a :
  assert property (!init_done_i |-> !s_valid_o && !r_valid_o && !e_valid_o && !cmd_accept_o)
  else $error("issue before init_done");

  // Two observations of one port never issue in consecutive cycles.
  egress_port_spacing_a :
  assert property (e_valid_o && $past(e_valid_o) |-> e_obs_o.port != $past(e_obs_o.port))
  else $error("two egress_obs of port %0d issued back to back", $sampled(e_obs_o.port));

  egress_hold_once_a :
  assert property (e_valid_o && egr_empty && egr_checked |-> !$past(e_hold))
  else $error("an arrival issued while an older observation was held");

  fb_head_copied_a :
  assert property (!fb_empty |-> s_head_ctx[0] == fb_head.ctx && s_head_t[0] == fb_head.t_ns)
  else $error("fb_in head copy differs from its queue");

  send_head_copied_a :
  assert property (!send_empty |-> s_head_ctx[1] == send_head.req.ctx
      && s_head_t[1] == send_head.req.t_ns && s_head_timed[1] == (send_head.status == ST_OK))
  else $error("send_req head copy differs from its queue");

  r_head_copied_a :
  assert property (!rx_empty |-> r_head_ctx == rx_head.ctx && r_head_t == rx_head.t_ns
      && r_head_timed)
  else $error("R lane head copy differs from its queue");

  no_scrub_in_quiesce_a :
  assert property (quiesce_req_i |-> !s_scrub && !r_scrub)
  else $error("scrub slot during quiesce");

  scrub_guard_a :
  assert property (32'(s_guard_q) <= CFG.scrub_guard && 32'(r_guard_q) <= CFG.scrub_guard)
  else $error("scrub guard overran");

  cmd_held_a :
  assert property (cmd_busy_q |-> cmd_valid_i && $stable(
      cmd_s_en_i
  ) && $stable(
      cmd_r_en_i
  ) && $stable(
      cmd_s_i
  ) && $stable(
      cmd_r_i
  ))
  else $error("command changed before cmd_accept_o");

  cmd_accept_single_a :
  assert property (cmd_accept_o |-> cmd_valid_i)
  else $error("cmd_accept_o without a command");

  outputs_known_a :
  assert property (!$isunknown(
      {
        s_valid_o,
        r_valid_o,
        e_valid_o,
        cmd_accept_o,
        quiesce_ack_o,
        err_valid_o,
        hold_s_o,
        hold_r_o,
        hold_e_o,
        send_credit_o,
        fb_credit_o,
        rx_credit_o,
        egr_credit_o
      }
  ))
  else $error("control output unknown");
`endif

endmodule
