// Arrival registers and acceptance checks of the four input streams. Every
// transfer is registered as it arrives, and its index ranges, the ece range,
// the timestamp regression and the first-hop marks of a send are formed from
// that register in the next cycle (the check cycle). The marks still sample
// the ports as they stood at acceptance, because every port's mark and its
// time are registered in the acceptance cycle beside the transfer.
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
    input send_req_t send_req_i,
    input fb_in_t fb_in_i,
    input rx_pkt_t rx_pkt_i,
    input egress_obs_t egr_obs_i,
    input logic [NUM_PORT_MAX-1:0][ECN_W-1:0] port_mark_i,
    input logic [NUM_PORT_MAX-1:0][T_W-1:0] port_mark_t_i,
    output logic send_valid_o,
    output send_req_t send_req_o,
    output cs_mark_vec_t send_marks_o,
    output cs_status_e send_status_o,
    output logic fb_valid_o,
    output fb_in_t fb_in_o,
    output logic fb_discard_o,
    output logic rx_valid_o,
    output rx_pkt_t rx_pkt_o,
    output logic rx_discard_o,
    output logic egr_valid_o,
    output egress_obs_t egr_obs_o,
    output logic egr_discard_o,
    output logic [3:0] err_valid_o,
    output cs_err_t [3:0] err_o
);

  // ---------------------------------------------------------------------------
  // Arrival registers
  // ---------------------------------------------------------------------------

  logic        send_valid_q;
  logic        fb_valid_q;
  logic        rx_valid_q;
  logic        egr_valid_q;
  send_req_t   send_req_q;
  fb_in_t      fb_in_q;
  rx_pkt_t     rx_pkt_q;
  egress_obs_t egr_obs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      fb_valid_q   <= 1'b0;
      rx_valid_q   <= 1'b0;
      egr_valid_q  <= 1'b0;
    end else begin
      send_valid_q <= send_valid_i;
      fb_valid_q   <= fb_valid_i;
      rx_valid_q   <= rx_valid_i;
      egr_valid_q  <= egr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_valid_i) send_req_q <= send_req_i;
    if (fb_valid_i) fb_in_q <= fb_in_i;
    if (rx_valid_i) rx_pkt_q <= rx_pkt_i;
    if (egr_valid_i) egr_obs_q <= egr_obs_i;
  end

  assign send_valid_o = send_valid_q;
  assign fb_valid_o   = fb_valid_q;
  assign rx_valid_o   = rx_valid_q;
  assign egr_valid_o  = egr_valid_q;
  assign send_req_o   = send_req_q;
  assign fb_in_o      = fb_in_q;
  assign rx_pkt_o     = rx_pkt_q;
  assign egr_obs_o    = egr_obs_q;

  // ---------------------------------------------------------------------------
  // Port marks at acceptance
  // ---------------------------------------------------------------------------

  // The copy of fb_floor is loaded every cycle. A send accepted in the first
  // cycle after a parameter swap is checked one cycle later, when the copy
  // already holds the new value.
  logic [NUM_PORT_MAX-1:0][  T_W-1:0] mark_t_q;
  logic [NUM_PORT_MAX-1:0][ECN_W-1:0] mark_q;
  logic [         T_W-1:0]            fb_floor_q;

  always_ff @(posedge clk_i) begin
    mark_t_q   <= port_mark_t_i;
    mark_q     <= port_mark_i;
    fb_floor_q <= T_W'(params_i.fb_floor);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic [T_W-1:0] send_last_t_q;
  logic [T_W-1:0] fb_last_t_q;
  logic [T_W-1:0] rx_last_t_q;
  logic [T_W-1:0] egr_last_t_q;

  logic           send_ctx_bad;
  logic           send_flow_bad;
  logic           send_regress;
  logic           fb_range_bad;
  logic           fb_ece_bad;
  logic           fb_regress;
  logic           rx_range_bad;
  logic           rx_regress;
  logic           egr_range_bad;
  logic           egr_regress;

  assign send_ctx_bad = 32'(send_req_q.ctx) >= CFG.num_ctx;
  assign send_flow_bad = 32'(send_req_q.flow) >= CFG.num_flow;
  assign send_regress = cs_t_less(send_req_q.t_ns, send_last_t_q);

  assign fb_range_bad = 32'(fb_in_q.ctx) >= CFG.num_ctx;
  assign fb_ece_bad = 32'(fb_in_q.ece) > ECE_MAX;
  assign fb_regress = cs_t_less(fb_in_q.t_ns, fb_last_t_q);

  assign rx_range_bad = 32'(rx_pkt_q.ctx) >= CFG.num_ctx;
  assign rx_regress = cs_t_less(rx_pkt_q.t_ns, rx_last_t_q);

  assign egr_range_bad = 32'(egr_obs_q.port) >= CFG.num_port;
  assign egr_regress = cs_t_less(egr_obs_q.t_ns, egr_last_t_q);

  // The last accepted time of a stream is the largest one seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_last_t_q <= '0;
      fb_last_t_q   <= '0;
      rx_last_t_q   <= '0;
      egr_last_t_q  <= '0;
    end else begin
      if (send_valid_q && !send_regress) send_last_t_q <= send_req_q.t_ns;
      if (fb_valid_q && !fb_regress) fb_last_t_q <= fb_in_q.t_ns;
      if (rx_valid_q && !rx_regress) rx_last_t_q <= rx_pkt_q.t_ns;
      if (egr_valid_q && !egr_regress) egr_last_t_q <= egr_obs_q.t_ns;
    end
  end

  // First-hop marks: t_ns <= port_mark_t + fb_floor
  logic [NUM_PORT_MAX-1:0][T_W:0] expiry;

  always_comb begin
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      expiry[p] = cs_t_add(mark_t_q[p], fb_floor_q);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORT_MAX; p++) begin
      if (p < int'(CFG.num_port) && (expiry[p][T_W] || !cs_t_less(
              expiry[p][T_W-1:0], send_req_q.t_ns
          ))) begin
        send_marks_o[p] = mark_q[p];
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

  assign fb_discard_o  = fb_valid_q && (fb_range_bad || fb_ece_bad || fb_regress);
  assign rx_discard_o  = rx_valid_q && (rx_range_bad || rx_regress);
  assign egr_discard_o = egr_valid_q && (egr_range_bad || egr_regress);

  // Error records, one per stream, in the check cycle
  always_comb begin
    err_o = '0;
    err_valid_o = '0;

    err_o[int'(SRC_SEND)].source = SRC_SEND;
    err_o[int'(SRC_SEND)].t_ns = send_req_q.t_ns;
    err_valid_o[int'(SRC_SEND)] = send_valid_q && (send_ctx_bad || send_flow_bad || send_regress);
    if (send_ctx_bad) begin
      err_o[int'(SRC_SEND)].cause = ERR_RANGE;
      err_o[int'(SRC_SEND)].index = FLOW_W'(send_req_q.ctx);
    end else if (send_flow_bad) begin
      err_o[int'(SRC_SEND)].cause = ERR_RANGE;
      err_o[int'(SRC_SEND)].index = send_req_q.flow;
    end else begin
      err_o[int'(SRC_SEND)].cause = ERR_REGRESS;
      err_o[int'(SRC_SEND)].index = FLOW_W'(send_req_q.ctx);
    end

    err_o[int'(SRC_FB)].source = SRC_FB;
    err_o[int'(SRC_FB)].t_ns   = fb_in_q.t_ns;
    err_o[int'(SRC_FB)].index  = FLOW_W'(fb_in_q.ctx);
    err_valid_o[int'(SRC_FB)]  = fb_discard_o;
    if (fb_range_bad) begin
      err_o[int'(SRC_FB)].cause = ERR_RANGE;
    end else if (fb_ece_bad) begin
      err_o[int'(SRC_FB)].cause = ERR_ECE_RANGE;
    end else begin
      err_o[int'(SRC_FB)].cause = ERR_REGRESS;
    end

    err_o[int'(SRC_RX)].source = SRC_RX;
    err_o[int'(SRC_RX)].t_ns = rx_pkt_q.t_ns;
    err_o[int'(SRC_RX)].index = FLOW_W'(rx_pkt_q.ctx);
    err_o[int'(SRC_RX)].cause = rx_range_bad ? ERR_RANGE : ERR_REGRESS;
    err_valid_o[int'(SRC_RX)] = rx_discard_o;

    err_o[int'(SRC_EGRESS)].source = SRC_EGRESS;
    err_o[int'(SRC_EGRESS)].t_ns = egr_obs_q.t_ns;
    err_o[int'(SRC_EGRESS)].index = FLOW_W'(egr_obs_q.port);
    err_o[int'(SRC_EGRESS)].cause = egr_range_bad ? ERR_RANGE : ERR_REGRESS;
    err_valid_o[int'(SRC_EGRESS)] = egr_discard_o;
  end

  // Assertions
`ifndef SYNTHESIS
  regress_compare_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_valid_q |-> send_regress == (send_req_q.t_ns < send_last_t_q))
  else $error("time compare differs from its plain form");

  for (genvar p = 0; p < NUM_PORT_MAX; p++) begin : g_mark_checks
    mark_plain_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_valid_q && p < int'(CFG.num_port) |-> send_marks_o[p] == (({1'b0, send_req_q.t_ns}
        <= {1'b0, mark_t_q[p]} + (T_W + 1)'(fb_floor_q)) ? mark_q[p] : '0))
    else $error("mark of port %0d differs from its plain form", p);
  end
`endif

endmodule
