// Serial reference model of the receiver estimator for the unit testbench.
package tb_cs_rxest_pkg;

  import cs_pkg::*;

  localparam longint unsigned TARGET_WIN_MAX = (64'd1 << 35) - 1;
  localparam longint unsigned BYTES_MAX = (64'd1 << RX_BYTES_W) - 1;
  localparam real ECE_BUDGET = 0.0013;
  localparam real NARROW_BOUND = 2.0 ** -14.6;

  // ---------------------------------------------------------------------------
  // Reciprocals, step by step as the reciprocal chapter gives them
  // ---------------------------------------------------------------------------

  function automatic int unsigned top_bit(longint unsigned x);
    for (int b = 63; b > 0; b--) begin
      if (x[b]) return b;
    end
    return 0;
  endfunction

  function automatic longint signed seed(int unsigned index);
    longint unsigned quotient;
    quotient = (64'd1 << 33) / (64'd65536 + 64'(256 * index) + 64'd127);
    return longint'((quotient + 1) >> 1);
  endfunction

  // Signed value of bits [high:low] of x
  function automatic longint signed field(longint signed x, int unsigned high, int unsigned low);
    longint unsigned bits;
    int unsigned width;
    width = high - low + 1;
    bits  = (longint'(x) >> low) & ((64'd1 << width) - 1);
    if (bits[width-1]) return longint'(bits) - (64'sd1 <<< width);
    return longint'(bits);
  endfunction

  function automatic longint unsigned mantissa(longint unsigned x, int unsigned e,
                                               int unsigned width);
    if (e >= width - 1) return x >> (e - (width - 1));
    return x << ((width - 1) - e);
  endfunction

  function automatic longint unsigned recip16(longint unsigned x);
    longint signed m, y0, p, r, c, s;
    m  = longint'(mantissa(x, top_bit(x), 16));
    y0 = seed(int'((m >> 7) & 255));
    p  = m * y0;
    r  = field(~p, 22, 7);
    c  = y0 * r;
    s  = y0 + (c >>> 24) + ((c >>> 23) & 1);
    return (s > 65535) ? 65535 : longint'(s);
  endfunction

  function automatic longint unsigned recip24(longint unsigned x);
    longint signed m, h, l, y0, ph, pl, r1, c1, a, p, y1, s_all, r2, c2, s;
    m = longint'(mantissa(x, top_bit(x), 24));
    h = m >> 8;
    l = m & 255;
    y0 = seed(int'((m >> 15) & 255));
    ph = h * y0;
    pl = l * y0;
    r1 = field(~ph, 22, 7);
    c1 = y0 * r1;
    a = c1 >>> 24;
    p = ((ph <<< 8) + pl) & ((64'sd1 <<< 26) - 1);
    y1 = y0 + a;
    s_all = (p + ((h * a) <<< 8) + l * a) & ((64'sd1 <<< 26) - 1);
    r2 = field(~s_all, 25, 10);
    c2 = y1 * r2;
    s = (y1 <<< 8) + (c2 >>> 21) + ((c2 >>> 20) & 1);
    return (s > 64'sd16777215) ? 64'd16777215 : longint'(s);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results of one operation
  // ---------------------------------------------------------------------------

  typedef struct {
    cs_rrow_t   row;
    bit         fb_valid;
    cs_fb_out_t fb;
    bit         done_valid;
    cs_r_done_t done;
    bit         err_valid;
    cs_err_t    err;
    bit         closed;
    real        exact;
  } rx_expect_t;

  class rx_model;

    cs_param_t params;
    cs_rrow_t rows[int unsigned];

    // Statistics of the closes
    int unsigned closes;
    int unsigned early_closes;
    int unsigned restarts;
    int unsigned gaps;
    int unsigned idles;
    int unsigned ties_other_way;
    int unsigned off_nearest;
    real worst_ece;
    real worst_target;
    int unsigned floor_hits;
    int unsigned ceiling_hits;
    string failures[$];

    function new(cs_param_t params);
      this.params = params;
    endfunction

    function cs_rrow_t row(int unsigned ctx);
      return rows.exists(ctx) ? rows[ctx] : cs_rrow_t'('0);
    endfunction

    function automatic logic [WIN_W-1:0] clamp(logic [WIN_W-1:0] w);
      if (w < params.w_min) return params.w_min;
      if (w > params.w_max) return params.w_max;
      return w;
    endfunction

    function automatic logic [CAP_W-1:0] min_code(logic [CAP_W-1:0] a, logic [CAP_W-1:0] b);
      if (a == 0) return b;
      if (b == 0) return a;
      return (a < b) ? a : b;
    endfunction

    function void fail(string text);
      failures.push_back(text);
    endfunction

    // ece = round(32 * A / E), the rounding carried out as the receive lane
    // chapter defines it, and checked against the real quotient
    function int unsigned mean(longint unsigned integ, longint unsigned elapsed, output real exact);
      logic [86:0] wide;
      longint unsigned scaled;
      longint unsigned product;
      longint unsigned rounded;
      int unsigned e;
      int unsigned ece;
      real error;

      exact = 32.0 * real'(integ) / real'(elapsed);
      if (elapsed == 0) return 0;
      if (integ * 64 < elapsed) begin
        ece = 0;
      end else begin
        e = top_bit(elapsed);
        wide = {integ, 23'b0} >> e;
        scaled = wide[31:0];
        product = scaled * recip24(elapsed);
        rounded = (product + (64'd1 << 41)) >> 42;
        if (wide[86:32] != 0 || rounded > ECE_MAX) ece = ECE_MAX;
        else if (rounded == 0) ece = 1;
        else ece = int'(rounded);
      end

      error = real'(ece) - exact;
      if (error < 0.0) error = -error;
      if (error > worst_ece) worst_ece = error;
      if (error > 0.5 + ECE_BUDGET) begin
        fail($sformatf("ece %0d for A=%0d elapsed=%0d is %f LSB off", ece, integ, elapsed, error));
      end
      if (longint'(ece) != longint'($floor(exact + 0.5))) begin
        off_nearest++;
        if (error <= 0.5 + ECE_BUDGET && error >= 0.5 - ECE_BUDGET) ties_other_way++;
      end
      return ece;
    endfunction

    // Target window b_target * elapsed / B with the narrow reciprocal of B
    function longint unsigned target(longint unsigned elapsed, longint unsigned bytes);
      longint unsigned numer;
      longint unsigned numer_mant;
      longint unsigned product;
      longint unsigned result;
      int unsigned e_numer;
      int unsigned e_bytes;
      int shift;
      real exact;
      real low;
      real high;
      real error;

      numer = longint'(params.b_target) * elapsed;
      if (bytes == 0) return TARGET_WIN_MAX;
      if (numer == 0) return 0;
      e_numer = top_bit(numer);
      e_bytes = top_bit(bytes);
      numer_mant = mantissa(numer, e_numer, 16);
      product = numer_mant * recip16(bytes);
      shift = int'(e_numer) - int'(e_bytes) - 31;
      if (shift >= 0) result = (shift > 29) ? '1 : product << shift;
      else result = (-shift > 63) ? 0 : product >> -shift;
      if (result > TARGET_WIN_MAX) result = TARGET_WIN_MAX;

      // Budget of the target against the real quotient
      exact = real'(numer) / real'(bytes);
      low   = exact * (1.0 - 2.0 ** -15) * (1.0 - NARROW_BOUND) - 1.0;
      high  = exact * (1.0 + NARROW_BOUND);
      if (result < TARGET_WIN_MAX) begin
        if (real'(result) < low || real'(result) > high) begin
          fail($sformatf("window target %0d outside [%f, %f]", result, low, high));
        end
        error = (real'(result) - exact) / exact;
        if (error < 0.0) error = -error;
        if (error > worst_target && exact >= 65536.0) worst_target = error;
      end
      return result;
    endfunction

    // Quarter step toward the target, clamped to the window bounds
    function logic [WIN_W-1:0] resize(longint unsigned win, longint unsigned elapsed,
                                      longint unsigned bytes);
      longint unsigned sum;
      sum = 3 * win + target(elapsed, bytes);
      if (sum < 4 * longint'(params.w_min)) begin
        floor_hits++;
        return params.w_min;
      end
      if (sum >= 4 * (longint'(params.w_max) + 1)) begin
        ceiling_hits++;
        return params.w_max;
      end
      return WIN_W'(sum >> 2);
    endfunction

    function rx_expect_t step(cs_r_issue_t issue, cs_r_mem_t mem, cs_rrow_t fresh);
      rx_expect_t e;
      cs_rrow_t r;
      logic was_open;

      e = '{default: '0, exact: 0.0};
      r = row(issue.ctx);
      if (mem.recv_reset) r = fresh;
      if (mem.recv_dbe && mem.recv_reset) begin
        e.err_valid = 1'b1;
        e.err = '{
            cause: ERR_DBE,
            source: SRC_RLANE,
            index: FLOW_W'(issue.ctx),
            t_ns: issue.t_ns
        };
      end
      r.win = clamp(r.win);
      r.pad = '0;
      r.state.spare = '0;
      was_open = r.state.open;

      case (issue.op)
        ROP_OPEN: begin
          r.state = '0;
          r.state.open = 1'b1;
          r.integ = '0;
          r.bytes = '0;
          r.win = clamp(params.w_init);
          r.t_start = '0;
          r.t_last = '0;
        end
        ROP_CLOSE: r.state.open = 1'b0;
        ROP_PKT: begin
          if (!was_open) begin
            if (!e.err_valid) begin
              e.err_valid = 1'b1;
              e.err = '{
                  cause: ERR_CLOSED,
                  source: SRC_RX,
                  index: FLOW_W'(issue.ctx),
                  t_ns: issue.t_ns
              };
            end
          end else begin
            packet(issue, r, e);
          end
        end
        default:   ;
      endcase
      r.open_copy = r.state.open;

      if (issue.op inside {ROP_OPEN, ROP_CLOSE, ROP_READ}) begin
        e.done_valid  = 1'b1;
        e.done.status = (issue.op == ROP_READ && !was_open) ? CST_NOT_OPEN : CST_OK;
        e.done.rx_ece = r.state.rx_ece;
      end

      rows[issue.ctx] = r;
      e.row = r;
      return e;
    endfunction

    function void packet(cs_r_issue_t issue, ref cs_rrow_t r, ref rx_expect_t e);
      longint unsigned dt;
      longint unsigned dwell;
      longint unsigned integ;
      longint unsigned bytes_sum;
      longint unsigned elapsed;
      logic [CAP_W-1:0] cap;
      logic seeding;
      logic quiet;
      logic [WIN_W-1:0] win;
      int unsigned ece;

      seeding = !r.state.seeded;
      if (seeding) begin
        r.state.seeded = 1'b1;
        r.t_start = issue.t_ns;
        dt = 0;
      end else begin
        dt = (issue.t_ns >= r.t_last) ? issue.t_ns - r.t_last : 0;
      end
      r.t_last = issue.t_ns;
      win = r.win;
      quiet = (r.state.rx_ece == 0) && (r.integ == 0);

      if (quiet && issue.ecn == 0) begin
        idles++;
        return;
      end

      if (quiet || dt > (longint'(win) << params.gap_shift)) begin
        restarts++;
        if (!quiet) gaps++;
        r.t_start = issue.t_ns;
        r.integ = '0;
        r.bytes = RX_BYTES_W'(issue.bytes);
        r.state.wmin = issue.cap8;
        r.state.rx_ece = ECE_W'(issue.ecn) << 5;
        e.fb_valid = 1'b1;
        e.fb = '{ctx: issue.ctx, ece: r.state.rx_ece, cap8: issue.cap8};
        return;
      end

      dwell = (dt <= win) ? dt : win;
      integ = r.integ + longint'(issue.ecn) * dwell;
      bytes_sum = longint'(r.bytes) + longint'(issue.bytes);
      cap = min_code(r.state.wmin, issue.cap8);
      elapsed = (issue.t_ns >= r.t_start) ? issue.t_ns - r.t_start : 0;

      if (!seeding && (elapsed >= win
          || (bytes_sum >= 2 * longint'(params.b_target) && elapsed >= params.w_min))) begin
        closes++;
        if (elapsed < win) early_closes++;
        if (elapsed >= (64'd1 << 41)) fail($sformatf("close with elapsed %0d", elapsed));
        ece = mean(integ, elapsed, e.exact);
        e.closed = 1'b1;
        r.win = resize(win, elapsed, (bytes_sum > BYTES_MAX) ? BYTES_MAX : bytes_sum);
        r.state.rx_ece = ECE_W'(ece);
        r.integ = '0;
        r.bytes = '0;
        r.state.wmin = '0;
        r.t_start = issue.t_ns;
        e.fb_valid = 1'b1;
        e.fb = '{ctx: issue.ctx, ece: ECE_W'(ece), cap8: cap};
      end else begin
        r.integ = integ;
        r.bytes = RX_BYTES_W'((bytes_sum > BYTES_MAX) ? BYTES_MAX : bytes_sum);
        r.state.wmin = cap;
      end
    endfunction

  endclass

endpackage
