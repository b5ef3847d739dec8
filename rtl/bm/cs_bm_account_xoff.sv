// XOFF state of every lossless input and priority in the PFC mode. A pair
// goes to XOFF when it uses headroom or passes one of its shared thresholds,
// and back to XON once every level has fallen below its threshold less the
// hysteresis.
module cs_bm_account_xoff
  import cs_bm_pkg::*;
  import cs_bm_account_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,

    // Only the thresholds and levels are read here, and only the counters of
    // the configured inputs and priorities.
    /* verilator lint_off UNUSEDSIGNAL */
    input cs_bm_conf_t conf_i,
    input cs_bm_occ_t  occ_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned NUM_PRIO = CFG.num_prio;

  sum_t                                       xon_input_level_q;
  sum_t                                       xon_pool_level_q;
  logic                                       pool_on;
  logic                                       pool_off;
  logic [    NUM_INPUT-1:0]                   input_off;
  logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_q;

  // Level changes reach the XON compare a cycle late, which no rule can see.
  always_ff @(posedge clk_i) begin
    xon_input_level_q <= widen(conf_i.t_h_n) - widen(conf_i.hyst_input);
    xon_pool_level_q  <= widen(conf_i.t_h) - widen(conf_i.hyst_pool);
  end

  assign pool_on  = (occ_i.pool_use >= conf_i.t_h);
  assign pool_off = (widen(occ_i.pool_use) <= xon_pool_level_q);

  for (genvar i = 0; i < NUM_INPUT; i++) begin : g_input_off
    assign input_off[i] = (widen(occ_i.input_shared[i]) <= xon_input_level_q);
  end

  // XOFF wins where both conditions hold (at hysteresis 0), so the state never
  // toggles from one cycle to the next on a level that stands still.
  for (genvar i = 0; i < NUM_INPUT_MAX; i++) begin : g_xoff_input
    for (genvar p = 0; p < NUM_PRIO_MAX; p++) begin : g_xoff_prio
      if (i < NUM_INPUT && p < NUM_PRIO) begin : g_used
        logic active;
        logic headroom_empty;
        logic on;
        logic off;

        // A packet can go to headroom with no other term true (the pool just
        // under T_H and the packet larger than the room left), so headroom use
        // raises XOFF by itself.
        assign active = !conf_i.credit_mode[i] && conf_i.lossless[i][p];
        assign headroom_empty = (occ_i.headroom_use[i][p] == '0);
        assign on = !headroom_empty || (occ_i.shared_use[i][p] >= conf_i.xoff[i][p])
            || (occ_i.input_shared[i] >= conf_i.t_h_n) || pool_on;
        assign off = headroom_empty && (occ_i.shared_use[i][p] <= conf_i.xon[i][p]) && input_off[i]
            && pool_off;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            xoff_q[i][p] <= 1'b0;
          end else if (soft_reset_i) begin
            xoff_q[i][p] <= 1'b0;
          end else begin
            xoff_q[i][p] <= active && (on || (xoff_q[i][p] && !off));
          end
        end
      end else begin : g_unused
        assign xoff_q[i][p] = 1'b0;
      end
    end
  end

  assign xoff_o = xoff_q;

endmodule
