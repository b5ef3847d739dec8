// cs_evq at the formal size, with the queue, order and credit state brought out
module fv_evq_dut
  import cs_pkg::*;
#(
    localparam int unsigned DEPTH = CS_CFG_FORMAL.queue_depth,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned S_ORDER_DEPTH = 2 ** $clog2(2 * DEPTH + 1),
    localparam int unsigned R_ORDER_DEPTH = 2 ** $clog2(DEPTH + 1),
    localparam int unsigned S_ORDER_W = $clog2(S_ORDER_DEPTH),
    localparam int unsigned R_ORDER_W = $clog2(R_ORDER_DEPTH),
    localparam int unsigned SEND_ENTRY_W = $bits(
        cs_send_req_t
    ) + $bits(
        cs_mark_vec_t
    ) + $bits(
        cs_status_e
    ),
    localparam int unsigned GUARD_W = $clog2(CS_CFG_FORMAL.scrub_guard + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  cs_param_t                                    params_i,
    input  logic                                         init_done_i,
    input  logic                                         send_valid_i,
    input  cs_send_req_t                                 send_req_i,
    output logic                                         send_credit_o,
    input  logic                                         fb_valid_i,
    input  cs_fb_in_t                                    fb_in_i,
    output logic                                         fb_credit_o,
    input  logic                                         rx_valid_i,
    input  cs_rx_pkt_t                                   rx_pkt_i,
    output logic                                         rx_credit_o,
    input  logic                                         egr_valid_i,
    input  cs_egress_obs_t                               egr_obs_i,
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

    // Arrival registers and their checks, indexed send, fb, rx, egress
    output logic           [             3:0] arrived_o,
    output logic           [             3:0] checked_o,
    output cs_send_req_t                      send_arrival_o,
    output logic           [SEND_ENTRY_W-1:0] send_entry_o,
    output cs_fb_in_t                         fb_arrival_o,
    output cs_rx_pkt_t                        rx_arrival_o,
    output cs_egress_obs_t                    egr_arrival_o,

    // Queues, indexed send, fb, rx, egress
    output logic           [      3:0][     COUNT_W-1:0] queue_count_o,
    output logic           [      3:0][   POINTER_W-1:0] queue_read_o,
    output logic           [      3:0][   POINTER_W-1:0] queue_write_o,
    output logic           [DEPTH-1:0][SEND_ENTRY_W-1:0] send_storage_o,
    output cs_fb_in_t      [DEPTH-1:0]                   fb_storage_o,
    output cs_rx_pkt_t     [DEPTH-1:0]                   rx_storage_o,
    output cs_egress_obs_t [DEPTH-1:0]                   egr_storage_o,

    // Credit return, same indices
    output logic [3:0]              granted_o,
    output logic [3:0][COUNT_W-1:0] owed_o,

    // Last accepted time of each stream
    output logic [3:0][T_W-1:0] last_t_o,

    // Order FIFOs
    output logic [S_ORDER_DEPTH-1:0][1:0] s_order_storage_o,
    output logic [    S_ORDER_W-1:0]      s_order_read_o,
    output logic [    S_ORDER_W-1:0]      s_order_write_o,
    output logic [      S_ORDER_W:0]      s_order_count_o,
    output logic [R_ORDER_DEPTH-1:0]      r_order_storage_o,
    output logic [    R_ORDER_W-1:0]      r_order_read_o,
    output logic [    R_ORDER_W-1:0]      r_order_write_o,
    output logic [      R_ORDER_W:0]      r_order_count_o,

    // Commands and scrub guards
    output logic               cmd_busy_o,
    output logic               cmd_s_pending_o,
    output logic               cmd_r_pending_o,
    output logic               cmd_s_join_o,
    output logic               cmd_r_join_o,
    output logic [GUARD_W-1:0] s_guard_o,
    output logic [GUARD_W-1:0] r_guard_o,

    // Timed issues of the last I_S and I_R cycles, as the holds see them
    output logic [I_S-1:0] s_hold_recent_o,
    output logic [I_R-1:0] r_hold_recent_o,

    // The holds' own copies of the queued events (S: fb_in, send_req; R: rx_pkt)
    output logic [        1:0][COUNT_W-1:0]            s_hold_count_o,
    output logic [        1:0][  DEPTH-1:0][CTX_W-1:0] s_hold_ctx_o,
    output logic [        1:0][  DEPTH-1:0][  T_W-1:0] s_hold_t_o,
    output logic [        1:0][  DEPTH-1:0]            s_hold_timed_o,
    output logic [        1:0][  DEPTH-1:0][  I_S-1:0] s_hold_mask_o,
    output logic [COUNT_W-1:0]                         r_hold_count_o,
    output logic [  DEPTH-1:0][  CTX_W-1:0]            r_hold_ctx_o,
    output logic [  DEPTH-1:0][    T_W-1:0]            r_hold_t_o,
    output logic [  DEPTH-1:0][    I_R-1:0]            r_hold_mask_o,

    // E lane: issue of the last cycle
    output logic                          e_issued_o,
    output logic [PORT_W-1:0]             e_port_o
);

  cs_evq #(
      .CFG(CS_CFG_FORMAL)
  ) u_evq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params_i),
      .init_done_i      (init_done_i),
      .send_valid_i     (send_valid_i),
      .send_req_i       (send_req_i),
      .send_credit_o    (send_credit_o),
      .fb_valid_i       (fb_valid_i),
      .fb_in_i          (fb_in_i),
      .fb_credit_o      (fb_credit_o),
      .rx_valid_i       (rx_valid_i),
      .rx_pkt_i         (rx_pkt_i),
      .rx_credit_o      (rx_credit_o),
      .egr_valid_i      (egr_valid_i),
      .egr_obs_i        (egr_obs_i),
      .egr_credit_o     (egr_credit_o),
      .port_mark_i      (port_mark_i),
      .port_mark_t_i    (port_mark_t_i),
      .s_valid_o        (s_valid_o),
      .s_issue_o        (s_issue_o),
      .r_valid_o        (r_valid_o),
      .r_issue_o        (r_issue_o),
      .e_valid_o        (e_valid_o),
      .e_obs_o          (e_obs_o),
      .scrub_send_idx_i (scrub_send_idx_i),
      .scrub_flow_idx_i (scrub_flow_idx_i),
      .scrub_recv_idx_i (scrub_recv_idx_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_s_en_i       (cmd_s_en_i),
      .cmd_s_i          (cmd_s_i),
      .cmd_r_en_i       (cmd_r_en_i),
      .cmd_r_i          (cmd_r_i),
      .cmd_accept_o     (cmd_accept_o),
      .quiesce_req_i    (quiesce_req_i),
      .quiesce_ack_o    (quiesce_ack_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o),
      .hold_s_o         (hold_s_o),
      .hold_r_o         (hold_r_o),
      .hold_e_o         (hold_e_o),
      .scrub_starved_s_o(),
      .scrub_starved_r_o()
  );

  // Arrivals
  assign arrived_o[0] = u_evq.send_arrived;
  assign arrived_o[1] = u_evq.fb_arrived;
  assign arrived_o[2] = u_evq.rx_arrived;
  assign arrived_o[3] = u_evq.egr_arrived;
  assign checked_o[0] = u_evq.send_arrived;
  assign checked_o[1] = u_evq.fb_checked;
  assign checked_o[2] = u_evq.rx_checked;
  assign checked_o[3] = u_evq.egr_checked;
  assign send_arrival_o = u_evq.send_arrival;
  assign send_entry_o = u_evq.send_entry;
  assign fb_arrival_o = u_evq.fb_arrival;
  assign rx_arrival_o = u_evq.rx_arrival;
  assign egr_arrival_o = u_evq.egr_arrival;

  // Queues
  assign queue_count_o[0] = u_evq.u_send_queue.count;
  assign queue_count_o[1] = u_evq.u_fb_queue.count;
  assign queue_count_o[2] = u_evq.u_rx_queue.count;
  assign queue_count_o[3] = u_evq.u_egr_queue.count;
  assign queue_read_o[0] = u_evq.u_send_queue.read_pointer;
  assign queue_read_o[1] = u_evq.u_fb_queue.read_pointer;
  assign queue_read_o[2] = u_evq.u_rx_queue.read_pointer;
  assign queue_read_o[3] = u_evq.u_egr_queue.read_pointer;
  assign queue_write_o[0] = u_evq.u_send_queue.write_pointer;
  assign queue_write_o[1] = u_evq.u_fb_queue.write_pointer;
  assign queue_write_o[2] = u_evq.u_rx_queue.write_pointer;
  assign queue_write_o[3] = u_evq.u_egr_queue.write_pointer;

  for (genvar i = 0; i < DEPTH; i++) begin : g_queue_storage
    assign send_storage_o[i] = u_evq.u_send_queue.storage[i];
    assign fb_storage_o[i]   = u_evq.u_fb_queue.storage[i];
    assign rx_storage_o[i]   = u_evq.u_rx_queue.storage[i];
    assign egr_storage_o[i]  = u_evq.u_egr_queue.storage[i];
  end

  // Credits
  assign granted_o[0] = u_evq.u_send_credit.granted_q;
  assign granted_o[1] = u_evq.u_fb_credit.granted_q;
  assign granted_o[2] = u_evq.u_rx_credit.granted_q;
  assign granted_o[3] = u_evq.u_egr_credit.granted_q;
  assign owed_o[0]    = u_evq.u_send_credit.owed_q;
  assign owed_o[1]    = u_evq.u_fb_credit.owed_q;
  assign owed_o[2]    = u_evq.u_rx_credit.owed_q;
  assign owed_o[3]    = u_evq.u_egr_credit.owed_q;

  // Acceptance
  assign last_t_o[0] = u_evq.u_accept.send_last_t_q;
  assign last_t_o[1] = u_evq.u_accept.fb_last_t_q;
  assign last_t_o[2] = u_evq.u_accept.rx_last_t_q;
  assign last_t_o[3] = u_evq.u_accept.egr_last_t_q;

  // Order FIFOs
  for (genvar i = 0; i < S_ORDER_DEPTH; i++) begin : g_s_order
    assign s_order_storage_o[i] = u_evq.u_s_lane.u_order.storage[i];
  end

  for (genvar i = 0; i < R_ORDER_DEPTH; i++) begin : g_r_order
    assign r_order_storage_o[i] = u_evq.u_r_lane.u_order.storage[i];
  end

  assign s_order_read_o  = u_evq.u_s_lane.u_order.read_pointer;
  assign s_order_write_o = u_evq.u_s_lane.u_order.write_pointer;
  assign s_order_count_o = u_evq.u_s_lane.u_order.count;
  assign r_order_read_o  = u_evq.u_r_lane.u_order.read_pointer;
  assign r_order_write_o = u_evq.u_r_lane.u_order.write_pointer;
  assign r_order_count_o = u_evq.u_r_lane.u_order.count;

  // Commands and guards
  assign cmd_busy_o      = u_evq.cmd_busy_q;
  assign cmd_s_pending_o = u_evq.cmd_s_pending_q;
  assign cmd_r_pending_o = u_evq.cmd_r_pending_q;
  assign cmd_s_join_o    = u_evq.cmd_s_join_q;
  assign cmd_r_join_o    = u_evq.cmd_r_join_q;
  assign s_guard_o       = u_evq.u_s_lane.u_scrub.guard_q;
  assign r_guard_o       = u_evq.u_r_lane.u_scrub.guard_q;
  assign s_hold_recent_o = u_evq.u_s_lane.u_hold.valid_q;
  assign r_hold_recent_o = u_evq.u_r_lane.u_hold.valid_q;
  assign s_hold_count_o  = u_evq.u_s_lane.u_hold.queued_q;
  assign s_hold_ctx_o    = u_evq.u_s_lane.u_hold.queued_ctx_q;
  assign s_hold_t_o      = u_evq.u_s_lane.u_hold.queued_t_q;
  assign s_hold_timed_o  = u_evq.u_s_lane.u_hold.queued_timed_q;
  assign s_hold_mask_o   = u_evq.u_s_lane.u_hold.mask_q;
  assign r_hold_count_o  = u_evq.u_r_lane.u_hold.queued_q;
  assign r_hold_ctx_o    = u_evq.u_r_lane.u_hold.queued_ctx_q;
  assign r_hold_t_o      = u_evq.u_r_lane.u_hold.queued_t_q;
  assign r_hold_mask_o   = u_evq.u_r_lane.u_hold.mask_q;

  // E lane
  assign e_issued_o      = u_evq.e_issued_q;
  assign e_port_o        = u_evq.e_port_q;

endmodule
