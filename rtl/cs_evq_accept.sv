// Acceptance checks of the four input streams: index ranges, the ece range,
// timestamp regression, and the first-hop marks that a send carries.
module cs_evq_accept
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT,
    parameter type send_req_t = cs_send_req_t,
    parameter type fb_in_t = cs_fb_in_t,
    parameter type rx_pkt_t = cs_rx_pkt_t,
    parameter type egress_obs_t = cs_egress_obs_t
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the mark floor is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cs_param_t params_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic send_valid_i,
    input logic fb_valid_i,
    input logic rx_valid_i,
    input logic egr_valid_i,
    // Fields the checks do not read go to the queues directly.
    /* verilator lint_off UNUSEDSIGNAL */
    input send_req_t send_req_i,
    input fb_in_t fb_in_i,
    input rx_pkt_t rx_pkt_i,
    input egress_obs_t egr_obs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark_i,
    input logic [NUM_PORT_MAX-1:0][T_W-1:0] port_mark_t_i,
    output cs_mark_vec_t send_marks_o,
    output cs_status_e send_status_o,
    output logic fb_discard_o,
    output logic rx_discard_o,
    output logic egr_discard_o,
    output logic [3:0] err_valid_o,
    output cs_err_t [3:0] err_o
);

  logic [T_W-1:0] send_last_t_q;
  logic [T_W-1:0] fb_last_t_q;
  logic [T_W-1:0] rx_last_t_q;
  logic [T_W-1:0] egr_last_t_q;

  logic send_ctx_bad;
  logic send_flow_bad;
  logic send_regress;
  logic fb_range_bad;
  logic fb_ece_bad;
  logic fb_regress;
  logic rx_range_bad;
  logic rx_regress;
  logic egr_range_bad;
  logic egr_regress;

  assign send_ctx_bad = 32'(send_req_i.ctx) >= CFG.num_ctx;
  assign send_flow_bad = 32'(send_req_i.flow) >= CFG.num_flow;
  assign send_regress = send_req_i.t_ns < send_last_t_q;

  assign fb_range_bad = 32'(fb_in_i.ctx) >= CFG.num_ctx;
  assign fb_ece_bad = 32'(fb_in_i.ece) > ECE_MAX;
  assign fb_regress = fb_in_i.t_ns < fb_last_t_q;

  assign rx_range_bad = 32'(rx_pkt_i.ctx) >= CFG.num_ctx;
  assign rx_regress = rx_pkt_i.t_ns < rx_last_t_q;

  assign egr_range_bad = 32'(egr_obs_i.port) >= CFG.num_port;
  assign egr_regress = egr_obs_i.t_ns < egr_last_t_q;

  // The last accepted time of a stream is the largest one seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_last_t_q <= '0;
      fb_last_t_q   <= '0;
      rx_last_t_q   <= '0;
      egr_last_t_q  <= '0;
    end else begin
      if (send_valid_i && !send_regress) send_last_t_q <= send_req_i.t_ns;
      if (fb_valid_i && !fb_regress) fb_last_t_q <= fb_in_i.t_ns;
      if (rx_valid_i && !rx_regress) rx_last_t_q <= rx_pkt_i.t_ns;
      if (egr_valid_i && !egr_regress) egr_last_t_q <= egr_obs_i.t_ns;
    end
  end

  // First-hop marks as they stand at acceptance. The sum is taken from the
  // registered mark times, so only the compare follows the input.
  logic [T_W:0] mark_expiry[NUM_PORT_MAX];

  always_comb begin
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      mark_expiry[p] = {1'b0, port_mark_t_i[p]} + (T_W + 1)'(params_i.fb_floor);
      if (p < int'(CFG.num_port) && {1'b0, send_req_i.t_ns} <= mark_expiry[p]) begin
        send_marks_o[p] = port_mark_i[p];
      end else begin
        send_marks_o[p] = '0;
      end
    end
  end


  always_comb begin
    if (send_ctx_bad || send_flow_bad) begin
      send_status_o = ST_RANGE;
    end else if (send_regress) begin
      send_status_o = ST_REGRESS;
    end else begin
      send_status_o = ST_OK;
    end
  end

  assign fb_discard_o  = fb_valid_i && (fb_range_bad || fb_ece_bad || fb_regress);
  assign rx_discard_o  = rx_valid_i && (rx_range_bad || rx_regress);
  assign egr_discard_o = egr_valid_i && (egr_range_bad || egr_regress);

  // Error records, one per stream, a cycle after acceptance
  cs_err_t [3:0] err_d;
  logic    [3:0] err_valid_d;

  always_comb begin
    err_d = '0;
    err_valid_d = '0;

    err_d[int'(SRC_SEND)].source = SRC_SEND;
    err_d[int'(SRC_SEND)].t_ns = send_req_i.t_ns;
    err_valid_d[int'(SRC_SEND)] = send_valid_i && (send_status_o != ST_OK);
    if (send_ctx_bad) begin
      err_d[int'(SRC_SEND)].cause = ERR_RANGE;
      err_d[int'(SRC_SEND)].index = FLOW_W'(send_req_i.ctx);
    end else if (send_flow_bad) begin
      err_d[int'(SRC_SEND)].cause = ERR_RANGE;
      err_d[int'(SRC_SEND)].index = send_req_i.flow;
    end else begin
      err_d[int'(SRC_SEND)].cause = ERR_REGRESS;
      err_d[int'(SRC_SEND)].index = FLOW_W'(send_req_i.ctx);
    end

    err_d[int'(SRC_FB)].source = SRC_FB;
    err_d[int'(SRC_FB)].t_ns   = fb_in_i.t_ns;
    err_d[int'(SRC_FB)].index  = FLOW_W'(fb_in_i.ctx);
    err_valid_d[int'(SRC_FB)]  = fb_discard_o;
    if (fb_range_bad) begin
      err_d[int'(SRC_FB)].cause = ERR_RANGE;
    end else if (fb_ece_bad) begin
      err_d[int'(SRC_FB)].cause = ERR_ECE_RANGE;
    end else begin
      err_d[int'(SRC_FB)].cause = ERR_REGRESS;
    end

    err_d[int'(SRC_RX)].source = SRC_RX;
    err_d[int'(SRC_RX)].t_ns = rx_pkt_i.t_ns;
    err_d[int'(SRC_RX)].index = FLOW_W'(rx_pkt_i.ctx);
    err_d[int'(SRC_RX)].cause = rx_range_bad ? ERR_RANGE : ERR_REGRESS;
    err_valid_d[int'(SRC_RX)] = rx_discard_o;

    err_d[int'(SRC_EGRESS)].source = SRC_EGRESS;
    err_d[int'(SRC_EGRESS)].t_ns = egr_obs_i.t_ns;
    err_d[int'(SRC_EGRESS)].index = FLOW_W'(egr_obs_i.port);
    err_d[int'(SRC_EGRESS)].cause = egr_range_bad ? ERR_RANGE : ERR_REGRESS;
    err_valid_d[int'(SRC_EGRESS)] = egr_discard_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= '0;
    end else begin
      err_valid_o <= err_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    err_o <= err_d;
  end

endmodule
