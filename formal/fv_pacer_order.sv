// Formal harness of cs_pacer: the deadlines of one flow never decrease.
// The flow RAM of cs_ctxmem is modelled by an array of 16 last deadlines, its
// retired-row history by a shift register, and the views loop back as cs_top
// wires them. Every other field the pacer reads is left free.
module fv_pacer_order
  import cs_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input cs_param_t                       params_i,
    input logic                            in_valid_i,
    input cs_s_op_t                        in_op_i,
    input cs_srow_t  [S_VIEW_HI:S_VIEW_LO] send_view_i,
    input cs_frow_t  [       S_FWD_FLOW:1] history_fill_i,
    input logic      [         FLOW_W-1:0] watch_flow_i
);

  localparam int unsigned NUM_FLOW = CS_CFG_FORMAL.num_flow;
  localparam int unsigned INDEX_W = $clog2(NUM_FLOW);
  localparam int unsigned LATE = S_RSP - S_VINC;  // stages 11 to 18
  localparam int unsigned TRAIL = LATE + S_FWD_FLOW;  // operations remembered

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  cs_s_op_t                                       op;
  cs_frow_t     [F_VIEW_HI:F_VIEW_LO]             flow_view;
  cs_frow_t     [S_WB_FLOW:F_VIEW_LO]             pacer_flow_view;
  logic                                           wb_valid;
  logic         [         FLOW_W-1:0]             wb_idx;
  cs_frow_t                                       wb_row;
  logic                                           rsp_valid;
  cs_send_rsp_t                                   rsp;
  logic         [     S_RSP:S_VINC+1]             stage_valid;
  cs_sop_e      [     S_RSP:S_VINC+1]             stage_op;
  logic         [     S_RSP:S_VINC+1][FLOW_W-1:0] stage_flow;

  fv_pacer_dut u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params_i),
      .in_valid_i       (in_valid_i),
      .in_op_i          (op),
      .send_view_i      (send_view_i),
      .flow_view_i      (flow_view),
      .pacer_flow_view_o(pacer_flow_view),
      .wb_flow_valid_o  (wb_valid),
      .wb_flow_idx_o    (wb_idx),
      .wb_flow_row_o    (wb_row),
      .send_rsp_valid_o (rsp_valid),
      .send_rsp_o       (rsp),
      .stage_valid_o    (stage_valid),
      .stage_op_o       (stage_op),
      .stage_flow_o     (stage_flow)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // One watched flow for the whole run
  logic [FLOW_W-1:0] watch_q;

  always_ff @(posedge clk_i) watch_q <= watch_flow_i;

  always_comb begin
    assume (32'(watch_flow_i) < NUM_FLOW);
    if (started_q) assume (watch_flow_i == watch_q);
  end

  // Operations as the rate unit hands them on. A flow row is read only by
  // sends, joins, scrubs and opens (the row an open visits), and we leave out double-bit errors in flow rows
  // (a lost last deadline restarts at zero, a listed limitation).
  logic touch;

  assign touch = in_valid_i && in_op_i.issue.op inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN};

  always_comb begin
    if (rst_ni && in_valid_i) begin
      assume (in_op_i.issue.op inside {SOP_SEND, SOP_SKIP, SOP_FB, SOP_OPEN, SOP_CLOSE,
          SOP_JOIN, SOP_READ, SOP_SCRUB});
      if (touch) assume (32'(in_op_i.issue.flow) < NUM_FLOW);
      assume (!in_op_i.mem.flow_dbe && !in_op_i.mem.flow_lost);
    end
  end

  // ---------------------------------------------------------------------------
  // Flow rows: last deadline per flow, history of write-backs
  // ---------------------------------------------------------------------------

  logic [NUM_FLOW-1:0][   T_W-1:0] last_deadline_q;
  logic [S_FWD_FLOW:1]             history_valid_q;
  logic [S_FWD_FLOW:1][FLOW_W-1:0] history_idx_q;
  logic [S_FWD_FLOW:1][   T_W-1:0] history_deadline_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_deadline_q    <= '0;
      history_valid_q    <= '0;
      history_idx_q      <= '0;
      history_deadline_q <= '0;
    end else begin
      if (wb_valid) last_deadline_q[INDEX_W'(wb_idx)] <= wb_row.last_deadline;
      history_valid_q    <= {history_valid_q[S_FWD_FLOW-1:1], wb_valid};
      history_idx_q      <= {history_idx_q[S_FWD_FLOW-1:1], wb_idx};
      history_deadline_q <= {history_deadline_q[S_FWD_FLOW-1:1], wb_row.last_deadline};
    end
  end

  // Operations that entered stage 10 in the last TRAIL cycles, newest first
  logic    [TRAIL:1]             trail_valid_q;
  logic    [TRAIL:1]             trail_touch_q;
  cs_sop_e [TRAIL:1]             trail_op_q;
  logic    [TRAIL:1][FLOW_W-1:0] trail_flow_q;
  logic    [TRAIL:1]             trail_advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trail_valid_q   <= '0;
      trail_touch_q   <= '0;
      trail_op_q      <= {TRAIL{SOP_NONE}};
      trail_flow_q    <= '0;
      trail_advance_q <= '0;
    end else begin
      trail_valid_q   <= {trail_valid_q[TRAIL-1:1], in_valid_i};
      trail_touch_q   <= {trail_touch_q[TRAIL-1:1], touch};
      trail_op_q      <= {trail_op_q[TRAIL-1:1], in_op_i.issue.op};
      trail_flow_q    <= {trail_flow_q[TRAIL-1:1], in_op_i.issue.flow};
      trail_advance_q <= {trail_advance_q[TRAIL-1:1], in_op_i.advance};
    end
  end

  // Match flags and the merged row. The merged last deadline is the array
  // entry when the operation enters stage 10, not at its merge stage. The two
  // differ only after a write-back of the same flow in between, and that
  // operation is among the match flags, so the pacer never reads the merged
  // value then.
  always_comb begin
    op = in_op_i;
    op.frow.last_deadline = last_deadline_q[INDEX_W'(in_op_i.issue.flow)];
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      op.match_flow[k] = touch && trail_touch_q[k] && trail_flow_q[k] == in_op_i.issue.flow;
    end
  end

  // Views: the pacer's own stages, then the retired rows
  always_comb begin
    for (int p = F_VIEW_LO; p <= S_WB_FLOW; p++) flow_view[p] = pacer_flow_view[p];
    for (int j = 1; j <= S_FWD_FLOW; j++) begin
      flow_view[S_WB_FLOW+j] = history_fill_i[j];
      flow_view[S_WB_FLOW+j].last_deadline = history_deadline_q[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Deadlines of the watched flow
  // ---------------------------------------------------------------------------

  logic           paced;
  logic           watched_rsp;
  logic           watched_wb;
  logic [T_W-1:0] stored;
  logic [T_W-1:0] reported_q;

  assign paced = trail_op_q[LATE] == SOP_SEND && trail_advance_q[LATE] && rsp.status == ST_OK;
  assign watched_rsp = rsp_valid && rsp.flow == watch_q && paced;
  assign watched_wb = wb_valid && wb_idx == watch_q;
  assign stored = last_deadline_q[INDEX_W'(watch_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reported_q <= '0;
    else if (watched_rsp) reported_q <= rsp.deadline_ns;
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // A paced deadline is never below an earlier one of its flow
      if (watched_rsp) assert (rsp.deadline_ns >= reported_q);

      // The stored last deadline moves only with a paced send, and only up
      if (watched_wb) begin
        if (paced && rsp_valid)
          assert (wb_row.last_deadline == rsp.deadline_ns);
          else assert (wb_row.last_deadline == stored);
        assert (wb_row.last_deadline >= stored);
      end
    end
  end

  // State lemmas
  logic newer;

  always_comb begin
    if (rst_ni) begin
      assert (reported_q <= stored);

      // The newest retired row of the flow holds its stored last deadline
      newer = 1'b0;
      for (int j = 1; j <= S_FWD_FLOW; j++) begin
        if (history_valid_q[j] && history_idx_q[j] == watch_q) begin
          if (!newer) assert (history_deadline_q[j] == stored);
          newer = 1'b1;
        end
      end

      // The trail matches the stages and the history
      for (int j = 1; j <= LATE; j++) begin
        assert (stage_valid[S_VINC+j] == trail_valid_q[j]);
        if (trail_valid_q[j]) begin
          assert (stage_op[S_VINC+j] == trail_op_q[j]);
          assert (stage_flow[S_VINC+j] == trail_flow_q[j]);
        end
      end
      for (int j = 1; j <= TRAIL; j++) begin
        assert (trail_touch_q[j] == (trail_valid_q[j]
            && trail_op_q[j] inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN}));
        if (trail_touch_q[j]) assert (32'(trail_flow_q[j]) < NUM_FLOW);
      end
      for (int j = 1; j <= S_FWD_FLOW; j++) begin
        assert (history_valid_q[j] == trail_touch_q[LATE+j]);
        if (history_valid_q[j]) assert (history_idx_q[j] == trail_flow_q[LATE+j]);
      end
    end
  end

endmodule
