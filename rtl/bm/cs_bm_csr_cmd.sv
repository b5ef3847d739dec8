// Commands, CMD_STATUS, the soft reset pulse and init_done.
//
// init_done is low for INIT_CYCLES cycles after reset, and in the cycle of
// each soft_reset pulse and the INIT_CYCLES cycles after it. A command is
// taken only while init_done is high and no command is busy. CONFIG_APPLY
// completes when the configuration walk reports back, SOFT_RESET when
// init_done rises again, and any other code at once with BST_BAD_CMD.
module cs_bm_csr_cmd
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    localparam int unsigned NUM_CHECK = 6
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // CMD write
    input  logic                          cmd_write_i,
    input  cs_bm_cmd_e                    cmd_i,
    // CONFIG_APPLY
    output logic                          apply_start_o,
    input  logic                          apply_done_i,
    input  logic          [NUM_CHECK-1:0] apply_checks_i,
    // Soft reset and init
    output logic                          soft_reset_o,
    output logic                          init_done_o,
    // CMD_STATUS
    output logic                          busy_o,
    output cs_bm_status_e                 status_o,
    output logic          [NUM_CHECK-1:0] checks_o
);

  localparam int unsigned INIT_CYCLES = (CFG.free_delay > CFG.num_input + 4) ?
      CFG.free_delay : CFG.num_input + 4;
  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 2);

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_APPLY,
    CMD_SOFT_RESET
  } cmd_state_e;

  cmd_state_e                    state_q;
  logic          [   INIT_W-1:0] init_count_q;
  logic                          init_done_q;
  logic                          soft_reset_q;
  logic                          apply_start_q;
  cs_bm_status_e                 status_q;
  logic          [NUM_CHECK-1:0] checks_q;
  logic                          accept;
  logic          [   INIT_W-1:0] init_count_next;

  function automatic cs_bm_status_e lowest_check(logic [NUM_CHECK-1:0] checks);
    cs_bm_status_e status;
    status = BST_OK;
    for (int b = NUM_CHECK - 1; b >= 0; b--) begin
      if (checks[b]) begin
        status = cs_bm_status_e'(b + 1);
      end
    end
    return status;
  endfunction

  assign accept = cmd_write_i && init_done_q && state_q == CMD_IDLE;

  // Init counter: the soft reset pulse cycle and INIT_CYCLES more
  always_comb begin
    if (accept && cmd_i == BCMD_SOFT_RESET) begin
      init_count_next = INIT_W'(INIT_CYCLES + 1);
    end else if (init_count_q != '0) begin
      init_count_next = init_count_q - 1'b1;
    end else begin
      init_count_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= INIT_W'(INIT_CYCLES);
      init_done_q  <= 1'b0;
    end else begin
      init_count_q <= init_count_next;
      init_done_q  <= init_count_next == '0;
    end
  end

  // Command sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CMD_IDLE;
      soft_reset_q  <= 1'b0;
      apply_start_q <= 1'b0;
      status_q      <= BST_OK;
      checks_q      <= '0;
    end else begin
      soft_reset_q  <= 1'b0;
      apply_start_q <= 1'b0;
      case (state_q)
        CMD_IDLE: begin
          if (accept) begin
            checks_q <= '0;
            case (cmd_i)
              BCMD_CONFIG_APPLY: begin
                state_q       <= CMD_APPLY;
                apply_start_q <= 1'b1;
              end
              BCMD_SOFT_RESET: begin
                state_q      <= CMD_SOFT_RESET;
                soft_reset_q <= 1'b1;
              end
              default: begin
                status_q <= BST_BAD_CMD;
              end
            endcase
          end
        end
        CMD_APPLY: begin
          if (apply_done_i) begin
            state_q  <= CMD_IDLE;
            status_q <= lowest_check(apply_checks_i);
            checks_q <= apply_checks_i;
          end
        end
        default: begin
          if (init_count_next == '0) begin
            state_q  <= CMD_IDLE;
            status_q <= BST_OK;
          end
        end
      endcase
    end
  end

  assign apply_start_o = apply_start_q;
  assign soft_reset_o  = soft_reset_q;
  assign init_done_o   = init_done_q;
  assign busy_o        = state_q != CMD_IDLE;
  assign status_o      = status_q;
  assign checks_o      = checks_q;

  // Assertions
`ifndef SYNTHESIS
  if (INIT_CYCLES + 1 > 64) begin : g_init_check
    $error("cs_bm_csr_cmd: init_done would stay low longer than 64 cycles");
  end

  soft_reset_lowers_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_reset_o |-> !init_done_o)
  else $error("soft reset pulse while init_done is high");

  soft_reset_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_reset_o |=> !soft_reset_o)
  else $error("soft reset pulse longer than one cycle");

  init_low_after_soft_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_reset_o |=> !init_done_o [* INIT_CYCLES] ##1 init_done_o)
  else $error("init_done not low for exactly INIT_CYCLES cycles after the soft reset pulse");

  soft_reset_done_with_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == CMD_SOFT_RESET && init_count_next == '0 |=> init_done_o && !busy_o)
  else $error("SOFT_RESET not completed as init_done rose");

  apply_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_done_i |-> state_q == CMD_APPLY)
  else $error("CONFIG_APPLY result without a CONFIG_APPLY running");
`endif

endmodule
