// Register offsets, field positions and shared testbench records

// Register map
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_STATUS = 12'h004;
localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
localparam logic [11:0] REG_MARK_EN = 12'h010;
localparam logic [11:0] REG_STAMP_EN = 12'h014;
localparam logic [11:0] REG_CMD_ARG0 = 12'h020;
localparam logic [11:0] REG_CMD_ARG1 = 12'h024;
localparam logic [11:0] REG_CMD_RATE_LO = 12'h028;
localparam logic [11:0] REG_CMD_RATE_HI = 12'h02C;
localparam logic [11:0] REG_CMD = 12'h030;
localparam logic [11:0] REG_CMD_STATUS = 12'h034;
localparam logic [11:0] REG_RES_R_LO = 12'h040;
localparam logic [11:0] REG_RES_R_HI = 12'h044;
localparam logic [11:0] REG_RES_ECE = 12'h048;
localparam logic [11:0] REG_RES_AGE_FB_LO = 12'h04C;
localparam logic [11:0] REG_RES_AGE_FB_HI = 12'h050;
localparam logic [11:0] REG_RES_AGE_LOC_LO = 12'h054;
localparam logic [11:0] REG_RES_AGE_LOC_HI = 12'h058;
localparam logic [11:0] REG_RES_AGE_CAP_LO = 12'h05C;
localparam logic [11:0] REG_RES_AGE_CAP_HI = 12'h060;
localparam logic [11:0] REG_RES_AGE_CTRL_LO = 12'h064;
localparam logic [11:0] REG_RES_AGE_CTRL_HI = 12'h068;
localparam logic [11:0] REG_ERR_INFO = 12'h070;
localparam logic [11:0] REG_ERR_INDEX = 12'h074;
localparam logic [11:0] REG_ERR_T_LO = 12'h078;
localparam logic [11:0] REG_ERR_T_HI = 12'h07C;
localparam logic [11:0] REG_LOG_DROPPED = 12'h080;
localparam logic [11:0] REG_LOG_LEVEL = 12'h084;
localparam logic [11:0] REG_SBE_SEND = 12'h090;
localparam logic [11:0] REG_SBE_FLOW = 12'h094;
localparam logic [11:0] REG_SBE_RECV = 12'h098;
localparam logic [11:0] REG_DBE_SEND = 12'h09C;
localparam logic [11:0] REG_DBE_FLOW = 12'h0A0;
localparam logic [11:0] REG_DBE_RECV = 12'h0A4;
localparam logic [11:0] REG_HOLD_S = 12'h0A8;
localparam logic [11:0] REG_HOLD_R = 12'h0AC;
localparam logic [11:0] REG_PARAM_STAGED = 12'h200;
localparam logic [11:0] REG_PARAM_ACTIVE = 12'h300;
localparam logic [11:0] REG_ERR_COUNT = 12'h400;

localparam logic [31:0] ID_VALUE = 32'h4343_0100;

// STATUS bits
localparam int unsigned STATUS_INIT_DONE = 0;
localparam int unsigned STATUS_CMD_BUSY = 1;
localparam int unsigned STATUS_LOAD_PENDING = 2;
localparam int unsigned STATUS_LOG_NOT_EMPTY = 3;
localparam int unsigned STATUS_LOG_OVERFLOW = 4;
localparam int unsigned STATUS_DBE_SEEN = 5;
localparam int unsigned STATUS_CMD_OVERRUN = 6;

localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;

// Offsets of the parameter words inside a set
localparam int unsigned PARAM_WORDS = 32;

// Answers the scoreboard waits for
typedef struct {
  cs_send_rsp_t    rsp;
  cs_send_req_t    req;
  cs_mode_e        mode;
  longint unsigned cycle;
  logic [T_W-1:0]  t_ns;
  bit              check_wait;
  real             wait_exact;
} cs_send_exp_t;

typedef struct {
  cs_fb_out_t      fb;
  longint unsigned cycle;
  longint unsigned issue_cycle;
  bit              issued;
  int unsigned     id;
  real             ece_exact;
} cs_fb_exp_t;

// R-lane operation the model has applied and the lane has yet to issue, with the fb_out
// an rx_pkt leads to if any
typedef struct {
  cs_rop_e          op;
  logic [CTX_W-1:0] ctx;
  logic [T_W-1:0]   t_ns;
  bit               answer;
  int unsigned      id;
  bit               optional;
  cs_rrow_t         row;
} cs_r_pending_t;

// Receiver row write-back the row monitor waits for
typedef struct {
  longint unsigned  cycle;
  cs_rop_e          op;
  logic [CTX_W-1:0] ctx;
  cs_rrow_t         row;
} cs_r_wb_exp_t;

typedef struct {
  cs_egress_rsp_t  rsp;
  cs_egress_obs_t  obs;
  logic            mark_en;
  logic [3:0]      q_shift;
  longint unsigned cycle;
} cs_egr_exp_t;

// S-lane operation the model has applied and the lane has yet to issue
typedef struct {
  cs_sop_e          op;
  logic [CTX_W-1:0] ctx;
  logic [T_W-1:0]   t_ns;
  bit               command;
  bit               optional;
  cs_srow_t         row;
} cs_s_pending_t;

// Sender row write-back the rate monitor waits for
typedef struct {
  longint unsigned  cycle;
  bit               write;
  bit               check;
  cs_sop_e          op;
  logic [CTX_W-1:0] ctx;
  cs_srow_t         row;
} cs_s_wb_exp_t;

// Result a command is expected to give
typedef struct {
  cs_cmd_e        cmd;
  cs_cmd_status_e status;
  logic [15:0]    violations;
  cs_s_done_t     s_done;
  cs_r_done_t     r_done;
} cs_cmd_exp_t;
