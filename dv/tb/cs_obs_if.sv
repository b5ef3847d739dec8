// Observation points inside cs_top that the specification names
interface cs_obs_if
  import cs_pkg::*;
(
    input logic clk
);

  logic        s_valid;
  cs_s_issue_t s_issue;
  logic             wb_send_valid;
  logic [CTX_W-1:0] wb_send_ctx;
  cs_srow_t         wb_send_row;

  logic        r_valid;
  cs_r_issue_t r_issue;
  logic             r_wb_valid;
  logic [CTX_W-1:0] r_wb_ctx;
  cs_rrow_t         r_wb_row;

  logic quiesce_req;
  logic quiesce_ack;

endinterface
