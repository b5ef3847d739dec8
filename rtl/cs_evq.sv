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

  // Cycles from the last issue until a lane holds nothing
  localparam int unsigned S_DRAIN = S_RSP + 1;
  localparam int unsigned R_DRAIN = R_WB + 4;
  localparam int unsigned E_DRAIN = E_LATENCY;
  localparam int unsigned IDLE_W = $clog2(S_DRAIN + 1);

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

  logic s_order_empty;
  logic s_hold;

  cs_evq_s_lane #(
      .CFG       (CFG),
      .send_req_t(send_req_t),
      .fb_in_t   (fb_in_t)
  ) u_s_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .quiesce_i         (quiesce_req_i),
      .spacing_i         (s_spacing_q),
      .fb_checked_i      (fb_checked),
      .fb_in_i           (fb_arrival),
      .fb_head_i         (fb_head),
      .send_arrived_i    (send_arrived),
      .send_req_i        (send_arrival),
      .send_marks_i      (send_marks),
      .send_status_i     (send_status),
      .send_head_req_i   (send_head.req),
      .send_head_marks_i (send_head.marks),
      .send_head_status_i(send_head.status),
      .fb_empty_i        (fb_empty),
      .send_empty_i      (send_empty),
      .fb_count_i        (fb_count),
      .send_count_i      (send_count),
      .cmd_pending_i     (cmd_s_pending_q),
      .cmd_join_i        (cmd_s_join_q),
      .cmd_i             (cmd_s_i),
      .scrub_ctx_i       (scrub_send_idx_i),
      .scrub_flow_i      (scrub_flow_idx_i),
      .fb_direct_o       (fb_direct),
      .fb_pop_o          (fb_pop),
      .send_direct_o     (send_direct),
      .send_pop_o        (send_pop),
      .cmd_issue_o       (s_cmd_issue),
      .order_empty_o     (s_order_empty),
      .valid_o           (s_valid_o),
      .issue_o           (s_issue_o),
      .hold_o            (s_hold),
      .starved_o         (scrub_starved_s_o)
  );

  assign hold_s_o = s_hold;

  // ---------------------------------------------------------------------------
  // R lane
  // ---------------------------------------------------------------------------

  logic r_order_empty;
  logic r_hold;

  cs_evq_r_lane #(
      .CFG     (CFG),
      .rx_pkt_t(rx_pkt_t)
  ) u_r_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_i),
      .quiesce_i    (quiesce_req_i),
      .spacing_i    (r_spacing_q),
      .rx_checked_i (rx_checked),
      .rx_pkt_i     (rx_arrival),
      .rx_head_i    (rx_head),
      .rx_empty_i   (rx_empty),
      .rx_count_i   (rx_count),
      .cmd_pending_i(cmd_r_pending_q),
      .cmd_join_i   (cmd_r_join_q),
      .cmd_i        (cmd_r_i),
      .scrub_ctx_i  (scrub_recv_idx_i),
      .rx_direct_o  (rx_direct),
      .rx_pop_o     (rx_pop),
      .cmd_issue_o  (r_cmd_issue),
      .order_empty_o(r_order_empty),
      .valid_o      (r_valid_o),
      .issue_o      (r_issue_o),
      .hold_o       (r_hold),
      .starved_o    (scrub_starved_r_o)
  );

  assign hold_r_o = r_hold;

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
