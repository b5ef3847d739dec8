// answer_bound proof on cs_evq, simulation form: every accepted event issues
// in time for its answer, and every rejected one is logged a cycle later
module sva_answer_bound
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 init_done_i,
    input logic                 send_valid_i,
    input cs_send_req_t         send_req_i,
    input logic                 fb_valid_i,
    input cs_fb_in_t            fb_in_i,
    input logic                 rx_valid_i,
    input cs_rx_pkt_t           rx_pkt_i,
    input logic                 egr_valid_i,
    input cs_egress_obs_t       egr_obs_i,
    input logic                 cmd_valid_i,
    input logic                 cmd_s_en_i,
    input logic                 cmd_r_en_i,
    input logic                 cmd_accept_o,
    input logic                 s_valid_o,
    input cs_s_issue_t          s_issue_o,
    input logic                 r_valid_o,
    input cs_r_issue_t          r_issue_o,
    input logic                 e_valid_o,
    input logic           [3:0] err_valid_o
);

  // Longest wait from acceptance to issue, from the proof. At most 8
  // operations are ahead in the S lane and 4 in the R lane, each issues
  // after at most I_S or I_R held cycles, the event itself can be held as
  // long, and the first issue comes a cycle after acceptance. At most 2
  // observations are ahead in the E lane once the credits in flight are
  // counted, and each of them and the observation itself can be held one
  // cycle.
  localparam int unsigned S_WAIT = 1 + 2 * CFG.queue_depth * (1 + I_S) + I_S;
  localparam int unsigned R_WAIT = 1 + CFG.queue_depth * (1 + I_R) + I_R;
  localparam int unsigned E_WAIT = 2 * CFG.queue_depth - 2;
  localparam longint unsigned S_WAIT_MAX = 64'(S_WAIT);
  localparam longint unsigned R_WAIT_MAX = 64'(R_WAIT);
  localparam longint unsigned E_WAIT_MAX = 64'(E_WAIT);
  localparam longint unsigned S_ANSWER = 64'(S_RSP);
  localparam longint unsigned R_ANSWER = 64'(R_WB);
  localparam longint unsigned E_ANSWER = 64'(E_LATENCY - 1);
  localparam longint unsigned ANSWER_MAX = 64;

  // Acceptance, as the specification states it
  logic [T_W-1:0] send_last_q;
  logic [T_W-1:0] fb_last_q;
  logic [T_W-1:0] rx_last_q;
  logic [T_W-1:0] egr_last_q;
  logic           send_ok;
  logic           fb_accept;
  logic           rx_accept;
  logic           egr_accept;
  logic           cmd_busy_q;
  logic           cmd_enter;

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

  assign send_ok = 32'(send_req_i.ctx) < CFG.num_ctx && 32'(send_req_i.flow) < CFG.num_flow
      && send_req_i.t_ns >= send_last_q;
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

  // Acceptance cycle of every operation waiting in each lane, oldest first.
  // Commands are kept as -1, since only events have a bound.
  longint unsigned cycle_q;
  longint          s_wait  [$];
  longint          r_wait  [$];
  longint unsigned e_wait  [$];
  logic            s_issue;
  logic            r_issue;

  assign s_issue = s_valid_o && s_issue_o.op != SOP_SCRUB;
  assign r_issue = r_valid_o && r_issue_o.op != ROP_SCRUB;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      s_wait.delete();
      r_wait.delete();
      e_wait.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (s_issue && s_wait.size() != 0) void'(s_wait.pop_front());
      if (r_issue && r_wait.size() != 0) void'(r_wait.pop_front());
      if (e_valid_o && e_wait.size() != 0) void'(e_wait.pop_front());
      if (fb_accept) s_wait.push_back(longint'(cycle_q));
      if (send_valid_i) s_wait.push_back(longint'(cycle_q));
      if (cmd_enter && cmd_s_en_i) s_wait.push_back(-1);
      if (rx_accept) r_wait.push_back(longint'(cycle_q));
      if (cmd_enter && cmd_r_en_i) r_wait.push_back(-1);
      if (egr_accept) e_wait.push_back(cycle_q);
    end
  end

  // Age of the oldest waiting event of each lane, 0 when none waits
  longint unsigned s_age;
  longint unsigned r_age;
  longint unsigned e_age;

  always_comb begin
    s_age = 0;
    r_age = 0;
    e_age = (e_wait.size() != 0) ? cycle_q - e_wait[0] : 0;
    foreach (s_wait[i]) begin
      if (s_wait[i] >= 0 && s_age == 0) s_age = cycle_q - longint'(s_wait[i]);
    end
    foreach (r_wait[i]) begin
      if (r_wait[i] >= 0 && r_age == 0) r_age = cycle_q - longint'(r_wait[i]);
    end
  end

  // Events are issued in time for their answer
  answer_bound_s_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_age <= S_WAIT_MAX && s_age + S_ANSWER <= ANSWER_MAX)
  else $error("S lane event waiting %0d cycles", s_age);

  answer_bound_r_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_age <= R_WAIT_MAX && r_age + R_ANSWER <= ANSWER_MAX)
  else $error("R lane event waiting %0d cycles", r_age);

  answer_bound_e_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_age <= E_WAIT_MAX && e_age + E_ANSWER <= ANSWER_MAX)
  else $error("egress_obs waiting %0d cycles", e_age);

  // Rejected events are logged in the next cycle, and nothing else is
  logic [3:0] rejected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rejected_q <= '0;
    end else begin
      rejected_q <= {
        egr_valid_i && !egr_accept,
        rx_valid_i && !rx_accept,
        fb_valid_i && !fb_accept,
        send_valid_i && !send_ok
      };
    end
  end

  answer_bound_log_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o == rejected_q)
  else $error("error records %b, rejected events %b", err_valid_o, rejected_q);

endmodule

bind cs_evq sva_answer_bound #(
    .CFG(CFG)
) u_sva_answer_bound (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .send_valid_i(send_valid_i),
    .send_req_i  (send_req_i),
    .fb_valid_i  (fb_valid_i),
    .fb_in_i     (fb_in_i),
    .rx_valid_i  (rx_valid_i),
    .rx_pkt_i    (rx_pkt_i),
    .egr_valid_i (egr_valid_i),
    .egr_obs_i   (egr_obs_i),
    .cmd_valid_i (cmd_valid_i),
    .cmd_s_en_i  (cmd_s_en_i),
    .cmd_r_en_i  (cmd_r_en_i),
    .cmd_accept_o(cmd_accept_o),
    .s_valid_o   (s_valid_o),
    .s_issue_o   (s_issue_o),
    .r_valid_o   (r_valid_o),
    .r_issue_o   (r_issue_o),
    .e_valid_o   (e_valid_o),
    .err_valid_o (err_valid_o)
);
