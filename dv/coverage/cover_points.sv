// Cover points of the test plan, bound into the units of cs_top

// Implicit nets are off, so a bind to a signal that the RTL no longer has
// stops the build instead of covering a constant.
`default_nettype none

module cs_cover_evq
  import cs_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        s_hold,
    input logic        r_hold,
    input logic        s_valid,
    input cs_sop_e     s_op,
    input cs_status_e  skip_status,
    input logic        cmd_enter,
    input logic        s_order_empty,
    input logic        send_full,
    input logic        rx_full,
    input logic        quiesce_req,
    input logic        quiesce_ack
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Issue hold
  s_hold_c :
  cover property (s_hold);

  r_hold_c :
  cover property (r_hold);

  // Refused sends
  skip_range_c :
  cover property (s_valid && s_op == SOP_SKIP && skip_status == ST_RANGE);

  skip_regress_c :
  cover property (s_valid && s_op == SOP_SKIP && skip_status == ST_REGRESS);

  // Queues and commands
  send_queue_full_c :
  cover property (send_full);

  rx_queue_full_c :
  cover property (rx_full);

  cmd_behind_events_c :
  cover property (cmd_enter && !s_order_empty);

  // PARAM_LOAD quiesce
  quiesce_wait_c :
  cover property (quiesce_req && !quiesce_ack);

  quiesce_done_c :
  cover property (quiesce_ack);

endmodule

module cs_cover_credit (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done,
    input logic hold,
    input logic owed,
    input logic release_credit
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  credit_held_c :
  cover property (init_done && hold && owed);

  credit_returned_c :
  cover property ($past(hold) && !hold && owed && release_credit);

endmodule

module cs_cover_ctxmem (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       send_read,
    input logic       flow_read,
    input logic       recv_read,
    input logic       send_superseded,
    input logic [1:0] cfg_dbe,
    input logic       send_dbe,
    input logic       send_poison,
    input logic       cfg_lost,
    input logic       flow_lost,
    input logic       recv_reset,
    input logic       sbe
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Double-bit errors
  send_poison_c :
  cover property (send_read && send_poison);

  cfg_copy_repair_c :
  cover property (send_read && !send_superseded && !send_poison && ^cfg_dbe);

  cfg_lost_c :
  cover property (send_read && cfg_lost);

  flow_lost_c :
  cover property (flow_read && flow_lost);

  recv_reset_c :
  cover property (recv_read && recv_reset);

  dbe_superseded_c :
  cover property (send_read && send_superseded && send_dbe);

  // Single-bit errors
  sbe_corrected_c :
  cover property (sbe);

endmodule

module cs_cover_rate (
    input logic clk_i,
    input logic rst_ni,
    input logic valid,
    input logic send,
    input logic feedback,
    input logic open,
    input logic seeding,
    input logic stepped,
    input logic idle_gap
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  seed_c :
  cover property (valid && seeding);

  control_step_c :
  cover property (valid && stepped);

  step_after_idle_c :
  cover property (valid && stepped && idle_gap);

  send_closed_c :
  cover property (valid && send && !open);

  feedback_closed_c :
  cover property (valid && feedback && !open);

endmodule

module cs_cover_rate_step (
    input logic clk_i,
    input logic rst_ni,
    input logic s7_valid,
    input logic ece_present,
    input logic loc_present,
    input logic capacity_present,
    input logic fb_old,
    input logic fb_stale,
    input logic loc_stale,
    input logic cap_stale,
    input logic slow_start,
    input logic use_ece,
    input logic use_loc,
    input logic ece_half,
    input logic loc_half,
    input logic s9_valid,
    input logic pull,
    input logic below,
    input logic above
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Staleness
  fb_aged_inside_c :
  cover property (s7_valid && ece_present && fb_old && !fb_stale);

  fb_stale_c :
  cover property (s7_valid && ece_present && fb_stale);

  loc_stale_c :
  cover property (s7_valid && loc_present && loc_stale);

  cap_revert_c :
  cover property (s7_valid && capacity_present && cap_stale);

  // Decrease
  loc_signal_c :
  cover property (s7_valid && !slow_start && use_loc);

  cut_halved_c :
  cover property (s7_valid && !slow_start && ((use_ece && ece_half) || (use_loc && loc_half)));

  // Washout and clamp
  washout_pull_c :
  cover property (s9_valid && pull);

  rate_floor_c :
  cover property (s9_valid && below);

  rate_ceiling_c :
  cover property (s9_valid && above && !below);

endmodule

module cs_cover_pacer (
    input logic clk_i,
    input logic rst_ni,
    input logic vt_step,
    input logic idle,
    input logic finish_ahead,
    input logic credit_taken,
    input logic f_step,
    input logic open_send,
    input logic bound_here,
    input logic claim,
    input logic join_closed,
    input logic deadline_step,
    input logic paced,
    input logic clamped
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Idle credit
  idle_credit_c :
  cover property (vt_step && idle && finish_ahead && credit_taken);

  idle_short_c :
  cover property (vt_step && idle && !finish_ahead);

  // Binding
  unbound_send_c :
  cover property (f_step && open_send && !bound_here && !claim);

  lost_flow_claim_c :
  cover property (f_step && open_send && claim);

  join_closed_c :
  cover property (f_step && join_closed);

  // Deadline clamp
  deadline_clamp_c :
  cover property (deadline_step && paced && clamped);

endmodule

module cs_cover_rxest
  import cs_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             refused,
    input logic             window_step,
    input logic             quiet,
    input logic             restart,
    input logic             close,
    input logic             late,
    input logic             quiet_close,
    input logic             win_step,
    input logic             win_close,
    input logic [WIN_W-1:0] resized_win,
    input logic [WIN_W-1:0] win_min,
    input logic [WIN_W-1:0] win_max
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  rx_closed_c :
  cover property (refused);

  // Restarts
  onset_c :
  cover property (window_step && restart && quiet);

  gap_restart_c :
  cover property (window_step && restart && !quiet);

  // Window close
  window_close_c :
  cover property (window_step && close && late);

  early_close_c :
  cover property (window_step && close && !late);

  quiet_close_c :
  cover property (window_step && close && quiet_close);

  // Resize
  window_floor_c :
  cover property (win_step && win_close && resized_win == win_min);

  window_ceiling_c :
  cover property (win_step && win_close && resized_win == win_max);

endmodule

module cs_cover_egress (
    input logic clk_i,
    input logic rst_ni,
    input logic mark_saturated,
    input logic home_close,
    input logic higher,
    input logic both_busy,
    input logic response,
    input logic stamp,
    input logic stamp_lower
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  mark_saturated_c :
  cover property (mark_saturated);

  // Estimate update
  estimate_raised_c :
  cover property (home_close && higher && both_busy);

  estimate_discarded_c :
  cover property (home_close && higher && !both_busy);

  estimate_decayed_c :
  cover property (home_close && !higher);

  // MIN stamp
  stamp_min_c :
  cover property (response && stamp && stamp_lower);

endmodule

module cs_cover_egress_window (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_wrap,
    input logic read_valid,
    input logic [2:0] read_port,
    input logic write_valid,
    input logic [2:0] write_port,
    input logic fold,
    input logic open,
    input logic stale,
    input logic enough,
    input logic rejected,
    input logic close
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  drain_wrap_c :
  cover property (drain_wrap);

  // A window read one cycle after its port's write, the closest that the
  // same-port hold of the event queues allows
  logic       last_write;
  logic [2:0] last_write_port;

  always_ff @(posedge clk_i) begin
    last_write <= write_valid;
    last_write_port <= write_port;
  end

  fold_after_write_c :
  cover property (read_valid && last_write && read_port == last_write_port);

  // Fold outcomes
  egress_close_c :
  cover property (close);

  egress_reject_c :
  cover property (fold && open && !stale && enough && rejected);

  egress_stale_c :
  cover property (fold && open && stale);

endmodule

module cs_cover_log (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [5:0] loggable,
    input logic       merge,
    input logic       dropped,
    input logic       full,
    input logic       pop_empty
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  log_three_sources_c :
  cover property ($countones(loggable) >= 3);

  log_merge_c :
  cover property (merge);

  log_full_c :
  cover property (full);

  log_drop_c :
  cover property (dropped);

  log_pop_empty_c :
  cover property (pop_empty);

endmodule

module cs_cover_cmd (
    input logic clk_i,
    input logic rst_ni,
    input logic decode_wait,
    input logic check_done,
    input logic refused,
    input logic commit
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  cmd_wait_init_c :
  cover property (decode_wait);

  // PARAM_LOAD
  param_refused_c :
  cover property (check_done && refused);

  param_commit_c :
  cover property (commit);

endmodule

module cs_cover_irq (
    input logic clk_i,
    input logic rst_ni,
    input logic irq
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  irq_raised_c :
  cover property ($rose(irq));

  irq_cleared_c :
  cover property ($fell(irq));

endmodule

bind cs_evq cs_cover_evq u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .s_hold       (s_hold),
    .r_hold       (r_hold),
    .s_valid      (s_valid_o),
    .s_op         (s_issue_o.op),
    .skip_status  (s_issue_o.skip_status),
    .cmd_enter    (cmd_enter),
    .s_order_empty(s_order_empty),
    .send_full    (send_full),
    .rx_full      (rx_full),
    .quiesce_req  (quiesce_req_i),
    .quiesce_ack  (quiesce_ack_o)
);

bind cs_evq_credit cs_cover_credit u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done     (init_done_i),
    .hold          (hold_i),
    .owed          (available != '0),
    .release_credit(release_credit)
);

bind cs_ctxmem cs_cover_ctxmem u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .send_read      (s_merge.send),
    .flow_read      (s_merge.flow),
    .recv_read      (r_merge.recv),
    .send_superseded(send_superseded),
    .cfg_dbe        ({send_dbe[WORD_CFG_COPY], send_dbe[WORD_CFG]}),
    .send_dbe       (|send_dbe),
    .send_poison    (send_poison),
    .cfg_lost       (cfg_lost),
    .flow_lost      (flow_lost),
    .recv_reset     (recv_reset),
    .sbe            ((s_merge.send && |send_sbe) || (s_merge.flow && |flow_sbe) || (r_merge.recv && |recv_sbe))
);

bind cs_rate cs_cover_rate u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid   (in_valid_i),
    .send    (in_issue_i.op == SOP_SEND),
    .feedback(in_issue_i.op == SOP_FB),
    .open    (is_open),
    .seeding (seeding),
    .stepped (recorded.stepped),
    .idle_gap(idle_gap)
);

bind cs_rate_step cs_cover_rate_step u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s7_valid        (s7_valid),
    .ece_present     (s7_m_ece != '0),
    .loc_present     (s7_m_loc != '0),
    .capacity_present(!s7_no_capacity),
    .fb_old          (s7_fb_old),
    .fb_stale        (fb_stale),
    .loc_stale       (loc_stale),
    .cap_stale       (cap_stale),
    .slow_start      (s7_slow_start),
    .use_ece         (use_ece),
    .use_loc         (use_loc),
    .ece_half        (ece_half),
    .loc_half        (loc_half),
    .s9_valid        (s9_valid),
    .pull            (s9_pull),
    .below           (below),
    .above           (above)
);

bind cs_pacer cs_cover_pacer u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .vt_step      (valid_q[S_VHOME] && op12_q.issue.op != SOP_OPEN && op12_q.advance),
    .idle         (idle_q),
    .finish_ahead (finish_ahead),
    .credit_taken (margin_positive && past_margin[VT_W-1]),
    .f_step       (valid_q[S_FHOME]),
    .open_send    (open_send),
    .bound_here   (bound_here),
    .claim        (claim),
    .join_closed  (op13_q.issue.op == SOP_JOIN && !op13_q.srow.cfg.open),
    .deadline_step(valid_q[S_DHOME]),
    .paced        (late_q[S_DHOME].paced),
    .clamped      (deadline_old > late_q[S_DHOME].deadline)
);

bind cs_rxest cs_cover_rxest u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .refused    (in_valid_i && is_packet && !row_open),
    .window_step(valid_q[WINDOW_HOME]),
    .quiet      (quiet),
    .restart    (restart),
    .close      (close),
    .late       (late_q),
    .quiet_close(quiet_close),
    .win_step   (valid_q[WIN_HOME]),
    .win_close  (close_q[WIN_HOME]),
    .resized_win(resized_win),
    .win_min    (params_i.w_min),
    .win_max    (params_i.w_max)
);

bind cs_egress cs_cover_egress u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mark_saturated(in_valid_i && mark_en_i[in_obs_i.port] && quanta > QUEUED_W'(8'hff)),
    .home_close    (home_close),
    .higher        (higher),
    .both_busy     (both_busy_q[HOME_EST]),
    .response      (valid_q[LAST]),
    .stamp         (stamp),
    .stamp_lower   (last.pkt_cap8 != '0 && code < last.pkt_cap8)
);

bind cs_egress_window cs_cover_egress_window u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .drain_wrap (valid_i && read_window.open && obs_i.drained_bytes < read_window.bytes),
    .read_valid (valid_i),
    .read_port  (obs_i.port),
    .write_valid(s1_valid_q),
    .write_port (s1_port_q),
    .fold      (s1_valid_q && fold),
    .open      (s1_window_q.open),
    .stale     (s1_stale_q),
    .enough    (s1_enough_q),
    .rejected  (rejected),
    .close     (close)
);

bind cs_csr_log cs_cover_log u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .loggable (loggable),
    .merge    (|(loggable & stage_valid & ~drain_select & ~stage_drop)),
    .dropped  (dropped_o),
    .full     (full),
    .pop_empty(pop_i && !read)
);

bind cs_csr_cmd cs_cover_cmd u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .decode_wait(state_q == STATE_DECODE && !init_done_i),
    .check_done (state_q == STATE_CHECK && check_done_i),
    .refused    (violations_i != '0),
    .commit     (commit_o)
);

bind cs_csr cs_cover_irq u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .irq   (irq_o)
);

`default_nettype wire
