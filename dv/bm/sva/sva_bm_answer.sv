// answer proof, simulation form: every cell presented is answered once, in
// order per input, within the take bound plus the three cycles of the answer
module sva_bm_answer
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               init_done_o,
    input logic           [CFG.num_input-1:0] cell_valid_i,
    input logic                               enq_rsp_valid_o,
    input cs_bm_enq_rsp_t                     enq_rsp_o,
    input logic                               take,
    input logic           [      INPUT_W-1:0] take_input
);

  localparam int unsigned NUM_INPUT = CFG.num_input;

  // A cell has at most in_depth - 1 cells of its own input ahead of it, and
  // round robin lets every other input take one cell before each of them and
  // before the cell itself. A cell is taken in every cycle but the slots of
  // stall operations. Each input has at most one of those while a cell waits,
  // because its next stall needs a take and then stall_cycles cycles with the
  // input's queue empty.
  localparam int unsigned TAKE_MAX = CFG.in_depth * CFG.num_input + CFG.num_input;
  localparam int unsigned ANSWER_DELAY = 3;
  localparam int unsigned ANSWER_MAX = TAKE_MAX + ANSWER_DELAY;

  // The cells of an input queue stay through a soft reset, but answers in
  // flight may not, so the checks stop at the first soft reset.
  logic init_seen_q;
  logic stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      stopped_q   <= 1'b0;
    end else begin
      if (init_done_o) init_seen_q <= 1'b1;
      if (init_seen_q && !init_done_o) stopped_q <= 1'b1;
    end
  end

  // Age of every cell waiting for its answer, in cycles with init done
  int unsigned waiting        [NUM_INPUT] [$];
  int unsigned oldest         [NUM_INPUT];
  logic        answer_extra_q;
  logic        answer_late_q;
  int unsigned late_age_q;

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned i;
    if (!rst_ni) begin
      for (int n = 0; n < NUM_INPUT; n++) begin
        waiting[n].delete();
      end
      answer_extra_q <= 1'b0;
      answer_late_q  <= 1'b0;
      late_age_q     <= 0;
    end else if (!stopped_q) begin
      answer_extra_q <= 1'b0;
      answer_late_q  <= 1'b0;
      if (enq_rsp_valid_o) begin
        i = int'(enq_rsp_o.input_idx);
        if (i >= NUM_INPUT || waiting[i].size() == 0) begin
          answer_extra_q <= 1'b1;
        end else begin
          if (waiting[i][0] > ANSWER_MAX) begin
            answer_late_q <= 1'b1;
            late_age_q    <= waiting[i][0];
          end
          void'(waiting[i].pop_front());
        end
      end
      for (int n = 0; n < NUM_INPUT; n++) begin
        if (init_done_o) for (int k = 0; k < waiting[n].size(); k++) waiting[n][k]++;
        if (cell_valid_i[n]) waiting[n].push_back(0);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_INPUT; n++) begin
      oldest[n] = (stopped_q || waiting[n].size() == 0) ? 0 : waiting[n][0];
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  answer_delay_a :
  assert property (disable iff (!rst_ni)
      take |-> ##ANSWER_DELAY enq_rsp_valid_o && enq_rsp_o.input_idx == $past(
      take_input, ANSWER_DELAY
  ))
  else $error("a cell taken without its answer %0d cycles later", ANSWER_DELAY);

  answer_taken_a :
  assert property (disable iff (!rst_ni) enq_rsp_valid_o |-> $past(take, ANSWER_DELAY))
  else $error("enq_rsp without a cell taken %0d cycles before", ANSWER_DELAY);

  answer_once_a :
  assert property (disable iff (!rst_ni) !answer_extra_q)
  else $error("enq_rsp for input %0d, which has no cell waiting", $past(enq_rsp_o.input_idx));

  answer_bound_a :
  assert property (disable iff (!rst_ni) !answer_late_q)
  else
    $error(
        "a cell was answered %0d cycles after it was presented, bound %0d", late_age_q, ANSWER_MAX
    );

  for (genvar n = 0; n < NUM_INPUT; n++) begin : g_input
    answer_waiting_a :
    assert property (disable iff (!rst_ni) oldest[n] <= ANSWER_MAX)
    else $error("input %0d: a cell has waited %0d cycles without an answer", n, oldest[n]);
  end

endmodule

bind cs_bm_top sva_bm_answer #(
    .CFG(CFG)
) u_sva_bm_answer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_o    (init_done_o),
    .cell_valid_i   (cell_valid_i),
    .enq_rsp_valid_o(enq_rsp_valid_o),
    .enq_rsp_o      (enq_rsp_o),
    .take           (u_ingress.take),
    .take_input     (INPUT_W'(u_ingress.winner))
);
