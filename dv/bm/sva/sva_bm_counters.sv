// counters proof, simulation form: the occupancy counters equal the cells
// they count, and the shared, headroom, input-shared and pool counters add up
module sva_bm_counters
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               init_done,
    input logic                               soft_reset,
    input cs_bm_conf_t                        conf,
    input cs_bm_occ_t                         occ,
    input logic           [CFG.num_input-1:0] cell_valid_i,
    input cs_bm_cell_t    [CFG.num_input-1:0] cell_i,
    input logic                               enq_rsp_valid_o,
    input cs_bm_enq_rsp_t                     enq_rsp_o,
    input logic                               free_valid,
    input cs_bm_free_t                        free
);

  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NQ = CFG.num_prio;

  // The counters lag the answers and the deqs by a few cycles, so the
  // occupancy is compared once neither has happened for this many cycles.
  localparam int unsigned SETTLE = 4;

  // A soft reset clears the counters while answers of cells taken before it
  // may still come, so the occupancy check stops at the first one.
  logic init_seen_q;
  logic stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      stopped_q   <= 1'b0;
    end else begin
      if (init_done) init_seen_q <= 1'b1;
      if (init_seen_q && !init_done) stopped_q <= 1'b1;
    end
  end

  // Cells waiting for their answer, and per input the packet being stored:
  // its priority, the cells reserved at its sop and those stored so far
  cs_bm_cell_t arrived  [NI] [ $];
  logic        open     [NI];
  int unsigned open_prio[NI];
  int unsigned reserved [NI];
  int unsigned kept     [NI];
  int          count    [NI] [NQ];
  int unsigned quiet_q;

  always @(posedge clk_i or negedge rst_ni) begin
    cs_bm_cell_t taken;
    int unsigned i;
    if (!rst_ni) begin
      for (int n = 0; n < NI; n++) begin
        arrived[n].delete();
        open[n] = 1'b0;
        for (int p = 0; p < NQ; p++) count[n][p] = 0;
      end
      quiet_q <= 0;
    end else begin
      quiet_q <= (enq_rsp_valid_o || free_valid) ? 0 : ((quiet_q < SETTLE) ? quiet_q + 1 : quiet_q);

      // Answers: a stored sop reserves its packet's cells, a packet that
      // ends short of them gives the rest back
      if (enq_rsp_valid_o && int'(enq_rsp_o.input_idx) < NI
          && arrived[int'(enq_rsp_o.input_idx)].size() != 0) begin
        i = int'(enq_rsp_o.input_idx);
        taken = arrived[i].pop_front();
        if (!enq_rsp_o.drop) begin
          if (!open[i]) begin
            open[i]      = 1'b1;
            open_prio[i] = int'(taken.prio) % NQ;
            reserved[i]  = int'(cells_of(taken.length));
            kept[i]      = 0;
            count[i][open_prio[i]] += reserved[i];
          end
          kept[i]++;
          if (taken.eop || kept[i] >= reserved[i]) begin
            count[i][open_prio[i]] -= reserved[i] - kept[i];
            open[i] = 1'b0;
          end
        end else if (open[i] && taken.sop) begin
          count[i][open_prio[i]] -= reserved[i] - kept[i];
          open[i] = 1'b0;
        end
      end
      for (int n = 0; n < NI; n++) begin
        if (cell_valid_i[n]) arrived[n].push_back(cell_i[n]);
      end

      // Cells leaving
      if (free_valid && int'(free.input_idx) < NI && int'(free.prio) < NQ) begin
        count[int'(free.input_idx)][int'(free.prio)]--;
      end
    end
  end

  // The counters add up at every cycle
  logic counts_consistent;
  logic occupancy_settled;
  logic occupancy_matches;

  always_comb begin
    int unsigned pool_sum;
    int unsigned input_sum;
    counts_consistent = 1'b1;
    occupancy_matches = 1'b1;
    pool_sum = 0;
    for (int i = 0; i < NI; i++) begin
      input_sum = 0;
      for (int p = 0; p < NQ; p++) begin
        input_sum += int'(occ.shared_use[i][p]);
        if (int'(occ.shared_use[i][p]) + int'(occ.headroom_use[i][p]) > int'(occ.occupancy[i][p]))
          counts_consistent = 1'b0;
        if (conf.credit_mode[i] && (occ.shared_use[i][p] != '0 || occ.headroom_use[i][p] != '0))
          counts_consistent = 1'b0;
        if (!conf.credit_mode[i] && !conf.lossless[i][p] && occ.headroom_use[i][p] != '0)
          counts_consistent = 1'b0;
        if (int'(occ.occupancy[i][p]) != count[i][p]) occupancy_matches = 1'b0;
      end
      if (input_sum != int'(occ.input_shared[i])) counts_consistent = 1'b0;
      pool_sum += int'(occ.input_shared[i]);
    end
    if (pool_sum != int'(occ.pool_use)) counts_consistent = 1'b0;
    occupancy_settled = !stopped_q && quiet_q >= SETTLE;
  end

  default clocking @(posedge clk_i);
  endclocking

  counters_consistent_a :
  assert property (disable iff (!rst_ni || soft_reset) counts_consistent)
  else $error("shared, headroom, input-shared and pool counters do not add up");

  counters_occupancy_a :
  assert property (disable iff (!rst_ni) occupancy_settled |-> occupancy_matches)
  else $error("occupancy counters differ from the cells reserved and stored");

endmodule

bind cs_bm_top sva_bm_counters #(
    .CFG(CFG)
) u_sva_bm_counters (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done      (init_done),
    .soft_reset     (soft_reset),
    .conf           (conf),
    .occ            (occ),
    .cell_valid_i   (cell_valid_i),
    .cell_i         (cell_i),
    .enq_rsp_valid_o(enq_rsp_valid_o),
    .enq_rsp_o      (enq_rsp_o),
    .free_valid     (free_valid),
    .free           (free)
);
