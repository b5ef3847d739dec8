// Untimed reference model of the congestion-control engine
package cs_model_pkg;

  import cs_pkg::*;

  `include "cs_model_recip.svh"

  // Egress port: mark, estimator window, estimate and published code
  typedef struct packed {
    logic [ECN_W-1:0]  mark;
    logic [T_W-1:0]    mark_t;
    logic              open;
    logic              busy;
    logic [31:0]       fill;
    logic signed [35:0] balance;
    logic [T_W-1:0]    start;
    logic [T_W-1:0]    fold;
    logic [DRAIN_W-1:0] bytes;
    logic [39:0]       est;
    logic              est_valid;
    logic [CAP_W-1:0]  code;
  } cs_model_port_t;

  class cs_model;

    cs_cfg_t cfg;

    // Architectural state
    cs_srow_t srows[];
    cs_frow_t frows[];
    cs_rrow_t rrows[];
    cs_model_port_t ports[NUM_PORT_MAX];
    cs_param_t active;
    cs_derived_t derived;
    logic [NUM_PORT_MAX-1:0] mark_en;
    logic [NUM_PORT_MAX-1:0] stamp_en;

    // Last accepted timestamp of each channel, and the newest issued to the S lane
    logic [T_W-1:0] last_t_send;
    logic [T_W-1:0] last_t_fb;
    logic [T_W-1:0] last_t_rx;
    logic [T_W-1:0] last_t_egress;
    logic [T_W-1:0] newest_t_slane;

    // Epoch stamp counter and the next flow row an open visits
    logic [STAMP_W-1:0] stamp_now;
    int unsigned visit_flow;

    // Uncorrectable words waiting in each row, repaired by the next read
    logic [SROW_WORDS-1:0] send_bad[];
    logic [FROW_WORDS-1:0] flow_bad[];
    logic [RROW_WORDS-1:0] recv_bad[];
    logic [SROW_WORDS-1:0] send_sbe[];
    logic [FROW_WORDS-1:0] flow_sbe[];
    logic [RROW_WORDS-1:0] recv_sbe[];

    // Errors
    int unsigned err_count[NUM_SOURCE][16];
    int unsigned sbe_count[3];
    int unsigned dbe_count[3];
    cs_err_t err_q[$];

    // Operands of the last wait and the last ece, for the real-arithmetic checks
    real last_wait_exact_ns;
    real last_ece_exact;

    extern function new(cs_cfg_t cfg);
    extern function void reset();

    // Lanes
    extern function cs_send_rsp_t send(cs_send_req_t req, cs_mark_vec_t port_mark,
                                       logic [NUM_PORT_MAX-1:0][T_W-1:0] port_mark_t);
    extern function void fb_in(cs_fb_in_t fb);
    extern function bit rx_pkt(cs_rx_pkt_t pkt, output cs_fb_out_t fb);
    extern function bit egress(cs_egress_obs_t obs, output cs_egress_rsp_t rsp);
    extern function void port_mark(int unsigned port, output logic [ECN_W-1:0] mark,
                                   output logic [T_W-1:0] t_ns);

    // Registers and commands
    extern function void set_enables(logic [NUM_PORT_MAX-1:0] mark_en,
                                     logic [NUM_PORT_MAX-1:0] stamp_en);
    extern function cs_cmd_status_e ctx_open(int unsigned ctx, cs_mode_e mode, int unsigned port,
                                             logic [RATE_INT_W-1:0] rate);
    extern function cs_cmd_status_e ctx_close(int unsigned ctx);
    extern function cs_cmd_status_e flow_join(int unsigned ctx, int unsigned flow);
    extern function cs_cmd_status_e ctx_read(int unsigned ctx, output cs_s_done_t s,
                                             output cs_r_done_t r);
    extern function cs_cmd_status_e param_load(cs_param_t staged, output logic [15:0] violations);

    // Observation
    function cs_srow_t srow(int unsigned ctx);
      return srows[ctx];
    endfunction

    function cs_frow_t frow(int unsigned flow);
      return frows[flow];
    endfunction

    function cs_rrow_t rrow(int unsigned ctx);
      return rrows[ctx];
    endfunction

    // RAM errors
    extern function void corrupt_send(int unsigned ctx, logic [SROW_WORDS-1:0] dbe_words,
                                      logic [SROW_WORDS-1:0] sbe_words = '0);
    extern function void corrupt_flow(int unsigned flow, logic [FROW_WORDS-1:0] dbe_words,
                                      logic [FROW_WORDS-1:0] sbe_words = '0);
    extern function void corrupt_recv(int unsigned ctx, logic [RROW_WORDS-1:0] dbe_words,
                                      logic [RROW_WORDS-1:0] sbe_words = '0);
    extern function cs_srow_t s_read(int unsigned ctx, output cs_s_mem_t mem);
    extern function cs_srow_t s_hold(int unsigned ctx, output cs_s_mem_t mem, input bit scrub = 0);
    extern function void visit(int unsigned ctx, cs_epoch_t epoch, inout cs_s_mem_t mem);
    extern function cs_frow_t f_read(int unsigned flow, inout cs_s_mem_t mem);
    extern function void scrub_send(int unsigned ctx, int unsigned flow);
    extern function void scrub_recv(int unsigned ctx);

    // Pacer
    extern function logic [VT_W-1:0] v_increment(logic [RATE_W-1:0] r_in,
                                                 logic [T_W-1:0] dt_send);
    extern function logic [VT_W-1:0] v_burst(logic [RATE_W-1:0] r_in,
                                             logic [BYTES_W-1:0] bytes);
    extern static function logic [64:0] wait_ns(logic [VT_W-1:0] lead,
                                                logic [RATE_W-1:0] rate);
    extern static function bit ahead(logic [VT_EXT_W-1:0] finish, logic [VT_EXT_W-1:0] vt);

    // Rate law
    extern static function logic [43:0] secs(logic [T_W-1:0] ns);
    extern static function logic [T_W-1:0] age_of(logic [T_W-1:0] t_now,
                                                  logic [T_W-1:0] t_then);
    extern function void control_step(inout cs_srow_t row, input logic [T_W-1:0] t,
                                      input logic [T_W-1:0] t_ctrl_before,
                                      input logic [RATE_W-1:0] r_in);
    extern function void rate_timed(inout cs_srow_t row, input logic [T_W-1:0] t,
                                    input bit is_send, input logic [ECN_W-1:0] mark,
                                    input logic [ECE_IN_W-1:0] ece,
                                    input logic [CAP_W-1:0] cap8,
                                    output logic [RATE_W-1:0] r_in,
                                    output logic [T_W-1:0] dt_send, output bit advance);
    extern function void raise_slane(cs_s_mem_t mem, cs_cause_e other, cs_source_e source,
                                     int unsigned ctx, int unsigned flow,
                                     logic [T_W-1:0] t_ns);

    // R lane
    extern function logic [ECE_W-1:0] rx_mean(logic [INTEG_W-1:0] integ, logic [40:0] elapsed);
    extern function logic [WIN_W-1:0] rx_resize(logic [WIN_W-1:0] win, logic [40:0] elapsed,
                                                logic [RX_BYTES_W-1:0] bytes);
    extern function logic [WIN_W-1:0] clamp_win(logic [WIN_W-1:0] win);
    extern function cs_rrow_t rx_read(int unsigned ctx, logic [T_W-1:0] t_ns, output bit fresh);
    extern function void rx_open(int unsigned ctx);
    extern function void rx_close(int unsigned ctx);
    extern function cs_r_done_t rx_read_cmd(int unsigned ctx);

    // Shared steps
    extern function void raise(cs_cause_e cause, cs_source_e source, int unsigned index,
                               logic [T_W-1:0] t_ns);
    extern static function cs_derived_t derive(cs_param_t p);
    extern static function logic [15:0] check_param(cs_param_t p);
    extern static function logic [63:0] cap_decode(logic [CAP_W-1:0] code);
    extern static function logic [39:0] drain_rate(logic [DRAIN_W-1:0] delta,
                                                   logic [39:0] length);
    extern static function logic [CAP_W-1:0] cap_encode(logic [39:0] est);
    extern function void port_count(int unsigned port, logic [QUEUED_W-1:0] queued);
    extern function void port_reopen(int unsigned port, cs_egress_obs_t obs);

  endclass

  `include "cs_model_ctrl.svh"
  `include "cs_model_mem.svh"
  `include "cs_model_send.svh"
  `include "cs_model_recv.svh"
  `include "cs_model_egress.svh"

endpackage
