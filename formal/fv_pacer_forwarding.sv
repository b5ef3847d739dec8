// Formal harness of cs_pacer: V (with the idle credit), F and the binding,
// and the last deadline, forwarded between back-to-back operations, equal a
// serial application of the same updates. One watched aggregate (for V) and
// one watched flow (for the flow row) are compared. The sender and flow RAM
// rows of the two are modelled, the retired-row histories are delay lines of
// the write-backs, and the views loop back as cs_top wires them.
module fv_pacer_forwarding
  import cs_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input cs_param_t                         params_i,
    input logic                              in_valid_i,
    input cs_s_op_t                          in_op_i,
    input cs_srow_t    [S_VIEW_HI:S_VIEW_LO] send_fill_i,
    input cs_frow_t    [F_VIEW_HI:F_VIEW_LO] flow_fill_i,
    input logic        [        CTX_W-1:0]   watch_ctx_i,
    input logic        [       FLOW_W-1:0]   watch_flow_i
);

  localparam int unsigned NUM_CTX = CS_CFG_FORMAL.num_ctx;
  localparam int unsigned NUM_FLOW = CS_CFG_FORMAL.num_flow;
  localparam int unsigned FLOW_INDEX_W = $clog2(NUM_FLOW);
  localparam int unsigned LATE = S_RSP - S_VINC;  // stages 11 to 18
  localparam int unsigned TRAIL = F_VIEW_HI - S_VINC;  // operations remembered

  // F and the binding, the flow row without its last deadline
  function automatic cs_frow_t tag(cs_frow_t row);
    cs_frow_t kept;
    kept               = row;
    kept.last_deadline = '0;
    return kept;
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  cs_s_op_t                                                op;
  cs_srow_t     [S_VIEW_HI:S_VIEW_LO]                      send_view;
  cs_frow_t     [F_VIEW_HI:F_VIEW_LO]                      flow_view;
  cs_srow_t     [S_WB_SEND:S_VINC]                         pacer_send_view;
  cs_frow_t     [S_WB_FLOW:F_VIEW_LO]                      pacer_flow_view;
  logic                                                    wb_send_valid;
  logic         [CTX_W-1:0]                                wb_send_ctx;
  cs_srow_t                                                wb_send_row;
  logic                                                    wb_flow_valid;
  logic         [FLOW_W-1:0]                               wb_flow_idx;
  cs_frow_t                                                wb_flow_row;
  logic         [S_RSP:S_VINC+1]                           stage_valid;
  cs_sop_e      [S_RSP:S_VINC+1]                           stage_op;
  logic         [S_RSP:S_VINC+1][FLOW_W-1:0]               stage_flow;
  cs_s_op_t     [S_FHOME:S_VINC+1]                         record;
  logic         [S_RSP:S_FHOME+1][S_FWD_FLOW:1]            late_match_flow;
  logic         [VT_W-1:0]                                 vt_old;
  logic         [VT_HIGH_W-1:0]                            vt_high_old;
  logic         [VT_W-1:0]                                 vt_new;
  logic                                                    idle;
  logic         [VT_W-1:0]                                 increment;
  logic         [VT_W-1:0]                                 burst;
  cs_frow_t                                                flow_old;
  cs_frow_t                                                flow_new;
  logic         [T_W-1:0]                                  deadline_old;

  fv_pacer_dut u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .params_i         (params_i),
      .in_valid_i       (in_valid_i),
      .in_op_i          (op),
      .send_view_i      (send_view),
      .flow_view_i      (flow_view),
      .pacer_send_view_o(pacer_send_view),
      .pacer_flow_view_o(pacer_flow_view),
      .wb_send_valid_o  (wb_send_valid),
      .wb_send_ctx_o    (wb_send_ctx),
      .wb_send_row_o    (wb_send_row),
      .wb_flow_valid_o  (wb_flow_valid),
      .wb_flow_idx_o    (wb_flow_idx),
      .wb_flow_row_o    (wb_flow_row),
      .send_rsp_valid_o (),
      .send_rsp_o       (),
      .stage_valid_o    (stage_valid),
      .stage_op_o       (stage_op),
      .stage_flow_o     (stage_flow),
      .record_o         (record),
      .late_match_flow_o(late_match_flow),
      .vt_old_o         (vt_old),
      .vt_high_old_o    (vt_high_old),
      .vt_new_o         (vt_new),
      .idle_o           (idle),
      .increment_o      (increment),
      .burst_o          (burst),
      .flow_old_o       (flow_old),
      .flow_new_o       (flow_new),
      .deadline_old_o   (deadline_old)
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

  cs_param_t               params_q;
  logic      [ CTX_W-1:0] watch_ctx_q;
  logic      [FLOW_W-1:0] watch_flow_q;

  always_ff @(posedge clk_i) begin
    params_q     <= params_i;
    watch_ctx_q  <= watch_ctx_i;
    watch_flow_q <= watch_flow_i;
  end

  always_comb begin
    if (started_q) begin
      assume (params_i == params_q);
      assume (watch_ctx_i == watch_ctx_q && watch_flow_i == watch_flow_q);
    end
    assume (32'(watch_ctx_i) < NUM_CTX && 32'(watch_flow_i) < NUM_FLOW);
  end

  // Operations as cs_rate hands them on, without RAM errors. Every operation
  // but SOP_SKIP holds a sender row, and sends, joins, scrubs and opens a flow
  // row (an open the one it visits).
  function automatic logic holds_send(logic valid, cs_sop_e kind);
    return valid && !(kind inside {SOP_NONE, SOP_SKIP});
  endfunction

  function automatic logic holds_flow(logic valid, cs_sop_e kind);
    return valid && kind inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN};
  endfunction

  logic touch_send;
  logic touch_flow;

  assign touch_send = holds_send(in_valid_i, in_op_i.issue.op);
  assign touch_flow = holds_flow(in_valid_i, in_op_i.issue.op);

  always_comb begin
    if (rst_ni && in_valid_i) begin
      assume (in_op_i.issue.op inside {SOP_SEND, SOP_SKIP, SOP_FB, SOP_OPEN, SOP_CLOSE,
          SOP_JOIN, SOP_READ, SOP_SCRUB});
      assume (in_op_i.mem == '0);
      if (touch_send) assume (32'(in_op_i.issue.ctx) < NUM_CTX);
      if (touch_flow) assume (32'(in_op_i.issue.flow) < NUM_FLOW);
      if (in_op_i.advance) assume (in_op_i.issue.op == SOP_SEND);
    end
  end

  // Issue hold: a send of the same aggregate is never one position ahead of
  // an idle send. cs_pacer asserts this for a send on the same flow. On any
  // flow it follows from the same-context hold of cs_evq, because the idle
  // gap exceeds idle_cap and the load check keeps ctrl_interval below it.
  always_comb begin
    if (rst_ni && stage_valid[S_VHOME] && record[S_VHOME].advance && idle
        && stage_valid[S_FHOME] && record[S_FHOME].issue.op == SOP_SEND) begin
      assume (record[S_FHOME].issue.ctx != record[S_VHOME].issue.ctx);
    end
  end

  // ---------------------------------------------------------------------------
  // RAM rows of the watched aggregate and flow, and the retired-row histories
  // ---------------------------------------------------------------------------

  localparam int unsigned SEND_HISTORY = S_VIEW_HI - S_WB_SEND;
  localparam int unsigned FLOW_HISTORY = F_VIEW_HI - S_WB_FLOW;

  // V on 82 bits, the high bits as stage 13 writes them back
  logic [VT_EXT_W-1:0] wb_vt;

  assign wb_vt = {wb_send_row.sig.vt_high, wb_send_row.vt};

  logic     [VT_EXT_W-1:0]                  stored_vt_q;
  cs_frow_t                                 stored_flow_q;
  logic     [SEND_HISTORY:1]                send_history_valid_q;
  logic     [SEND_HISTORY:1][CTX_W-1:0]     send_history_ctx_q;
  logic     [SEND_HISTORY:1][VT_EXT_W-1:0]  send_history_vt_q;
  logic     [FLOW_HISTORY:1]                flow_history_valid_q;
  logic     [FLOW_HISTORY:1][FLOW_W-1:0]    flow_history_idx_q;
  cs_frow_t [FLOW_HISTORY:1]                flow_history_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_vt_q          <= '0;
      stored_flow_q        <= '0;
      send_history_valid_q <= '0;
      send_history_ctx_q   <= '0;
      send_history_vt_q    <= '0;
      flow_history_valid_q <= '0;
      flow_history_idx_q   <= '0;
      flow_history_row_q   <= '0;
    end else begin
      if (wb_send_valid && wb_send_ctx == watch_ctx_q) stored_vt_q <= wb_vt;
      if (wb_flow_valid && wb_flow_idx == watch_flow_q) stored_flow_q <= wb_flow_row;
      send_history_valid_q <= {send_history_valid_q[SEND_HISTORY-1:1], wb_send_valid};
      send_history_ctx_q   <= {send_history_ctx_q[SEND_HISTORY-1:1], wb_send_ctx};
      send_history_vt_q    <= {send_history_vt_q[SEND_HISTORY-1:1], wb_vt};
      flow_history_valid_q <= {flow_history_valid_q[FLOW_HISTORY-1:1], wb_flow_valid};
      flow_history_idx_q   <= {flow_history_idx_q[FLOW_HISTORY-1:1], wb_flow_idx};
      flow_history_row_q   <= {flow_history_row_q[FLOW_HISTORY-1:1], wb_flow_row};
    end
  end

  // Operations that entered stage 10 in the last TRAIL cycles, newest first
  logic    [TRAIL:1]             trail_valid_q;
  cs_sop_e [TRAIL:1]             trail_op_q;
  logic    [TRAIL:1][ CTX_W-1:0] trail_ctx_q;
  logic    [TRAIL:1][FLOW_W-1:0] trail_flow_q;
  logic    [TRAIL:1]             trail_send_q;
  logic    [TRAIL:1]             trail_flow_touch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trail_valid_q      <= '0;
      trail_op_q         <= {TRAIL{SOP_NONE}};
      trail_ctx_q        <= '0;
      trail_flow_q       <= '0;
      trail_send_q       <= '0;
      trail_flow_touch_q <= '0;
    end else begin
      trail_valid_q      <= {trail_valid_q[TRAIL-1:1], in_valid_i};
      trail_op_q         <= {trail_op_q[TRAIL-1:1], in_op_i.issue.op};
      trail_ctx_q        <= {trail_ctx_q[TRAIL-1:1], in_op_i.issue.ctx};
      trail_flow_q       <= {trail_flow_q[TRAIL-1:1], in_op_i.issue.flow};
      trail_send_q       <= {trail_send_q[TRAIL-1:1], touch_send};
      trail_flow_touch_q <= {trail_flow_touch_q[TRAIL-1:1], touch_flow};
    end
  end

  // Match flags and merged rows. The merged rows of the watched aggregate and
  // flow are their RAM rows when the operation enters stage 10. A write-back
  // since its merge comes from an operation among its match flags, so the
  // pacer does not read the merged field then. A CTX_OPEN comes with V
  // cleared, as cs_rate records it, and does not read V.
  always_comb begin
    op = in_op_i;
    if (in_op_i.issue.op == SOP_OPEN) begin
      {op.srow.sig.vt_high, op.srow.vt} = '0;
    end else if (in_op_i.issue.ctx == watch_ctx_q) begin
      {op.srow.sig.vt_high, op.srow.vt} = stored_vt_q;
    end
    if (in_op_i.issue.flow == watch_flow_q) op.frow = stored_flow_q;
    for (int k = 1; k <= S_FWD_SEND; k++) begin
      op.match_send[k] = touch_send && trail_send_q[k] && trail_ctx_q[k] == in_op_i.issue.ctx;
    end
    for (int k = 1; k <= S_FWD_FLOW; k++) begin
      op.match_flow[k] = touch_flow && trail_flow_touch_q[k]
          && trail_flow_q[k] == in_op_i.issue.flow;
    end
  end

  // Views: the pacer's own stages, then the retired rows. Only V and its high
  // bits are read from the sender view here, the rest is free.
  always_comb begin
    send_view = send_fill_i;
    send_view[S_WB_SEND].vt = pacer_send_view[S_WB_SEND].vt;
    send_view[S_WB_SEND].sig.vt_high = pacer_send_view[S_WB_SEND].sig.vt_high;
    for (int j = 1; j <= SEND_HISTORY; j++) begin
      {send_view[S_WB_SEND+j].sig.vt_high, send_view[S_WB_SEND+j].vt} = send_history_vt_q[j];
    end
    flow_view = flow_fill_i;
    for (int p = F_VIEW_LO; p <= S_WB_FLOW; p++) flow_view[p] = pacer_flow_view[p];
    for (int j = 1; j <= FLOW_HISTORY; j++) flow_view[S_WB_FLOW+j] = flow_history_row_q[j];
  end

  // ---------------------------------------------------------------------------
  // Serial rows of the watched aggregate and flow
  // ---------------------------------------------------------------------------

  // F and the binding of the watched flow after every operation past stage 13
  cs_frow_t tag_q;
  logic     tag_passed;

  assign tag_passed = holds_flow(stage_valid[S_FHOME+1], stage_op[S_FHOME+1])
      && stage_flow[S_FHOME+1] == watch_flow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_q <= '0;
    else if (tag_passed) tag_q <= tag(pacer_flow_view[S_FHOME+1]);
  end

  // What each home stage must read: V after every operation past stage 12,
  // F and the binding after every one past 13, the last deadline after every
  // one past 17
  logic     [VT_EXT_W-1:0] serial_vt;
  cs_frow_t            serial_tag;
  cs_frow_t            after_tag;
  logic     [ T_W-1:0] serial_deadline;
  logic                watched_v;
  logic                watched_f;
  logic                watched_idle;
  logic                watched_d;

  assign serial_vt = (wb_send_valid && wb_send_ctx == watch_ctx_q) ? wb_vt : stored_vt_q;
  assign serial_tag = tag_passed ? tag(pacer_flow_view[S_FHOME+1]) : tag_q;
  assign serial_deadline = (wb_flow_valid && wb_flow_idx == watch_flow_q)
      ? wb_flow_row.last_deadline : stored_flow_q.last_deadline;

  assign watched_v = holds_send(stage_valid[S_VHOME], stage_op[S_VHOME])
      && record[S_VHOME].issue.ctx == watch_ctx_q;
  assign watched_f = holds_flow(stage_valid[S_FHOME], stage_op[S_FHOME])
      && stage_flow[S_FHOME] == watch_flow_q;
  assign watched_idle = holds_flow(stage_valid[S_VHOME], stage_op[S_VHOME])
      && stage_flow[S_VHOME] == watch_flow_q;
  assign watched_d = holds_flow(stage_valid[S_DHOME], stage_op[S_DHOME])
      && stage_flow[S_DHOME] == watch_flow_q;

  // The idle branch of stage 12 needs F and the binding after the operation
  // now at stage 13 too
  assign after_tag = watched_f ? tag(flow_new) : serial_tag;

  // V after one operation, the stage-12 update of cs_pacer on the 82-bit
  // values with serial inputs. The increment and the burst are taken as the
  // pacer registered them, and the margin and its compares are formed here.
  function automatic logic [VT_EXT_W-1:0] advance_vt(cs_s_op_t rec, logic [VT_EXT_W-1:0] vt_in,
                                                     cs_frow_t flow_row, logic idle_gap,
                                                     logic [VT_W-1:0] inc,
                                                     logic [VT_W-1:0] credit);
    logic                finish_valid;
    logic [VT_EXT_W-1:0] finish;
    logic [VT_EXT_W-1:0] lead;
    logic                finish_ahead;
    logic [  VT_EXT_W:0] lead_credit;
    finish_valid = flow_row.binding.bound && !flow_row.binding.lost
        && flow_row.binding.ctx == rec.issue.ctx && flow_row.binding.epoch == rec.srow.cfg.epoch;
    finish = {flow_row.binding.finish_high, flow_row.finish};
    lead = finish - vt_in;
    finish_ahead = finish_valid && lead < (VT_EXT_W'(1) << (VT_W - 1));
    lead_credit = {1'b0, lead} + (VT_EXT_W + 1)'(credit);
    if (rec.issue.op == SOP_OPEN) return '0;
    if (!rec.advance) return vt_in;
    if (!idle_gap) return vt_in + VT_EXT_W'(inc);
    if (!finish_ahead) return vt_in + VT_EXT_W'((inc < credit) ? inc : credit);
    if (lead_credit < (VT_EXT_W + 1)'(inc)) return finish + VT_EXT_W'(credit);
    return vt_in + VT_EXT_W'(inc);
  endfunction

  logic [VT_EXT_W-1:0] expected_vt;
  logic [VT_EXT_W-1:0] expected_idle_vt;

  assign expected_vt = advance_vt(record[S_VHOME], serial_vt, '0, idle, increment, burst);
  assign expected_idle_vt = advance_vt(record[S_VHOME], serial_vt, after_tag, idle, increment,
                                       burst);

  // Properties
  always_comb begin
    if (rst_ni) begin
      // The idle branch reads F, which is compared when the flow is the
      // watched one, and the high bits of V
      if (watched_v) begin
        if (record[S_VHOME].issue.op != SOP_OPEN) assert (vt_old == serial_vt[VT_W-1:0]);
        if (record[S_VHOME].advance && idle) assert (vt_high_old == serial_vt[VT_EXT_W-1:VT_W]);
        if (!(record[S_VHOME].advance && idle)) assert (vt_new == expected_vt[VT_W-1:0]);
      end
      if (watched_v && watched_idle && record[S_VHOME].advance && idle) begin
        assert (vt_new == expected_idle_vt[VT_W-1:0]);
      end
      if (watched_f) assert (tag(flow_old) == serial_tag);
      if (watched_d) assert (deadline_old == serial_deadline);
    end
  end

  // ---------------------------------------------------------------------------
  // State lemmas
  // ---------------------------------------------------------------------------

  logic newer;
  logic far;

  always_comb begin
    if (rst_ni) begin
      // The newest retired rows are the RAM rows
      newer = 1'b0;
      for (int j = 1; j <= SEND_HISTORY; j++) begin
        if (send_history_valid_q[j] && send_history_ctx_q[j] == watch_ctx_q) begin
          if (!newer) assert (send_history_vt_q[j] == stored_vt_q);
          newer = 1'b1;
        end
      end
      newer = 1'b0;
      for (int j = 1; j <= FLOW_HISTORY; j++) begin
        if (flow_history_valid_q[j] && flow_history_idx_q[j] == watch_flow_q) begin
          if (!newer) assert (flow_history_row_q[j] == stored_flow_q);
          newer = 1'b1;
        end
      end

      // The newest flow row past stage 14 holds the serial F and binding
      newer = 1'b0;
      for (int p = S_FHOME + 2; p <= S_WB_FLOW; p++) begin
        if (holds_flow(stage_valid[p], stage_op[p]) && stage_flow[p] == watch_flow_q) begin
          if (!newer) assert (tag(pacer_flow_view[p]) == tag_q);
          newer = 1'b1;
        end
      end
      if (!newer) assert (tag(stored_flow_q) == tag_q);
      if (holds_flow(stage_valid[S_RSP], stage_op[S_RSP])) begin
        assert (wb_flow_valid && wb_flow_idx == stage_flow[S_RSP]
            && wb_flow_row == pacer_flow_view[S_RSP]);
      end else begin
        assert (!wb_flow_valid);
      end

      // An operation with no older one of its row past the home stage still
      // carries the merged row, which is then the RAM row. The high bits of V
      // are merged up to their write-back at stage 13.
      for (int p = S_VINC + 1; p <= S_WB_SEND; p++) begin
        if (holds_send(stage_valid[p], stage_op[p]) && record[p].issue.ctx == watch_ctx_q
            && stage_op[p] != SOP_OPEN) begin
          far = 1'b1;
          for (int k = 1; k <= S_FWD_SEND; k++) begin
            if (p + k > S_VHOME && record[p].match_send[k]) far = 1'b0;
          end
          if (far) begin
            if (p <= S_VHOME) assert (record[p].srow.vt == stored_vt_q[VT_W-1:0]);
            assert (record[p].srow.sig.vt_high == stored_vt_q[VT_EXT_W-1:VT_W]);
          end
        end
      end
      for (int p = S_VINC + 1; p <= S_FHOME; p++) begin
        if (holds_flow(stage_valid[p], stage_op[p]) && stage_flow[p] == watch_flow_q) begin
          far = 1'b1;
          for (int k = 1; k <= S_FWD_FLOW; k++) begin
            if (p + k > S_FHOME && record[p].match_flow[k]) far = 1'b0;
          end
          if (far) assert (record[p].frow == stored_flow_q);
        end
      end
      // Stage 13 hands on the last deadline of the row it read, which is
      // final unless that row's operation had not yet passed stage 17
      for (int p = S_FHOME + 1; p <= S_DHOME; p++) begin
        if (holds_flow(stage_valid[p], stage_op[p]) && stage_flow[p] == watch_flow_q) begin
          far = 1'b1;
          for (int k = 1; k <= S_DHOME - S_FHOME; k++) begin
            if (late_match_flow[p][k]) far = 1'b0;
          end
          if (far) begin
            assert (pacer_flow_view[p].last_deadline == stored_flow_q.last_deadline);
          end
        end
      end

      // Only a send advances
      for (int p = S_VINC + 1; p <= S_FHOME; p++) begin
        if (stage_valid[p] && record[p].advance) assert (stage_op[p] == SOP_SEND);
      end

      // The trail matches the stages and the histories, and the match flags
      // of every stage name the operations ahead
      for (int j = 1; j <= LATE; j++) begin
        assert (stage_valid[S_VINC+j] == trail_valid_q[j]);
        if (trail_valid_q[j]) begin
          assert (stage_op[S_VINC+j] == trail_op_q[j]);
          assert (stage_flow[S_VINC+j] == trail_flow_q[j]);
        end
      end
      for (int p = S_VINC + 1; p <= S_FHOME; p++) begin
        if (trail_valid_q[p-S_VINC]) begin
          assert (record[p].issue.ctx == trail_ctx_q[p-S_VINC]);
          for (int k = 1; k <= S_FWD_SEND; k++) begin
            assert (record[p].match_send[k] == (trail_send_q[p-S_VINC]
                && trail_send_q[p-S_VINC+k] && trail_ctx_q[p-S_VINC+k] == trail_ctx_q[p-S_VINC]));
          end
          for (int k = 1; k <= S_FWD_FLOW; k++) begin
            assert (record[p].match_flow[k] == (trail_flow_touch_q[p-S_VINC]
                && trail_flow_touch_q[p-S_VINC+k]
                && trail_flow_q[p-S_VINC+k] == trail_flow_q[p-S_VINC]));
          end
        end
      end
      for (int p = S_FHOME + 1; p <= S_RSP; p++) begin
        if (trail_valid_q[p-S_VINC]) begin
          for (int k = 1; k <= S_FWD_FLOW; k++) begin
            if (p - S_VINC + k <= TRAIL) begin
              assert (late_match_flow[p][k] == (trail_flow_touch_q[p-S_VINC]
                  && trail_flow_touch_q[p-S_VINC+k]
                  && trail_flow_q[p-S_VINC+k] == trail_flow_q[p-S_VINC]));
            end
          end
        end
      end
      for (int j = 1; j <= TRAIL; j++) begin
        assert (trail_send_q[j] == holds_send(trail_valid_q[j], trail_op_q[j]));
        assert (trail_flow_touch_q[j] == holds_flow(trail_valid_q[j], trail_op_q[j]));
        if (trail_send_q[j]) assert (32'(trail_ctx_q[j]) < NUM_CTX);
        if (trail_flow_touch_q[j]) assert (32'(trail_flow_q[j]) < NUM_FLOW);
      end
      for (int j = 1; j <= SEND_HISTORY; j++) begin
        assert (send_history_valid_q[j] == trail_send_q[S_WB_SEND-S_VINC+j]);
        if (send_history_valid_q[j]) begin
          assert (send_history_ctx_q[j] == trail_ctx_q[S_WB_SEND-S_VINC+j]);
        end
      end
      if (holds_send(stage_valid[S_WB_SEND], stage_op[S_WB_SEND])) begin
        assert (wb_send_valid && wb_send_ctx == record[S_WB_SEND].issue.ctx);
      end else begin
        assert (!wb_send_valid);
      end
      for (int j = 1; j <= FLOW_HISTORY; j++) begin
        assert (flow_history_valid_q[j] == trail_flow_touch_q[LATE+j]);
        if (flow_history_valid_q[j]) assert (flow_history_idx_q[j] == trail_flow_q[LATE+j]);
      end
    end
  end

endmodule
