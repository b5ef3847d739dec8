// pacer_order proof on cs_pacer, simulation form: per-flow deadlines never decrease
module sva_pacer_order
  import cs_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      rsp_valid_i,
    input cs_send_rsp_t              rsp_i,
    input logic                      paced_i,
    input logic                      wb_valid_i,
    input logic         [FLOW_W-1:0] wb_idx_i,
    input cs_frow_t                  wb_row_i,
    input logic                      home_valid_i,
    input logic         [FLOW_W-1:0] home_flow_i,
    input logic                      home_lost_i
);

  localparam int unsigned LOST_DELAY = S_WB_FLOW - S_FHOME;

  // A flow row repaired after a double-bit error restarts its last deadline
  // at zero, as specified, so its check restarts with it. The repair flag is
  // carried from stage 13 to the write-back.
  logic [LOST_DELAY:1]             lost_q;
  logic [LOST_DELAY:1][FLOW_W-1:0] lost_flow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q      <= '0;
      lost_flow_q <= '0;
    end else begin
      lost_q      <= {lost_q[LOST_DELAY-1:1], home_valid_i && home_lost_i};
      lost_flow_q <= {lost_flow_q[LOST_DELAY-1:1], home_flow_i};
    end
  end

  // Last deadline written and largest paced deadline answered, per flow
  longint unsigned stored       [int unsigned];
  longint unsigned answered     [int unsigned];
  logic            excused;
  longint unsigned stored_now;
  longint unsigned answered_now;

  always_comb begin
    excused = lost_q[LOST_DELAY] && lost_flow_q[LOST_DELAY] == wb_idx_i;
    stored_now = stored.exists(int'(wb_idx_i)) ? stored[int'(wb_idx_i)] : 0;
    answered_now = answered.exists(int'(rsp_i.flow)) ? answered[int'(rsp_i.flow)] : 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored.delete();
      answered.delete();
    end else begin
      if (wb_valid_i) begin
        stored[int'(wb_idx_i)] = wb_row_i.last_deadline;
        if (excused) answered.delete(int'(wb_idx_i));
      end
      if (rsp_valid_i && paced_i && rsp_i.status == ST_OK && !excused) begin
        answered[int'(rsp_i.flow)] = rsp_i.deadline_ns;
      end
    end
  end

  pacer_order_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && paced_i && rsp_i.status == ST_OK && !excused |->
      rsp_i.deadline_ns >= answered_now)
  else
    $error(
        "flow %0d deadline %0d below its earlier %0d", rsp_i.flow, rsp_i.deadline_ns, answered_now
    );

  pacer_order_stored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_i && !excused |-> wb_row_i.last_deadline >= stored_now)
  else
    $error(
        "flow %0d last deadline fell from %0d to %0d", wb_idx_i, stored_now, wb_row_i.last_deadline
    );

endmodule

bind cs_pacer sva_pacer_order u_sva_pacer_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rsp_valid_i (send_rsp_valid_o),
    .rsp_i       (send_rsp_o),
    .paced_i     (late_q[S_RSP].paced),
    .wb_valid_i  (wb_flow_valid_o),
    .wb_idx_i    (wb_flow_idx_o),
    .wb_row_i    (wb_flow_row_o),
    .home_valid_i(valid_q[S_FHOME]),
    .home_flow_i (op13_q.issue.flow),
    .home_lost_i (op13_q.mem.flow_lost)
);
