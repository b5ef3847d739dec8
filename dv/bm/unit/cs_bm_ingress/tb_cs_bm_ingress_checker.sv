// Random packets, malformed sequences, enables, frees and resets on the
// ingress with its accounting and free list, against a model of the table of
// cell outcomes, the admission rules and the answer timing. The bench plays
// the senders (credit by credit), the control unit and the queues, which
// free the cells of appended packets at random.
module tb_cs_bm_ingress_checker
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_FORMAL,
    parameter string NAME = "ingress"
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   cells_o,
    output int   stored_o,
    output int   packets_o,
    output int   malformed_o,
    output int   dropped_o,
    output int   credit_returns_o,
    output int   soft_resets_o,
    output int   uncontended_o,
    output int   stalls_o,
    output int   stall_breaks_o,
    output int   stalls_waited_o,
    output int   stalls_credit_o,
    output int   stalls_lossy_o,
    output int   edge_kept_o,
    output int   edge_ended_o
);

  localparam int NI = CFG.num_input;
  localparam int NQ = CFG.num_prio;
  localparam int DELAY = CFG.free_delay;
  localparam int INIT_CYCLES = (CFG.free_delay > NI + 4) ? CFG.free_delay : NI + 4;
  localparam int MAX_CELLS = (CFG.max_len + CELL_BYTES - 1) / CELL_BYTES;
  localparam int STALL = CFG.stall_cycles;
  localparam int NO_AIM = -100;
  localparam int QUIET = 32'h7fff_ffff;

  typedef enum int {
    IN_IDLE,
    IN_STORED,
    IN_DROPPED,
    IN_SKIP
  } in_state_e;

  // A cell with an aim makes its sender wait for the cell's take, and then
  // present the next cell aim cycles after the last one that still stops the
  // stall count (take + STALL - 1).
  typedef struct {
    cs_bm_cell_t cell_in;
    int          presented;
    int          aim;
  } sent_t;

  // A cell to send, and the cycles the sender then stays quiet
  typedef struct {
    cs_bm_cell_t cell_in;
    int          gap;
    int          aim;
  } pending_t;

  typedef struct {
    int addr;
    int input_idx;
    int prio;
    int ready;
  } queued_t;

  typedef struct {
    int cycle;
    int input_idx;
    int prio;
  } free_event_t;

  // Per input model
  typedef struct {
    in_state_e state;
    bit        skip_credit;
    int        cells;
    int        stored;
    int        port;
    int        prio;
    int        length;
    int        first;
    int        next_addr;
    bit        chain;
  } input_model_t;

  // ---------------------------------------------------------------------------
  // The group
  // ---------------------------------------------------------------------------

  logic                                                    soft_reset;
  logic                                                    init_done;
  cs_bm_conf_t                                             conf;
  logic              [NUM_INPUT_MAX-1:0]                   input_enable;
  logic              [           NI-1:0]                   cell_valid;
  cs_bm_cell_t       [           NI-1:0]                   cell_in;
  logic              [           NI-1:0]                   cell_credit;
  logic                                                    enq_rsp_valid;
  cs_bm_enq_rsp_t                                          enq_rsp;
  logic                                                    free_valid;
  cs_bm_free_t                                             free;
  logic                                                    link_wr_valid;
  cs_bm_link_wr_t                                          link_wr;
  logic                                                    append_valid;
  cs_bm_pkt_t                                              append;
  logic                                                    in_event_valid;
  cs_bm_in_event_t                                         in_event;
  logic                                                    credit_ret_valid;
  cs_bm_credit_ret_t                                       credit_ret;
  logic                                                    err_valid;
  cs_bm_err_t                                              err;
  logic                                                    free_err_valid;
  cs_bm_err_t                                              free_err;
  logic                                                    free_sbe;
  cs_bm_occ_t                                              occ;
  logic              [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff;
  logic                                                    free_ready;
  logic              [       ADDR_W-1:0]                   free_addr;
  logic                                                    free_take;
  logic              [      INPUT_W-1:0]                   target_input;
  logic              [       PRIO_W-1:0]                   target_prio;
  cs_bm_admit_t                                            take;
  logic                                                    op_admit;
  logic                                                    op_release;
  logic              [      CELLS_W-1:0]                   release_cells;
  cs_bm_decision_t                                         decision;

  cs_bm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset),
      .init_done_i       (init_done),
      .input_enable_i    (input_enable),
      .credit_mode_i     (conf.credit_mode),
      .cell_valid_i      (cell_valid),
      .cell_i            (cell_in),
      .cell_credit_o     (cell_credit),
      .enq_rsp_valid_o   (enq_rsp_valid),
      .enq_rsp_o         (enq_rsp),
      .free_ready_i      (free_ready),
      .free_addr_i       (free_addr),
      .free_take_o       (free_take),
      .target_input_o    (target_input),
      .target_prio_o     (target_prio),
      .take_o            (take),
      .op_admit_o        (op_admit),
      .op_release_o      (op_release),
      .release_cells_o   (release_cells),
      .decision_i        (decision),
      .link_wr_valid_o   (link_wr_valid),
      .link_wr_o         (link_wr),
      .append_valid_o    (append_valid),
      .append_o          (append),
      .in_event_valid_o  (in_event_valid),
      .in_event_o        (in_event),
      .credit_ret_valid_o(credit_ret_valid),
      .credit_ret_o      (credit_ret),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  cs_bm_account #(
      .CFG(CFG)
  ) u_account (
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
      .free_input_i   (free.input_idx),
      .free_prio_i    (free.prio),
      .occ_o          (occ),
      .xoff_o         (xoff)
  );

  cs_bm_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_reset_i(soft_reset),
      .ready_o     (free_ready),
      .addr_o      (free_addr),
      .take_i      (free_take),
      .free_valid_i(free_valid),
      .free_addr_i (free.addr),
      .err_valid_o (free_err_valid),
      .err_o       (free_err),
      .sbe_o       (free_sbe)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------

  int           cycle;
  int           credits          [NI];
  pending_t     pending_cells    [NI]  [ $];
  sent_t        sent             [NI]  [ $];
  input_model_t model            [NI];
  int           occ_model        [NI]  [NQ];
  int           shared_model     [NI]  [NQ];
  int           hdr_model        [NI]  [NQ];
  int           in_shared_model  [NI];
  int           pool_model;
  free_event_t  free_events      [ $];
  int           next_model_cycle;
  bit           enable_history   [int] [NI];
  int           in_use_since     [int];
  int           freed_at         [int];
  queued_t      queued           [ $];
  int           soft_reset_at;
  int           last_take;
  int           init_low_at;
  bit           conf_pending;
  int           init_left;
  int           send_percent     [NI];
  int           free_percent;
  int           bad_percent;
  int           phase_left;
  int           open_percent;
  bit           long_pauses;
  int           quiet_until      [NI];
  bit           force_send       [NI];
  int           stall_count      [NI];
  bit           stall_ask        [NI];
  int           took_at          [NI];
  int           asked_at         [NI];
  int           ended_at         [NI];
  int           hold_at;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors_o++;
    if (errors_o < 20) $error("%s, cycle %0d: %s", NAME, cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration: pools that add up, small enough to fill
  // ---------------------------------------------------------------------------

  task automatic random_conf();
    int budget;
    int used;
    int input_sum;
    budget = CFG.num_cell - NI - DELAY;
    conf   = '0;
    used   = 0;
    for (int i = 0; i < NI; i++) begin
      conf.credit_mode[i] = chance(30);
      input_sum = 0;
      for (int p = 0; p < NQ; p++) begin
        conf.lossless[i][p] = chance(50);
        conf.reserved[i][p] = COUNT_W'($urandom_range(0, 3));
        conf.headroom[i][p] = COUNT_W'($urandom_range(0, 2 * MAX_CELLS));
        conf.credits[i][p] = COUNT_W'($urandom_range(MAX_CELLS, 2 * MAX_CELLS));
        conf.xoff[i][p] = COUNT_W'(8);
        conf.xon[i][p] = COUNT_W'(4);
        if (conf.credit_mode[i]) input_sum += int'(conf.credits[i][p]);
        else
          input_sum += int'(conf.reserved[i][p]) + (conf.lossless[i][p] ?
            int'(conf.headroom[i][p]) : 0);
      end
      // An input that does not fit gets no pools of its own
      if (used + input_sum > budget * 3 / 4) begin
        for (int p = 0; p < NQ; p++) begin
          conf.reserved[i][p] = '0;
          conf.headroom[i][p] = '0;
          conf.credits[i][p]  = COUNT_W'(MAX_CELLS);
        end
        conf.credit_mode[i] = 1'b0;
        input_sum = 0;
      end
      used += input_sum;
    end
    conf.shared_size = COUNT_W'(budget - used);
    conf.t_h = COUNT_W'($urandom_range(0, budget - used));
    conf.t_h_n = COUNT_W'($urandom_range(0, int'(conf.t_h)));
    conf.pause_quanta = 16'hffff;
    conf.refresh_ns = 100000;
  endtask

  // ---------------------------------------------------------------------------
  // Senders
  // ---------------------------------------------------------------------------

  function automatic cs_bm_cell_t make_cell(bit sop, bit eop, int port, int prio, int length);
    cs_bm_cell_t result;
    result.sop = sop;
    result.eop = eop;
    result.port = PORT_W'(port);
    result.prio = PRIO_W'(prio);
    result.length = LEN_W'(length);
    return result;
  endfunction

  // One packet, well formed or broken in one of the ways the table lists
  task automatic queue_packet(int i);
    int length;
    int cells;
    int port;
    int prio;
    int kind;
    int count;
    length = chance(70) ? $urandom_range(64, 300) : $urandom_range(64, CFG.max_len);
    port   = $urandom_range(CFG.num_port - 1);
    prio   = $urandom_range(NQ - 1);
    kind   = chance(bad_percent) ? $urandom_range(1, 10) : 0;
    if (kind == 0 && chance(open_percent)) kind = 11;
    case (kind)
      1: length = chance(50) ? $urandom_range(0, 63) : $urandom_range(CFG.max_len + 1, 16383);
      2: port = $urandom_range(CFG.num_port, 7);
      3: prio = $urandom_range(NQ, 7);
      default: ;
    endcase
    if (kind == 2 && CFG.num_port == 8) kind = 0;
    if (kind == 3 && NQ == 8) kind = 0;
    cells = (length + CELL_BYTES - 1) / CELL_BYTES;
    if (cells < 1) cells = 1;
    if (cells > MAX_CELLS + 2) cells = MAX_CELLS + 2;
    count = cells;
    case (kind)
      4: count = $urandom_range(1, cells);
      5: count = cells + $urandom_range(1, 3);
      default: ;
    endcase
    // A packet that stops before its last cell without eop, so that the next
    // sop comes inside it
    if (kind == 9) count = (cells > 1) ? $urandom_range(1, cells - 1) : 1;
    // A packet left open: its first cells, then a pause about as long as the
    // stall limit, so that some pauses end the packet and some do not
    if (kind == 11) begin
      if (cells == 1) begin
        length = $urandom_range(CELL_BYTES + 1, CFG.max_len);
        cells  = (length + CELL_BYTES - 1) / CELL_BYTES;
      end
      count = $urandom_range(1, cells - 1);
    end
    for (int k = 0; k < count; k++) begin
      bit eop;
      int cell_port;
      int cell_prio;
      eop = (k == count - 1);
      if ((kind == 6 || kind == 9 || kind == 11) && k == count - 1) eop = 0;
      // Later cells that name another port and priority, which the block
      // must not read
      cell_port = (kind == 10 && k > 0) ? $urandom_range(7) : port;
      cell_prio = (kind == 10 && k > 0) ? $urandom_range(7) : prio;
      pending_cells[i].push_back('{make_cell(k == 0, eop, cell_port, cell_prio, length), 0, NO_AIM
                                 });
    end
    // The pause ends a few cycles either side of the boundary, or anywhere
    if (kind == 11) begin
      if (chance(50)) pending_cells[i][$].aim = $urandom_range(0, 4) - 2;
      else if (long_pauses) pending_cells[i][$].gap = $urandom_range(2 * STALL, 4 * STALL + 12);
      else pending_cells[i][$].gap = $urandom_range(STALL / 2, 3 * STALL + 12);
    end
    // A stray cell without sop, also behind a sop that is rejected for its
    // length or index, where the input still skips to the next sop
    if (kind == 7 || (kind inside {[1 : 3]} && chance(50))) begin
      pending_cells[i].push_back('{make_cell(0, chance(50), port, prio, length), 0, NO_AIM});
    end
    // The eop of the next packet arrives with its sop: a cut at the sop
    if (kind == 8) begin
      length = $urandom_range(CELL_BYTES + 1, CFG.max_len);
      pending_cells[i].push_back('{make_cell(1, 1, port, prio, length), 0, NO_AIM});
    end
  endtask

  // Another input presents a sop cut at once in the given cycle, so that it
  // is taken in the last cycle of a stall count, next to the stall's slot.
  task automatic queue_cut_before(int i, int when);
    int k;
    int length;
    k = (i + $urandom_range(1, NI - 1)) % NI;
    if (pending_cells[k].size() == 0) queue_packet(k);
    if (!pending_cells[k][0].cell_in.sop || force_send[k] || cycle >= when || quiet_until[k] > when)
      return;
    length = $urandom_range(CELL_BYTES + 1, CFG.max_len);
    pending_cells[k].push_front(
        '{make_cell(1, 1, $urandom_range(CFG.num_port - 1), $urandom_range(NQ - 1), length), 0,
        NO_AIM});
    quiet_until[k] = when;
    force_send[k]  = 1'b1;
  endtask

  task automatic drive_senders();
    for (int i = 0; i < NI; i++) begin
      cell_valid[i] = 1'b0;
      if (pending_cells[i].size() == 0) queue_packet(i);
      if (credits[i] > 0 && cycle >= quiet_until[i] && (force_send[i] || chance(
              send_percent[i]
          ))) begin
        pending_t next;
        next = pending_cells[i].pop_front();
        cell_valid[i] = 1'b1;
        cell_in[i] = next.cell_in;
        quiet_until[i] = (next.aim == NO_AIM) ? cycle + next.gap : QUIET;
        force_send[i] = 1'b0;
        sent[i].push_back('{cell_in: cell_in[i], presented: cycle, aim: next.aim});
        credits[i]--;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------

  task automatic release_cells_model(int i, int p, int count);
    for (int k = 0; k < count; k++) begin
      if (hdr_model[i][p] > 0) begin
        hdr_model[i][p]--;
      end else if (shared_model[i][p] > 0) begin
        shared_model[i][p]--;
        in_shared_model[i]--;
        pool_model--;
      end
      occ_model[i][p]--;
    end
  endtask

  // A sop cut at once is decided for n cells and counts only its stored cell,
  // in the reserved pool if the decision took a reserved cell
  function automatic cs_bm_iev_e admit_model(int i, int p, int n, bit cut);
    int reserved;
    int take_reserved;
    int rest;
    int cells;
    int placed;
    cells = cut ? 1 : n;
    if (conf.credit_mode[i]) begin
      if (occ_model[i][p] + n > int'(conf.credits[i][p])) return IEV_CREDIT;
      occ_model[i][p] += cells;
      return IEV_ADMIT;
    end
    reserved = occ_model[i][p] - shared_model[i][p] - hdr_model[i][p];
    take_reserved = int'(conf.reserved[i][p]) - reserved;
    if (take_reserved > n) take_reserved = n;
    rest   = n - take_reserved;
    placed = cut ? int'(take_reserved <= 0) : rest;
    if (rest == 0) begin
      occ_model[i][p] += cells;
      return IEV_ADMIT;
    end
    if (pool_model + rest <= int'(conf.t_h) && in_shared_model[i] + rest <= int'(conf.t_h_n)) begin
      occ_model[i][p] += cells;
      shared_model[i][p] += placed;
      in_shared_model[i] += placed;
      pool_model += placed;
      return IEV_ADMIT;
    end
    if (conf.lossless[i][p] && hdr_model[i][p] + rest <= int'(conf.headroom[i][p])) begin
      occ_model[i][p] += cells;
      hdr_model[i][p] += placed;
      return IEV_ADMIT;
    end
    return conf.lossless[i][p] ? IEV_HEADROOM : IEV_LOSSY;
  endfunction

  // Frees of a cycle come after that cycle's operation
  task automatic advance_model(int decision_cycle);
    while (next_model_cycle < decision_cycle) begin
      while (free_events.size() > 0 && free_events[0].cycle == next_model_cycle) begin
        release_cells_model(free_events[0].input_idx, free_events[0].prio, 1);
        void'(free_events.pop_front());
      end
      next_model_cycle++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected outcome of one cell
  // ---------------------------------------------------------------------------

  typedef struct {
    bit               stored;
    bit               event_valid;
    cs_bm_iev_e       event_kind;
    cs_bm_malformed_e malformed;
    bit               err_valid;
    cs_bm_err_e       err_code;
    bit               credit_back;
    bit               append_valid;
    cs_bm_pkt_t       append;
  } expect_t;

  function automatic bit length_ok(int length);
    return length >= MIN_LEN && length <= CFG.max_len;
  endfunction

  task automatic appended(int i, int cells, bit bad, inout expect_t result);
    result.append_valid = 1;
    result.append = '0;
    result.append.input_idx = INPUT_W'(i);
    result.append.port = PORT_W'(model[i].port);
    result.append.prio = PRIO_W'(model[i].prio);
    result.append.first = ADDR_W'(model[i].first);
    result.append.cells = CELLS_W'(cells);
    result.append.length = LEN_W'(model[i].length);
    result.append.bad = bad;
  endtask

  task automatic malformed(cs_bm_malformed_e kind, inout expect_t result);
    result.event_valid = 1;
    result.event_kind = IEV_MALFORMED;
    result.malformed = kind;
    result.err_valid = 1;
    result.err_code = BERR_MALFORMED;
  endtask

  // Between packets, or skipping up to the next sop
  task automatic between_model(int i, cs_bm_cell_t c, bit enable, int decision_cycle,
                               inout expect_t result);
    int n;
    cs_bm_iev_e kind;
    n = (int'(c.length) + CELL_BYTES - 1) / CELL_BYTES;
    if (!c.sop) begin
      if (model[i].state == IN_SKIP) begin
        result.credit_back = model[i].skip_credit;
      end else if (!enable) begin
        result.event_valid = 1;
        result.event_kind = IEV_DISABLED;
        model[i].state = IN_IDLE;
      end else begin
        malformed(MAL_NO_SOP, result);
        result.credit_back = 1;
        model[i].state = IN_IDLE;
      end
      return;
    end
    if (!enable) begin
      result.event_valid = 1;
      result.event_kind = IEV_DISABLED;
      model[i].state = IN_IDLE;
      return;
    end
    if (!length_ok(int'(c.length)) || int'(c.port) >= CFG.num_port || int'(c.prio) >= NQ) begin
      malformed(length_ok(int'(c.length)) ? MAL_INDEX : MAL_LENGTH, result);
      result.credit_back = 1;
      model[i].state = IN_SKIP;
      model[i].skip_credit = 1;
      return;
    end
    advance_model(decision_cycle);
    kind = admit_model(i, int'(c.prio), n, c.eop && n > 1);
    result.event_valid = 1;
    result.event_kind = kind;
    model[i].cells = n;
    model[i].stored = 1;
    model[i].port = int'(c.port);
    model[i].prio = int'(c.prio);
    model[i].length = int'(c.length);
    if (kind != IEV_ADMIT) begin
      if (kind == IEV_HEADROOM || kind == IEV_CREDIT) begin
        result.err_valid = 1;
        result.err_code  = (kind == IEV_HEADROOM) ? BERR_HEADROOM : BERR_CREDIT;
      end
      model[i].state = c.eop ? IN_IDLE : IN_DROPPED;
      return;
    end
    result.stored  = 1;
    model[i].first = -1;
    model[i].state = IN_STORED;
    if (c.eop && n == 1) begin
      appended(i, 1, 0, result);
      model[i].state = IN_IDLE;
    end else if (!c.eop && n == 1) begin
      appended(i, 1, 1, result);
      result.malformed = MAL_LONG;
      result.err_valid = 1;
      result.err_code = BERR_MALFORMED;
      model[i].state = IN_SKIP;
      model[i].skip_credit = 1;
    end else if (c.eop) begin
      appended(i, 1, 1, result);
      result.malformed = MAL_CUT;
      result.err_valid = 1;
      result.err_code  = BERR_MALFORMED;
      model[i].state   = IN_IDLE;
    end
  endtask

  task automatic cell_model(int i, cs_bm_cell_t c, bit enable, int decision_cycle,
                            output expect_t result);
    int position;
    result.stored = 0;
    result.event_valid = 0;
    result.err_valid = 0;
    result.credit_back = 0;
    result.append_valid = 0;
    result.append = '0;
    result.event_kind = IEV_NONE;
    result.malformed = MAL_NONE;
    result.err_code = BERR_NONE;
    case (model[i].state)
      IN_IDLE, IN_SKIP: between_model(i, c, enable, decision_cycle, result);
      IN_DROPPED: begin
        if (c.sop) begin
          malformed(MAL_SOP_INSIDE, result);
          result.credit_back = 1;
          model[i].state = IN_SKIP;
          model[i].skip_credit = 1;
        end else if (c.eop) begin
          model[i].state = IN_IDLE;
        end
      end
      default: begin
        position = model[i].stored + 1;
        if (c.sop) begin
          malformed(MAL_SOP_INSIDE, result);
          result.credit_back = 1;
          appended(i, model[i].stored, 1, result);
          advance_model(decision_cycle);
          release_cells_model(i, model[i].prio, model[i].cells - model[i].stored);
          model[i].state = IN_SKIP;
          model[i].skip_credit = 1;
        end else begin
          result.stored   = 1;
          model[i].stored = position;
          if (position == model[i].cells) begin
            appended(i, position, !c.eop, result);
            if (c.eop) begin
              model[i].state = IN_IDLE;
            end else begin
              malformed(MAL_LONG, result);
              model[i].state = IN_SKIP;
              model[i].skip_credit = 1;
            end
          end else if (c.eop) begin
            malformed(MAL_CUT, result);
            appended(i, position, 1, result);
            advance_model(decision_cycle);
            release_cells_model(i, model[i].prio, model[i].cells - position);
            model[i].state = IN_IDLE;
          end
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle's outputs
  // ---------------------------------------------------------------------------

  task automatic check_answer();
    int i;
    int take_cycle;
    int decision_cycle;
    sent_t s;
    expect_t want;
    bit flushed;
    bit contended;

    if (!enq_rsp_valid) begin
      if (link_wr_valid || append_valid || in_event_valid || err_valid || credit_ret_valid) begin
        fail("output without an answer in the same cycle");
      end
      return;
    end

    i = int'(enq_rsp.input_idx);
    if (i >= NI || sent[i].size() == 0) begin
      fail($sformatf("answer for input %0d with no cell sent", i));
      return;
    end
    s = sent[i].pop_front();
    cells_o++;
    take_cycle = cycle - 3;
    took_at[i] = take_cycle;
    if (ended_at[i] >= 0) begin
      if (s.presented == ended_at[i]) edge_ended_o++;
      ended_at[i] = -1;
    end

    // The sender of an aimed cell goes on around the stall boundary, which
    // is known once the cell is taken
    if (s.aim != NO_AIM) begin
      quiet_until[i] = take_cycle + STALL - 1 + s.aim;
      force_send[i]  = 1'b1;
      if (NI > 1 && chance(30)) queue_cut_before(i, take_cycle + STALL - 1);
    end
    decision_cycle = cycle - 1;
    if (take_cycle < s.presented + 1) begin
      fail($sformatf("input %0d answered %0d cycles after its cell", i, cycle - s.presented));
    end

    // A cell with no other cell queued or presented beside it is taken at once
    contended = 0;
    for (int j = 0; j < NI; j++) begin
      foreach (sent[j, k]) begin
        if (sent[j][k].presented <= s.presented) contended = 1;
      end
    end
    if (last_take >= s.presented || init_low_at >= s.presented + 1 || hold_at >= s.presented + 1) begin
      contended = 1;
    end
    if (!contended) begin
      uncontended_o++;
      if (take_cycle != s.presented + 1) begin
        fail($sformatf(
             "uncontended cell of input %0d taken %0d cycles after it came",
             i,
             take_cycle - s.presented
             ));
      end
    end
    last_take = take_cycle;

    flushed = (soft_reset_at >= 0) && (decision_cycle == soft_reset_at
        || decision_cycle == soft_reset_at + 1);
    if (flushed) begin
      if (!enq_rsp.drop || link_wr_valid || append_valid || in_event_valid || err_valid
          || credit_ret_valid) begin
        fail($sformatf("cell of input %0d in flight at the soft reset was not discarded", i));
      end
      return;
    end

    cell_model(i, s.cell_in, enable_history[decision_cycle-1][i], decision_cycle, want);
    if (want.stored) stored_o++;
    if (want.append_valid && (!want.append.bad)) packets_o++;
    if (want.malformed != MAL_NONE) malformed_o++;
    if (want.event_kind inside {IEV_LOSSY, IEV_HEADROOM, IEV_CREDIT}) dropped_o++;

    // Answer and address
    if (enq_rsp.drop == want.stored) begin
      fail($sformatf(
           "input %0d %s cell_in (sop %b eop %b length %0d) answered drop %b",
           i,
           model[i].state.name(),
           s.cell_in.sop,
           s.cell_in.eop,
           s.cell_in.length,
           enq_rsp.drop
           ));
    end else if (want.stored) begin
      int addr;
      addr = int'(enq_rsp.addr);
      if (addr >= CFG.num_cell) fail($sformatf("address %0d out of range", addr));
      if (in_use_since.exists(addr)) fail($sformatf("address %0d handed out twice", addr));
      if (freed_at.exists(addr) && cycle - freed_at[addr] < DELAY) begin
        fail($sformatf("address %0d back %0d cycles after its free", addr, cycle - freed_at[addr]));
      end
      in_use_since[addr] = cycle;
      if (model[i].chain && addr != model[i].next_addr) begin
        fail($sformatf(
             "input %0d stored at %0d, its last link named %0d", i, addr, model[i].next_addr));
      end
      if (!link_wr_valid || int'(link_wr.addr) != addr) begin
        fail($sformatf("link write of address %0d missing", addr));
      end else begin
        if (in_use_since.exists(int'(link_wr.next))) begin
          fail($sformatf("link names address %0d, which is in use", link_wr.next));
        end
        model[i].next_addr = int'(link_wr.next);
        model[i].chain = 1;
      end
      if (model[i].first < 0) model[i].first = addr;
      if (want.append_valid && want.append.first == '1) want.append.first = ADDR_W'(addr);
    end else if (link_wr_valid) begin
      fail("link write for a discarded cell_in");
    end

    // Events, errors, credit returns and the append
    if (in_event_valid != want.event_valid || (want.event_valid && (in_event.kind
        != want.event_kind || in_event.malformed != want.malformed || int'(in_event.input_idx)
        != i))) begin
      fail($sformatf(
           "input %0d event %b %s %s, expected %b %s %s",
           i,
           in_event_valid,
           in_event.kind.name(),
           in_event.malformed.name(),
           want.event_valid,
           want.event_kind.name(),
           want.malformed.name()
           ));
    end
    if (err_valid != want.err_valid || (want.err_valid && (err.code != want.err_code
        || int'(err.where) != i))) begin
      fail($sformatf(
           "input %0d error %b %s, expected %b %s",
           i,
           err_valid,
           err.code.name(),
           want.err_valid,
           want.err_code.name()
           ));
    end
    want.credit_back = want.credit_back && conf.credit_mode[i] && int'(s.cell_in.prio) < NQ;
    if (credit_ret_valid != want.credit_back || (credit_ret_valid && (int'(credit_ret.input_idx)
        != i || credit_ret.prio != s.cell_in.prio))) begin
      fail($sformatf(
           "input %0d credit return %b, expected %b", i, credit_ret_valid, want.credit_back));
    end
    if (credit_ret_valid) credit_returns_o++;
    if (append_valid != want.append_valid || (want.append_valid && append != want.append)) begin
      fail($sformatf(
           "input %0d append %b %p, expected %b %p",
           i,
           append_valid,
           append,
           want.append_valid,
           want.append
           ));
    end
    if (append_valid) begin
      int addr;
      addr = int'(append.first);
      for (int k = 0; k < int'(append.cells); k++) begin
        queued.push_back('{addr: -1, input_idx: i, prio: int'(append.prio), ready: cycle + 2});
      end
    end
  endtask


  // ---------------------------------------------------------------------------
  // Stall model, run for the slot whose answer is due now
  // ---------------------------------------------------------------------------

  // The slot is held while an input asks, and goes to the lowest one.
  task automatic stall_slot_model(int slot, output int fired, output bit held);
    fired = -1;
    held  = 0;
    for (int i = NI - 1; i >= 0; i--) begin
      if (stall_ask[i]) begin
        held  = 1;
        fired = i;
      end
    end
    if (held) hold_at = slot;
  endtask

  task automatic check_stall(int i);
    expect_t want;
    want.append_valid = 0;
    want.append = '0;
    appended(i, model[i].stored, 1, want);
    if (enq_rsp_valid || link_wr_valid || credit_ret_valid) begin
      fail($sformatf("stall of input %0d with an answer, link write or credit return", i));
    end
    if (!in_event_valid || in_event.kind != IEV_MALFORMED || in_event.malformed != MAL_STALL
        || int'(in_event.input_idx) != i || int'(in_event.prio) != model[i].prio) begin
      fail($sformatf(
           "stall of input %0d: event %b %s %s prio %0d, expected MAL_STALL prio %0d",
           i,
           in_event_valid,
           in_event.kind.name(),
           in_event.malformed.name(),
           in_event.prio,
           model[i].prio
           ));
    end
    if (!err_valid || err.code != BERR_MALFORMED || err.malformed != MAL_STALL
        || int'(err.where) != i || int'(err.prio) != model[i].prio) begin
      fail($sformatf(
           "stall of input %0d: error %b %s %s prio %0d",
           i,
           err_valid,
           err.code.name(),
           err.malformed.name(),
           err.prio
           ));
    end
    if (!append_valid || append != want.append) begin
      fail($sformatf(
           "stall of input %0d: append %b %p, expected %p", i, append_valid, append, want.append));
    end
    for (int k = 0; k < model[i].stored; k++) begin
      queued.push_back('{addr: -1, input_idx: i, prio: model[i].prio, ready: cycle + 2});
    end

    // The release goes to the accounting in stage 2, a cycle before the append
    advance_model(cycle - 1);
    release_cells_model(i, model[i].prio, model[i].cells - model[i].stored);
    model[i].state = IN_SKIP;
    model[i].skip_credit = 1;
    if (asked_at[i] < cycle - 3) stalls_waited_o++;
    if (conf.credit_mode[i]) stalls_credit_o++;
    else if (!conf.lossless[i][model[i].prio]) stalls_lossy_o++;
    ended_at[i]    = asked_at[i] - 1;
    stall_ask[i]   = 0;
    stall_count[i] = 0;
    stalls_o++;
    malformed_o++;
  endtask

  // Counted: inside a stored packet, as the cells taken up to this slot
  // leave it, with no cell of the input queued at the start of the slot. A
  // cell presented in the slot before is queued. A take starts again.
  task automatic stall_count_model(int slot, int fired);
    for (int i = 0; i < NI; i++) begin
      bit open;
      bit empty;
      if (i == fired || stall_ask[i]) continue;
      if (took_at[i] == slot) begin
        if (stall_count[i] >= STALL / 2) stall_breaks_o++;
        if (stall_count[i] == STALL - 1) edge_kept_o++;
        stall_count[i] = 0;
        continue;
      end
      open  = (model[i].state == IN_STORED) && (model[i].stored < model[i].cells);
      empty = (sent[i].size() == 0) || (sent[i][0].presented >= slot);
      if (open && empty) begin
        stall_count[i]++;
        if (stall_count[i] == STALL) begin
          stall_ask[i] = 1;
          asked_at[i]  = slot + 1;
        end
      end
    end
  endtask

  task automatic check_outputs();
    int slot;
    int fired;
    bit held;
    slot = cycle - 3;
    stall_slot_model(slot, fired, held);
    if (fired >= 0) begin
      check_stall(fired);
    end else begin
      if (held && enq_rsp_valid) fail("cell taken in a slot held for a stall");
      check_answer();
    end
    stall_count_model(slot, fired);
  endtask


  // The queues free one cell of an appended packet now and then. Which
  // address goes is not the bench's business here, only that every stored
  // one comes back, so the bench frees the addresses it saw in use.
  task automatic drive_free();
    int index;
    int addr;
    free_valid = 1'b0;
    if (queued.size() == 0 || !chance(free_percent) || !init_done) return;
    index = $urandom_range(queued.size() - 1);
    if (queued[index].ready > cycle) return;
    addr = -1;
    foreach (in_use_since[a]) begin
      if (addr < 0) addr = a;
    end
    if (addr < 0) return;
    in_use_since.delete(addr);
    freed_at[addr] = cycle;
    free_valid = 1'b1;
    free.addr = ADDR_W'(addr);
    free.input_idx = INPUT_W'(queued[index].input_idx);
    free.prio = PRIO_W'(queued[index].prio);
    free_events.push_back('{cycle: cycle, input_idx: queued[index].input_idx,
                          prio: queued[index].prio});
    queued.delete(index);
  endtask

  task automatic clear_model(bit hard);
    for (int i = 0; i < NI; i++) begin
      model[i].state = hard ? IN_IDLE : IN_SKIP;
      model[i].skip_credit = 0;
      model[i].chain = 0;
      model[i].stored = 0;
      model[i].cells = 0;
      in_shared_model[i] = 0;
      for (int p = 0; p < NQ; p++) begin
        occ_model[i][p] = 0;
        shared_model[i][p] = 0;
        hdr_model[i][p] = 0;
      end
      if (hard) begin
        credits[i] = 0;
        sent[i].delete();
        pending_cells[i].delete();
      end
    end
    for (int i = 0; i < NI; i++) begin
      stall_count[i] = 0;
      stall_ask[i]   = 0;
      ended_at[i]    = -1;
      if (hard) begin
        took_at[i] = -10;
        quiet_until[i] = 0;
        force_send[i] = 1'b0;
      end
    end
    pool_model = 0;
    free_events.delete();
    in_use_since.delete();
    if (hard) freed_at.delete();
    queued.delete();
  endtask

  task automatic step();
    bit do_soft_reset;
    cell_valid = '0;
    free_valid = 1'b0;
    soft_reset = 1'b0;

    if (phase_left == 0) begin
      phase_left = $urandom_range(200, 1500);
      // Sparse phases leave the inputs idle between cells, to see the take
      // of an uncontended cell
      if (chance(20)) foreach (send_percent[i]) send_percent[i] = 2;
      else foreach (send_percent[i]) send_percent[i] = chance(30) ? 100 : $urandom_range(5, 90);
      free_percent = $urandom_range(20, 100);
      bad_percent  = chance(40) ? $urandom_range(5, 40) : 0;
      open_percent = chance(50) ? (chance(30) ? 90 : $urandom_range(5, 30)) : 0;
      // Every input leaves packets open for long, so that stalls meet
      long_pauses  = chance(25);
      if (long_pauses) open_percent = 90;
    end
    phase_left--;

    do_soft_reset = init_done && chance(1) && chance(10);
    if (do_soft_reset) begin
      soft_reset = 1'b1;
      soft_resets_o++;
      soft_reset_at = cycle;
      clear_model(0);
      init_done = 1'b0;
      init_left = INIT_CYCLES;
      conf_pending = 1;
    end else if (!init_done) begin
      // A new configuration once the counters have cleared
      if (conf_pending) random_conf();
      conf_pending = 0;
      if (init_left > 0) init_left--;
      else init_done = 1'b1;
    end
    if (!init_done) init_low_at = cycle;

    // Enables change at any time, and are read at each sop
    if (chance(1) && chance(30)) begin
      input_enable[$urandom_range(NI-1)] ^= 1'b1;
    end
    if (chance(1) && chance(10)) input_enable = '1;
    for (int i = 0; i < NI; i++) enable_history[cycle][i] = input_enable[i];
    if (enable_history.exists(cycle - 8)) enable_history.delete(cycle - 8);

    if (!soft_reset) drive_free();
    drive_senders();
    // Credits pulsed in this cycle can be spent from the next one
    for (int i = 0; i < NI; i++) begin
      if (cell_credit[i]) begin
        credits[i]++;
        if (credits[i] > CFG.in_depth)
          fail($sformatf("input %0d holds %0d credits", i, credits[i]));
      end
    end
  endtask

  initial begin
    errors_o = 0;
    cells_o = 0;
    stored_o = 0;
    packets_o = 0;
    malformed_o = 0;
    dropped_o = 0;
    credit_returns_o = 0;
    soft_resets_o = 0;
    uncontended_o = 0;
    stalls_o = 0;
    stalls_waited_o = 0;
    stall_breaks_o = 0;
    stalls_credit_o = 0;
    stalls_lossy_o = 0;
    edge_kept_o = 0;
    edge_ended_o = 0;
    hold_at = -10;
    long_pauses = 0;
    open_percent = 0;
    cycle = 0;
    cell_valid = '0;
    cell_in = '0;
    free_valid = 1'b0;
    free = '0;
    soft_reset = 1'b0;
    init_done = 1'b0;
    input_enable = '1;
    phase_left = 0;
    soft_reset_at = -10;
    conf_pending = 0;
    last_take = -10;
    init_low_at = -10;
    random_conf();
    clear_model(1);
    forever begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) begin
        cell_valid = '0;
        free_valid = 1'b0;
        soft_reset = 1'b0;
        init_done = 1'b0;
        init_left = INIT_CYCLES;
        soft_reset_at = -10;
        clear_model(1);
        next_model_cycle = cycle + 1;
        random_conf();
        for (int i = 0; i < NI; i++) enable_history[cycle][i] = input_enable[i];
      end else begin
        check_outputs();
        advance_model(cycle - 1);
        if (run_i) begin
          step();
        end else begin
          cell_valid = '0;
          free_valid = 1'b0;
          soft_reset = 1'b0;
          for (int i = 0; i < NI; i++) enable_history[cycle][i] = input_enable[i];
        end
      end
    end
  end

endmodule
