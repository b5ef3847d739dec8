// One cs_bm_linkfc under random XOFF changes, credit returns, enables, soft
// resets and MAC readies, checked against the PFC and credit rules
module tb_cs_bm_linkfc_env
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG    = BM_CFG_DEFAULT,
    parameter string      NAME   = "default",
    parameter int         CYCLES = 20000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int NI = CFG.num_input;
  localparam int NP = CFG.num_prio;
  localparam int COUNT_MAX = 16383;
  localparam int QUIET_CYCLES = 200;
  localparam int STALL_CYCLES = 9000;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                                    rst_n;
  logic                                                    soft_reset;
  cs_bm_conf_t                                             conf;
  logic              [NUM_INPUT_MAX-1:0]                   input_enable;
  logic              [          T_W-1:0]                   t_ns;
  logic              [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff;
  logic                                                    free_valid;
  cs_bm_free_t                                             free;
  logic                                                    credit_ret_valid;
  cs_bm_credit_ret_t                                       credit_ret;
  logic              [           NI-1:0]                   pfc_valid;
  cs_bm_pfc_t        [           NI-1:0]                   pfc;
  logic              [           NI-1:0]                   pfc_ready;
  logic              [           NI-1:0]                   credit_valid;
  cs_bm_credit_t     [           NI-1:0]                   credit;
  logic              [           NI-1:0]                   credit_ready;

  cs_bm_linkfc #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .soft_reset_i      (soft_reset),
      .conf_i            (conf),
      .input_enable_i    (input_enable),
      .t_ns_i            (t_ns),
      .xoff_i            (xoff),
      .free_valid_i      (free_valid),
      .free_i            (free),
      .credit_ret_valid_i(credit_ret_valid),
      .credit_ret_i      (credit_ret),
      .pfc_tx_valid_o    (pfc_valid),
      .pfc_tx_o          (pfc),
      .pfc_tx_ready_i    (pfc_ready),
      .credit_tx_valid_o (credit_valid),
      .credit_tx_o       (credit),
      .credit_tx_ready_i (credit_ready)
  );

  int errors = 0;
  longint cycle = 0;
  int pfc_takes = 0;
  int refreshes = 0;
  int set_takes = 0;
  int increment_takes = 0;
  int stalled_sums = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s: cycle %0d: %s", NAME, cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Model state, updated at every rising edge from the values of the cycle
  // ---------------------------------------------------------------------------

  bit                  running = 1'b0;

  // PFC: the state that the payload must show, and the refresh clock
  logic          [7:0] pause_last       [NI];
  bit                  pfc_valid_last   [NI];
  bit                  pfc_taken_last   [NI];
  bit                  armed            [NI];
  longint              take_cycle       [NI];
  longint              deadline         [NI];
  longint              take_time        [NI];
  bit                  deadline_pending [NI];
  longint              t_last;

  // Credits: sets still owed in order, and returns not yet sent
  int                  sets_owed        [NI];
  int                  owed_count       [NI] [8];
  longint              returned         [NI] [8];
  longint              received         [NI] [8];
  bit                  credit_valid_last[NI];
  bit                  credit_ready_last[NI];
  cs_bm_credit_t       credit_last      [NI];
  bit                  live_last        [NI];
  bit                  set_taken_before [NI] [8];
  int                  last_prio        [NI];
  bit                  soft_reset_last;

  function automatic logic [7:0] pause_of(int i);
    logic [7:0] pause = '0;
    if (!conf.credit_mode[i]) begin
      for (int p = 0; p < NP; p++) begin
        pause[p] = xoff[i][p] && conf.lossless[i][p];
      end
    end
    return pause;
  endfunction

  function automatic bit live(int i);
    return conf.credit_mode[i] && input_enable[i];
  endfunction

  always @(posedge clk_i) begin
    if (!rst_n) begin
      for (int i = 0; i < NI; i++) begin
        pause_last[i]        = '0;
        pfc_valid_last[i]    = 1'b0;
        pfc_taken_last[i]    = 1'b0;
        armed[i]             = 1'b0;
        deadline_pending[i]  = 1'b0;
        sets_owed[i]         = 0;
        credit_valid_last[i] = 1'b0;
        credit_ready_last[i] = 1'b0;
        live_last[i]         = 1'b0;
        last_prio[i]         = 7;
        for (int p = 0; p < 8; p++) begin
          returned[i][p] = 0;
          received[i][p] = 0;
          set_taken_before[i][p] = 1'b0;
        end
      end
    end else if (running) begin
      cycle++;
      for (int i = 0; i < NI; i++) begin
        check_pfc(i);
        check_credit(i);
      end
      t_last = t_ns;
      soft_reset_last = soft_reset;
    end
  end

  // The payload shows the state of the same cycle. It must be offered in
  // the first cycle that shows a new state, and a request without a new
  // state is a refresh. A refresh is raised in the cycle after t_ns reaches
  // the take time plus REFRESH_NS (as it stands the cycle after the take),
  // and no sooner than three cycles after the take.
  task automatic check_pfc(int i);
    logic [7:0] shown = pause_of(i);
    logic [7:0] class_enable = '0;
    bit changed = shown != pause_last[i];
    bit rising = pfc_valid[i] && (!pfc_valid_last[i] || pfc_taken_last[i]);
    bit due;
    if (deadline_pending[i]) begin
      deadline[i] = take_time[i] + longint'(conf.refresh_ns);
      deadline_pending[i] = 1'b0;
    end
    due = armed[i] && pause_last[i] != '0 && t_last >= deadline[i] && cycle >= take_cycle[i] + 3;
    if (!conf.credit_mode[i]) begin
      for (int p = 0; p < NP; p++) begin
        class_enable[p] = conf.lossless[i][p];
      end
    end
    if (pfc[i].class_enable != class_enable) begin
      fail($sformatf(
           "input %0d class_enable %02h, expected %02h", i, pfc[i].class_enable, class_enable));
    end
    for (int p = 0; p < 8; p++) begin
      if (pfc[i].pause_time[p] != (shown[p] ? conf.pause_quanta : 16'd0)) begin
        fail($sformatf(
             "input %0d pause_time[%0d] %0d with XOFF %0b", i, p, pfc[i].pause_time[p], shown[p]));
      end
    end
    if (changed && !pfc_valid[i]) begin
      fail($sformatf("input %0d: XOFF state changed without a request", i));
    end
    if (pfc_valid_last[i] && !pfc_taken_last[i] && !pfc_valid[i]) begin
      fail($sformatf("input %0d: PFC request withdrawn", i));
    end
    if (rising && !changed && !due) begin
      fail($sformatf("input %0d: PFC request with no change and no refresh due", i));
    end
    if (due && !pfc_valid[i] && !(pfc_valid_last[i] && !pfc_taken_last[i])) begin
      fail($sformatf("input %0d: refresh late", i));
    end
    if (rising && !changed) begin
      refreshes++;
    end
    pfc_valid_last[i] = pfc_valid[i];
    pfc_taken_last[i] = pfc_valid[i] && pfc_ready[i];
    if (pfc_taken_last[i]) begin
      pfc_takes++;
      armed[i]            = 1'b1;
      take_cycle[i]       = cycle;
      take_time[i]        = longint'(t_ns);
      deadline_pending[i] = 1'b1;
    end
    pause_last[i] = shown;
  endtask

  // Sets come first after an enable or a soft reset, in priority order and
  // with the configured credits. Increments carry returns that came after
  // the set of their priority was taken, and while the input stayed enabled.
  task automatic check_credit(int i);
    bit is_live = live(i);
    bit take = credit_valid[i] && credit_ready[i];
    bit fresh = credit_valid[i] && !(credit_valid_last[i] && !credit_ready_last[i]);

    // Priorities with credits to send take turns, from the one after the
    // last transfer taken
    if (fresh && !credit[i].set && sets_owed[i] == 0) begin
      int expected = -1;
      for (int step = 8; step >= 1; step--) begin
        int candidate = (last_prio[i] + step) % 8;
        if (candidate < NP && returned[i][candidate] > received[i][candidate]) begin
          expected = candidate;
        end
      end
      if (int'(credit[i].prio) != expected) begin
        fail($sformatf(
             "input %0d: increment for priority %0d, expected priority %0d",
             i,
             credit[i].prio,
             expected
             ));
      end
    end
    if (take) begin
      last_prio[i] = int'(credit[i].prio);
    end

    // Returns of this cycle count once the set of their priority has been
    // taken in an earlier cycle, so they are counted ahead of this cycle's take
    for (int p = 0; p < NP; p++) begin
      int count = 0;
      if (free_valid && int'(free.input_idx) == i && int'(free.prio) == p) begin
        count++;
      end
      if (credit_ret_valid && int'(credit_ret.input_idx) == i && int'(credit_ret.prio) == p) begin
        count++;
      end
      if (is_live && !soft_reset && set_taken_before[i][p]) begin
        returned[i][p] += count;
      end
    end

    if (credit_valid[i] && !is_live) begin
      fail($sformatf("input %0d: credit transfer while not an enabled credit input", i));
    end
    if (credit_valid_last[i] && !credit_ready_last[i] && live_last[i] && is_live
        && !soft_reset_last) begin
      if (!credit_valid[i]) begin
        fail($sformatf("input %0d: credit transfer withdrawn", i));
      end else if (credit[i].prio != credit_last[i].prio || credit[i].set != credit_last[i].set)
      begin
        fail($sformatf("input %0d: waiting credit transfer changed priority or kind", i));
      end else if (!credit[i].set && credit[i].count < credit_last[i].count) begin
        fail($sformatf("input %0d: waiting credit count went down", i));
      end
    end
    if (take) begin
      int p = int'(credit[i].prio);
      if (p >= NP) begin
        fail($sformatf("input %0d: credit transfer for priority %0d", i, p));
      end else if (credit[i].set) begin
        set_takes++;
        if (sets_owed[i] == 0 || p != NP - sets_owed[i]) begin
          fail($sformatf("input %0d: set transfer for priority %0d out of order", i, p));
        end else if (credit[i].count != conf.credits[i][p]) begin
          fail($sformatf(
               "input %0d: set of priority %0d carries %0d, expected %0d",
               i,
               p,
               credit[i].count,
               conf.credits[i][p]
               ));
        end
        sets_owed[i]--;
        set_taken_before[i][p] = 1'b1;
      end else begin
        increment_takes++;
        if (sets_owed[i] != 0) begin
          fail($sformatf("input %0d: increment ahead of the sets", i));
        end
        if (credit[i].count == 0) begin
          fail($sformatf("input %0d: empty increment", i));
        end
        received[i][p] += credit[i].count;
        if (received[i][p] > returned[i][p]) begin
          fail($sformatf(
               "input %0d priority %0d: %0d credits sent for %0d returned",
               i,
               p,
               received[i][p],
               returned[i][p]
               ));
        end
      end
    end

    // A new epoch drops what was not sent
    if (is_live && (!live_last[i] || soft_reset)) begin
      sets_owed[i] = NP;
      for (int p = 0; p < 8; p++) begin
        set_taken_before[i][p] = 1'b0;
        received[i][p] = 0;
        returned[i][p] = 0;
      end
    end else if (!is_live) begin
      sets_owed[i] = 0;
      for (int p = 0; p < 8; p++) begin
        set_taken_before[i][p] = 1'b0;
        received[i][p] = 0;
        returned[i][p] = 0;
      end
    end
    credit_valid_last[i] = credit_valid[i];
    credit_ready_last[i] = credit_ready[i];
    credit_last[i]       = credit[i];
    live_last[i]         = is_live;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus, driven after each falling edge
  // ---------------------------------------------------------------------------

  task automatic new_configuration();
    for (int i = 0; i < NI; i++) begin
      if (!input_enable[i]) begin
        conf.credit_mode[i] = $urandom_range(0, 2) == 0;
        for (int p = 0; p < NP; p++) begin
          conf.lossless[i][p] = $urandom_range(0, 1);
          conf.credits[i][p]  = COUNT_W'($urandom_range(72, 2000));
        end
      end
    end
    conf.pause_quanta = QUANTA_W'($urandom());
    conf.refresh_ns   = REFRESH_W'($urandom_range(0, 120));
  endtask

  task automatic drive(input bit quiet);
    // XOFF changes, mostly slow
    for (int i = 0; i < NI; i++) begin
      for (int p = 0; p < NP; p++) begin
        if ($urandom_range(0, 60) == 0) begin
          xoff[i][p] = !xoff[i][p];
        end
      end
    end
    t_ns = t_ns + T_W'($urandom_range(0, 4));
    if ($urandom_range(0, 2000) == 0) begin
      // Into the next high word, near its start or near its end
      t_ns = {t_ns[T_W-1:32] + 1'b1, 32'($urandom_range(0, 80))};
      if ($urandom_range(0, 1) == 0) begin
        t_ns[31:0] = 32'hFFFF_FFFF - 32'($urandom_range(0, 80));
      end
    end

    // Enables, mode changes while disabled, soft resets
    soft_reset = 1'b0;
    if (!quiet) begin
      if ($urandom_range(0, 400) == 0) begin
        input_enable[$urandom_range(0, NI-1)] ^= 1'b1;
      end
      if ($urandom_range(0, 1500) == 0) begin
        new_configuration();
      end
      if ($urandom_range(0, 3000) == 0) begin
        soft_reset = 1'b1;
      end
    end

    // Returns
    free_valid = !quiet && $urandom_range(0, 2) == 0;
    free.input_idx = INPUT_W'($urandom_range(0, NI - 1));
    free.prio = PRIO_W'($urandom_range(0, NP - 1));
    free.addr = ADDR_W'($urandom());
    credit_ret_valid = 1'b0;
    credit_ret.input_idx = INPUT_W'($urandom_range(0, NI - 1));
    credit_ret.prio = PRIO_W'($urandom_range(0, NP - 1));
    if (!quiet && conf.credit_mode[credit_ret.input_idx] && $urandom_range(0, 3) == 0) begin
      credit_ret_valid = 1'b1;
    end

    // MACs and senders
    for (int i = 0; i < NI; i++) begin
      pfc_ready[i]    = quiet || $urandom_range(0, 3) != 0;
      credit_ready[i] = quiet || $urandom_range(0, 2) != 0;
    end

  endtask

  // One sender that takes nothing for long enough that its sum passes the
  // largest count of one transfer
  task automatic stall_phase();
    @(negedge clk_i);
    drive(1'b1);
    input_enable[0] = 1'b0;
    @(negedge clk_i);
    drive(1'b1);
    conf.credit_mode[0] = 1'b1;
    @(negedge clk_i);
    drive(1'b1);
    input_enable[0] = 1'b1;
    repeat (20) begin
      @(negedge clk_i);
      drive(1'b1);
    end
    for (int step = 0; step < STALL_CYCLES; step++) begin
      @(negedge clk_i);
      drive(1'b1);
      credit_ready[0]      = 1'b0;
      free_valid           = 1'b1;
      free.input_idx       = '0;
      free.prio            = '0;
      credit_ret_valid     = 1'b1;
      credit_ret.input_idx = '0;
      credit_ret.prio      = '0;
    end
    @(negedge clk_i);
    drive(1'b1);
    if (credit_valid[0] !== 1'b1 || credit[0].count != COUNT_W'(COUNT_MAX)) begin
      fail($sformatf("stalled sender: count %0d, expected the largest", credit[0].count));
    end
    stalled_sums++;
  endtask

  // At the end every return has been sent
  task automatic check_drained();
    for (int i = 0; i < NI; i++) begin
      if (live(i)) begin
        if (sets_owed[i] != 0) begin
          fail($sformatf("input %0d: %0d sets never sent", i, sets_owed[i]));
        end
        for (int p = 0; p < NP; p++) begin
          if (received[i][p] != returned[i][p]) begin
            fail($sformatf(
                 "input %0d priority %0d: %0d credits sent for %0d returned",
                 i,
                 p,
                 received[i][p],
                 returned[i][p]
                 ));
          end
        end
      end
    end
  endtask

  initial begin
    done_o           = 1'b0;
    errors_o         = 0;
    rst_n            = 1'b0;
    soft_reset       = 1'b0;
    conf             = '0;
    input_enable     = '0;
    t_ns             = T_W'(64'h0000_0000_FFFF_F000);
    xoff             = '0;
    free_valid       = 1'b0;
    free             = '0;
    credit_ret_valid = 1'b0;
    credit_ret       = '0;
    pfc_ready        = '0;
    credit_ready     = '0;
    t_last           = 0;
    wait (start_i === 1'b1);
    new_configuration();
    repeat (3) @(negedge clk_i);
    rst_n   = 1'b1;
    running = 1'b1;
    for (int step = 0; step < CYCLES; step++) begin
      @(negedge clk_i);
      drive(1'b0);
    end
    stall_phase();
    for (int step = 0; step < QUIET_CYCLES; step++) begin
      @(negedge clk_i);
      drive(1'b1);
    end
    check_drained();
    if (pfc_takes == 0 || refreshes == 0 || set_takes == 0 || increment_takes == 0
        || stalled_sums == 0) begin
      fail($sformatf(
           "stimulus too thin: %0d PFC takes, %0d refreshes, %0d sets, %0d increments",
           pfc_takes,
           refreshes,
           set_takes,
           increment_takes
           ));
    end
    $display("%s: %0d PFC takes, %0d refreshes, %0d sets, %0d increments, %0d errors", NAME,
             pfc_takes, refreshes, set_takes, increment_takes, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
