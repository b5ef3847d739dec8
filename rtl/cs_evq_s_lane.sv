// Issue of the S lane. fb_in, send_req and S command records issue in
// acceptance order from an order FIFO of stream tags, and the lane takes the
// head's event from its arrival register when nothing was queued ahead of it,
// else from the head of its queue. A head that the same-context hold stops
// leaves the cycle to a scrub slot.
module cs_evq_s_lane
  import cs_pkg::*;
#(
    parameter  cs_cfg_t     CFG        = CS_CFG_DEFAULT,
    parameter  type         send_req_t = cs_send_req_t,
    parameter  type         fb_in_t    = cs_fb_in_t,
    localparam int unsigned COUNT_W    = $clog2(CFG.queue_depth + 1)
) (
    input  logic                       clk_i,
    // The assertions' disable iff reads as a synchronous use to the linter.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       init_done_i,
    input  logic                       quiesce_i,
    input  logic         [    T_W-1:0] spacing_i,
    // Checked arrivals of this cycle and the queue heads
    input  logic                       fb_checked_i,
    input  fb_in_t                     fb_in_i,
    input  fb_in_t                     fb_head_i,
    input  logic                       send_arrived_i,
    input  send_req_t                  send_req_i,
    input  cs_mark_vec_t               send_marks_i,
    input  cs_status_e                 send_status_i,
    input  send_req_t                  send_head_req_i,
    input  cs_mark_vec_t               send_head_marks_i,
    input  cs_status_e                 send_head_status_i,
    // Only the checks read these.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       fb_empty_i,
    input  logic                       send_empty_i,
    input  logic         [COUNT_W-1:0] fb_count_i,
    input  logic         [COUNT_W-1:0] send_count_i,
    input  logic                       cmd_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       cmd_join_i,
    input  cs_s_issue_t                cmd_i,
    input  logic         [  CTX_W-1:0] scrub_ctx_i,
    input  logic         [ FLOW_W-1:0] scrub_flow_i,
    output logic                       fb_direct_o,
    output logic                       fb_pop_o,
    output logic                       send_direct_o,
    output logic                       send_pop_o,
    output logic                       cmd_issue_o,
    output logic                       order_empty_o,
    output logic                       valid_o,
    output cs_s_issue_t                issue_o,
    output logic                       hold_o,
    output logic                       starved_o
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned ORDER_DEPTH = 2 ** $clog2(2 * DEPTH + 1);

  typedef enum logic [1:0] {
    TAG_FB,
    TAG_SEND,
    TAG_CMD
  } tag_e;

  tag_e                                                push_tag         [3];
  tag_e                                                tag;
  logic                                                head_valid;
  logic         [$clog2(ORDER_DEPTH+1)-1:0]            order_count;
  logic                                                arrival;
  logic                                                head_event;
  logic                                                take;
  logic                                                scrub;
  logic                                                fb_issue;
  logic                                                send_issue;
  logic         [                CTX_W-1:0]            candidate_ctx;
  logic         [                  T_W-1:0]            candidate_t;
  logic                                                candidate_timed;
  logic         [                  T_W-1:0]            newest_t_q;
  logic         [                      1:0][CTX_W-1:0] head_ctx;
  logic         [                      1:0][  T_W-1:0] head_t;
  cs_mark_vec_t                                        send_next_marks;
  cs_status_e                                          send_next_status;
  // Every fb_in is timed, and only part of each head goes into a record.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [                      1:0]            head_timed;
  fb_in_t                                              fb_next;
  send_req_t                                           send_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Order of fb_in, send_req and command records
  assign push_tag[0] = TAG_FB;
  assign push_tag[1] = TAG_SEND;
  assign push_tag[2] = TAG_CMD;

  cs_evq_order #(
      .T     (tag_e),
      .PUSHES(3),
      .DEPTH (ORDER_DEPTH)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      ({cmd_join_i, send_arrived_i, fb_checked_i}),
      .tag_i       (push_tag),
      .pop_i       (take),
      .head_o      (tag),
      .head_valid_o(head_valid),
      .empty_o     (order_empty_o),
      .count_o     (order_count)
  );

  // With an empty order FIFO the candidate is this cycle's first arrival.
  assign arrival    = order_empty_o;
  assign head_event = head_valid && (tag != TAG_CMD);

  // The hold keeps its own copy of the queued fb_in (queue 0) and send_req
  // (queue 1) times, and the lane takes the candidate's ctx and t_ns from it.
  cs_evq_hold #(
      .WINDOW(I_S),
      .QUEUES(2),
      .DEPTH (DEPTH)
  ) u_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrive_i           ({send_arrived_i, fb_checked_i}),
      .arrive_ctx_i       ({send_req_i.ctx, fb_in_i.ctx}),
      .arrive_t_i         ({send_req_i.t_ns, fb_in_i.t_ns}),
      .arrive_timed_i     ({send_status_i == ST_OK, 1'b1}),
      .direct_i           ({send_direct_o, fb_direct_o}),
      .pop_i              ({send_pop_o, fb_pop_o}),
      .spacing_i          (spacing_i),
      .candidate_i        (head_event),
      .candidate_queue_i  (tag == TAG_SEND),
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
  assign take             = head_valid && !hold_o;
  assign cmd_issue_o      = take && (tag == TAG_CMD);
  assign fb_issue         = take && (tag == TAG_FB);
  assign send_issue       = take && (tag == TAG_SEND);
  assign fb_direct_o      = fb_issue && arrival;
  assign fb_pop_o         = fb_issue && !arrival;
  assign send_direct_o    = send_issue && arrival;
  assign send_pop_o       = send_issue && !arrival;

  assign fb_next          = arrival ? fb_in_i : fb_head_i;
  assign send_next        = arrival ? send_req_i : send_head_req_i;
  assign send_next_marks  = arrival ? send_marks_i : send_head_marks_i;
  assign send_next_status = arrival ? send_status_i : send_head_status_i;

  always_comb begin
    issue_o = '0;
    if (scrub) begin
      issue_o.op   = SOP_SCRUB;
      issue_o.ctx  = scrub_ctx_i;
      issue_o.flow = scrub_flow_i;
    end else begin
      case (tag)
        TAG_FB: begin
          issue_o.op   = SOP_FB;
          issue_o.ctx  = candidate_ctx;
          issue_o.ece  = fb_next.ece;
          issue_o.cap8 = fb_next.cap8;
          issue_o.t_ns = candidate_t;
        end
        TAG_SEND: begin
          issue_o.op          = candidate_timed ? SOP_SEND : SOP_SKIP;
          issue_o.skip_status = send_next_status;
          issue_o.ctx         = candidate_ctx;
          issue_o.flow        = send_next.flow;
          issue_o.bytes       = send_next.bytes;
          issue_o.t_ns        = candidate_t;
          issue_o.marks       = send_next_marks;
        end
        default: begin
          issue_o = cmd_i;
          if (cmd_i.op == SOP_READ) begin
            issue_o.t_ns = newest_t_q;
          end
        end
      endcase
    end
  end

  assign valid_o = take || scrub;

  // Newest t_ns of an issued event, for CTX_READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_t_q <= '0;
    end else if (take && (tag != TAG_CMD) && cs_t_less(newest_t_q, candidate_t)) begin
      newest_t_q <= candidate_t;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); tag_backed_a :
  assert property (!order_empty_o |-> (tag == TAG_FB && !fb_empty_i)
      || (tag == TAG_SEND && !send_empty_i) || (tag == TAG_CMD && cmd_pending_i))
  else $error("S order tag without its entry");

  order_count_a :
  assert property (32'(order_count) == 32'(send_count_i) + 32'(fb_count_i)
      + 32'(cmd_pending_i && !cmd_join_i))
  else $error("S order FIFO count disagrees with the queues");

  fb_head_copied_a :
  assert property (!fb_empty_i |-> head_ctx[0] == fb_head_i.ctx && head_t[0] == fb_head_i.t_ns)
  else $error("fb_in head copy differs from its queue");

  send_head_copied_a :
  assert property (!send_empty_i |-> head_ctx[1] == send_head_req_i.ctx
      && head_t[1] == send_head_req_i.t_ns && head_timed[1] == (send_head_status_i == ST_OK))
  else $error("send_req head copy differs from its queue");
`endif

endmodule
