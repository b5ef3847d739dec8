// forwarding proof on cs_pacer, simulation form: V (with the idle credit), F
// and the binding, and the last deadline read at their home stages equal the
// values a serial run leaves in every aggregate's and flow's shadow
module sva_pacer_forwarding
  import cs_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,

    // Stage 12, home of V
    input logic                  v_valid_i,
    input cs_s_op_t              v_op_i,
    input logic     [  VT_W-1:0] vt_old_i,
    input logic     [VT_HIGH_W-1:0] vt_high_old_i,
    input logic     [  VT_W-1:0] vt_new_i,
    input logic                  idle_i,
    input logic     [  VT_W-1:0] increment_i,
    input logic     [  VT_W-1:0] burst_i,

    // Stage 13, home of F and the binding
    input logic                  f_valid_i,
    input cs_s_op_t              f_op_i,
    input cs_frow_t              flow_old_i,
    input cs_frow_t              flow_new_i,

    // Stage 17, home of the last deadline
    input logic     [   T_W-1:0] deadline_old_i,

    // Write-backs
    input logic                  wb_send_valid_i,
    input logic     [ CTX_W-1:0] wb_send_ctx_i,
    input cs_srow_t              wb_send_row_i,
    input logic                  wb_flow_valid_i,
    input logic     [FLOW_W-1:0] wb_flow_idx_i,
    input cs_frow_t              wb_flow_row_i
);

  localparam int unsigned CLAMP_DELAY = S_DHOME - S_FHOME;

  function automatic cs_frow_t tag(cs_frow_t row);
    cs_frow_t kept;
    kept               = row;
    kept.last_deadline = '0;
    return kept;
  endfunction

  // The stage-12 update of V on the 82-bit values. The increment and the
  // burst are taken as the pacer formed them, and everything derived from
  // them (the margin and its compares) is formed here.
  function automatic logic [VT_EXT_W-1:0] advance_vt(cs_s_op_t rec, logic [VT_EXT_W-1:0] vt_in,
                                                     logic finish_known, cs_frow_t flow_row,
                                                     logic idle_gap, logic [VT_W-1:0] inc,
                                                     logic [VT_W-1:0] credit);
    logic                  finish_valid;
    logic [VT_EXT_W-1:0]   finish;
    logic [VT_EXT_W-1:0]   lead;
    logic                  finish_ahead;
    logic [VT_EXT_W:0]     lead_credit;
    finish_valid = finish_known && flow_row.binding.bound && !flow_row.binding.lost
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

  function automatic logic holds_flow(cs_sop_e kind);
    return kind inside {SOP_SEND, SOP_JOIN, SOP_SCRUB, SOP_OPEN};
  endfunction

  // A CTX_OPEN comes with a cleared sender row and does not read V. Its
  // visit of one flow row counts as a flow operation.
  // Shadows: V as last written back, F and the binding as last left by
  // stage 13, the last deadline as last written back. Operations whose rows
  // were rebuilt after a RAM error are not compared, and their updates
  // restart the shadow.
  logic     [VT_EXT_W-1:0] vt_shadow    [int unsigned];
  cs_frow_t              tag_shadow     [int unsigned];
  logic     [   T_W-1:0] deadline_shadow[int unsigned];

  logic                  v_check;
  logic                  v_known;
  logic     [VT_EXT_W-1:0] vt_serial;
  logic                  idle_known;
  cs_frow_t              idle_tag;
  logic     [VT_EXT_W-1:0] vt_expected;
  logic                  f_flow;
  logic                  f_check;
  cs_frow_t              tag_serial;
  logic                  d_check;
  logic                  d_known;
  logic     [   T_W-1:0] deadline_serial;

  // Flow operations from stage 13 to the clamp at stage 17
  logic     [CLAMP_DELAY-1:0]             clamp_valid_q;
  logic     [CLAMP_DELAY-1:0][FLOW_W-1:0] clamp_flow_q;

  assign f_flow  = f_valid_i && holds_flow(f_op_i.issue.op);
  assign f_check = f_flow && !f_op_i.mem.flow_dbe && !f_op_i.mem.flow_lost
      && tag_shadow.exists(int'(f_op_i.issue.flow));
  assign d_check = clamp_valid_q[CLAMP_DELAY-1];

  always_comb begin
    v_check = v_valid_i && !(v_op_i.issue.op inside {SOP_NONE, SOP_SKIP})
        && !v_op_i.mem.send_poison && !v_op_i.mem.cfg_lost;
    v_known = 1'b0;
    vt_serial = '0;
    if (v_check && wb_send_valid_i && wb_send_ctx_i == v_op_i.issue.ctx) begin
      v_known   = 1'b1;
      vt_serial = {wb_send_row_i.sig.vt_high, wb_send_row_i.vt};
    end else if (v_check && vt_shadow.exists(int'(v_op_i.issue.ctx))) begin
      v_known   = 1'b1;
      vt_serial = vt_shadow[int'(v_op_i.issue.ctx)];
    end

    // The idle branch needs F after the operation now at stage 13 too
    idle_known = 1'b0;
    idle_tag   = '0;
    if (f_flow && f_op_i.issue.flow == v_op_i.issue.flow) begin
      idle_known = 1'b1;
      idle_tag   = tag(flow_new_i);
    end else if (tag_shadow.exists(int'(v_op_i.issue.flow))) begin
      idle_known = 1'b1;
      idle_tag   = tag_shadow[int'(v_op_i.issue.flow)];
    end
    vt_expected = advance_vt(v_op_i, vt_serial, idle_known, idle_tag, idle_i, increment_i, burst_i);

    // The assertion samples its consequent every cycle, so read the shadow only where it exists
    tag_serial = '0;
    if (tag_shadow.exists(int'(f_op_i.issue.flow))) tag_serial = tag_shadow[int'(f_op_i.issue.flow)];

    d_known = 1'b0;
    deadline_serial = '0;
    if (wb_flow_valid_i && wb_flow_idx_i == clamp_flow_q[CLAMP_DELAY-1]) begin
      d_known         = 1'b1;
      deadline_serial = wb_flow_row_i.last_deadline;
    end else if (deadline_shadow.exists(int'(clamp_flow_q[CLAMP_DELAY-1]))) begin
      d_known         = 1'b1;
      deadline_serial = deadline_shadow[int'(clamp_flow_q[CLAMP_DELAY-1])];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vt_shadow.delete();
      tag_shadow.delete();
      deadline_shadow.delete();
      clamp_valid_q <= '0;
    end else begin
      if (wb_send_valid_i) begin
        vt_shadow[int'(wb_send_ctx_i)] = {wb_send_row_i.sig.vt_high, wb_send_row_i.vt};
      end
      if (f_flow) tag_shadow[int'(f_op_i.issue.flow)] = tag(flow_new_i);
      if (wb_flow_valid_i) deadline_shadow[int'(wb_flow_idx_i)] = wb_flow_row_i.last_deadline;
      clamp_valid_q <= {
        clamp_valid_q[CLAMP_DELAY-2:0], f_flow && !f_op_i.mem.flow_dbe && !f_op_i.mem.flow_lost
      };
      clamp_flow_q <= {clamp_flow_q[CLAMP_DELAY-2:0], f_op_i.issue.flow};
    end
  end

  forwarding_vt_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_check && v_known |->
      (vt_old_i == vt_serial[VT_W-1:0] || v_op_i.issue.op == SOP_OPEN)
      && (!(v_op_i.advance && idle_i) || vt_high_old_i == vt_serial[VT_EXT_W-1:VT_W])
      && (vt_new_i == vt_expected[VT_W-1:0] || (v_op_i.advance && idle_i && !idle_known)))
  else
    $error(
        "ctx %0d op %0d: V differs from the serial update (old %0h:%0h, serial %0h, new %0h, expected %0h)",
        $sampled(v_op_i.issue.ctx),
        $sampled(v_op_i.issue.op),
        $sampled(vt_high_old_i),
        $sampled(vt_old_i),
        $sampled(vt_serial),
        $sampled(vt_new_i),
        $sampled(vt_expected)
    );

  forwarding_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_check |-> tag(
      flow_old_i
  ) == tag_serial)
  else
    $error(
        "flow %0d op %0d: F or binding differs from the serial update",
        f_op_i.issue.flow,
        f_op_i.issue.op
    );

  forwarding_deadline_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_check && d_known |->
      deadline_old_i == deadline_serial)
  else
    $error(
        "flow %0d: last deadline differs from the serial update", clamp_flow_q[CLAMP_DELAY-1]
    );

endmodule

bind cs_pacer sva_pacer_forwarding u_sva_pacer_forwarding (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .v_valid_i        (valid_q[S_VHOME]),
    .v_op_i           (op12_q),
    .vt_old_i         (vt_old),
    .vt_high_old_i    (vt_high_old),
    .vt_new_i         (vt_new),
    .idle_i           (idle_q),
    .increment_i      (increment_q),
    .burst_i          (burst_q),
    .f_valid_i        (valid_q[S_FHOME]),
    .f_op_i           (op13_q),
    .flow_old_i       (flow_old),
    .flow_new_i       (late13.frow),
    .deadline_old_i   (deadline_old),
    .wb_send_valid_i  (wb_send_valid_o),
    .wb_send_ctx_i    (wb_send_ctx_o),
    .wb_send_row_i    (wb_send_row_o),
    .wb_flow_valid_i  (wb_flow_valid_o),
    .wb_flow_idx_i    (wb_flow_idx_o),
    .wb_flow_row_i    (wb_flow_row_o)
);
