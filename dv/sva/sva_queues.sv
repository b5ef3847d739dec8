// queues proof on cs_evq, simulation form: every accepted operation issues
// once, unchanged and in acceptance order, and egress_obs under the same-port hold
module sva_queues
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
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
    input logic                                         cmd_valid_i,
    input logic                                         cmd_s_en_i,
    input cs_s_issue_t                                  cmd_s_i,
    input logic                                         cmd_r_en_i,
    input cs_r_issue_t                                  cmd_r_i,
    input logic                                         cmd_accept_o,
    input logic                                         s_valid_o,
    input cs_s_issue_t                                  s_issue_o,
    input logic                                         r_valid_o,
    input cs_r_issue_t                                  r_issue_o,
    input logic                                         e_valid_o,
    input cs_egress_obs_t                               e_obs_o
);

  // Acceptance, as the specification states it
  logic         [T_W-1:0] send_last_q;
  logic         [T_W-1:0] fb_last_q;
  logic         [T_W-1:0] rx_last_q;
  logic         [T_W-1:0] egr_last_q;
  cs_status_e             send_status;
  cs_mark_vec_t           send_marks;
  logic                   fb_accept;
  logic                   rx_accept;
  logic                   egr_accept;
  logic                   cmd_busy_q;
  logic                   cmd_enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_last_q <= '0;
      fb_last_q   <= '0;
      rx_last_q   <= '0;
      egr_last_q  <= '0;
    end else begin
      if (send_valid_i && send_req_i.t_ns >= send_last_q) send_last_q <= send_req_i.t_ns;
      if (fb_valid_i && fb_in_i.t_ns >= fb_last_q) fb_last_q <= fb_in_i.t_ns;
      if (rx_valid_i && rx_pkt_i.t_ns >= rx_last_q) rx_last_q <= rx_pkt_i.t_ns;
      if (egr_valid_i && egr_obs_i.t_ns >= egr_last_q) egr_last_q <= egr_obs_i.t_ns;
    end
  end

  always_comb begin
    if (32'(send_req_i.ctx) >= CFG.num_ctx || 32'(send_req_i.flow) >= CFG.num_flow) begin
      send_status = ST_RANGE;
    end else if (send_req_i.t_ns < send_last_q) begin
      send_status = ST_REGRESS;
    end else begin
      send_status = ST_OK;
    end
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
      && 32'(fb_in_i.ece) <= ECE_MAX && fb_in_i.t_ns >= fb_last_q;
  assign rx_accept = rx_valid_i && 32'(rx_pkt_i.ctx) < CFG.num_ctx && rx_pkt_i.t_ns >= rx_last_q;
  assign egr_accept = egr_valid_i && 32'(egr_obs_i.port) < CFG.num_port
      && egr_obs_i.t_ns >= egr_last_q;
  assign cmd_enter = cmd_valid_i && !cmd_busy_q && init_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_busy_q <= 1'b0;
    else if (cmd_enter) cmd_busy_q <= cmd_s_en_i || cmd_r_en_i;
    else if (cmd_accept_o) cmd_busy_q <= 1'b0;
  end

  // Records each lane must issue, oldest first
  cs_s_issue_t    s_model         [$];
  cs_r_issue_t    r_model         [$];
  cs_egress_obs_t e_model         [$];
  logic           s_issue;
  logic           r_issue;
  logic           s_cmd_issue;
  logic           r_cmd_issue;
  logic           s_cmd_pending_q;
  logic           r_cmd_pending_q;

  assign s_issue = s_valid_o && s_issue_o.op != SOP_SCRUB;
  assign r_issue = r_valid_o && r_issue_o.op != ROP_SCRUB;
  assign s_cmd_issue = s_issue && !(s_issue_o.op inside {SOP_FB, SOP_SEND, SOP_SKIP});
  assign r_cmd_issue = r_issue && r_issue_o.op != ROP_PKT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    cs_s_issue_t s_record;
    cs_r_issue_t r_record;
    if (!rst_ni) begin
      s_model.delete();
      r_model.delete();
      e_model.delete();
      s_cmd_pending_q <= 1'b0;
      r_cmd_pending_q <= 1'b0;
    end else begin
      if (s_issue && s_model.size() != 0) void'(s_model.pop_front());
      if (r_issue && r_model.size() != 0) void'(r_model.pop_front());
      if (e_valid_o && e_model.size() != 0) void'(e_model.pop_front());

      // fb_in, then send_req, then a command entering in the same cycle
      if (fb_accept) begin
        s_record      = '0;
        s_record.op   = SOP_FB;
        s_record.ctx  = fb_in_i.ctx;
        s_record.ece  = fb_in_i.ece;
        s_record.cap8 = fb_in_i.cap8;
        s_record.t_ns = fb_in_i.t_ns;
        s_model.push_back(s_record);
      end
      if (send_valid_i) begin
        s_record             = '0;
        s_record.op          = (send_status == ST_OK) ? SOP_SEND : SOP_SKIP;
        s_record.skip_status = send_status;
        s_record.ctx         = send_req_i.ctx;
        s_record.flow        = send_req_i.flow;
        s_record.bytes       = send_req_i.bytes;
        s_record.t_ns        = send_req_i.t_ns;
        s_record.marks       = send_marks;
        s_model.push_back(s_record);
      end
      if (cmd_enter && cmd_s_en_i) s_model.push_back(cmd_s_i);

      if (rx_accept) begin
        r_record       = '0;
        r_record.op    = ROP_PKT;
        r_record.ctx   = rx_pkt_i.ctx;
        r_record.ecn   = rx_pkt_i.ecn;
        r_record.cap8  = rx_pkt_i.cap8;
        r_record.bytes = rx_pkt_i.bytes;
        r_record.t_ns  = rx_pkt_i.t_ns;
        r_model.push_back(r_record);
      end
      if (cmd_enter && cmd_r_en_i) r_model.push_back(cmd_r_i);

      if (egr_accept) e_model.push_back(egr_obs_i);

      if (cmd_enter) begin
        s_cmd_pending_q <= cmd_s_en_i;
        r_cmd_pending_q <= cmd_r_en_i;
      end else begin
        if (s_cmd_issue) s_cmd_pending_q <= 1'b0;
        if (r_cmd_issue) r_cmd_pending_q <= 1'b0;
      end
    end
  end

  // Heads of the models. A read carries the newest lane time, not its own.
  cs_s_issue_t    s_head;
  cs_s_issue_t    s_seen;
  cs_r_issue_t    r_head;
  cs_egress_obs_t e_head;
  logic           s_head_valid;
  logic           r_head_valid;
  logic           e_head_valid;

  always_comb begin
    s_head_valid = s_model.size() != 0;
    r_head_valid = r_model.size() != 0;
    e_head_valid = e_model.size() != 0;
    s_head = s_head_valid ? s_model[0] : '0;
    r_head = r_head_valid ? r_model[0] : '0;
    e_head = e_head_valid ? e_model[0] : '0;
    s_seen = s_issue_o;
    if (s_head.op == SOP_READ) begin
      s_head.t_ns = '0;
      s_seen.t_ns = '0;
    end
  end

  queues_s_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_issue |-> s_head_valid && s_seen == s_head)
  else $error("S lane issued op %0d ctx %0d out of acceptance order", s_issue_o.op, s_issue_o.ctx);

  queues_r_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_issue |-> r_head_valid && r_issue_o == r_head)
  else $error("R lane issued op %0d ctx %0d out of acceptance order", r_issue_o.op, r_issue_o.ctx);

  queues_e_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_valid_o |-> e_head_valid && e_obs_o == e_head)
  else $error("E lane issued an observation that was not accepted");

  // E lane: the head issues unless its port issued in the previous cycle
  logic              e_issued_q;
  logic [PORT_W-1:0] e_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_issued_q <= 1'b0;
      e_port_q   <= '0;
    end else begin
      e_issued_q <= e_valid_o;
      if (e_valid_o) e_port_q <= e_obs_o.port;
    end
  end

  queues_e_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_head_valid && !(e_issued_q && e_head.port == e_port_q) |-> e_valid_o)
  else $error("egress_obs of port %0d not issued although nothing held it", e_head.port);

  queues_e_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_valid_o && e_issued_q |-> e_obs_o.port != e_port_q)
  else $error("two egress_obs of port %0d issued back to back", e_obs_o.port);

  queues_cmd_accept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_accept_o == ((cmd_busy_q && !(s_cmd_pending_q && !s_cmd_issue)
      && !(r_cmd_pending_q && !r_cmd_issue)) || (cmd_enter && !cmd_s_en_i && !cmd_r_en_i)))
  else $error("command accepted out of step with its lane records");

endmodule

bind cs_evq sva_queues #(
    .CFG(CFG)
) u_sva_queues (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .params_i     (params_i),
    .init_done_i  (init_done_i),
    .send_valid_i (send_valid_i),
    .send_req_i   (send_req_i),
    .fb_valid_i   (fb_valid_i),
    .fb_in_i      (fb_in_i),
    .rx_valid_i   (rx_valid_i),
    .rx_pkt_i     (rx_pkt_i),
    .egr_valid_i  (egr_valid_i),
    .egr_obs_i    (egr_obs_i),
    .port_mark_i  (port_mark_i),
    .port_mark_t_i(port_mark_t_i),
    .cmd_valid_i  (cmd_valid_i),
    .cmd_s_en_i   (cmd_s_en_i),
    .cmd_s_i      (cmd_s_i),
    .cmd_r_en_i   (cmd_r_en_i),
    .cmd_r_i      (cmd_r_i),
    .cmd_accept_o (cmd_accept_o),
    .s_valid_o    (s_valid_o),
    .s_issue_o    (s_issue_o),
    .r_valid_o    (r_valid_o),
    .r_issue_o    (r_issue_o),
    .e_valid_o    (e_valid_o),
    .e_obs_o      (e_obs_o)
);
