// Command sequencer: one command at a time from the CMD write to its status.
//
// The arguments are latched with the command, which waits for the init sweep
// and then checks its indices and mode against CFG. Context commands go to
// cs_evq as one request for one or both lanes and finish when every lane
// involved has answered. PARAM_LOAD runs the checker, quiesces the block and
// commits the staged set in the cycle of the acknowledge, and ERR_POP is
// served by the log.
module cs_csr_cmd
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) (
    input  logic                            clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            init_done_i,
    // CMD write and the argument registers
    input  logic                            write_i,
    input  logic           [           3:0] code_i,
    input  logic           [     CTX_W-1:0] ctx_i,
    input  logic           [    FLOW_W-1:0] flow_i,
    input  logic           [    PORT_W-1:0] port_i,
    input  logic           [           1:0] mode_i,
    input  logic           [RATE_INT_W-1:0] rate_i,
    // CMD_STATUS and STATUS
    output logic                            busy_o,
    output logic                            param_busy_o,
    output logic                            overrun_o,
    output cs_cmd_status_e                  status_o,
    output logic           [          15:0] violations_o,
    // Lane requests and completion
    output logic                            cmd_valid_o,
    output logic                            cmd_s_en_o,
    output cs_s_issue_t                     cmd_s_o,
    output logic                            cmd_r_en_o,
    output cs_r_issue_t                     cmd_r_o,
    input  logic                            cmd_accept_i,
    input  logic                            s_done_valid_i,
    input  cs_s_done_t                      s_done_i,
    input  logic                            r_done_valid_i,
    input  cs_r_done_t                      r_done_i,
    // CTX_READ results
    output cs_s_done_t                      read_s_o,
    output logic           [     ECE_W-1:0] read_rx_ece_o,
    // PARAM_LOAD
    output logic                            check_start_o,
    input  logic                            check_done_i,
    input  logic           [          15:0] violations_i,
    output logic                            quiesce_req_o,
    input  logic                            quiesce_ack_i,
    output logic                            commit_o,
    // ERR_POP
    output logic                            pop_o,
    input  logic                            pop_done_i,
    input  logic                            pop_empty_i
);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_DECODE,
    STATE_LANE,
    STATE_CHECK,
    STATE_QUIESCE,
    STATE_POP
  } state_e;

  localparam logic [CTX_W:0] NUM_CTX = (CTX_W + 1)'(CFG.num_ctx);
  localparam logic [FLOW_W:0] NUM_FLOW = (FLOW_W + 1)'(CFG.num_flow);
  localparam logic [PORT_W:0] NUM_PORT = (PORT_W + 1)'(CFG.num_port);
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  state_e                          state_q;
  logic           [           3:0] code_q;
  logic           [     CTX_W-1:0] ctx_q;
  logic           [    FLOW_W-1:0] flow_q;
  logic           [    PORT_W-1:0] port_q;
  logic           [           1:0] mode_q;
  logic           [RATE_INT_W-1:0] rate_q;
  logic                            overrun_q;
  cs_cmd_status_e                  status_q;
  logic           [          15:0] violations_q;
  logic                            s_en_q;
  logic                            r_en_q;
  logic                            accepted_q;
  logic                            s_wait_q;
  logic                            r_wait_q;
  cs_cmd_status_e                  s_status_q;
  cs_cmd_status_e                  r_status_q;
  cs_s_done_t                      read_s_q;
  logic           [     ECE_W-1:0] read_rx_ece_q;
  logic                            ctx_bad;
  logic                            flow_bad;
  logic                            port_bad;
  logic                            lane_done;
  cs_sop_e                         s_op;
  cs_rop_e                         r_op;

  // Decode checks
  assign ctx_bad   = {1'b0, ctx_q} >= NUM_CTX;
  assign flow_bad  = {1'b0, flow_q} >= NUM_FLOW;
  assign port_bad  = {1'b0, port_q} >= NUM_PORT;
  assign lane_done = accepted_q && !s_wait_q && !r_wait_q;

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= STATE_IDLE;
      code_q       <= '0;
      ctx_q        <= '0;
      flow_q       <= '0;
      port_q       <= '0;
      mode_q       <= '0;
      rate_q       <= '0;
      overrun_q    <= 1'b0;
      status_q     <= CST_OK;
      violations_q <= '0;
      s_en_q       <= 1'b0;
      r_en_q       <= 1'b0;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          if (write_i) begin
            state_q      <= STATE_DECODE;
            code_q       <= code_i;
            ctx_q        <= ctx_i;
            flow_q       <= flow_i;
            port_q       <= port_i;
            mode_q       <= mode_i;
            rate_q       <= rate_i;
            overrun_q    <= 1'b0;
            status_q     <= CST_OK;
            violations_q <= '0;
          end
        end

        STATE_DECODE: begin
          if (init_done_i) begin
            unique case (code_q)
              CMD_CTX_OPEN: begin
                if (ctx_bad || port_bad) begin
                  state_q  <= STATE_IDLE;
                  status_q <= CST_BAD_INDEX;
                end else if (mode_q == MODE_RESERVED) begin
                  state_q  <= STATE_IDLE;
                  status_q <= CST_BAD_MODE;
                end else begin
                  state_q <= STATE_LANE;
                  s_en_q  <= 1'b1;
                  r_en_q  <= 1'b1;
                end
              end
              CMD_CTX_CLOSE, CMD_CTX_READ: begin
                if (ctx_bad) begin
                  state_q  <= STATE_IDLE;
                  status_q <= CST_BAD_INDEX;
                end else begin
                  state_q <= STATE_LANE;
                  s_en_q  <= 1'b1;
                  r_en_q  <= 1'b1;
                end
              end
              CMD_FLOW_JOIN: begin
                if (ctx_bad || flow_bad) begin
                  state_q  <= STATE_IDLE;
                  status_q <= CST_BAD_INDEX;
                end else begin
                  state_q <= STATE_LANE;
                  s_en_q  <= 1'b1;
                  r_en_q  <= 1'b0;
                end
              end
              CMD_PARAM_LOAD: state_q <= STATE_CHECK;
              CMD_ERR_POP: state_q <= STATE_POP;
              default: begin
                state_q  <= STATE_IDLE;
                status_q <= CST_BAD_CMD;
              end
            endcase
          end
        end

        STATE_LANE: begin
          if (lane_done) begin
            state_q  <= STATE_IDLE;
            status_q <= (s_status_q != CST_OK) ? s_status_q : r_status_q;
          end
        end

        STATE_CHECK: begin
          if (check_done_i) begin
            violations_q <= violations_i;
            if (violations_i != '0) begin
              state_q  <= STATE_IDLE;
              status_q <= CST_PARAM;
            end else begin
              state_q <= STATE_QUIESCE;
            end
          end
        end

        STATE_QUIESCE: begin
          if (quiesce_ack_i) begin
            state_q <= STATE_IDLE;
          end
        end

        STATE_POP: begin
          if (pop_done_i) begin
            state_q  <= STATE_IDLE;
            status_q <= pop_empty_i ? CST_EMPTY : CST_OK;
          end
        end

        default: state_q <= STATE_IDLE;
      endcase

      if (write_i && state_q != STATE_IDLE) begin
        overrun_q <= 1'b1;
      end
    end
  end

  // Lane handshake and completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q    <= 1'b0;
      s_wait_q      <= 1'b0;
      r_wait_q      <= 1'b0;
      s_status_q    <= CST_OK;
      r_status_q    <= CST_OK;
      read_s_q      <= '0;
      read_rx_ece_q <= '0;
    end else begin
      if (state_q == STATE_DECODE) begin
        accepted_q <= 1'b0;
        s_wait_q   <= 1'b1;
        r_wait_q   <= 1'b1;
        s_status_q <= CST_OK;
        r_status_q <= CST_OK;
      end else begin
        if (cmd_valid_o && cmd_accept_i) begin
          accepted_q <= 1'b1;
        end
        if (state_q == STATE_LANE && !s_en_q) begin
          s_wait_q <= 1'b0;
        end
        if (state_q == STATE_LANE && !r_en_q) begin
          r_wait_q <= 1'b0;
        end
        if (s_done_valid_i) begin
          s_wait_q   <= 1'b0;
          s_status_q <= s_done_i.status;
          if (code_q == CMD_CTX_READ) begin
            read_s_q <= s_done_i;
          end
        end
        if (r_done_valid_i) begin
          r_wait_q   <= 1'b0;
          r_status_q <= r_done_i.status;
          if (code_q == CMD_CTX_READ) begin
            read_rx_ece_q <= r_done_i.rx_ece;
          end
        end
      end
    end
  end

  // Lane operations
  always_comb begin
    unique case (code_q)
      CMD_CTX_OPEN: begin
        s_op = SOP_OPEN;
        r_op = ROP_OPEN;
      end
      CMD_CTX_CLOSE: begin
        s_op = SOP_CLOSE;
        r_op = ROP_CLOSE;
      end
      CMD_FLOW_JOIN: begin
        s_op = SOP_JOIN;
        r_op = ROP_NONE;
      end
      CMD_CTX_READ: begin
        s_op = SOP_READ;
        r_op = ROP_READ;
      end
      default: begin
        s_op = SOP_NONE;
        r_op = ROP_NONE;
      end
    endcase
  end

  always_comb begin
    cmd_s_o             = '0;
    cmd_s_o.op          = s_op;
    cmd_s_o.skip_status = ST_OK;
    cmd_s_o.ctx         = ctx_q;
    cmd_s_o.flow        = flow_q;
    cmd_s_o.mode        = cs_mode_e'(mode_q);
    cmd_s_o.port        = port_q;
    cmd_s_o.rate        = rate_q;
  end

  always_comb begin
    cmd_r_o     = '0;
    cmd_r_o.op  = r_op;
    cmd_r_o.ctx = ctx_q;
  end

  assign cmd_valid_o   = (state_q == STATE_LANE) && !accepted_q;
  assign cmd_s_en_o    = s_en_q;
  assign cmd_r_en_o    = r_en_q;

  // Parameter load and log
  assign check_start_o = (state_q == STATE_DECODE) && init_done_i && (code_q == CMD_PARAM_LOAD);
  assign quiesce_req_o = state_q == STATE_QUIESCE;
  assign commit_o      = (state_q == STATE_QUIESCE) && quiesce_ack_i;
  assign pop_o         = (state_q == STATE_DECODE) && init_done_i && (code_q == CMD_ERR_POP);

  // Status
  assign busy_o        = state_q != STATE_IDLE;
  assign param_busy_o  = (state_q != STATE_IDLE) && (code_q == CMD_PARAM_LOAD);
  assign overrun_o     = overrun_q;
  assign status_o      = status_q;
  assign violations_o  = violations_q;
  assign read_s_o      = read_s_q;
  assign read_rx_ece_o = read_rx_ece_q;

  // Assertions
`ifndef SYNTHESIS
  request_held_until_accepted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && !cmd_accept_i
      |=> cmd_valid_o && $stable(
      cmd_s_o
  ) && $stable(
      cmd_r_o
  ) && $stable(
      cmd_s_en_o
  ) && $stable(
      cmd_r_en_o
  ))
  else $error("command request dropped or changed before acceptance");

  accept_only_when_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_accept_i |-> cmd_valid_o)
  else $error("command accepted without a request");

  request_names_a_lane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_o |-> cmd_s_en_o || cmd_r_en_o)
  else $error("command request for no lane");

  s_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_done_valid_i |-> state_q == STATE_LANE && s_en_q && s_wait_q)
  else $error("S-lane completion without a command");

  r_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_done_valid_i |-> state_q == STATE_LANE && r_en_q && r_wait_q)
  else $error("R-lane completion without a command");

  quiesce_held_until_ack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiesce_req_o && !quiesce_ack_i |=> quiesce_req_o)
  else $error("quiesce request dropped before its acknowledge");

  no_lane_request_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o || quiesce_req_o |-> init_done_i)
  else $error("command reached the lanes before the init sweep ended");

  lane_inputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cmd_accept_i, s_done_valid_i, r_done_valid_i, quiesce_ack_i, init_done_i}
  ))
  else $error("lane handshake unknown");
`endif

endmodule
