// Random admissions, releases, sops cut at once and frees on one
// cs_bm_account against a counter model that follows the admission and release
// rules cell by cell, and counts a sop cut at once with its stored cell only. The bench drives the unit as the ingress does: the target
// of an operation one cycle ahead, the operation itself in the decision stage.
module tb_cs_bm_account_checker
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_FORMAL,
    parameter string NAME = "accounting",
    parameter int COVER_POINTS = 20
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   admissions_o,
    output int   releases_o,
    output int   frees_o,
    output int   cover_o     [COVER_POINTS]
);

  localparam int NI = CFG.num_input;
  localparam int NQ = CFG.num_prio;

  typedef enum int {
    COV_RESERVED_FULL,
    COV_POOL_FULL,
    COV_POOL_OVER,
    COV_INPUT_FULL,
    COV_INPUT_OVER,
    COV_HEADROOM_FULL,
    COV_HEADROOM_OVER,
    COV_CREDIT_FULL,
    COV_CREDIT_OVER,
    COV_FREE_WITH_ADMISSION,
    COV_FREE_WITH_RELEASE,
    COV_BACK_TO_BACK,
    COV_XOFF_ON,
    COV_XOFF_OFF,
    COV_XOFF_HEADROOM,
    COV_CUT_RESERVED,
    COV_CUT_SHARED,
    COV_CUT_HEADROOM,
    COV_FREE_WITH_CUT,
    COV_CUT_PART_RESERVED
  } cover_e;

  typedef struct {
    int occ[NI][NQ];
    int shared[NI][NQ];
    int hdr[NI][NQ];
    int in_shared[NI];
    int pool;
  } state_t;

  typedef enum int {
    OP_NONE,
    OP_ADMIT,
    OP_RELEASE,
    OP_CUT
  } op_e;

  logic                                                  soft_reset;
  cs_bm_conf_t                                           conf;
  logic            [      INPUT_W-1:0]                   target_input;
  logic            [       PRIO_W-1:0]                   target_prio;
  cs_bm_admit_t                                          take;
  logic                                                  op_admit;
  logic                                                  op_release;
  logic            [      CELLS_W-1:0]                   release_cells;
  cs_bm_decision_t                                       decision;
  logic                                                  free_valid;
  logic            [      INPUT_W-1:0]                   free_input;
  logic            [       PRIO_W-1:0]                   free_prio;
  cs_bm_occ_t                                            occ;
  logic            [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff;

  cs_bm_account #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_reset_i   (soft_reset),
      .conf_i         (conf),
      .target_input_i (target_input),
      .target_prio_i  (target_prio),
      .take_i         (take),
      .op_admit_i     (op_admit),
      .op_release_i   (op_release),
      .release_cells_i(release_cells),
      .decision_o     (decision),
      .free_valid_i   (free_valid),
      .free_input_i   (free_input),
      .free_prio_i    (free_prio),
      .occ_o          (occ),
      .xoff_o         (xoff)
  );

  // Model state after each of the last cycles, newest first. The unit's
  // counters show the state after the cycle before last.
  state_t state;
  state_t history      [ $];
  bit     xoff_model   [NI] [NQ];
  int     cycle;
  int     quiet;
  op_e    next_op;
  int     next_input;
  int     next_prio;
  int     next_cells;
  int     next_release;
  op_e    after_op;
  int     after_input;
  int     after_prio;
  int     after_cells;
  op_e    last_op;
  int     last_input;
  int     last_prio;
  int     op_percent;
  int     free_percent;
  int     big_percent;
  int     phase_left;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors_o++;
    $error("%s, cycle %0d: %s", NAME, cycle, message);
  endtask

  function automatic state_t empty_state();
    state_t result;
    foreach (result.occ[i, p]) begin
      result.occ[i][p] = 0;
      result.shared[i][p] = 0;
      result.hdr[i][p] = 0;
    end
    foreach (result.in_shared[i]) result.in_shared[i] = 0;
    result.pool = 0;
    return result;
  endfunction

  // A configuration with small pools, so that every boundary is met often.
  // At the formal size one input and priority stays below the 32 cells.
  localparam bit SMALL = CFG.num_cell < 256;
  localparam int TH_MAX = SMALL ? 14 : 40;
  localparam int THN_MAX = SMALL ? 10 : 30;
  localparam int MIN_MAX = SMALL ? 3 : 6;
  localparam int HEADROOM_MAX = SMALL ? 6 : 12;
  localparam int CREDITS_MAX = SMALL ? 14 : 30;

  task automatic random_conf();
    int shared_size;
    conf = '0;
    conf.t_h = COUNT_W'($urandom_range(0, TH_MAX));
    conf.t_h_n = COUNT_W'($urandom_range(0, THN_MAX));
    conf.hyst_pool = COUNT_W'($urandom_range(0, int'(conf.t_h)));
    conf.hyst_input = COUNT_W'($urandom_range(0, int'(conf.t_h_n)));
    shared_size = int'(conf.t_h) + $urandom_range(0, 10);
    conf.shared_size = COUNT_W'(shared_size);
    conf.pause_quanta = 16'hffff;
    conf.refresh_ns = 100000;
    for (int i = 0; i < NI; i++) begin
      conf.credit_mode[i] = chance(30);
      for (int p = 0; p < NQ; p++) begin
        conf.lossless[i][p] = chance(50);
        conf.reserved[i][p] = COUNT_W'($urandom_range(0, MIN_MAX));
        conf.headroom[i][p] = COUNT_W'($urandom_range(0, HEADROOM_MAX));
        conf.credits[i][p] = COUNT_W'($urandom_range(2, CREDITS_MAX));
        conf.xoff[i][p] = COUNT_W'($urandom_range(1, 15));
        conf.xon[i][p] = COUNT_W'($urandom_range(0, int'(conf.xoff[i][p])));
      end
    end
  endtask

  // Admission of n cells of (i,p): the model's decision, and the counters. A
  // sop cut at once is decided for n cells and counts one, in the reserved
  // pool if the decision took a reserved cell, else where the rest went.
  task automatic admit_model(input int i, input int p, input int n, input bit cut, output bit admit,
                             output cs_bm_iev_e kind);
    int reserved;
    int take_reserved;
    int rest;
    int cells;
    int placed;
    cells = cut ? 1 : n;
    if (conf.credit_mode[i]) begin
      admit = (state.occ[i][p] + n <= int'(conf.credits[i][p]));
      kind  = admit ? IEV_ADMIT : IEV_CREDIT;
      if (state.occ[i][p] + n == int'(conf.credits[i][p])) cover_o[COV_CREDIT_FULL]++;
      if (state.occ[i][p] + n == int'(conf.credits[i][p]) + 1) cover_o[COV_CREDIT_OVER]++;
      if (admit) state.occ[i][p] += cells;
      return;
    end
    reserved = state.occ[i][p] - state.shared[i][p] - state.hdr[i][p];
    take_reserved = int'(conf.reserved[i][p]) - reserved;
    if (take_reserved > n) take_reserved = n;
    if (take_reserved < 0) take_reserved = 0;
    rest   = n - take_reserved;
    placed = cut ? int'(take_reserved == 0) : rest;
    admit  = 1;
    kind   = IEV_ADMIT;
    if (rest == 0) begin
      if (reserved + n == int'(conf.reserved[i][p])) cover_o[COV_RESERVED_FULL]++;
      state.occ[i][p] += cells;
    end else if (state.pool + rest <= int'(conf.t_h)
                 && state.in_shared[i] + rest <= int'(conf.t_h_n)) begin
      if (state.pool + rest == int'(conf.t_h)) cover_o[COV_POOL_FULL]++;
      if (state.in_shared[i] + rest == int'(conf.t_h_n)) cover_o[COV_INPUT_FULL]++;
      if (cut && take_reserved > 0) cover_o[COV_CUT_PART_RESERVED]++;
      state.occ[i][p] += cells;
      state.shared[i][p] += placed;
      state.in_shared[i] += placed;
      state.pool += placed;
    end else begin
      if (state.pool + rest == int'(conf.t_h) + 1) cover_o[COV_POOL_OVER]++;
      if (state.in_shared[i] + rest == int'(conf.t_h_n) + 1) cover_o[COV_INPUT_OVER]++;
      if (conf.lossless[i][p] && state.hdr[i][p] + rest <= int'(conf.headroom[i][p])) begin
        if (state.hdr[i][p] + rest == int'(conf.headroom[i][p])) cover_o[COV_HEADROOM_FULL]++;
        if (cut && take_reserved > 0) cover_o[COV_CUT_PART_RESERVED]++;
        state.occ[i][p] += cells;
        state.hdr[i][p] += placed;
      end else begin
        admit = 0;
        kind  = conf.lossless[i][p] ? IEV_HEADROOM : IEV_LOSSY;
        if (conf.lossless[i][p] && state.hdr[i][p] + rest == int'(conf.headroom[i][p]) + 1)
          cover_o[COV_HEADROOM_OVER]++;
      end
    end
  endtask

  // Cells leave headroom first, then the shared pool, then the reserved pool
  task automatic release_model(input int i, input int p, input int cells);
    for (int k = 0; k < cells; k++) begin
      if (state.hdr[i][p] > 0) begin
        state.hdr[i][p]--;
      end else if (state.shared[i][p] > 0) begin
        state.shared[i][p]--;
        state.in_shared[i]--;
        state.pool--;
      end
      state.occ[i][p]--;
    end
  endtask

  // XOFF from the counters two cycles back, as the unit registers it
  task automatic update_xoff(input state_t counters);
    for (int i = 0; i < NI; i++) begin
      for (int p = 0; p < NQ; p++) begin
        bit active;
        bit levels_on;
        bit on;
        bit off;
        bit next;
        active = !conf.credit_mode[i] && conf.lossless[i][p];
        levels_on = counters.shared[i][p] >= int'(conf.xoff[i][p])
            || counters.in_shared[i] >= int'(conf.t_h_n) || counters.pool >= int'(conf.t_h);
        on = levels_on || counters.hdr[i][p] > 0;
        off = counters.hdr[i][p] == 0 && counters.shared[i][p] <= int'(conf.xon[i][p])
            && counters.in_shared[i] <= int'(conf.t_h_n) - int'(conf.hyst_input)
            && counters.pool <= int'(conf.t_h) - int'(conf.hyst_pool);
        next = active && (on || (xoff_model[i][p] && !off));
        if (next && !xoff_model[i][p]) cover_o[COV_XOFF_ON]++;
        if (next && !xoff_model[i][p] && !levels_on) cover_o[COV_XOFF_HEADROOM]++;
        if (!next && xoff_model[i][p]) cover_o[COV_XOFF_OFF]++;
        xoff_model[i][p] = next;
      end
    end
  endtask

  task automatic check_outputs();
    state_t seen;
    seen = history[1];
    for (int i = 0; i < NI; i++) begin
      if (int'(occ.input_shared[i]) != seen.in_shared[i]) begin
        fail($sformatf(
             "input %0d shared use %0d, model %0d", i, occ.input_shared[i], seen.in_shared[i]));
      end
      for (int p = 0; p < NQ; p++) begin
        if (int'(occ.occupancy[i][p]) != seen.occ[i][p] || int'(occ.shared_use[i][p])
            != seen.shared[i][p] || int'(occ.headroom_use[i][p]) != seen.hdr[i][p]) begin
          fail($sformatf(
               "(%0d,%0d) occ %0d shared %0d hdr %0d, model %0d %0d %0d",
               i,
               p,
               occ.occupancy[i][p],
               occ.shared_use[i][p],
               occ.headroom_use[i][p],
               seen.occ[i][p],
               seen.shared[i][p],
               seen.hdr[i][p]
               ));
        end
        if (xoff[i][p] !== xoff_model[i][p]) begin
          fail($sformatf("(%0d,%0d) xoff %b, model %b", i, p, xoff[i][p], xoff_model[i][p]));
        end
      end
    end
    if (int'(occ.pool_use) != seen.pool) begin
      fail($sformatf("pool use %0d, model %0d", occ.pool_use, seen.pool));
    end
  endtask

  function automatic int random_cells(int least);
    if (chance(big_percent)) return $urandom_range(least, SMALL ? 12 : 72);
    return $urandom_range(least, 6);
  endfunction

  // One cycle: the operation chosen a cycle ago, a free, the next operation
  task automatic step();
    bit model_admit;
    cs_bm_iev_e model_kind;
    state_t admitted_from;
    int release_count;
    int free_i;
    int free_p;
    bit do_free;
    int tries;

    op_admit   = 1'b0;
    op_release = 1'b0;
    free_valid = 1'b0;
    soft_reset = 1'b0;

    // Soft reset now and then, with a new configuration while nothing runs
    if (quiet == 0 && chance(1) && chance(20)) begin
      soft_reset = 1'b1;
      state = empty_state();
      next_op = OP_NONE;
      after_op = OP_NONE;
      quiet = 4;
      phase_left = 0;
    end else begin
      // The new configuration comes after the counters have cleared
      if (quiet == 4) random_conf();
      if (quiet > 0) quiet--;
      if (phase_left == 0) begin
        phase_left   = $urandom_range(100, 800);
        op_percent   = $urandom_range(30, 100);
        free_percent = $urandom_range(10, 90);
        big_percent  = chance(30) ? 20 : 0;
      end
      phase_left--;

      // Operation of this cycle
      release_count = 0;
      if (next_op == OP_ADMIT) begin
        op_admit = 1'b1;
      end else if (next_op == OP_CUT) begin
        // The ingress names the cells it did not store, which the unit must
        // not count
        release_count = next_cells - 1;
        op_admit = 1'b1;
        op_release = 1'b1;
      end else if (next_op == OP_RELEASE && next_release > 0) begin
        release_count = next_release;
        op_release = 1'b1;
      end

      // A free of a cell counted before this cycle
      do_free = 0;
      if (chance(free_percent)) begin
        for (tries = 0; tries < 8 && !do_free; tries++) begin
          free_i = $urandom_range(NI - 1);
          free_p = $urandom_range(NQ - 1);
          if (chance(40) && next_op != OP_NONE) begin
            free_i = next_input;
            free_p = next_prio;
          end
          do_free = state.occ[free_i][free_p] - ((op_release && !op_admit && free_i == next_input
              && free_p == next_prio) ? release_count : 0) > 0;
        end
      end
      if (do_free) begin
        free_valid = 1'b1;
        free_input = INPUT_W'(free_i);
        free_prio  = PRIO_W'(free_p);
      end

      // The model: the decision first, then the operation, then the free
      if (op_admit) begin
        admitted_from = state;
        admit_model(next_input, next_prio, next_cells, op_release, model_admit, model_kind);
        #1;
        if (decision.admit !== model_admit || (decision.kind !== model_kind)) begin
          fail($sformatf(
               "(%0d,%0d) %0d cells: decision %b %s, model %b %s",
               next_input,
               next_prio,
               next_cells,
               decision.admit,
               decision.kind.name(),
               model_admit,
               model_kind.name()
               ));
        end
        admissions_o++;
        if (last_op == OP_ADMIT && last_input == next_input && last_prio == next_prio)
          cover_o[COV_BACK_TO_BACK]++;
        if (do_free && model_admit && free_i == next_input && free_p == next_prio) begin
          if (op_release) cover_o[COV_FREE_WITH_CUT]++;
          else cover_o[COV_FREE_WITH_ADMISSION]++;
        end
      end
      if (op_admit && op_release) begin
        if (model_admit) begin
          if (state.shared[next_input][next_prio] != admitted_from.shared[next_input][next_prio])
            cover_o[COV_CUT_SHARED]++;
          else if (state.hdr[next_input][next_prio] != admitted_from.hdr[next_input][next_prio])
            cover_o[COV_CUT_HEADROOM]++;
          else cover_o[COV_CUT_RESERVED]++;
        end
      end else if (op_release) begin
        release_model(next_input, next_prio, release_count);
        releases_o++;
        if (do_free && free_i == next_input && free_p == next_prio)
          cover_o[COV_FREE_WITH_RELEASE]++;
      end
      if (do_free) begin
        release_model(free_i, free_p, 1);
        frees_o++;
      end
      last_op = op_admit ? OP_ADMIT : (op_release ? OP_RELEASE : OP_NONE);
      last_input = next_input;
      last_prio = next_prio;

      // The operation of the next cycle has its target read now, and the one
      // after it is taken now
      next_op = after_op;
      next_input = after_input;
      next_prio = after_prio;
      next_cells = after_cells;
      after_op = OP_NONE;
      if (quiet == 0 && chance(op_percent)) begin
        after_op = chance(75) ? OP_ADMIT : (chance(50) ? OP_RELEASE : OP_CUT);
        if (chance(40)) begin
          after_input = next_input;
          after_prio  = next_prio;
        end else begin
          after_input = $urandom_range(NI - 1);
          after_prio  = $urandom_range(NQ - 1);
        end
        after_cells = random_cells(after_op == OP_CUT ? 2 : 1);
      end
    end

    // The release goes out with its target, sized on the counters as they
    // stand after this cycle
    next_release = 0;
    if (next_op == OP_CUT) begin
      next_release = next_cells - 1;
    end else if (next_op == OP_RELEASE && state.occ[next_input][next_prio] > 0) begin
      next_release = $urandom_range(
          1, state.occ[next_input][next_prio] < 8 ? state.occ[next_input][next_prio] : 8);
    end
    target_input = INPUT_W'(next_input);
    target_prio = PRIO_W'(next_prio);
    release_cells = CELLS_W'(next_release);
    take.input_idx = INPUT_W'(after_input);
    take.prio = PRIO_W'(after_prio);
    take.cells = CELLS_W'(after_cells);
  endtask

  initial begin
    errors_o = 0;
    admissions_o = 0;
    releases_o = 0;
    frees_o = 0;
    foreach (cover_o[k]) cover_o[k] = 0;
    cycle = 0;
    quiet = 4;
    next_op = OP_NONE;
    next_input = 0;
    next_prio = 0;
    next_cells = 1;
    after_op = OP_NONE;
    after_input = 0;
    after_prio = 0;
    after_cells = 1;
    last_op = OP_NONE;
    phase_left = 0;
    op_admit = 1'b0;
    op_release = 1'b0;
    release_cells = '0;
    free_valid = 1'b0;
    free_input = '0;
    free_prio = '0;
    soft_reset = 1'b0;
    target_input = '0;
    target_prio = '0;
    take = '0;
    random_conf();
    state = empty_state();
    foreach (xoff_model[i, p]) xoff_model[i][p] = 0;
    repeat (3) history.push_front(state);
    forever begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) begin
        op_admit = 1'b0;
        op_release = 1'b0;
        free_valid = 1'b0;
        soft_reset = 1'b0;
        next_op = OP_NONE;
        after_op = OP_NONE;
        quiet = 4;
        state = empty_state();
        history.delete();
        repeat (3) history.push_front(state);
        foreach (xoff_model[i, p]) xoff_model[i][p] = 0;
      end else begin
        check_outputs();
        if (run_i) begin
          step();
        end else begin
          op_admit = 1'b0;
          op_release = 1'b0;
          free_valid = 1'b0;
          soft_reset = 1'b0;
          next_op = OP_NONE;
          after_op = OP_NONE;
        end
        // XOFF registered at this edge reads the counters of this cycle. A soft
        // reset clears it and drops the record written at this edge.
        if (soft_reset) begin
          foreach (xoff_model[i, p]) xoff_model[i][p] = 0;
          history[0] = state;
        end else begin
          update_xoff(history[1]);
        end
        history.push_front(state);
        history.pop_back();
      end
    end
  end

endmodule
