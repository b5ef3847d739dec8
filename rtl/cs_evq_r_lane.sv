// Issue of the R lane. rx_pkt and R command records issue in acceptance
// order from an order FIFO of stream tags, an rx_pkt from its arrival
// register when nothing was queued ahead of it, else from the head of the
// rx_pkt queue. A head that the same-context hold stops leaves the cycle to a
// scrub slot.
module cs_evq_r_lane
  import cs_pkg::*;
#(
    parameter  cs_cfg_t     CFG      = CS_CFG_DEFAULT,
    parameter  type         rx_pkt_t = cs_rx_pkt_t,
    localparam int unsigned COUNT_W  = $clog2(CFG.queue_depth + 1)
) (
    input  logic                      clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      init_done_i,
    input  logic                      quiesce_i,
    input  logic        [    T_W-1:0] spacing_i,
    // Checked arrival of this cycle and the queue head
    input  logic                      rx_checked_i,
    input  rx_pkt_t                   rx_pkt_i,
    input  rx_pkt_t                   rx_head_i,
    // Only the checks read these.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      rx_empty_i,
    input  logic        [COUNT_W-1:0] rx_count_i,
    input  logic                      cmd_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      cmd_join_i,
    input  cs_r_issue_t               cmd_i,
    input  logic        [  CTX_W-1:0] scrub_ctx_i,
    output logic                      rx_direct_o,
    output logic                      rx_pop_o,
    output logic                      cmd_issue_o,
    output logic                      order_empty_o,
    output logic                      valid_o,
    output cs_r_issue_t               issue_o,
    output logic                      hold_o,
    output logic                      starved_o
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned ORDER_DEPTH = 2 ** $clog2(DEPTH + 1);

  typedef enum logic {
    TAG_RX,
    TAG_CMD
  } tag_e;

  tag_e                                push_tag        [2];
  tag_e                                tag;
  logic                                head_valid;
  logic    [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic                                arrival;
  logic                                timed;
  logic                                take;
  logic                                scrub;
  logic                                rx_issue;
  logic    [                CTX_W-1:0] candidate_ctx;
  logic    [                  T_W-1:0] candidate_t;
  logic    [                CTX_W-1:0] head_ctx;
  logic    [                  T_W-1:0] head_t;
  // Only part of the head goes into the record.
  /* verilator lint_off UNUSEDSIGNAL */
  rx_pkt_t                             rx_next;
  /* verilator lint_on UNUSEDSIGNAL */
  // Every rx_pkt is timed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                head_timed;
  logic                                candidate_timed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Order of rx_pkt and command records
  assign push_tag[0] = TAG_RX;
  assign push_tag[1] = TAG_CMD;

  cs_evq_order #(
      .T     (tag_e),
      .PUSHES(2),
      .DEPTH (ORDER_DEPTH)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      ({cmd_join_i, rx_checked_i}),
      .tag_i       (push_tag),
      .pop_i       (take),
      .head_o      (tag),
      .head_valid_o(head_valid),
      .empty_o     (order_empty_o),
      .count_o     (order_count)
  );

  assign arrival = order_empty_o;
  assign timed   = (tag == TAG_RX);

  cs_evq_hold #(
      .WINDOW(I_R),
      .QUEUES(1),
      .DEPTH (DEPTH)
  ) u_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrive_i           (rx_checked_i),
      .arrive_ctx_i       (rx_pkt_i.ctx),
      .arrive_t_i         (rx_pkt_i.t_ns),
      .arrive_timed_i     (1'b1),
      .direct_i           (rx_direct_o),
      .pop_i              (rx_pop_o),
      .spacing_i          (spacing_i),
      .candidate_i        (head_valid && timed),
      .candidate_queue_i  (1'b0),
      .candidate_arrival_i(arrival),
      .head_ctx_o         (head_ctx),
      .head_t_o           (head_t),
      .head_timed_o       (head_timed),
      .candidate_ctx_o    (candidate_ctx),
      .candidate_t_o      (candidate_t),
      .candidate_timed_o  (candidate_timed),
      .hold_o             (hold_o)
  );

  cs_evq_scrub #(
      .GUARD(CFG.scrub_guard)
  ) u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_i),
      .quiesce_i   (quiesce_i),
      .head_valid_i(head_valid),
      .hold_i      (hold_o),
      .scrub_o     (scrub),
      .starved_o   (starved_o)
  );

  // Issue
  assign take        = head_valid && !hold_o;
  assign cmd_issue_o = take && !timed;
  assign rx_issue    = take && timed;
  assign rx_direct_o = rx_issue && arrival;
  assign rx_pop_o    = rx_issue && !arrival;
  assign rx_next     = arrival ? rx_pkt_i : rx_head_i;

  always_comb begin
    issue_o = '0;
    if (scrub) begin
      issue_o.op  = ROP_SCRUB;
      issue_o.ctx = scrub_ctx_i;
    end else if (timed) begin
      issue_o.op    = ROP_PKT;
      issue_o.ctx   = candidate_ctx;
      issue_o.ecn   = rx_next.ecn;
      issue_o.cap8  = rx_next.cap8;
      issue_o.bytes = rx_next.bytes;
      issue_o.t_ns  = candidate_t;
    end else begin
      issue_o = cmd_i;
    end
  end

  assign valid_o = take || scrub;

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); tag_backed_a :
  assert property (!order_empty_o |-> (tag == TAG_RX && !rx_empty_i)
      || (tag == TAG_CMD && cmd_pending_i))
  else $error("R order tag without its entry");

  order_count_a :
  assert property (32'(order_count) == 32'(rx_count_i) + 32'(cmd_pending_i && !cmd_join_i))
  else $error("R order FIFO count disagrees with the queue");

  head_copied_a :
  assert property (!rx_empty_i |-> head_ctx == rx_head_i.ctx && head_t == rx_head_i.t_ns
      && head_timed)
  else $error("R lane head copy differs from its queue");
`endif

endmodule
