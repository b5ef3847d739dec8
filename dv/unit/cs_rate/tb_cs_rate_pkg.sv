// Serial model of the rate law, written from its chapter, and the request
// queue of the unit test.
package tb_cs_rate_pkg;
  import cs_pkg::*;

  typedef logic [127:0] wide_t;
  typedef logic signed [129:0] swide_t;

  localparam wide_t AGE_MAX = (wide_t'(1) << 40) - 1;
  localparam wide_t GROWTH_MAX = (wide_t'(1) << 32) - 1;
  localparam wide_t HALF = wide_t'(1) << 23;
  localparam wide_t ONE = wide_t'(1) << 24;

  typedef struct packed {
    cs_srow_t    srow;
    logic [53:0] r_in;
    logic [63:0] dt_send;
    logic        advance;
    logic        stepped;
    logic        seeded_now;
    logic [7:0]  mark;
    cs_status_e  status;
    cs_cause_e   cause;
  } model_out_t;

  // Cases the tests must reach
  typedef enum int {
    COV_SLOW_START,
    COV_END_BY_ECE,
    COV_END_BY_MARK,
    COV_INCREASE_ONLY,
    COV_CUT_DERIVATIVE,
    COV_CUT_HALF,
    COV_LOC_STALE_HIGH,
    COV_FB_STALE_HIGH,
    COV_HORIZON_INSIDE,
    COV_HORIZON_PAST,
    COV_CAP_UPDATE,
    COV_CAP_STALE,
    COV_CAP_HORIZON_INSIDE,
    COV_CAP_HORIZON_PAST,
    COV_PULL,
    COV_IDLE_RESTART,
    COV_IDLE_BOUNDARY,
    COV_CLAMP_FLOOR,
    COV_CLAMP_CEILING,
    COV_ENTRY_DISTANCE_4,
    COV_ENTRY_BEHIND_PLAIN,
    COV_RECORD_FORWARD,
    COV_EXIT_FORWARD,
    COV_POISON_SEED,
    COV_GROWTH_LIMIT,
    COV_CROSSED_BOUNDS,
    COV_MERGED_M_PREV,
    COV_SLOPE_BELOW_DEFAULT,
    COV_SLOPE_ABOVE_DEFAULT,
    NUM_COV
  } cover_e;

  function automatic wide_t min_w(wide_t a, wide_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic wide_t max_w(wide_t a, wide_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic wide_t elapsed(logic [63:0] t_now, logic [63:0] t_then);
    logic [63:0] difference;
    difference = t_now - t_then;
    return (t_now >= t_then) ? wide_t'(difference) : '0;
  endfunction

  function automatic wide_t seconds(wide_t ns);
    return (min_w(ns, AGE_MAX) * wide_t'(INV_NS)) >> 28;
  endfunction

  function automatic wide_t decode_cap(logic [7:0] code);
    return (wide_t'(CAP_MANT[code[1:0]]) << code[7:2]) >> 14;
  endfunction

  // The classes sit with the types they use. The testbench reads the
  // coverage bits, and the model reads only the rate-law parameters.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class rate_model;
    cs_param_t params;
    cs_derived_t derived;
    bit [NUM_COV-1:0] covered;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [STAMP_W-1:0] stamp_now;  // the engine's epoch stamp counter

    function new();
      covered = '0;
      stamp_now = '0;
      load(CS_PARAM_DEFAULT);
    endfunction

    // A parameter set and the constants derived from it at PARAM_LOAD
    function void load(cs_param_t set);
      params = set;
      derived.inv_ss = 32'((64'd1 << 50) / 64'(set.t_ss));
      derived.inv_probe = 32'((64'd1 << 50) / 64'(set.t_probe));
      derived.k_stale = 56'(64'd4 * 64'(set.b_target) * 64'd1000000000);
    endfunction

    function cs_srow_t poison_row(cs_scfg_t cfg);
      cs_srow_t poisoned;
      poisoned = '0;
      poisoned.cfg = cfg;
      poisoned.cfg.epoch.poisons = cfg.epoch.poisons + 1'b1;
      poisoned.cfg.seeded = 1'b0;
      poisoned.cfg_copy = poisoned.cfg;
      poisoned.sig.ss_done = 1'b1;
      poisoned.r = 54'(params.r_min_def) << 16;
      poisoned.r_min = 54'(params.r_min_def) << 16;
      poisoned.r_bkt = 54'(params.r_min_def) << 16;
      return poisoned;
    endfunction

    // One control step, in the order of the chapter
    function void step(inout cs_srow_t row, input logic [63:0] t, input logic [63:0] t_ctrl_before);
      wide_t dt, dtc, inverse, p, full, mark, cp, rise, cd, mult, m_prev;
      wide_t r_in, r_int, age_fb, age_loc, age_cap, floor, k_stale, slope, add, r1, r2, lo, hi;
      wide_t m[3];
      wide_t c[3];
      logic [53:0] r_next;
      logic slow_start, fb_stale, loc_stale, cap_stale, defaults, restart;
      int k;
      swide_t pull;

      dt = elapsed(t, t_ctrl_before);
      dtc = min_w(dt, wide_t'(params.idle_cap));
      slow_start = !row.sig.ss_done;
      inverse = slow_start ? wide_t'(derived.inv_ss) : wide_t'(derived.inv_probe);
      p = min_w((dtc * inverse) >> 26, GROWTH_MAX);
      if ((dtc * inverse) >> 26 > GROWTH_MAX) covered[COV_GROWTH_LIMIT] = 1'b1;
      full   = wide_t'(1) << params.m_shift;

      m[0]   = wide_t'(row.sig.tx_ece);
      m[1]   = wide_t'(row.sig.tx_loc) << 5;
      m[2]   = '0;
      m_prev = wide_t'(row.sig.m_prev);
      for (int i = 0; i < 3; i++) begin
        mark = min_w(m[i], full);
        cp   = min_w((mark * seconds(dt)) >> (8 + int'(params.m_shift)), HALF);
        rise = (m[i] > m_prev) ? m[i] - m_prev : '0;
        rise = min_w(rise, full);
        cd   = rise << (22 - int'(params.m_shift));
        c[i] = slow_start ? '0 : min_w(cd + cp, HALF);
        if (!slow_start && m[i] != '0 && cd + cp >= HALF) covered[COV_CUT_HALF] = 1'b1;
        if (!slow_start && m[i] != '0 && cd != '0 && cd + cp < HALF) begin
          covered[COV_CUT_DERIVATIVE] = 1'b1;
        end
      end

      r_in = wide_t'(row.r);
      r_int = r_in >> 16;
      age_fb = min_w(elapsed(t, row.t_fb), AGE_MAX);
      age_loc = min_w(elapsed(t, row.t_loc), AGE_MAX);
      age_cap = min_w(elapsed(t, row.t_cap), AGE_MAX);
      floor = wide_t'(params.fb_floor);
      k_stale = wide_t'(derived.k_stale);
      fb_stale = age_fb > floor && r_int * age_fb > k_stale;
      loc_stale = age_loc > floor && r_int * age_loc > k_stale;
      cap_stale = age_cap > 16 * floor && r_int * age_cap > 16 * k_stale;

      if (row.sig.tx_ece != '0 && !fb_stale) k = 0;
      else if (row.sig.tx_loc != '0 && !loc_stale) k = 1;
      else k = 2;

      if (r_int >= (wide_t'(1) << 29) && loc_stale && row.sig.tx_loc != '0) begin
        covered[COV_LOC_STALE_HIGH] = 1'b1;
      end
      if (r_int >= (wide_t'(1) << 29) && fb_stale && row.sig.tx_ece != '0) begin
        covered[COV_FB_STALE_HIGH] = 1'b1;
      end
      if (r_int == wide_t'(params.r_min_def) && row.sig.tx_ece != '0 && age_fb > floor) begin
        if (r_int * age_fb == k_stale && !fb_stale) covered[COV_HORIZON_INSIDE] = 1'b1;
        if (r_int * (age_fb - 1) == k_stale && fb_stale) covered[COV_HORIZON_PAST] = 1'b1;
      end
      if (cap_stale && row.sig.tx_cap != '0) covered[COV_CAP_STALE] = 1'b1;
      if (row.sig.tx_cap != '0 && age_cap > 16 * floor && 16 * k_stale / r_int > 16 * floor) begin
        if (!cap_stale && r_int * (age_cap + 1) > 16 * k_stale) begin
          covered[COV_CAP_HORIZON_INSIDE] = 1'b1;
        end
        if (cap_stale && r_int * (age_cap - 1) <= 16 * k_stale) begin
          covered[COV_CAP_HORIZON_PAST] = 1'b1;
        end
      end
      if (slow_start) covered[COV_SLOW_START] = 1'b1;
      if (!slow_start && k == 2) covered[COV_INCREASE_ONLY] = 1'b1;

      defaults = cap_stale || row.sig.tx_cap == '0;
      slope = defaults ? wide_t'(params.a_def) << 16 : wide_t'(row.r_min);
      if (!slow_start && !defaults && slope < wide_t'(params.a_def) << 16) begin
        covered[COV_SLOPE_BELOW_DEFAULT] = 1'b1;
      end
      if (!slow_start && !defaults && slope > wide_t'(params.a_def) << 16) begin
        covered[COV_SLOPE_ABOVE_DEFAULT] = 1'b1;
      end
      add = slow_start ? '0 : (slope * seconds(dtc)) >> 32;
      mult = ONE + p - c[k];
      r1 = ((r_in * mult) >> 24) + add;

      restart = 1'b1;
      r2 = r1;
      if (!slow_start && dt > wide_t'(params.idle_cap)) begin
        covered[COV_IDLE_RESTART] = 1'b1;
      end else if (!slow_start && elapsed(t, row.t_bkt) >= wide_t'(params.bucket)) begin
        if (dt == wide_t'(params.idle_cap)) covered[COV_IDLE_BOUNDARY] = 1'b1;
        pull = (swide_t'(row.r_bkt) - swide_t'(r1)) >>> 2;
        r2 = wide_t'(swide_t'(r1) + pull);
        covered[COV_PULL] = 1'b1;
      end else if (!slow_start) begin
        restart = 1'b0;
      end

      lo = defaults ? wide_t'(params.r_min_def) << 16 : wide_t'(row.r_min);
      hi = wide_t'(params.r_max) << 16;
      r_next = 54'(min_w(max_w(r2, lo), hi));
      if (r2 < lo) covered[COV_CLAMP_FLOOR] = 1'b1;
      if (r2 > hi) covered[COV_CLAMP_CEILING] = 1'b1;
      if (r2 < lo && lo > hi) covered[COV_CROSSED_BOUNDS] = 1'b1;

      row.r = r_next;
      row.sig.m_prev = 13'(m[k]);
      if (restart) begin
        row.r_bkt = r_next;
        row.t_bkt = t;
      end
    endfunction

    // One operation on its row, as the chapter's stage 4 and the step
    // describe it. Only the fields that the operation uses are read.
    /* verilator lint_off UNUSEDSIGNAL */
    function model_out_t apply(inout cs_srow_t row, input cs_s_issue_t issue,
                               input bit poisoned = 0);
      /* verilator lint_on UNUSEDSIGNAL */
      model_out_t out;
      logic [63:0] t, t_ctrl_before, t_send_before;
      logic was_open, was_seeded, timed;
      wide_t rate, target;
      swide_t change;
      logic [7:0] port_mark;
      cs_scfg_t opened;

      out = '0;
      out.status = ST_OK;
      out.cause = ERR_NONE;
      t = issue.t_ns;
      was_open = row.cfg.open;
      was_seeded = row.cfg.seeded;
      t_ctrl_before = row.t_ctrl;
      t_send_before = row.t_send;
      timed = was_open && (issue.op == SOP_SEND || issue.op == SOP_FB);

      // An open aggregate renews an old stamp (not in a scrub), or one whose
      // poisons wrapped
      if (issue.op != SOP_OPEN && was_open
          && ((issue.op != SOP_SCRUB
               && cs_stamp_old(stamp_now, row.cfg.epoch.stamp, CS_CFG_DEFAULT.stamp_w))
              || (poisoned && row.cfg.epoch.poisons == '0))) begin
        stamp_now = cs_stamp_next(stamp_now, CS_CFG_DEFAULT.stamp_w);
        row.cfg.epoch = '{stamp: stamp_now, poisons: '0};
        row.cfg_copy.epoch = row.cfg.epoch;
      end

      case (issue.op)
        SOP_OPEN: begin
          rate = wide_t'(params.r_seed);
          if (issue.mode == MODE_FIXED || (issue.mode == MODE_MBECN && issue.rate != '0)) begin
            rate = wide_t'(issue.rate);
          end
          if (issue.mode == MODE_MBECN || issue.mode == MODE_FIXED) begin
            rate = min_w(max_w(rate, wide_t'(params.r_min_def)), wide_t'(params.r_max));
          end
          opened = '0;
          opened.open = 1'b1;
          opened.mode = issue.mode;
          opened.port = issue.port;
          stamp_now = cs_stamp_next(stamp_now, CS_CFG_DEFAULT.stamp_w);
          opened.epoch = '{stamp: stamp_now, poisons: '0};
          row = '0;
          row.cfg = opened;
          row.cfg_copy = opened;
          row.r = 54'(rate << 16);
          row.r_bkt = row.r;
          row.r_min = 54'(params.r_min_def) << 16;
        end
        SOP_CLOSE: begin
          row.cfg.open = 1'b0;
          row.cfg_copy = row.cfg;
        end
        default: ;
      endcase

      if (timed && !was_seeded) begin
        row.cfg.seeded = 1'b1;
        row.cfg_copy = row.cfg;
        row.t_send = t;
        row.t_ctrl = t;
        row.t_fb = t;
        row.t_loc = t;
        row.t_cap = t;
        row.t_bkt = t;
        row.r_bkt = row.r;
        out.seeded_now = 1'b1;
      end

      if (issue.op == SOP_SEND && !was_open) begin
        out.status = ST_CLOSED;
        out.cause  = ERR_CLOSED;
      end
      if (issue.op == SOP_FB && !was_open) out.cause = ERR_CLOSED;

      if (issue.op == SOP_SEND && was_open) begin
        port_mark = issue.marks[row.cfg.port];
        out.mark  = port_mark;
        if (port_mark != '0) begin
          if (!row.sig.ss_done) covered[COV_END_BY_MARK] = 1'b1;
          row.sig.tx_loc = port_mark;
          row.t_loc = t;
          row.sig.ss_done = 1'b1;
        end
        if (row.cfg.mode == MODE_MBECN || row.cfg.mode == MODE_FIXED) begin
          out.advance = 1'b1;
          out.dt_send = out.seeded_now ? '0 : 64'(elapsed(t, t_send_before));
          row.t_send  = t;
        end
      end

      if (issue.op == SOP_FB && was_open) begin
        row.sig.tx_ece = 13'(issue.ece);
        row.t_fb = t;
        if (issue.ece != '0) begin
          if (!row.sig.ss_done) covered[COV_END_BY_ECE] = 1'b1;
          row.sig.ss_done = 1'b1;
        end
        if (issue.cap8 != '0) begin
          target = min_w(
              max_w(
                  decode_cap(issue.cap8) >> 5, wide_t'(params.r_min_def)
              ),
              wide_t'(params.r_min_ceil)
          );
          change = ((swide_t'(target) <<< 16) - swide_t'(row.r_min)) >>> 1;
          row.r_min = 54'(swide_t'(row.r_min) + change);
          row.sig.tx_cap = issue.cap8;
          row.t_cap = t;
          covered[COV_CAP_UPDATE] = 1'b1;
        end
      end

      out.r_in = row.r;
      if (timed && was_seeded && row.cfg.mode == MODE_MBECN && elapsed(
              t, t_ctrl_before
          ) >= wide_t'(params.ctrl_interval)) begin
        out.stepped = 1'b1;
        row.t_ctrl  = t;
        step(row, t, t_ctrl_before);
      end

      out.srow = row;
      return out;
    endfunction
  endclass

  typedef logic [4:0] row_t;

  // One operation as the stimulus asks for it. The driver completes the
  // issue record, so the mark of a send goes to the row's port as it is then.
  typedef struct packed {
    cs_sop_e               op;
    row_t                  ctx;
    logic [63:0]           t;
    logic [7:0]            mark;
    logic [ECE_IN_W-1:0]   ece;
    logic [7:0]            cap8;
    cs_mode_e              mode;
    logic [PORT_W-1:0]     port;
    logic [RATE_INT_W-1:0] rate;
    cs_status_e            skip_status;
    int                    gap;
    logic                  poison;
    logic                  config_lost;
    logic                  flow_error;
  } request_t;

  // Requests wait here for the driver. Being class methods, the calls stay
  // calls instead of being copied into every directed case.
  class stimulus;
    request_t requests[$];
    int posted;

    function new();
      posted = 0;
    endfunction

    function request_t make(cs_sop_e op, row_t ctx, logic [63:0] t);
      request_t request;
      request = '0;
      request.op = op;
      request.ctx = ctx;
      request.t = t;
      request.mode = MODE_NOP;
      request.skip_status = ST_OK;
      return request;
    endfunction

    function void post(request_t request);
      requests.push_back(request);
      posted++;
    endfunction

    function void open_ctx(row_t ctx, cs_mode_e mode, logic [PORT_W-1:0] port, logic [63:0] rate,
                           logic [63:0] t = '0, int gap = 0);
      request_t request;
      if (rate[63:RATE_INT_W] != '0) $fatal(1, "rate %0d does not fit the command", rate);
      request = make(SOP_OPEN, ctx, t);
      request.mode = mode;
      request.port = port;
      request.rate = RATE_INT_W'(rate);
      request.gap = gap;
      post(request);
    endfunction

    function void send(row_t ctx, logic [63:0] t, logic [7:0] mark = '0, int gap = 0);
      request_t request;
      request = make(SOP_SEND, ctx, t);
      request.mark = mark;
      request.gap = gap;
      post(request);
    endfunction

    function void feedback(row_t ctx, logic [63:0] t, logic [ECE_IN_W-1:0] ece,
                           logic [7:0] cap8 = '0, int gap = 0);
      request_t request;
      request = make(SOP_FB, ctx, t);
      request.ece = ece;
      request.cap8 = cap8;
      request.gap = gap;
      post(request);
    endfunction

    function void command(cs_sop_e op, row_t ctx, logic [63:0] t = '0, int gap = 0,
                          cs_status_e skip_status = ST_RANGE);
      request_t request;
      request = make(op, ctx, t);
      request.skip_status = skip_status;
      request.gap = gap;
      post(request);
    endfunction

    // A send, fb_in or command that meets a memory error
    function void faulty(cs_sop_e op, row_t ctx, logic [63:0] t, bit poison, bit config_lost,
                         bit flow_error);
      request_t request;
      request = make(op, ctx, t);
      request.poison = poison;
      request.config_lost = config_lost;
      request.flow_error = flow_error;
      post(request);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
